"""Decisions of every encoder and decoder lane, counted through the design hierarchy, against the model."""

from dataclasses import dataclass

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from . import expect
from .driver import OUT_BASE
from .flows import stream_bursts


# A lane retires one decision per clock from its first decision of a segment to its last, less the clocks without
# a decision that each part may cost as the lane unit tests allow them: the encoder's pipeline fill, part end and
# one search clock per phase of both steps, and the decoder's refill.
def encoder_refill(levels):
    return 10 + 2 * levels + 1


DECODER_REFILL = 8


@dataclass
class LaneRun:
    """Decisions of one lane on one segment.

    A decoder lane makes exactly the decisions of the parts it is given. An encoder lane makes at least those of
    the parts up to the cut, and it can run ahead through its later passes, up to the final plane, until the stage
    ends."""
    unit: str
    lane: int
    tag: int
    counted: int
    expected: int
    ceiling: int
    parts: int
    first: int
    last: int
    refill: int
    through_cut: int = 0

    @property
    def span(self):
        return self.last - self.first + 1 if self.counted else 0

    @property
    def rate(self):
        return self.counted / self.span if self.counted else 0.0

    @property
    def limit(self):
        return self.counted / (self.counted + self.parts * self.refill) if self.counted else 0.0


def started_parts(per_pass, subs, counted):
    """Parts of sub-streams `subs`, coded pass by pass in that order, that `counted` decisions reach."""
    parts = 0
    done = 0
    for decisions in per_pass:
        for v in subs:
            if done >= counted:
                return parts
            parts += 1
            done += decisions[v]
    return parts


class LaneMonitor:
    def __init__(self, env):
        self.env = env
        dut = env.dut
        lanes = env.params["LANES"]
        self.lanes = lanes
        self.handles = {
            "encoder": [dut.g_enc_lane[k].u_enc_lane.u_emit.emit for k in range(lanes)],
            "decoder": [dut.u_dec_front.g_lane[k].u_lane.u_decide.fire for k in range(lanes)],
        }
        self.cycles = {unit: [[] for _ in range(lanes)] for unit in self.handles}
        self._task = cocotb.start_soon(self._watch())

    async def _watch(self):
        clock = self.env.dut.clk
        pairs = [(self.cycles[unit][k], handle) for unit, handles in self.handles.items()
                 for k, handle in enumerate(handles)]
        while True:
            await RisingEdge(clock)
            await ReadOnly()
            cycle = self.env.cycle
            for log, handle in pairs:
                value = handle.value
                if value.is_resolvable and int(value):
                    log.append(cycle)

    def stop(self):
        self._task.cancel()

    def runs(self, driver, jobs):
        """One LaneRun per lane, unit and encode job with decode-back, in descriptor order."""
        from icu_model import codec, coder, stream, tree
        env = self.env
        lanes = self.lanes
        mem = env.mem

        # a stage holds one segment, so the last write response of a stream closes its encoder decisions, and the
        # first read-back of the next stream opens the next segment's decoder decisions
        encoder_ends = []
        decoder_starts = []
        for job in jobs:
            bursts = stream_bursts(env, driver, job)
            encoder_ends.append(max((b.done_cycle for b in bursts), default=None))
            start = OUT_BASE + job.ring_offset
            reads = [b.cycle for b in mem.read_log[job.reads_before:]
                     if b.arid == 2 and start <= b.addr < start + len(job.expected.stream)]
            decoder_starts.append(min(reads, default=None))

        out = []
        for index, job in enumerate(jobs):
            data = job.expected.stream
            _, hdr, _, info = stream.parse_stream(data, complete=True, build=env.build, decode=False)
            geo = tree.geometry(hdr.width, hdr.levels)
            per_stream = coder.part_decisions(info.passes, geo.counts, hdr.levels, hdr.n_top)
            _, whole = codec.prepare(job.samples, job.bits, expect.filter_name(job.filt), job.levels, job.final,
                                     job.band, job.tag)
            whole = coder.pass_decisions(whole, geo.counts, hdr.levels, hdr.n_top)
            windows = {
                "encoder": (encoder_ends[index - 1] if index else 0, encoder_ends[index]),
                "decoder": (decoder_starts[index], decoder_starts[index + 1] if index + 1 < len(jobs) else None),
            }
            for unit, (lo, hi) in windows.items():
                if unit == "decoder" and not job.decode_back:
                    continue
                if unit == "encoder" and hi is None or unit == "decoder" and lo is None:
                    env.error(f"tag {job.tag:#x}: no bus event bounds the {unit} decisions")
                    continue
                for k in range(lanes):
                    subs = range(k, 4, lanes)
                    log = [c for c in self.cycles[unit][k] if lo <= c and (hi is None or c <= hi)]
                    expected = sum(per_stream[v] for v in subs)
                    through_cut = sum(decisions[v] for decisions in whole[:len(info.passes)] for v in subs)
                    if unit == "encoder":
                        ceiling = sum(decisions[v] for decisions in whole for v in subs)
                        parts = started_parts(whole, subs, len(log))
                        refill = encoder_refill(hdr.levels)
                    else:
                        ceiling = expected
                        parts = sum(1 for pass_parts in info.passes for v in subs if pass_parts[v])
                        refill = DECODER_REFILL
                    out.append(LaneRun(unit, k, job.tag, len(log), expected, ceiling, parts,
                                       log[0] if log else 0, log[-1] if log else 0, refill, through_cut))
        return out


def report(env, runs):
    for run in runs:
        env.log.info("tag %#x %s lane %d: %d decisions (model %d up to the cut, %d in every pass) in %d clocks, "
                     "%.4f per clock, limit %.4f (%d parts)", run.tag, run.unit, run.lane, run.counted, run.expected,
                     run.ceiling, run.span, run.rate, run.limit, run.parts)


def check(env, runs):
    """Every lane makes the model's decisions, at no less than its rate limit while it has work."""
    report(env, runs)
    for unit in ("encoder", "decoder"):
        for tag in dict.fromkeys(run.tag for run in runs if run.unit == unit):
            own = [run for run in runs if run.unit == unit and run.tag == tag]
            total = sum(run.expected for run in own) or 1
            env.log.info("tag %#x %s shares of the decisions up to the cut: %s", tag, unit,
                         " ".join(f"{100 * run.expected / total:.1f}%" for run in own))
            if unit == "encoder":
                inside = [run.lane for run in own if run.counted < run.through_cut]
                env.log.info("tag %#x encoder lanes stopped before the end of the cut pass: %s (decisions %s, "
                             "through the cut pass %s)", tag, inside or "none", [run.counted for run in own],
                             [run.through_cut for run in own])
    for run in runs:
        where = f"tag {run.tag:#x} {run.unit} lane {run.lane}"
        if run.unit == "decoder":
            env.check(run.counted == run.expected, f"{where}: {run.counted} decisions, model {run.expected}")
        else:
            env.check(run.expected <= run.counted <= run.ceiling,
                      f"{where}: {run.counted} decisions, model {run.expected} up to the cut and {run.ceiling} "
                      f"in every pass")
        env.check(run.rate >= run.limit, f"{where}: {run.rate:.4f} decisions per clock over {run.span} clocks, "
                                         f"limit {run.limit:.4f} for {run.parts} parts")
