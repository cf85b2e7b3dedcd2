"""Read DMA: four requesters against an AXI memory with latency, backpressure and errors."""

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
MODE_RAW, MODE_12, MODE_16 = 0, 1, 2
BEAT = 16


def roundup(value, unit):
    return (value + unit - 1) // unit * unit


def unpack_row(raw, width, mode):
    """Samples of one row, from the packing rules of the interface specification."""
    if mode == MODE_16:
        return [raw[2 * i] | (raw[2 * i + 1] << 8) for i in range(width)]
    samples = []
    for pair in range(width // 2):
        b0, b1, b2 = raw[3 * pair:3 * pair + 3]
        samples.append(b0 | ((b1 & 0x0F) << 8))
        samples.append((b1 >> 4) | (b2 << 4))
    return samples


def row_bytes(width, mode):
    return 2 * width if mode == MODE_16 else 3 * width // 2


def seed_of(seed):
    """Fixed seeds; ICU_SEED_OFFSET shifts them all for a wider local sweep."""
    return seed + int(os.environ.get("ICU_SEED_OFFSET", "0"))


class Env:
    def __init__(self, dut, seed, **mem_args):
        from icu_axi_mem import IcuAxiMem
        self.dut = dut
        self.spc = int(os.environ["ICU_SPC"])
        self.sample_bits = int(os.environ["ICU_SAMPLE_BITS"])
        seed = seed_of(seed)
        self.rng = random.Random(seed)
        self.mem = IcuAxiMem(dut, MEM_SIZE, seed, **mem_args)
        self.mem.write(0, self.rng.randbytes(MEM_SIZE))
        self.cycle = 0
        self.outstanding = 0
        self.max_outstanding = 0
        self.ar_log = []
        self.err_pulses = {name: [] for name in ("desc", "src", "strm", "chk")}
        self.burst_ends = []
        self.burst_err_pulses = []
        self._burst_error = {}
        cocotb.start_soon(Clock(dut.clk, PERIOD_NS, "ns").start())
        cocotb.start_soon(self._monitor())
        for name in ("desc", "src", "strm", "chk"):
            getattr(dut, f"{name}_cmd_valid").value = 0
            getattr(dut, f"{name}_flush").value = 0
            for field in ("addr", "rows", "stride", "bytes", "mode", "width"):
                getattr(dut, f"{name}_cmd_{field}").value = 0
        for name in ("desc", "strm"):
            getattr(dut, f"{name}_data_ready").value = 0
        for name in ("src", "chk"):
            getattr(dut, f"{name}_smp_ready").value = 0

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
                self.outstanding = 0
                continue
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                self.outstanding += 1
                self.ar_log.append((int(dut.m_axi_arid.value), int(dut.m_axi_araddr.value),
                                    int(dut.m_axi_arlen.value) + 1))
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value):
                rid = int(dut.m_axi_rid.value)
                error = self._burst_error.get(rid, False) or int(dut.m_axi_rresp.value) != 0
                self._burst_error[rid] = error
                if int(dut.m_axi_rlast.value):
                    self.outstanding -= 1
                    self.burst_ends.append((self.cycle, rid, error))
                    self._burst_error[rid] = False
            if int(dut.burst_err.value):
                self.burst_err_pulses.append(self.cycle)
            self.max_outstanding = max(self.max_outstanding, self.outstanding)
            for name, pulses in self.err_pulses.items():
                if int(getattr(dut, f"{name}_err").value):
                    pulses.append(self.cycle)

    async def command(self, name, addr, rows, stride, nbytes, mode=MODE_RAW, width=0):
        dut = self.dut
        getattr(dut, f"{name}_cmd_addr").value = addr
        getattr(dut, f"{name}_cmd_rows").value = rows
        getattr(dut, f"{name}_cmd_stride").value = stride
        getattr(dut, f"{name}_cmd_bytes").value = nbytes
        getattr(dut, f"{name}_cmd_mode").value = mode
        getattr(dut, f"{name}_cmd_width").value = width
        getattr(dut, f"{name}_cmd_valid").value = 1
        while True:
            await RisingEdge(dut.clk)
            if int(getattr(dut, f"{name}_cmd_ready").value):
                break
        getattr(dut, f"{name}_cmd_valid").value = 0

    async def collect(self, name, count, busy=0.3):
        """Take `count` transfers from a data or sample port with random ready."""
        dut = self.dut
        raw = name in ("desc", "strm")
        valid = getattr(dut, f"{name}_data_valid" if raw else f"{name}_smp_valid")
        ready = getattr(dut, f"{name}_data_ready" if raw else f"{name}_smp_ready")
        data = getattr(dut, f"{name}_data" if raw else f"{name}_smp_data")
        last = getattr(dut, f"{name}_data_last" if raw else f"{name}_smp_last")
        err = getattr(dut, f"{name}_err")
        got = []
        ready.value = int(self.rng.random() >= busy)
        while len(got) < count:
            await RisingEdge(dut.clk)
            if int(valid.value) and int(ready.value):
                got.append((int(data.value), int(last.value), int(err.value)))
            ready.value = int(self.rng.random() >= busy) if len(got) < count else 0
        return got

    def expect_raw(self, addr, rows, stride, nbytes):
        beats = []
        per_row = roundup(nbytes, BEAT) // BEAT
        for r in range(rows):
            for b in range(per_row):
                word = self.mem.read(addr + r * stride + b * BEAT, BEAT)
                beats.append(int.from_bytes(word, "little"))
        return beats

    def expect_samples(self, addr, rows, stride, width, mode):
        samples = []
        for r in range(rows):
            samples += unpack_row(self.mem.read(addr + r * stride, row_bytes(width, mode)), width, mode)
        groups = []
        for g in range(0, len(samples), self.spc):
            value = 0
            for k in range(self.spc):
                value |= samples[g + k] << (k * self.sample_bits)
            groups.append(value)
        return groups

    def random_sample_command(self, max_width=256):
        rng = self.rng
        mode = rng.choice([MODE_12, MODE_16]) if self.sample_bits == 16 else MODE_12
        width = rng.choice([w for w in (16, 32, 48, 64, 80, 112, 128, 176, 256, 512) if w <= max_width])
        rows = rng.choice([1, 2, 3, 5, 8, 32])
        nbytes = row_bytes(width, mode)
        stride = roundup(nbytes, BEAT) + BEAT * rng.choice([0, 0, 1, 3, 17])
        addr = self.random_addr(rows * stride)
        return addr, rows, stride, nbytes, mode, width

    def random_raw_command(self, name):
        rng = self.rng
        if name == "desc":
            rows, nbytes, stride = 1, 32, 32
        else:
            rows = rng.choice([1, 1, 2, 4])
            nbytes = rng.randint(1, 1200)
            stride = roundup(nbytes, BEAT) + BEAT * rng.choice([0, 2])
        return self.random_addr(rows * stride), rows, stride, nbytes

    def random_addr(self, span):
        rng = self.rng
        if rng.random() < 0.5:
            # start just below a 4 KB boundary
            addr = rng.randrange(1, MEM_SIZE // 4096 - span // 4096 - 2) * 4096 - BEAT * rng.randint(1, 20)
        else:
            addr = rng.randrange(0, MEM_SIZE - span - 4096) & ~0xF
        return addr


async def run_raw(env, name, addr, rows, stride, nbytes, busy=0.3):
    expected = env.expect_raw(addr, rows, stride, nbytes)
    cmd = cocotb.start_soon(env.command(name, addr, rows, stride, nbytes))
    got = await env.collect(name, len(expected), busy)
    await cmd
    assert [g[0] for g in got] == expected, f"{name} data at {addr:#x} rows {rows} bytes {nbytes}"
    assert [g[1] for g in got] == [0] * (len(expected) - 1) + [1], f"{name} last"
    return got


async def run_samples(env, name, addr, rows, stride, nbytes, mode, width, busy=0.3):
    expected = env.expect_samples(addr, rows, stride, width, mode)
    cmd = cocotb.start_soon(env.command(name, addr, rows, stride, nbytes, mode, width))
    got = await env.collect(name, len(expected), busy)
    await cmd
    for index, (value, want) in enumerate(zip([g[0] for g in got], expected)):
        assert value == want, f"{name} group {index} of {len(expected)}: {value:#x} != {want:#x} " \
                              f"(addr {addr:#x} rows {rows} stride {stride} width {width} mode {mode})"
    assert [g[1] for g in got] == [0] * (len(expected) - 1) + [1], f"{name} last"
    return got


def check_ar_log(env):
    for arid, addr, beats in env.ar_log:
        assert addr % BEAT == 0 and 1 <= beats <= 16, (arid, hex(addr), beats)
        assert addr // 4096 == (addr + beats * BEAT - 1) // 4096, f"4 KB crossing at {addr:#x} + {beats}"


def watchdog_cycles(default):
    return int(os.environ.get("ICU_WATCHDOG_CYCLES", default))


@cocotb.test()
async def concurrent_requesters(dut):
    """All four requesters at once with strides, 4 KB boundaries and 12/16-bit unpacking."""
    env = Env(dut, 101, read_latency=(0, 100), ready_busy=0.2, resp_busy=0.2)

    async def body():
        await env.reset()

        async def sample_worker(name, count):
            for _ in range(count):
                await run_samples(env, name, *env.random_sample_command())

        async def raw_worker(name, count):
            for _ in range(count):
                await run_raw(env, name, *env.random_raw_command(name))

        tasks = [cocotb.start_soon(sample_worker("src", 8)), cocotb.start_soon(sample_worker("chk", 8)),
                 cocotb.start_soon(raw_worker("desc", 12)), cocotb.start_soon(raw_worker("strm", 8))]
        for task in tasks:
            await task
        check_ar_log(env)
        assert all(not pulses for pulses in env.err_pulses.values()), env.err_pulses

    await with_timeout(body(), watchdog_cycles(400000) * PERIOD_NS, "ns")


@cocotb.test()
async def wide_rows(dut):
    """Full-size rows of both packings, with the row tail of 12-bit rows discarded."""
    env = Env(dut, 202, read_latency=(20, 100), resp_busy=0.1)

    async def body():
        await env.reset()
        modes = [MODE_12, MODE_16] if env.sample_bits == 16 else [MODE_12]
        for mode in modes:
            for width in (16, 1008, 2048 if env.sample_bits == 16 else 1024):
                nbytes = row_bytes(width, mode)
                stride = roundup(nbytes, BEAT) + 48
                addr = 3 * 4096 - 64
                src = cocotb.start_soon(run_samples(env, "src", addr, 3, stride, nbytes, mode, width, 0.0))
                chk = cocotb.start_soon(run_samples(env, "chk", addr + 16 * 4096, 2, stride, nbytes, mode,
                                                    width, 0.5))
                await src
                await chk
        check_ar_log(env)

    await with_timeout(body(), watchdog_cycles(200000) * PERIOD_NS, "ns")


@cocotb.test()
async def stalled_consumers(dut):
    """Consumers that stop for a long time fill the buffers; RREADY stays high and nothing is lost."""
    env = Env(dut, 252, read_latency=(0, 30))

    async def body():
        await env.reset()
        mode = MODE_16 if env.sample_bits == 16 else MODE_12
        width = 256
        nbytes = row_bytes(width, mode)
        jobs = {
            "src": (0x20000, 32, nbytes, nbytes, mode, width),
            "chk": (0x30000 - 32, 32, nbytes + 32, nbytes, mode, width),
        }
        raws = {"strm": (0x40000 - 48, 2, 2048, 2000), "desc": (0x50000 - 16, 1, 32, 32)}
        expected = {name: env.expect_samples(a, r, st, w, m) for name, (a, r, st, _, m, w) in jobs.items()}
        expected.update({name: env.expect_raw(*args) for name, args in raws.items()})
        tasks = [cocotb.start_soon(env.command(name, *args)) for name, args in jobs.items()]
        tasks += [cocotb.start_soon(env.command(name, *args)) for name, args in raws.items()]
        for _ in range(1500):
            await RisingEdge(dut.clk)
        assert env.outstanding == 0, "every reserved burst has landed"
        results = {name: cocotb.start_soon(env.collect(name, len(want), busy=0.6))
                   for name, want in expected.items()}
        for name, want in expected.items():
            got = await results[name]
            assert [g[0] for g in got] == want, f"{name} data after stall"
        for task in tasks:
            await task

    await with_timeout(body(), watchdog_cycles(100000) * PERIOD_NS, "ns")


@cocotb.test()
async def read_errors(dut):
    """A SLVERR beat raises err with the last transfer of its command only; data still flows."""
    env = Env(dut, 303, read_latency=(0, 60), resp_busy=0.2)

    async def body():
        await env.reset()
        mode = MODE_12
        width = 64
        nbytes = row_bytes(width, mode)
        stride = 128
        bad = 0x40000
        env.mem.error_ranges.append((bad + 2 * stride, bad + 2 * stride + 16))
        expected = env.expect_samples(bad, 4, stride, width, mode)
        cmd = cocotb.start_soon(env.command("src", bad, 4, stride, nbytes, mode, width))
        clean = cocotb.start_soon(run_samples(env, "chk", 0x50000, 4, stride, nbytes, mode, width))
        strm_bad = cocotb.start_soon(env.command("strm", bad + 2 * stride - 32, 1, 64, 64))
        got = await env.collect("src", len(expected))
        strm_got = await env.collect("strm", 4)
        await cmd
        await strm_bad
        await clean
        # let the monitor see the last edge
        await RisingEdge(dut.clk)
        assert [g[2] for g in got] == [0] * (len(expected) - 1) + [1], "src err only with the last samples"
        assert [g[2] for g in strm_got] == [0, 0, 0, 1], "strm err only with the last beat"
        assert not env.err_pulses["chk"] and not env.err_pulses["desc"]
        assert len(env.err_pulses["src"]) == 1 and len(env.err_pulses["strm"]) == 1
        # the beats outside the error range still carry memory contents
        assert [g[0] for g in got[:len(expected) // 2]] == expected[:len(expected) // 2]

        # next command of the same requester starts clean
        env.mem.error_ranges.clear()
        await run_samples(env, "src", bad, 4, stride, nbytes, mode, width)
        await RisingEdge(dut.clk)
        assert len(env.err_pulses["src"]) == 1

    await with_timeout(body(), watchdog_cycles(100000) * PERIOD_NS, "ns")


@cocotb.test()
async def burst_errors(dut):
    """Each read burst with a non-OKAY beat gives one error event, in the clock after its last beat."""
    env = Env(dut, 313, read_latency=(0, 40), ready_busy=0.2, resp_busy=0.2)

    async def body():
        await env.reset()
        width = 256
        nbytes = row_bytes(width, MODE_12)
        stride = 0x400
        src = 0x60000
        # two error beats in one burst, one mid-burst beat, one last beat, and a descriptor and stream read
        errors = [(src + 3 * BEAT, src + 4 * BEAT), (src + 9 * BEAT, src + 10 * BEAT),
                  (src + stride + 17 * BEAT, src + stride + 18 * BEAT),
                  (src + 2 * stride + 23 * BEAT, src + 2 * stride + 24 * BEAT),
                  (0x70010, 0x70020), (0x71000, 0x71010)]
        env.mem.error_ranges.extend(errors)
        tasks = [cocotb.start_soon(env.command("src", src, 4, stride, nbytes, MODE_12, width)),
                 cocotb.start_soon(env.command("desc", 0x70000, 1, 32, 32)),
                 cocotb.start_soon(env.command("strm", 0x71000, 2, 0x100, 0x100))]
        results = [cocotb.start_soon(env.collect("src", 4 * width // env.spc)),
                   cocotb.start_soon(env.collect("desc", 2)), cocotb.start_soon(env.collect("strm", 32))]
        for task in tasks + results:
            await task
        await RisingEdge(dut.clk)
        await RisingEdge(dut.clk)

        failing = [(arid, addr) for arid, addr, beats in env.ar_log
                   if any(addr < end and addr + beats * BEAT > start for start, end in errors)]
        assert len(failing) == 5, failing
        assert env.burst_err_pulses == [cycle + 1 for cycle, _, error in env.burst_ends if error], \
            (env.burst_err_pulses, env.burst_ends)
        assert len(env.burst_err_pulses) == len(failing)

    await with_timeout(body(), watchdog_cycles(50000) * PERIOD_NS, "ns")


@cocotb.test()
async def idle_command_mode(dut):
    """The mode of a requester with no valid command is free, whatever the build's sample size."""
    env = Env(dut, 323, read_latency=(0, 20))

    async def body():
        await env.reset()
        width = 64
        nbytes = row_bytes(width, MODE_12)
        for busy, idle in (("src", "chk"), ("chk", "src")):
            getattr(dut, f"{idle}_cmd_mode").value = MODE_16
            getattr(dut, f"{idle}_cmd_width").value = 0
            await run_samples(env, busy, 0x30000, 2, 0x100, nbytes, MODE_12, width)
            getattr(dut, f"{idle}_cmd_mode").value = 0

    await with_timeout(body(), watchdog_cycles(20000) * PERIOD_NS, "ns")


@cocotb.test()
async def flush_mid_command(dut):
    """Flush drops queued and in-flight data; the next command returns only its own data."""
    env = Env(dut, 404, read_latency=(40, 100))

    async def body():
        await env.reset()
        for round_ in range(6):
            addr, rows, stride, nbytes, mode, width = env.random_sample_command(max_width=128)
            raw = env.random_raw_command("strm")
            pending = [cocotb.start_soon(env.command("src", addr, rows, stride, nbytes, mode, width)),
                       cocotb.start_soon(env.command("strm", *raw))]
            wait = env.rng.randint(1, 150)
            for _ in range(wait):
                await RisingEdge(dut.clk)
                dut.src_smp_ready.value = env.rng.random() < 0.5
                dut.strm_data_ready.value = env.rng.random() < 0.5
            dut.src_smp_ready.value = 0
            dut.strm_data_ready.value = 0
            # a command still waiting for acceptance is withdrawn with the flush
            dut.src_flush.value = 1
            dut.strm_flush.value = 1
            for task in pending:
                task.cancel()
            dut.src_cmd_valid.value = 0
            dut.strm_cmd_valid.value = 0
            await RisingEdge(dut.clk)
            dut.src_flush.value = 0
            dut.strm_flush.value = 0
            await run_samples(env, "src", *env.random_sample_command(max_width=128))
            await run_raw(env, "strm", *env.random_raw_command("strm"))
        check_ar_log(env)

    await with_timeout(body(), watchdog_cycles(300000) * PERIOD_NS, "ns")


@cocotb.test()
async def bursts_in_flight(dut):
    """Short bursts under 100-cycle latency reach, and never pass, 16 outstanding."""
    env = Env(dut, 505, read_latency=(100, 100))

    async def body():
        await env.reset()
        strm = cocotb.start_soon(run_raw(env, "strm", 0x8000, 32, 32, 16, busy=0.0))
        desc = cocotb.start_soon(run_raw(env, "desc", 0x9000 - 16, 1, 32, 32, busy=0.0))
        chk = cocotb.start_soon(run_samples(env, "chk", 0xA000, 32, 64, 48, MODE_12, 32, busy=0.0))
        await strm
        await desc
        await chk
        assert env.max_outstanding == 16, f"max outstanding {env.max_outstanding}"

    await with_timeout(body(), watchdog_cycles(50000) * PERIOD_NS, "ns")


@cocotb.test()
async def source_throughput(dut):
    """One source read at 100-cycle latency keeps the sample port near one group per clock."""
    env = Env(dut, 606, read_latency=(100, 100))

    async def body():
        await env.reset()
        mode = MODE_16 if env.sample_bits == 16 else MODE_12
        width = 2048 if env.sample_bits == 16 else 1024
        nbytes = row_bytes(width, mode)
        rows = 8
        start = env.cycle
        await run_samples(env, "src", 0x10000, rows, nbytes, nbytes, mode, width, busy=0.0)
        cycles = env.cycle - start
        groups = rows * width // env.spc
        rate = groups / cycles
        dut._log.info("source read: %d groups in %d cycles (%.3f per clock)", groups, cycles, rate)
        assert rate > 0.9, f"source rate {rate:.3f} groups per clock"

    await with_timeout(body(), watchdog_cycles(100000) * PERIOD_NS, "ns")


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset during traffic, then a command in the first cycle after reset completes exactly."""
    env = Env(dut, 707, read_latency=(0, 80), resp_busy=0.2)

    async def body():
        await env.reset()
        pending = []
        for name in ("src", "chk"):
            pending.append(cocotb.start_soon(env.command(name, *env.random_sample_command())))
            getattr(dut, f"{name}_smp_ready").value = 1
        pending.append(cocotb.start_soon(env.command("strm", *env.random_raw_command("strm"))))
        dut.strm_data_ready.value = 1
        for _ in range(env.rng.randint(30, 120)):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        for task in pending:
            task.cancel()
        for name in ("src", "chk", "strm", "desc"):
            getattr(dut, f"{name}_cmd_valid").value = 0
        dut.src_smp_ready.value = 0
        dut.chk_smp_ready.value = 0
        dut.strm_data_ready.value = 0
        await RisingEdge(dut.clk)
        for _ in range(3):
            await RisingEdge(dut.clk)
            assert not int(dut.m_axi_arvalid.value) and not int(dut.m_axi_rready.value)
        # the memory model drops its queued responses while reset is low
        await env.reset(200)
        env.outstanding = 0
        env.ar_log.clear()
        a = cocotb.start_soon(run_samples(env, "src", *env.random_sample_command()))
        b = cocotb.start_soon(run_raw(env, "desc", *env.random_raw_command("desc")))
        await a
        await b
        check_ar_log(env)

    await with_timeout(body(), watchdog_cycles(100000) * PERIOD_NS, "ns")


def read_dma_sources():
    names = ["icu_read_dma.v", "icu_read_port.v", "icu_read_raw.v", "icu_read_unpack.v", "icu_fifo.v",
             "icu_fifo_ram.v", "icu_ram_1r1w.v"]
    checkers = ["icu_read_dma_chk.sv", "icu_read_port_chk.sv", "icu_fifo_chk.sv", "icu_fifo_ram_chk.sv"]
    return [RTL / n for n in names] + [ROOT / "dv" / "checkers" / n for n in checkers]


@pytest.mark.parametrize("build", ["large", "small"])
def test_read_dma(build):
    spc, bits = (2, 16) if build == "large" else (1, 12)
    run(f"read_dma_{build}", "icu_read_dma", read_dma_sources(), "test_read_dma", Path(__file__).parent,
        parameters={"SAMPLES_PER_CLOCK": spc, "SAMPLE_BITS": bits}, checkers=False,
        extra_env={"ICU_SPC": str(spc), "ICU_SAMPLE_BITS": str(bits)})
