"""Write DMA and sample packer: output ring, records and decoded-sample rows."""

import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, with_timeout

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))
from icu_sim import RTL, ROOT, run  # noqa: E402

MEM_SIZE = 1 << 20
PERIOD_NS = 2
BEAT = 16
ID_STRM, ID_REC, ID_SMP = 0, 1, 2


def roundup(value, unit):
    return (value + unit - 1) // unit * unit


def watchdog_cycles(default):
    return int(os.environ.get("ICU_WATCHDOG_CYCLES", default))


def seed_of(seed):
    """Fixed seeds; ICU_SEED_OFFSET shifts them all for a wider local sweep."""
    return seed + int(os.environ.get("ICU_SEED_OFFSET", "0"))


class WriteEnv:
    def __init__(self, dut, seed, ring_base=0x10000 - 0x100, ring_size=0x600, **mem_args):
        from icu_axi_mem import IcuAxiMem
        self.dut = dut
        seed = seed_of(seed)
        self.rng = random.Random(seed)
        self.mem = IcuAxiMem(dut, MEM_SIZE, seed, **mem_args)
        self.fill = bytes(self.rng.randbytes(MEM_SIZE))
        self.mem.write(0, self.fill)
        self.ring_base = ring_base
        self.ring_size = ring_size
        self.cycle = 0
        self.b_log = []
        self.aw_log = []
        self.done_log = {"strm": [], "rec": [], "smp": []}
        self.burst_err_pulses = []
        cocotb.start_soon(Clock(dut.clk, PERIOD_NS, "ns").start())
        cocotb.start_soon(self._monitor())
        dut.out_base.value = ring_base
        dut.out_size.value = ring_size
        dut.out_rptr.value = 0
        for name in ("out_clear", "out_commit", "out_commit_ptr", "strm_begin", "strm_valid", "strm_data",
                     "strm_last", "strm_rollback", "rec_valid", "rec_addr", "rec_data", "smp_cmd_valid",
                     "smp_cmd_addr", "smp_cmd_stride", "smp_cmd_bytes", "smp_cmd_rows", "smp_valid",
                     "smp_data", "smp_strb", "smp_flush", "smp_stop"):
            getattr(dut, name).value = 0

    async def reset(self, cycles=8):
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if not int(dut.rst_n.value):
                continue
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                self.aw_log.append((int(dut.m_axi_awid.value), int(dut.m_axi_awaddr.value),
                                    int(dut.m_axi_awlen.value) + 1))
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                self.b_log.append((self.cycle, int(dut.m_axi_bid.value), int(dut.m_axi_bresp.value)))
            if int(dut.burst_err.value):
                self.burst_err_pulses.append(self.cycle)
            for name in self.done_log:
                if int(getattr(dut, f"{name}_done").value):
                    self.done_log[name].append((self.cycle, int(getattr(dut, f"{name}_err").value)))

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def pulse(self, name, value=1):
        """One-cycle pulse; returns once the registers it set are visible."""
        getattr(self.dut, name).value = value
        await RisingEdge(self.dut.clk)
        getattr(self.dut, name).value = 0
        await RisingEdge(self.dut.clk)

    async def wait_done(self, name):
        count = len(self.done_log[name])
        while len(self.done_log[name]) == count:
            await RisingEdge(self.dut.clk)
        return self.done_log[name][-1]

    async def send_stream(self, beats, gap=0.3):
        """Begin a stream and offer its beats; returns the ring offset reported for it."""
        dut = self.dut
        await self.pulse("strm_begin")
        offset = int(dut.strm_offset.value)
        for index, beat in enumerate(beats):
            while self.rng.random() < gap:
                dut.strm_valid.value = 0
                await RisingEdge(dut.clk)
            dut.strm_valid.value = 1
            dut.strm_data.value = beat
            dut.strm_last.value = int(index == len(beats) - 1)
            while True:
                await RisingEdge(dut.clk)
                if int(dut.strm_ready.value):
                    break
            dut.strm_valid.value = 0
        return offset

    async def send_record(self, addr, data):
        dut = self.dut
        dut.rec_addr.value = addr
        dut.rec_data.value = data
        dut.rec_valid.value = 1
        while True:
            await RisingEdge(dut.clk)
            if int(dut.rec_ready.value):
                break
        dut.rec_valid.value = 0

    async def send_rows(self, addr, stride, nbytes, rows, beats, gap=0.3):
        dut = self.dut
        dut.smp_cmd_addr.value = addr
        dut.smp_cmd_stride.value = stride
        dut.smp_cmd_bytes.value = nbytes
        dut.smp_cmd_rows.value = rows
        dut.smp_cmd_valid.value = 1
        while True:
            await RisingEdge(dut.clk)
            if int(dut.smp_cmd_ready.value):
                break
        dut.smp_cmd_valid.value = 0
        for data, strb in beats:
            while self.rng.random() < gap:
                await RisingEdge(dut.clk)
            dut.smp_valid.value = 1
            dut.smp_data.value = data
            dut.smp_strb.value = strb
            while True:
                await RisingEdge(dut.clk)
                if int(dut.smp_ready.value):
                    break
            dut.smp_valid.value = 0

    async def short_rows(self, addr):
        """Three 72-byte rows at a 128-byte stride, written whole and read back."""
        rows = [self.rng.randbytes(72) for _ in range(3)]
        cocotb.start_soon(self.send_rows(addr, 128, 72, 3, row_beats(rows, 72)))
        _, err = await self.wait_done("smp")
        assert not err
        for r, row in enumerate(rows):
            assert self.mem.read(addr + r * 128, 72) == row

    def ring_bytes(self, offset, length):
        out = b""
        while length:
            take = min(length, self.ring_size - offset)
            out += self.mem.read(self.ring_base + offset, take)
            length -= take
            offset = (offset + take) % self.ring_size
        return out

    def random_beats(self, count):
        return [self.rng.getrandbits(128) for _ in range(count)]


def beats_bytes(beats):
    return b"".join(b.to_bytes(BEAT, "little") for b in beats)


def row_beats(data_rows, nbytes):
    """Beats and strobes of sample rows, the last beat of a row strobed up to the row end."""
    beats = []
    for row in data_rows:
        for start in range(0, nbytes, BEAT):
            chunk = row[start:start + BEAT]
            strb = (1 << len(chunk)) - 1
            beats.append((int.from_bytes(chunk.ljust(BEAT, b"\0"), "little"), strb))
    return beats


@cocotb.test()
async def ring_streams_wrap(dut):
    """Streams wrap at the ring end; offsets follow the fill pointer; data lands in order."""
    env = WriteEnv(dut, 11, write_delay=(0, 60), ready_busy=0.2, resp_busy=0.2)

    async def body():
        await env.reset()
        wptr = 0
        for _ in range(14):
            beats = env.random_beats(env.rng.randint(1, 40))
            offset = await env.send_stream(beats)
            assert offset == wptr, f"stream offset {offset:#x}, expected {wptr:#x}"
            _, err = await env.wait_done("strm")
            assert not err
            assert env.ring_bytes(offset, len(beats) * BEAT) == beats_bytes(beats)
            wptr = (offset + len(beats) * BEAT) % env.ring_size
            dut.out_commit_ptr.value = wptr
            await env.pulse("out_commit")
            assert int(dut.out_wptr.value) == wptr
            await env.cycles(env.rng.randint(0, 20))
            dut.out_rptr.value = wptr
        assert all(bid == ID_STRM for _, bid, _ in env.b_log)

    await with_timeout(body(), watchdog_cycles(60000) * PERIOD_NS, "ns")


@cocotb.test()
async def room_wait_others_proceed(dut):
    """A stream that waits for ring room leaves records and sample rows free to complete."""
    env = WriteEnv(dut, 22, ring_size=0x400, write_delay=(0, 40))

    async def body():
        await env.reset()
        # 0x400 bytes of ring hold at most 63 beats in use
        beats = env.random_beats(80)
        stream = cocotb.start_soon(env.send_stream(beats, gap=0.0))
        await env.cycles(300)
        assert not env.done_log["strm"], "stream finished without ring room"
        ring_addrs = {a for a, _ in env.mem.writes if env.ring_base <= a < env.ring_base + env.ring_size}
        assert max(ring_addrs) < env.ring_base + env.ring_size - BEAT, "stream overran the room check"

        record = env.rng.getrandbits(256)
        await env.send_record(0x20000, record)
        _, err = await env.wait_done("rec")
        assert not err
        assert env.mem.read(0x20000, 32) == record.to_bytes(32, "little")

        await env.short_rows(0x30000)
        assert not env.done_log["strm"]

        # software frees the ring: the stream resumes
        dut.out_rptr.value = 0x200
        await env.cycles(200)
        dut.out_rptr.value = 0x3F0
        offset = await stream
        while not env.done_log["strm"]:
            await RisingEdge(dut.clk)
        # the stream is longer than the ring, so check the writes in order rather than the final contents
        ring_writes = [(a, d) for a, d in env.mem.writes if env.ring_base <= a < env.ring_base + env.ring_size]
        assert b"".join(d for _, d in ring_writes) == beats_bytes(beats)
        position = offset
        for address, data in ring_writes:
            assert address == env.ring_base + position
            position = (position + len(data)) % env.ring_size

    await with_timeout(body(), watchdog_cycles(30000) * PERIOD_NS, "ns")


@cocotb.test()
async def commit_and_rollback(dut):
    """A failed stream rolls the fill pointer back to the committed pointer; abort drains a stream."""
    env = WriteEnv(dut, 33, write_delay=(0, 30), resp_busy=0.3)

    async def body():
        await env.reset()
        first = env.random_beats(10)
        offset = await env.send_stream(first)
        await env.wait_done("strm")
        commit = (offset + len(first) * BEAT) % env.ring_size
        dut.out_commit_ptr.value = commit
        await env.pulse("out_commit")

        # completed but rejected stream: its space is reused
        second = env.random_beats(12)
        offset = await env.send_stream(second)
        assert offset == commit
        await env.wait_done("strm")
        await env.pulse("strm_rollback")

        third = env.random_beats(7)
        offset = await env.send_stream(third)
        assert offset == commit, "stream after a rollback starts at the committed pointer"
        await env.wait_done("strm")
        assert env.ring_bytes(offset, len(third) * BEAT) == beats_bytes(third)

        # rollback in mid-stream: queued beats are dropped and the stream ends once drained
        await env.pulse("strm_begin")
        dut.strm_valid.value = 1
        for index in range(5):
            dut.strm_data.value = env.rng.getrandbits(128)
            dut.strm_last.value = 0
            while True:
                await RisingEdge(dut.clk)
                if int(dut.strm_ready.value):
                    break
        dut.strm_valid.value = 0
        await env.pulse("strm_rollback")
        await env.wait_done("strm")
        fourth = env.random_beats(20)
        offset = await env.send_stream(fourth)
        assert offset == commit
        await env.wait_done("strm")
        assert env.ring_bytes(offset, len(fourth) * BEAT) == beats_bytes(fourth)

        # clearing the ring resets both pointers
        await env.pulse("out_clear")
        assert int(dut.out_wptr.value) == 0
        dut.out_rptr.value = 0
        await env.cycles(2)
        fifth = env.random_beats(3)
        assert await env.send_stream(fifth) == 0
        await env.wait_done("strm")

    await with_timeout(body(), watchdog_cycles(40000) * PERIOD_NS, "ns")


@cocotb.test()
async def write_errors(dut):
    """SLVERR fails only the stream, record or row command that met it."""
    env = WriteEnv(dut, 44, write_delay=(0, 50))

    async def body():
        await env.reset()
        env.mem.error_ranges.append((env.ring_base + 0x40, env.ring_base + 0x50))
        env.mem.error_ranges.append((0x21000, 0x21010))
        env.mem.error_ranges.append((0x31000 + 256, 0x31000 + 272))

        beats = env.random_beats(9)
        stream = cocotb.start_soon(env.send_stream(beats))
        await env.send_record(0x21000 - 16, env.rng.getrandbits(256))
        rows = [env.rng.randbytes(48) for _ in range(4)]
        cocotb.start_soon(env.send_rows(0x31000, 128, 48, 4, row_beats(rows, 48)))
        await stream
        results = {}
        for name in ("strm", "rec", "smp"):
            results[name] = (await env.wait_done(name))[1] if not env.done_log[name] else env.done_log[name][-1][1]
        assert results == {"strm": 1, "rec": 1, "smp": 1}, results

        # clean requests afterwards
        env.mem.error_ranges.clear()
        await env.send_record(0x22000, 5)
        assert (await env.wait_done("rec"))[1] == 0
        dut.out_commit_ptr.value = 0
        await env.pulse("strm_rollback")
        offset = await env.send_stream(env.random_beats(3))
        assert offset == 0
        assert (await env.wait_done("strm"))[1] == 0

    await with_timeout(body(), watchdog_cycles(30000) * PERIOD_NS, "ns")


@cocotb.test()
async def burst_errors(dut):
    """Each write burst answered with a non-OKAY response gives one error event, in the clock after it."""
    env = WriteEnv(dut, 45, write_delay=(0, 50), ready_busy=0.2, resp_busy=0.2)

    async def body():
        await env.reset()
        base = env.ring_base
        # two failing bursts of one stream, both bursts of a split record, and one of three sample rows
        errors = [(base + 0x20, base + 0x30), (base + 0x230, base + 0x240), (0x26FF0, 0x27010),
                  (0x35100, 0x35110)]
        env.mem.error_ranges.extend(errors)
        stream = cocotb.start_soon(env.send_stream(env.random_beats(40)))
        await env.send_record(0x26FF0, env.rng.getrandbits(256))
        rows = [env.rng.randbytes(100) for _ in range(3)]
        cocotb.start_soon(env.send_rows(0x35000, 0x100, 100, 3, row_beats(rows, 100)))
        await stream
        for name in ("strm", "rec", "smp"):
            _, err = await env.wait_done(name) if not env.done_log[name] else env.done_log[name][-1]
            assert err, name
        await env.cycles(2)

        failing = [(awid, addr) for awid, addr, beats in env.aw_log
                   if any(addr < end and addr + beats * BEAT > start for start, end in errors)]
        assert len(failing) == 5, failing
        assert env.burst_err_pulses == [cycle + 1 for cycle, _, resp in env.b_log if resp], \
            (env.burst_err_pulses, env.b_log)
        assert len(env.burst_err_pulses) == len(failing)

    await with_timeout(body(), watchdog_cycles(30000) * PERIOD_NS, "ns")


@cocotb.test()
async def late_responses(dut):
    """Done comes only after the last write response of the stream, record or rows."""
    env = WriteEnv(dut, 55, write_delay=(150, 400))

    async def body():
        await env.reset()
        beats = env.random_beats(33)
        stream = cocotb.start_soon(env.send_stream(beats, gap=0.0))
        record = cocotb.start_soon(env.send_record(0x23FF0, env.rng.getrandbits(256)))
        rows = [env.rng.randbytes(40) for _ in range(2)]
        cocotb.start_soon(env.send_rows(0x33000 - 32, 64, 40, 2, row_beats(rows, 40)))
        await stream
        await record
        for name, bid in (("strm", ID_STRM), ("rec", ID_REC), ("smp", ID_SMP)):
            cycle, err = await env.wait_done(name) if not env.done_log[name] else env.done_log[name][-1]
            last_b = max(c for c, i, _ in env.b_log if i == bid)
            assert cycle > last_b, f"{name} done at {cycle} before its response at {last_b}"
            assert not err
        # the record at 0x23FF0 crosses a 4 KB page, so it went out as two bursts
        assert sum(1 for _, i, _ in env.b_log if i == ID_REC) == 2
        # stream bursts are cut only at the page end and at the stream end
        stream_bursts = [(a, n) for i, a, n in env.aw_log if i == ID_STRM]
        base = env.ring_base
        assert stream_bursts == [(base, 16), (base + 0x100, 16), (base + 0x200, 1)], stream_bursts
        assert env.ring_bytes(0, len(beats) * BEAT) == beats_bytes(beats)

    await with_timeout(body(), watchdog_cycles(30000) * PERIOD_NS, "ns")


@cocotb.test()
async def sample_rows(dut):
    """Row beats land at their strides, and bytes past a row end are never written."""
    env = WriteEnv(dut, 66, write_delay=(0, 80), ready_busy=0.3, resp_busy=0.3)

    async def body():
        await env.reset()
        for _ in range(8):
            width = env.rng.choice([16, 48, 112, 400, 1024])
            nbytes = env.rng.choice([2 * width, 3 * width // 2])
            rows = env.rng.choice([1, 2, 5, 32]) if width < 1024 else 2
            stride = roundup(nbytes, BEAT) + BEAT * env.rng.choice([0, 1, 5])
            addr = env.rng.randrange(0x40, 0x80) * 0x1000 - BEAT * env.rng.randint(0, 40)
            data = [env.rng.randbytes(nbytes) for _ in range(rows)]
            tail = roundup(nbytes, BEAT) - nbytes
            tails = [env.mem.read(addr + r * stride + nbytes, tail) for r in range(rows)]
            cocotb.start_soon(env.send_rows(addr, stride, nbytes, rows, row_beats(data, nbytes)))
            _, err = await env.wait_done("smp")
            assert not err
            for r in range(rows):
                row_addr = addr + r * stride
                assert env.mem.read(row_addr, nbytes) == data[r], f"row {r} at {row_addr:#x}"
                assert env.mem.read(row_addr + nbytes, tail) == tails[r], f"tail of row {r} written"

    await with_timeout(body(), watchdog_cycles(120000) * PERIOD_NS, "ns")


@cocotb.test()
async def sample_flush(dut):
    """A flushed row command sends only the bursts already issued and gives no done."""
    env = WriteEnv(dut, 67, write_delay=(20, 120), ready_busy=0.3)

    async def body():
        await env.reset()
        for round_ in range(4):
            nbytes = 600
            rows = [env.rng.randbytes(nbytes) for _ in range(8)]
            feeder = cocotb.start_soon(env.send_rows(0x50000, 1024, nbytes, 8, row_beats(rows, nbytes), gap=0.1))
            await env.cycles(env.rng.randint(5, 120))
            feeder.cancel()
            dut.smp_valid.value = 0
            dut.smp_cmd_valid.value = 0
            await env.pulse("smp_flush")
            done_before = len(env.done_log["smp"])
            await env.short_rows(0x60000 + round_ * 0x1000)
            assert len(env.done_log["smp"]) == done_before + 1, "a flushed command gave a done"
            flushed_writes = [a for a, _ in env.mem.writes if 0x50000 <= a < 0x52000]
            await env.cycles(300)
            assert [a for a, _ in env.mem.writes if 0x50000 <= a < 0x52000] == flushed_writes, \
                "a flushed beat was written after the next command completed"

    await with_timeout(body(), watchdog_cycles(40000) * PERIOD_NS, "ns")


@cocotb.test()
async def sample_stop(dut):
    """A stopped row command issues no burst after the stop, keeps only whole issued bursts and still ends."""
    env = WriteEnv(dut, 68, write_delay=(20, 150), ready_busy=0.3, resp_busy=0.2)
    rows_unit = dut.u_rows

    async def body():
        await env.reset()
        for round_ in range(10):
            nbytes = env.rng.choice([72, 600, 1536])
            count = env.rng.choice([4, 8])
            stride = roundup(nbytes, BEAT) + BEAT * env.rng.randint(0, 3)
            addr = 0x50000 + round_ * 0x8000 - BEAT * env.rng.randint(0, 8)
            rows = [env.rng.randbytes(nbytes) for _ in range(count)]
            env.mem.writes.clear()
            responses_before = len(env.b_log)
            done_before = len(env.done_log["smp"])
            feeder = cocotb.start_soon(env.send_rows(addr, stride, nbytes, count, row_beats(rows, nbytes),
                                                     gap=0.2))
            # the last rounds stop in the clock the command is taken, or after its last beat
            if round_ == 9:
                await feeder
            else:
                await env.cycles(0 if round_ == 8 else env.rng.randint(2, 30 * count))
            dut.smp_stop.value = 1
            stop_cycle = env.cycle
            grants_after = 0
            while len(env.done_log["smp"]) == done_before:
                await RisingEdge(dut.clk)
                grants_after += int(rows_unit.req_grant.value) if env.cycle > stop_cycle else 0
                assert env.cycle - stop_cycle < 5000, "a stopped command never ended"
            feeder.cancel()
            dut.smp_valid.value = 0
            dut.smp_cmd_valid.value = 0
            done_cycle, err = env.done_log["smp"][-1]
            assert not err
            assert grants_after == 0, f"round {round_}: {grants_after} bursts granted after the stop"
            responses = [c for c, i, _ in env.b_log[responses_before:] if i == ID_SMP]
            assert not responses or done_cycle > max(responses), "done before the last response"
            # every byte written holds its sample, and every other byte is unchanged
            image = bytearray(env.fill[addr:addr + count * stride])
            for r, row in enumerate(rows):
                image[r * stride:r * stride + nbytes] = row
            written = set()
            for address, data in env.mem.writes:
                offset = address - addr
                assert 0 <= offset and offset + len(data) <= len(image), f"write at {address:#x} outside"
                assert data == bytes(image[offset:offset + len(data)]), f"round {round_}: wrong bytes"
                written.update(range(offset, offset + len(data)))
            final = env.mem.read(addr, len(image))
            for offset in range(len(image)):
                if offset not in written:
                    assert final[offset] == env.fill[addr + offset], f"round {round_}: byte {offset} changed"
            dut._log.info("stop round %d: %d of %d row bytes written", round_, len(written), count * nbytes)
            dut.smp_stop.value = 0
            await env.cycles(env.rng.randint(1, 10))

        # the next command runs whole
        await env.short_rows(0x70000)

    await with_timeout(body(), watchdog_cycles(120000) * PERIOD_NS, "ns")


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset during writes, then a record in the first cycle after reset completes."""
    env = WriteEnv(dut, 77, write_delay=(0, 100))

    async def body():
        await env.reset()
        stream = cocotb.start_soon(env.send_stream(env.random_beats(30), gap=0.1))
        await env.cycles(env.rng.randint(20, 60))
        dut.rst_n.value = 0
        stream.cancel()
        for name in ("strm_valid", "rec_valid", "smp_cmd_valid", "smp_valid"):
            getattr(dut, name).value = 0
        await env.cycles(2)
        for _ in range(3):
            await RisingEdge(dut.clk)
            assert not int(dut.m_axi_awvalid.value) and not int(dut.m_axi_wvalid.value)
            assert not int(dut.m_axi_bready.value)
        await env.reset(300)
        assert int(dut.out_wptr.value) == 0
        record = env.rng.getrandbits(256)
        await env.send_record(0x24000, record)
        assert (await env.wait_done("rec"))[1] == 0
        assert env.mem.read(0x24000, 32) == record.to_bytes(32, "little")
        beats = env.random_beats(5)
        assert await env.send_stream(beats) == 0
        await env.wait_done("strm")
        assert env.ring_bytes(0, len(beats) * BEAT) == beats_bytes(beats)

    await with_timeout(body(), watchdog_cycles(20000) * PERIOD_NS, "ns")


@cocotb.test()
async def address_after_data(dut):
    """A memory that takes each write address only once its burst's data is offered still sees every write."""
    env = WriteEnv(dut, 78, write_delay=(0, 40), ready_busy=0.2, address_waits_for_data=True)

    async def body():
        await env.reset()
        beats = env.random_beats(40)
        stream = cocotb.start_soon(env.send_stream(beats, gap=0.1))
        record = env.rng.getrandbits(256)
        await env.send_record(0x25FF0, record)
        rows = [env.rng.randbytes(200) for _ in range(3)]
        cocotb.start_soon(env.send_rows(0x34000, 256, 200, 3, row_beats(rows, 200)))
        offset = await stream
        for name in ("strm", "rec", "smp"):
            _, err = await env.wait_done(name) if not env.done_log[name] else env.done_log[name][-1]
            assert not err, name
        assert env.ring_bytes(offset, len(beats) * BEAT) == beats_bytes(beats)
        assert env.mem.read(0x25FF0, 32) == record.to_bytes(32, "little")
        for r, row in enumerate(rows):
            assert env.mem.read(0x34000 + r * 256, 200) == row

    await with_timeout(body(), watchdog_cycles(20000) * PERIOD_NS, "ns")


async def count_rate(dut, valid, ready, beats):
    """Clocks from the first to the last of `beats` transfers on one handshake."""
    first = None
    taken = 0
    cycle = 0
    while taken < beats:
        await RisingEdge(dut.clk)
        cycle += 1
        if int(getattr(dut, valid).value) and int(getattr(dut, ready).value):
            taken += 1
            if first is None:
                first = cycle
    return cycle - first + 1


@cocotb.test()
async def stream_rate(dut):
    """An always-ready memory takes a stream at one beat per clock, less one clock per 16-beat burst."""
    env = WriteEnv(dut, 79, ring_base=0x40000, ring_size=0x8000)

    async def body():
        await env.reset()
        beats = env.random_beats(320)
        feeder = cocotb.start_soon(env.send_stream(beats, gap=0.0))
        w_clocks = cocotb.start_soon(count_rate(dut, "m_axi_wvalid", "m_axi_wready", len(beats)))
        in_clocks = await count_rate(dut, "strm_valid", "strm_ready", len(beats))
        await feeder
        await env.wait_done("strm")
        bursts = len(beats) // 16
        dut._log.info("stream of %d beats: taken in %d clocks, written in %d", len(beats), in_clocks,
                      await w_clocks)
        assert await w_clocks <= len(beats) + bursts, "write data slower than one beat per clock"
        assert in_clocks <= len(beats) + bursts, "stream taken slower than one beat per clock"
        assert env.ring_bytes(0, len(beats) * BEAT) == beats_bytes(beats)

    await with_timeout(body(), watchdog_cycles(20000) * PERIOD_NS, "ns")


@cocotb.test()
async def sample_rate(dut):
    """An always-ready memory takes sample rows at one beat per clock, less one clock per 16-beat burst."""
    env = WriteEnv(dut, 80)

    async def body():
        await env.reset()
        rows = [env.rng.randbytes(1024) for _ in range(5)]
        beats = row_beats(rows, 1024)
        feeder = cocotb.start_soon(env.send_rows(0x48000, 1024, 1024, len(rows), beats, gap=0.0))
        w_clocks = cocotb.start_soon(count_rate(dut, "m_axi_wvalid", "m_axi_wready", len(beats)))
        in_clocks = await count_rate(dut, "smp_valid", "smp_ready", len(beats))
        await feeder
        _, err = await env.wait_done("smp")
        assert not err
        bursts = len(beats) // 16
        dut._log.info("rows of %d beats: taken in %d clocks, written in %d", len(beats), in_clocks,
                      await w_clocks)
        assert await w_clocks <= len(beats) + bursts, "write data slower than one beat per clock"
        assert in_clocks <= len(beats) + bursts, "rows taken slower than one beat per clock"
        for r, row in enumerate(rows):
            assert env.mem.read(0x48000 + r * 1024, 1024) == row

    await with_timeout(body(), watchdog_cycles(20000) * PERIOD_NS, "ns")


def pack_rows(samples, width, bits16):
    """Row bytes of a raster, from the packing rules of the interface specification."""
    rows = []
    for r in range(len(samples) // width):
        row = samples[r * width:(r + 1) * width]
        if bits16:
            rows.append(b"".join(s.to_bytes(2, "little") for s in row))
        else:
            out = bytearray()
            for s0, s1 in zip(row[0::2], row[1::2]):
                out += bytes([s0 & 0xFF, (s0 >> 8) | ((s1 & 0xF) << 4), s1 >> 4])
            rows.append(bytes(out))
    return rows


@cocotb.test()
async def sample_pack_rows(dut):
    """Packed rows of 12- and 16-bit samples with the row tail strobed off."""
    spc = int(os.environ["ICU_SPC"])
    sample_bits = int(os.environ["ICU_SAMPLE_BITS"])
    rng = random.Random(88)
    cocotb.start_soon(Clock(dut.clk, PERIOD_NS, "ns").start())

    async def body():
        dut.rst_n.value = 0
        dut.start.value = 0
        dut.flush.value = 0
        dut.in_valid.value = 0
        dut.out_ready.value = 0
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cases = [(w, False) for w in (16, 48, 80, 1024)]
        if sample_bits == 16:
            cases += [(w, True) for w in (16, 48, 2048)]
        for width, bits16 in cases:
            rows = 3 if width < 1024 else 1
            limit = 1 << (16 if bits16 else 12)
            samples = [rng.randrange(limit) for _ in range(rows * width)]
            expected = row_beats(pack_rows(samples, width, bits16), width * 2 if bits16 else width * 3 // 2)
            dut.cfg_width.value = width
            dut.cfg_bits16.value = int(bits16)
            dut.start.value = 1
            await RisingEdge(dut.clk)
            dut.start.value = 0

            async def feed():
                for g in range(0, len(samples), spc):
                    while rng.random() < 0.2:
                        dut.in_valid.value = 0
                        await RisingEdge(dut.clk)
                    value = 0
                    for k in range(spc):
                        value |= samples[g + k] << (k * sample_bits)
                    dut.in_valid.value = 1
                    dut.in_data.value = value
                    while True:
                        await RisingEdge(dut.clk)
                        if int(dut.in_ready.value):
                            break
                    dut.in_valid.value = 0

            feeder = cocotb.start_soon(feed())
            got = []
            while len(got) < len(expected):
                dut.out_ready.value = int(rng.random() < 0.7)
                await RisingEdge(dut.clk)
                if int(dut.out_valid.value) and int(dut.out_ready.value):
                    got.append((int(dut.out_data.value), int(dut.out_strb.value)))
            dut.out_ready.value = 0
            await feeder
            for index, (beat, want) in enumerate(zip(got, expected)):
                assert beat[1] == want[1], f"width {width} bits16 {bits16} beat {index} strobe"
                mask = int.from_bytes(bytes(0xFF if want[1] >> b & 1 else 0 for b in range(BEAT)), "little")
                assert beat[0] & mask == want[0], f"width {width} bits16 {bits16} beat {index} data"

    await with_timeout(body(), watchdog_cycles(60000) * PERIOD_NS, "ns")


def write_dma_sources():
    names = ["icu_write_dma.v", "icu_write_ring.v", "icu_write_rows.v", "icu_fifo.v", "icu_fifo_ram.v",
             "icu_ram_1r1w.v"]
    checkers = ["icu_write_dma_chk.sv", "icu_write_ring_chk.sv", "icu_fifo_chk.sv", "icu_fifo_ram_chk.sv"]
    return [RTL / n for n in names] + [ROOT / "dv" / "checkers" / n for n in checkers]


def test_write_dma():
    tests = ",".join(["ring_streams_wrap", "room_wait_others_proceed", "commit_and_rollback", "write_errors",
                      "late_responses", "sample_rows", "sample_flush", "sample_stop", "reset_mid_traffic",
                      "address_after_data", "burst_errors", "stream_rate", "sample_rate"])
    run("write_dma", "icu_write_dma", write_dma_sources(), "test_write_dma", Path(__file__).parent,
        testcase=tests, checkers=False)


@pytest.mark.parametrize("build", ["large", "small"])
def test_sample_pack(build):
    spc, bits = (2, 16) if build == "large" else (1, 12)
    sources = [RTL / "icu_sample_pack.v", RTL / "icu_fifo.v", ROOT / "dv" / "checkers" / "icu_sample_pack_chk.sv",
               ROOT / "dv" / "checkers" / "icu_fifo_chk.sv"]
    run(f"sample_pack_{build}", "icu_sample_pack", sources, "test_write_dma", Path(__file__).parent,
        parameters={"SAMPLES_PER_CLOCK": spc, "SAMPLE_BITS": bits}, testcase="sample_pack_rows",
        checkers=False, extra_env={"ICU_SPC": str(spc), "ICU_SAMPLE_BITS": str(bits)})
