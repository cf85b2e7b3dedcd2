"""APB registers and the job queue: descriptor fetch, checks, completion records, interrupts, halt and abort.

The read and write DMA requesters and the scheduler are modelled here, so the queue is seen exactly at its ports.
Expected values follow the interface specification (sections Registers, Descriptors, Completion records, Rings).
"""

import os
import random
import struct
import sys
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from icu_model import job  # noqa: E402
from icu_sim import BUILD_PARAMS, RTL, run  # noqa: E402

# register offsets
ID, VERSION, BUILD, CTRL, STATUS, INT_STATUS, INT_ENABLE = 0x000, 0x004, 0x008, 0x010, 0x014, 0x018, 0x01C
DQ_BASE, DQ_SIZE, DQ_HEAD, DQ_TAIL = 0x020, 0x024, 0x028, 0x02C
CQ_BASE, CQ_SIZE, CQ_HEAD, CQ_TAIL = 0x030, 0x034, 0x038, 0x03C
OUT_BASE, OUT_SIZE, OUT_WPTR, OUT_RPTR = 0x040, 0x044, 0x048, 0x04C
CNT_ECC_CORR, CNT_ECC_UNCORR, CNT_RD_ERR, CNT_WR_ERR = 0x050, 0x054, 0x058, 0x05C
CNT_LOSSLESS, CNT_DONE, CNT_FAILED = 0x060, 0x064, 0x068
COUNTERS = [CNT_ECC_CORR, CNT_ECC_UNCORR, CNT_RD_ERR, CNT_WR_ERR, CNT_LOSSLESS, CNT_DONE, CNT_FAILED]

INT_DONE, INT_HALT, INT_SEG_FAIL, INT_LOSSLESS, INT_ECC_UNCORR, INT_ECC_CORR = (1 << i for i in range(6))

OK, TRUNCATED, DESC_ERROR, READ_ERROR, WRITE_ERROR = 0x00, 0x01, 0x10, 0x11, 0x12
HEADER_ERROR, STREAM_ERROR, ECC_ERROR, ABORTED = 0x13, 0x14, 0x15, 0x16
LOSSLESS_FAULT, CHECK_READ_ERROR, CHECK_ECC_ERROR, CHECK_STREAM_ERROR = 0x20, 0x21, 0x22, 0x23

HALT_FETCH, HALT_RECORD, HALT_ABORTED = 1, 2, 3

HEADER_BYTES, CRC_BYTES = 16, 4
MEM_BYTES = 1 << 20
DQ_ADDR, CQ_ADDR, OUT_ADDR = 0x1000, 0x8000, 0x40000


def build_of_env():
    return os.environ.get("ICU_BUILD", "large")


def watchdog_cycles():
    return int(os.environ.get("ICU_WATCHDOG_CYCLES", "200000"))


# descriptor checks, written from the specification
def descriptor_ok(words, build, out_size):
    params = BUILD_PARAMS[build]
    word0, word1, word2, word3, word4, word5 = words[:6]
    job_type = word0 & 3
    if job_type == 1:
        return word2 % 16 == 0 and word4 % 16 == 0 and word5 % 16 == 0
    if job_type != 0:
        return False
    levels = (word0 >> 3) & 7
    bits16 = (word0 >> 6) & 1
    width = word1 & 0xFFF
    sample_bits = 16 if bits16 else 12
    if width % 16 or not 16 <= width <= params["MAX_COLUMNS"]:
        return False
    if not 1 <= levels <= 4:
        return False
    if bits16 and params["SAMPLE_BITS"] != 16:
        return False
    if word2 % 16 or word3 % 16:
        return False
    row_bytes = 2 * width if bits16 else 3 * width // 2
    if word3 < row_bytes:
        return False
    budget = word4
    if budget != 0 and budget < HEADER_BYTES + CRC_BYTES:
        return False
    if (word5 & 0x1F) > sample_bits + 4:
        return False
    return ring_need(words) <= out_size - 16


def ring_need(words):
    """Ring bytes the worst-case stream of an encode descriptor can take."""
    word0, word1, budget = words[0], words[1], words[4]
    levels = (word0 >> 3) & 7
    bits = 16 if (word0 >> 6) & 1 else 12
    return job.worst_case_stream(word1 & 0xFFF, bits, levels, budget)


def encode_descriptor(tag, width=128, levels=4, bits16=0, filt=0, decode_back=1, irq=1, src=0x80000, stride=None,
                      budget=0, final_plane=0, job_type=0):
    if stride is None:
        stride = 2 * width if bits16 else 3 * width // 2
        stride = -(-stride // 16) * 16
    word0 = job_type | (filt << 2) | (levels << 3) | (bits16 << 6) | (decode_back << 7) | (irq << 8) | (tag << 16)
    return [word0, width, src, stride, budget, final_plane, 0, 0]


def decode_descriptor(tag, strm=0x90000, length=1000, dst=0xA0000, dst_stride=256, irq=0, complete=1):
    word0 = 1 | (irq << 8) | (complete << 9) | (tag << 16)
    return [word0, 0, strm, length, dst, dst_stride, 0, 0]


class Memory:
    def __init__(self):
        self.data = bytearray(MEM_BYTES)

    def write_words(self, addr, words):
        addr %= MEM_BYTES
        self.data[addr:addr + 4 * len(words)] = struct.pack(f"<{len(words)}I", *words)

    def read_words(self, addr, count):
        addr %= MEM_BYTES
        return list(struct.unpack(f"<{count}I", self.data[addr:addr + 4 * count]))


class Bench:
    """Requester and scheduler models around the registers and the queue."""

    def __init__(self, dut, seed, build):
        self.dut = dut
        self.build = build
        self.rng = random.Random(seed)
        self.mem = Memory()
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.clk)
        self.fetch_errors = set()
        self.forced_statuses = deque()
        self.record_errors = set()
        self.fetch_latency = (2, 30)
        self.record_latency = (2, 20)
        self.job_latency = (5, 60)
        self.fetches = []
        self.jobs_seen = []
        self.results = {}
        self.records_written = []
        self.log = []
        self.commits = []
        self.flushes = 0
        self.cycle = 0
        self.next_offset = 0
        self.out_of_reset = False
        self.status_setups = deque()
        self.busy_cycles = 0
        self.bus_drain = 0
        self.bus_drain_limit = 40
        self.bus_held = False
        for name in ("desc_cmd_ready", "desc_data_valid", "desc_data_last", "desc_err", "rec_ready", "rec_done",
                     "rec_err", "job_ready", "ret_valid", "event_ecc_corr", "event_ecc_uncorr", "event_read_error",
                     "event_write_error"):
            getattr(dut, name).value = 0
        dut.desc_data.value = 0
        dut.dma_idle.value = 1
        self.set_ret(None)

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        for _ in range(5):
            await RisingEdge(dut.clk)
        assert int(dut.s_apb_pready.value) == 0, "PREADY must be low in reset"
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        self.out_of_reset = True

    def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        cocotb.start_soon(self.watchdog())
        cocotb.start_soon(self.fetch_model())
        cocotb.start_soon(self.record_model())
        cocotb.start_soon(self.scheduler_model())
        cocotb.start_soon(self.busy_model())
        cocotb.start_soon(self.bus_model())

    async def watchdog(self):
        limit = watchdog_cycles()
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            assert self.cycle < limit, f"watchdog: {limit} cycles"

    async def read(self, addr):
        value = int.from_bytes(await self.apb.read(addr), "little")
        if addr == STATUS:
            self.check_status_read(value)
        return value

    def check_status_read(self, value):
        """STATUS.BUSY of a read equals the expected value in the cycle of the read's setup phase."""
        assert self.status_setups, "a STATUS read without a setup phase seen by the busy model"
        expected = self.status_setups.pop()
        self.status_setups.clear()
        assert value & 1 == expected, f"STATUS {value:#x}: BUSY {value & 1}, expected {expected} at the setup phase"

    async def write(self, addr, value):
        await self.apb.write(addr, value)

    async def wait_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def poll(self, addr, expected, mask=0xFFFFFFFF):
        while (await self.read(addr)) & mask != expected:
            await self.wait_cycles(8)

    async def poll_within(self, addr, expected, cycles, mask=0xFFFFFFFF):
        """Poll until the masked value matches, failing after `cycles` cycles."""
        end = self.cycle + cycles
        while True:
            value = await self.read(addr)
            if value & mask == expected:
                return value
            assert self.cycle < end, f"{addr:#05x} reads {value:#x} after {cycles} cycles, expected {expected:#x}"
            await self.wait_cycles(8)

    # read dma descriptor requester: one command is two beats
    async def fetch_model(self):
        dut = self.dut
        pending = deque()
        beats = deque()
        wait = 0
        while True:
            await FallingEdge(dut.clk)
            dut.desc_cmd_ready.value = self.rng.random() < 0.6

            if not beats and pending and wait == 0:
                addr = pending.popleft()
                words = self.mem.read_words(addr, 8)
                error = addr in self.fetch_errors
                low = sum(w << (32 * i) for i, w in enumerate(words[:4]))
                high = sum(w << (32 * i) for i, w in enumerate(words[4:]))
                beats.extend([(low, 0, 0), (high, 1, int(error))])
                wait = self.rng.randint(0, 2)
            if beats and wait == 0:
                data, last, err = beats[0]
                dut.desc_data_valid.value = 1
                dut.desc_data.value = data
                dut.desc_data_last.value = last
                dut.desc_err.value = err
            else:
                dut.desc_data_valid.value = 0
                dut.desc_err.value = 0
                dut.desc_data_last.value = 0
            if wait:
                wait -= 1
            await ReadOnly()
            if not self.out_of_reset:
                continue
            if dut.desc_cmd_valid.value and dut.desc_cmd_ready.value:
                addr = int(dut.desc_cmd_addr.value)
                assert int(dut.desc_cmd_rows.value) == 1 and int(dut.desc_cmd_bytes.value) == 32
                self.fetches.append(addr)
                self.log.append(("fetch", self.cycle, addr))
                wait = max(wait, self.rng.randint(*self.fetch_latency))
                pending.append(addr)
            if dut.desc_data_valid.value and dut.desc_data_ready.value:
                beats.popleft()

    # write dma record requester
    async def record_model(self):
        dut = self.dut
        inflight = deque()
        while True:
            await FallingEdge(dut.clk)
            dut.rec_ready.value = self.rng.random() < 0.5
            dut.rec_done.value = 0
            dut.rec_err.value = 0
            if inflight and inflight[0][0] <= self.cycle:
                _, addr, data = inflight.popleft()
                error = len(self.records_written) in self.record_errors
                self.log.append(("record", self.cycle, addr, error))
                if error:
                    self.record_errors.discard(len(self.records_written))
                else:
                    self.mem.data[addr:addr + 32] = data.to_bytes(32, "little")
                    self.records_written.append((addr, data))
                dut.rec_done.value = 1
                dut.rec_err.value = int(error)
            await ReadOnly()
            if not self.out_of_reset:
                continue
            if dut.rec_valid.value and dut.rec_ready.value:
                self.log.append(("issue", self.cycle, int(dut.rec_addr.value)))
                due = self.cycle + self.rng.randint(*self.record_latency)
                inflight.append((due, int(dut.rec_addr.value), int(dut.rec_data.value)))
            if dut.out_commit.value:
                self.commits.append(int(dut.out_commit_ptr.value))

    def fetch_events(self):
        """Error beat of a fetch, as sampled at the coming edge."""
        dut = self.dut
        beat = int(dut.desc_data_valid.value) and int(dut.desc_data_ready.value)
        return beat and int(dut.desc_err.value)

    def fetch_wanted(self):
        """CTRL.ENABLE, DQ_TAIL below DQ_SIZE and DQ_HEAD apart from DQ_TAIL, as a STATUS read would see them."""
        regs = self.dut.u_regs
        tail, size = int(regs.dq_tail_reg.value), int(regs.dq_size_reg.value)
        return int(regs.enable_reg.value) and tail < size and int(self.dut.dq_head.value) != tail

    async def busy_model(self):
        """STATUS.BUSY in every cycle, from fetch starts, fetch error beats, the ring indices, HALTED and ABORTING.

        Registers are read half a cycle after the edge that set them, together with the handshakes that the
        next edge samples, so the events of one cycle are applied to the register values of the next. While
        BUSY is 0 the start of a fetch follows from the registers alone. Otherwise a fetch can wait for room,
        and its start is taken from the descriptor command.
        """
        dut = self.dut
        state = None
        error_beat = 0
        must_start = False
        size_writes = (0, 0)
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                state = None
                continue
            dq_head, cq_head = int(dut.dq_head.value), int(dut.cq_head.value)
            halted, aborting = int(dut.halted.value), int(dut.aborting.value)
            halt_code = int(dut.u_regs.halt_code_reg.value)
            if state is not None and halted != state["halted"]:
                self.log.append(("halted", self.cycle, halted))
            if state is None:
                state = {"open": False, "failed": False, "consumed": 0, "dq": dq_head, "cq": cq_head,
                         "halted": halted, "aborting": aborting, "code": halt_code}
            requested = int(dut.desc_cmd_valid.value)
            if must_start:
                assert requested, f"cycle {self.cycle}: BUSY was 0 with a descriptor to fetch, and no fetch started"
            if requested:
                state["open"] = True
            if state["failed"] and halted and (not state["halted"] or halt_code != state["code"]):
                state["open"] = state["failed"] = False
            if error_beat and not aborting:
                state["failed"] = True
            if dq_head != state["dq"] and not size_writes[0]:
                state["consumed"] += 1
                state["open"] = False
            if cq_head != state["cq"] and not size_writes[1]:
                state["consumed"] -= 1
            if state["aborting"] and not aborting:
                state["open"] = state["failed"] = False
            assert state["consumed"] >= 0, "CQ_HEAD advanced past DQ_HEAD"
            state.update(dq=dq_head, cq=cq_head, halted=halted, aborting=aborting, code=halt_code)
            expected = int(state["open"] or state["consumed"] > 0 or bool(aborting))
            assert int(dut.busy.value) == expected, (
                f"cycle {self.cycle}: BUSY {int(dut.busy.value)}, expected {expected} (fetch outstanding "
                f"{state['open']}, consumed without record {state['consumed']}, ABORTING {aborting})")
            self.busy_cycles += expected

            # this cycle's error beat, fetch start and APB phases
            error_beat = self.fetch_events()
            psel, penable, pwrite = (int(getattr(dut, "s_apb_" + name).value) for name in ("psel", "penable",
                                                                                           "pwrite"))
            paddr = int(dut.s_apb_paddr.value) & ~3
            abort_write = psel and penable and pwrite and paddr == CTRL and (int(dut.s_apb_pwdata.value) & 2)
            must_start = not expected and self.fetch_wanted() and not abort_write
            if psel and not penable and not pwrite and paddr == STATUS:
                self.status_setups.append(expected)
            access = psel and penable and pwrite
            size_writes = (int(access and paddr == DQ_SIZE), int(access and paddr == CQ_SIZE))

    async def bus_model(self):
        """Bursts of flushed stages still on the bus after an abort request, which the abort must wait for."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if self.bus_drain:
                self.bus_drain -= 1
            idle = int(self.bus_drain == 0 and not self.bus_held)
            if idle != int(dut.dma_idle.value):
                self.log.append(("idle", self.cycle, idle))
            dut.dma_idle.value = idle

    def set_ret(self, result):
        dut = self.dut
        if result is None:
            dut.ret_valid.value = 0
            return
        dut.ret_valid.value = 1
        for name, value in result.items():
            getattr(dut, "ret_" + name).value = value

    def make_result(self, tag, decode):
        rng = self.rng
        status = rng.choice([OK, OK, OK, TRUNCATED if decode else LOSSLESS_FAULT, READ_ERROR, WRITE_ERROR,
                             CHECK_READ_ERROR if not decode else OK])
        if self.forced_statuses:
            status = self.forced_statuses.popleft()
        length = rng.randint(20, 3000)
        result = {
            "tag": tag, "status": status, "cut": rng.getrandbits(1), "lossless": rng.getrandbits(1),
            "decode_back_ran": rng.getrandbits(1), "offset": 0 if decode else self.next_offset, "length": length,
            "n_top": rng.getrandbits(5), "last_plane": rng.getrandbits(5), "cut_sub": rng.getrandbits(3),
            "crc": rng.getrandbits(32), "max_error": rng.getrandbits(17), "sse": rng.getrandbits(48),
            "corrected": rng.getrandbits(16),
        }
        if not decode and status < 0x10 or status >= 0x20:
            self.next_offset = (self.next_offset + -(-length // 16) * 16) % self.out_size
        return result

    # scheduler: takes jobs, returns results in job order after a delay
    async def scheduler_model(self):
        dut = self.dut
        jobs = deque()
        presenting = None
        while True:
            await FallingEdge(dut.clk)
            dut.job_ready.value = self.rng.random() < 0.7
            if presenting is None and jobs and jobs[0][0] <= self.cycle:
                presenting = jobs.popleft()[1]
            self.set_ret(presenting)
            await ReadOnly()
            if not self.out_of_reset:
                continue
            if dut.sched_flush.value:
                self.flushes += 1
                self.bus_drain = self.rng.randint(0, self.bus_drain_limit)
                jobs.clear()
                presenting = None
                continue
            if dut.ret_valid.value and dut.ret_ready.value:
                presenting = None
            if dut.job_valid.value and dut.job_ready.value:
                tag = int(dut.job_tag.value)
                decode = int(dut.job_decode.value)
                self.jobs_seen.append(tag)
                result = self.make_result(tag, decode)
                self.results[tag] = result
                due = self.cycle + self.rng.randint(*self.job_latency)
                if jobs:
                    due = max(due, jobs[-1][0])
                jobs.append((due, result))

    async def setup_rings(self, dq_size=16, cq_size=16, out_size=0x10000, int_enable=0x3F):
        self.out_size = out_size
        await self.write(DQ_BASE, DQ_ADDR)
        await self.write(DQ_SIZE, dq_size)
        await self.write(CQ_BASE, CQ_ADDR)
        await self.write(CQ_SIZE, cq_size)
        await self.write(OUT_BASE, OUT_ADDR)
        await self.write(OUT_SIZE, out_size)
        await self.write(INT_ENABLE, int_enable)
        self.dq_size = dq_size
        self.cq_size = cq_size

    def place(self, index, words):
        self.mem.write_words(DQ_ADDR + 32 * (index % self.dq_size), words)

    def record(self, index):
        return self.mem.read_words(CQ_ADDR + 32 * (index % self.cq_size), 8)


def expected_record(words, result):
    """Record words from the descriptor and, for a good one, the scheduler's result."""
    tag = words[0] >> 16
    decode = int((words[0] & 3) == 1)
    if result is None:
        return [tag | (DESC_ERROR << 16) | (decode << 24), 0, 0, 0, 0, 0, 0, 0]
    r = result
    if 0x10 <= r["status"] <= 0x1F:
        return [tag | (r["status"] << 16) | (decode << 24), 0, 0, 0, 0, 0, 0, 0]
    return [
        tag | (r["status"] << 16) | (decode << 24) | (r["cut"] << 25) | (r["lossless"] << 26)
        | (r["decode_back_ran"] << 27),
        r["offset"], r["length"], r["n_top"] | (r["last_plane"] << 8) | (r["cut_sub"] << 16), r["crc"],
        r["max_error"], r["sse"] & 0xFFFFFFFF, (r["sse"] >> 32) | (r["corrected"] << 16),
    ]


def aborted_record(words):
    return [(words[0] >> 16) | (ABORTED << 16) | (int((words[0] & 3) == 1) << 24), 0, 0, 0, 0, 0, 0, 0]


def mixed_descriptors(build):
    """Good and bad descriptors, one of each check."""
    small = build == "small"
    out = [
        encode_descriptor(1),
        encode_descriptor(2, job_type=2),
        encode_descriptor(3, width=24),
        decode_descriptor(4),
        encode_descriptor(5, width=0),
        encode_descriptor(6, width=2048 if small else 2064),
        encode_descriptor(7, levels=0),
        encode_descriptor(8, levels=5),
        encode_descriptor(9, bits16=1),
        encode_descriptor(10, src=0x80008),
        encode_descriptor(11, stride=176),
        encode_descriptor(12, stride=192),
        encode_descriptor(13, budget=19),
        encode_descriptor(14, budget=20),
        encode_descriptor(15, final_plane=16),
        encode_descriptor(16, final_plane=17),
        decode_descriptor(17, dst=0xA0004),
        decode_descriptor(18, dst_stride=200),
        encode_descriptor(19, job_type=3),
        encode_descriptor(20, width=1024, levels=1, budget=0),
        encode_descriptor(21, width=2048 if not small else 1024, budget=0x10001),
        encode_descriptor(22, width=512, levels=2, bits16=0 if small else 1, final_plane=20),
        decode_descriptor(23, strm=0x90004),
        encode_descriptor(24, width=16, levels=4, budget=0xFFF0),
    ]
    return out


async def start_bench(dut, seed):
    bench = Bench(dut, seed, build_of_env())
    bench.start()
    await bench.reset()
    return bench


async def run_ring(bench, descriptors, out_size=0x10000, dq_size=32, cq_size=32):
    await bench.setup_rings(dq_size=dq_size, cq_size=cq_size, out_size=out_size)
    for index, words in enumerate(descriptors):
        bench.place(index, words)
    await bench.write(CTRL, 1)
    await bench.write(DQ_TAIL, len(descriptors) % dq_size)


@cocotb.test()
async def register_access(dut):
    """Reset values, read-only and read-write fields, ring configuration rules and unmapped offsets."""
    bench = await start_bench(dut, 1)
    params = BUILD_PARAMS[bench.build]
    build_value = params["LANES"] | (params["SAMPLES_PER_CLOCK"] << 4) | (params["SAMPLE_BITS"] << 8) | (
        params["MAX_COLUMNS"] << 16)
    assert await bench.read(ID) == 0x49435531
    assert await bench.read(VERSION) == 0x00010000
    assert await bench.read(BUILD) == build_value
    for offset in [CTRL, STATUS, INT_STATUS, INT_ENABLE, DQ_BASE, DQ_SIZE, DQ_HEAD, DQ_TAIL, CQ_BASE, CQ_SIZE,
                   CQ_HEAD, CQ_TAIL, OUT_BASE, OUT_SIZE, OUT_WPTR, OUT_RPTR] + COUNTERS:
        assert await bench.read(offset) == 0, f"reset value of {offset:#x}"

    # read-write fields
    await bench.write(INT_ENABLE, 0xFFFFFFFF)
    assert await bench.read(INT_ENABLE) == 0x3F
    await bench.write(DQ_BASE, 0x12345678)
    assert await bench.read(DQ_BASE) == 0x12345670
    await bench.write(DQ_SIZE, 0x00050004)
    assert await bench.read(DQ_SIZE) == 4
    await bench.write(DQ_TAIL, 4)
    assert await bench.read(DQ_TAIL) == 0, "a tail at or past the size is ignored"
    await bench.write(DQ_TAIL, 3)
    assert await bench.read(DQ_TAIL) == 3
    await bench.write(OUT_SIZE, 0x1008)
    assert await bench.read(OUT_SIZE) == 0x1000
    await bench.write(OUT_RPTR, 0x0FFF)
    assert await bench.read(OUT_RPTR) == 0x0FF0
    await bench.write(OUT_RPTR, 0xFFFFFFFF)
    assert await bench.read(OUT_RPTR) == 0xFFFFFFF0
    await bench.write(CQ_TAIL, 0x12345)
    assert await bench.read(CQ_TAIL) == 0x2345

    # read-only registers ignore writes
    for offset in [ID, VERSION, BUILD, STATUS, DQ_HEAD, CQ_HEAD, OUT_WPTR]:
        before = await bench.read(offset)
        await bench.write(offset, 0xA5A5A5A5)
        assert await bench.read(offset) == before

    # ring configuration is frozen while enabled
    await bench.write(CTRL, 1)
    assert await bench.read(CTRL) == 1
    await bench.write(DQ_BASE, 0x2000)
    await bench.write(CQ_SIZE, 9)
    assert await bench.read(DQ_BASE) == 0x12345670
    assert await bench.read(CQ_SIZE) == 0
    await bench.write(CTRL, 0)

    # unmapped offsets
    for offset in [0x00C, 0x06C, 0x070, 0x100, 0xFFC, 0x00E]:
        assert int.from_bytes(await bench.apb.read(offset, error_expected=True), "little") == 0
        await bench.apb.write(offset, 0xFFFFFFFF, error_expected=True)
    assert await bench.read(INT_ENABLE) == 0x3F

    # paddr[1:0] are ignored
    assert await bench.read(ID | 2) == 0x49435531
    await bench.write(INT_ENABLE | 1, 0x5)
    assert await bench.read(INT_ENABLE) == 0x5


@cocotb.test()
async def counter_and_interrupt_collisions(dut):
    """A counter write clears it while an event in the same cycle counts; a W1C loses to a set in the same cycle."""
    bench = await start_bench(dut, 2)
    await bench.write(INT_ENABLE, INT_ECC_CORR)

    # events on every cycle around the clearing write
    async def events(cycles):
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            dut.event_ecc_corr.value = 3
        await FallingEdge(dut.clk)
        dut.event_ecc_corr.value = 0

    await events(10)
    assert await bench.read(CNT_ECC_CORR) == 30
    assert int(dut.irq.value) == 1
    task = cocotb.start_soon(events(40))
    await bench.wait_cycles(5)
    await bench.write(CNT_ECC_CORR, 0)
    await bench.write(INT_STATUS, INT_ECC_CORR)
    assert (await bench.read(INT_STATUS)) & INT_ECC_CORR, "a set in the same cycle as the clear wins"
    await task
    value = await bench.read(CNT_ECC_CORR)
    assert value % 3 == 0 and 0 < value < 120, value
    await bench.write(INT_STATUS, INT_ECC_CORR)
    await bench.wait_cycles(2)
    assert await bench.read(INT_STATUS) == 0
    assert int(dut.irq.value) == 0

    # exact cycle: the event of the write cycle counts after the clear
    await FallingEdge(dut.clk)
    dut.s_apb_psel.value = 1
    dut.s_apb_paddr.value = CNT_ECC_CORR
    dut.s_apb_pwrite.value = 1
    dut.s_apb_pwdata.value = 0
    await FallingEdge(dut.clk)
    dut.s_apb_penable.value = 1
    dut.event_ecc_corr.value = 2
    await FallingEdge(dut.clk)
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 0
    dut.event_ecc_corr.value = 0
    assert await bench.read(CNT_ECC_CORR) == 2

    # several events in one cycle
    dut.event_read_error.value = 4
    await bench.wait_cycles(4)
    dut.event_read_error.value = 0
    assert await bench.read(CNT_RD_ERR) == 16


@cocotb.test()
async def counter_clear_beside_counting(dut):
    """A clearing write of one counter loads that clock's events into it and leaves the other counters counting."""
    bench = await start_bench(dut, 4)
    driven = {"event_ecc_corr": 1, "event_ecc_uncorr": 2, "event_read_error": 3, "event_write_error": 4}
    counted = dict(zip(COUNTERS[:4], driven.values()))
    cycles, clear_at = 12, 5

    # events on every one of `cycles` rising edges, with the access phase of a write to `offset` on edge `clear_at`
    async def window(offset):
        for edge in range(cycles):
            await FallingEdge(dut.clk)
            for name, count in driven.items():
                getattr(dut, name).value = count
            if offset is not None and edge == clear_at - 1:
                dut.s_apb_psel.value = 1
                dut.s_apb_paddr.value = offset
                dut.s_apb_pwrite.value = 1
                dut.s_apb_pwdata.value = 0xFFFFFFFF
            if offset is not None and edge == clear_at:
                dut.s_apb_penable.value = 1
            if offset is not None and edge == clear_at + 1:
                dut.s_apb_psel.value = 0
                dut.s_apb_penable.value = 0
                dut.s_apb_pwrite.value = 0
        await FallingEdge(dut.clk)
        for name in driven:
            getattr(dut, name).value = 0

    async def read_all():
        return {offset: await bench.read(offset) for offset in COUNTERS}

    await window(None)
    expected = {offset: counted.get(offset, 0) * cycles for offset in COUNTERS}
    assert await read_all() == expected

    # every counter cleared in turn, the job counters while they hold 0
    for offset in COUNTERS:
        await window(offset)
        for other in COUNTERS:
            expected[other] += counted.get(other, 0) * cycles
        expected[offset] = counted.get(offset, 0) * (cycles - clear_at)
        seen = await read_all()
        assert seen == expected, f"clear of 0x{offset:03x}: {seen}, expected {expected}"


@cocotb.test()
async def descriptor_checks_and_record_order(dut):
    """Every check rejects its descriptor with DESC_ERROR; good jobs reach the scheduler; records keep ring order."""
    bench = await start_bench(dut, 3)
    out_size = 0x10000
    descriptors = mixed_descriptors(bench.build)
    await run_ring(bench, descriptors, out_size=out_size)
    await bench.poll(CQ_HEAD, len(descriptors))
    await bench.poll(STATUS, 0, mask=1)

    good = [descriptor_ok(words, bench.build, out_size) for words in descriptors]
    assert any(good) and not all(good)
    assert bench.jobs_seen == [words[0] >> 16 for words, ok in zip(descriptors, good) if ok]
    done = failed = 0
    for index, (words, ok) in enumerate(zip(descriptors, good)):
        result = bench.results[words[0] >> 16] if ok else None
        record = bench.record(index)
        assert record == expected_record(words, result), f"record {index} (tag {words[0] >> 16}): {record}"
        status = (record[0] >> 16) & 0xFF
        done += status < 0x10
        failed += status >= 0x10
    assert [addr for addr, _ in bench.records_written] == [CQ_ADDR + 32 * i for i in range(len(descriptors))]
    assert await bench.read(CNT_DONE) == done
    assert await bench.read(CNT_FAILED) == failed
    assert await bench.read(DQ_HEAD) == len(descriptors)
    assert await bench.read(OUT_WPTR) == bench.next_offset
    assert bench.commits and bench.commits[-1] == bench.next_offset
    status = await bench.read(INT_STATUS)
    assert status & INT_DONE and status & INT_SEG_FAIL, hex(status)
    assert int(dut.irq.value) == 1
    await bench.write(INT_STATUS, 0x3F)
    await bench.wait_cycles(2)
    assert int(dut.irq.value) == 0
    assert bench.fetches == [DQ_ADDR + 32 * i for i in range(len(descriptors))]


@cocotb.test()
async def failed_result_fields(dut):
    """A failed segment's record keeps only tag, status and decode-job bit, whatever fields the scheduler returns."""
    bench = await start_bench(dut, 11)
    statuses = [READ_ERROR, WRITE_ERROR, ECC_ERROR, OK, CHECK_ECC_ERROR, CHECK_STREAM_ERROR, CHECK_READ_ERROR,
                LOSSLESS_FAULT, READ_ERROR, WRITE_ERROR, HEADER_ERROR, STREAM_ERROR, ECC_ERROR, TRUNCATED]
    descriptors = [encode_descriptor(700 + i) if i < 8 else decode_descriptor(700 + i) for i in range(len(statuses))]
    bench.forced_statuses.extend(statuses)
    await run_ring(bench, descriptors)
    await bench.poll(CQ_HEAD, len(descriptors))
    await bench.poll(STATUS, 0, mask=1)

    for index, words in enumerate(descriptors):
        result = bench.results[words[0] >> 16]
        assert result["status"] == statuses[index]
        record = bench.record(index)
        assert record == expected_record(words, result), f"record {index} (status {statuses[index]:#x}): {record}"
        if 0x10 <= statuses[index] <= 0x1F:
            assert record[0] >> 25 == 0 and record[1:] == [0] * 7
    assert await bench.read(CNT_FAILED) == sum(0x10 <= status for status in statuses)
    assert await bench.read(OUT_WPTR) == bench.next_offset
    assert bench.commits and bench.commits[-1] == bench.next_offset


@cocotb.test()
async def ring_fit(dut):
    """The worst-case stream of an unbudgeted descriptor must fit the output ring less 16 bytes."""
    bench = await start_bench(dut, 4)
    params = BUILD_PARAMS[bench.build]
    cases = []
    for width, levels, bits16 in [(128, 4, 0), (2048, 4, 1), (1024, 1, 0), (48, 4, 0), (80, 3, 1), (16, 2, 0),
                                  (1008, 4, 0), (336, 1, 1), (32, 4, 0), (32, 4, 1)]:
        if width > params["MAX_COLUMNS"] or (bits16 and params["SAMPLE_BITS"] != 16):
            continue
        cases.append((width, levels, bits16))
    tag = 0
    descriptors = []
    for width, levels, bits16 in cases:
        for budget in (0, 0x1234):
            words = encode_descriptor(0, width=width, levels=levels, bits16=bits16, budget=budget)
            # both sides of the smallest ring that holds the stream
            limit = ring_need(words) + 16
            for size_case in (limit - 16, limit):
                tag += 1
                descriptors.append((size_case, encode_descriptor(tag, width=width, levels=levels, bits16=bits16,
                                                                 budget=budget)))
    # one ring size per job, so each job reconfigures the rings while disabled
    for out_size, words in descriptors:
        await bench.write(CTRL, 0)
        await bench.setup_rings(dq_size=4, cq_size=4, out_size=out_size)
        bench.mem.data[CQ_ADDR:CQ_ADDR + 32] = bytes(32)
        bench.place(0, words)
        await bench.write(CTRL, 1)
        await bench.write(DQ_TAIL, 1)
        await bench.poll(CQ_HEAD, 1)
        await bench.poll(STATUS, 0, mask=1)
        record = bench.record(0)
        ok = descriptor_ok(words, bench.build, out_size)
        status = (record[0] >> 16) & 0xFF
        assert (status != DESC_ERROR) == ok, f"ring {out_size:#x} descriptor {words}: status {status:#x}"
        assert record[0] & 0xFFFF == words[0] >> 16


@cocotb.test()
async def fetch_error_halts(dut):
    """A fetch error halts with code 1, does not consume the descriptor, and re-enabling fetches it again."""
    bench = await start_bench(dut, 5)
    descriptors = [encode_descriptor(100 + i) for i in range(6)]
    bench.fetch_errors.add(DQ_ADDR + 32 * 3)
    await run_ring(bench, descriptors)
    await bench.poll(STATUS, 0x102, mask=0xF02)
    await bench.poll(CQ_HEAD, 3)
    await bench.poll(STATUS, 0x102, mask=0xF03)
    assert await bench.read(DQ_HEAD) == 3
    assert await bench.read(CTRL) == 0, "a halt clears ENABLE"
    assert (await bench.read(INT_STATUS)) & INT_HALT
    assert bench.jobs_seen == [100, 101, 102]
    bench.fetch_errors.clear()
    await bench.write(CTRL, 0)
    await bench.write(CTRL, 1)
    assert (await bench.read(STATUS)) & 0xF02 == 0
    await bench.poll(CQ_HEAD, 6)
    assert bench.jobs_seen == [100 + i for i in range(6)]
    for index, words in enumerate(descriptors):
        assert bench.record(index) == expected_record(words, bench.results[words[0] >> 16])


@cocotb.test()
async def completion_ring_full(dut):
    """Records stall while the completion ring is full and resume when software advances its tail."""
    bench = await start_bench(dut, 6)
    descriptors = [encode_descriptor(200 + i) if i % 3 else encode_descriptor(200 + i, width=8) for i in range(7)]
    await run_ring(bench, descriptors, cq_size=4)
    await bench.poll(CQ_HEAD, 3)
    await bench.wait_cycles(400)
    assert await bench.read(CQ_HEAD) == 3
    assert len(bench.records_written) == 3
    await bench.write(CQ_TAIL, 3)
    await bench.poll(CQ_HEAD, 2)
    await bench.wait_cycles(400)
    assert len(bench.records_written) == 6
    await bench.write(CQ_TAIL, 2)
    await bench.poll(CQ_HEAD, 3)
    await bench.poll(STATUS, 0, mask=1)
    expected = []
    for words in descriptors:
        ok = descriptor_ok(words, bench.build, 0x10000)
        expected.append(expected_record(words, bench.results[words[0] >> 16] if ok else None))
    written = [[(data >> (32 * i)) & 0xFFFFFFFF for i in range(8)] for _, data in bench.records_written]
    assert written == expected
    assert [addr for addr, _ in bench.records_written] == [CQ_ADDR + 32 * (i % 4) for i in range(7)]


@cocotb.test()
async def record_write_error(dut):
    """A record write error halts with code 2 without advancing CQ_HEAD; re-enabling writes the record again."""
    bench = await start_bench(dut, 7)
    descriptors = [encode_descriptor(300 + i) for i in range(5)]
    bench.record_errors.add(2)
    await run_ring(bench, descriptors)
    await bench.poll(STATUS, 0x202, mask=0xF02)
    await bench.wait_cycles(300)
    assert await bench.read(CQ_HEAD) == 2
    assert (await bench.read(STATUS)) & 1 == 1, "BUSY while the queue is halted on an unwritten record"
    assert await bench.read(CTRL) == 0, "a halt clears ENABLE"
    assert (await bench.read(INT_STATUS)) & INT_HALT
    await bench.write(CTRL, 1)
    await bench.poll(CQ_HEAD, 5)
    await bench.poll(STATUS, 0, mask=0xF03)
    for index, words in enumerate(descriptors):
        assert bench.record(index) == expected_record(words, bench.results[words[0] >> 16])


@cocotb.test()
async def abort_after_record_error(dut):
    """A record held by a write error is replaced by an ABORTED record when software aborts instead of retrying."""
    bench = await start_bench(dut, 10)
    descriptors = [encode_descriptor(600 + i) for i in range(4)]
    bench.record_errors.add(1)
    await run_ring(bench, descriptors)
    await bench.poll(STATUS, 0x202, mask=0xF02)
    await bench.wait_cycles(200)
    assert await bench.read(CQ_HEAD) == 1
    await bench.write(CTRL, 2)
    await bench.poll(STATUS, 0x302, mask=0xF07)
    head = await bench.read(DQ_HEAD)
    assert await bench.read(CQ_HEAD) == head
    assert bench.record(0) == expected_record(descriptors[0], bench.results[600])
    for index in range(1, head):
        assert bench.record(index) == aborted_record(descriptors[index]), f"record {index}"


@cocotb.test()
async def abort_with_jobs_in_flight(dut):
    """Abort writes ABORTED records in order for every consumed unfinished descriptor, then halts with code 3."""
    bench = await start_bench(dut, 8)
    bench.job_latency = (400, 800)
    descriptors = [encode_descriptor(400 + i) if i != 2 else encode_descriptor(400 + i, levels=7)
                   for i in range(6)]
    await run_ring(bench, descriptors)
    await bench.poll(CQ_HEAD, 1)
    await bench.wait_cycles(20)
    await bench.write(CTRL, 3)
    await bench.poll(STATUS, 0x302, mask=0xF07)
    assert await bench.read(CTRL) == 0
    head = await bench.read(DQ_HEAD)
    assert await bench.read(CQ_HEAD) == head
    assert bench.flushes == 1
    finished = 0
    for index in range(head):
        words = descriptors[index]
        record = bench.record(index)
        if record != aborted_record(words):
            assert finished == index, "an ABORTED record is followed by a finished one"
            ok = descriptor_ok(words, bench.build, 0x10000)
            assert record == expected_record(words, bench.results[words[0] >> 16] if ok else None)
            finished += 1
    assert finished >= 1 and finished < head
    assert (await bench.read(INT_STATUS)) & INT_HALT

    # re-enable and run the rest
    await bench.write(CTRL, 1)
    assert (await bench.read(STATUS)) & 0xF02 == 0
    bench.job_latency = (5, 20)
    await bench.poll(CQ_HEAD, len(descriptors))
    for index in range(head, len(descriptors)):
        words = descriptors[index]
        ok = descriptor_ok(words, bench.build, 0x10000)
        assert bench.record(index) == expected_record(words, bench.results[words[0] >> 16] if ok else None)


@cocotb.test()
async def abort_during_fetch(dut):
    """A descriptor whose fetch is outstanding at the abort is not consumed."""
    bench = await start_bench(dut, 9)
    bench.fetch_latency = (150, 150)
    descriptors = [encode_descriptor(500 + i) for i in range(3)]
    await run_ring(bench, descriptors)
    while not bench.fetches:
        await bench.wait_cycles(1)
    await bench.write(CTRL, 2)
    dut._log.info("abort at cycle %d, fetches %s", bench.cycle, bench.fetches)
    await bench.poll(STATUS, 0x302, mask=0xF07)
    dut._log.info("halted at cycle %d", bench.cycle)
    assert await bench.read(DQ_HEAD) == 0
    assert await bench.read(CQ_HEAD) == 0
    assert not bench.records_written
    bench.fetch_latency = (2, 10)
    await bench.wait_cycles(200)
    await bench.write(CTRL, 1)
    await bench.poll(CQ_HEAD, 3)
    for index, words in enumerate(descriptors):
        assert bench.record(index) == expected_record(words, bench.results[words[0] >> 16])


@cocotb.test()
async def enable_write_in_halt_cycle(dut):
    """ENABLE written from 0 to 1 in the cycle the queue halts stays 0, the halt stands and nothing is fetched."""
    bench = await start_bench(dut, 10)
    bench.fetch_latency = (40, 40)
    descriptors = [encode_descriptor(600 + i) for i in range(3)]
    bench.fetch_errors.add(DQ_ADDR)
    await run_ring(bench, descriptors)
    while not bench.fetches:
        await bench.wait_cycles(1)
    await bench.write(CTRL, 0)

    # the failing last beat is seen one cycle before halt_set, so the setup phase goes out in that cycle
    while True:
        await FallingEdge(dut.clk)
        await ReadOnly()
        if int(dut.u_job_queue.halt_event.value):
            break
    await Timer(100, unit="ps")
    dut.s_apb_paddr.value = CTRL
    dut.s_apb_pwdata.value = 1
    dut.s_apb_pwrite.value = 1
    dut.s_apb_pstrb.value = 0xF
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    await FallingEdge(dut.clk)
    dut.s_apb_penable.value = 1
    await ReadOnly()
    assert int(dut.u_regs.halt_set.value) and int(dut.u_regs.enable_set.value), "write missed the halt cycle"
    await FallingEdge(dut.clk)
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 0

    fetches = len(bench.fetches)
    assert await bench.read(CTRL) == 0, "the halt clears ENABLE over a write in the same cycle"
    assert (await bench.read(STATUS)) & 0xF02 == 0x102
    await bench.wait_cycles(300)
    assert len(bench.fetches) == fetches, "a descriptor was fetched after the halt"
    assert await bench.read(DQ_HEAD) == 0

    bench.fetch_errors.clear()
    await bench.write(CTRL, 1)
    await bench.poll(CQ_HEAD, 3)
    for index, words in enumerate(descriptors):
        assert bench.record(index) == expected_record(words, bench.results[words[0] >> 16])


async def apb_burst(bench, transfers):
    """APB transfers driven back to back, a setup phase right after each access phase.

    Each transfer is (address, value) for a write or (address, None) for a read; returns the read values.
    STATUS reads are checked against the busy model.
    """
    dut = bench.dut
    values = []
    await FallingEdge(dut.clk)
    for addr, value in transfers:
        dut.s_apb_paddr.value = addr
        dut.s_apb_pwrite.value = int(value is not None)
        dut.s_apb_pwdata.value = value or 0
        dut.s_apb_pstrb.value = 0xF
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        await FallingEdge(dut.clk)
        dut.s_apb_penable.value = 1
        await ReadOnly()
        if value is None:
            values.append(int(dut.s_apb_prdata.value))
            if addr == STATUS:
                bench.check_status_read(values[-1])
        await FallingEdge(dut.clk)
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 0
    return values


@cocotb.test()
async def busy_from_fetch_to_record(dut):
    """BUSY rises in the cycle after a fetch starts, outlives ENABLE and falls with the last record."""
    bench = await start_bench(dut, 12)
    bench.fetch_latency = (150, 150)
    bench.job_latency = (5, 10)
    descriptors = [encode_descriptor(800 + i) for i in range(3)]
    assert (await bench.read(STATUS)) & 1 == 0, "BUSY after reset"
    await bench.setup_rings(dq_size=32, cq_size=32)
    for index, words in enumerate(descriptors):
        bench.place(index, words)
    await bench.write(CTRL, 1)

    # the tail is used from the cycle after the write, the fetch starts there and BUSY follows a cycle later
    first, second = await apb_burst(bench, [(DQ_TAIL, 1), (STATUS, None), (STATUS, None)])
    assert (first & 1, second & 1) == (0, 1), f"STATUS reads {first:#x} and {second:#x} after the tail write"
    await bench.poll(CQ_HEAD, 1)
    await bench.poll(STATUS, 0, mask=1)

    # ENABLE cleared right after a fetch starts: the fetch still goes out and BUSY holds until its record
    fetches = len(bench.fetches)
    busy = await apb_burst(bench, [(DQ_TAIL, 3), (CTRL, 0), (STATUS, None)])
    assert busy[0] & 1 == 1, "clearing ENABLE cleared BUSY with a fetch started"
    await bench.poll(STATUS, 0, mask=1)
    assert len(bench.fetches) == fetches + 1, "a fetch started before the clear did not go out"
    assert await bench.read(DQ_HEAD) == 2
    assert await bench.read(CQ_HEAD) == 2, "BUSY fell before the record of the last consumed descriptor"
    await bench.wait_cycles(400)
    assert len(bench.fetches) == fetches + 1, "a fetch went out after BUSY fell with ENABLE clear"

    # consumed descriptors keep BUSY up after ENABLE is cleared
    bench.job_latency = (400, 400)
    await bench.write(CTRL, 1)
    await bench.poll(DQ_HEAD, 3)
    await bench.write(CTRL, 0)
    assert (await bench.read(STATUS)) & 1 == 1, "clearing ENABLE cleared BUSY"
    await bench.poll(CQ_HEAD, 3)
    assert (await bench.read(STATUS)) & 1 == 0
    for index, words in enumerate(descriptors):
        assert bench.record(index) == expected_record(words, bench.results[words[0] >> 16])


@cocotb.test()
async def abort_waits_for_bus(dut):
    """ABORTING holds, and no ABORTED record starts, until the bursts of flushed stages have left the bus."""
    bench = await start_bench(dut, 13)
    bench.job_latency = (400, 800)
    descriptors = [encode_descriptor(900 + i) for i in range(3)]
    await run_ring(bench, descriptors)
    await bench.poll(DQ_HEAD, 3)
    bench.bus_held = True
    await bench.write(CTRL, 2)
    await bench.wait_cycles(300)
    assert (await bench.read(STATUS)) & 0xF07 == 0x005, "the abort ended with bursts on the bus"
    assert not [entry for entry in bench.log if entry[0] == "issue"], "an ABORTED record went out before the bursts"
    assert await bench.read(CQ_HEAD) == 0
    bench.bus_held = False
    await bench.poll(STATUS, 0x302, mask=0xF07)
    assert await bench.read(CQ_HEAD) == 3
    for index, words in enumerate(descriptors):
        assert bench.record(index) == aborted_record(words), f"record {index}"
    idle = max(cycle for kind, cycle, *rest in bench.log if kind == "idle" and rest[0] == 1)
    issue = min(cycle for kind, cycle, *_ in bench.log if kind == "issue")
    dut._log.info("bus idle at cycle %d, first ABORTED record issued at cycle %d", idle, issue)
    assert issue > idle


def record_slots(bench, kind):
    """Completion-ring slots of the logged record events of one kind, in order."""
    return [(entry[2] - CQ_ADDR) // 32 for entry in bench.log if entry[0] == kind]


async def failed_abort_then_enable(bench, descriptors, consumed):
    """After an abort ended by a failed write of record 0: nothing more is written until ENABLE, then the
    ABORTED records of the first `consumed` descriptors are written from slot 0 before the next fetch."""
    assert await bench.read(CTRL) == 0, "the halt clears ENABLE"
    assert (await bench.read(INT_STATUS)) & INT_HALT
    assert await bench.read(CQ_HEAD) == 0
    fetches = len(bench.fetches)
    written = len(bench.records_written)
    await bench.wait_cycles(400)
    assert (await bench.read(STATUS)) & 0xF07 == 0x203
    assert len(bench.records_written) == written and len(bench.fetches) == fetches

    # two more descriptors queued while halted
    await bench.write(DQ_TAIL, len(descriptors))
    bench.job_latency = (5, 20)
    bench.record_latency = (2, 20)
    await bench.wait_cycles(100)
    assert len(bench.fetches) == fetches, "a halted queue fetched"
    enabled = bench.cycle
    await bench.write(CTRL, 1)
    assert (await bench.read(STATUS)) & 0xF06 == 0, "ENABLE clears HALTED and HALT_CODE"
    await bench.poll_within(CQ_HEAD, len(descriptors), 20000)
    await bench.poll_within(STATUS, 0, 2000, mask=0xF07)

    for index, words in enumerate(descriptors):
        if index < consumed:
            expected = aborted_record(words)
        else:
            expected = expected_record(words, bench.results[words[0] >> 16])
        assert bench.record(index) == expected, f"record {index}"
    assert [addr for addr, _ in bench.records_written] == [CQ_ADDR + 32 * i for i in range(len(descriptors))]
    last_aborted = max(cycle for kind, cycle, *rest in bench.log if kind == "record" and not rest[1]
                       and (rest[0] - CQ_ADDR) // 32 == consumed - 1)
    first_fetch = min(cycle for kind, cycle, *_ in bench.log if kind == "fetch" and cycle >= enabled)
    assert first_fetch > last_aborted, "a descriptor was fetched before the ABORTED records were written"


@cocotb.test()
async def abort_record_error_ends_abort(dut):
    """A failed ABORTED record write ends the abort: HALT_CODE 2 once the bus is idle, ABORTING and ENABLE clear."""
    bench = await start_bench(dut, 14)
    bench.job_latency = (3000, 3000)
    descriptors = [encode_descriptor(1000 + i) for i in range(5)]
    await bench.setup_rings(dq_size=32, cq_size=32)
    for index, words in enumerate(descriptors):
        bench.place(index, words)
    await bench.write(CTRL, 1)
    await bench.write(DQ_TAIL, 3)
    await bench.poll(DQ_HEAD, 3)
    bench.record_errors.add(0)
    bench.bus_held = True
    await bench.write(CTRL, 2)
    await bench.wait_cycles(50)
    bench.bus_held = False
    await bench.poll_within(STATUS, 0x203, 2000, mask=0xF07)
    failed = [cycle for kind, cycle, *rest in bench.log if kind == "record" and rest[1]]
    assert len(failed) == 1 and record_slots(bench, "issue") == [0]
    halted = [cycle for kind, cycle, *rest in bench.log if kind == "halted" and rest[0]]
    dut._log.info("failed record response at cycle %d, HALTED from cycle %s", failed[0], halted)
    await failed_abort_then_enable(bench, descriptors, consumed=3)


@cocotb.test()
async def abort_meets_failing_record(dut):
    """A record whose write started before the abort and fails also ends it with HALT_CODE 2; it is written
    again as ABORTED, because the abort drops its stream."""
    bench = await start_bench(dut, 15)
    bench.job_latency = (5, 10)
    bench.record_latency = (300, 300)
    descriptors = [encode_descriptor(1100 + i) for i in range(4)]
    await bench.setup_rings(dq_size=32, cq_size=32)
    for index, words in enumerate(descriptors):
        bench.place(index, words)
    await bench.write(CTRL, 1)
    await bench.write(DQ_TAIL, 1)
    while not record_slots(bench, "issue"):
        await bench.wait_cycles(1)
    bench.job_latency = (3000, 3000)
    await bench.write(DQ_TAIL, 2)
    await bench.poll(DQ_HEAD, 2)
    bench.record_errors.add(0)
    assert not record_slots(bench, "record"), "record 0 answered before the abort"
    bench.bus_held = True
    await bench.write(CTRL, 2)
    while not record_slots(bench, "record"):
        await bench.wait_cycles(1)
    await bench.wait_cycles(100)
    assert (await bench.read(STATUS)) & 0xF07 == 0x005, "the abort ended with bursts on the bus"
    bench.bus_held = False
    await bench.poll_within(STATUS, 0x203, 2000, mask=0xF07)
    assert record_slots(bench, "issue") == [0]
    await failed_abort_then_enable(bench, descriptors, consumed=2)


@cocotb.test()
async def reset_of_one_edge_while_busy(dut):
    """rst_n low for a single clock edge while BUSY is 1 returns every register to its reset value."""
    bench = await start_bench(dut, 16)
    bench.job_latency = (3000, 3000)
    await run_ring(bench, [encode_descriptor(1200)])
    await bench.poll(DQ_HEAD, 1)
    assert (await bench.read(STATUS)) & 1 == 1
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await bench.wait_cycles(20)
    for offset in [CTRL, STATUS, INT_STATUS, DQ_SIZE, DQ_HEAD, DQ_TAIL, CQ_SIZE, CQ_HEAD, OUT_WPTR]:
        assert await bench.read(offset) == 0, f"{offset:#05x} after a reset of one edge"


@pytest.mark.parametrize("build", ["large", "small"])
def test_regs(build):
    sources = [RTL / name for name in ("icu_fifo.v", "icu_regs.v", "icu_desc_check.v", "icu_job_queue.v")]
    sources.append(Path(__file__).resolve().parent / "icu_ctrl_tb.v")
    run(
        name=f"regs_{build}",
        toplevel="icu_ctrl_tb",
        sources=sources,
        test_module="test_regs",
        module_dir=Path(__file__).resolve().parent,
        parameters=BUILD_PARAMS[build],
        extra_env={"ICU_BUILD": build},
        timeout_cycles=400000,
    )
