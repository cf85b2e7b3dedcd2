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
- Encoder and decoder lanes with state tables and group-set tables in 1R1W RAM, lazy initialisation and a look-ahead that fetches the next word with work while the current one is coded. The decoder lane finds its work through a two-level summary, the first level in 1R1W RAM and the second in flip-flops. The encoder lane keeps per-word search maps in flip-flops.
- Group sets above the blocks (one per band and four local blocks), which a quiet band reaches in place of each block's own sets (`make psnr` prints the bits spent on them).
- Stream format version 2: four sub-streams per pass, a width code and compact length fields per pass, a cut pass whose width depends on the room alone, exact byte budgets, CRC-32.
- Decode-back of an encode stream from the output ring when its descriptor asks for it, decode-only jobs with header, width-code, length-field and CRC checks, and reconstruction at interval midpoints.
- A quality monitor giving maximum absolute error and the 48-bit sum of squared errors, and the lossless fault.

## Using the repository

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds, and the checks on slang's syntax tree of both builds in `dv/lint/`: every RTL function names only its own arguments and locals, parameters and other functions (`function_scope.py`), and procedural code has no initial value, race, wildcard case, case equality, delay, random call, unknown literal or order-dependent read (`procedural.py`) |
| `make test` | model self-tests, unit tests and top-level tests (pytest running cocotb 2.1 on Verilator) on `JOBS` workers (`nproc` by default), without the slow ones; `ICU_INIT_SEED` selects the random initial state and `COVERAGE=1` builds with coverage |
| `make test-slow` | the tests marked slow in their files and the cases listed in `SLOW_CASES` of `dv/tests/conftest.py` (list below) |
| `make test-icarus` | the top-level cases marked `icarus` on Icarus Verilog, on both builds and outside CI (section Icarus runs) |
| `make elab` | Yosys `read_slang` of both builds, failing on latches, combinational loops, undriven or multiply driven nets |
| `make coverage` | line, branch and cover-point coverage of the test run, judged per RTL file against 90% (`dv/coverage/waivers.md` lists exclusions and known gaps) |
| `make coverage-report` | the same judgement of the data of the last `COVERAGE=1` run, without running tests |
| `make formal` | SymbiYosys proofs of the tree address map, the counters' saturation, the state-table rules and the table coherence of both lanes (`dv/formal/README.md`) |
| `make mutants` | the mutation run of `dv/mutants/table.md`, which ends with the counts of killed, surviving, equivalent and undecided rows |
| `make psnr` | the PSNR and bit-count reports of the model; it fails while a PSNR target is missed |
| `make synth` | every unit of both builds synthesized alone on ASAP7, linked under the top and timed at 480 MHz (`syn/run.sh design <build>`) |
| `make pnr` | the OpenROAD flow through layout for the units in `PNR_UNITS`, and for the sub-blocks and narrower variants of the largest units in `PNR_REDUCED` |
| `make gate` | the small build's synthesized netlist on the ASAP7 cell models from X in Icarus: the forward transform's unit netlist alone, the reset check and one top-level job (`dv/gate/run.py`) |

The test command is `make test`.

### Continuous integration

CI runs `.ci/run`, which installs what is missing (ccache among it) and makes a Python environment in `.venv`.
It starts `make formal`, `make lint` and `make elab` beside the default `make test` set with coverage (initial-state seed 1), then runs `make coverage-report`, `make mutants` and the unit tests again with seed 2, on every machine of 2 cores or more.
Before the mutant rows it runs, on the unchanged RTL, the row tests that the default set leaves to `make test-slow` (`test_enc_lane[small0]` and `test_dec_front[part_bounds-small]`), so every row's test has passed before its mutants run and `make mutants` skips its own baseline.
Each bench is compiled once per build and option set and shared by the tests that use it, and the mutants' compiles take unchanged objects from ccache.
Every step prints a `ci:` line with its time, a step left out on a small machine is printed with its reason, and the run prints the largest compiles and runs by processor seconds (`build/times.tsv`).
The simulation models compile their evaluation code at -O1 and their construction and coverage code at -O0.

| Step | 8 cores | 2 cores |
|---|---|---|
| `make formal`, beside the tests | two proofs at a time | one at a time |
| `make lint`, `make elab`, beside the tests | yes | yes |
| `make test`, coverage, seed 1 | 8 workers | 2 workers |
| `make coverage-report` | yes | yes |
| row tests outside the default set, then `make mutants` | 8 rows at a time | 2 rows at a time |
| unit tests, seed 2 | 8 workers | 2 workers (left out, with the reason printed, on 1 core) |

Whole runs of `.ci/run` on clean clones (`env -u HOME .ci/run`) on this machine:

| Step | 8 cores, this release, 2026-12-22 | 2 cores (`taskset -c 0,1`), before the last decoder, read DMA and forward transform changes, 2026-12-22 | 2 cores, tree before the last decoder changes, 2026-12-21 | 8 cores (no other work), tree before the last decoder changes, 2026-12-21 |
|---|---|---|---|---|
| `make lint`, beside the tests | 60 s, pass | 52 s, pass | 54 s, pass | 56 s, pass |
| `make elab`, beside the tests | 101 s, pass | 74 s, pass | 85 s, pass | 82 s, pass |
| `make formal`, beside the tests | 187 s, 28 of 28 (361 processor seconds) | 319 s, 28 of 28 (326 processor seconds) | 470 s, 28 of 28 | 280 s, 28 of 28 |
| `make test`, coverage, seed 1 | 870 s, 313 passed | 1,850 s, 311 passed | 1,825 s, 311 passed | 807 s, 311 passed |
| `make coverage-report` | pass | pass | pass | pass |
| row tests outside the default set, then `make mutants` | 159 s, 31 killed, none survived, 7 equivalent, none undecided | 251 s, 31 killed, none survived, 7 equivalent, none undecided | 426 s, 31 killed, 1 survived and listed, 6 equivalent | 177 s, as the middle column |
| unit tests, seed 2 | 203 s, 54 passed | 516 s, 54 passed | 453 s, 54 passed | 131 s, 54 passed |
| whole run | 20 minutes 56 s, pass | 43 minutes 53 s, pass | 45 minutes 31 s, pass | 19 minutes, pass |

The first column is this release's code, README text apart, run on a clean clone while the large build's synthesis and two gate-level simulations shared the machine. This code was not timed on 2 cores. Its default set has the two `top_skew_short` cases more than the second column's (about 23 processor seconds).
The second column is this release's code before the decoder lane's merge and load changes, the read DMA's 64-beat stream port, the forward engine's resets, the skewed decode tests and the memory bound of the mutant row tests.
The tree of the last two columns is that code apart from the decoder lane's read-ahead and front-end timing, the function rewrites of the encoder search and the decoder visit, the Icarus and gate-level runners and the proof of mutant row 51.
During the 2-core runs the other six cores ran layouts, syntheses and simulations at a load average of about 25, and every other process was moved off cores 0 and 1 every 5 seconds.

### Default and slow test sets

The default `make test` set keeps at the top level, on both builds, every feature, both filters, every level count (1 to 4), both sample widths the build takes (12 and 16 bits on the large build, 12 on the small) and every corner case.
It also keeps the lane cases of the design review rows R31 to R34 on both builds, at the top level and in the lane units.
A top-level case moves to `make test-slow` when a default case runs the same feature on the same build.
A unit case moves when its unit keeps a default run and the other default runs reach every line, branch and cover bin that the moved run reaches (`make coverage-report COVERAGE_WAIVERS=1` passed on the reduced set).
`SLOW_CASES` in `dv/tests/conftest.py` lists the cases moved, each with its reason.

| Feature | Default case on both builds |
|---|---|
| registers, reset values, field access | `top_registers`, `top_reset_register_values` |
| interrupts, enables, write-one-to-clear, descriptor fetch error, abort in a fetch and in mid-segment, full completion ring | `top_features_queue` |
| abort at each stage, in an idle, disabled or halted queue and with records waiting for room | `top_stage_abort`, `top_abort_idle`, `top_abort_disabled`, `top_abort_after_fetch_halt`, `top_abort_full_completion_ring` |
| software disable while consumed jobs run | `top_disable_mid_traffic` |
| ring sizes: size writes, a descriptor ring of size 0 or below its tail, a completion ring of size 1 | `top_ring_size_writes`, `top_ring_size_zero`, `top_ring_size_below_tail`, `top_ring_size_one` |
| descriptor checks and failed descriptor records | `top_descriptor_errors`, `top_failed_descriptor_records` |
| record order, record write error, failed record fields | `top_record_order`, `top_record_write_error`, `top_failed_record_fields` |
| ring fit of the worst-case stream | `top_ring_fit_worst_case`, `top_ring_fit_geometries` |
| reset in the first cycle, in a fetch, in each stage | `top_reset_first_cycle`, `top_reset_mid_fetch`, `top_reset_each_stage` |
| 5/3 and 9/7, levels 1 to 4, every segment kind, lossless and budgets, a decode-only run of every third stream | `top_sweep_53_l12` and `top_sweep_97_l34` (large), `top_sweep_53_l34` and `top_sweep_97_l12` (small) |
| 12-bit and 16-bit samples | both large sweeps and `top_corner_all_zero` (large), every case (small, 12-bit) |
| streams decoded on the other build | `test_top_cross_build[large-small-default]`, `[small-large-default]` |
| output ring wrap, small output ring, write-response delays, stream write error | `top_back_to_back_wrap`, `top_features_traffic` |
| random read latency and back-pressure | `top_random_latency_backpressure` |
| read and write errors at each stage, DECERR | `top_stage_read_errors`, `top_stage_write_errors`, `top_decerr_read`, `top_decerr_write` |
| lossless fault | `top_lossless_fault` |
| SECDED in coefficients, reconstruction and a decode destination, decode-back figures after two failed data bits | `top_ecc_coefficient_single`, `_double`, `top_ecc_reconstruction_single`, `_double`, `top_ecc_decode_destination`, `top_check_ecc_data_bits` |
| corner segments: all zero, full-scale checkerboard, budgets inside the header and first pass | `top_corner_all_zero`, `top_corner_checkerboard`, `top_corner_tiny_budget` |
| decode-only jobs: prefixes, corrupt headers, budget ladder, short complete streams | `top_decode_prefix`, `top_decode_corrupt_header`, `top_budget_ladder`, `top_decode_complete_short` |
| S1 buffers, decode length fields, flat and empty decodes | `top_features_decode` |
| jobs of alternating kind, decode-back stream error | `top_alternating_jobs`, `top_check_stream_error` |
| decode jobs whose four parts per pass differ widely in length (the detail in the blocks of one sub-stream, empty parts, budget cuts inside a long and a short part, an encode job with decode-back followed at once by a decode job, random read latency and back-pressure) | `top_skew_short` |
| design review R20 (an encode job reading a decode job's destination, queued after its record) | `top_decode_then_encode` |
| design review R30 (the first segment after reset splits every group set) | `test_encoder_groups_first`, `test_decoder_groups_first` |
| design review R31 | `top_lanes_cut_then_narrow`, `encoder_stale_tables`, `decoder_stale_tables`, `test_encoder_first_segment`, `test_decoder_first_segment` |
| design review R31, abort in mid-decode before narrow segments (one build each, the other in `make test-slow`) | `top_lanes_abort_check_then_narrow` (small), `top_lanes_abort_decode_then_narrow` (large) |
| design review R35 (an abort halfway through the first part of a full-width worst-case decode, then two such decodes) | `top_lanes_abort_worst_then_worst` |
| design review R32 and R33 | `top_lanes_phase_ends`, `encoder_phase_ends`, `decoder_phase_ends`, `test_dec_lane` (`tables_across_chunks`) |
| design review R34 | `encoder_rates_sparse`, `decoder_rates_sparse` |

`make test-slow` runs the cases marked slow in their files and those in `SLOW_CASES`:

- top level: the full sweep (`top_sweep_full_*`), the two sweeps of each build that repeat the other filter and level pair, the small build's `top_codec_*` and `top_codec_1024`, the wide cross-build decode, the small build's own runs of `top_interrupts`, `top_completion_ring_full`, `top_s1_buffers`, `top_small_output_ring`, `top_bresp_delays`, `top_stream_write_error`, `top_decode_length_fields`, `top_decode_flat_and_empty`, `top_abort_fetch`, `top_abort_mid_segment` and `top_read_errors`, `top_ecc_reconstruction_next`, `top_ecc_decode_double`, `top_rich_then_tight` and `top_reset_first_access` on both builds, the throughput runs (`top_throughput`, `top_throughput_small`, `top_throughput_periodic`, `top_alternating_throughput`), `top_worst_part`, `top_lanes_sparse_full_width`, `top_lanes_abort_decode_then_narrow` (small) and `top_lanes_abort_check_then_narrow` (large), and the decode runs with unequal parts (`top_skew_positions`, `top_skew_empty_parts`, `top_skew_budgets`, `top_skew_back_to_back`, `top_skew_random_latency` and `top_skew_full_width`)
- units: `test_assembler[large]`, `[large_buffer128]` and `[small_buffer256]`, `test_tree_writer[large]` and `test_transform_into_tree_writer`, the decoder front end's `prefixes`, `stream_errors`, `part_bounds`, `budget_passes`, `ring_wrap_and_read_error`, `budget_ladder`, `full_width`, `lane_feed_port` and `lane_feed_wide` on both builds, the decoder lane's full, full-width and rate runs, the encoder lane's own runs (lanes 0 to 3, the small buffers, all cases, full width), `test_fwd_keeps_up`, the refinement-heavy, dense and queue-full lane rate cases, `test_encoder_phase_ends_all` and `test_decoder_phase_ends_all`
- model: `test_lossless_full_width`, `test_bijection_full_width`, `test_truncated_sweep`, `test_cut_pass_lengths`, `test_prefix_decodes_parts_in_order`, `test_budget_and_prefix[128-4]`, `test_budget_at_stream_length[2048]` and `test_report_layout_matches_stream`

### Icarus runs

`make test-icarus` runs `test_top_icarus` of `dv/tests/top/test_top_sweep.py` on Icarus Verilog 13, one case per build and `ICARUS_ARGS` (`-n 2`) at a time.
Its cases carry the pytest marker `icarus` and are collected only with the option `--icarus`, which in turn leaves out every other case, so `make test`, `make test-slow` and CI never run them.
The runner (`dv/tests/icu_sim.py`, `simulator="icarus"`) compiles the file list of each build with the parameters of `BUILD_PARAMS`, which `make params-<build>` prints, and keeps the Icarus benches and results in folders of their own (`top_<build>_icarus`).

The cocotb test `top_icarus_codec` reuses the sweep flow of the same file on two narrow segments per build: texture at 32 by 32, 5/3, L = 4 and lossless, and edges at 32 by 64, 9/7, L = 2 and 1 bit per sample (16-bit samples on the large build, 12-bit on the small).
Each segment is encoded with decode-back, and the model's stream of it is then decoded as a decode-only job.
The scoreboard checks records, output-ring bytes and decoded samples against the model exactly as in the Verilator runs.

The bound checkers and the assertion gate are left out of the Icarus benches, because Icarus 13 parses neither `bind` nor concurrent assertions (`|->`, `|=>`, `##N`).
Icarus starts every variable and RAM word at X, where the Verilator runs start from a seeded random state, so `ICU_INIT_SEED` has no effect on these runs.
Reset must make every control output known, and the environment's reset check fails a run in which PREADY, ARVALID, AWVALID, WVALID, RREADY or BREADY is X or high from the second clock in reset.
An X in an address or data word that the testbench takes from a port fails the run as well.
Inside the design, an `if` on X takes its else branch and a `case` on X its default, as Verilog requires, so an X in control logic can be masked, and a run from X does not replace runs from random initial states.

## Measured results

Every figure below names the command that measured it and the design it was measured on.
Throughput and PSNR are measured on the segments of `dv/tests/cases/cases.py`.

| Target (requirements) | Measured | Command | Met |
|---|---|---|---|
| Large build sustains 1 sample per clock at 2 bits per sample, decode-back on, 100-cycle read latency | 1.278 samples per clock on texture and 64-column-periodic segments in turn (51,288 cycles per 32 by 2048 segment, 16-bit), with every encoder and decoder lane within the decisions per clock its parts allow, 2026-12-22 | `make test-slow` (`top_throughput`) | yes |
| Small build sustains 0.25 samples per clock under the same conditions | 0.600 samples per clock (54,571 cycles per 32 by 1024 segment), 2026-12-22 | `make test-slow` (`top_throughput_small`) | yes |
| 9/7 fixed point within 0.05 dB of double precision at 0.5, 1 and 2 bits per sample | largest difference 0.017 dB (16-bit, 32 by 2048, 2 bits per sample), 2026-12-21 | `make psnr` | yes |
| Tree-order scan within 0.3 dB of classic SPIHT at the same budgets | met at 32 by 2048 (largest loss 0.19 dB); missed at 32 by 128 (up to 1.35 dB), 2026-12-21 | `make psnr` | no |
| 5/3 bit-exact on every test segment | every lossless case of the model, unit and top-level tests decodes exactly, 2026-12-21 | `make test` | yes |
| 480 MHz at the slow corner, positive hold at both corners | met before placement by every unit and by both linked tops (+238.4 ps small, +268.0 ps large), 2026-12-22; after route by `icu_scheduler`, `icu_regs`, `icu_quality`, `icu_sample_pack`, `icu_job_queue`, `icu_assembler`, `icu_write_dma` and `icu_read_dma` (the last with its earlier 32-beat stream port), while `icu_coef_store` and `icu_tree_writer` pass global route but stop in detailed route for lack of memory after two attempts, and the reconstruction store and the largest units have no finished layout | `make synth`, `make pnr` | yes before placement |
| Area about 300,000 cells outside the macros (small) and 700,000 (large) | 646,408 (small) and 1,219,523 (large), 2026-12-22 | `make synth` | no |

Scan-order loss in dB (classic SPIHT minus tree order, same header and CRC, mean over the texture, gradient, edge, periodic and noise cases, 4 levels), with the part caused by the width codes and length fields in brackets, from `make psnr` (2026-12-21; the model is unchanged since):

| Segment | 0.5 bit/sample | 1 bit/sample | 2 bit/sample |
|---|---|---|---|
| 12-bit, 32 by 2048 | -0.00 (0.04) | 0.09 (0.03) | 0.02 (0.02) |
| 16-bit, 32 by 2048 | 0.19 (0.05) | -0.11 (0.03) | -0.41 (0.23) |
| 12-bit, 32 by 128 | 1.25 (0.88) | 0.80 (0.63) | 0.43 (0.16) |
| 16-bit, 32 by 128 | 1.35 (0.78) | 0.39 (0.52) | 0.49 (0.50) |

Unit rates, from the unit tests' own reports (`make test-slow`, the lanes' own runs); the lane figures were not measured again on this release:

| Unit | Measured |
|---|---|
| encoder lane | decisions per clock of pass time on texture coded to plane 0, lane 0: 0.977 to 0.990 at 16 columns, 0.997 to 0.9987 at 128, 0.9995 to 0.9999 at full width (L = 1 to 4, both builds); the prescan adds 4 clocks per block at L = 2 to 4 and 1 at L = 1 |
| decoder lane | decisions per clock in parts, texture at 2 bits per sample: 0.871 to 0.958 at 16 columns and 0.981 to 0.992 at 128 (L = 1 to 4, both builds), with a refill of 5 to 8 clocks per part, measured with the earlier flip-flop maps |
| decoder lane, lane cases at full width | refill of at most 8 clocks per part and no clock lost between decisions on the dense cases (every word of a chunk splitting in one plane: 8 at L = 4, 4 before the first decision and 4 after the last, 7 at L = 3; every group set splitting: 5 or 6), both builds; on the throughput segments 0.9988 to 0.9996 decisions per clock against limits of 0.9983 to 0.9993 (large) and 0.9979 to 0.9988 against 0.9975 to 0.9982 (small); on refinement-heavy segments (about one significant coefficient per quad, L = 2 and 4) 0.9997 (large) and 0.9994 (small) decisions per clock in parts with no clock lost between decisions, where the encoder lane codes them at 0.9999 and 0.9998, 2026-12-22 (`make test-slow`, `decoder_rates_dense`, `decoder_rates_throughput`, `decoder_rates_refine` and `encoder_rates_refine` of `test_lane_cases`) |
| forward transform | input samples per clock at full rate: large build 1.99 (L = 1) and 1.60 (L = 4) at 16 columns, 1.999 and 1.609 at 128, 2.000 and 1.714 at 2048, counted up to the last input beat (49,221 cycles per segment at L = 4 up to the last output beat, about 1.33 samples per clock); small build 0.998 to 1.000 at L = 1 and 0.81 to 0.86 at L = 4 |
| inverse transform | large build 1.039 to 1.575 at 16 columns, 1.516 to 1.838 at 128, 1.573 to 1.879 at 2048; small build 0.669 to 0.855 at 16 columns, 0.855 to 0.940 at 1024 (both filters alike) |
| read DMA | 0.987 sample groups per clock at 100-cycle latency |
| decoder front end | clocks in which a lane waits with no part offered, or with an empty buffer in mid-part, on the four segments of `top_throughput` and `top_throughput_small` at a 100-cycle read latency: none on either build through the read DMA's 64-beat stream port (`lane_feed_port`) or with room for 16 bursts (`lane_feed_wide`), 2026-12-22; with the earlier 32-beat port the large build's lanes 2 and 3 waited 41 and 382 clocks on periodic64 seed 3 |

Further top-level figures, from `make test-slow` (the date in each row):

| Case | Measured |
|---|---|
| alternating encode and decode-only jobs, large build, 32 by 2048, 2 bits per sample (`top_alternating_throughput`, 2026-12-21) | 83,411 cycles per pair of jobs (1.571 samples per clock) against the 131,072 that stages of 65,536 cycles allow when S3 and S4 serve both jobs |
| lane decisions counted in the throughput runs (2026-12-22) | each decoder lane's count equals the model's, and each encoder lane codes at least the model's decisions up to the cut and runs on until the stage ends; large build encoder lanes at 0.9998 to 0.9999 and decoder lanes at 0.9988 to 0.9996 decisions per clock against limits of 0.9970 to 0.9984 and 0.9983 to 0.9993, the closest decoder lane 0.0001 above its limit (`top_throughput`), small build encoder lane at 0.9996 to 0.9997 and decoder lane at 0.9979 to 0.9988 against 0.9975 to 0.9982 (`top_throughput_small`) |
| periodic segments only, large build (`top_throughput_periodic`, 2026-12-22) | 1.225 samples per clock (53,506 cycles per segment), decoder lanes at 0.9991 to 0.9996 against limits of 0.9986 to 0.9993 |
| worst-case parts, 32 by 2048 and 32 by 1024, every coefficient and set coded in the first pass (18,928 and 37,856 bits per part) (`top_worst_part`, 2026-12-21) | a decode of the stream and an encode of the segment with decode-back match the model on both builds |
| a decode job's uncorrectable reconstruction word | the first sample computed from a reconstruction word leaves the inverse transform at least 52 clocks (large) and 72 clocks (small) after the word's return, and the sample path stops 1 clock after an uncorrectable word (`make test`, `inv_word_to_sample_clocks` of `test_inv_dwt`); `top_ecc_decode_destination` checks every written byte against the model on both builds |

`make test-icarus` passes on both builds on this release (2026-12-22, Icarus Verilog 13.0): both encode jobs with decode-back and both decode-only jobs of each build match the model, and the reset check passes from X. The target took 1 min 36 s with the two builds side by side, and 6 min 41 s on the design before this release's last decoder, read DMA and forward transform changes on a machine at a load average of about 25 from other work.
On the RTL before the encoder search's chunk update took its signals as arguments, the target failed on both builds: every encode job wrote a stream of its header, a zero width code for each pass and the CRC (26 bytes for the lossless texture segment, where the model writes 1,399), and its decode-back reported `LOSSLESS_FAULT`, while the decode-only jobs matched the model.

### Synthesis

`make synth` (`syn/run.sh design <build>`) first synthesizes the top with its fifteen units as black boxes, which gives the parameters of every unit instance. Each unit variant is then synthesized alone by the OpenROAD flow on ASAP7, `ICU_SYN_JOBS` at a time (two by default), and timed by OpenSTA at the slow (WC) and fast (BC) corners at 480 MHz with `syn/constraint.sdc`. The unit netlists are linked under the top and timed as one design, because the whole top does not fit the machine's memory in one synthesis. Before placement the reset is not timed and high-fanout nets are buffered as placement would buffer them. ABC maps with the flow's area script: the speed script took 2 h 20 min on the small `icu_dec_front` alone and had not finished the large one after 2 h 21 min. `ICU_SYN_REUSE=1` keeps a unit netlist whose parameters, own sources (`syn/units.py sources`) and flow set-up are unchanged.

The lowest-set-bit function of `rtl/icu_first_set.vh`, read by `icu_enc_search` and `icu_dec_visit`, was rewritten after the runs below as a priority `if` chain in place of a `casez`, the same function of its argument; the synthesis and gate-level figures below are of the sources before that rewrite, and the release's own sources have not been synthesized. `syn/run.sh design small` ran to the end on 2026-12-22 (about 20 minutes, three units at a time), without reusing any netlist, on the sources of this release before that rewrite and on `syn/config.mk` before its layout set-up for the two RAM stores was added, which synthesis does not read. Every unit and the linked top meet 480 MHz with positive hold at both corners, and the run reports FAIL because the build misses its area budget. Against the design before this release's last changes, the decoder front end (the lane's summary merges and loads ahead of a part), the forward transform (resets of its engines' pass registers) and the read DMA (a stream port of 64 beats instead of 32) were changed, and every other unit gave the same figures as before.

| Unit (small build, this release) | Cells | Flip-flops | Macros | Macro bits | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|---|---|
| `icu_dec_front` (with the decoder lane) | 153,505 | 14,941 | 45 | 348,160 | 282.1 | 73.8 | 822.0 | 11.8 |
| `icu_enc_lane` | 128,755 | 15,606 | 48 | 393,216 | 316.9 | 24.0 | 910.2 | 24.0 |
| `icu_inv_dwt` | 98,074 | 18,563 | 82 | 614,720 | 736.9 | 73.8 | 1090.1 | 10.8 |
| `icu_fwd_dwt` | 98,000 | 14,395 | 51 | 393,216 | 852.8 | 75.3 | 1172.2 | 11.0 |
| `icu_write_dma` | 31,022 | 5,636 | 4 | 5,888 | 729.7 | 24.0 | 783.1 | 24.0 |
| `icu_tree_writer` | 27,478 | 4,839 | 46 | 286,720 | 474.5 | 73.8 | 823.7 | 10.9 |
| `icu_scheduler` | 26,711 | 3,279 | 0 | 0 | 565.9 | 86.7 | 806.1 | 43.2 |
| `icu_recon_store` | 25,662 | 1,058 | 260 | 2,129,920 | 811.5 | 24.0 | 1155.4 | 24.0 |
| `icu_read_dma` | 24,639 | 3,023 | 9 | 36,864 | 576.3 | 75.0 | 712.6 | 10.8 |
| `icu_assembler` | 11,614 | 977 | 0 | 0 | 171.3 | 85.6 | 510.4 | 43.2 |
| `icu_job_queue` | 9,267 | 1,842 | 0 | 0 | 198.6 | 56.6 | 525.9 | 36.7 |
| `icu_regs` | 3,536 | 479 | 0 | 0 | 525.8 | 71.0 | 682.0 | 43.4 |
| `icu_sample_pack` | 3,345 | 584 | 0 | 0 | 1038.0 | 104.0 | 1253.8 | 50.9 |
| `icu_coef_store` | 3,312 | 185 | 88 | 2,179,072 | 734.9 | 56.6 | 1093.3 | 36.7 |
| `icu_quality` | 2,094 | 183 | 0 | 0 | 785.0 | 85.6 | 808.7 | 43.2 |
| top-level glue | 27 | 0 | 0 | 0 | | | | |
| linked top | 647,041 | 85,590 | 633 | 6,387,776 | 238.4 | 73.8 | 819.3 | 10.8 |

`syn/run.sh design large` ran to the end on this release on 2026-12-22 (about 70 minutes, two units at a time, on a machine shared with simulations), without reusing any netlist and with the same set-up as the small build's run. Every unit and the linked top meet 480 MHz with positive hold at both corners, and the run reports FAIL for the area budget. The decoder front end's synthesis took 15 min 40 s, and its ABC step peaks at about 8.8 GB, so the kernel stopped it for lack of memory whenever layouts shared the machine. Its worst path runs from lane 0's `u_decide.refine_reg` into a pending clear of the sorting summary, `u_visit.u_summary.g_kind[1].u_kind` (logic depth 46, +438.4 ps). The decoder front end, the forward transform and the read DMA changed as in the small build, and every other unit gave the same figures as before.

| Unit (large build, this release) | Cells | Flip-flops | Macros | Macro bits | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|---|---|
| `icu_dec_front` (with four decoder lanes) | 480,605 | 45,153 | 116 | 868,352 | 438.4 | 73.8 | 797.9 | 11.6 |
| `icu_fwd_dwt` | 119,472 | 17,158 | 96 | 786,432 | 846.2 | 76.0 | 1165.9 | 11.5 |
| `icu_inv_dwt` | 106,736 | 19,000 | 161 | 1,298,432 | 690.0 | 68.1 | 1068.5 | 10.8 |
| `icu_enc_lane`, lane 0 | 71,520 | 8,834 | 24 | 196,608 | 268.0 | 24.0 | 909.5 | 11.6 |
| `icu_enc_lane`, lane 1 | 70,696 | 8,834 | 24 | 196,608 | 316.4 | 24.0 | 948.1 | 11.6 |
| `icu_enc_lane`, lane 2 | 72,239 | 8,834 | 24 | 196,608 | 239.2 | 24.0 | 870.8 | 11.6 |
| `icu_enc_lane`, lane 3 | 72,254 | 8,834 | 24 | 196,608 | 295.4 | 24.0 | 918.8 | 11.6 |
| `icu_recon_store` | 66,218 | 3,738 | 528 | 4,259,840 | 664.9 | 24.0 | 1119.7 | 24.0 |
| `icu_tree_writer` | 32,744 | 5,597 | 68 | 671,744 | 473.8 | 73.8 | 823.7 | 12.6 |
| `icu_write_dma` | 31,022 | 5,636 | 4 | 5,888 | 729.7 | 24.0 | 783.1 | 24.0 |
| `icu_scheduler` | 26,794 | 3,282 | 0 | 0 | 616.0 | 86.7 | 806.1 | 43.2 |
| `icu_read_dma` | 24,712 | 3,101 | 9 | 36,864 | 617.9 | 75.0 | 728.9 | 10.8 |
| `icu_assembler` | 12,555 | 1,018 | 0 | 0 | 86.0 | 85.6 | 466.3 | 43.2 |
| `icu_coef_store` | 9,670 | 857 | 176 | 4,358,144 | 692.9 | 56.6 | 1073.5 | 36.7 |
| `icu_job_queue` | 9,064 | 1,842 | 0 | 0 | 187.4 | 56.6 | 520.0 | 36.7 |
| `icu_quality` | 7,100 | 323 | 0 | 0 | 698.6 | 87.2 | 766.1 | 43.2 |
| `icu_sample_pack` | 3,788 | 583 | 0 | 0 | 976.9 | 104.0 | 1226.3 | 50.9 |
| `icu_regs` | 3,561 | 479 | 0 | 0 | 520.7 | 85.6 | 680.5 | 43.4 |
| linked top | 1,220,777 | 143,103 | 1,254 | 13,072,128 | 268.0 | 73.8 | 819.3 | 10.8 |

Below 200 ps of setup slack at the slow corner are `icu_assembler` (+171.3 ps small, +86.0 ps large) and `icu_job_queue` (+198.6 ps small, +187.4 ps large). Each worst path is a port budget of the SDC, from an input to an output through the unit's handshake logic: `lane_part_bits` to `lane_part_ready` in the assembler (logic depth 18 small, 21 large) and `cq_size` to `ret_ready` in the job queue (depth 21 small, 22 large). Both units were laid out on the small build and met 480 MHz after route (section Layout). Every other unit keeps more than 200 ps.

The small build has 646,408 logic cells outside the RAM macros against its budget of 300,000, and the large build 1,219,523 against 700,000. The decoder front end keeps more than 200 ps on both builds: +282.1 ps on the small build, where its worst path runs from the `cfg_complete` port into the header check's limit bits (a port budget, which this release's lane changes do not touch) and its worst register path has +340.7 ps (the decision stage's level count into the sorting summary's queue), and +438.4 ps on the large build. The worst path of the small linked top runs from the scheduler into the header check's limit bits of the decoder front end (logic depth 53, +238.4 ps), and that of the large linked top in lane 0 of the encoder from `u_control.phase` into `u_control.position` (depth 57, +268.0 ps).

The SDC's minimum input delay of 74 ps is the earliest arrival at a RAM macro pin from another unit in the linked tops: the sample packer into the write DMA's buffer, 74.6 ps (small) and 74.9 ps (large) at BC and 155.9 and 156.3 ps at WC, before placement and with ideal clocks (`syn/run.sh arrival <build>`, 2026-12-21). With it every unit's hold is positive, the lowest at +24.0 ps.

The encoder lane was also built with its search maps as a two-level summary in RAM, as the architecture's section Coding describes, and passed its unit, lane, top-level and formal runs. In per-unit synthesis of the small build (`syn/run.sh synth icu_enc_lane small`, 2026-12-21) it gave 91,569 cells, 7,877 flip-flops and 50 macros (405,504 bits) with WC setup -267.8 ps (total -88,761.5 ps) at a logic depth of 65, from a register of the decision stage through the state search's choice of lines to its second-level bits, after a first attempt at 84,657 cells and -1,255.9 ps. It also coded texture at 16 columns and L = 3 at 0.975 decisions per clock on the large build, against 0.977 with the flip-flop maps. The lane therefore keeps its flip-flop maps in this release.

`syn/run.sh breakdown <unit> <build>` gives a unit's generic cells per submodule from a separate Yosys run that keeps the hierarchy, with the parameters of the unit's first instance. Its counts are taken before ABC, so only the shares compare with the mapped cells above. It ran on the five largest units of each build on 2026-12-21 and 2026-12-22, before this release's last changes to the decoder lane (which added 1,169 cells to the small build's decoder front end and 6,240 to the large build's) and to the forward transform (116 cells more on the small build, 573 fewer on the large), and on sources identical to this release for the others.

| Unit | Build | Generic cells | Where they go (share of the unit's generic cells) |
|---|---|---|---|
| `icu_dec_front` | small | 138,007 | `icu_dec_visit` 79.6% (10,961 of the unit's 14,927 flip-flops), the rest of the lane 9.2%, `icu_hdr_check` 3.9% |
| `icu_enc_lane` | small | 85,411 | the two `icu_enc_search` 77.1% (12,624 of 15,824 flip-flops), `icu_enc_records` 6.5%, `icu_enc_emit` 5.7% |
| `icu_inv_dwt` | small | 94,313 | the two `icu_inv_engine` 70.9% (`icu_inv_col` 49.6%, `icu_inv_row` 19.3%), the four `icu_inv_fetch` 18.0% |
| `icu_fwd_dwt` | small | 71,670 | the two `icu_fwd_engine` 99.8% (`icu_fwd_col` 69.7%, `icu_fwd_row` 24.1%) |
| `icu_write_dma` | small | 14,634 | `icu_write_ring` 73.8%, of which its `icu_fifo` 56.4% (4,117 of 5,636 flip-flops) |
| `icu_dec_front` | large | 448,025 | the four `icu_dec_lane` 96.5%, of which `icu_dec_visit` 85.8% (34,480 of 45,162 flip-flops) |
| `icu_inv_dwt` | large | 106,402 | the two `icu_inv_engine` 73.4% (`icu_inv_col` 52.1%, `icu_inv_row` 19.4%), the four `icu_inv_fetch` 14.9% |
| `icu_fwd_dwt` | large | 86,115 | the two `icu_fwd_engine` 99.7% (`icu_fwd_col` 69.2%, `icu_fwd_row` 22.8%) |
| `icu_enc_lane` | large, lane 0 | 53,777 | the two `icu_enc_search` 67.9% (6,324 of 9,102 flip-flops), `icu_enc_records` 10.4% |
| `icu_recon_store` | large | 40,515 | the 24 `icu_ram_1r1w` wrappers 63.8% (their read muxes, 40 flip-flops), its own logic 26.0% (3,698 flip-flops) |

The decoder's visit, the encoder's searches and the column engines of both transforms hold most of the logic of both builds, and the write DMA's FIFO is held in flip-flops. No unit was redesigned for area in this release.

### Gate-level checks

`make gate` simulates the small build's synthesized top, the unit netlists of `syn/run.sh design small` linked under the top (`$ICU_BUILD_DIR/syn/netlists/small/linked`, or another folder in `GATE_NETLIST`). The cells are the platform's models `*RVT*.v` and `empty.v`, read where they lie in `$FLOW_HOME/platforms/asap7/verilog/stdcell`. The platform's own RAM models in `verilog/` OR each written word into the old one and give the register files a one-port interface, so the RAM macros are simulated by the RTL's own RAM models, `rtl/icu_ram_sp.v` and `rtl/icu_ram_1r1w.v`. `dv/gate/run.py` writes a shell for each macro name that the netlist instantiates into the build folder. Each check prints PASS or FAIL, and a missing tool, netlist or cell model, a crash or a watchdog stop fails it, so that `make gate` fails.

| Check | Simulator | What is checked |
|---|---|---|
| forward transform (`dv/gate/icu_gate_fwd_tb.v`) | Icarus, every flip-flop and RAM word X at the start | the forward transform's unit netlist alone: after 16 cycles of reset, 400 idle cycles with the configuration X, then one 9/7 segment of 32 by 16 samples at three levels offered in every cycle; `out_valid`, `in_ready` and `done` are known in every cycle, no beat leaves before the start, and the segment gives 512 coefficients with no X in a beat's fields and `done`. The coefficients themselves are left to the top-level test |
| reset check (`dv/gate/icu_gate_reset_tb.v`) | Icarus, every flip-flop and RAM word X at the start | after 16 cycles of reset, in every cycle of 400 idle cycles, a read of `ID`, a write and read-back of `INT_ENABLE`, a read of an unmapped offset and 200 idle cycles, the AXI valid and ready outputs, `PREADY`, `PSLVERR` and `irq` are known; it also fails when no control output was X in reset, because the run then did not start from X |
| top-level test (`dv/gate/test_gate.py`) | Icarus from X, with a watchdog of 20,000 cycles (`GATE_ARGS`); `GATE_SIMULATOR=verilator` runs it in Verilator from a random initial state, each unit verilated as its own hierarchical block | one 32 by 16 texture segment, 9/7 at three levels, cut at a budget of 200 bytes with decode-back; the record, the stream in the output ring and the decode-back error against the model |

The checks ran on two linked netlists of the small build, each copied out of its build folder so that later runs could not change it. The netlist called this release's is that of `syn/run.sh design small` on this release's sources before the lowest-set-bit rewrite (2026-12-22, section Synthesis). The earlier netlist takes the unit netlists of `syn/run.sh design small` on the sources before this release's last decoder and read DMA changes, with the forward transform's netlist from `syn/run.sh synth icu_fwd_dwt small` after the forward engine's resets, linked under the same black-boxed top by `syn/units.py link`.

| Check | Netlist | Result | Run time, memory | Command, date |
|---|---|---|---|---|
| forward transform | this release | PASS: handshakes known in each of the 1,298 cycles after reset, 512 beats, `done` 300 cycles after the last sample | 54 s, 1.0 GB | `dv/gate/run.py --checks fwd,reset,test --simulator icarus`, 2026-12-22 |
| reset check | this release | PASS: every control output known in each of the 612 cycles after reset, from reset cycle 2 of 16 on, `ID` read back, `INT_ENABLE` written and read back, PSLVERR on the unmapped offset | 197 s | same run |
| top-level test, Icarus from X | earlier | FAIL: the cycle watchdog stopped the run after 20,000 cycles (41.6 µs), before the encode job's record was written, where the RTL finishes the job in about 4,130 cycles. No AXI or APB handshake signal the testbench reads was X. Where the job stops has not been traced | 56 min, 6.9 GB | `dv/gate/run.py --checks test --simulator icarus --watchdog 20000`, 2026-12-22 |
| top-level test, Icarus from X | this release | FAIL as on the earlier netlist: the cycle watchdog stopped the run after 20,000 cycles with no record written and no handshake signal X | 55 min, 6.9 GB for the three checks | same run as the forward transform check |
| forward transform, netlist before the forward engine's resets | earlier, with the old forward transform | FAIL as expected: `out_valid` X from cycle 34 after reset, with every input idle | 25 s | `dv/gate/run.py --checks fwd`, 2026-12-22 |
| forward transform, repeated | a later netlist of `syn/run.sh design small` on the sources with the forward engine's flush fix (before the lowest-set-bit rewrite), 2026-12-22, not kept | FAIL: `in_ready` X in cycle 483 after reset, after 80 of the 512 samples had been taken and before any beat left. The register that turns X first has not been found | 29 s | `dv/gate/run.py --checks fwd,reset,test --simulator icarus --watchdog 20000`, 2026-12-22 |
| reset check, repeated | same netlist | PASS: control outputs known from reset cycle 2 of 16 and in each of the 612 cycles after reset | 233 s | same run |
| top-level test, repeated | same netlist | FAIL: the cycle watchdog stopped the run after 20,000 cycles | 2,944 s, 6.9 GB for the three checks | same run |
| top-level test, Verilator | | not run on these netlists. On the netlist of 2026-12-21, Verilator held 6.3 GB on the flat netlist without getting through verilation and was stopped by the kernel for lack of memory, and in hierarchical mode the encoder lane's block reached 4.7 GB before it was stopped by hand | | `dv/gate/run.py --checks test`, 2026-12-21 |

Memory is the peak resident size of the Icarus compiler and of `vvp`. The runs shared the machine with layout, synthesis and CI runs. Icarus ran the top-level netlist at about 6 cycles per second.

Before the change, the forward transform's `out_valid` (`coef_valid` in `icu_top`) turned X in cycle 43 of the top-level test from X, before any descriptor was queued, and the test stopped at cycle 80 on an AXI handshake signal that was X. The forward transform's netlist alone shows the same with every input idle (table above). The X came from the level count of `icu_fwd_engine` (`levels_reg`), which was loaded only at a segment start and gates the pass choice, so the engine took up a level-1 pass from X and `unit_busy_reg` turned X. This was a register left unreset whose value reaches control, not pessimism of the cell models, and from a random initial state the RTL could take up a pass before any segment. The level count is now reset to zero.

With the level count's flip-flops given a reset by hand in that netlist, a segment through it turned `in_ready` X through the beat counter of the pass (`unit_beat_reg`), which the RTL loads at every pass choice before it is read. Its bit 0 is mapped as an OA21 fed by the counter's own output and by an inverter of it, so the cell models give X even when both data inputs of that multiplexer are equal. That is pessimism of the cell models, but the counter is control state, so it is reset with the pass's level and first-row flags, together with the other registers of the engine's front.

### Layout

`make pnr` runs the stock OpenROAD flow through detailed route on ASAP7 at 480 MHz from `syn/config.mk` and `syn/constraint.sdc`, with the RAM macros placed. It lays out each unit of `PNR_UNITS` whole, with the small build's parameters, and each module of `PNR_REDUCED` with the parameters of `PNR_PARAMS_<module>` in place of the build's own (`syn/run.sh pnr <module> small NAME=VALUE...`, results under the variant `small_reduced`). `syn/report.py --layout` then reads the flow's reports and fails on a missing report, an unparsed line or a flow that stopped early. `ICU_PNR_STOP=grt` ends a layout after global route, and `ICU_PNR_RESUME=1` carries a layout on from the stages it has already built, so that detailed routes, which need the most memory, can run one at a time. The SDC gives every data input a maximum delay of 30% of the cycle and a minimum of 74 ps, and every output a maximum of 30% of the cycle and a minimum of 0 ps.

Cells are counted after synthesis. Slack is worst and total negative in ps after route. Run time is the whole flow, synthesis included, on a machine shared with other builds, three threads per run.

| Unit (small build) | Cells | Area (µm²) | Utilization | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted | Run time | Sources | Command, date |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `icu_read_dma` | 23,883 | 5139.0 | 44% | 370.7 / 0 | 64.8 / 0 | 623.8 / 0 | 2.9 / 0 | 0 | 0 | 2 h 18 min | 791e48c | `syn/run.sh pnr icu_read_dma small`, 2026-12-21 |
| `icu_scheduler` | 26,711 | 3663.0 | 45% | 271.4 / 0 | 45.9 / 0 | 721.9 / 0 | 38.3 / 0 | 0 | 0 | 1 h 07 min, then 52 min for the resumed detailed route | 791e48c | `syn/run.sh pnr icu_scheduler small`, 2026-12-22 |
| `icu_regs` | 3,536 | 517.0 | 43% | 376.4 / 0 | 6.5 / 0 | 612.9 / 0 | 37.1 / 0 | 0 | 0 | 9 min | 791e48c | `syn/run.sh pnr icu_regs small`, 2026-12-22 |
| `icu_quality` | 2,094 | 279.0 | 44% | 674.0 / 0 | 15.3 / 0 | 779.8 / 0 | 49.0 / 0 | 0 | 0 | 3 min | 791e48c | `syn/run.sh pnr icu_quality small`, 2026-12-22 |
| `icu_sample_pack` | 3,345 | 496.0 | 42% | 655.2 / 0 | 15.3 / 0 | 1047.9 / 0 | 41.6 / 0 | 0 | 0 | 10 min | 791e48c | `syn/run.sh pnr icu_sample_pack small`, 2026-12-22 |
| `icu_job_queue` | 9,267 | 1581.0 | 46% | 189.4 / 0 | 21.9 / 0 | 541.6 / 0 | 25.1 / 0 | 0 | 0 | 1 h 22 min on 2 cores, 3.8 GB peak | b6ef105 | `syn/run.sh pnr icu_job_queue small`, 2026-12-22 |
| `icu_assembler` | 11,614 | 1510.0 | 42% | 89.7 / 0 | 24.0 / 0 | 494.2 / 0 | 33.6 / 0 | 0 | 0 | 1 h 34 min on 2 cores, 4.1 GB peak | b6ef105 | `syn/run.sh pnr icu_assembler small`, 2026-12-22 |
| `icu_write_dma` | 31,022 | 5662.0 | 48% | 400.6 / 0 | 61.7 / 0 | 648.0 / 0 | 13.1 / 0 | 0 | 0 | resumed from the first run's placement, then 1 h 14 min for the detailed route resumed from global route, 12.4 GB peak | 791e48c | `syn/run.sh pnr icu_write_dma small`, 2026-12-22 |
| `icu_coef_store`, stopped in detailed route | 3,312 | 94263.0 | 71% | 1.2 / 0 after global route | not reported | not reported | 4.1 / 0 after global route | not routed | not routed | 9 min to global route, then two detailed routes stopped after 24 and 32 min | b6ef105 | `syn/run.sh pnr icu_coef_store small`, 2026-12-22 |
| `icu_recon_store`, not run | 25,662 | | | | | | | | | | b6ef105 | `syn/run.sh pnr icu_recon_store small` |

The sources of the units in the rows with 791e48c and b6ef105 are those of this release (`git log` over the files that `syn/units.py sources` lists), apart from `icu_read_dma`, whose stream port then held 32 beats. Its 64-beat port adds 756 cells and 7,872 macro bits and gives +576.3 ps before placement against +569.5 ps (section Synthesis), and the unit was not laid out again. Both port paths that keep less than 200 ps before placement also meet 480 MHz after route: `cq_size` to `ret_ready` in the job queue (logic depth 19) and `lane_part_bits` to `lane_part_ready` in the assembler (logic depth 19). The assembler gave the same figures as its layout on the sources before the RTL read-through.

The two RAM stores are almost all macros, and most of their inputs drive macro pins through a few gates, with only the SDC's minimum input delay of 74 ps before them. Every picosecond by which the clock reaches a macro later than the clock port must then be made up by hold buffers on those paths, which slow the same paths at WC. The first attempt at `icu_coef_store` (`syn/run.sh pnr icu_coef_store small`, sources 791e48c, 2026-12-21, 16 min) stopped at clock tree synthesis, with its clock at the macros 2.5 ns (BC) to 2.9 ns (WC) after the port, hold at -2,122.6 ps after 1,957 hold buffers, and five of them left unplaced (DPL-0036). A repeat of its placement and clock tree without timing repair (2026-12-22) showed the causes. The macro placer spread the 88 macros over the whole die of 486 µm square. Each macro clock pin is a load of 25 fF (0.025 pF in the macros' Liberty files), and the clock tree synthesis, left to its defaults, put four macros on each leaf buffer within clusters of up to 333 µm, so a leaf net carried up to 167 fF and took up to 1.1 ns at BC. The clock port sat at the far side of the die, 0.95 ns from the root buffer's output through a long wire. The flip-flops of the same tree were reached after 1.1 ns.

Both stores now place their macros with `syn/macro_rows.tcl` (`MACRO_PLACEMENT_TCL` in `syn/config.mk`). The macros stand in rows of one type each, and the rows on both sides of a clock channel are turned so that their clock pins, at one corner of each macro, lie along it. Neighbours in a row are mirrored so that their pins share one pin channel, and the clock port enters at the left end of the middle channel. A `fakeram_512x8` is narrower (4.18 µm) than the 5.4 µm pitch of the power grid's M5 stripes, so it is placed across a stripe pair, because otherwise its power pins can miss the grid. The clock tree synthesis drives at most two macro clock pins from one leaf buffer within 15 µm (`CTS_ARGS`). The coefficient store's die shrinks from 486 µm square to 304 by 446 µm. Its clock tree reaches the flip-flops and macros 0.23 to 0.34 ns after the port at BC and 0.33 to 0.46 ns at WC, against 1.1 to 2.6 ns and 1.4 to 3.0 ns in the repeat of the first attempt (placement parasitics). The hold repair after clock tree synthesis found 1,276 failing endpoints, the repairs after clock tree synthesis and global route inserted 2,153 hold buffers, and after global route setup at WC was +1.2 ps with no hold violation left, on the address paths into the coefficient macros.

The second attempt at the coefficient store (`syn/run.sh pnr icu_coef_store small`, sources b6ef105, whose unit sources are those of 791e48c, 2026-12-22) ran through global route in 9 min. Its detailed route was stopped by the kernel for lack of memory after 24 min, at 7.3 GB in the first iteration with 1,190 violations open. Started again from the run's own global route with the same flow set-up, it was stopped from outside the flow after 32 min, at 9.3 GB and 80% of its first iteration with 1,618 violations open, and no later layout run could be started on the shared machine. Its best figures are therefore those of the flow's global-route report in the table above: setup +1.2 ps at WC (from `wr_buf` through 28 hold buffers into a coefficient macro), worst hold +4.1 ps at BC, no negative slack at either corner. Setup at BC and hold at WC are not in that report. The hold and setup margins after global route are this small because the hold buffers that bring the port paths past the macros' clock latency at BC run about 2.5 times slower at WC.

`icu_recon_store` (25,662 cells, 260 `fakeregfile_128x64` macros with two clock pins each) has the same set-up in eight rows around four channels on a die of 448 by 332 µm. Its macro rows, power grid and clock port placement were checked on a floorplan (no overlap, every macro on the grid). Its layout run (`syn/run.sh pnr icu_recon_store small`) waited for memory on the shared machine and was not started before layout runs were stopped, so it has no placement, clock tree or route, and its hold repair is untried.

`icu_tree_writer` (27,478 cells, 4,839 flip-flops, 46 macros) has no finished layout after its second attempt (`syn/run.sh pnr icu_tree_writer small`, sources 791e48c, 2026-12-22). The first attempt stopped at its power grid after 1 min. The platform's macro grid joins a macro's horizontal M4 supply rails to the core's vertical M5 stripe pairs only where they cross the macro, and those pairs repeat every 5.4 µm. A `fakeram_512x8` is 4.18 µm wide, and the macro placer had put one of the two pairing RAMs of `u_maxplane` (x from 122.1 to 126.3 µm) between the pairs at 121.2 and 126.6 µm, so its grid received no shapes (PDN-0232) and the flow stopped (PDN-0233). The other 21 `fakeram_512x8` of the unit were reached only because of where they landed. For this unit `syn/pdn_asap7.tcl` adds two M5 stripe pairs of its own over every `fakeram_512x8`, joined to the macro's M4 rails and to the core's M6 stripes, to the platform's grid. On the same floorplan all 22 then had both supplies connected.

The second attempt passed the power grid, placement and clock tree synthesis, where the hold repair fixed 686 endpoints with 1,186 buffers. Global route resized 4 cells for 117 setup endpoints and added 280 hold buffers for 52 endpoints, most of them pins of the child-table macros of `u_maxplane`. With global-route parasitics (OpenSTA on the run's `5_1_grt.odb`) setup is +10.6 ps at WC, on the input `in_level` into a hold register of the pair assembly, and hold is -0.3 ps at BC, from the read address register of `u_maxplane` into a child-table macro's read enable. WC hold and BC setup are positive. The detailed route was stopped by the kernel for lack of memory at 12.7 GB, at 80% of its first iteration with 3,266 violations and 1 h 00 min into the flow (4 threads, with two other detailed routes on the machine). A resume of the detailed route from the run's global route was not run on this release.

`icu_write_dma` (31,022 cells, 5,636 flip-flops, 4 macros) passed layout at its second attempt (`syn/run.sh pnr icu_write_dma small`, sources 791e48c, 2026-12-22). Its first run stopped at clock tree synthesis after 22 min (0.9 GB peak). The clock reaches its registers and macros about 250 ps after the clock port at BC (257 ps at the clock pin of a row-buffer macro), while the SDC lets an input change 74 ps after the clock edge. So 5,291 endpoints failed hold, the worst at -272.5 ps: 5,135 paths from input ports into registers, 149 from input ports into the write pins of the row buffer's macros, and 7 from registers into macros. The repair stopped at its limit of buffers (20% of the instances, RSZ-0060) after 6,482 buffers with -144.1 ps left. For this unit and the tree writer, `syn/hold_buffers.tcl` raises that limit to 50%. Clock tree synthesis of the same placement then fixed every hold path with 9,865 buffers (+14.6% cell area), and global route added 20 more for 10 endpoints. With global-route parasitics every check is positive: setup +363.9 ps at WC and +635.4 ps at BC, hold +62.4 ps at WC and +0.4 ps at BC (write pointer of the row buffer into a macro address pin). The flow was resumed from the first run's placement with the new set-up, and its detailed route was stopped by the kernel for lack of memory at 12.5 GB, in its second iteration at 60% with 4,154 violations, 53 min after the resume (4 threads, 8,152 violations after the first iteration). That detailed route was resumed from the run's own global route with the same flow set-up and finished in 1 h 14 min at a peak of 12.4 GB, with 8,152, 955, 559, 33 and 0 violations after its iterations. After route every check is positive (table above): the worst setup path runs from the input `strm_rollback` into the row buffer's `u_rows.addr_reg` (logic depth 30, +400.6 ps), and the worst path between registers has +803.1 ps.

The write DMA's hold buffers are the cost of timing a unit alone. The SDC's minimum input delay is measured from the ideal clock edge, while every capturing register and macro sees the propagated clock, about 250 ps later. In the top the driving register in the neighbouring unit sees nearly the same clock delay, and most of these buffers would not be needed. Referring the input delays to the clock tree's latency would need a change of the SDC, which would change the conditions of every unit, and it is not made in this release.

Two runs were stopped from outside the flow on the shared machine. The detailed route of `icu_scheduler` was stopped by the kernel when the machine ran out of memory (6.4 GB peak, 2026-12-21, sources 791e48c), and was started again from the run's own global route with the same flow set-up (table above). The detailed route of `icu_inv_col` was stopped twice, so it has no figures after route. On sources 791e48c it was stopped in its second iteration with 1,217 violations left, after 71 min of its flow, to free its 10.7 GB for the decoder front end's synthesis. On sources b6ef105 (`syn/run.sh pnr icu_inv_col small NODE_BITS=27 FIRST_LEVEL=1 CONTEXTS=1 CONTEXT_BITS=1 KIND_BITS=11 BYPASS=0`, 2026-12-22, 4 cores) it was killed (SIGKILL) while the shared machine was out of memory, 49 min into the detailed route, in its first iteration with 3,227 violations left, at a peak of 11.5 GB and after 1 h 55 min of its flow. Both times its clock tree synthesis repaired hold with 2,648 buffers at 494 endpoints, from -374.4 ps before repair, on the registers that take the engine's inputs (`low_reg`, `high_reg`, `control_reg`): the SDC gives those inputs a minimum delay of 74 ps from the ideal clock, while the clock reaches the registers through the tree. The detailed route was then resumed from the run's own global route with the same flow set-up, and was stopped from outside the flow (SIGTERM) after 12 min, in its 0th iteration with 1,577 violations at 60%, at a peak of 9.5 GB.

The decoder front end, the encoder lane and both transforms are past 40,000 cells, so each is laid out as one of its sub-blocks or at fewer columns. The cell counts in brackets are after synthesis on sources b6ef105: the whole units from `syn/run.sh design small` (section Synthesis), the reduced ones from `syn/run.sh synth <module> small NAME=VALUE...` or, for `icu_inv_col`, the synthesis step of its layout run (2026-12-22). A sub-block alone sees its neighbours only through the SDC's port budgets, so a path that crosses its boundary is timed against 30% of the cycle at each end instead of its real neighbour. The last column gives each unit's worst path at full size before placement, from `syn/run.sh design small`; every one that a reduced run shortens or leaves out keeps more than 200 ps of setup slack there (table in section Synthesis).

| Unit (small build cells) | Laid out (cells) | Parameters | Paths at full logic depth | Paths shortened or left out | Worst path of the whole unit |
|---|---|---|---|---|---|
| `icu_inv_dwt` (98,074) | the column engine of the level-1 engine, `icu_inv_col` (22,572) | `NODE_BITS=27 FIRST_LEVEL=1 CONTEXTS=1 CONTEXT_BITS=1 KIND_BITS=11 BYPASS=0` | every path inside the column engine at the instance's own parameters: line buffers and the vertical lifting with its pipelined multiplies | The coefficient fetch, the row engine, the shared engine of levels 2 to 4, saturation and the tree address stage are not laid out. Paths from the issue logic and into the row engine end at the ports. | `yr_quad` into the write data of a coefficient fetch RAM (logic depth 18, +736.9 ps), and among register paths `width_reg` to `reserved_reg` (depth 33, +910.1 ps), both left out |
| `icu_enc_lane` (128,755) | the whole lane at 128 columns (33,260) | `MAX_COLUMNS=128` | control, word decode, prescan, records, entry visit, emit and lane buffer | Each of the two searches holds 256 words per map instead of 2,048, so it picks among 4 chunks of 64 words (one per sub-stream) instead of 32, and the search for the next chunk within a sub-stream (8 chunks) drops out. The map write and read decode is 8 times narrower. | `u_control.sort` to `u_control.position` (depth 49, +316.9 ps), shortened: at 128 columns the worst register path runs from `u_control.phase` to `u_control.position` (depth 39, +815.9 ps) |
| `icu_fwd_dwt` (97,884) | the column engine of the level-1 engine, `icu_fwd_col` (34,103) | `FIRST_LEVEL=1 LAST_LEVEL=1 NODE_BITS=25 COEF_BITS=18` | every path inside the column engine at the instance's own parameters: word issue, line-buffer forwarding, and the vertical lifting and scaling with their pipelined multiplies | The row engine, the pack stage, the shared engine of levels 2 to 4, the input hold and the output register are not laid out. Paths from the row engine and into the pack stage end at the ports. | the level-1 pack stage's entry FIFO count to `in_ready` (depth 16, +831.4 ps), and among register paths the shared engine's pack stage into an output FIFO count (depth 25, +1,179.3 ps), both left out |
| `icu_dec_front` (152,336) | the sorting summary of the decoder lane, `icu_dec_summary_kind` as instance `u_visit.u_summary.g_kind[1].u_kind` (32,675) | `CHUNKS=32 CHUNK_BITS=5 ROW_BITS=64 GROUPS=3 INIT=0 CLEARS=1 DEPTH=12 SPARE=10 AHEAD=2`, the instance's own parameters in the small build | every path inside the sorting summary: its 12 pending-set entries and their merge, the held and the two read-ahead words, the read and write-back of its 1R1W RAM and its second-level bits | The decision stage, the visit and its search, the summary's update select and the other four summaries are not laid out, nor are the header check, bit reader, fetch and update stages. Paths from the search and from the decisions start at the ports. | lane 0's `u_decide.test_reg` into a pending-set entry of this summary (depth 44, +415.3 ps), shortened: it starts at the summary's ports, where the worst path into the entries, from `load_chunk`, has depth 34 (+332.6 ps against the input budget) |

The figures of the last column are of sources b6ef105. On this release the forward transform keeps +852.8 ps (small build), and the decoder front end +282.1 ps, where its worst path runs from the `cfg_complete` port into the header check, which no reduced run lays out, and its worst register path, from the decision stage's level count into the sorting summary's queue, keeps +340.7 ps (section Synthesis). The reduced runs were not repeated on this release's decoder lane.

Only the whole decoder lane, `icu_dec_lane`, holds the front end's worst path at full logic depth, because the path runs from the decision stage through the visit into a summary. Each of its five summaries keeps its 64-bit words and its queue of pending sets at any table size of 64 words or more, so the lane stays far past 30,000 cells at any column count. At 32 columns, the smallest table with 64-bit words (64 words in one chunk), the lane has 87,552 cells and keeps a path of the same kind, from `u_decide.levels_reg` into a pending-set entry of the sorting summary (depth 43, +493.5 ps; `syn/run.sh synth icu_dec_lane small MAX_COLUMNS=32`, sources b6ef105, 2026-12-22), while the sorting summary alone has 32,675 cells at the small build's 32 chunks. On sources 791e48c, before the summary read-ahead was added, the visit alone had 57,334 cells at 256 words and the front end at `MAX_COLUMNS=128` had 91,816. The sorting summary is therefore laid out at its full size, as the sub-block in which the worst path ends. The whole top is not laid out, because it does not fit these machines: about 60,000 cells take 18 GB in layout, and a machine has 24 GB.

### Formal proofs

`make formal` runs 30 SymbiYosys tasks: 22 proofs by k-induction, none bounded, and 8 cover tasks that show that the states the proofs rely on are reached. It proves the tree address map a bijection at three small sizes and at both builds' full sizes (one task per level count), the saturation of the `icu_regs` counters with every input free on both builds, the state-table rules of the encoder's word decode and entry visit and of the decoder's decision stage, the table coherence of both lanes (the encoder's on the whole lane, the decoder's on its fetch unit at both builds' table sizes), the rule that a child word leaves `IDLE` only after its parent's split, and the decoder's summary map. `make formal FORMAL_ARGS="--jobs 2"` used 650 s of processor time on six cores of a loaded machine on 2026-12-21 and prints each proof's share; the largest are the encoder's table cover (187 s) and coherence proof (121 s) and the eight full-size tree-map tasks (179 s together). `dv/formal/README.md` lists each proof with its engine and depth.

### Mutants

`make mutants` runs the rows of `dv/mutants/table.md`, deliberate test bugs each applied to a copy of the RTL and judged by one named test. Rows 48 to 51 restore the faults of rows 16, 28 and 45, which had left the table when their files were rewritten while their logic stayed in the design, and the table names the lines that now do their jobs; no fault was redrawn or rewritten. In the run of this release on 8 cores (`.ci/run`, 2026-12-21) it ran 38 rows, killed 31, left row 51 as the one survivor, counted rows 5, 20, 35, 37, 48 and 50 as equivalent from their proofs and left none undecided, in 198 s of its 280 s step. Row 51 was then proved equivalent, so the table holds 31 live rows and `make mutants` runs 31 rows and counts 7 as equivalent, and draw.py adds no row at 31 live rows. With the row tests held to 6 GiB of address space each, `dv/mutants/run.py --jobs 2` killed 31 rows, left none surviving or undecided and counted 7 as equivalent (2026-12-22, 945 s with its baseline, on a machine loaded by layouts). Rows 5, 20 and 35 are proved equivalent by eqy on both builds (row 5 again after the RTL read-through changed its unit), row 37 by sby on a model of the whole mutated loop, rows 48 and 50 by sby on a copy of the mutated line or loop with its inputs free, and row 51 by sby on a miter of the whole `icu_inv_engine`, gold and mutant, for both of its instances in each build (`dv/mutants/equiv/prove.py 51`, 2026-12-21: ten tasks, at most three at a time on a loaded machine, the longest the column tasks of the shared engine at 1,235 s for the large build and 1,249 s for the small).

## Checks not run on this release

- `make pnr` as a whole. On this release `icu_scheduler`, `icu_regs`, `icu_quality`, `icu_sample_pack`, `icu_job_queue`, `icu_assembler` and `icu_write_dma` passed layout, and `icu_read_dma` passed it with the 32-beat stream port it had before this release's last change. `icu_coef_store` and `icu_tree_writer` stopped in detailed route after two attempts, each for lack of memory or stopped from outside the flow, and `icu_recon_store` was not run (section Layout). Of the reduced layouts, the detailed route of `icu_inv_col` was stopped twice, and those of `icu_enc_lane`, `icu_fwd_col` and `icu_dec_summary_kind` were not run. A detailed route took 7 to 12.7 GB here, so on a machine of 24 GB at most one runs beside other work. The whole top is not laid out, because it does not fit these machines.
- The gate-level top-level test of `make gate` in Verilator on any netlist of this release, and the trace of the Icarus run's stop (section Gate-level checks).
- `make test-slow` as a whole. Of it, on this release's code ran the throughput runs (`top_throughput`, `top_throughput_small`, `top_throughput_periodic`), the slow skewed decode cases, the decoder front end's cases, and the decoder lane's rate, dense, queue, throughput and full-width cases; `top_alternating_throughput` and `top_worst_part` last ran on 2026-12-21, and the encoder lane's own rate runs earlier.
- `make coverage` with the slow cases.

## Status

This is release 1.0 of Chimes-ICU. The `VERSION` register reads 0x00010000, and `doc/interface.rst` specifies this release.
Both builds run the whole path at the top level: descriptor fetch and checks, 5/3 and 9/7 encoding at one to four levels, budget cuts, the output ring, decode-back with the quality figures, decode-only jobs (also of streams written by the other build), SECDED correction and uncorrectable errors, AXI errors and abort at each stage, and reset in mid-traffic.
The unit and lane rate cases that are strict xfails are listed below.

## Known issues

- The scan-order target of 0.3 dB against classic SPIHT is met at 32 by 2048 and missed at 32 by 128 (1.25, 0.80 and 0.43 dB at 12 bits, 1.35, 0.39 and 0.49 dB at 16 bits, table above). Width codes and length fields cause 0.16 to 0.88 dB of it. In the model, a four-way tree of sets above the groups of four blocks measured 0.15 dB better at 16 bits and 0.03 dB at 12 bits (`make psnr`); it is not built.
- Both builds miss their area budget after two attempts (`make synth`): the small build has 646,408 logic cells outside the RAM macros against 300,000, and the large build 1,219,523 against 700,000 (2026-12-22). The largest units are the decoder front end with its lanes, the encoder lanes and the transforms (section Synthesis). The encoder lane's summary in RAM would take about 35,000 cells out of the small build.
- The encoder lane keeps its search maps in flip-flops, against the architecture's rule that arrays over 4,096 bits sit behind the RAM wrappers: each of its two searches holds its three maps as one 6,144-bit vector on the small build. The two-level summary in RAM was built and passed the lane's tests and proofs, but missed 480 MHz by 267.8 ps after two attempts and lost rate (Synthesis above), so this release keeps the flip-flop maps, which meet 480 MHz at +316.0 ps (small) and +261.8 ps (large).
- On sparse segments at L = 3 and 4 the encoder lane's level phase waits for undecided entries of the phase before, about 9 clocks per part (one coefficient at 16 columns and L = 3: 88 clocks without a decision over 9 parts, where a refill of 10 clocks per segment and 2L + 2 per part would give 82, measured with the flip-flop maps). The rate tests allow 10 + 2L + 1 clocks per part and pass. Lanes 1 to 3 of the large build run in the top-level tests; their own unit cases are marked slow.
- The decoder lane loses clocks inside a part where the words ahead of a word carry fewer decisions than the 3 clocks that word needs from the search to its decisions, or 4 for a sorting level-1 word, which passes the pick stage. After a group split only the first member word is queued at once, so a one-decision first member costs 2 clocks at 32 by 16 and L = 2 on the small build, and 3 clocks in one part at L = 2 and in two parts at L = 3 of the noise case at 8 bits per sample and 32 by 16 on the large build. A sorting level phase whose only work is the child of the last word of the phase before costs 1 clock in the noise case at 32 by 16 and L = 4 (large build). `test_dec_lane_rate[small]` and `test_dec_lane_rate_full[large]` and `[small]` (`make test-slow`) are strict xfails for these. In the noise case at 32 by 128 on the large build, a one-decision first member after a group split costs 3 clocks in one part at each of L = 2, 3 and 4. At L = 2 the sorting level-1 phase also starts with the start of the table as its limit, so the search waits 1 clock before its first word, which reaches its decision 1 clock after the last root decision. On the small build the noise case loses 1 clock to a one-decision first member at each of L = 2 and 3 at 32 by 16. There the search of a sorting level phase also waits at its limit until the split decision of the word of the phase above that can still activate words in it, and takes its next word 1 clock later, 3 clocks before that word's decision, which costs 2 clocks in one part at L = 3 and 2 and 3 clocks in two parts at L = 4. At 32 by 128 and L = 2 on the small build the entry limit of the sorting level-1 phase costs 1 clock, as on the large build.
- The decoder lane's full-width rate run (`test_dec_lane_full_width[large]` and `[small]`, `make test-slow`, strict xfail) loses clocks between decisions inside parts on texture at full width: 6, 12 and 14 clocks at L = 2, 3 and 4 on the large build and 6 at L = 4 on the small build. Every refinement word there carries one decision, so each clock in which the search waits for a chunk's summary word is lost once the words queued ahead are decided. At a part's start and on entering a refinement level phase, the summary read-ahead (the next two chunks with work) does not yet hold the word the search needs next, so the search waits 1 or 2 clocks for it. This costs 3 clocks at a part's start and 3 at phase entries at L = 2 on the large build, 6 and 2 at L = 3 and 3 and 4 at L = 4, and all 6 clocks of the small build, at phase entries (1 clock each, or 3 where the phase's first chunk is empty). Where the search leaves three chunks in consecutive clocks it outruns the read-ahead and waits 1 clock for the fourth chunk's summary word, which costs 4 clocks at L = 3 and 7 at L = 4 on the large build.
- One lane rate case of `make test-slow` is known to fail (strict xfail): the encoder loses 7-clock runs between one-decision group words in a sparse group phase (`encoder_rates_queue`, 32 by 2048 and L = 3: 184 clocks beyond the refill on the large build, 11 on the small).
- The forward transform holds its input while a coarse beat waits for the output port, so that level 1 stays within the tree writer's child table. At L = 4 and full rate this holds the input for 5,477 of 49,221 cycles at 2048 columns (large) and 5,482 of 46,532 at 1024 (small), and a segment at L = 4 takes 7.7% to 18% more cycles than without the hold (`test_fwd_keeps_up`, strict xfail). The forward 5/3 path runs the 9/7 pass schedule, and the shared engine switches level a row at a time rather than a row pair.
- The inverse level-1 engine starts only after the shared engine has produced the first LL rows through every coarser level, so the inverse transform gives 1.573 samples per clock at 2048 columns and L = 4 against 1.879 at L = 1 (large build).
- No cover task reaches the encoder's re-read of a written state word (about 80 clocks from reset), which is shown only in simulation (`state_read_coherent` of the lane checker), and no cover task shows the encoder reading a child word that was activated but never written. The proofs themselves are unbounded (`make formal`).
- Mutant row 36 (`icu_enc_control.v:241`, judged by `test_enc_lane[small0]`) is killed by the simulator running out of memory, not by a check of its test. Its loop counts down from 0 and ends only when the integer wraps, after about 2^31 iterations in one clock edge, and Verilator queues a delayed write for each, so no clock edge follows and the watchdog cannot fire. `make mutants` gives every process of a row test 6 GiB of address space (`MEMORY_LIMIT` in `dv/mutants/run.py`), so that simulator stops on `std::bad_alloc` after about 30 s and the row reads "killed (simulator out of memory)". Before that bound, the kernel stopped it at 9 and 18 GB in the 2-core CI runs of 2026-12-21, and such a kill can fall on another process of the run.
- Mutant rows 48 and 50 are proved equivalent by sby on a copy of the mutated line or loop with its inputs free, for both builds' parameters, not by eqy of their whole units. eqy of `icu_enc_search` proved one of its four instance parameter sets (large build, 1,460 s), and eqy of `icu_dec_visit` did not finish partitioning in 12 minutes.
- The specification does not say how often a reconstruction or coefficient word is read in a stage, so the SECDED counters and record word 7, which count each read of a word with an error, are checked only to count at least one (`top_ecc_*`, `top_check_ecc_data_bits`). `STATUS.BUSY` has no definition in the specification, and the tests mask it.
- The worst-case part formula is written in `icu_desc_check`, `icu_hdr_check` and `icu_enc_geometry`, and as constants in `icu_top`, where the design review asks for one formula.
- The decoder benches run about 28% slower in simulation with the summary in RAM than with the flip-flop maps.
- The decoder lane's read-ahead of two summary words per kind, which brought the small build's throughput run back within its lane limits, costs area: `icu_dec_front` grew from 125,106 to 152,336 cells on the small build and from 368,669 to 474,365 on the large build (`syn/run.sh synth icu_dec_front small` and `large`, 2026-12-21, against the same unit without the read-ahead). With this release's later lane changes (merges back to back, second-level bits found again when a merge lands, the limit at a level phase's entry and the loads ahead of a part) it has 153,505 and 480,605 cells at +282.1 and +438.4 ps before placement (`syn/run.sh design`, 2026-12-22).
- The linked tops meet 480 MHz by 238.4 ps (small, from the scheduler into the decoder front end's header check) and 268.0 ps (large, in an encoder lane) before placement. The decoder front end, the encoder lane and both transforms are too large to lay out whole on this machine, and none of their reduced layouts has finished (section Layout), so their timing after route has not been measured. The detailed route of the inverse column engine, `icu_inv_col`, needs more than 11 GB and did not finish on the shared machine, after a hold repair that adds 2,648 buffers on its input registers.
- `icu_coef_store` does not pass layout: after two attempts its best figures are those after global route (setup +1.2 ps at WC, hold +4.1 ps at BC, section Layout), and its detailed route did not finish, once stopped by the kernel for lack of memory (7.3 GB) and once from outside the flow (9.3 GB).
- `icu_recon_store` has no layout on this release: its first layout run, with the coefficient store's macro rows and clock tree set-up, was not started before layout runs on the shared machine were stopped (section Layout).
- `icu_tree_writer` does not pass layout after two attempts. Its power grid now reaches every RAM macro, but its detailed route was stopped by the kernel for lack of memory at 12.7 GB. Its best figures are after global route: setup +10.6 ps at WC and hold -0.3 ps at BC, on a register-to-macro path (section Layout).
- The read DMA's stream port holds 64 beats, four bursts, which keeps the decoder lanes fed at the 100-cycle read latency of the throughput runs (section Measured results). A longer read latency needs more bursts in flight, and the architecture's alternative of reading each lane's part by address is not built.
- The gate-level forward transform check of `make gate` failed on the last netlist simulated, of the sources with the forward engine's flush fix: `in_ready` turned X in cycle 483 after reset, 80 samples into the segment. Whether a register reached from no reset or the pessimism of a cell model gives the X has not been traced (section Gate-level checks).
- The gate-level top-level test of `make gate` fails. In Icarus from X, on this release's small-build netlist and on the earlier one with the forward engine's resets, the encode job did not finish within the cycle watchdog of 20,000 cycles, where the RTL takes about 4,130, and no handshake signal the testbench reads was X. Where the netlist stops has not been traced. The reset check passed on every netlist simulated since the forward engine's resets; the forward transform check passed on the netlist the table calls this release's and failed on the repeated run's (section Gate-level checks).

