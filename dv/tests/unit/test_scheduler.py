"""Segment scheduler against modelled stage units: stage order, skipped stages, buffer use, status and rollback.

Each stage unit answers its start pulse after a random delay. Expected statuses follow the interface specification
(sections Completion records and Errors): a 0x1x failure stops the segment, a decode-back failure of a committed
stream gives 0x2x, and a failed stream is rolled back only after its record is taken.
"""

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from icu_sim import BUILD_PARAMS, RTL, run  # noqa: E402

OK, TRUNCATED, READ_ERROR, WRITE_ERROR, HEADER_ERROR, STREAM_ERROR, ECC_ERROR = 0x00, 0x01, 0x11, 0x12, 0x13, 0x14, 0x15
LOSSLESS_FAULT, CHECK_READ_ERROR, CHECK_ECC_ERROR, CHECK_STREAM_ERROR = 0x20, 0x21, 0x22, 0x23
CUT_NONE = 7
OUT_BASE = 0x100000
SEG_ROWS = 32


def lanes():
    return int(os.environ.get("ICU_LANES", "4"))


class Job:
    def __init__(self, index, rng, kind, faults):
        self.index = index
        self.tag = 0x100 + index
        self.kind = kind
        self.faults = faults
        self.decode = kind == "dec"
        self.decode_back = kind == "enc_db"
        self.width = 16 * (index + 1)
        self.levels = rng.randint(1, 4)
        self.bits16 = rng.getrandbits(1)
        self.filter = rng.getrandbits(1)
        self.final_plane = 0 if "lossless" in faults else rng.randint(0, 3)
        if "lossless" in faults:
            self.filter = 0
        self.budget = rng.choice([0, 5000])
        self.src_addr = 0x200000 + 0x10000 * index
        self.src_stride = 0x1000
        self.strm_addr = 0x800000 + 0x1000 * index
        self.strm_bytes = rng.randint(100, 4000)
        self.dst_addr = 0x900000 + 0x10000 * index
        self.dst_stride = 0x2000
        self.complete = rng.getrandbits(1)
        # unit results
        self.n_top = rng.randint(1, 20)
        self.length = rng.randint(20, 3000)
        self.offset = None
        self.crc = rng.getrandbits(32)
        self.last_plane = rng.randint(0, 20)
        self.cut = 0 if "lossless" in faults else rng.getrandbits(1)
        self.cut_sub = rng.randint(0, 7)
        self.max_error = rng.randint(1, 100) if "lossless" in faults else rng.getrandbits(17)
        self.sse = rng.getrandbits(48)
        self.hdr_width = 16 * rng.randint(1, 64)
        self.hdr_levels = rng.randint(1, 4)
        self.hdr_bits16 = rng.getrandbits(1)
        self.hdr_filter = rng.getrandbits(1)
        self.dec_bytes = rng.randint(20, 4000)
        self.dec_crc = rng.getrandbits(32)
        self.dec_last_plane = rng.randint(0, 20)
        self.dec_cut = rng.getrandbits(1)
        if "lossless" not in faults and self.filter == 0 and self.final_plane == 0 and self.cut == 0:
            self.max_error = 0
        self.dec_status = faults.get("dec_status", TRUNCATED if self.decode and rng.random() < 0.3 else OK)
        self.corrected = 0
        self.uncorrectable = 0
        self.uncorr_seen = False
        self.stopped = False

    def row_bytes(self, width, bits16):
        return 2 * width if bits16 else 3 * width // 2

    def expected(self):
        """Status and the record fields the scheduler reports."""
        f = self.faults
        if not self.decode:
            if "src_err" in f:
                return READ_ERROR
            if "strm_err" in f:
                return WRITE_ERROR
            if "x_uncorr" in f:
                return ECC_ERROR
            if not self.decode_back:
                return OK
            if self.dec_status == READ_ERROR:
                return CHECK_READ_ERROR
            if self.dec_status != OK:
                return CHECK_STREAM_ERROR
            if "y_decode_uncorr" in f:
                return CHECK_ECC_ERROR
            if "inv_ecc" in f:
                return CHECK_ECC_ERROR
            if "chk_err" in f:
                return CHECK_READ_ERROR
            if "lossless" in f:
                return LOSSLESS_FAULT
            return OK
        if self.dec_status not in (OK, TRUNCATED):
            return self.dec_status
        if "y_decode_uncorr" in f:
            return ECC_ERROR
        if "smp_err" in f:
            return WRITE_ERROR
        if "inv_ecc" in f:
            return ECC_ERROR
        return self.dec_status

    def runs(self, stage):
        f = self.faults
        if stage in (1, 2):
            return not self.decode and (stage == 1 or "src_err" not in f)
        s2_ok = not any(k in f for k in ("src_err", "strm_err", "x_uncorr"))
        if stage == 3:
            return self.decode or (self.decode_back and s2_ok)
        s3_ok = self.dec_status in (OK, TRUNCATED if self.decode else OK) and "y_decode_uncorr" not in f
        return self.runs(3) and s3_ok


class SchedulerBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.jobs = []
        self.by_tag = {}
        self.retired = []
        self.started = {1: [], 2: [], 3: [], 4: []}
        self.rollbacks = []
        self.cycle = 0
        self.pulses = {}
        self.levels = {}
        self.next_offset = 0
        self.stream_offsets = {}
        self.rollback_wait = None
        self.queue = []
        self.pending = []
        self.current = {}
        self.s4_done = set()
        self.failed_stream = None
        self.inv_ecc_held = False
        self.y_decode_held = False
        self.counted = {"corr": 0, "uncorr": 0}
        self.out_of_reset = False
        self.route_rng = random.Random(seed + 1)
        inputs = ["job_valid", "ret_ready", "flush", "abort_rollback", "x_corr", "x_uncorr", "y_decode_corr",
                  "y_decode_uncorr", "y_read_corr", "y_read_uncorr", "src_cmd_ready", "src_err", "fwd_done",
                  "tw_done", "tw_n_top", "asm_done", "asm_bytes", "asm_crc", "asm_last_plane", "asm_cut",
                  "asm_cut_sub", "strm_begin", "strm_done", "strm_err", "strm_offset", "dec_done", "dec_status", "dec_width",
                  "dec_levels", "dec_filter", "dec_bits16", "dec_n_top", "dec_last_plane", "dec_cut",
                  "dec_bytes", "dec_crc", "inv_done", "inv_ecc_error", "chk_cmd_ready", "chk_err", "quality_done",
                  "quality_max_error", "quality_sse", "smp_cmd_ready", "smp_done", "smp_err", "inv_out_valid",
                  "inv_out_data", "quality_in_ready", "pack_in_ready", "out_base"]
        for name in inputs:
            getattr(dut, name).value = 0
        dut.out_base.value = OUT_BASE

    def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        cocotb.start_soon(self.clock_count())
        cocotb.start_soon(self.driver())

    def progress(self):
        return len(self.retired), sum(len(tags) for tags in self.started.values())

    async def clock_count(self):
        limit = int(os.environ.get("ICU_WATCHDOG_CYCLES", "300000"))
        # a stage unit answers within 200 clocks, so a long quiet spell is a stall
        quiet_limit = int(os.environ.get("ICU_QUIET_CYCLES", "10000"))
        last = self.progress()
        quiet = 0
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            assert self.cycle < limit, "watchdog"
            now = self.progress()
            quiet = quiet + 1 if now == last else 0
            last = now
            assert quiet < quiet_limit, f"watchdog: no stage start or record in {quiet_limit} clocks"

    async def reset(self):
        self.dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        self.out_of_reset = True

    def pulse(self, delay, values):
        """Drive `values` for one cycle, `delay` cycles from now."""
        self.pulses.setdefault(self.cycle + delay, []).append(values)

    def drive_job(self, job):
        dut = self.dut
        dut.job_decode.value = int(job.decode)
        dut.job_filter.value = job.filter
        dut.job_levels.value = job.levels
        dut.job_bits16.value = job.bits16
        dut.job_decode_back.value = int(job.decode_back)
        dut.job_complete.value = job.complete
        dut.job_tag.value = job.tag
        dut.job_width.value = job.width
        dut.job_band.value = job.index
        if job.decode:
            dut.job_src_addr.value = job.strm_addr
            dut.job_src_stride.value = job.strm_bytes
            dut.job_budget.value = job.dst_addr
            dut.job_final_plane.value = job.dst_stride & 0x1F
        else:
            dut.job_src_addr.value = job.src_addr
            dut.job_src_stride.value = job.src_stride
            dut.job_budget.value = job.budget
            dut.job_final_plane.value = job.final_plane
        dut.job_strm_addr.value = job.strm_addr
        dut.job_strm_bytes.value = job.strm_bytes
        dut.job_dst_addr.value = job.dst_addr
        dut.job_dst_stride.value = job.dst_stride

    # one loop drives every input: new values at the falling edge, sampling in the read-only phase
    async def driver(self):
        dut = self.dut
        pending = self.pending
        while True:
            await FallingEdge(dut.clk)
            for name in ("fwd_done", "tw_done", "asm_done", "strm_begin", "strm_done", "strm_err", "dec_done", "inv_done",
                         "quality_done", "smp_done", "smp_err", "src_err", "chk_err", "x_corr", "x_uncorr",
                         "y_decode_corr", "y_decode_uncorr", "y_read_corr", "y_read_uncorr", "inv_ecc_error",
                         "flush", "abort_rollback"):
                getattr(dut, name).value = 0
            for values in self.pulses.pop(self.cycle, []):
                for name, value in values.items():
                    getattr(dut, name).value = value
                if values.get("inv_ecc_error"):
                    self.inv_ecc_held = True
                if values.get("y_decode_uncorr"):
                    self.y_decode_held = True
            # like the inverse transform, the error flag is held until the next stage 4 start
            if self.inv_ecc_held:
                dut.inv_ecc_error.value = 1
            # the decoder lanes hold theirs until the next stage 3 start, through a flush too
            if self.y_decode_held:
                dut.y_decode_uncorr.value = 1
            dut.ret_ready.value = self.rng.random() < 0.5
            dut.src_cmd_ready.value = self.rng.random() < 0.5
            dut.chk_cmd_ready.value = self.rng.random() < 0.5
            dut.smp_cmd_ready.value = self.rng.random() < 0.5
            dut.inv_out_valid.value = self.route_rng.random() < 0.5
            dut.quality_in_ready.value = self.route_rng.random() < 0.5
            dut.pack_in_ready.value = self.route_rng.random() < 0.5
            if not pending and self.queue:
                pending.append(self.queue.pop(0))
            if pending:
                self.drive_job(pending[0])
                dut.job_valid.value = 1
            else:
                dut.job_valid.value = 0
            await ReadOnly()

            # outputs hold their random power-up values until the first reset
            if self.out_of_reset:
                self.counted["corr"] += int(dut.event_ecc_corr.value)
                self.counted["uncorr"] += int(dut.event_ecc_uncorr.value)
            if dut.flush.value or not self.out_of_reset:
                self.inv_ecc_held = self.inv_ecc_held and not dut.flush.value
                continue
            if dut.job_valid.value and dut.job_ready.value:
                pending.pop(0)
            if dut.ret_valid.value and dut.ret_ready.value:
                self.retire()
            if dut.strm_rollback.value:
                self.rollbacks.append((self.cycle, list(self.retired)))
                assert self.rollback_wait is not None, "rollback without a failed stream"
                assert self.retired and self.retired[-1][0] == self.rollback_wait, "rollback before the record"
                self.rollback_wait = None
            # the samples of a decode job stop after its first uncorrectable word, and only then
            if dut.smp_stop.value:
                job = self.current[4]
                assert job.decode and job.uncorr_seen, f"job {job.index}: sample path stopped without an error"
                assert not dut.pack_in_valid.value and dut.inv_out_ready.value
                job.stopped = True
            elif dut.s4_busy_reg.value and 4 in self.current and self.current[4].uncorr_seen \
                    and self.current[4].decode:
                assert self.current[4].stopped or dut.y_read_uncorr.value, \
                    f"job {self.current[4].index}: sample path runs on after an uncorrectable word"
            if dut.y_read_uncorr.value and 4 in self.current:
                self.current[4].uncorr_seen = True
            for stage in (1, 2, 3, 4):
                if getattr(dut, f"s{stage}_start").value:
                    self.stage_start(stage)
            if dut.src_cmd_valid.value and dut.src_cmd_ready.value:
                job = self.current[1]
                assert int(dut.src_cmd_addr.value) == job.src_addr
                assert int(dut.src_cmd_rows.value) == SEG_ROWS
                assert int(dut.src_cmd_bytes.value) == job.row_bytes(job.width, job.bits16)
            if dut.chk_cmd_valid.value and dut.chk_cmd_ready.value:
                job = self.current[4]
                assert int(dut.chk_cmd_addr.value) == job.src_addr
                assert int(dut.chk_cmd_stride.value) == job.src_stride
            if dut.smp_cmd_valid.value and dut.smp_cmd_ready.value:
                job = self.current[4]
                assert int(dut.smp_cmd_addr.value) == job.dst_addr
                assert int(dut.smp_cmd_stride.value) == job.dst_stride
                assert int(dut.smp_cmd_bytes.value) == job.row_bytes(job.hdr_width, job.hdr_bits16)

    def retire(self):
        dut = self.dut
        tag = int(dut.ret_tag.value)
        fields = {name: int(getattr(dut, "ret_" + name).value) for name in (
            "status", "cut", "lossless", "decode_back_ran", "offset", "length", "n_top", "last_plane", "cut_sub",
            "crc", "max_error", "sse", "corrected")}
        self.retired.append((tag, fields))

    def stage_start(self, stage):
        dut = self.dut
        rng = self.rng
        if stage == 1:
            width = int(dut.s1_width.value)
            job = next(j for j in self.jobs if j.width == width)
            assert not job.decode
            assert int(dut.s1_levels.value) == job.levels and int(dut.s1_bits16.value) == job.bits16
            self.current[1] = job
            delay = rng.randint(30, 120)
            if "src_err" in job.faults:
                self.pulse(delay - 5, {"src_err": 1})
            self.pulse(delay, {"fwd_done": 1})
            self.pulse(delay + rng.randint(1, 20), {"tw_done": 1, "tw_n_top": job.n_top})
        elif stage == 2:
            job = self.by_tag[int(dut.s2_tag.value)]
            assert int(dut.s2_n_top.value) == job.n_top
            assert int(dut.s2_final_plane.value) == job.final_plane
            assert int(dut.s2_budget.value) == job.budget
            self.current[2] = job
            assert self.rollback_wait is None, "a stream started before the failed one was rolled back"
            job.offset = self.next_offset
            self.next_offset += 0x1000
            delay = rng.randint(30, 150)
            self.pulse(2, {"strm_begin": 1})
            # corrected words in several lanes at once count one each, and after the first uncorrectable
            # word the stage counts nothing more
            for k in range(rng.randint(0, 3)):
                mask = rng.randint(1, (1 << lanes()) - 1)
                self.pulse(5 + k, {"x_corr": mask})
                job.corrected += bin(mask).count("1")
            # a correction in the cycle before the first uncorrectable word counts, one in its cycle does not
            if "x_uncorr" in job.faults:
                self.pulse(delay - 11, {"x_corr": 1})
                job.corrected += 1
                self.pulse(delay - 10, {"x_uncorr": 1 << (lanes() - 1), "x_corr": 1 if lanes() > 1 else 0})
                self.pulse(delay - 8, {"x_uncorr": 1})
                self.pulse(delay - 6, {"x_corr": 1})
                job.uncorrectable = 1
            self.pulse(delay, {"asm_done": 1, "asm_bytes": job.length, "asm_crc": job.crc,
                               "asm_last_plane": job.last_plane, "asm_cut": job.cut, "asm_cut_sub": job.cut_sub})
            self.pulse(delay + rng.randint(1, 30), {"strm_done": 1, "strm_err": int("strm_err" in job.faults),
                                                    "strm_offset": job.offset})
            if "strm_err" in job.faults or "x_uncorr" in job.faults:
                self.failed_stream = job.tag
        elif stage == 3:
            addr = int(dut.s3_addr.value)
            if int(dut.s3_decode.value):
                job = next(j for j in self.jobs if j.decode and j.strm_addr == addr)
                assert int(dut.s3_bytes.value) == job.strm_bytes
                assert int(dut.s3_complete.value) == job.complete
                assert int(dut.s3_dst_stride.value) == job.dst_stride
            else:
                job = next(j for j in self.jobs if not j.decode and j.offset is not None
                           and OUT_BASE + j.offset == addr)
                assert int(dut.s3_bytes.value) == job.length
                assert int(dut.s3_complete.value) == 1 and int(dut.s3_ring.value) == 1
            self.current[3] = job
            self.y_decode_held = False
            delay = rng.randint(30, 150)
            if rng.random() < 0.5:
                mask = rng.randint(1, (1 << lanes()) - 1)
                self.pulse(7, {"y_decode_corr": mask})
                job.corrected += bin(mask).count("1")
            if "y_decode_uncorr" in job.faults:
                self.pulse(delay - 4, {"y_decode_corr": 1})
                job.corrected += 1
                self.pulse(delay - 3, {"y_decode_uncorr": 1, "y_decode_corr": 1 << (lanes() - 1)})
                self.pulse(delay - 1, {"y_decode_corr": 1})
                job.uncorrectable = 1
            self.pulse(delay, {"dec_done": 1, "dec_status": job.dec_status, "dec_width": job.hdr_width,
                               "dec_levels": job.hdr_levels, "dec_filter": job.hdr_filter,
                               "dec_bits16": job.hdr_bits16, "dec_n_top": job.n_top,
                               "dec_last_plane": job.dec_last_plane, "dec_cut": job.dec_cut,
                               "dec_bytes": job.dec_bytes, "dec_crc": job.dec_crc})
        else:
            width = int(dut.s4_width.value)
            candidates = [j for j in self.jobs if j.runs(4) and j.index not in self.s4_done
                          and (j.hdr_width if j.decode else j.width) == width
                          and int(dut.s4_decode.value) == int(j.decode)]
            assert candidates, f"s4 start for an unknown segment (width {width})"
            job = candidates[0]
            self.s4_done.add(job.index)
            self.inv_ecc_held = False
            if job.decode:
                assert int(dut.s4_levels.value) == job.hdr_levels and int(dut.s4_bits16.value) == job.hdr_bits16
            self.current[4] = job
            delay = rng.randint(30, 150)
            if rng.random() < 0.5:
                self.pulse(9, {"y_read_corr": 1})
                job.corrected += 1
            if "inv_ecc" in job.faults:
                self.pulse(delay - 20, {"y_read_uncorr": 1})
                self.pulse(delay - 15, {"y_read_uncorr": 1})
                self.pulse(delay - 12, {"y_read_corr": 1})
                self.pulse(delay - 4, {"inv_ecc_error": 1})
                job.uncorrectable = 1
            self.pulse(delay, {"inv_done": 1})
            if job.decode:
                self.pulse(delay + rng.randint(1, 20), {"smp_done": 1, "smp_err": int("smp_err" in job.faults)})
            else:
                if "chk_err" in job.faults:
                    self.pulse(delay - 8, {"chk_err": 1})
                self.pulse(delay + rng.randint(-20, 20), {"quality_done": 1, "quality_max_error": job.max_error,
                                                          "quality_sse": job.sse})
        self.started[stage].append(job.tag)

    def expected_fields(self, job):
        status = job.expected()
        e = {"status": status, "corrected": job.corrected}
        if job.decode:
            e.update(offset=0, length=job.dec_bytes if job.runs(3) else 0,
                     n_top=job.n_top if job.runs(3) else 0, crc=0,
                     decode_back_ran=0, lossless=0)
            if job.runs(3):
                # the CRC field only when it was checked, and no cut sub-stream for a decode
                e.update(last_plane=job.dec_last_plane, cut=job.dec_cut, cut_sub=CUT_NONE,
                         crc=0 if job.dec_status == TRUNCATED else job.dec_crc)
        else:
            e.update(n_top=job.n_top, decode_back_ran=int(job.runs(3)))
            if job.runs(2):
                e.update(offset=job.offset, length=job.length, crc=job.crc, last_plane=job.last_plane, cut=job.cut,
                         cut_sub=job.cut_sub,
                         lossless=int(job.filter == 0 and job.final_plane == 0 and job.cut == 0))
            if job.runs(4):
                # figures of a failed second read were not measured
                measured = status != CHECK_READ_ERROR
                e.update(max_error=job.max_error if measured else 0, sse=job.sse if measured else 0)
        return e


def make_jobs(rng, count, fault_rate):
    kinds = ["enc", "enc_db", "enc_db", "dec"]
    fault_kinds = {
        "enc": ["src_err", "strm_err", "x_uncorr"],
        "enc_db": ["src_err", "strm_err", "x_uncorr", "chk_err", "inv_ecc", "lossless", "y_decode_uncorr",
                   ("dec_status", READ_ERROR), ("dec_status", STREAM_ERROR)],
        "dec": ["y_decode_uncorr", "smp_err", "inv_ecc", ("dec_status", HEADER_ERROR), ("dec_status", STREAM_ERROR),
                ("dec_status", READ_ERROR)],
    }
    jobs = []
    for index in range(count):
        kind = rng.choice(kinds)
        faults = {}
        if rng.random() < fault_rate:
            fault = rng.choice(fault_kinds[kind])
            if isinstance(fault, tuple):
                faults[fault[0]] = fault[1]
            else:
                faults[fault] = True
        jobs.append(Job(index, rng, kind, faults))
    return jobs


async def run_jobs(dut, seed, count, fault_rate):
    bench = SchedulerBench(dut, seed)
    bench.start()
    await bench.reset()
    bench.jobs = make_jobs(bench.rng, count, fault_rate)
    bench.by_tag = {j.tag: j for j in bench.jobs}
    bench.queue = list(bench.jobs)

    # a failed stream must be rolled back once its record is taken
    async def rollback_tracker():
        while True:
            await RisingEdge(dut.clk)
            if bench.failed_stream is not None and bench.rollback_wait is None:
                bench.rollback_wait = bench.failed_stream
                bench.failed_stream = None

    cocotb.start_soon(rollback_tracker())
    while len(bench.retired) < count:
        await RisingEdge(dut.clk)
    for _ in range(20):
        await RisingEdge(dut.clk)
    assert int(dut.busy.value) == 0
    return bench


def check_records(bench):
    assert [tag for tag, _ in bench.retired] == [j.tag for j in bench.jobs], "records out of order"
    for tag, fields in bench.retired:
        job = bench.by_tag[tag]
        expected = bench.expected_fields(job)
        for name, value in expected.items():
            assert fields[name] == value, f"job {job.index} {job.kind} {job.faults}: {name} {fields[name]:#x} != {value:#x}"
    for stage in (1, 2, 3, 4):
        assert bench.started[stage] == [j.tag for j in bench.jobs if j.runs(stage)], f"stage {stage} order"
    for job in bench.jobs:
        stop_expected = job.decode and job.runs(4) and "inv_ecc" in job.faults
        assert job.stopped == stop_expected, f"job {job.index} {job.faults}: sample stop {job.stopped}"
    failed = [j for j in bench.jobs if j.runs(2) and ("strm_err" in j.faults or "x_uncorr" in j.faults)]
    assert len(bench.rollbacks) == len(failed)

    # SECDED counts: each corrected word once, and one uncorrectable error per failing stage
    corrected = sum(j.corrected for j in bench.jobs)
    uncorrectable = sum(j.uncorrectable for j in bench.jobs)
    assert bench.counted == {"corr": corrected, "uncorr": uncorrectable}, (
        f"counted {bench.counted}, expected {corrected} corrected and {uncorrectable} uncorrectable")


@cocotb.test()
async def clean_mix(dut):
    """Encode, encode with decode-back and decode jobs without faults keep descriptor order through the stages."""
    bench = await run_jobs(dut, 41, 40, 0.0)
    check_records(bench)


@cocotb.test()
async def faults_mix(dut):
    """Every fault class gives its status, stops the later stages, and a failed stream is rolled back in order."""
    bench = await run_jobs(dut, 42, 80, 0.5)
    check_records(bench)


@cocotb.test()
async def inverse_error_held(dut):
    """The inverse transform's error flag, held after its done, fails only its own segment."""
    bench = SchedulerBench(dut, 45)
    bench.start()
    await bench.reset()
    plan = [("enc_db", {"inv_ecc": True}), ("enc_db", {}), ("enc_db", {}), ("dec", {"inv_ecc": True}),
            ("enc_db", {}), ("dec", {"inv_ecc": True}), ("dec", {}), ("enc_db", {"inv_ecc": True}), ("dec", {})]
    bench.jobs = [Job(index, bench.rng, kind, faults) for index, (kind, faults) in enumerate(plan)]
    for job in bench.jobs:
        job.dec_status = OK
    bench.by_tag = {j.tag: j for j in bench.jobs}
    bench.queue = list(bench.jobs)
    while len(bench.retired) < len(bench.jobs):
        await RisingEdge(dut.clk)
    check_records(bench)
    statuses = [fields["status"] for _, fields in bench.retired]
    assert statuses[1] == OK and statuses[6] == OK and statuses[8] == OK, [hex(s) for s in statuses]


@cocotb.test()
async def flush_mid_run(dut):
    """A flush drops every segment at once, pulses the rollback, and the scheduler then runs new jobs normally."""
    bench = SchedulerBench(dut, 43)
    bench.start()
    await bench.reset()
    bench.jobs = make_jobs(bench.rng, 12, 0.0)
    bench.by_tag = {j.tag: j for j in bench.jobs}
    bench.queue = list(bench.jobs)
    for _ in range(300):
        await RisingEdge(dut.clk)
    assert int(dut.busy.value) == 1
    bench.pulses.clear()
    bench.queue.clear()
    bench.pending.clear()
    bench.pulse(1, {"flush": 1})
    while True:
        await ReadOnly()
        if dut.flush.value:
            break
        await RisingEdge(dut.clk)
    assert int(dut.strm_rollback.value) == 1 and int(dut.s1_flush.value) == 1 and int(dut.s4_flush.value) == 1
    stream_open = int(dut.stream_open_reg.value)
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.ret_valid.value) == 0
    # a stream cut by the flush keeps the scheduler busy until the write dma reports it drained
    if stream_open:
        assert int(dut.busy.value) == 1
        await RisingEdge(dut.clk)
        bench.pulse(6, {"strm_done": 1})
        for _ in range(10):
            await RisingEdge(dut.clk)
        await ReadOnly()
    assert int(dut.busy.value) == 0
    # a fresh run after the flush
    rng = random.Random(44)
    fresh = make_jobs(rng, 10, 0.0)
    for job in fresh:
        job.index += 100
        job.tag += 100
        job.width = 16 * (job.index + 1)
    bench.jobs = fresh
    bench.by_tag = {j.tag: j for j in fresh}
    bench.retired = []
    bench.started = {1: [], 2: [], 3: [], 4: []}
    bench.s4_done = set()
    bench.queue = list(fresh)
    await FallingEdge(dut.clk)
    while len(bench.retired) < len(fresh):
        await RisingEdge(dut.clk)
    assert [tag for tag, _ in bench.retired] == [j.tag for j in fresh]
    for tag, fields in bench.retired:
        assert fields["status"] == bench.by_tag[tag].expected()


@cocotb.test()
async def flush_drops_late_ecc(dut):
    """Buffer reads in flight at a flush end after it: a correction reported in the flush clock by each running
    stage is counted, and nothing that the lanes or the inverse transform report in the clocks after it is."""
    bench = SchedulerBench(dut, 46)
    bench.start()
    await bench.reset()
    bench.jobs = make_jobs(bench.rng, 12, 0.0)
    bench.by_tag = {j.tag: j for j in bench.jobs}
    bench.queue = list(bench.jobs)
    for _ in range(20000):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if all(int(getattr(dut, f"s{stage}_busy_reg").value) for stage in (2, 3, 4)):
            break
    assert all(int(getattr(dut, f"s{stage}_busy_reg").value) for stage in (2, 3, 4)), "stages 2 to 4 never ran at once"
    await RisingEdge(dut.clk)
    bench.pulses.clear()
    bench.queue.clear()
    bench.pending.clear()
    every_lane = (1 << lanes()) - 1
    bench.pulse(1, {"flush": 1, "x_corr": 1, "y_decode_corr": 1, "y_read_corr": 1})
    for delay in range(2, 8):
        bench.pulse(delay, {"x_corr": every_lane, "x_uncorr": 1 << (delay % lanes()), "y_decode_corr": every_lane,
                            "y_decode_uncorr": 1, "y_read_corr": 1, "y_read_uncorr": 1})
    # inputs are driven at the falling edge, so the edge that takes the flush already shows its clock's counts
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if dut.flush.value:
            break
    counts = [(int(dut.event_ecc_corr.value), int(dut.event_ecc_uncorr.value))]
    for _ in range(10):
        await RisingEdge(dut.clk)
        await ReadOnly()
        counts.append((int(dut.event_ecc_corr.value), int(dut.event_ecc_uncorr.value)))
    assert counts[0] == (3, 0), f"flush clock: counted {counts[0]}, expected one correction from each stage"
    assert all(count == (0, 0) for count in counts[1:]), f"counts after the flush clock: {counts[1:]}"


@pytest.mark.parametrize("build", ["large", "small"])
def test_scheduler(build):
    params = BUILD_PARAMS[build]
    run(
        name=f"scheduler_{build}",
        toplevel="icu_scheduler",
        sources=[RTL / "icu_scheduler.v"],
        test_module="test_scheduler",
        module_dir=Path(__file__).resolve().parent,
        parameters={"LANES": params["LANES"], "SAMPLES_PER_CLOCK": params["SAMPLES_PER_CLOCK"],
                    "SAMPLE_BITS": params["SAMPLE_BITS"]},
        extra_env={"ICU_LANES": str(params["LANES"])},
        timeout_cycles=400000,
    )
