"""Top-level tests: several features of the other top-level files in one simulation each, on both builds."""

from pathlib import Path

import cocotb
import pytest

import test_top
import test_top_decode
import test_top_traffic
from icu_tb import launch, spec
from icu_tb.flows import bring_up
from icu_tb.params import Case, params

HERE = Path(__file__).resolve().parent
BOTH = ("small", "large")

CASES = {
    "top_features_queue": Case(builds=BOTH),
    "top_features_traffic": Case(builds=BOTH),
    "top_features_decode": Case(builds=BOTH),
}

COUNTERS = [offset for _, offset, access, _, _ in spec.REGISTERS if access == "RC"]


async def restart(env, driver, configure=True, **sizes):
    """Disable the unit, clear INT_STATUS and the counters, and set the rings up again with `sizes`."""
    await env.apb.write(spec.CTRL, 0)
    await env.apb.write(spec.INT_STATUS, spec.INT_ALL)
    for offset in COUNTERS:
        await env.apb.write(offset, 0)
    driver.dq_size = sizes.get("dq_size", 16)
    driver.cq_size = sizes.get("cq_size", 16)
    driver.out_size = sizes.get("out_size", 1 << 20)
    if configure:
        await driver.configure()


@cocotb.test()
async def top_features_queue(dut):
    env, driver = await bring_up(dut, configure=False)

    # fetch error, interrupt enables and write-one-to-clear, from reset
    await test_top.interrupts(env, driver)

    # abort while the descriptor fetch waits for its data
    await restart(env, driver)
    env.mem.read_latency = 400
    await test_top_decode.abort_fetch(env, driver)

    # abort with three segments in flight
    await restart(env, driver)
    await test_top_decode.abort_mid_segment(env, driver, width=128, budget=1200)

    # completion ring of four slots
    await restart(env, driver, cq_size=4)
    await test_top.completion_ring_full(env, driver, width=16)
    env.finish()


@cocotb.test()
async def top_features_traffic(dut):
    env, driver = await bring_up(dut, out_size=768)

    # output ring smaller than two streams
    await test_top_traffic.small_output_ring(env, driver, width=64, budget=500)

    # held and random write responses
    await restart(env, driver)
    await test_top_traffic.bresp_delays(env, driver, width=64, budgets=(300, 450, 250))
    env.mem.bresp_delay = 0
    env.mem.bresp_jitter = 0

    # SLVERR on the stream and on a decode job's samples
    await restart(env, driver)
    await test_top_traffic.stream_write_error(env, driver, width=64, budget=450)
    env.finish()


@cocotb.test()
async def top_features_decode(dut):
    # the buffers come first, so neither buffer of a pair holds one of their segments from an earlier job
    env, driver = await bring_up(dut, dq_size=32, cq_size=32)
    await test_top.s1_buffers(env, driver, points=((4, "texture", 64), (3, "edges", 48)))

    # length fields and width codes of a decode job's stream
    await restart(env, driver, dq_size=32, cq_size=32)
    await test_top_decode.decode_length_fields(env, driver, width=32)

    # flat segment and empty bodies
    await restart(env, driver)
    await test_top_decode.decode_flat_and_empty(env, driver, widths=(32, 32, 48))
    env.finish()


@pytest.mark.parametrize("build,case", params(CASES))
def test_top_features(build, case):
    launch.run_case(build, case, "test_top_features", HERE, seed=6, watchdog=CASES[case].watchdog)
