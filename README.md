# Chimes-ICU

Chimes-ICU is an embedded wavelet image compression unit for Earth-observation payloads.
It reads 32-row segments of 12- or 16-bit samples over AXI4, applies a 5/3 or 9/7 lifting transform over up to four levels, and codes the coefficients in tree order by SPIHT-style set partitioning in four sub-streams.
Each segment is held to an exact byte budget and written to an output ring.
The stream is then read back, decoded on chip and compared with a second read of the source, and a completion record reports the measured error.
Software drives the unit through APB4 registers and descriptor rings in memory.

The RTL is Verilog-2005 in `rtl/`, and the testbench is cocotb on Verilator in `dv/`.
`doc/interface.rst` is the specification at the ports, registers and memory formats, `doc/design_review.rst` lists the review findings and their tests, `doc/verification.rst` maps each feature to its test cases, `doc/results.rst` gives every synthesis, layout, gate-level and rate figure with its command, and `sw/icu_regs.h` is the register header.

The RTL is version 1.0 (`VERSION` reads 0x00010000) and runs the whole path at the top level on both builds, but it is not released, because `make pnr` and `make synth` have not passed on the shipped sources (see Checks not run).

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

Both file lists name the same files. The parameters of each build are in `BUILD_PARAMS` of `dv/tests/icu_sim.py`, which `make params-<build>` prints for lint, elaboration and synthesis.
Both builds write the same stream for the same segment.

## Features

- APB4 registers, descriptor, completion and output rings, one interrupt with enable and write-one-to-clear status, saturating error and job counters, and abort.
- AXI4 128-bit read DMA with four requesters, up to 16 bursts in flight, row strides and 12-bit packed or 16-bit samples. AXI4 128-bit write DMA with per-burst arbitration of the stream, records and decoded samples.
- Forward and inverse 5/3 and 9/7 lifting with orthonormal band scaling, one engine for level 1 at `SAMPLES_PER_CLOCK` samples per clock and one shared by levels 2 to 4.
- Tree-order coefficient buffers with SECDED, max-plane tables built as coefficients are written, and double buffering.
- Encoder and decoder lanes with state and group-set tables in 1R1W RAM and a look-ahead to the next word with work. The decoder lane finds its work through a two-level summary in RAM and flip-flops, and the encoder lane keeps its search maps in flip-flops.
- Stream format version 2: four sub-streams per pass, width codes and compact length fields, exact byte budgets and CRC-32.
- Decode-back of every encode stream that asks for it, decode-only jobs with header, length-field and CRC checks, and a quality monitor giving the maximum absolute error, the 48-bit sum of squared errors and the lossless fault.

## Make targets

| Target | What it does |
|---|---|
| `make` | `lint`, `test` and `elab` |
| `make lint` | Verilator `-Wall` and slang on both builds, and `verible-verilog-lint` with `dv/lint/verible.rules` |
| `make test` | model, unit and top-level tests without the slow cases (`ICU_INIT_SEED` sets the random initial state, `COVERAGE=1` builds with coverage) |
| `make test-slow` | the slow cases, and those listed with their reasons in `SLOW_CASES` of `dv/tests/conftest.py` |
| `make test-icarus` | one top-level case per build on Icarus Verilog from X, without the bound checkers (outside CI) |
| `make elab` | Yosys `read_slang` of both builds, failing on latches, combinational loops, undriven or multiply driven nets |
| `make coverage`, `make coverage-report` | line, branch and cover-point coverage per RTL file against 90% (`dv/coverage/waivers.md` lists the exclusions) |
| `make formal` | the SymbiYosys tasks of `dv/formal/README.md` |
| `make mutants` | the mutation run of `dv/mutants/table.md` |
| `make psnr` | the PSNR and bit-count reports of the model |
| `make synth` | every unit of both builds synthesized alone on ASAP7, linked under the top and timed at 480 MHz |
| `make pnr` | the OpenROAD flow through detailed route for `PNR_UNITS` and the reduced blocks of `PNR_REDUCED` |
| `make gate` | the small build's netlist on the ASAP7 cell models in Icarus: the forward transform alone, the reset check from X and one job |

`make pnr` lays out the small build's units `icu_regs`, `icu_quality`, `icu_sample_pack`, `icu_job_queue`, `icu_assembler`, `icu_read_dma`, `icu_scheduler`, `icu_tree_writer`, `icu_write_dma`, `icu_coef_store` and `icu_recon_store` whole.
The four units past 40,000 cells are laid out reduced, from the same config and SDC with the parameters of `PNR_PARAMS_<module>`: `icu_inv_col`, the encoder lane at 128 columns, `icu_fwd_col` and `icu_dec_summary_kind`.
The whole top does not fit the 24 GB of these machines.
Each port has half the cycle on each side of a unit boundary, less a skew allowance of 50 ps, and the nets on combinational paths through units take the arrivals of `syn/port_budgets.tcl` (`doc/results.rst`, section Layout).

CI runs `.ci/run` on a clean clone.
It installs what is missing, runs `make formal`, `make lint` and `make elab` beside `make test` with coverage at initial-state seed 1, and then `make coverage-report`, the mutant rows' own slow tests, `make mutants`, and the unit tests again at seed 2.
On 8 cores, `env -u HOME .ci/run` on a clean clone of e30dc60 (2026-12-23) passed in 39 min, with a layout running beside it: 407 tests passed in 1,838 s, then coverage, lint and elab passed, 30 of 30 formal tasks, the mutants and 68 unit tests at seed 2. It was not timed on 2 cores, where the last run, of older code with about 100 fewer cases, took 43 min 53 s.

## Measured results

Throughput and PSNR are measured on the synthetic segments of `dv/tests/cases/cases.py`.

| Target | Measured | Make target | Met |
|---|---|---|---|
| Large build sustains 1 sample per clock at 2 bits per sample, decode-back on, 100-cycle read latency | 1.278 samples per clock (51,288 cycles per 32 by 2048 segment), every lane within the decision rate its parts allow | `make test-slow` (`top_throughput`) | yes |
| Small build sustains 0.25 samples per clock under the same conditions | 0.600 samples per clock (54,570 cycles per 32 by 1024 segment) | `make test-slow` (`top_throughput_small`) | yes |
| 9/7 mean PSNR within 0.05 dB of double precision at 0.5, 1 and 2 bits per sample | largest difference 0.017 dB | `make psnr` | yes |
| Tree-order scan within 0.3 dB of classic SPIHT at the same budgets | largest loss 0.19 dB at 32 by 2048 and 1.35 dB at 32 by 128 | `make psnr` | no, at 32 by 128 |
| 5/3 bit-exact on every test segment | every lossless case of the model, unit and top-level tests exact | `make test` | yes |
| 480 MHz, no negative setup or hold slack at WC and BC, before placement | small build linked top on the RTL before this release's defect mends (e4771db), with the present port budgets: +342.9 ps setup, +10.8 ps hold. Alone, `icu_enc_lane` misses setup by 57.2 ps | `make synth` | no |
| The same after route | `icu_regs`, `icu_quality`, `icu_sample_pack` and `icu_assembler` pass with the present port budgets; `icu_coef_store` misses BC hold by 8.8 ps | `make pnr` | no |
| Logic outside the RAM macros of about 300,000 cells (small) and 700,000 (large) | 645,834 (small, e81db01) and 1,219,523 (large, ad56a7d) cells | `make synth` | no |
| 90% of lines and branches per RTL file, every cover point | every `.v` file at 90% or more and every cover bin hit; the functions in `rtl/*.vh` are not measured | `make coverage` | yes |
| 30 one-line RTL faults caught, a survivor proved equivalent, at most two waived | 30 killed, 7 proved equivalent, none surviving or waived | `make mutants` | yes |
| SymbiYosys proofs at small sizes, a bounded one stating its depth | 30 of 30 tasks, 21 of them unbounded proofs by k-induction and 9 cover tasks | `make formal` | yes |

The throughput, coverage, mutant and proof figures are of the shipped sources. The PSNR figures are of the model, measured on 2026-12-21.

## Checks not run

- `make synth` of either build on the shipped sources. The last synthesis of the small build is of e4771db, before the mends of the decoder, the write and read DMA, the job queue, the scheduler, the inverse transform and the reconstruction store; that of the large build is of ad56a7d.
- `make pnr` as a whole. The units whose RTL changed in this release (`icu_job_queue`, `icu_scheduler`, `icu_write_dma`, `icu_read_dma` and `icu_recon_store`) were not laid out again. With the present port budgets, the detailed route of `icu_tree_writer` was stopped for memory at 13.3 GB, 30% through its first iteration, and the four reduced blocks reached global route only (WC setup +69.4 ps `icu_fwd_col`, +2.1 ps `icu_enc_lane`, -7.9 ps `icu_dec_summary_kind`, +194.5 ps `icu_inv_col`), because detailed routes of up to 13 GB run one at a time on a machine of 24 GB.
- The top-level test of `make gate` in Verilator, which ran out of memory at 6.3 GB on the flat netlist. `make gate` in Icarus was last run on the small netlist of e81db01.
- `make test-icarus` on the shipped sources. It last passed on the sources of 2026-12-22.
- `make test-slow` as a whole. Its throughput cases ran on the shipped sources; the other slow cases were last run on older sources (`doc/results.rst`).

## Known issues

- The scan-order target is missed at 32 by 128 (up to 1.35 dB against 0.3 dB, `make psnr`), because width codes and length fields cost 0.16 to 0.88 dB there.
- Both builds miss the area budget (`make synth`). The decoder's visit, the encoder's searches and the transforms' column engines hold most of it.
- The encoder lane keeps its search maps in flip-flops (two searches of three 2,048-bit maps on the small build). Its two-level summary in RAM missed 480 MHz by 267.8 ps.
- With the present port budgets, six units have less than the 200 ps of setup slack before placement that units not laid out must keep: `icu_enc_lane` (-57.2 ps, `buffer_release` into the emit queue), `icu_dec_front` (+30.4 ps), `icu_tree_writer` (+57.9 ps), `icu_assembler` (+168.7 ps), `icu_scheduler` (+172.2 ps) and `icu_inv_dwt` (+190.5 ps), measured on e4771db (`syn/run.sh design small`). The reduced `icu_dec_summary_kind` had -7.9 ps after global route.
- `icu_coef_store` misses BC hold by 8.8 ps after its first layout with the present port budgets (`wr_maxplane[6]` into a `fakeram_512x8` write pin), and the flow's final report stopped on 35 edge-row cells without VDD (PSM-0069) (`make pnr`).
- The port budgets split each path through units by the small build's synthesis delays, are used for both builds, and leave the 28 cells of top-level glue outside every unit's budget.
- On sparse segments at L = 3 and 4 the encoder lane's level phase waits for undecided entries of the phase before, about 9 clocks per part (`test_enc_lane`, within its allowance).
- The encoder lane loses runs of 7 clocks between one-decision group words in a sparse group phase (`encoder_rates_queue`, `make test-slow`, strict xfail).
- The decoder lane loses 1 to 3 clocks in some parts, after a group split and at a sorting level-1 word (`test_dec_lane_rate[small]`, `test_dec_lane_rate_full`, `make test-slow`, strict xfails), and 6 to 14 clocks at full width where the summary read-ahead does not yet hold the next word (`test_dec_lane_full_width`, `make test-slow`, strict xfail).
- The forward transform holds its input while a coarse beat waits for the output port, so a segment at L = 4 takes 7.7% to 18% more cycles (`test_fwd_keeps_up`, strict xfail).
- The inverse level-1 engine starts only after the shared engine has produced the first LL rows of every coarser level, which gives 1.573 samples per clock at 2048 columns and L = 4 against 1.879 at L = 1 (`test_inv_dwt`).
- The read DMA's 64-beat stream port keeps the decoder lanes fed at a read latency of 100 cycles. A longer latency needs more bursts in flight.
- No cover task reaches the encoder's re-read of a written state word or its read of a child word activated but never written. Only simulation shows the first (`make formal`).
- Mutant rows 48 and 50 are proved equivalent by sby on a copy of the mutated line or loop, not by eqy of their units, which did not finish.
- S2 counts at most four corrected coefficient words per bank and segment, as the specification allows. Whether S2 meets an error in a word beyond the budget cut depends on the lanes' read-ahead, an error in a reconstruction word not yet written in the segment is never found, and with both kinds of error in one stage the corrected count depends on the order of reads.
- At a stage's last cycle, a corrected error reported in that cycle reaches `CNT_ECC_CORR` but not the record's corrected count. No test reaches it.
- The status monitor accepts either value of `STATUS.BUSY` between a record's last write response and the advance of `CQ_HEAD`, so it does not check the cycle of that advance that the specification gives.
- A decode job whose stream read stops early can still have read bursts in flight when its record is written, so `STATUS.BUSY` can read 0 while they complete. No test checks this case.
- A decode job whose available length runs past its stream reports `READ_ERROR` when only the beats past the stream have an error response. No top-level test covers it.
- The decoder's double issue of a table word after a split was found only with 9/7 gradient segments and random decisions. No 5/3 segment that reaches it was found, so the lossless path of that mend is shown only by round trips that were exact before it (`top_decode_l2_round_trip`).
- Line and branch coverage and the mutant draw take only the `.v` files, so the functions in `rtl/*.vh` are outside both.
- `decoder_held_cancel` reaches the decoder summary's cancel of a held word, but only the summary checker's hit count shows that the cancel ran.
- The forward transform check and the top-level test of `make gate` start with every flip-flop at 0, because from X a counter bit of the forward engine that the RTL resets stays X through reset in the cell models (`doc/results.rst`, Gate-level checks).
