"""Compares every record, output-ring byte and decoded sample with the job's expectation."""

import numpy as np

from . import spec
from .samples import ROWS, read_segment


class Scoreboard:
    def __init__(self, env):
        self.env = env
        self.checked = 0
        self.records = []

    def check(self, job, driver):
        env = self.env
        rec = job.record
        exp = job.expected
        self.records.append(rec)
        self.checked += 1
        where = f"tag {job.tag:#x} ({job.kind})"
        if rec.tag != job.tag:
            env.error(f"record order: got tag {rec.tag:#x}, expected {where}")
            return
        if getattr(job, "allow_abort", False) and rec.status == spec.ST_ABORTED:
            env.check(rec.decode_job == int(job.kind == "decode"), f"{where}: ABORTED record decode-job bit")
            return
        env.check(rec.status == exp.status, f"{where}: status 0x{rec.status:02x}, expected 0x{exp.status:02x}")
        env.check(rec.reserved == 0, f"{where}: record word 0 bits 31:28 are {rec.reserved:#x}")
        for name, value in exp.fields.items():
            seen = getattr(rec, name)
            env.check(seen == value, f"{where}: record {name} = {seen:#x}, expected {value:#x}")

        if job.kind == "encode":
            self._check_encode(job, driver, where)
        else:
            self._check_decode(job, driver, where)

    def _check_encode(self, job, driver, where):
        env = self.env
        rec = job.record
        exp = job.expected
        committed = rec.status < 0x10 or 0x20 <= rec.status < 0x30
        if not committed or exp.stream is None:
            return
        env.check(rec.offset == job.ring_offset,
                  f"{where}: stream offset 0x{rec.offset:x}, software expects 0x{job.ring_offset:x}")
        env.check(rec.offset % 16 == 0, f"{where}: stream offset 0x{rec.offset:x} not 16-byte aligned")
        got = job.ring_stream or b""
        if got != exp.stream:
            first = next((k for k in range(min(len(got), len(exp.stream))) if got[k] != exp.stream[k]),
                         min(len(got), len(exp.stream)))
            env.error(f"{where}: output ring differs from the model stream at byte {first} "
                      f"(ring {len(got)} bytes, model {len(exp.stream)} bytes)")
        pad = getattr(job, "ring_pad", b"")
        env.check(not any(pad), f"{where}: bytes past the stream end in its last beat are not zero")

    def _check_decode(self, job, driver, where):
        env = self.env
        exp = job.expected
        mem = env.mem
        dest_lo = job.dest_addr
        dest_hi = job.dest_addr + job.dest_region
        writes = mem.writes_in(dest_lo, dest_hi, since=job.writes_before)
        over_read = spec.roundup16(job.length)
        late_reads = mem.reads_in(job.stream_addr + over_read, job.stream_addr + job.stream_region,
                                  since=job.reads_before)
        env.check(not late_reads, f"{where}: read past the {job.length} available bytes at "
                                  f"0x{late_reads[0].addr if late_reads else 0:08x}")
        if exp.samples is None:
            # a write error or an uncorrectable reconstruction word ends a decode job after some rows went out
            partial = exp.status in (spec.ST_WRITE_ERROR, spec.ST_ECC_ERROR) or getattr(job, "partial_writes", False)
            if not partial:
                env.check(not writes, f"{where}: {len(writes)} write bursts at the destination of a failed decode")
            return
        width = exp.samples.shape[1]
        bits = job.dest_bits
        got = read_segment(mem, job.dest_addr, job.dest_stride, width, bits)
        if not np.array_equal(got, exp.samples):
            bad = np.argwhere(got != exp.samples)
            r, c = bad[0]
            env.error(f"{where}: {len(bad)} decoded samples differ, first at row {r} column {c}: "
                      f"{got[r, c]} instead of {exp.samples[r, c]}")
        row_len = spec.row_bytes(width, bits)
        for r in range(ROWS):
            lo = r * job.dest_stride + row_len
            hi = (r + 1) * job.dest_stride
            if mem.read(job.dest_addr + lo, hi - lo) != job.dest_canary[lo:hi]:
                env.error(f"{where}: bytes between row {r}'s end and the stride were written")
                break
        tail = ROWS * job.dest_stride
        if mem.read(job.dest_addr + tail, job.dest_region - tail) != job.dest_canary[tail:job.dest_region]:
            env.error(f"{where}: bytes past the destination's last row were written")
