# Chimes-ICU

Chimes-ICU is an embedded wavelet image compression unit for Earth-observation payloads.
It reads 32-row segments of 12- or 16-bit samples over AXI4, applies a 5/3 or 9/7 lifting transform over up to four levels, and codes the coefficients in tree order by SPIHT-style set partitioning in four sub-streams.
Each segment is held to an exact byte budget and written to an output ring.
The stream is then read back, decoded on chip and compared with a second read of the source, and a completion record reports the measured error.
Software drives the unit through APB4 registers and descriptor rings in memory.

The RTL is Verilog-2005 in `rtl/`, and the testbench is cocotb on Verilator in `dv/`.
`doc/interface.rst` specifies the block at its ports, registers and memory formats, `doc/design_review.rst` lists the review findings and the tests that cover them, `doc/verification.rst` describes the testbench and maps each feature to its default test cases, `doc/results.rst` gives the synthesis, layout, gate-level and rate figures, and `sw/icu_regs.h` is the register header.

The RTL is version 1.0 (`VERSION` reads 0x00010000) and runs the whole path at the top level on both builds, but it is not released.
Two release checks are outstanding: `make pnr`, which has laid out two units with the port delays referred to the clock tree, and `make synth` of the large build, whose last run is of ad56a7d. The small build was synthesized from the shipped sources.

## Block diagram

```
 APB4 ──▶ icu_regs ──▶ icu_job_queue ◀─────────────▶ icu_scheduler (stages S1 to S4, record order)
                          │ descriptors, records
 AXI4 R ─▶ icu_read_dma ──┬─▶ icu_fwd_dwt ─▶ icu_tree_writer ─▶ icu_coef_store (X0/X1, SECDED, max-plane tables)
                          │                                              │
                          │                      icu_enc_lane x LANES ◀──┘
                          │                              │
                          │                        icu_assembler ─────────────────▶ icu_write_dma ─▶ AXI4 AW/W/B
                          │ stream read-back                                          ▲       ▲
                          ├─▶ icu_dec_front ─▶ icu_dec_lane x LANES ─▶ icu_recon_store (Y0/Y1)     │       │
                          │ second source read                              │         │       │
                          └─────────────▶ icu_quality ◀──── icu_inv_dwt ◀───┘         │       │
                                                                 └──▶ icu_sample_pack ─┘       │
                                              records and output-ring commit from icu_job_queue ┘
```

## Builds

| Parameter | Large | Small |
|---|---|---|
| `LANES` | 4 | 1 |
| `SAMPLES_PER_CLOCK` | 2 | 1 |
| `MAX_COLUMNS` | 2048 | 1024 |
| `SAMPLE_BITS` | 16 | 12 |
| file list | `rtl/icu_large.f` | `rtl/icu_small.f` |

The two file lists name the same files, and the parameters of each build are set in `BUILD_PARAMS` of `dv/tests/icu_sim.py`, which `make params-<build>` prints for the lint, elaboration and synthesis targets.
Both builds write the same stream for the same segment.

## Features

- APB4 registers, descriptor, completion and output rings, one interrupt with enable and write-one-to-clear status, saturating error and job counters, and abort.
- AXI4 128-bit read DMA with four requesters, up to 16 bursts in flight, row strides and 12-bit packed or 16-bit samples.
- AXI4 128-bit write DMA with per-burst arbitration of the stream, records and decoded samples, and an output ring with a committed write pointer.
- Forward and inverse transforms with two lifting engines each, one for level 1 at `SAMPLES_PER_CLOCK` samples per clock and one shared by levels 2 to 4 at one sample per clock. Both engines run the reversible 5/3 and the fixed-point 9/7 filter with orthonormal band scaling, and every 9/7 constant multiply is a two-stage shift-and-add tree in canonical signed digits.
- Tree-order coefficient buffers with SECDED, max-plane tables built as coefficients are written, and double buffering.
- Encoder and decoder lanes with state and group-set tables in 1R1W RAM, lazy initialisation, and a look-ahead that fetches the next word with work while the current one is coded. The decoder lane finds its work through a two-level summary, the first level in RAM and the second in flip-flops. The encoder lane keeps its search maps in flip-flops.
- Group sets above the blocks (one per band and four local blocks), which a quiet band reaches in place of each block's own sets.
- Stream format version 2 with four sub-streams per pass, a width code and compact length fields per pass, a cut pass whose width depends on the room alone, exact byte budgets and CRC-32.
- Decode-back of an encode stream from the output ring when its descriptor asks for it, and decode-only jobs with header, width-code, length-field and CRC checks. Reconstruction is at interval midpoints.
- A quality monitor giving the maximum absolute error, the 48-bit sum of squared errors and the lossless fault.

## Make targets

| Target | What it does |
|---|---|
| `make` | `lint`, `test` and `elab` |
| `make lint` | Verilator `-Wall` and slang on both builds, and `verible-verilog-lint` on every RTL file with `dv/lint/verible.rules`; each waiver and disabled rule has its reason beside it |
| `make test` | model self-tests, unit tests and top-level tests (pytest running cocotb 2.1 on Verilator) without the slow cases, on `JOBS` workers (`nproc` by default). `ICU_INIT_SEED` selects the random initial state and `COVERAGE=1` builds with coverage |
| `make test-slow` | the cases marked slow in their files and those listed, each with its reason, in `SLOW_CASES` of `dv/tests/conftest.py` |
| `make test-icarus` | the top-level cases marked `icarus`, on Icarus Verilog from X without the bound checkers, one per build. It is the simulation check of the RTL's coding rules (a function reads only its arguments and locals, and nothing relies on evaluation order or initial values), because Icarus evaluates in another order than Verilator. CI does not run it |
| `make elab` | Yosys `read_slang` of both builds, failing on latches, combinational loops, undriven or multiply driven nets |
| `make coverage` | line, branch and cover-point coverage of the test run, judged per RTL file against 90% (`dv/coverage/waivers.md` lists the exclusions) |
| `make coverage-report` | the same judgement of the data of the last `COVERAGE=1` run, without running tests |
| `make formal` | SymbiYosys proofs and cover tasks listed in `dv/formal/README.md` |
| `make mutants` | the mutation run of `dv/mutants/table.md`, ending with the counts of killed, surviving, equivalent and undecided rows |
| `make psnr` | the PSNR and bit-count reports of the model, failing while a PSNR target is missed |
| `make synth` | every unit of both builds synthesized alone on ASAP7, linked under the top and timed at 480 MHz (`syn/run.sh design <build>`) |
| `make pnr` | the OpenROAD flow through detailed route for the units in `PNR_UNITS` and the reduced blocks in `PNR_REDUCED` |
| `make gate` | the small build's synthesized netlist on the ASAP7 cell models in Icarus: the forward transform's unit netlist alone, the reset check from X and one top-level job (`dv/gate/run.py`) |
| `make clean` | removes `build/` |

`make pnr` lays out the small build, with the units `icu_regs`, `icu_quality`, `icu_sample_pack`, `icu_job_queue`, `icu_assembler`, `icu_read_dma`, `icu_scheduler`, `icu_tree_writer`, `icu_write_dma`, `icu_coef_store` and `icu_recon_store` whole.
The four units past 40,000 cells are laid out reduced, each from the same config and SDC with the parameters of `PNR_PARAMS_<module>`: the column engine of the inverse level-1 engine (`icu_inv_col`), the encoder lane at 128 columns, the column engine of the forward level-1 engine (`icu_fwd_col`) and the sorting summary of the decoder lane (`icu_dec_summary_kind`).
The whole top is not laid out, because it does not fit the 24 GB of these machines.

### Continuous integration

CI runs `.ci/run` on a clean clone.
It installs what is missing, starts `make formal`, `make lint` and `make elab` beside `make test` with coverage at initial-state seed 1, and then runs `make coverage-report`, the mutant rows' own tests outside the default set, `make mutants`, and the unit tests again at seed 2.

| Step (8 cores) | Time | Result |
|---|---|---|
| `make lint`, beside the tests | 59 s | pass |
| `make elab`, beside the tests | 89 s | pass |
| `make formal`, beside the tests | 220 s | 30 of 30 tasks |
| `make test` with coverage, seed 1 | 1,194 s | 365 passed, 10 strict xfails |
| `make coverage-report` | | pass |
| mutant row tests, then `make mutants` | 164 s | 30 killed, 7 equivalent, none surviving or undecided |
| unit tests, seed 2 | 221 s | 64 passed |
| whole run | 26 min 46 s | pass |

These figures are of `env -u HOME .ci/run` on a clean clone of ba1f4a4 on 2026-12-22, with no other work on the machine.
The last run on 2 cores (`taskset -c 0,1`) took 43 min 53 s and passed (2026-12-22) on older code with about 60 fewer test cases, so this release needs more than that there.

## Measured results

Throughput and PSNR are measured on the synthetic segments of `dv/tests/cases/cases.py`.
`doc/results.rst` gives the sources and command of every figure.

| Target | Measured | Make target | Date | Met |
|---|---|---|---|---|
| Large build sustains 1 sample per clock at 2 bits per sample, decode-back on, 100-cycle read latency | 1.278 samples per clock (51,288 cycles per 32 by 2048 segment), every lane within the decision rate its parts allow | `make test-slow` (`top_throughput`) | 2026-12-22 | yes |
| Small build sustains 0.25 samples per clock under the same conditions | 0.600 samples per clock (54,571 cycles per 32 by 1024 segment) | `make test-slow` (`top_throughput_small`) | 2026-12-22 | yes |
| 9/7 mean PSNR within 0.05 dB of double precision at 0.5, 1 and 2 bits per sample | largest difference 0.017 dB | `make psnr` | 2026-12-21 | yes |
| Tree-order scan within 0.3 dB of classic SPIHT at the same budgets | largest loss 0.19 dB at 32 by 2048 and 1.35 dB at 32 by 128 | `make psnr` | 2026-12-21 | no, at 32 by 128 |
| 5/3 bit-exact on every test segment | every lossless case of the model, unit and top-level tests exact | `make test` | 2026-12-22 | yes |
| 480 MHz for core, AXI and APB, no negative setup or hold slack at WC and BC | before placement, setup met by every unit and both linked tops (+373.0 ps small on e81db01, +268.0 ps large on ad56a7d); hold met by both linked tops, missed by 6.0 ps by `icu_enc_lane`, `icu_write_dma` and `icu_recon_store` of the small build alone | `make synth` | 2026-12-22 | no, hold of three units alone |
| The same after route | with the port delays referred to the clock tree, `icu_quality` and the reduced `icu_inv_col` pass; `icu_tree_writer` misses BC hold by 1.1 ps after two attempts; the other units are not laid out with these delays | `make pnr` | 2026-12-22 | no |
| Logic outside the RAM macros of about 300,000 cells (small) and 700,000 (large), the design's area budget | 645,834 (small, e81db01) and 1,219,523 (large, ad56a7d) cells | `make synth` | 2026-12-22 | no |
| 90% of lines and branches per RTL file, every cover point | every `.v` file at 90% or more and every cover bin hit; the functions in `rtl/*.vh` are not measured | `make coverage` | 2026-12-22 | yes |
| 30 one-line RTL faults caught, a survivor proved equivalent, at most two waived | 30 killed, 7 proved equivalent, none surviving or waived | `make mutants` | 2026-12-22 | yes |
| SymbiYosys proofs at small sizes, a bounded one stating its depth | 30 of 30 tasks, 22 of them unbounded proofs by k-induction and 8 cover tasks | `make formal` | 2026-12-22 | yes |

The coverage, mutant and proof figures are of the CI run above (ba1f4a4). The throughput, PSNR and large-build synthesis figures were measured on ad56a7d or older sources, before the three RTL changes that `doc/results.rst` lists and this release's changes to the decoder lanes' flush, the SECDED counts and `STATUS.BUSY`.

## Checks not run

- `make pnr` as a whole. With the port delays referred to the clock tree only `icu_quality`, `icu_tree_writer` and the reduced `icu_inv_col` finished a layout. `icu_fwd_col`, `icu_dec_summary_kind`, `icu_enc_lane` at 128 columns and `icu_read_dma` reached global route, and `icu_coef_store`, `icu_write_dma`, `icu_scheduler`, `icu_job_queue`, `icu_assembler`, `icu_regs` and `icu_sample_pack` were not run, because detailed routes of up to 18 GB run one at a time on a machine of 24 GB.
- `make synth` of the large build on the shipped sources, because its run of about 70 minutes, at up to 8.8 GB, could not share the machine with the detailed routes. Its last run is of ad56a7d. The small build was synthesized from e81db01, the shipped RTL (`syn/run.sh design small`).
- The top-level test of `make gate` in Verilator, because verilation ran out of memory at 6.3 GB on the flat netlist and its hierarchical run was stopped at 4.7 GB in the encoder lane's block.
- `make test-slow` as a whole. Its throughput, skewed decode, decoder front end and decoder lane rate cases ran on 2026-12-22, `top_alternating_throughput` and `top_worst_part` on 2026-12-21 and the encoder lane's own rate runs earlier. The other slow cases were not repeated after the last changes.
- `make coverage` with the slow cases, because CI judges coverage on the default set.

## Known issues

- The scan-order target is missed at 32 by 128 (up to 1.35 dB against 0.3 dB, `make psnr`), because width codes and length fields cost 0.16 to 0.88 dB there. A four-way tree of sets above the groups of four blocks gained up to 0.15 dB in the model and is not built.
- Both builds miss the area budget, with 645,834 logic cells against 300,000 (small) and 1,219,523 against 700,000 (large) in `make synth`. The decoder's visit, the encoder's searches and the transforms' column engines hold most of it, the decoder lane's summary read-ahead added 27,230 cells (small) and 105,696 (large), and no unit was redesigned for area.
- The encoder lane keeps its search maps in flip-flops (two searches of three 2,048-bit maps on the small build), although arrays over 4,096 bits belong behind the RAM wrappers. The two-level summary in RAM passed the lane's tests and proofs but missed 480 MHz by 267.8 ps (`syn/run.sh synth icu_enc_lane small`).
- On sparse segments at L = 3 and 4 the encoder lane's level phase waits for undecided entries of the phase before, which costs about 9 clocks per part (88 clocks against 82 at 16 columns and L = 3). The lane's rate tests allow 10 + 2L + 1 clocks per part and pass (`test_enc_lane`).
- The encoder lane loses runs of 7 clocks between one-decision group words in a sparse group phase, 184 clocks beyond the refill on the large build and 11 on the small (`encoder_rates_queue`, `make test-slow`, strict xfail).
- The decoder lane loses 1 to 3 clocks in some parts, because after a group split only the first member word is queued and a word needs 3 clocks from the search to its decisions (4 for a sorting level-1 word). `test_dec_lane_rate[small]`, `test_dec_lane_rate_full[large]` and `test_dec_lane_rate_full[small]` (`make test-slow`) are strict xfails.
- At full width the decoder lane loses 6, 12 and 14 clocks at L = 2, 3 and 4 (large) and 6 at L = 4 (small), because the summary read-ahead does not yet hold the next word at a part's start, on entering a refinement phase, or after three chunks in consecutive clocks (`test_dec_lane_full_width`, `make test-slow`, strict xfail).
- The decoder benches simulate about 28% slower with the summary in RAM than with flip-flop maps, which lengthens `make test`.
- The forward transform holds its input while a coarse beat waits for the output port, so that level 1 stays within the tree writer's child table. At L = 4 a segment takes 7.7% to 18% more cycles (5,477 of 49,221 cycles held at 2048 columns, `test_fwd_keeps_up`, strict xfail). Its 5/3 path runs the 9/7 pass schedule, and its shared engine switches level a row at a time rather than a row pair.
- The inverse level-1 engine starts only after the shared engine has produced the first LL rows of every coarser level, so the large build's inverse transform gives 1.573 samples per clock at 2048 columns and L = 4 against 1.879 at L = 1 (`test_inv_dwt`, `make test`).
- The read DMA's 64-beat stream port keeps the decoder lanes fed at a read latency of 100 cycles (`lane_feed_port` of `test_dec_front`, `make test-slow`). A longer latency needs more bursts in flight, and reading each lane's part by address is not built.
- No cover task reaches the encoder's re-read of a written state word (about 80 clocks from reset) or its read of a child word activated but never written. Only simulation shows the first (`state_read_coherent` of the lane checker), while the proofs themselves are unbounded (`make formal`).
- Mutant rows 48 and 50 are proved equivalent by sby on a copy of the mutated line or loop, not by eqy of their units, because eqy of `icu_enc_search` proved one of four parameter sets in 1,460 s and that of `icu_dec_visit` did not finish partitioning in 12 minutes.
- S2 counts at most four corrected coefficient words per bank and segment (one bank on the small build), and further words of that bank are corrected without a count, as the specification's section Errors allows. Whether S2 meets an error in a word beyond the budget cut depends on the lanes' read-ahead, an error in a reconstruction word not yet written in the segment is never found because such a word reads as zero unchecked, and with both kinds of error in one stage the corrected count depends on the order of reads.
- The status monitor of the testbench sets `STATUS.BUSY` in the cycle after the descriptor fetch's AR handshake, while the RTL sets it in the cycle after the fetch starts, which the specification's start rule places before the handshake. A read whose setup phase is in the handshake cycle returns 1 where the monitor expects 0. The monitor has not been brought to the start rule, so `top_status_busy_jobs`, `top_status_busy_halts`, `top_status_busy_disable_abort` and `top_record_write_error` are strict xfails on both builds (`make test`).
- The unit can present a descriptor fetch on AR after `STATUS.ABORTING` is set (three cycles after the ABORT write, when `DQ_TAIL` was written just before it), and a descriptor whose last fetch beat returned two cycles before the ABORT write is neither consumed nor given an `ABORTED` record. `top_status_abort_after_tail` is a strict xfail on both builds (`make test`).
- The specification does not give the number of cycles from a record's last write response to the advance of `CQ_HEAD`, so in that interval the status monitor accepts either value of `STATUS.BUSY` and holds it to the `CQ_HEAD` reads instead.
- A decode job whose stream read stops early can still have read bursts in flight when its record is written, so `STATUS.BUSY` can read 0 while they complete. No test checks this case.
- Line and branch coverage and the mutant draw take only the `.v` files, so the functions in `rtl/*.vh` (the part formula, the two-of test, the lowest set bit) are outside both (`make coverage`, `dv/mutants/draw.py`).
- `decoder_held_cancel` reaches the decoder summary's cancel of a held word on both builds, but its data check alone would not see a missing cancel. Only the summary checker's hit count, which the case requires, shows that the cancel ran.
- The linked tops meet 480 MHz only before placement. The decoder front end, the encoder lane and both transforms are not laid out whole, and of their reduced blocks only `icu_inv_col` has finished a layout (`make pnr`).
- `icu_coef_store` has no layout with the port delays referred to the clock tree. Its earlier detailed routes were stopped for memory (`make pnr`).
- `icu_tree_writer` misses hold at BC by 1.1 ps after two attempts, from `ev_low_reg[3]` into a write-data pin of a `fakeram_512x8` child table, with every net routed, no DRC violation and +340.4 ps setup at WC (`make pnr`).
- `icu_recon_store` has no finished layout. Its detailed route was stopped after 65 minutes at 18.1 GB with 14,448 violations left after the first iteration, and after global route it had -2.7 ps setup at WC (`make pnr`).
- The forward transform check and the top-level test of `make gate` start with every flip-flop of the netlist at 0. From X, a counter bit of the forward engine that the RTL resets stays X through reset in the cell models, and both checks then fail (`doc/results.rst`, Gate-level checks). The reset check runs from X. `make gate` passed all three checks on the small netlist of e81db01 (16 min 40 s, 6.9 GB), and which flip-flop the cell models leave X can change with each synthesis.
