import fcntl
import os
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

HERE = Path(__file__).resolve().parent
for _path in (HERE, HERE.parent, HERE.parents[1], HERE.parents[1] / "model", HERE.parent / "cases"):
    if str(_path) not in sys.path:
        sys.path.insert(0, str(_path))

import test_dec_lane as dec_lane  # noqa: E402
import test_enc_lane as enc_lane  # noqa: E402
import lane_cases  # noqa: E402
from icu_model import codec, coder, dwt, tree  # noqa: E402
from icu_sim import BUILD, BUILD_PARAMS, CHECKERS, RTL, run  # noqa: E402

# clocks a part may spend without a decision, as the lanes' own rate tests allow them
ENCODER_REFILL = enc_lane.refill_clocks
DECODER_REFILL = dec_lane.REFILL_LIMIT

# Clocks allowed per change of chunk: none for the encoder, whose search maps are flip-flops, and for the decoder
# the largest wait the specification gives for a first-level word it does not hold (section Decoder lane summaries).
ENCODER_CHUNK_CLOCKS = 0
DECODER_CHUNK_CLOCKS = 3

NARROW = (16, 32, 48, 64)

# 22 blocks per sub-stream at L = 3 and 5 or 6 at L = 4, so the last group of every sub-stream is partial, and
# 88 group words per sub-stream at L = 1, which fill more than one chunk in every lane
GROUP_WIDTH = 176


def build_name():
    return os.environ.get("ICU_BUILD", "large")


def full_width():
    return BUILD_PARAMS[build_name()]["MAX_COLUMNS"]


def lanes():
    return BUILD_PARAMS[build_name()]["LANES"]


def sample_bits():
    return BUILD_PARAMS[build_name()]["SAMPLE_BITS"]


def rate_segments(family):
    """Segments of one family of rate cases at full width: sparse maps, refinement-heavy tables, dense maps, or
    the pending-set queue."""
    width = full_width()
    count = lanes()
    out = []
    if family == "sparse":
        for levels in (3, 4):
            out.append(("sparsest", width, levels, lane_cases.sparsest(width, levels, count)))
            out.append(("split at chunk end", width, levels, lane_cases.split_at_chunk_end(width, levels, count)))
    elif family == "refine":
        for levels in (2, 4):
            out.append(("refinement heavy", width, levels, lane_cases.refinement_heavy(width, levels)))
    elif family == "dense":
        for levels in (3, 4):
            out.append(("chunk all split", width, levels, lane_cases.chunk_all_split(width, levels, count)))
        for levels in (1, 2, 4):
            out.append(("groups all split", width, levels, lane_cases.groups_all_split(width, levels)))
    else:
        for levels in (3, 4):
            out.append(("queue full", width, levels, lane_cases.queue_full(width, levels)))
    return out


def report(dut, rows):
    path = Path(os.environ.get("ICU_REPORT", "lane_cases_rate.txt"))
    with path.open("a") as f:
        for row in rows:
            f.write(" ".join(str(x) for x in row) + "\n")
    for row in rows:
        dut._log.info("%s", row)


def texture(width, levels, seed, passes=None):
    """Texture with the final plane of its first `passes` passes, so the model stays short at full width."""
    bits = sample_bits()
    samples = lane_cases.generated("texture", width, bits, seed)
    coef = dwt.forward(samples, bits, "53", levels)
    top = tree.n_top(coef)
    return coef, top, 0 if passes is None else max(top - passes, 0)


# encoder lane

async def watch_idle(dut, idle):
    """Notes the decision count at every pass clock without a decision or a stall."""
    last = (0, 0, 0)
    while True:
        await RisingEdge(dut.clk)
        now = (int(dut.pass_clocks.value), int(dut.decision_count.value), int(dut.stall_clocks.value))
        if now[0] == last[0] + 1 and now[1:] == last[1:]:
            idle.append(now[1])
        last = now


def gaps_inside_parts(idle, parts):
    """Runs of idle clocks between two decisions of one part, as (clocks, sub-stream, plane, decision before,
    decision after), longest first."""
    runs = {}
    for count in idle:
        runs[count] = runs.get(count, 0) + 1
    out = []
    start = 0
    for v, n, visits in parts:
        for count, clocks in runs.items():
            if start < count < start + len(visits):
                out.append((clocks, v, n, visits[count - start - 1], visits[count - start]))
        start += len(visits)
    return sorted(out, key=lambda row: -row[0])


async def encode_rate(bench, label, nodes, width, levels):
    dut = bench.dut
    n_top = lane_cases.top_of(nodes)
    idle = []
    watch = cocotb.start_soon(watch_idle(dut, idle))
    decisions, clocks, _, parts = await bench.code(nodes, n_top, width, levels, 0, label=label)
    watch.cancel()
    stalls = int(dut.stall_clocks.value)
    places = lane_cases.decisions(nodes, levels, width, bench.build.lanes, n_top, 0, bench.slots())
    changes = lane_cases.chunk_changes(nodes, levels, width, bench.build.lanes, n_top, 0, bench.slots())
    lost = clocks - decisions - stalls - ENCODER_REFILL(levels) * parts
    gaps = gaps_inside_parts(idle, places)
    if gaps:
        dut._log.info("%s 32 by %d L = %d: idle runs inside parts (clocks, sub-stream, plane, decision before, "
                      "decision after): %s", label, width, levels, gaps[:8])
    row = (label.replace(" ", "_"), width, levels, decisions, clocks, f"{decisions / max(clocks, 1):.4f}", parts,
           changes, lost, int(dut.wait_clocks.value))
    return row, gaps


async def encoder_rates(dut, family):
    bench = enc_lane.Bench(dut, 61)
    await bench.setup()
    rows = []
    where = {}
    for label, width, levels, nodes in rate_segments(family):
        row, gaps = await encode_rate(bench, label, nodes, width, levels)
        rows.append(row)
        where[row[:3]] = gaps[:4]
    report(dut, [("encoder", build_name(), *row) for row in rows])
    over = [(row, where[row[:3]]) for row in rows if row[-2] > ENCODER_CHUNK_CLOCKS * row[-3]]
    assert not over, "clocks lost beyond the allowance ((label, width, L, decisions, clocks, rate, parts, " \
                     f"chunk changes, lost, part-end waits), longest idle runs inside parts): {over}"


@cocotb.test()
async def encoder_rates_sparse(dut):
    """One word of work per chunk, and splits in the last word of every chunk."""
    await encoder_rates(dut, "sparse")


@cocotb.test()
async def encoder_rates_refine(dut):
    """About one significant coefficient per quad, refined in every pass after the one that finds it."""
    await encoder_rates(dut, "refine")


@cocotb.test()
async def encoder_rates_dense(dut):
    """Every word of a chunk, and every group set, splitting in one plane."""
    await encoder_rates(dut, "dense")


@cocotb.test()
async def encoder_rates_queue(dut):
    """Sets to every chunk of the refinement map a few decisions apart."""
    await encoder_rates(dut, "queue")


async def encode_cut(bench, nodes, width, levels, n_top, final, pass_index):
    """Starts a segment and stops the lane halfway through pass pass_index; captured parts must be prefixes of
    the model's."""
    dut = bench.dut
    encoder = coder.Encoder(nodes, levels, trace=True)
    passes = [encoder.run_pass(n) for n in range(n_top - 1, n_top - 2 - pass_index, -1)]
    done = sum(enc_lane.decisions_of(encoder, v) for v in bench.slots())
    inside = sum(int((kinds[v] != coder.KIND_SIGN).sum()) for v in bench.slots() for kinds in encoder.kinds[-1:])
    target = done - inside + max(inside // 2, 1)
    bench.load(nodes, levels, width)
    await enc_lane.start_segment(dut, width, levels, n_top, final)
    for _ in range(bench.watchdog):
        await RisingEdge(dut.clk)
        if int(dut.decision_count.value) >= target or not int(dut.busy.value):
            break
    assert int(dut.busy.value), f"the lane finished before decision {target} of the cut pass"
    await FallingEdge(dut.clk)
    dut.stop.value = 1
    await FallingEdge(dut.clk)
    dut.stop.value = 0
    await ClockCycles(dut.clk, 2000)
    assert not int(dut.busy.value), "the lane is still busy 2,000 clocks after the stop"
    expect = [parts[v] for parts in passes for v in bench.slots()]
    got = enc_lane.read_parts(dut)
    assert len(got) <= len(expect), f"{len(got)} parts before the stop, the model has {len(expect)}"
    for index, part in enumerate(got):
        assert part == expect[index][:len(part)], f"part {index} of the cut segment is no prefix of the model's"


@cocotb.test()
async def encoder_stale_tables(dut):
    """A full-width segment stopped in its third pass, then a 32 by 16 segment at L = 4, with and without a reset
    between; then the narrow segment after a full-width one coded to its last plane."""
    bench = enc_lane.Bench(dut, 62)
    await bench.setup()
    width = full_width()
    narrow = lane_cases.point(16, 4, 0, 0, 255, -9)
    for reset in (False, True):
        coef, top, final = texture(width, 4, 7 + reset, 4)
        await encode_cut(bench, tree.to_tree(coef, 4), width, 4, top, final, 2)
        if reset:
            await FallingEdge(dut.clk)
            dut.rst_n.value = 0
            await ClockCycles(dut.clk, 3)
            dut.rst_n.value = 1
            await RisingEdge(dut.clk)
        await bench.code(narrow, lane_cases.top_of(narrow), 16, 4, 0, label=f"narrow after cut, reset {reset}")
        coef, top, _ = texture(16, 4, 8)
        await bench.code(tree.to_tree(coef, 4), top, 16, 4, 0, label="texture after cut")
    nodes = lane_cases.sparsest(width, 4, bench.build.lanes)
    await bench.code(nodes, lane_cases.top_of(nodes), width, 4, 0, label="sparsest")
    await bench.code(narrow, lane_cases.top_of(narrow), 16, 4, 0, label="narrow after sparsest")


@cocotb.test()
async def encoder_first_segment(dut):
    """The first segment after power-up and reset. Verilator starts every RAM model with random words
    (--x-initial unique and +verilator+rand+reset+2, seeded by ICU_INIT_SEED), so the lane's tables and maps
    hold random words; this test must be the first in its simulation."""
    bench = enc_lane.Bench(dut, 63)
    await bench.setup()
    width = full_width()
    coef, top, final = texture(width, 4, 9, 3)
    await bench.code(tree.to_tree(coef, 4), top, width, 4, final, label="first after reset")
    narrow = lane_cases.point(16, 4, 0, 0, 255, 9)
    await bench.code(narrow, lane_cases.top_of(narrow), 16, 4, 0, label="narrow after the first")


def group_segments(levels):
    """Pairs of segments for one reset: a first that splits every group set, in its first plane or over its
    passes, and a second at the same levels with one coefficient, which leaves every other group set TYPE_A."""
    quiet = lane_cases.point(GROUP_WIDTH, levels, 2, 5, 4 ** levels - 2, -5)
    return [("every group split in one plane", lane_cases.groups_all_split(GROUP_WIDTH, levels), quiet),
            ("every group split over the passes", lane_cases.groups_split_over_passes(GROUP_WIDTH, levels), quiet)]


async def reset_encoder(dut):
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)


@cocotb.test()
async def encoder_groups_first(dut):
    """At L = 1 to 4, a reset, a first segment that splits every group set, and a second segment at the same
    levels. The first segment of all is the first after power-up, so this test must be the first in its
    simulation."""
    bench = enc_lane.Bench(dut, 65)
    await bench.setup()
    first = True
    for levels in (1, 2, 3, 4):
        for label, split, quiet in group_segments(levels):
            if not first:
                await reset_encoder(dut)
            first = False
            await bench.code(split, lane_cases.top_of(split), GROUP_WIDTH, levels, 0, label=label)
            await bench.code(quiet, lane_cases.top_of(quiet), GROUP_WIDTH, levels, 0, label=f"after {label}")


def phase_segments():
    """Splits that make the only work of the next level phase, sub-streams sharing a chunk, the last sorting
    decision of a pass making the first refinement work of the next, and a group split as the last group-phase
    decision. The default run takes one or two of each."""
    count = lanes()
    width = full_width()
    every = os.environ.get("ICU_LANE_CASES_ALL") == "1"
    out = []
    for w, levels in ((16, 3), (16, 4), (128, 3), (128, 4)) if every else ((16, 4), (128, 3)):
        out += [(label, w, levels, nodes) for label, nodes in lane_cases.next_phase_only(w, levels)]
    if count == 1:
        for w, levels in [(w, levels) for w in NARROW for levels in (3, 4)] if every else ((16, 4), (32, 3), (48, 4)):
            out.append(("shared chunk", w, levels, lane_cases.shared_chunk(w, levels)))
    last_sort = [(w, levels, chunk, earlier) for w in (128, width) for levels in (2, 3, 4) for chunk in (0, 63)
                 for earlier in (False, True)]
    if not every:
        last_sort = [(128, 4, 0, True), (width, 4, 0, False), (width, 4, 63, True)]
    for w, levels, chunk, earlier in last_sort:
        chunks = -(-tree.geometry(w, levels).S * lane_cases.words_per_block(levels) // lane_cases.CHUNK_WORDS)
        chunk = min(chunk, chunks - 1)
        out.append((f"last sort chunk {chunk} earlier {earlier}", w, levels,
                    lane_cases.last_sort_first_refine(w, levels, count, chunk, earlier)))
    for w, levels in [(w, levels) for w in (128, width) for levels in (1, 2, 4)] if every else ((128, 4), (width, 2)):
        out.append(("group split last", w, levels, lane_cases.group_split_last(w, levels)))
    return list({(label, w, levels): (label, w, levels, nodes) for label, w, levels, nodes in out}.values())


@cocotb.test()
async def encoder_phase_ends(dut):
    """Sets made at the end of a level phase, group phase or pass, against the model."""
    bench = enc_lane.Bench(dut, 64)
    await bench.setup()
    for label, width, levels, nodes in phase_segments():
        await bench.code(nodes, lane_cases.top_of(nodes), width, levels, 0, label=label)


ENCODER_TESTS = ("encoder_rates_sparse", "encoder_rates_refine", "encoder_rates_dense", "encoder_rates_queue",
                 "encoder_stale_tables", "encoder_phase_ends")


# decoder lane

def model_segment(nodes, width, levels, final=0):
    return dec_lane.segment_from_nodes(nodes, width, sample_bits(), levels, final=final)


class TracedLanes(dec_lane.LaneEnv):
    """Keeps every part's start, first and last decision, decisions and end."""

    @staticmethod
    def _close(stats, track, now):
        dec_lane.LaneEnv._close(stats, track, now)
        stats.tracks.append((track["start"], track["first"], track["last"], track["count"], now))


def slow_parts(stats, parts):
    """Parts whose refill passes the limit or that lose clocks, as (start cycle, decisions, clocks before the first
    decision, clocks after the last, clocks lost between decisions) with the model parts of that many decisions."""
    out = []
    for start, first, last, count, end in stats.tracks:
        if first is None:
            continue
        before, after, inside = first - start, end - last - 1, last - first + 1 - count
        if before + after > DECODER_REFILL or inside:
            out.append((start, count, before, after, inside, [(v, n) for v, n, d in parts if len(d) == count][:2]))
    return out


async def decode_rate(env, dut, label, nodes, width, levels):
    hdr, passes = model_segment(nodes, width, levels)
    stats = dec_lane.PartStats()
    stats.tracks = []
    cycles = await dec_lane.check_decode(env, hdr, passes, stats=stats)
    parts = lane_cases.decisions(nodes, levels, width, env.lanes, hdr.n_top, 0, range(4))
    changes = lane_cases.chunk_changes(nodes, levels, width, env.lanes, hdr.n_top, 0, range(4))
    slow = slow_parts(stats, parts)
    if slow:
        dut._log.info("%s 32 by %d L = %d: slow parts (start, decisions, before, after, lost, model parts): %s",
                      label, width, levels, slow[:8])
    return (label.replace(" ", "_"), width, levels, stats.decisions, stats.cycles,
            f"{stats.decisions / max(stats.cycles, 1):.4f}", stats.parts, changes, stats.lost, stats.worst_refill,
            cycles, slow[:4])


async def decoder_rates(dut, family):
    env = TracedLanes(dut, 71)
    await env.reset()
    rows = []
    for label, width, levels, nodes in rate_segments(family):
        rows.append(await decode_rate(env, dut, label, nodes, width, levels))
    report(dut, [("decoder", build_name(), *row) for row in rows])
    over = [row for row in rows if row[8] > DECODER_CHUNK_CLOCKS * row[7] or row[9] > DECODER_REFILL]
    assert not over, f"clocks lost beyond the allowance (label, width, L, decisions, clocks in parts, rate, parts, " \
                     f"chunk changes, lost, worst refill, cycles, parts losing clocks): {over}"


@cocotb.test()
async def decoder_rates_sparse(dut):
    """One word of work per chunk, and splits in the last word of every chunk."""
    await decoder_rates(dut, "sparse")


@cocotb.test()
async def decoder_rates_refine(dut):
    """About one significant coefficient per quad, refined in every pass after the one that finds it."""
    await decoder_rates(dut, "refine")


@cocotb.test()
async def decoder_rates_dense(dut):
    """Every word of a chunk, and every group set, splitting in one plane."""
    await decoder_rates(dut, "dense")


@cocotb.test()
async def decoder_rates_queue(dut):
    """Sets to every chunk of the refinement map a few decisions apart."""
    await decoder_rates(dut, "queue")


def throughput_segments():
    """The segments of the top-level throughput runs: texture and 64-column-periodic content in turn, 5/3 at
    L = 4, full width, cut at 2 bits per sample."""
    width = full_width()
    picked = os.environ.get("ICU_THROUGHPUT_SEEDS", "0,1,2,3")
    out = []
    for seed in (int(k) for k in picked.split(",")):
        name = ("texture", "periodic64")[seed % 2]
        samples = lane_cases.generated(name, width, sample_bits(), seed)
        hdr, passes = codec.prepare(samples, sample_bits(), "53", 4)
        out.append((f"{name} seed {seed}", hdr, dec_lane.model_parts(hdr, passes, budget=32 * width * 2 // 8)))
    return out


async def watch_lanes(env, log):
    """Part starts and decisions of every lane, by cycle."""
    dut = env.dut
    handles = [env.lane(k) for k in range(env.lanes)]
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        for k, handle in enumerate(handles):
            if int(handle.u_decide.fire.value):
                log[k]["fire"].append(env.cycle)
            if int(handle.lane_state_reg.value) == dec_lane.LANE_START:
                log[k]["start"].append(env.cycle)


@cocotb.test()
async def decoder_rates_throughput(dut):
    """Each lane's decisions per clock from its first decision of a segment to its last, against the limit of
    the top-level throughput runs (the decoder refill per part)."""
    env = TracedLanes(dut, 75)
    await env.reset()
    rows = []
    for label, hdr, parts in throughput_segments():
        log = [{"fire": [], "start": []} for _ in range(env.lanes)]
        watch = cocotb.start_soon(watch_lanes(env, log))
        stats = dec_lane.PartStats()
        stats.tracks = []
        await dec_lane.check_decode(env, hdr, parts, stats=stats, states=False)
        watch.cancel()
        for k in range(env.lanes):
            fires = log[k]["fire"]
            count = sum(1 for pass_parts in parts for v in range(k, 4, env.lanes) if pass_parts[v])
            span = fires[-1] - fires[0] + 1 if fires else 0
            limit = len(fires) / (len(fires) + count * DECODER_REFILL) if fires else 0.0
            starts = log[k]["start"]
            gaps = []
            for index, start in enumerate(starts):
                end = starts[index + 1] if index + 1 < len(starts) else fires[-1] + 1
                inside = [c for c in fires if start <= c < end]
                if inside:
                    before = inside[0] - start
                    lost = inside[-1] - inside[0] + 1 - len(inside)
                    gaps.append((index, len(inside), before, lost))
            slow = [g for g in gaps if g[3]]
            rows.append((label.replace(" ", "_"), k, len(fires), span, f"{len(fires) / max(span, 1):.4f}",
                         f"{limit:.4f}", count, sum(g[3] for g in gaps), slow[:6]))
            dut._log.info("%s lane %d: %d decisions in %d clocks, %.4f per clock, limit %.4f (%d parts), "
                          "clocks lost inside parts %d, parts losing clocks (index, decisions, before, lost) %s",
                          label, k, len(fires), span, len(fires) / max(span, 1), limit, count,
                          sum(g[3] for g in gaps), slow[:6])
    report(dut, [("decoder", build_name(), *row) for row in rows])
    over = [row for row in rows if float(row[4]) < float(row[5])]
    assert not over, f"lanes below the limit (segment, lane, decisions, span, rate, limit, parts, lost, slow): {over}"


async def decode_cut_then_narrow(env, dut, seed):
    width = full_width()
    coef, top, final = texture(width, 4, seed, 4)
    hdr, passes = codec.prepare(None, sample_bits(), "53", 4, final=final, coef=coef)
    budget = lane_cases.cut_budget(hdr, passes, 2)
    await dec_lane.check_decode(env, hdr, dec_lane.model_parts(hdr, passes, budget=budget))
    narrow = lane_cases.point(16, 4, 0, 0, 255, -9)
    hdr, passes = model_segment(narrow, 16, 4)
    await dec_lane.check_decode(env, hdr, passes)
    return narrow


@cocotb.test()
async def decoder_stale_tables(dut):
    """A full-width segment cut by its budget in the third pass, then a 32 by 16 segment at L = 4, with and
    without a reset between; then the narrow segment after a full-width one decoded to its last plane."""
    env = dec_lane.LaneEnv(dut, 72)
    await env.reset()
    narrow = await decode_cut_then_narrow(env, dut, 7)
    await decode_cut_then_narrow(env, dut, 8)
    width = full_width()
    coef, top, final = texture(width, 4, 9, 4)
    hdr, passes = codec.prepare(None, sample_bits(), "53", 4, final=final, coef=coef)
    await dec_lane.check_decode(env, hdr, dec_lane.model_parts(hdr, passes, budget=lane_cases.cut_budget(hdr, passes, 2)))
    await env.reset()
    hdr, passes = model_segment(narrow, 16, 4)
    await dec_lane.check_decode(env, hdr, passes)
    nodes = lane_cases.sparsest(width, 4, env.lanes)
    hdr, passes = model_segment(nodes, width, 4)
    await dec_lane.check_decode(env, hdr, passes)
    hdr, passes = model_segment(narrow, 16, 4)
    await dec_lane.check_decode(env, hdr, passes)


@cocotb.test()
async def decoder_first_segment(dut):
    """The first segment after power-up and reset, with every RAM model holding the random words Verilator starts
    it with (--x-initial unique and +verilator+rand+reset+2, seeded by ICU_INIT_SEED); this test must be the first
    in its simulation."""
    env = dec_lane.LaneEnv(dut, 73)
    await env.reset()
    width = full_width()
    coef, top, final = texture(width, 4, 10, 3)
    hdr, passes = codec.prepare(None, sample_bits(), "53", 4, final=final, coef=coef)
    await dec_lane.check_decode(env, hdr, passes)
    narrow = lane_cases.point(16, 4, 0, 0, 255, 9)
    hdr, passes = model_segment(narrow, 16, 4)
    await dec_lane.check_decode(env, hdr, passes)


@cocotb.test()
async def decoder_phase_ends(dut):
    """Sets made at the end of a level phase, group phase or pass, against the model."""
    env = dec_lane.LaneEnv(dut, 74)
    await env.reset()
    for label, width, levels, nodes in phase_segments():
        dut._log.info("%s at 32 by %d, L = %d", label, width, levels)
        hdr, passes = model_segment(nodes, width, levels)
        await dec_lane.check_decode(env, hdr, passes)


@cocotb.test()
async def decoder_groups_first(dut):
    """At L = 1 to 4, a reset, a first segment that splits every group set, and a second segment at the same
    levels. The first segment of all is the first after power-up, so this test must be the first in its
    simulation."""
    env = dec_lane.LaneEnv(dut, 76)
    for levels in (1, 2, 3, 4):
        for label, split, quiet in group_segments(levels):
            await env.reset()
            for name, nodes in ((label, split), (f"after {label}", quiet)):
                dut._log.info("%s at L = %d", name, levels)
                hdr, passes = model_segment(nodes, GROUP_WIDTH, levels)
                await dec_lane.check_decode(env, hdr, passes)


# summary kinds of a decoder lane
SUMMARY_KINDS = 5
HELD_CANCEL_SIZES = ((256, 2), (256, 3), (512, 4))


def merge_cancel_hits(env):
    """Merges cancelled by a held capture so far, by lane and summary kind, as the bound checkers count them."""
    out = {}
    for k in range(env.lanes):
        for kind in range(SUMMARY_KINDS):
            summary = env.lane(k).u_visit.u_summary.g_kind[kind].u_kind
            out[(k, kind)] = int(summary.u_dec_summary_kind_chk.merge_cancel_hits.value)
    return out


@cocotb.test()
async def decoder_held_cancel(dut):
    """The last group split of a group phase queues its member set for a sorting chunk not yet written, in the
    clock in which the search loads that chunk, at L = 2, 3 and 4. Every segment must match the model and cancel
    at least one merge, so the case cannot drift away from the cancel unnoticed."""
    env = dec_lane.LaneEnv(dut, 77)
    await env.reset()
    for width, levels in HELD_CANCEL_SIZES:
        before = merge_cancel_hits(env)
        nodes = lane_cases.split_into_unwritten_chunk(width, levels, env.lanes)
        hdr, passes = model_segment(nodes, width, levels)
        await dec_lane.check_decode(env, hdr, passes)
        after = merge_cancel_hits(env)
        hits = {key: after[key] - before[key] for key in after if after[key] != before[key]}
        dut._log.info("32 by %d, L = %d: cancelled merges by (lane, kind) %s", width, levels, hits)
        assert hits, f"32 by {width}, L = {levels}: no queued merge was cancelled by a held capture"


DECODER_TESTS = ("decoder_rates_sparse", "decoder_rates_refine", "decoder_rates_dense", "decoder_rates_queue",
                 "decoder_rates_throughput", "decoder_stale_tables", "decoder_phase_ends", "decoder_held_cancel")


# runs

def locked_run(name, *args, **kwargs):
    """Runs of one bench share its build folder, so they take turns."""
    BUILD.mkdir(parents=True, exist_ok=True)
    with open(BUILD / f"{name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        out_dir = BUILD / name
        kwargs["extra_env"] = {**kwargs.get("extra_env", {}), "ICU_REPORT": str(out_dir / "lane_cases_rate.txt")}
        run(name, *args, **kwargs)


def encoder_run(build, testcase, extra=None):
    params = BUILD_PARAMS[build]
    lane_params = {"LANES": params["LANES"], "LANE": 0, "MAX_COLUMNS": params["MAX_COLUMNS"],
                   "SAMPLE_BITS": params["SAMPLE_BITS"]}
    sources = [RTL / f for f in enc_lane.LANE_SOURCES] + [HERE / "icu_enc_lane_tb.v"]
    locked_run(f"lane_cases_enc_{build}", "icu_enc_lane_tb", sources + [CHECKERS / f for f in enc_lane.LANE_CHECKERS],
               "test_lane_cases", HERE, parameters=lane_params, checkers=False, testcase=testcase,
               extra_env={"ICU_BUILD": build, "ICU_LANE": "0", **(extra or {})}, timeout_cycles=4000000)


def decoder_run(build, testcase, extra=None):
    params = BUILD_PARAMS[build]
    locked_run(f"lane_cases_dec_{build}", "icu_dec_lane_tb", dec_lane.sources() + dec_lane.checkers(),
               "test_lane_cases", HERE,
               parameters={"LANES": params["LANES"], "SAMPLE_BITS": params["SAMPLE_BITS"],
                           "MAX_COLUMNS": params["MAX_COLUMNS"]},
               testcase=testcase, seed=13, checkers=False, extra_env={"ICU_BUILD": build, **(extra or {})})


BUILDS = ("large", "small")

ENCODER_QUEUE_GAP = ("the encoder lane loses clocks on the queue-full segment at L = 3: idle runs of 7 clocks fall "
                     "between the one-decision group words of band 2 in plane 4, after every seventh group from 22, "
                     "which is 184 clocks beyond the refill on the large build and 11 on the small build")

KNOWN = {"encoder_rates_queue": ENCODER_QUEUE_GAP}
SLOW = {"encoder_rates_refine", "encoder_rates_dense", "encoder_rates_queue", "decoder_rates_refine",
        "decoder_rates_dense", "decoder_rates_queue", "decoder_rates_throughput"}


def items(tests):
    out = []
    for testcase in tests:
        for build in BUILDS:
            marks = [pytest.mark.slow] if testcase in SLOW else []
            known = KNOWN.get(testcase, KNOWN.get((testcase, build)))
            if known:
                marks.append(pytest.mark.xfail(strict=True, reason=known))
            out.append(pytest.param(build, testcase, marks=marks, id=f"{testcase}-{build}"))
    return out


@pytest.mark.parametrize("build,testcase", items(ENCODER_TESTS))
def test_encoder_lane_cases(build, testcase):
    encoder_run(build, testcase)


@pytest.mark.parametrize("build", BUILDS)
def test_encoder_first_segment(build):
    encoder_run(build, "encoder_first_segment")


@pytest.mark.parametrize("build,testcase", items(DECODER_TESTS))
def test_decoder_lane_cases(build, testcase):
    decoder_run(build, testcase)


@pytest.mark.parametrize("build", BUILDS)
def test_decoder_first_segment(build):
    decoder_run(build, "decoder_first_segment")


@pytest.mark.parametrize("build", BUILDS)
def test_encoder_groups_first(build):
    encoder_run(build, "encoder_groups_first")


@pytest.mark.parametrize("build", BUILDS)
def test_decoder_groups_first(build):
    decoder_run(build, "decoder_groups_first")


@pytest.mark.slow
@pytest.mark.parametrize("build", BUILDS)
def test_encoder_phase_ends_all(build):
    encoder_run(build, "encoder_phase_ends", {"ICU_LANE_CASES_ALL": "1"})


@pytest.mark.slow
@pytest.mark.parametrize("build", BUILDS)
def test_decoder_phase_ends_all(build):
    decoder_run(build, "decoder_phase_ends", {"ICU_LANE_CASES_ALL": "1"})
