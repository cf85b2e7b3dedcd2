# Equivalence proofs for surviving mutants

A mutant of `dv/mutants/table.md` that survives its test is listed as equivalent only when it is proved so on the
parameters of both builds. Each row has an eqy script per build here (`rowNN_<name>_large.eqy` and `_small.eqy`).
The gold design is the unchanged RTL and the gate design is a copy with the row applied in the same way as
`dv/mutants/run.py` does it. Both sides are reset for one cycle in Yosys (`sim -w`) so that every register with a
reset starts from its reset value, and the registers that the mutation can make differ are excluded from matching.
The scripts of rows 20 and 35 try every partition first with the `sat` strategy (induction to depth 5), which proves
the partitions built from the same logic on both sides in a few seconds each. A partition that it leaves open is
proved with sby in prove mode using `abc pdr`, which is unbounded. In the scheduler of row 5 induction to depth 5
leaves about a third of the partitions open after some 17 s each, so both of its scripts try depth 2 before pdr.
With pdr alone the large build's run had proved 14 of its 556 partitions after about 80 s, and with depth 2 first
it proved all of them in 355 s with two jobs on a loaded machine. The depth of 20 in the scripts is used only by engines that need a
bound and does not limit a pdr result.

Where eqy cannot elaborate the mutant, or where an eqy run of the whole unit takes too long, the row has a lemma
instead (`rowNN_<name>.sby` with its Verilog), proved by sby in prove mode with a cover task beside it. The lemma
holds a copy of the mutated line or block and its unchanged form, with their inputs free, or states the fact that
the equivalence argument in the survivor list rests on. A lemma whose logic depends on a build parameter has a
prove and a cover task for each build's value (`prove_large`, `prove_small`). A unit that a build instantiates with
different parameters has an eqy script per instance (`rowNN_<name>_<instance>_<build>.eqy`).

Where an eqy run of the whole unit would need invariants over the contents of its RAMs, the row has a miter of the
whole unit instead (`rowNN_<name>.sby` with its `.sv`, which reads the RTL from `gold/`). The miter holds the gold
unit and the mutated one, renamed `<module>_gate`, on the same free inputs, with `dv/formal/icu_ram_1r1w_free.v` as
their RAMs, and has a task for each instance of each build.

## Running

```
export ICU_BUILD_DIR=$PWD/build
.venv/bin/python dv/mutants/equiv/prove.py 5 20
```

The runner copies `rtl/` to `$ICU_BUILD_DIR/equiv/rowNN/gold` and `gate`, applies the row to `gate`, and runs eqy
there for each build in `work_large` and `work_small` (`--build` selects one, `-j` sets the partitions proved at
once, two by default), or every task of a lemma's sby file. For a miter it also writes the mutated module as
`<module>_gate.v` and runs sby in the row's folder. With `--whole-unit` it runs a row's eqy scripts
where the row also has a lemma. It keeps each log in `eqy_<build>.log` or `sby_<task>.log`. A row passes
only when every run passes. A partition that is not proved, a script that is missing for either build or a line of
the table that no longer matches the RTL fails the run.

## Proofs

| row | script | level | unmatched nets |
|---|---|---|---|
| 5 | `row05_scheduler_corrected_count_*.eqy` | `icu_scheduler` alone | `s2_corr_reg`, `s2_busy_reg`, `s2_finish` |
| 20 | `row20_regs_enable_rise_*.eqy` | `icu_top` with `icu_regs` and `icu_job_queue` only | `halt_set`, `enable_clear` |
| 35 | `row35_dec_update_valid_reset_*.eqy` | `icu_dec_update` alone | none |
| 37 | `row37_swap_loop.sby` | one pass of the mutated loop of `swap_bytes` in `icu_dec_front` (`prove`, `cover`), and the whole loop a pass a clock (`loop`) | |
| 48 | `row48_padding.sby` | the padding line of `icu_enc_search`, both builds | |
| 50 | `row50_chunk_loop.sby` | the chunk loop of `icu_dec_visit`, both builds | |
| 51 | `row51_odd_buffer.sby` | the whole `icu_inv_engine`, gold and mutant, for both instances of each build | |

Row 5 holds for the scheduler on its own. The stage-2 count may differ between gold and gate while `s2_busy_reg` is
low, and pdr finds the invariant that it is equal whenever `s2_busy_reg` is set.

Row 20 does not hold for `icu_regs` alone, because `halt_set` and `enable_clear` are independent inputs there. It is
proved inside `icu_top` as elaborated for each build, with every other unit removed and its outputs turned into free
inputs. The proof therefore covers any behaviour of those units. Note that eqy splits this design into 3,533
partitions, and a run of one build takes about an hour with two jobs on a loaded machine.

Row 37 cannot be elaborated, because the mutated loop runs 2^31 + 1 times. The tasks `prove` and `cover` show, for
every value of the 32-bit signed index, that a pass whose write falls inside the 128-bit result reads the mirrored
byte, and that the passes with the index at or below 0 write every byte of the result. The task `loop` runs the
loop one pass a clock in `row37_loop_model.v` and proves by induction that the index wraps only after every byte
has been written with its mirrored byte, so the mutated function returns the same word as the unchanged one.

Rows 48 and 50 are lemmas on a copy of the mutated logic, because the eqy runs of their whole units are long. The
partitioning of `icu_dec_visit` for the large build had not ended after 12 minutes and was stopped. Each lemma task
takes a few seconds.

Row 51 is a miter of the whole inverse engine, for both of its instances in each build: level 1 (one level,
`BYPASS` 0, one beat a clock on the large build and one in two on the small) and the shared engine of levels 2 to 4
(three levels, `BYPASS` 1, one beat in two). The inputs are free, and a segment starts with a width and level count
that the specification allows. The proof follows the one place of the line buffers that a free constant picks, a
level and a word address, and holds for every choice. Its tasks are:

- `column_*`, proved by k-induction to depth 24: the column units of both engines deliver every beat alike, and the
  pair of every beat of the tracked place. The invariants are that both sequencers and both beat pipelines agree
  apart from the odd write kind, which differs only on pass-0 beats, that an odd row in flight reads a word that the
  gold writes first or that no write of the mutant alone has changed, and that an odd word of the tracked place that
  differs between gold and mutant is
  written again by the gold before an odd row reads it: the level has not issued its pass-2 beat for that word yet,
  or that beat is in the pipeline, or the word lies beyond the width of the segment, where a wider segment that was
  aborted after its pass 0 can leave it and where no beat of the segment reaches.
- `unit_*`, proved by k-induction to depth 8: with the column beats as the `column_*` tasks prove them, every lifting
  step of the row engines, and so the whole unit, delivers the same beats and the same pairs. The mutant's row engine
  takes a free pair between column beats.
- `cover_shared_*`: the mutant's own write of an odd word of the tracked place, and an odd row of the place emitted
  after it, are reached (steps 24 and 30 on both builds).

The script lets the mutant take the rows of its lanes and the reads of its first four line buffers from the gold's,
so that one copy of that data path is proved. The `column_*` tasks assert what this rests on: every beat enters the
lanes with the same inputs on both sides, and the four RAMs see the same reads and writes on both sides, so they hold
the same words from a common start. Their read data between reads is the same free value on both sides. The odd line
buffer, which the mutation reaches, stays separate on each side, each with its own free data after a cycle without
a read.

`prove.py 51` passed every task on 2026-12-21, three at a time on a loaded machine. The column tasks took 425 s and
207 s for the level-1 engine (large and small build) and 1,235 s and 1,249 s for the shared engine, the unit tasks
281 s and 194 s for the level-1 engine and 356 s and 225 s for the shared engine, and the cover tasks about 350 s
each. The column and cover tasks ran on the miter before its last three changes, which touch only the unit tasks and
the options of the unit and cover tasks.
