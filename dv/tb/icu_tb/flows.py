"""Steps shared by the top-level tests."""

from collections import Counter

from . import spec
from .driver import CQ_BASE, OUT_BASE, Driver
from .env import Env
from .samples import generate
from .scoreboard import Scoreboard


async def bring_up(dut, read_latency=None, configure=True, **driver_options):
    env = Env(dut, read_latency=read_latency)
    await env.start()
    driver = Driver(env, Scoreboard(env), **driver_options)
    if configure:
        await driver.configure()
    return env, driver


def segment(env, name, width=128, bits=None, seed=None):
    bits = bits or env.params["SAMPLE_BITS"]
    return generate(name, width, bits, env.seed if seed is None else seed)


def record_write_cycle(env, driver, job):
    """Cycle at which the record of `job` was written (AW of its completion-ring slot)."""
    slot = driver.done.index(job) % driver.cq_size
    address = CQ_BASE + slot * spec.REC_BYTES
    cycles = [b.cycle for b in env.mem.write_log[job.writes_before:] if b.addr == address]
    return cycles[0] if cycles else None


def stream_bursts(env, driver, job):
    """Write bursts of `job`'s stream in the output ring."""
    start = OUT_BASE + job.ring_offset if getattr(job, "ring_offset", None) is not None else OUT_BASE
    length = spec.roundup16(len(job.expected.stream))
    return [b for b in env.mem.write_log[job.writes_before:]
            if OUT_BASE <= b.addr < OUT_BASE + driver.out_size
            and (b.addr - start) % driver.out_size < length]


def stream_last_beat(driver, job, offset=None):
    offset = driver.fill if offset is None else offset
    length = spec.roundup16(len(job.expected.stream))
    return OUT_BASE + (offset + length - 16) % driver.out_size


async def expect_int_status(env, mask, value, what):
    seen = await env.apb.read(spec.INT_STATUS)
    env.check(seen & mask == value, f"{what}: INT_STATUS 0x{seen:02x}, expected bits 0x{mask:02x} = 0x{value:02x}")
    return seen


def stream_parts(stream, build):
    """Status and the part bits of every pass present, read with the model's parser."""
    from icu_model import stream as model_stream
    status, _, _, info = model_stream.parse_stream(bytes(stream), complete=True, build=build, decode=False)
    parts = "".join("".join(map(str, part)) for pass_parts in info.passes for part in pass_parts)
    return status, parts, len(info.passes)


def tree_quads(nodes, geo):
    """Every quad of a segment's tree nodes by (sub-stream, block row, quad), as the tuple of its four values."""
    return {(v, i, q): tuple(int(x) for x in nodes[v][i, 4 * q:4 * q + 4])
            for v in range(4) for i in range(geo.counts[v]) for q in range(geo.Q)}


def unique_late_quad(nodes, width, levels, lanes, wanted):
    """The last quad of the segment whose values pass wanted and occur nowhere else: (v, i, q), its values and its
    buffer address."""
    from icu_model import tree
    geo = tree.geometry(width, levels)
    quads = tree_quads(nodes, geo)
    seen = Counter(quads.values())
    for block in reversed(range(geo.nblocks)):
        v, i = tree.substream_of(block), block // 4
        for q in reversed(range(geo.Q)):
            quad = quads[v, i, q]
            if wanted(quad) and seen[quad] == 1:
                return (v, i, q), quad, geo.address(v, i, q, lanes)[1]
    raise AssertionError("no quad of the segment passes the check and occurs only once")
