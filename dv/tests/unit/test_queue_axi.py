"""Registers and job queue on the real read and write DMA engines and an AXI memory, with the scheduler modelled.

Descriptors are fetched and records written over AXI; expected values follow the interface specification.
"""

import sys
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiBus, AxiRam

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))
from icu_sim import BUILD_PARAMS, RTL, run  # noqa: E402
from test_regs import (  # noqa: E402
    CNT_DONE, CNT_FAILED, CQ_ADDR, CQ_HEAD, CTRL, DQ_ADDR, DQ_HEAD, INT_DONE, INT_HALT, INT_SEG_FAIL, INT_STATUS,
    MEM_BYTES, OUT_WPTR, STATUS, Bench, aborted_record, build_of_env, descriptor_ok, encode_descriptor,
    expected_record, mixed_descriptors, run_ring,
)


class AxiMemory:
    def __init__(self, ram):
        self.ram = ram

    def write_words(self, addr, words):
        self.ram.write(addr % MEM_BYTES, b"".join(w.to_bytes(4, "little") for w in words))

    def read_words(self, addr, count):
        data = self.ram.read(addr % MEM_BYTES, 4 * count)
        return [int.from_bytes(data[4 * i:4 * i + 4], "little") for i in range(count)]


class AxiBench(Bench):
    """The DMA engines replace the requester models; the scheduler stays modelled."""

    def __init__(self, dut, seed, build):
        self.dut = dut
        self.build = build
        import random
        self.rng = random.Random(seed)
        from cocotbext.apb import ApbBus, ApbMaster
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.clk)
        self.ram = AxiRam(AxiBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n, reset_active_level=False,
                          size=MEM_BYTES)
        self.mem = AxiMemory(self.ram)
        self.job_latency = (5, 60)
        self.forced_statuses = deque()
        self.jobs_seen = []
        self.results = {}
        self.commits = []
        self.flushes = 0
        self.cycle = 0
        self.next_offset = 0
        self.out_of_reset = False
        self.status_setups = deque()
        self.busy_cycles = 0
        self.bus_drain = 0
        self.bus_drain_limit = 0
        self.bus_held = False
        for name in ("job_ready", "ret_valid"):
            getattr(dut, name).value = 0
        self.set_ret(None)

    def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        cocotb.start_soon(self.watchdog())
        cocotb.start_soon(self.scheduler_model())
        cocotb.start_soon(self.commit_monitor())
        cocotb.start_soon(self.busy_model())

    def fetch_events(self):
        """Error beats on ID 0 of the AXI ports."""
        dut = self.dut
        beat = int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) and int(dut.m_axi_rid.value) == 0
        return int(beat and int(dut.m_axi_rresp.value) != 0)

    async def commit_monitor(self):
        while True:
            await RisingEdge(self.dut.clk)
            if self.out_of_reset and self.dut.out_commit.value:
                self.commits.append(int(self.dut.out_commit_ptr.value))


async def start_axi_bench(dut, seed):
    bench = AxiBench(dut, seed, build_of_env())
    bench.start()
    await bench.reset()
    return bench


@cocotb.test()
async def records_over_axi(dut):
    """Good and bad descriptors fetched over AXI; records land in ring order and OUT_WPTR follows the commits."""
    bench = await start_axi_bench(dut, 31)
    out_size = 0x10000
    descriptors = mixed_descriptors(bench.build)
    await run_ring(bench, descriptors, out_size=out_size)
    await bench.poll(CQ_HEAD, len(descriptors))
    await bench.poll(STATUS, 0, mask=1)
    good = [descriptor_ok(words, bench.build, out_size) for words in descriptors]
    assert bench.jobs_seen == [words[0] >> 16 for words, ok in zip(descriptors, good) if ok]
    done = 0
    for index, (words, ok) in enumerate(zip(descriptors, good)):
        result = bench.results[words[0] >> 16] if ok else None
        record = bench.record(index)
        assert record == expected_record(words, result), f"record {index}: {record}"
        done += ((record[0] >> 16) & 0xFF) < 0x10
    assert await bench.read(CNT_DONE) == done
    assert await bench.read(CNT_FAILED) == len(descriptors) - done
    assert await bench.read(DQ_HEAD) == len(descriptors)
    assert await bench.read(OUT_WPTR) == bench.next_offset
    status = await bench.read(INT_STATUS)
    assert status & INT_DONE and status & INT_SEG_FAIL


@cocotb.test()
async def abort_over_axi(dut):
    """Abort with jobs in the scheduler: ABORTED records in order over AXI, then HALTED with code 3."""
    bench = await start_axi_bench(dut, 32)
    bench.job_latency = (600, 900)
    descriptors = [encode_descriptor(700 + i) for i in range(5)]
    await run_ring(bench, descriptors)
    await bench.poll(CQ_HEAD, 1)
    await bench.write(CTRL, 2)
    await bench.poll(STATUS, 0x302, mask=0xF07)
    head = await bench.read(DQ_HEAD)
    assert await bench.read(CQ_HEAD) == head
    assert await bench.read(CTRL) == 0
    assert (await bench.read(INT_STATUS)) & INT_HALT
    finished = 0
    for index in range(head):
        words = descriptors[index]
        record = bench.record(index)
        if record != aborted_record(words):
            assert finished == index
            assert record == expected_record(words, bench.results[words[0] >> 16])
            finished += 1
    assert 1 <= finished < head
    # the output ring pointer stays at the last committed stream
    expected_wptr = bench.commits[-1] if bench.commits else 0
    assert await bench.read(OUT_WPTR) == expected_wptr
    assert bench.mem.read_words(CQ_ADDR, 1)[0] & 0xFFFF == 700
    assert bench.mem.read_words(DQ_ADDR, 1)[0] >> 16 == 700


@pytest.mark.parametrize("build", ["large", "small"])
def test_queue_axi(build):
    names = ["icu_fifo.v", "icu_fifo_ram.v", "icu_ram_1r1w.v", "icu_ram_sp.v", "icu_regs.v", "icu_desc_check.v",
             "icu_job_queue.v"]
    sources = [RTL / name for name in names]
    sources += sorted(RTL.glob("icu_read_*.v")) + sorted(RTL.glob("icu_write_*.v"))
    sources.append(Path(__file__).resolve().parent / "icu_ctrl_axi_tb.v")
    run(
        name=f"queue_axi_{build}",
        toplevel="icu_ctrl_axi_tb",
        sources=sources,
        test_module="test_queue_axi",
        module_dir=Path(__file__).resolve().parent,
        parameters=BUILD_PARAMS[build],
        extra_env={"ICU_BUILD": build},
        timeout_cycles=400000,
    )
