# Chimes-ICU

Chimes-ICU is an embedded wavelet image compression unit for Earth-observation payloads.
It reads 32-row segments of 12- or 16-bit samples over AXI4, applies a 5/3 or 9/7 lifting transform over up to four levels, and codes the coefficients in tree order by SPIHT-style set partitioning in four sub-streams.
Each segment is held to an exact byte budget and written to an output ring.
The stream is then read back, decoded on chip and compared with a second read of the source, and a completion record reports the measured error.
Software drives the unit through APB4 registers and descriptor rings in memory.

The RTL is Verilog-2005 in `rtl/`, and the testbench is cocotb on Verilator in `dv/`.
`doc/interface.rst` specifies the block at its ports, registers and memory formats, `doc/design_review.rst` lists the review findings and the tests that cover them, and `sw/icu_regs.h` is the register header.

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

- APB4 registers, descriptor, completion and output rings, one interrupt with enable and write-one-to-clear status, saturating error and job counters, abort.
- AXI4 128-bit read DMA with four requesters, up to 16 bursts in flight, row strides and 12-bit packed or 16-bit samples.
- AXI4 128-bit write DMA with per-burst arbitration of the stream, records and decoded samples, and an output ring with a committed write pointer.
- Forward and inverse transforms with two lifting engines each: one for level 1 at `SAMPLES_PER_CLOCK` samples per clock and one shared by levels 2 to 4 at one sample per clock. Both engines run the reversible 5/3 and the fixed-point 9/7 filter with orthonormal band scaling, and every 9/7 constant multiply is a two-stage shift-and-add tree in canonical signed digits.
- Tree-order coefficient buffers with SECDED, built-in max-plane tables, double buffering.
- Encoder and decoder lanes with state tables and group-set tables in 1R1W RAM, per-word search maps in flip-flops, lazy initialisation and a look-ahead that fetches the next word with work while the current one is coded.
- Group sets above the blocks (one per band and four local blocks), which a quiet band reaches in place of each block's own sets (`make psnr` prints the bits spent on them).
- Stream format version 2: four sub-streams per pass, a width code and compact length fields per pass, a cut pass whose width depends on the room alone, exact byte budgets, CRC-32.
- Decode-back of an encode stream from the output ring when its descriptor asks for it, decode-only jobs with header, width-code, length-field and CRC checks, and reconstruction at interval midpoints.
- A quality monitor giving maximum absolute error and the 48-bit sum of squared errors, and the lossless fault.

## Using the repository

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | model self-tests, unit tests and top-level tests (pytest running cocotb 2.1 on Verilator), without the tests marked slow; `ICU_INIT_SEED` selects the random initial state and `COVERAGE=1` builds with coverage |
| `make test-slow` | the tests marked slow: full-width codec runs, the full top-level sweep, the throughput runs and repeated lane variants |
| `make elab` | Yosys `read_slang` of both builds, failing on latches, combinational loops, undriven or multiply driven nets |
| `make coverage` | line, branch and cover-point coverage of the test run, judged per RTL file against 90% (`dv/coverage/waivers.md` lists exclusions and known gaps) |
| `make formal` | SymbiYosys proofs of the tree address map and the state-table rules (`dv/formal/README.md`) |
| `make mutants` | the mutation run of `dv/mutants/table.md` |
| `make psnr` | the PSNR and bit-count reports of the model; it fails while a PSNR target is missed |
| `make synth` | every unit of both builds synthesized alone on ASAP7, linked under the top and timed at 480 MHz (`syn/run.sh design <build>`) |
| `make pnr` | the OpenROAD flow through layout for the units in `PNR_UNITS` |

The test command is `make test`.
CI runs `.ci/run`, which installs what is missing and makes a Python environment in `.venv`. It runs `make formal` beside `make lint test elab coverage` (coverage on, initial-state seed 1), then `make mutants`, then the unit tests again with seed 2, and prints when each step starts. The simulation models compile their evaluation code at -O1 and their construction and coverage code at -O0.

## Measured results

Every figure below names the command that measured it.
Throughput and PSNR are measured on the segments of `dv/tests/cases/cases.py`.

| Target (requirements) | Measured | Command | Met |
|---|---|---|---|
| Large build sustains 1 sample per clock at 2 bits per sample, decode-back on, 100-cycle read latency | 1.278 samples per clock on texture and 64-column-periodic segments in turn (51,284 cycles per 32 by 2048 segment, 16-bit), 1.226 on periodic segments alone; each lane's share of the part bits up to the cut, taken from the model's stream, is 12.3% to 37.5% | `make test-slow` (`top_throughput`, `top_throughput_periodic`) | yes |
| Small build sustains 0.25 samples per clock under the same conditions | 0.600 samples per clock (54,573 cycles per 32 by 1024 segment) | `make test-slow` (`top_throughput_small`) | yes |
| 9/7 fixed point within 0.05 dB of double precision at 0.5, 1 and 2 bits per sample | largest difference 0.017 dB (16-bit, 32 by 2048, 2 bits per sample) | `make psnr` | yes |
| Tree-order scan within 0.3 dB of classic SPIHT at the same budgets | met at 32 by 2048 (largest loss 0.19 dB); missed at 32 by 128 (up to 1.35 dB) | `make psnr` | no |
| 5/3 bit-exact on every test segment | every lossless case of the model, unit and top-level tests decodes exactly | `make test` | yes |

Scan-order loss in dB (classic SPIHT minus tree order, same header and CRC, mean over the texture, gradient, edge, periodic and noise cases, 4 levels), with the part caused by the width codes and length fields in brackets, from `make psnr`:

| Segment | 0.5 bit/sample | 1 bit/sample | 2 bit/sample |
|---|---|---|---|
| 12-bit, 32 by 2048 | -0.00 (0.04) | 0.09 (0.03) | 0.02 (0.02) |
| 16-bit, 32 by 2048 | 0.19 (0.05) | -0.11 (0.03) | -0.41 (0.23) |
| 12-bit, 32 by 128 | 1.25 (0.88) | 0.80 (0.63) | 0.43 (0.16) |
| 16-bit, 32 by 128 | 1.35 (0.78) | 0.39 (0.52) | 0.49 (0.50) |

Unit rates, from the unit tests' own reports (`make test`, rates at full width from `make test-slow`):

| Unit | Measured |
|---|---|
| encoder lane | decisions per clock of pass time on texture coded to plane 0, lane 0: 0.977 to 0.990 at 16 columns, 0.997 to 0.9987 at 128, 0.9995 to 0.9999 at full width (L = 1 to 4, both builds); the prescan adds 4 clocks per block at L = 2 to 4 and 1 at L = 1 |
| decoder lane | decisions per clock in parts, texture at 2 bits per sample: 0.885 to 0.962 at 16 columns and 0.983 to 0.992 at 128 (L = 1 to 4, both builds), with a refill of 5 to 6 clocks per part; at full width no part loses a clock beyond the refill |
| forward transform | input samples per clock at full rate: large build 1.99 (L = 1) and 1.60 (L = 4) at 16 columns, 1.999 and 1.609 at 128, 2.000 and 1.714 at 2048, counted up to the last input beat (49,221 cycles per segment at L = 4 up to the last output beat, about 1.33 samples per clock); small build 0.998 to 1.000 at L = 1 and 0.81 to 0.86 at L = 4 |
| inverse transform | large build 1.039 to 1.575 at 16 columns, 1.516 to 1.838 at 128, 1.573 to 1.879 at 2048; small build 0.669 to 0.855 at 16 columns, 0.855 to 0.940 at 1024 (both filters alike) |
| read DMA | 0.987 sample groups per clock at 100-cycle latency |

`make synth` (`syn/run.sh design <build>`) first synthesizes the top with its fifteen units as black boxes, which gives the parameters of every unit instance. Each unit variant is then synthesized alone by the OpenROAD flow on ASAP7, two at a time, and timed by OpenSTA at the slow (WC) and fast (BC) corners at 480 MHz with `syn/constraint.sdc`. The unit netlists are linked under the top and timed as one design, because the whole top does not fit the machine's memory in one synthesis. Before placement the reset is not timed and high-fanout nets are buffered as placement would buffer them. `ICU_SYN_REUSE=1` keeps unit netlists whose sources have not changed.

Per-unit figures of `make synth` (cells, flip-flops, RAM macros and their bits, worst slack in ps at 480 MHz). They were taken on the design as it stood before the last changes to the coder lanes, the forward transform's input hold and the CRC-32, on both builds:

| Unit (small build) | Cells | Flip-flops | Macros | Macro bits | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|---|---|
| `icu_enc_lane` | 166,584 | 15,467 | 48 | 393,216 | 32.6 | -30.0 | 901.8 | -30.0 |
| `icu_dec_front` (with the decoder lane) | 139,593 | 18,206 | 40 | 327,680 | -820.0 | 34.6 | 495.1 | 24.1 |
| `icu_recon_store` | 107,020 | 16,801 | 256 | 2,097,152 | 522.4 | 29.5 | 1018.0 | 24.6 |
| `icu_inv_dwt` | 100,901 | 18,563 | 82 | 614,720 | 459.4 | 20.9 | 1023.3 | 7.3 |
| `icu_fwd_dwt` | 95,211 | 14,390 | 51 | 393,216 | 568.8 | 20.9 | 1254.6 | 11.2 |
| `icu_write_dma` | 31,468 | 5,635 | 4 | 5,888 | 513.7 | -30.0 | 766.1 | -30.0 |
| `icu_tree_writer` | 26,158 | 4,839 | 46 | 286,720 | 562.4 | 36.6 | 823.7 | 10.9 |
| `icu_scheduler` | 25,336 | 3,279 | 0 | 0 | 470.5 | 26.0 | 809.4 | 23.6 |
| `icu_read_dma` | 21,252 | 3,017 | 9 | 28,992 | 511.4 | 35.5 | 715.8 | 10.9 |
| `icu_assembler` | 9,951 | 943 | 0 | 0 | -538.2 | 22.3 | 459.1 | 21.6 |
| `icu_job_queue` | 9,217 | 1,842 | 0 | 0 | 62.3 | 2.6 | 465.4 | 12.1 |
| `icu_coef_store` | 3,168 | 185 | 88 | 2,179,072 | 883.8 | 2.6 | 1153.3 | 11.1 |
| `icu_regs` | 3,004 | 479 | 0 | 0 | 431.3 | 26.9 | 638.9 | 23.7 |
| `icu_sample_pack` | 2,985 | 584 | 0 | 0 | 1040.2 | 43.1 | 1259.8 | 31.3 |
| `icu_quality` | 1,740 | 183 | 0 | 0 | 806.7 | 35.5 | 820.0 | 27.3 |
| top-level glue | 21 | 0 | 0 | 0 | | | | |
| linked top | 743,609 | 104,413 | 624 | 6,326,656 | -820.1 | 23.3 | 714.6 | 10.9 |

| Unit (large build) | Cells | Flip-flops | Macros | Macro bits | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|---|---|
| `icu_fwd_dwt` | 119,778 | 17,154 | 96 | 786,432 | 470.3 | 21.0 | 991.7 | 11.4 |
| `icu_inv_dwt` | 111,945 | 19,000 | 161 | 1,298,432 | 435.9 | 20.9 | 989.5 | 7.3 |
| `icu_enc_lane`, lanes 0 to 3 | 91,658 to 93,160 each | 8,701 each | 24 each | 196,608 each | 173.4 to 322.1 | -30.0 | 896.4 to 931.0 | -30.0 |
| `icu_tree_writer` | 31,728 | 5,597 | 68 | 671,744 | 612.5 | 31.6 | 823.7 | 12.6 |
| `icu_write_dma` | 31,468 | 5,635 | 4 | 5,888 | 513.7 | -30.0 | 766.1 | -30.0 |
| `icu_scheduler` | 25,446 | 3,282 | 0 | 0 | 540.4 | 31.6 | 789.8 | 25.3 |
| `icu_read_dma` | 22,115 | 3,095 | 9 | 28,992 | 604.2 | 35.5 | 723.7 | 10.9 |
| `icu_assembler` | 10,833 | 984 | 0 | 0 | -480.8 | 22.3 | 335.1 | 21.6 |
| `icu_job_queue` | 8,962 | 1,842 | 0 | 0 | 134.5 | 2.6 | 489.4 | 12.1 |
| `icu_quality` | 4,505 | 323 | 0 | 0 | 806.7 | 15.6 | 820.1 | 18.4 |
| `icu_regs` | 2,826 | 479 | 0 | 0 | 425.2 | 26.9 | 640.4 | 23.7 |
| `icu_dec_front`, `icu_recon_store`, `icu_coef_store`, `icu_sample_pack` | not measured (the flow synthesis of `icu_dec_front` with four decoder lanes was still in ABC after 2 h 21 min) | | | | | | | |

On the small build `make synth` ran to the end: the linked top has 742,985 logic cells outside the RAM macros against the budget of 300,000, so the build misses its area budget by a factor of 2.5, and the run reports FAIL for that and for the timing miss below. The large build did not finish (known issues).

The misses at the slow corner are all in the CRC-32 update, which took a 128-bit beat in one clock at a logic depth of 41 to 47. Written as and/xor terms with the state and data parts formed apart, `icu_assembler` (small) improved from -538.2 to -223.1 ps, still at depth 41 (`syn/run.sh synth icu_assembler small`).
The -30 ps hold figures are input ports that drive RAM macro pins directly, where the SDC's 20 ps minimum input delay is below the macro's hold time; hold is repaired at placement, which was not run.

Earlier per-unit runs of the transforms (`syn/run.sh synth <unit> <build>`) against the datapaths they replaced: `icu_fwd_dwt` small 254,155 cells and 44,071 flip-flops before, `icu_tree_writer` -132.0 ps (small) and -280.6 ps (large) before; `icu_enc_lane` small 254,386 cells and 26,699 flip-flops before the coder rework.

`make formal` proves the tree address map a bijection (k-induction at both builds' full sizes) and the state rules of the encoder's word decode and entry visit and of the decoder's decision stage by induction; the table coherence runs of both lanes are bounded (16 and 14 clocks) and said so by `make formal`. `dv/formal/README.md` lists each proof.

A run of `.ci/run` on a clean clone of the design as it stands, made before the coverage verdict was made binding, gave these results. `make lint` and `make elab` pass on both builds. The default `make test` set with coverage gave 311 passed and 3 known failures in 26 minutes on 8 workers. `make coverage` found the two gaps listed below, and `make formal` passed 13 of 13 proofs beside the tests.

## Status

Both builds run the whole path at the top level: descriptor fetch and checks, 5/3 and 9/7 encoding at one to four levels, budget cuts, the output ring, decode-back with the quality figures, decode-only jobs (also of streams written by the other build), SECDED correction and uncorrectable errors, AXI errors and abort at each stage, and reset in mid-traffic.
No top-level case is marked as known to fail. The unit cases that are (strict xfail) are listed below.

## Known issues

- The scan-order target of 0.3 dB against classic SPIHT is met at 32 by 2048 and missed at 32 by 128 (1.25, 0.80 and 0.43 dB at 12 bits, 1.35, 0.39 and 0.49 dB at 16 bits, table above). Width codes and length fields cause 0.16 to 0.88 dB of it. In the model, a four-way tree of sets above the groups of four blocks measured 0.15 dB better at 16 bits and 0.03 dB at 12 bits (`make psnr`); it is not built.
- On sparse segments at L = 3 and 4 the encoder lane's level phase still waits for undecided entries of the phase before, about 9 clocks per part (one coefficient at 16 columns and L = 3: 88 clocks without a decision over 9 parts, where a refill of 10 clocks per segment and 2L + 2 per part would give 82). The rate tests allow 10 + 2L + 1 clocks per part and pass. Lanes 1 to 3 of the large build run in the top-level tests; their own unit cases are marked slow.
- The decoder lane loses a clock beyond its refill in two places: on the small build behind a one-decision member word after a group split, because the member words after the first need a table read (`test_dec_lane_rate[small]` and `test_dec_lane_rate_full[small]`, strict xfail), and on the large build in one part of the noise case at 8 bits per sample and L = 2 to 4, cause not traced (`test_dec_lane_rate_full[large]`, strict xfail). Its phase-skip logic, in which the next phase depends on the search result of the same clock, has not been timed.
- The forward transform holds its input while a coarse beat waits for the output port, so that level 1 stays within the tree writer's child table. At L = 4 and full rate this holds the input for 5,477 of 49,221 cycles at 2048 columns (large) and 5,482 of 46,532 at 1024 (small), and a segment at L = 4 takes 7.7% to 18% more cycles than without the hold (`test_fwd_keeps_up`, strict xfail). The forward 5/3 path runs the 9/7 pass schedule, and the shared engine switches level a row at a time rather than a row pair.
- The inverse level-1 engine starts only after the shared engine has produced the first LL rows through every coarser level, so the inverse transform gives 1.573 samples per clock at 2048 columns and L = 4 against 1.879 at L = 1 (large build).
- The CRC-32 update misses 480 MHz at the slow corner in `icu_assembler` (-223.1 ps small after the and/xor rewrite; -480.8 ps large before it) and in `icu_dec_front` (-820.0 ps small before it), because it takes a 128-bit beat in one clock. A register stage in front of the update, with one more clock before the CRC is read, is the next step. The lanes' figures in the synthesis table predate their last change, and the decoder lane's phase skip has not been timed.
- Before placement, input ports that drive RAM macro pins directly show -30 ps of hold slack (`icu_enc_lane`, `icu_write_dma`), because the SDC's 20 ps minimum input delay is below the macro's hold time. The flow repairs hold after clock-tree synthesis, and no layout of these units has been run.
- The state-rule proofs are unbounded for the encoder's word decode and entry visit and for the decoder's decision stage. Read-after-write coherence of the tables is proved only to 16 (encoder) and 14 (decoder) clocks, which reach no re-read of a written word, and the rule that a child word leaves `IDLE` only after its parent's split is checked in simulation only.
- Mutant row 20 is waived on an argument and a partial eqy run (the six partitions that hold the changed logic), and row 8 on an argument, so both waivers allowed are used.
- The equivalence proofs of the mutants cover the large build's parameters only.
- After an uncorrectable reconstruction error in a decode job, the top-level tests accept any bursts at the destination, because the specification does not say what the bursts written before the error hold. After an abort or an AXI write error in S4 every written byte is compared with the model and every other byte must be unchanged (`top_stage_abort`, `top_stage_write_errors`).
- `make pnr` covers `icu_regs` only, and the gate-level reset check in Icarus has not been run (the platform's `fakeregfile` simulation models carry the one-port pin list).
- Mutant row 37 survives as a test gap (survivor table of `dv/mutants/table.md`). Its mutated byte-swap loop runs 2^31 times in every evaluation of the decoder front end, so one simulated clock takes minutes and no cycle watchdog can end the run before the wall-clock limit, which is no kill. Verilator wraps the out-of-range part selects, so in simulation the mutant still computes the right bytes.
- Coverage: every RTL file reaches 90% of its lines and branches and every cover bin is hit in the default test set (`make coverage`); `icu_dec_lane.v` reaches 93.3% of lines and 93.9% of branches from its own unit tests alone.
- The counters' saturation at 2^32 - 1 is specified and built but no test reaches it.
- The throughput runs take each lane's share from the part bits of the model's stream, not from the lanes, and no run checks the shares against a limit. Alternating encode and decode-only jobs are checked for order and results but not for throughput (`top_alternating_jobs`).
- No decoder test is fed a worst-case part, so the decoder's input buffers are not checked at that size, and no rate report covers a segment in which every group set splits in one plane.
- The small build is far over its area budget: 742,985 logic cells outside the RAM macros against 300,000 (`make synth`). The largest units are `icu_enc_lane` (166,584 cells), `icu_dec_front` with the decoder lane (139,593), `icu_recon_store` (107,020 cells, 16,801 flip-flops), `icu_inv_dwt` (100,901) and `icu_fwd_dwt` (95,211). The first build could not be synthesized at all (about 1.02 million cells); the transform and coder reworks brought it to this figure, which stays listed.
- `make synth` has not run to the end on the large build: the flow synthesis of `icu_dec_front` with four decoder lanes was still in ABC after 2 h 21 min on the loaded machine, so the large build has no linked-top timing or area total, and `icu_dec_front`, `icu_recon_store`, `icu_coef_store` and `icu_sample_pack` of the large build have no figures. A whole build takes over three hours on a loaded machine, most of it in ABC mapping.
- The default `make test` set with coverage takes most of the CI time: its top-level cases run 100 to 260 s each on a loaded machine, and the mutant step recompiles one unit bench per row.
