"""Software driver: descriptor ring, completion ring and output ring, used the way payload software uses them."""

from collections import deque
from dataclasses import dataclass, field

import numpy as np

from . import expect, spec
from .samples import ROWS, pack_segment

DQ_BASE = 0x0000_1000
CQ_BASE = 0x0000_8000
OUT_BASE = 0x0010_0000
HEAP_BASE = 0x0030_0000
HEAP_END = 0x00FF_0000


@dataclass
class Record:
    raw: bytes
    tag: int
    status: int
    decode_job: int
    cut: int
    lossless: int
    decode_back: int
    reserved: int
    offset: int
    length: int
    n_top: int
    last_plane: int
    cut_sub: int
    crc: int
    max_err: int
    sse: int
    corrected: int
    cycle: int = 0

    @classmethod
    def parse(cls, raw, cycle=0):
        w = [int.from_bytes(raw[4 * k:4 * k + 4], "little") for k in range(8)]
        return cls(raw=bytes(raw), tag=w[0] & 0xFFFF, status=w[0] >> 16 & 0xFF, decode_job=w[0] >> 24 & 1,
                   cut=w[0] >> 25 & 1, lossless=w[0] >> 26 & 1, decode_back=w[0] >> 27 & 1, reserved=w[0] >> 28,
                   offset=w[1], length=w[2], n_top=w[3] & 0x1F, last_plane=w[3] >> 8 & 0x1F,
                   cut_sub=w[3] >> 16 & 7, crc=w[4], max_err=w[5] & 0x1FFFF, sse=w[6] | (w[7] & 0xFFFF) << 32,
                   corrected=w[7] >> 16, cycle=cycle)


@dataclass
class Job:
    kind: str
    tag: int
    irq: bool = True
    # encode
    samples: object = None
    width: int = 0
    bits: int = 12
    filt: str = "53"
    levels: int = 4
    band: int = 0
    budget: int = 0
    final: int = 0
    decode_back: bool = True
    src_addr: int = 0
    stride: int = 0
    # decode
    stream: bytes = b""
    length: int = 0
    complete: bool = False
    stream_addr: int = 0
    dest_addr: int = 0
    dest_stride: int = 0
    dest_width: int = 0
    dest_bits: int = 12
    dest_canary: bytes = b""
    dest_region: int = 0
    stream_region: int = 0
    # descriptor word overrides, for descriptor checks
    word_override: dict = field(default_factory=dict)
    expected: object = None
    record: object = None
    ring_stream: bytes = None
    reads_before: int = 0
    writes_before: int = 0

    def words(self):
        if self.kind == "encode":
            w = [spec.JOB_ENCODE | int(self.filt == "97") << 2 | self.levels << 3 | int(self.bits == 16) << 6
                 | int(self.decode_back) << 7 | int(self.irq) << 8 | self.tag << 16,
                 self.width | self.band << 16, self.src_addr, self.stride, self.budget, self.final, 0, 0]
        else:
            w = [spec.JOB_DECODE | int(self.irq) << 8 | int(self.complete) << 9 | self.tag << 16, 0,
                 self.stream_addr, self.length, self.dest_addr, self.dest_stride, 0, 0]
        for index, value in self.word_override.items():
            w[index] = value & 0xFFFFFFFF
        return w

    def descriptor(self):
        return b"".join(word.to_bytes(4, "little") for word in self.words())


class Heap:
    def __init__(self, mem, start=HEAP_BASE, end=HEAP_END):
        self.mem = mem
        self.next = start
        self.end = end

    def alloc(self, nbytes, align=4096, fill=True):
        addr = (self.next + align - 1) // align * align
        self.next = addr + nbytes + 64
        assert self.next <= self.end, "testbench heap exhausted"
        if fill:
            self.mem.fill_random(addr, nbytes + 64)
        return addr


class Driver:
    def __init__(self, env, scoreboard, dq_size=16, cq_size=16, out_size=1 << 20, poll=32):
        self.env = env
        self.apb = env.apb
        self.mem = env.mem
        self.scoreboard = scoreboard
        self.dq_size = dq_size
        self.cq_size = cq_size
        self.out_size = out_size
        self.poll = poll
        self.heap = Heap(self.mem)
        self.next_tag = 0x100
        self.hold_records = False
        self.reset_state()
        self.mem.write_watchers.append(self._guard_write)
        self.dest_regions = []

    def reset_state(self):
        self.dq_tail = 0
        self.dq_head = 0
        self.cq_tail = 0
        self.fill = 0
        self.rptr = 0
        self.pending = deque()
        self.done = []

    # set-up
    async def configure(self, int_enable=spec.INT_ALL, enable=True, dq_base=True):
        self.reset_state()
        self.mem.fill_random(DQ_BASE, self.dq_size * spec.DESC_BYTES)
        self.mem.fill_random(CQ_BASE, self.cq_size * spec.REC_BYTES)
        await self.apb.write(spec.CTRL, 0)
        if dq_base:
            await self.apb.write(spec.DQ_BASE, DQ_BASE)
        await self.apb.write(spec.DQ_SIZE, self.dq_size)
        await self.apb.write(spec.CQ_BASE, CQ_BASE)
        await self.apb.write(spec.CQ_SIZE, self.cq_size)
        await self.apb.write(spec.OUT_BASE, OUT_BASE)
        await self.apb.write(spec.OUT_SIZE, self.out_size)
        await self.apb.write(spec.OUT_RPTR, 0)
        # a size write clears only the indices the unit owns, so the tails of an earlier set-up go too
        await self.apb.write(spec.DQ_TAIL, 0)
        await self.apb.write(spec.CQ_TAIL, 0)
        await self.apb.write(spec.INT_ENABLE, int_enable)
        if enable:
            await self.apb.write(spec.CTRL, spec.CTRL_ENABLE)

    def _guard_write(self, burst):
        allowed = [(CQ_BASE, CQ_BASE + self.cq_size * spec.REC_BYTES), (OUT_BASE, OUT_BASE + self.out_size)]
        allowed += self.dest_regions
        for n, strb in enumerate(burst.strb):
            if not strb:
                continue
            addr = burst.addr + n * 16
            if not any(lo <= addr and addr + 16 <= hi for lo, hi in allowed):
                self.env.error(f"write to 0x{addr:08x} outside the rings and decode destinations")

    # jobs
    def tag(self):
        self.next_tag = (self.next_tag + 1) & 0xFFFF
        return self.next_tag

    def place_source(self, samples, bits, stride=None):
        rows = pack_segment(samples, bits)
        row_len = len(rows[0])
        stride = stride or spec.roundup16(row_len) + 16 * self.env.rng.randint(0, 2)
        addr = self.heap.alloc(stride * ROWS)
        for r, row in enumerate(rows):
            self.mem.write(addr + r * stride, row)
        return addr, stride

    def encode_job(self, samples, bits=None, filt="53", levels=4, budget=0, final=0, decode_back=True, band=0,
                   irq=True, stride=None, tag=None):
        samples = np.asarray(samples, dtype=np.int64)
        bits = bits or self.env.params["SAMPLE_BITS"]
        job = Job("encode", tag if tag is not None else self.tag(), irq=irq, samples=samples,
                  width=samples.shape[1], bits=bits, filt=filt, levels=levels, band=band, budget=budget,
                  final=final, decode_back=decode_back)
        job.src_addr, job.stride = self.place_source(samples, bits, stride)
        return job

    def decode_job(self, stream, length=None, complete=False, irq=True, dest_stride=None, width=None, bits=None,
                   tag=None):
        stream = bytes(stream)
        length = len(stream) if length is None else length
        job = Job("decode", tag if tag is not None else self.tag(), irq=irq, stream=stream, length=length,
                  complete=complete)
        job.stream_region = max(len(stream), length) + 4096
        job.stream_addr = self.heap.alloc(job.stream_region)
        self.mem.write(job.stream_addr, stream)
        header_width = int.from_bytes(stream[4:6], "little") if len(stream) >= 6 else 16
        header_bits = 16 if len(stream) > 3 and stream[3] >> 4 & 1 else 12
        job.dest_width = width or header_width
        job.dest_bits = bits or header_bits
        row_len = spec.row_bytes(max(job.dest_width, 16), job.dest_bits)
        job.dest_stride = dest_stride or spec.roundup16(row_len) + 16
        region = job.dest_stride * ROWS + 4096
        job.dest_addr = self.heap.alloc(region)
        job.dest_canary = self.mem.read(job.dest_addr, region)
        self.dest_regions.append((job.dest_addr, job.dest_addr + region))
        job.dest_region = region
        return job

    def expect(self, job, status=None):
        """Attach the model's expectation to `job`; `status` forces a bus, descriptor or abort outcome."""
        bus_failures = (spec.ST_DESC_ERROR, spec.ST_READ_ERROR, spec.ST_WRITE_ERROR, spec.ST_ABORTED,
                        spec.ST_ECC_ERROR)
        if status in bus_failures:
            job.expected = expect.failed(job, status)
        elif job.kind == "decode":
            job.expected = expect.decode(job, self.env.build)
            if status is not None and job.expected.status != status:
                raise expect.ModelError(f"model gives status 0x{job.expected.status:02x} for decode job "
                                        f"{job.tag:#x}, the test expects 0x{status:02x}")
        else:
            job.expected = expect.encode(job, self.env.build)
            if status is not None:
                job.expected.status = status
                # a failed read-back or second read, or a rejected read-back, measures nothing
                if status in (spec.ST_CHECK_READ_ERROR, spec.ST_CHECK_STREAM_ERROR):
                    job.expected.fields["max_err"] = 0
                    job.expected.fields["sse"] = 0
        return job

    # descriptor ring
    async def read_dq_head(self):
        self.dq_head = await self.apb.read(spec.DQ_HEAD)
        return self.dq_head

    async def submit(self, job, limit=200_000):
        if job.expected is None:
            self.expect(job)
        while (self.dq_tail + 1) % self.dq_size == self.dq_head:
            await self.read_dq_head()
            if (self.dq_tail + 1) % self.dq_size != self.dq_head:
                break
            await self.service()
            await self.env.cycles(self.poll)
        self._place(job)
        await self.apb.write(spec.DQ_TAIL, self.dq_tail)

    async def submit_together(self, jobs):
        """Place every descriptor of `jobs` and advance DQ_TAIL past them in one write."""
        for job in jobs:
            if job.expected is None:
                self.expect(job)
            self._place(job)
        await self.apb.write(spec.DQ_TAIL, self.dq_tail)

    def _place(self, job):
        job.reads_before = len(self.mem.read_log)
        job.writes_before = len(self.mem.write_log)
        self.mem.write(DQ_BASE + self.dq_tail * spec.DESC_BYTES, job.descriptor())
        self.dq_tail = (self.dq_tail + 1) % self.dq_size
        self.pending.append(job)

    async def submit_many(self, jobs):
        for job in jobs:
            await self.submit(job)

    # completion and output rings
    def ring_read(self, offset, nbytes):
        first = min(nbytes, self.out_size - offset)
        data = self.mem.read(OUT_BASE + offset, first)
        if nbytes > first:
            data += self.mem.read(OUT_BASE, nbytes - first)
        return data

    async def service(self):
        """Consume every record the unit has written; returns how many."""
        if self.hold_records:
            return 0
        head = await self.apb.read(spec.CQ_HEAD)
        count = 0
        while self.cq_tail != head:
            raw = self.mem.read(CQ_BASE + self.cq_tail * spec.REC_BYTES, spec.REC_BYTES)
            record = Record.parse(raw, self.env.cycle)
            self.cq_tail = (self.cq_tail + 1) % self.cq_size
            if not self.pending:
                self.env.error(f"record for tag {record.tag:#x} with no descriptor outstanding")
                await self.apb.write(spec.CQ_TAIL, self.cq_tail)
                continue
            job = self.pending.popleft()
            job.record = record
            committed = job.kind == "encode" and (record.status < 0x10 or 0x20 <= record.status < 0x30)
            if committed:
                job.ring_offset = self.fill
                job.ring_stream = self.ring_read(record.offset % self.out_size, record.length) \
                    if record.offset < self.out_size and record.length <= self.out_size else b""
                job.ring_pad = self.ring_read((record.offset + record.length) % self.out_size,
                                              spec.roundup16(record.length) - record.length) \
                    if record.offset < self.out_size and record.length <= self.out_size else b""
            self.scoreboard.check(job, self)
            if committed and record.offset < self.out_size:
                self.fill = (record.offset + spec.roundup16(record.length)) % self.out_size
                self.rptr = self.fill
                await self.apb.write(spec.OUT_RPTR, self.rptr)
            await self.apb.write(spec.CQ_TAIL, self.cq_tail)
            self.done.append(job)
            count += 1
        return count

    async def wait_all(self, limit=1_000_000, what="records"):
        start = self.env.cycle
        while self.pending:
            await self.service()
            if not self.pending:
                break
            if self.env.cycle - start > limit:
                tags = ", ".join(f"{job.tag:#x}" for job in self.pending)
                raise AssertionError(f"no record after {limit} cycles for tags {tags}")
            await self.env.cycles(self.poll)
        return self.done

    async def run(self, jobs, limit=1_000_000):
        """Submit `jobs` (servicing records while the descriptor ring is full) and wait for every record."""
        for job in jobs:
            await self.submit(job)
            await self.service()
        return await self.wait_all(limit)

    async def wait_idle(self, limit=100_000):
        async def idle():
            return not (await self.apb.read(spec.STATUS)) & spec.STATUS_BUSY
        await self.env.wait_for(idle, limit, poll=self.poll, what="STATUS.BUSY to clear")

    async def check_final_pointers(self):
        wptr = await self.apb.read(spec.OUT_WPTR)
        self.env.check(wptr == self.fill, f"OUT_WPTR 0x{wptr:x}, software expects 0x{self.fill:x}")
        head = await self.apb.read(spec.CQ_HEAD)
        self.env.check(head == self.cq_tail, f"CQ_HEAD {head}, software consumed up to {self.cq_tail}")
        dq_head = await self.apb.read(spec.DQ_HEAD)
        self.env.check(dq_head == self.dq_tail, f"DQ_HEAD {dq_head}, DQ_TAIL {self.dq_tail}")
