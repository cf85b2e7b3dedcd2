# Formal proofs

SymbiYosys proves the tree address map and the state-table rules of the coder lanes at small sizes.
`make formal` (or `python3 dv/formal/run.py`) runs every proof in parallel and prints one line per proof with its result, its mode and its depth as the `.sby` file sets them, for example `bounded, BMC to depth 24`.
The run fails when any proof ends in anything but PASS (FAIL, UNKNOWN, TIMEOUT after `--timeout` seconds, or ERROR), when `sby`, `yosys`, `yosys-smtbmc`, `bitwuzla` or `yices-smt2` is missing, and when a proof's mode or depth cannot be read.
CI runs `make formal` on every change.
Proof folders go under `$ICU_BUILD_DIR/formal` (or `$ICU_FORMAL_DIR`), never into the repository.
`-k text` runs only the proofs whose file or task contains the text.

Each property is also written as concurrent SVA in a bound checker, so every simulation that contains the module checks it too.

| Harness | Checker (SVA) | Unit under proof |
|---|---|---|
| `icu_tree_addr_formal.v` | `dv/checkers/icu_tree_addr_chk.sv` | two copies of `icu_tree_addr` |
| `icu_enc_lane_formal.v`, `icu_enc_lane_prop.v`, `icu_state_rules_prop.v` | `dv/checkers/icu_formal_rules_chk.sv` | `icu_enc_lane` |
| `icu_dec_lane_formal.v`, `icu_dec_lane_prop.v`, `icu_state_rules_prop.v` | `dv/checkers/icu_formal_rules_chk.sv` | `icu_dec_lane` |

## Tree address map

The harness feeds two copies of `icu_tree_addr` with free coefficient positions (level, band, row, column) inside one segment geometry that is free but fixed for the trace.
A position below the top level is requested as its quad, and its node in the quad word is the low bit of its row and of its column.
At the top level the block row and column are requested, and the node is the band.

| Property | SVA | Statement |
|---|---|---|
| latency | `answer_latency` | `out_valid` follows `in_valid` by two clocks |
| fields | `answer_block_number`, `answer_sub_stream`, `answer_local_block`, `answer_quad_index`, `answer_address` | block, sub-stream, local block, quad, bank and address equal the Chimes-ICU interface specification, sections Blocks, Sub-streams and Buffer address, computed independently in the harness |
| range | `answer_range` | the block is inside the segment, the quad inside the block, and the address below `(4 / LANES) * S * Q`, which fits `COEF_ADDR_BITS` |
| inverse | `answer_inverse` | the position decoded back from (bank, address, node) is the requested one |
| injective | (two copies, proof only) | two different positions never give the same (bank, address, node) |

The image of the map lies in the words of owned blocks (range), which number `sum(n_v) * 4^L = 32 W` nodes, as many as there are positions.
An injective map between sets of equal size is a bijection.

| Task | LANES | MAX_COLUMNS | Widths W | Levels | Engine | Mode and depth |
|---|---|---|---|---|---|---|
| `lanes4` | 4 | 80 | 16, 32, 48, 64, 80 | 1 to 4 | smtbmc bitwuzla | k-induction, depth 4 |
| `lanes2` | 2 | 80 | 16, 32, 48, 64, 80 | 1 to 4 | smtbmc bitwuzla | k-induction, depth 4 |
| `lanes1` | 1 | 80 | 16, 32, 48, 64, 80 | 1 to 4 | smtbmc bitwuzla | k-induction, depth 4 |
| `lanes4_full` | 4 | 2048 | every multiple of 16 to 2048 | 1 to 4 | smtbmc bitwuzla | k-induction, depth 4 |
| `lanes1_full` | 1 | 1024 | every multiple of 16 to 1024 | 1 to 4 | smtbmc bitwuzla | k-induction, depth 4 |
| `lanes4_cover`, `lanes1_cover` | 4, 1 | 80 | as above | 1 to 4 | smtbmc bitwuzla | cover, depth 4 |

The map is two registered stages, so an induction depth of 4 makes the proofs unbounded.
The cover tasks show that two positions sharing one quad word, the last word of a bank and level 1 at L = 3 are reachable, so the assumptions are not vacuous.

## State-table rules

The rules are checked at the state write-back of each lane: the word a visit read (old), the word under decision (stage), each clock of a multi-clock decision (step) and the word written back (new).
A word is well formed when every significant node is reached (so each node is in exactly one state), `TYPE_B` appears only on an entry with grandchildren, and entry 0 is never `IDLE`.

| Property | SVA | Statement |
|---|---|---|
| same entry | `stage_entry` | the entry under decision is the one that was loaded |
| forward | `stage_forward`, `step_forward`, `write_forward` | the set state never decreases, `IDLE` is never left by the entry's own visit, and no significance bit is cleared |
| one state | `stage_one_state`, `step_one_state`, `write_one_state` | a well-formed old word gives a well-formed new word |
| tests | `pending_reached`, `pending_d_set`, `pending_l_set` | significance tests still pending in a visit are on reached nodes, the D test only on `TYPE_A`, the L test only on `TYPE_B` (decoder) |
| loaded word | `load_one_state` | every word a visit reads is well formed |

Grandchildren follow from the quad index of the entry (entry 0 when L is 2 or more, entry q below `4^(L-2)` otherwise), not from the lane's own decode.
In the encoder the decision takes one clock and the word is written the clock after the entry retires, so the old word moves to a second stage on retire.
In the decoder a visit lasts several clocks and writes in its last one.

| Task | Lane parameters | Engine | Mode and depth | Notes |
|---|---|---|---|---|
| `icu_enc_lane.sby rules` | LANES 4, LANE 0, MAX_COLUMNS 64, SAMPLE_BITS 12 | smtbmc bitwuzla | k-induction, depth 4 | every input free, geometry free and held, geometry register checked two clocks after reset |
| `icu_dec_lane.sby rules` | LANES 4, MAX_COLUMNS 64, SAMPLE_BITS 12, BUFFER_WORDS 16 | smtbmc bitwuzla | k-induction, depth 4 | every input free, including the written flags of the reconstruction buffer |
| `icu_enc_lane.sby table` | as `rules` | smtbmc yices | BMC from reset, depth 24 | adds `load_one_state` |
| `icu_dec_lane.sby table` | as `rules`, written flags modelled as the reconstruction store reports them | smtbmc yices | BMC from reset, depth 24 | adds `load_one_state` |
| `reach` of both lanes | as `table` | smtbmc yices | cover, depth 24 | the first write-back is reached (encoder clock 16, decoder clock 19), and the decoder reads a written entry again at clock 23 |

The `rules` proofs are unbounded and hold for any content of the state RAM, so they cover every write-back of every segment.
Together with the lazily initialised words (well formed by construction) they give the table invariants as long as every read returns the last word written to its entry.
That read-after-write coherence is only checked by the bounded `table` runs and by `load_one_state` in simulation.
Within depth 24 the decoder reads one written entry again, while the encoder reads only words that were never written, so its bounded run checks the initial words and the first write-backs.
Neither proof covers the rule across entries (an entry leaves `IDLE` only when its parent's L set splits), which simulation checks against the reference model.

## Writing harnesses

Yosys reads the harnesses and the lanes with `read_slang`, which keeps `anyconst` and `anyseq` only as attributes and leaves such registers undriven.
Free values are therefore top-level inputs of the harness, and a value fixed for the trace is a register that reloads itself with no initial value.
The tree address harness is plain Verilog read with `read -formal`, where both attributes work.
Property modules are bound into the lanes from the `bind.sv` section of each `.sby` file, so they see internal signals by name.
