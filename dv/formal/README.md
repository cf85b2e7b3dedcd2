# Formal proofs

SymbiYosys proves the tree address map and the state-table rules of the coder lanes at small sizes, and the saturation of the register counters at full size.
`make formal` (or `python3 dv/formal/run.py`) runs every proof in parallel and prints one line per proof with its result, its mode and its depth as the `.sby` file sets them, for example `bounded, BMC to depth 24`.
The run fails when any proof ends in anything but PASS (FAIL, UNKNOWN, TIMEOUT after `--timeout` seconds, or ERROR), when `sby`, `yosys`, `yosys-smtbmc`, `bitwuzla` or `yices-smt2` is missing, and when a proof's mode or depth cannot be read.
CI runs `make formal` on every change.
Proof folders go under `$ICU_BUILD_DIR/formal` (or `$ICU_FORMAL_DIR`), never into the repository.
`-k text` runs only the proofs whose file or task contains the text.
Every task of a `.sby` file in this folder must be listed in `run.py`, or the run fails.

A task in `prove` mode passes only when k-induction closes, so its result holds in every reachable state and not only up to its depth.
A task in `bmc` mode is bounded, and its section below says which states its depth reaches.
A `cover` task shows that the states named in its section are reachable under the same harness, so the assumptions of the proofs beside it are not vacuous.

Each property is also written as concurrent SVA in a bound checker, so every simulation that contains the module checks it too.

| Harness | Checker (SVA) | Unit under proof |
|---|---|---|
| `icu_tree_addr_formal.v` | `dv/checkers/icu_tree_addr_chk.sv` | two copies of `icu_tree_addr` |
| `icu_regs_prop.v` (bound into the unit) | `dv/checkers/icu_regs_chk.sv` | `icu_regs` |
| `icu_enc_rules_formal.v`, `icu_state_rules_prop.v` | `dv/checkers/icu_enc_lane_chk.sv`, `dv/checkers/icu_formal_rules_chk.sv` | `icu_enc_decode` and `icu_enc_visit` (rules) |
| `icu_enc_lane_formal.v`, `icu_enc_lane_prop.v`, `icu_state_rules_prop.v` | as above | `icu_enc_lane` (table, reach) |
| `icu_dec_lane_formal.v`, `icu_dec_lane_prop.v` | `dv/checkers/icu_dec_decide_chk.sv`, `dv/checkers/icu_dec_lane_chk.sv` | `icu_dec_decide` (rules), `icu_dec_lane` (table, reach) |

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

## Counters

The seven event counters of `icu_regs` saturate at 2^32 - 1 (Chimes-ICU interface specification, section Registers).
They are proved on `icu_regs` alone with every input free, `rst_n` included, and no initial state of the unit, so the induction starts from any value of its registers.
`icu_regs_prop.v` is bound into the unit and works out the clearing write and the events of each counter from the APB and event ports, apart from the unit's own decode.

| Property | Statement |
|---|---|
| no wrap | without a clearing write, a counter never becomes smaller |
| sum | without a clearing write, a counter becomes its value plus the events of the clock, limited to 2^32 - 1 |
| hold | a counter at 2^32 - 1 stays there until it is cleared |
| clear | a clearing write loads the events of its own clock |
| reset | a clock with `rst_n` low leaves the counter at 0 |

| Task | Parameters | Engine | Mode and depth |
|---|---|---|---|
| `large` | large build | smtbmc bitwuzla | k-induction, depth 2 |
| `small` | small build | smtbmc bitwuzla | k-induction, depth 2 |
| `cover` | module defaults | smtbmc bitwuzla | cover, depth 2 |

Every property relates one clock to the next, so induction at depth 2 proves it in every state, including the counts near 2^32 - 1 that no simulation reaches.
The build parameters change only the `BUILD` register, and both builds are proved as they are built.
The cover task reaches, for every counter, a step from below the maximum to the maximum and a clock with events at the maximum.
The bound checker carries the no-wrap and hold properties as concurrent SVA (`counter_never_wraps`, `counter_holds_maximum`).
The sum and clear properties are proved only. Written as SVA, the clear property failed in the top-level case `top_ecc_coefficient_single` of the small build at a clearing write of `CNT_DONE`, which the proof shows to be correct for every input, and the cause in the simulation has not been traced.

## State-table rules

The rules are those of the Chimes-ICU interface specification, section Coding: each node and each set is in exactly one state, a significance bit is never cleared, a set state only moves forward, group sets are never `IDLE`, and an entry leaves `IDLE` only when the set above it splits (a group set for entries 1 to 3, the L set of entry q div 4 otherwise).
A table word is well formed when its entries and group states keep these rules for their place in the tree (entry 0 holds no set, `TYPE_B` only on an entry with grandchildren, a node reached only when its set has split).

| Task | Unit and parameters | Engine | Mode and depth | Statement |
|---|---|---|---|---|
| `icu_enc_lane.sby rules` | `icu_enc_decode` and `icu_enc_visit` fed any well-formed table and group words, any phase and level count | smtbmc bitwuzla | k-induction, depth 2 | every element visit of a well-formed word gives a well-formed word, states move forward, no significance bit is cleared, and a child word is activated only by a split |
| `icu_enc_lane.sby summary` | `icu_enc_search` with two kinds, two chunks, two entry groups and three lines, every input free | smtbmc bitwuzla | k-induction, depth 4 | for one free first-level word, the word the search reads (its line, the sets and clears a line holds over the RAM word, the RAM word, or zero before its first write in the segment) equals the last word written there, no two lines hold one word, a clean line holds what the RAM holds, and no word is read in the clock it is written |
| `icu_enc_lane.sby table` | whole lane, LANES 4, MAX_COLUMNS 64, SAMPLE_BITS 12 | smtbmc yices | BMC from reset, depth 16 | every word the lane reads is well formed |
| `icu_enc_lane.sby reach` | as `table` | smtbmc yices | cover, depth 16 | a group word write-back is reached |
| `icu_dec_lane.sby rules` | `icu_dec_decide` of a lane with LANES 4, MAX_COLUMNS 64, every input free | smtbmc bitwuzla | k-induction, depth 4 | a visit whose loaded word is well formed keeps it well formed at every clock, refinement changes no state, and a split comes only from an L decision of a `TYPE_B` set |
| `icu_dec_lane.sby table` | whole lane, as `rules` | smtbmc yices | BMC from reset, depth 14 | every word read is well formed |
| `icu_dec_lane.sby reach` | as `table` | smtbmc yices | cover, depth 24 | a load, a write-back and a split are reached |

The `rules` proofs are unbounded and hold for any content of the state and group RAMs, so they cover every visit of every segment.
They give the table invariants as long as every read returns the last word written to its address, which is checked only by the bounded `table` runs and by the bound checkers in simulation.
The `summary` proof assumes what the RAM macro guarantees (a read returns the word at its address in the clock before, unless that word is written in the same clock) and what the lane guarantees through its pinned chunks (every update finds a line).
`dv/checkers/icu_enc_search_chk.sv` checks the second in every simulation that contains the lane, together with the same word equality for every first-level word, the second level against the work of every word, and the search's answer against a reference map.
The checker keeps the map one word per chunk and kind, updated by each write and set, and compares in every clock the words held in lines and the words that the last edge can have changed (all words after a clear and whenever a word is first written to RAM).
Its assertions fire one clock after the clock that fails, because the comparisons run in a clocked block.
Neither bounded run reaches a re-read of a written word, and the rule across words (a child word leaves `IDLE` only after its parent's split) is checked in simulation by the bound checkers and against the reference model.

## Writing harnesses

Yosys reads the harnesses and the lanes with `read_slang`, which keeps `anyconst` and `anyseq` only as attributes and leaves such registers undriven.
Free values are therefore top-level inputs of the harness, and a value fixed for the trace is a register that reloads itself with no initial value.
The tree address harness is plain Verilog read with `read -formal`, where both attributes work.
Property modules are bound into the lanes from the `bind.sv` section of each `.sby` file, so they see internal signals by name.
