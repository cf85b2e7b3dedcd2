"""Decoder lanes: state tables against the model's decoder, decision rate, ECC on Y, abort and reset."""

import os
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(Path(__file__).resolve().parent))
from icu_sim import run  # noqa: E402
from test_dec_front import STREAM_ADDR, decode_and_compare, sources, checkers, tb_parameters  # noqa: E402

SET_TYPE_A = 1
SET_DONE = 3


def lane_handle(dut, lane):
    return dut.u_front.g_lane[lane].u_lane


def store_bank(dut, lane, buf):
    return dut.u_store.g_bank[lane].g_buf[buf]


def effective_states(dut, lanes, buf, hdr):
    """Set state and sig bits of every entry, reading entries never written as the lane resolves them."""
    from icu_model.tree import geometry
    geo = geometry(hdr.width, hdr.levels)
    tables = {}
    for lane in range(lanes):
        written = int(store_bank(dut, lane, buf).written_reg.value)
        activated = int(lane_handle(dut, lane).u_visit.sort_work_reg.value)
        memory = lane_handle(dut, lane).u_state.mem_reg
        tables[lane] = (written, activated, memory)
    out = []
    for v in range(4):
        lane = v % lanes
        written, activated, memory = tables[lane]
        sets = [[0] * geo.Q for _ in range(geo.counts[v])]
        sigs = [[[0] * 4 for _ in range(geo.Q)] for _ in range(geo.counts[v])]
        for i in range(geo.counts[v]):
            for q in range(geo.Q):
                _, addr = geo.address(v, i, q, lanes)
                if (written >> addr) & 1:
                    word = int(memory[addr].value)
                    sets[i][q] = word >> 4
                    sigs[i][q] = [(word >> j) & 1 for j in range(4)]
                elif q == 0:
                    sets[i][q] = SET_TYPE_A
                elif q < 4:
                    sets[i][q] = SET_TYPE_A if sets[i][0] == SET_DONE else 0
                else:
                    sets[i][q] = SET_TYPE_A if (activated >> addr) & 1 else 0
        out.append((sets, sigs))
    return out


async def compare_states(dut, env, stream, avail=None, complete=True):
    from icu_dec_env import expected, model_decoder
    avail = len(stream) if avail is None else avail
    status, hdr, nodes, info = expected(stream[:avail], avail, complete)
    assert status in (0, 1), info.reason
    dec = model_decoder(info, hdr)
    seen = effective_states(dut, env.lanes, env.wr_buf, hdr)
    for v in range(4):
        want_set = dec.state[v]["set"].tolist()
        want_sig = dec.state[v]["sig"].tolist()
        sets, sigs = seen[v]
        for i in range(len(sets)):
            assert sets[i] == want_set[i], f"sub-stream {v} block {i}: sets {sets[i]} != {want_set[i]}"
            assert sigs[i] == want_sig[i], f"sub-stream {v} block {i}: sig {sigs[i]} != {want_sig[i]}"


@cocotb.test()
async def state_tables(dut):
    """State tables after whole, budgeted and truncated streams match the model decoder's."""
    from icu_dec_env import DecEnv, make_segment
    from icu_model.stream import build_stream
    env = DecEnv(dut, 21)
    await env.reset()
    bits = env.p["SAMPLE_BITS"]
    for k, (name, width, levels, budget, avail) in enumerate([
            ("texture", 128, 4, 0, None), ("edges", 64, 3, 300, None), ("noise", 48, 4, 0, 500),
            ("periodic64", 128, 2, 700, 350), ("gradient", 32, 1, 0, None), ("checkerboard", 64, 4, 0, None)]):
        _, hdr, passes = make_segment(name, width, bits, "53", levels, k)
        stream, _ = build_stream(hdr, passes, budget)
        complete = avail is None
        await decode_and_compare(env, stream, avail=avail, complete=complete, wr_buf=k & 1, log=dut._log)
        await compare_states(dut, env, stream, avail, complete)


@cocotb.test()
async def decision_rate(dut):
    """Decisions per clock of each lane on textured, periodic and refinement-heavy segments."""
    from icu_dec_env import DecEnv, make_segment
    from icu_model.stream import build_stream
    width = int(os.environ.get("ICU_RATE_WIDTH", "512"))
    env = DecEnv(dut, 22, busy=0.0)
    await env.reset()
    bits = env.p["SAMPLE_BITS"]
    width = min(width, env.p["MAX_COLUMNS"])
    lanes = [lane_handle(dut, lane) for lane in range(env.lanes)]
    for name, filt, levels, bpp in (("texture", "97", 4, 2), ("periodic64", "97", 4, 2), ("noise", "53", 4, 8),
                                    ("texture", "97", 1, 2), ("texture", "97", 2, 2), ("texture", "97", 3, 2)):
        _, hdr, passes = make_segment(name, width, bits, filt, levels, 1)
        budget = 32 * width * bpp // 8
        stream, _ = build_stream(hdr, passes, budget)
        counts = [0] * env.lanes
        stepping = [0] * env.lanes

        def probe():
            for k, lane in enumerate(lanes):
                if int(lane.fire.value):
                    counts[k] += 1
                if int(lane.lane_state_reg.value) == 2:
                    stepping[k] += 1

        env.mem[STREAM_ADDR:STREAM_ADDR + len(stream)] = stream
        result = await env.decode(STREAM_ADDR, len(stream), True, probe=probe, timeout=3000000)
        assert result["status"] == 0
        cycles = result["cycles"]
        for k in range(env.lanes):
            dut._log.info("%s L=%d %d bpp, 32x%d: lane %d %d decisions, %.3f per clock of the segment, "
                          "%.3f per clock while stepping", name, levels, bpp, width, k, counts[k], counts[k] / cycles,
                          counts[k] / max(stepping[k], 1))
        dut._log.info("%s L=%d: %d cycles for %d samples (%.2f samples per clock)", name, levels, cycles,
                      32 * width, 32 * width / cycles)


@cocotb.test()
async def ecc_on_y(dut):
    """Single-bit errors in Y are corrected on both read ports, double-bit errors are flagged."""
    from icu_dec_env import DecEnv, expected, expected_image, make_segment
    from icu_model.stream import build_stream
    env = DecEnv(dut, 23)
    await env.reset()
    bits = env.p["SAMPLE_BITS"]
    quad_bits = 4 * env.coef_bits
    _, hdr, passes = make_segment("texture", 128, bits, "53", 4, 4)
    stream, _ = build_stream(hdr, passes, 0)
    await decode_and_compare(env, stream, complete=True, wr_buf=0)
    status, hdr, nodes, info = expected(stream, len(stream), True)
    image, words = expected_image(nodes, hdr, env.lanes)
    ram = store_bank(dut, 0, 0).u_ram.mem_reg
    for addr, flips in ((3, (5,)), (7, (quad_bits + 2,)), (9, (0, 40))):
        word = int(ram[addr].value)
        for bit in flips:
            word ^= 1 << bit
        ram[addr].value = word
    await FallingEdge(dut.clk)
    dut.yr_buf.value = 0
    dut.wr_buf.value = 1
    corr = uncorr = 0
    for addr in (3, 7, 9, 11):
        dut.yr_en.value = 1
        dut.yr_bank.value = 0
        dut.yr_addr.value = addr
        await FallingEdge(dut.clk)
        dut.yr_en.value = 0
        for _ in range(2):
            await FallingEdge(dut.clk)
        await ReadOnly()
        cb = env.coef_bits
        raw = int(dut.yr_quad.value)
        quad = tuple(((raw >> (j * cb)) & ((1 << cb) - 1)) - ((1 << cb) if (raw >> (j * cb + cb - 1)) & 1 else 0)
                     for j in range(4))
        corr += int(dut.yr_corr.value)
        uncorr += int(dut.yr_uncorr.value)
        if addr != 9:
            assert quad == image[0][addr], (addr, quad, image[0][addr])
        else:
            assert int(dut.yr_uncorr.value) == 1
        await FallingEdge(dut.clk)
    assert corr == 2 and uncorr == 1, (corr, uncorr)

    # a double-bit error met by a lane while it decodes is reported at done
    _, hdr, passes = make_segment("noise", 128, bits, "53", 4, 5)
    stream, _ = build_stream(hdr, passes, 0)
    env.mem[STREAM_ADDR:STREAM_ADDR + len(stream)] = stream
    injected = []

    async def inject():
        # two flipped bits in entry 0 of block 0, which every later step visits again
        lane = lane_handle(dut, 0)
        while True:
            await FallingEdge(dut.clk)
            if int(lane.lane_state_reg.value) == 2 and int(lane.plane_reg.value) < hdr.n_top - 3:
                break
        ram = store_bank(dut, 0, 1).u_ram.mem_reg
        ram[0].value = int(ram[0].value) ^ 0x11
        injected.append(True)

    cocotb.start_soon(inject())
    result = await env.decode(STREAM_ADDR, len(stream), True, wr_buf=1)
    assert injected and result["ecc_error"] == 1, (injected, result["ecc_error"])
    assert result["status"] == 0


@cocotb.test()
async def abort_and_reset(dut):
    """Flush and reset in mid-decode; the next job decodes correctly, including on the first cycle."""
    from icu_dec_env import DecEnv, make_segment
    from icu_model.stream import build_stream
    env = DecEnv(dut, 24)
    await env.reset()
    bits = env.p["SAMPLE_BITS"]
    _, hdr, passes = make_segment("texture", 128, bits, "53", 4, 6)
    stream, _ = build_stream(hdr, passes, 0)
    env.mem[STREAM_ADDR:STREAM_ADDR + len(stream)] = stream
    for stop_after in (3, 40, 900, 3000):
        await FallingEdge(dut.clk)
        dut.cfg_addr.value = STREAM_ADDR
        dut.cfg_length.value = len(stream)
        dut.cfg_complete.value = 1
        dut.start.value = 1
        await FallingEdge(dut.clk)
        dut.start.value = 0
        for _ in range(stop_after):
            await FallingEdge(dut.clk)
        if stop_after % 2:
            dut.flush.value = 1
            await FallingEdge(dut.clk)
            dut.flush.value = 0
            await decode_and_compare(env, stream, complete=True, log=dut._log)
        else:
            # a job starts in the first cycle after the reset ends
            dut.rst_n.value = 0
            await FallingEdge(dut.clk)
            dut.rst_n.value = 1
            await decode_and_compare(env, stream, complete=True, log=dut._log, immediate=True)


TESTS = ["state_tables", "decision_rate", "ecc_on_y", "abort_and_reset"]


@pytest.mark.parametrize("build", ["large", "small"])
@pytest.mark.parametrize("testcase", TESTS)
def test_dec_lane(build, testcase, monkeypatch):
    monkeypatch.delenv("PYTEST_CURRENT_TEST", raising=False)
    run(f"dec_lane_{build}_{testcase}", "icu_dec_tb", sources() + checkers(), "test_dec_lane", Path(__file__).parent,
        parameters=tb_parameters(build), testcase=testcase, seed=13, checkers=False,
        extra_env={"ICU_BUILD": build}, timeout_cycles=4000000)
