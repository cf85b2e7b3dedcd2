"""Registers and job queue on the real read and write DMA engines and an AXI memory, with the scheduler modelled.

Descriptors are fetched and records written over AXI; expected values follow the interface specification.
"""

import sys
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiBus, AxiRam

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))
from icu_sim import BUILD_PARAMS, RTL, run  # noqa: E402
from test_regs import (  # noqa: E402
    CNT_DONE, CNT_FAILED, CNT_WR_ERR, CQ_ADDR, CQ_HEAD, CTRL, DQ_ADDR, DQ_HEAD, DQ_TAIL, INT_DONE, INT_HALT,
    INT_SEG_FAIL, INT_STATUS, MEM_BYTES, OUT_WPTR, STATUS, Bench, aborted_record, build_of_env, decode_descriptor,
    descriptor_ok, encode_descriptor, expected_record, mixed_descriptors, run_ring,
)

ID_REC, ID_SMP = 1, 2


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

    def __init__(self, dut, seed, build, **mem_args):
        self.dut = dut
        self.build = build
        import random
        self.rng = random.Random(seed)
        from cocotbext.apb import ApbBus, ApbMaster
        self.apb = ApbMaster(ApbBus.from_prefix(dut, "s_apb"), dut.clk)
        if mem_args:
            # latency and error ranges
            from icu_axi_mem import IcuAxiMem
            self.ram = IcuAxiMem(dut, MEM_BYTES, seed, **mem_args)
        else:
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
        self.log = []
        for name in ("job_ready", "ret_valid", "smp_cmd_valid", "smp_cmd_addr", "smp_cmd_stride", "smp_cmd_bytes",
                     "smp_cmd_rows", "smp_valid", "smp_data", "smp_strb"):
            getattr(dut, name).value = 0
        self.set_ret(None)

    def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        cocotb.start_soon(self.watchdog())
        cocotb.start_soon(self.scheduler_model())
        cocotb.start_soon(self.commit_monitor())
        cocotb.start_soon(self.busy_model())
        cocotb.start_soon(self.bus_monitor())

    def fetch_events(self):
        """Error beats on ID 0 of the AXI ports."""
        dut = self.dut
        beat = int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) and int(dut.m_axi_rid.value) == 0
        return int(beat and int(dut.m_axi_rresp.value) != 0)

    async def bus_monitor(self):
        """AR, AW and B handshakes, sampled half a cycle before the edge that takes them."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                continue
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                self.log.append(("aw", self.cycle, int(dut.m_axi_awid.value), int(dut.m_axi_awaddr.value)))
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                self.log.append(("ar", self.cycle, int(dut.m_axi_arid.value), int(dut.m_axi_araddr.value)))
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                self.log.append(("b", self.cycle, int(dut.m_axi_bid.value), int(dut.m_axi_bresp.value)))

    async def commit_monitor(self):
        while True:
            await RisingEdge(self.dut.clk)
            if self.out_of_reset and self.dut.out_commit.value:
                self.commits.append(int(self.dut.out_commit_ptr.value))


async def start_axi_bench(dut, seed, **mem_args):
    bench = AxiBench(dut, seed, build_of_env(), **mem_args)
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


async def write_samples(bench, addr, stride, row_bytes, rows):
    """The decode job's sample rows into the write DMA, until the abort's flush."""
    dut = bench.dut
    beats = -(-row_bytes // 16)
    await FallingEdge(dut.clk)
    dut.smp_cmd_addr.value = addr
    dut.smp_cmd_stride.value = stride
    dut.smp_cmd_bytes.value = row_bytes
    dut.smp_cmd_rows.value = rows
    dut.smp_cmd_valid.value = 1
    while True:
        await ReadOnly()
        if int(dut.smp_cmd_ready.value):
            break
        await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.smp_cmd_valid.value = 0
    for _ in range(beats * rows):
        dut.smp_valid.value = 1
        dut.smp_data.value = bench.rng.getrandbits(128)
        dut.smp_strb.value = 0xFFFF
        while True:
            await ReadOnly()
            flushed = int(dut.sched_flush.value)
            taken = int(dut.smp_ready.value)
            await FallingEdge(dut.clk)
            if flushed or taken:
                break
        if flushed:
            break
    dut.smp_valid.value = 0


@cocotb.test()
async def aborted_record_after_sample_responses(dut):
    """The ABORTED record of a decode job goes out only after every sample burst of the job has its response."""
    bench = await start_axi_bench(dut, 33, write_delay=(30, 30))
    bench.job_latency = (5000, 5000)
    descriptors = [decode_descriptor(1300, dst=0xA0000, dst_stride=64)]
    await run_ring(bench, descriptors)
    while 1300 not in bench.jobs_seen:
        await bench.wait_cycles(1)
    cocotb.start_soon(write_samples(bench, 0xA0000, 64, 48, 32))
    while not [entry for entry in bench.log if entry[0] == "aw" and entry[2] == ID_SMP]:
        await bench.wait_cycles(1)
    await bench.wait_cycles(13)
    await bench.write(CTRL, 2)
    await bench.poll(STATUS, 0x302, mask=0xF07)
    assert await bench.read(CQ_HEAD) == 1
    assert bench.record(0) == aborted_record(descriptors[0])

    issued = [cycle for kind, cycle, ident, *_ in bench.log if kind == "aw" and ident == ID_SMP]
    answered = [cycle for kind, cycle, ident, *_ in bench.log if kind == "b" and ident == ID_SMP]
    record = [cycle for kind, cycle, ident, *_ in bench.log if kind == "aw" and ident == ID_REC]
    assert len(issued) >= 2 and len(answered) == len(issued), (issued, answered)
    assert len(record) == 1
    dut._log.info("sample bursts issued %s, answered %s, record address at cycle %d", issued, answered, record[0])
    assert record[0] > max(answered), "the ABORTED record overtook a sample burst's response"


@cocotb.test()
async def abort_record_error_over_axi(dut):
    """An ABORTED record answered with SLVERR ends the abort with HALT_CODE 2; ENABLE writes it to the same slot."""
    bench = await start_axi_bench(dut, 34, write_delay=(0, 4))
    bench.job_latency = (5000, 5000)
    descriptors = [encode_descriptor(1400 + i, width=16, levels=1, decode_back=0) for i in range(5)]
    await run_ring(bench, descriptors[:3])
    for index, words in enumerate(descriptors):
        bench.mem.write_words(DQ_ADDR + 32 * index, words)
    await bench.poll(DQ_HEAD, 3)
    bench.ram.error_ranges.append((CQ_ADDR, CQ_ADDR + 32))
    await bench.write(CTRL, 2)
    end = bench.cycle + 2000
    while (await bench.read(STATUS)) & 0xF07 != 0x203:
        assert bench.cycle < end, "the abort did not end after its record write failed"
        await bench.wait_cycles(8)
    failed = [entry[1] for entry in bench.log if entry[0] == "b" and entry[2] == ID_REC and entry[3]]
    halted = [entry[1] for entry in bench.log if entry[0] == "halted" and entry[2]]
    dut._log.info("failed record response at cycle %s, HALTED from cycle %s", failed, halted)
    assert len(failed) == 1 and len(halted) == 1
    assert await bench.read(CTRL) == 0
    assert (await bench.read(INT_STATUS)) & INT_HALT
    assert await bench.read(CQ_HEAD) == 0
    assert await bench.read(CNT_WR_ERR) == 1

    bench.ram.error_ranges.clear()
    await bench.write(DQ_TAIL, 5)
    bench.job_latency = (5, 20)
    await bench.write(CTRL, 1)
    await bench.poll(CQ_HEAD, 5)
    await bench.poll(STATUS, 0, mask=0xF07)
    for index in range(3):
        assert bench.record(index) == aborted_record(descriptors[index]), f"record {index}"
    for index in range(3, 5):
        words = descriptors[index]
        assert bench.record(index) == expected_record(words, bench.results[words[0] >> 16]), f"record {index}"
    record_writes = [entry[3] for entry in bench.log if entry[0] == "aw" and entry[2] == ID_REC]
    assert record_writes == [CQ_ADDR + 32 * i for i in (0, 0, 1, 2, 3, 4)]
    third = [entry[1] for entry in bench.log if entry[0] == "b" and entry[2] == ID_REC][3]
    fetched = [entry[1] for entry in bench.log if entry[0] == "ar" and entry[3] >= DQ_ADDR + 96]
    assert fetched and min(fetched) > third, "a descriptor was fetched before the ABORTED records"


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
