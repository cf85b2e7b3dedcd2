# Formal proofs

SymbiYosys proves the tree address map, and the state-table rules and table coherence of the coder lanes at small sizes, and the saturation of the register counters at full size.
`make formal` (or `python3 dv/formal/run.py`) runs every proof in parallel and prints one line per proof with its result, its mode and its depth as the `.sby` file sets them (for example `bounded, BMC to depth 24`), its wall-clock time and the processor time of the proof and its solvers.
The run fails when any proof ends in anything but PASS (FAIL, UNKNOWN, TIMEOUT after `--timeout` seconds, or ERROR), when `sby`, `yosys`, `yosys-smtbmc`, `bitwuzla` or `yices-smt2` is missing, and when a proof's mode or depth cannot be read.
A proof that reaches the time-out is stopped with its solvers and counts as TIMEOUT.
The log of each proof is written beside its folder.
CI runs `make formal` on every change.
Proof folders go under `$ICU_BUILD_DIR/formal` (or `$ICU_FORMAL_DIR`), never into the repository.
`-k text` runs only the proofs whose file or task contains the text.
Every task of a `.sby` file in this folder must be listed in `run.py`, or the run fails.

A task in `prove` mode passes only when k-induction closes, so its result holds in every reachable state and not only up to its depth.
Every proof runs in `prove` mode, so none is bounded.
A `cover` task shows that the states named in its section are reachable under the same harness, so the assumptions of the proofs beside it are not vacuous.

Each property is also written as concurrent SVA in a bound checker, so every simulation that contains the module checks it too.

| Harness | Checker (SVA) | Unit under proof |
|---|---|---|
| `icu_tree_addr_formal.v` | `dv/checkers/icu_tree_addr_chk.sv` | two copies of `icu_tree_addr` |
| `icu_regs_prop.v` (bound into the unit) | `dv/checkers/icu_regs_chk.sv` | `icu_regs` |
| `icu_enc_rules_formal.v`, `icu_state_rules_prop.v` | `dv/checkers/icu_enc_lane_chk.sv`, `dv/checkers/icu_formal_rules_chk.sv` | `icu_enc_decode` and `icu_enc_visit` (rules) |
| `icu_enc_lane_formal.v`, `icu_enc_lane_prop.v`, `icu_state_rules_prop.v` | as above | `icu_enc_lane` (reach) |
| `icu_enc_table_formal.v`, `icu_ram_1r1w_free.v` | `dv/checkers/icu_enc_lane_chk.sv` | `icu_enc_lane` (coherence, reread) |
| `icu_dec_lane_formal.v`, `icu_dec_lane_prop.v` | `dv/checkers/icu_dec_decide_chk.sv`, `dv/checkers/icu_dec_lane_chk.sv` | `icu_dec_decide` (rules), `icu_dec_lane` (reach) |
| `icu_dec_fetch_formal.v`, `icu_ram_1r1w_free.v` | `dv/checkers/icu_dec_lane_chk.sv` | `icu_dec_fetch` (coherence, reread) |
| `icu_dec_summary_formal.v`, `icu_dec_summary_prop.v` | `dv/checkers/icu_dec_summary_kind_chk.sv` | `icu_dec_summary_kind` (zero, ones) |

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
| `lanes4_full_l1` to `lanes4_full_l4` | 4 | 2048 | every multiple of 16 to 2048 | 1, 2, 3 and 4, one per task | smtbmc bitwuzla | k-induction, depth 4 |
| `lanes1_full_l1` to `lanes1_full_l4` | 1 | 1024 | every multiple of 16 to 1024 | 1, 2, 3 and 4, one per task | smtbmc bitwuzla | k-induction, depth 4 |
| `lanes4_cover`, `lanes1_cover` | 4, 1 | 80 | as above | 1 to 4 | smtbmc bitwuzla | cover, depth 4 |

The map is two registered stages, so an induction depth of 4 makes the proofs unbounded.
The full-size builds are proved in one task per level count (`LEVELS_LOW` and `LEVELS_HIGH` of the harness), which together take every geometry that one task would, because the solver is far faster once the shifts by the level count are constants.
The reference computes in 16 bits, which hold every value it forms up to 2,048 columns, and the harness fails if `WIDTH_LIMIT` is set above 2048.
The cover tasks show that two positions sharing one quad word, the last word of a bank and level 1 at L = 3 are reachable, so the assumptions are not vacuous.

## Counters

The seven event counters of `icu_regs` saturate at 2^32 - 1 (Chimes-ICU interface specification, section Registers).
They are proved on `icu_regs` alone with every input free, `rst_n` included, and no initial state of the unit, so the induction starts from any value of its registers.
`icu_regs_prop.v` is bound into the unit and works out the clearing write and the events of each counter from the APB and event ports, apart from the unit's own decode.

| Property | Statement |
|---|---|
| no wrap | in a clock without reset or clearing write, a counter never becomes smaller |
| sum | in a clock without reset or clearing write, a counter becomes its value plus the events of the clock, limited to 2^32 - 1 |
| hold | a counter at 2^32 - 1 stays there until it is cleared or reset |
| clear | a clearing write loads the events of its own clock |
| reset | a clock with `rst_n` low leaves the counter at 0 |

| Task | Parameters | Engine | Mode and depth |
|---|---|---|---|
| `large` | large build | smtbmc yices | k-induction, depth 2 |
| `small` | small build | smtbmc yices | k-induction, depth 2 |
| `cover` | module defaults | smtbmc yices | cover, depth 2 |

Every property relates one clock to the next, so induction at depth 2 proves it in every state, including the counts near 2^32 - 1 that no simulation reaches.
The build parameters change only the `BUILD` register, and both builds are proved as they are built.
The cover task reaches, for every counter, a step from below the maximum to the maximum and a clock with events at the maximum.
The bound checker carries the no-wrap, hold and clear properties as concurrent SVA (`counter_never_wraps`, `counter_holds_maximum`, `counter_clear_loads_events`), on registered copies compared in one plain loop.
Verilator 5.052 gives every instance of a generate loop the past register of the first instance for `|=>` or `$past` on a net declared inside the loop, which is why the checker avoids that form.
The sum and reset properties are proved only.

## State-table rules

The rules are those of the Chimes-ICU interface specification, section Coding: each node and each set is in exactly one state, a significance bit is never cleared, a set state only moves forward, group sets are never `IDLE`, and an entry leaves `IDLE` only when the set above it splits (a group set for entries 1 to 3, the L set of entry q div 4 otherwise).
A table word is well formed when its entries and group states keep these rules for their place in the tree (entry 0 holds no set, `TYPE_B` only on an entry with grandchildren, a node reached only when its set has split).

| Task | Unit and parameters | Engine | Mode and depth | Statement |
|---|---|---|---|---|
| `icu_enc_lane.sby rules` | `icu_enc_decode` and `icu_enc_visit` fed any well-formed table and group words, any phase and level count | smtbmc bitwuzla | k-induction, depth 2 | every element visit of a well-formed word gives a well-formed word, states move forward, no significance bit is cleared, and a child word is activated only by a split |
| `icu_enc_lane.sby reach` | whole lane, LANES 4, MAX_COLUMNS 64, SAMPLE_BITS 12 | smtbmc yices | cover, depth 16 | a group word write-back is reached |
| `icu_dec_lane.sby rules` | `icu_dec_decide` of a lane with LANES 4, MAX_COLUMNS 64, every input free | smtbmc bitwuzla | k-induction, depth 4 | a visit whose loaded word is well formed keeps it well formed at every clock, refinement changes no state, and a split comes only from an L decision of a `TYPE_B` set |
| `icu_dec_lane.sby reach` | whole lane, as `rules` | smtbmc yices | cover, depth 24 | a load, a write-back and a split are reached |
| `icu_dec_summary.sby zero` | `icu_dec_summary_kind` with 4 chunks of 4 bits, a queue of 4 entries, initial word all zeros, every input free | smtbmc bitwuzla | k-induction, depth 6 | the held word of a chunk equals the word last written to that chunk in the segment, or the initial word before any write, and the second-level bit of a chunk with work is set |
| `icu_dec_summary.sby ones` | as `zero`, initial word all ones | smtbmc bitwuzla | k-induction, depth 6 | as `zero` |
| `icu_dec_summary.sby cover_zero` | as `zero` | smtbmc bitwuzla | cover, depth 16 | a load of a chunk meets the merge of the chunk's queued entry in its write clock and in its capture clock, and the held word is ready the clock after |
| `icu_dec_summary.sby cover_ones` | as `ones` | smtbmc bitwuzla | cover, depth 16 | as `cover_zero` |

The `rules` proofs are unbounded and hold for any content of the state and group RAMs, so they cover every visit of every segment.
They give the table invariants in every segment once every read returns the last word written to its address, or the initial word before the first write, which the table coherence proofs below show.
For the decoder's summary RAM this is proved without a bound by the `icu_dec_summary.sby` tasks.
The harness watches one free chunk and keeps the word last written to it, and the proof holds through the held word, its eviction, the queue of pending sets and clears with its read-modify-write, and reads that meet a write.
It takes the RAM to return, one clock after a read that no write meets, the word last written to it, which is the contract of the `icu_ram_1r1w` model, and the lane never to fill the queue, which `room` and the bound checker hold in simulation.
The harness keeps the clear masks (`CLEARS` 1). The refinement kinds of the lane, which never clear, are the same logic with every clear mask held at zero.
The rule across words, that a child word leaves `IDLE` only after its parent's split, is proved with the table coherence of each lane below.

A load of a chunk can meet the merge of that chunk's queued entry, because a merge does not pick a chunk while its load is under way, but a load can start while the merge is in flight.
A load that starts in the clock in which the merge starts captures its word while the merge is in capture, and the merge is cancelled.
The merge has then read nothing, because the load took the read port, which the proofs assert and the bound checker checks in simulation.
A load that starts one clock later captures its word while the merge writes.
The merge writes the entry into the RAM, the held word takes the same entry on top of the word read before that write, and the entry is freed by both.
The cover tasks reach both cases with an entry that changes the word, the write case also with the merge's base read from the RAM, with an update absorbed in the same clock and with the next merge starting, so the `zero` and `ones` proofs hold through them at the harness's size.

## Table coherence

A lane keeps its state table and its group table in 1R1W RAMs and reads a word a clock before it uses it.
The proofs take one table address, a free constant for the trace, and keep beside the unit the last word written to it in the segment and a flag that it was written.
The RAM model `icu_ram_1r1w_free.v` replaces the wrapper's model in these proofs and returns a free value after a clock without a read and on a read of the word written in the same clock, so any read that the unit does not forward is seen to fail.
Each task has a cover task beside it that reaches a re-read of a written word from the RAM, with no forwarding, so the proofs are not vacuous.

### Decoder

The decoder reads both tables in `icu_dec_fetch`, which patches a read that meets a write-back and keeps every word in its look-ahead queue current with every write.
The proof is on that unit with every input free apart from the rules below, so it holds for any visit order that the search produces.
At every load, the state word (level phases) and the group word (root, group and level-1 phases) of the tracked address carry the written flag of the segment and, when written, the last word written, including a write of the same clock.
At every load of a word below level 1 with an entry out of `IDLE`, the split of its parent entry (`child_en` for that word) has been seen in the segment.

The rules on the unit's inputs are written once in `icu_dec_fetch_formal.v` and checked in every simulation of the lane by `dv/checkers/icu_dec_lane_chk.sv`.

| Rule | From |
|---|---|
| the written flags given with a read and with the word the search waits at are those of the segment, for writes up to the clock before | `icu_dec_visit` |
| a word below level 1 is read or waited at only once it is activated or written | `icu_dec_visit` |
| every access to a state word names the phase of its level | `icu_dec_visit`, `icu_dec_decide` |
| at most four words are in flight between the search and the queue | `icu_dec_visit` (credit) |
| a segment starts with the unit empty, no write-back pending and no visit open | `icu_dec_lane` |
| a write comes at the end of a visit, and a visit keeps its table and address | `icu_dec_decide` |
| a visit that split writes its word back, a child word is never the word being written, and a group split comes only in the group phase | `icu_dec_decide` |
| a word written below level 1 with an entry out of `IDLE` was activated | `icu_dec_decide` (no visit leaves `IDLE`, proved by `icu_dec_lane.sby rules`) |

| Task | Parameters | Engine | Mode and depth |
|---|---|---|---|
| `icu_dec_fetch.sby coherence` | 32 words, as the lane at LANES 4 and MAX_COLUMNS 64 | smtbmc bitwuzla | k-induction, depth 4 |
| `icu_dec_fetch.sby coherence_large` | 1,024 words, large build | smtbmc bitwuzla | k-induction, depth 4 |
| `icu_dec_fetch.sby coherence_small` | 2,048 words, small build | smtbmc bitwuzla | k-induction, depth 4 |
| `icu_dec_fetch.sby reread` | 32 words | smtbmc bitwuzla | cover, depth 8 |

The proof is strengthened by the write-back register, the RAM word and every entry of the read stage and the queue agreeing with the tracked word, so induction closes at depth 4, one clock more than a read takes from issue to the queue.
The cover task reaches a re-read of a written state word and of a written group word from the RAM, its load, and the load of an activated word that was never written.

### Encoder

The encoder reads its tables from the search result (stage S1) and uses the words a clock later (stage S2).
It forwards nothing into a state-table read, so a read must never meet the write-back of the same word, and it takes the written bit of the search as the lazy-initialisation valid bit.
Root results that a group-phase read does not see yet are merged into the record in flight after the read, so the group-phase word is checked by the rules proofs and in simulation rather than here.
The proof runs on the whole lane with every input free, the segment geometry held for the trace, and `start` only while the lane is idle, which `dv/checkers/icu_enc_lane_chk.sv` checks in simulation (`start |-> !busy`).

At every S2 read of the tracked address, the group word equals the last group word written in the segment when one was written, the valid bit that the lane takes with a state word is the written flag of the segment, and a written state word equals the last state word written.
At every S2 read of a word below level 1 that the lane takes as its initial word (every entry `TYPE_A`), the split of its parent entry has set that word's search bit in the segment.

The induction is strengthened by facts on the lane's own registers, each an assertion of `icu_enc_table_formal.v`.

| Fact | Registers |
|---|---|
| the tracked word sits in each RAM, and its written bit in the search is the written flag of the segment | RAM models, `u_search` |
| the search bits of a word that was not written hold no refinement work, and a sorting bit of such a word below level 1 comes from a split, in both copies of its map word once stored, the last word written, the merge stage, the sets written back and held, and every queued chunk | `u_search`, write-back and held sets |
| a queued chunk not yet captured was fetched in the clock before, the queue is a prefix of its count, holds only words of its entry group and phases of the segment, and is empty while a segment is set up | `u_search` |
| splits held for the write-back belong to the oldest record, and a run element in the delay line has a record | records, write-back |
| the record queue's pointers and counts agree, and every record fully issued has its last element in the delay line | `u_records` |
| the delay line holds prescan reads only outside coding and coding reads only while coding | `u_records`, control |
| the level masks follow the word shift and are disjoint, and every level word in flight lies in its phase's mask | control |
| a sorting word still to be written back lies behind the search in the current part, or belongs to the part before while the search has not passed a phase that waits for it | records, S1, S2, write-back, control |

The harness sizes give each sub-stream's tables one chunk, and the harness fails if they do not.

| Task | Parameters | Engine | Mode and depth |
|---|---|---|---|
| `icu_enc_table.sby coherence` | LANES 4, MAX_COLUMNS 64, SAMPLE_BITS 12 | smtbmc yices | k-induction, depth 3 |
| `icu_enc_table.sby reread` | as `coherence`, one segment of width 16, L = 4 and three planes without stalls | smtbmc yices | cover, depth 30 |

With the facts above every property relates one clock to the next, so induction closes at depth 3.
The cover task reaches a re-read of a written group word at step 29, where the search starts two clocks after the run does because it fetches its first chunk.
A re-read of a written state word needs a second pass, about 80 clocks from reset, which is beyond what a cover run on the whole lane reaches in minutes, so for the state table the re-read is reached only in simulation, where the lane unit tests code passes whose refinement reads the words written in the pass before and `state_read_coherent` of the lane checker checks each of them.

## Writing harnesses

Yosys reads the harnesses and the lanes with `read_slang`, which keeps `anyconst` and `anyseq` only as attributes and leaves such registers undriven.
Free values are therefore top-level inputs of the harness, and a value fixed for the trace is a register that reloads itself with no initial value.
The tree address harness is plain Verilog read with `read -formal`, where both attributes work.
Property modules are bound into the lanes from the `bind.sv` section of each `.sby` file, so they see internal signals by name.
The proof flow drives an undriven wire with a new free value in every clock, which the RAM model `icu_ram_1r1w_free.v` uses for its unknown read data.
The table coherence harnesses instantiate the unit and name its internal registers by hierarchical reference, which `read_slang` accepts, so the unit needs no binding.
