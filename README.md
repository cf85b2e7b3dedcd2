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
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | model self-tests, unit tests and top-level tests (pytest running cocotb 2.1 on Verilator) on `JOBS` workers (`nproc` by default), without the slow ones; `ICU_INIT_SEED` selects the random initial state and `COVERAGE=1` builds with coverage |
| `make test-slow` | the tests marked slow in their files and the cases listed in `SLOW_CASES` of `dv/tests/conftest.py`: full-width codec runs, the full top-level sweep, the throughput runs, the dense and queue-full lane rate cases and repeated lane variants |
| `make elab` | Yosys `read_slang` of both builds, failing on latches, combinational loops, undriven or multiply driven nets |
| `make coverage` | line, branch and cover-point coverage of the test run, judged per RTL file against 90% (`dv/coverage/waivers.md` lists exclusions and known gaps) |
| `make coverage-report` | the same judgement of the data of the last `COVERAGE=1` run, without running tests |
| `make formal` | SymbiYosys proofs of the tree address map, the counters' saturation, the state-table rules (`dv/formal/README.md`) |
| `make mutants` | the mutation run of `dv/mutants/table.md` |
| `make psnr` | the PSNR and bit-count reports of the model; it fails while a PSNR target is missed |
| `make synth` | every unit of both builds synthesized alone on ASAP7, linked under the top and timed at 480 MHz (`syn/run.sh design <build>`) |
| `make pnr` | the OpenROAD flow through layout for the units in `PNR_UNITS` |

The test command is `make test`.
CI runs `.ci/run`, which installs what is missing (ccache among it) and makes a Python environment in `.venv`.
It starts `make formal`, `make lint` and `make elab` beside the default `make test` set with coverage (initial-state seed 1), then runs `make coverage-report`, `make mutants` and, on four cores or more, the unit tests again with seed 2.
Each bench is compiled once per build and option set and shared by the tests that use it, and the mutants' compiles take unchanged objects from ccache.
Every step prints a `ci:` line with its time, and the run prints the largest compiles and runs by processor seconds (`build/times.tsv`).
The simulation models compile their evaluation code at -O1 and their construction and coverage code at -O0.

| Step | 8 cores | 2 cores |
|---|---|---|
| `make formal`, beside the tests | two proofs at a time | one at a time |
| `make lint`, `make elab`, beside the tests | yes | yes |
| `make test`, coverage, seed 1 | 8 workers | 2 workers |
| `make coverage-report` | yes | yes |
| `make mutants` | 8 rows at a time | 2 rows at a time |
| unit tests, seed 2 | yes | left out, with the reason printed |

A top-level case moves to `make test-slow` when every feature it checks is also checked on both builds by a case that stays in the default set. The list is empty: the eight `top_codec` segments of the small build and its `top_read_errors` qualify, because the four `top_sweep` cases code every segment at every filter and level count on both builds and `top_stage_read_errors` and `top_decerr_read` put read errors in every stage, but `make coverage` has not been judged without them.

## Measured results

Every figure below names the command that measured it.
Throughput and PSNR are measured on the segments of `dv/tests/cases/cases.py`.

| Target (requirements) | Measured | Command | Met |
|---|---|---|---|
| Large build sustains 1 sample per clock at 2 bits per sample, decode-back on, 100-cycle read latency | 1.278 samples per clock on texture and 64-column-periodic segments in turn (51,284 cycles per 32 by 2048 segment, 16-bit), 1.226 on periodic segments alone, both measured with the lanes' flip-flop maps; the runs now count each lane's own decisions and are strict xfails because two decoder lanes idle on their last segment (known issues) | `make test-slow` (`top_throughput`, `top_throughput_periodic`) | yes |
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
| decoder lane | decisions per clock in parts, texture at 2 bits per sample: 0.871 to 0.958 at 16 columns and 0.981 to 0.992 at 128 (L = 1 to 4, both builds), with a refill of 5 to 8 clocks per part |
| forward transform | input samples per clock at full rate: large build 1.99 (L = 1) and 1.60 (L = 4) at 16 columns, 1.999 and 1.609 at 128, 2.000 and 1.714 at 2048, counted up to the last input beat (49,221 cycles per segment at L = 4 up to the last output beat, about 1.33 samples per clock); small build 0.998 to 1.000 at L = 1 and 0.81 to 0.86 at L = 4 |
| inverse transform | large build 1.039 to 1.575 at 16 columns, 1.516 to 1.838 at 128, 1.573 to 1.879 at 2048; small build 0.669 to 0.855 at 16 columns, 0.855 to 0.940 at 1024 (both filters alike) |
| read DMA | 0.987 sample groups per clock at 100-cycle latency |

Further top-level figures, from `make test-slow` on 2026-12-21 with the lanes' flip-flop maps:

| Case | Measured |
|---|---|
| alternating encode and decode-only jobs, large build, 32 by 2048, 2 bits per sample (`top_alternating_throughput`) | 83,411 cycles per pair of jobs against the 131,072 that stages of 65,536 cycles allow when S3 and S4 serve both jobs |
| lane decisions counted in the throughput runs | each decoder lane's count equals the model's; each encoder lane codes at least the model's decisions up to the cut and runs on until the stage ends; small build 0.600 samples per clock with encoder lanes at 0.9996 to 0.9997 and decoder lanes at 0.9983 to 0.9988 decisions per clock against limits of 0.9940 to 0.9982 (`top_throughput_small`) |
| worst-case parts, 32 by 2048 and 32 by 1024, every coefficient and set coded in the first pass (18,928 and 37,856 bits per part) (`top_worst_part`) | a decode of the stream and an encode of the segment with decode-back match the model on both builds |
| a decode job's uncorrectable reconstruction word | the first sample computed from a reconstruction word leaves the inverse transform at least 52 clocks (large) and 72 clocks (small) after the word's return, and the sample path stops 1 clock after an uncorrectable word (`make test`, `inv_word_to_sample_clocks` of `test_inv_dwt`); `top_ecc_decode_destination` checks every written byte against the model on both builds |

`make synth` (`syn/run.sh design <build>`) first synthesizes the top with its fifteen units as black boxes, which gives the parameters of every unit instance. Each unit variant is then synthesized alone by the OpenROAD flow on ASAP7, `ICU_SYN_JOBS` at a time (two by default), and timed by OpenSTA at the slow (WC) and fast (BC) corners at 480 MHz with `syn/constraint.sdc`. The unit netlists are linked under the top and timed as one design, because the whole top does not fit the machine's memory in one synthesis. Before placement the reset is not timed and high-fanout nets are buffered as placement would buffer them. ABC maps with the flow's area script: the speed script took 2 h 20 min on the small `icu_dec_front` alone and had not finished the large one after 2 h 21 min, where the area script takes under half an hour on an idle machine. `ICU_SYN_REUSE=1` keeps a unit netlist whose parameters, own sources (`syn/units.py sources`) and flow set-up are unchanged.

`make synth` ran to the end on the small build as it stands, and on the large build before the last changes to the CRC-32, the decoder lane's search, the encoder lane's search maps and the reconstruction store's written flags. Both builds miss their area budget and 480 MHz, so both runs report FAIL. The small run reused the unchanged units of the earlier run; the rows marked * were synthesized again with those changes, and the rows marked "before the changes" are from the earlier run.

| Unit (small build) | Cells | Flip-flops | Macros | Macro bits | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|---|---|
| `icu_dec_front` (with the decoder lane), before the changes | 142,659 | 18,243 | 40 | 327,680 | -1955.0 | 35.7 | 141.3 | 11.8 |
| `icu_enc_lane` * | 126,128 | 15,606 | 48 | 393,216 | 316.0 | -30.0 | 911.5 | -30.0 |
| `icu_dec_front` (with the decoder lane) * | 161,527 | 18,306 | 40 | 327,680 | -76.6 | 35.7 | 735.0 | 11.8 |
| `icu_inv_dwt` | 97,949 | 18,563 | 82 | 614,720 | 714.7 | 32.3 | 1077.7 | 1.5 |
| `icu_fwd_dwt` | 97,884 | 14,393 | 51 | 393,216 | 831.4 | 37.6 | 1160.5 | 11.0 |
| `icu_write_dma` | 31,173 | 5,635 | 4 | 5,888 | 725.9 | -30.0 | 781.5 | -30.0 |
| `icu_tree_writer` | 27,478 | 4,839 | 46 | 286,720 | 474.5 | 31.6 | 823.7 | 10.9 |
| `icu_scheduler` | 26,690 | 3,279 | 0 | 0 | 640.8 | 32.7 | 807.8 | 26.5 |
| `icu_recon_store` * | 25,662 | 1,058 | 260 | 2,129,920 | 811.5 | -30.0 | 1155.4 | -30.0 |
| `icu_read_dma` | 24,627 | 3,017 | 9 | 28,992 | 552.9 | 31.6 | 696.8 | 10.8 |
| `icu_assembler` * | 11,614 | 977 | 0 | 0 | 171.3 | 31.6 | 510.4 | 25.3 |
| `icu_job_queue` | 9,014 | 1,842 | 0 | 0 | 199.1 | 2.6 | 528.7 | 12.1 |
| `icu_regs` | 3,536 | 479 | 0 | 0 | 525.8 | 17.0 | 682.0 | 18.9 |
| `icu_sample_pack` | 3,345 | 584 | 0 | 0 | 1038.0 | 53.9 | 1253.8 | 35.7 |
| `icu_coef_store` | 3,312 | 185 | 88 | 2,179,072 | 734.9 | 2.6 | 1093.3 | 12.1 |
| `icu_quality` | 2,093 | 183 | 0 | 0 | 763.0 | 31.6 | 812.3 | 25.3 |
| top-level glue | 26 | 0 | 0 | 0 | | | | |
| linked top | 652,058 | 88,946 | 628 | 6,359,424 | -112.2 | 23.3 | 819.3 | 10.8 |
| linked top, before the changes | 753,245 | 104,594 | 624 | 6,326,656 | -1955.0 | 23.3 | 146.0 | 10.8 |

| Unit (large build) | Cells | Flip-flops | Macros | Macro bits | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|---|---|
| `icu_dec_front` (with four decoder lanes) | 295,156 | 39,411 | 96 | 786,432 | -1538.2 | 35.7 | 213.8 | 11.6 |
| `icu_recon_store` | 234,699 | 34,469 | 512 | 4,194,304 | 493.2 | 29.5 | 997.9 | 19.4 |
| `icu_fwd_dwt` | 120,045 | 17,157 | 96 | 786,432 | 836.5 | 39.5 | 1164.7 | 11.3 |
| `icu_inv_dwt` | 106,977 | 19,000 | 161 | 1,298,432 | 691.8 | 25.6 | 1065.4 | -1.9 |
| `icu_enc_lane`, lanes 0 to 3 | 82,951 to 83,391 each | 8,838 each | 24 each | 196,608 each | 237.5 to 297.1 | -30.0 | 901.7 to 951.5 | -30.0 |
| `icu_tree_writer` | 32,744 | 5,597 | 68 | 671,744 | 473.8 | 31.6 | 823.7 | 12.6 |
| `icu_write_dma` | 31,173 | 5,635 | 4 | 5,888 | 725.9 | -30.0 | 781.5 | -30.0 |
| `icu_scheduler` | 26,910 | 3,282 | 0 | 0 | 627.9 | 32.7 | 807.8 | 26.5 |
| `icu_read_dma` | 24,707 | 3,095 | 9 | 28,992 | 579.9 | 31.6 | 710.3 | 10.8 |
| `icu_assembler` | 15,570 | 984 | 0 | 0 | -924.1 | 31.6 | 399.1 | 25.3 |
| `icu_coef_store` | 9,670 | 857 | 176 | 4,358,144 | 692.9 | 2.6 | 1073.5 | 12.1 |
| `icu_job_queue` | 8,966 | 1,842 | 0 | 0 | 285.4 | 2.6 | 572.1 | 12.1 |
| `icu_quality` | 7,128 | 323 | 0 | 0 | 694.8 | 33.2 | 768.2 | 28.2 |
| `icu_sample_pack` | 3,788 | 583 | 0 | 0 | 976.9 | 53.9 | 1226.3 | 35.7 |
| `icu_regs` | 3,561 | 479 | 0 | 0 | 520.7 | 31.6 | 680.5 | 25.3 |
| top-level glue | 26 | 0 | 0 | 0 | | | | |
| linked top | 1,253,470 | 168,066 | 1,218 | 12,916,800 | -1570.0 | 23.3 | 323.1 | 10.8 |

The small build has 651,430 logic cells outside the RAM macros against its budget of 300,000 (752,621 before the changes), and the large build had 1,252,252 against 700,000 before them. The changes take 120,055 cells out of the encoder lane, the reconstruction store and the assembler of the small build and add 18,868 to the decoder front end. In per-unit synthesis the large `icu_recon_store` falls to 78,491 cells and 3,738 flip-flops (`syn/run.sh synth icu_recon_store large`), and 66,218 cells in the large build's run below.

`make synth` of the large build (`syn/run.sh design large`, 2026-12-21) ran to the end on the design before the RTL read-through, with the SDC's minimum input delay at 45 ps. It meets 480 MHz in every unit and in the linked top, and misses the area budget: 1,074,053 logic cells outside the RAM macros against 700,000. The small build was not run again.

| Unit (large build) | Cells | Flip-flops | Macros | Macro bits | WC setup | WC hold | BC setup | BC hold |
|---|---|---|---|---|---|---|---|---|
| `icu_dec_front` (with four decoder lanes) | 331,463 | 39,635 | 96 | 786,432 | 85.1 | 60.7 | 791.8 | 11.6 |
| `icu_fwd_dwt` | 120,045 | 17,157 | 96 | 786,432 | 836.5 | 64.5 | 1164.7 | 11.3 |
| `icu_inv_dwt` | 106,977 | 19,000 | 161 | 1,298,432 | 691.8 | 50.6 | 1065.4 | 10.8 |
| `icu_enc_lane`, lanes 0 to 3 | 71,614 to 72,907 each | 8,834 each | 24 each | 196,608 each | 261.8 to 318.0 | -5.0 | 880.5 to 941.2 | -5.0 |
| `icu_recon_store` | 66,218 | 3,738 | 528 | 4,259,840 | 664.9 | -5.0 | 1119.7 | -5.0 |
| `icu_tree_writer` | 32,744 | 5,597 | 68 | 671,744 | 473.8 | 56.6 | 823.7 | 12.6 |
| `icu_write_dma` | 31,173 | 5,635 | 4 | 5,888 | 725.9 | -5.0 | 781.5 | -5.0 |
| `icu_scheduler` | 26,910 | 3,282 | 0 | 0 | 627.9 | 57.7 | 807.8 | 43.2 |
| `icu_read_dma` | 24,707 | 3,095 | 9 | 28,992 | 579.9 | 56.6 | 710.3 | 10.8 |
| `icu_assembler` | 12,555 | 1,018 | 0 | 0 | 86.0 | 56.6 | 466.3 | 43.2 |
| `icu_coef_store` | 9,670 | 857 | 176 | 4,358,144 | 692.9 | 27.6 | 1073.5 | 36.7 |
| `icu_job_queue` | 8,966 | 1,842 | 0 | 0 | 285.4 | 27.6 | 572.1 | 36.7 |
| `icu_quality` | 7,128 | 323 | 0 | 0 | 694.8 | 58.2 | 768.2 | 43.2 |
| `icu_sample_pack` | 3,788 | 583 | 0 | 0 | 976.9 | 78.9 | 1226.3 | 50.9 |
| `icu_regs` | 3,561 | 479 | 0 | 0 | 520.7 | 56.6 | 680.5 | 43.4 |
| top-level glue | 26 | 0 | 0 | 0 | | | | |
| linked top | 1,075,287 | 137,577 | 1,234 | 12,982,336 | 40.4 | 48.3 | 819.3 | 10.8 |

The linked top's worst path runs from the scheduler into the decoder front end's `second_left_reg` at a logic depth of 59.

The setup misses before the changes were the CRC-32 update (`icu_assembler`, -975.3 ps small and -924.1 ps large with the area script) and the decoder lane's search (`icu_dec_front`, paths from the header's level count or the search position to the search's phase and position registers, -1,955.0 ps small and -1,570.0 ps large in the linked top, at a logic depth of 103 to 122). The CRC-32 now forms the data term of a beat in one clock and folds it into the state in the next, at a depth of 13 and 12, and `icu_assembler` passes on both builds (small above; large +243.5 ps with the speed script, `syn/run.sh synth icu_assembler large`). The decoder search was restructured (row summaries, a registered limit and a pick stage for level-1 words), and `icu_dec_front` (small) now misses by 76.6 ps at a depth of 62, from the search phase to the search position, and by 112.2 ps in the linked top, from the header's level count to the search position.
The -30 ps hold figures in these tables are input ports that drive RAM macro pins directly, where the SDC's minimum input delay was 20 ps. The SDC now takes 45 ps, the fast-corner clock-to-output of a flip-flop into one macro pin (46.6 ps measured with OpenSTA), which leaves -5.0 ps against the macro's 50 ps hold time (`icu_enc_lane`, large build). In the linked top those pins are driven by flip-flops of other units and hold is positive.

Earlier per-unit runs with the speed script (`syn/run.sh synth <unit> <build>`): `icu_fwd_dwt` small 254,155 cells and 44,071 flip-flops before the shared engines, `icu_tree_writer` -132.0 ps (small) and -280.6 ps (large) before its configuration terms were registered, and `icu_enc_lane` small 254,386 cells and 26,699 flip-flops before the coder rework.

`make pnr` runs the stock OpenROAD flow through detailed route on ASAP7 at 480 MHz for each unit of `PNR_UNITS` (small build), from `syn/config.mk` and `syn/constraint.sdc` with the RAM macros placed, and `syn/report.py --layout` reads the flow's reports and fails on a missing report, an unparsed line or a flow that stopped early. Three units were laid out on 2026-12-21 (`syn/run.sh pnr <unit> small`, the quality monitor before its unused output was removed); slack is worst and total negative in ps after route.

| Unit | Cells | Area (µm²) | Utilization | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted |
|---|---|---|---|---|---|---|---|---|---|
| `icu_regs` | 3,536 | 523.0 | 44% | 369.5 / 0 | 9.0 / 0 | 608.1 / 0 | 21.2 / 0 | 0 | 0 |
| `icu_quality` | 2,093 | 278.0 | 44% | 671.3 / 0 | 8.3 / 0 | 784.7 / 0 | 26.1 / 0 | 0 | 0 |
| `icu_sample_pack` | 3,345 | 497.0 | 42% | 657.8 / 0 | 12.8 / 0 | 1051.5 / 0 | 24.9 / 0 | 0 | 0 |

Not laid out: `icu_job_queue`, `icu_assembler`, `icu_read_dma`, `icu_scheduler`, `icu_tree_writer`, `icu_write_dma`, `icu_coef_store` and `icu_recon_store` (in `PNR_UNITS`, not run yet; about 30,000 cells take an hour to route), and `icu_dec_front`, `icu_enc_lane`, `icu_inv_dwt`, `icu_fwd_dwt` and the whole top, which do not fit this machine's memory (about 60,000 cells take 18 GB in layout).

`syn/run.sh breakdown <unit> <build>` gives a unit's generic cells per submodule from a separate Yosys run that keeps the hierarchy. On the large build, the four decoder lanes took 95.0% of `icu_dec_front` and `icu_dec_visit` alone 79.5% (29,076 of its 39,646 flip-flops); `icu_fwd_col` took 69.2% of `icu_fwd_dwt`; `icu_inv_col` 52.1% of `icu_inv_dwt`; the 24 read muxes of `icu_ram_1r1w` 63.8% of `icu_recon_store`; and the two `icu_enc_search` instances 67.9% of `icu_enc_lane`.

`make formal` runs 28 SymbiYosys tasks: 22 proofs by k-induction, none bounded, and 6 cover tasks that show that the states the proofs rely on are reached. It proves the tree address map a bijection at three small sizes and at both builds' full sizes (one task per level count), the saturation of the `icu_regs` counters with every input free on both builds, the state-table rules of the encoder's word decode and entry visit and of the decoder's decision stage, the table coherence of both lanes (the encoder's on the whole lane, the decoder's on its fetch unit at both builds' table sizes), the rule that a child word leaves `IDLE` only after its parent's split, and the decoder's summary map. `make formal FORMAL_ARGS="--jobs 2"` used 650 s of processor time on six cores of a loaded machine on 2026-12-21 and prints each proof's share; the largest are the encoder's table cover (187 s) and coherence proof (121 s) and the eight full-size tree-map tasks (179 s together). `dv/formal/README.md` lists each proof with its engine and depth.

A run of `.ci/run` on a clean clone of the design before the CI change, the counter proof, the new top-level and lane cases and the RTL read-through, one commit before the coverage exclusion of the CRC-32 mask functions, on a machine also running synthesis, gave these results. `make lint` and `make elab` pass on both builds. The default `make test` set with coverage gave 311 passed and 4 known failures in 53 minutes on 8 workers. `make coverage` failed only on `icu_crc32.v` (6 of 32 lines, the rest being its elaboration-time mask functions); with the exclusion now in `dv/coverage/waivers.md` the same data passes, every unit at 90% or more and every cover bin hit (`dv/coverage/report.py --waivers`). `make mutants` killed 25 rows and listed the 5 known survivors, none unjudged, in 19 minutes. `make formal` passed 12 of 13 proofs: the decoder lane's table run reached step 13 of 14 and stopped at the 1,800 s limit per proof beside the tests, so CI now gives each proof 90 minutes. The unit tests with seed 2 had not ended when this was written.
On 2026-12-21 a run of the present `.ci/run` on 8 cores, on a tree that also held rewrites of both lanes since taken out, gave `make lint` in 106 s, `make elab` in 400 s and `make formal` 19 of 19 proofs in 831 s (the full-size tree-map proofs in 312 and 550 s); its test step was stopped after 57 minutes, so the design as it stands has no whole `.ci/run` time on 8 cores, and none on 2 cores.

## Status

Both builds run the whole path at the top level: descriptor fetch and checks, 5/3 and 9/7 encoding at one to four levels, budget cuts, the output ring, decode-back with the quality figures, decode-only jobs (also of streams written by the other build), SECDED correction and uncorrectable errors, AXI errors and abort at each stage, and reset in mid-traffic.
No top-level case of the default set is marked as known to fail. The cases that are (strict xfail), the two large-build throughput runs of `make test-slow` and some unit and lane rate cases, are listed below.

## Known issues

- The scan-order target of 0.3 dB against classic SPIHT is met at 32 by 2048 and missed at 32 by 128 (1.25, 0.80 and 0.43 dB at 12 bits, 1.35, 0.39 and 0.49 dB at 16 bits, table above). Width codes and length fields cause 0.16 to 0.88 dB of it. In the model, a four-way tree of sets above the groups of four blocks measured 0.15 dB better at 16 bits and 0.03 dB at 12 bits (`make psnr`); it is not built.
- On sparse segments at L = 3 and 4 the encoder lane's level phase still waits for undecided entries of the phase before, about 9 clocks per part (one coefficient at 16 columns and L = 3: 88 clocks without a decision over 9 parts, where a refill of 10 clocks per segment and 2L + 2 per part would give 82). The rate tests allow 10 + 2L + 1 clocks per part and pass. Lanes 1 to 3 of the large build run in the top-level tests; their own unit cases are marked slow.
- The decoder lane loses clocks beyond its refill: on the small build behind a one-decision member word after a group split, because the member words after the first need a table read (3 clocks at 32 by 16 and L = 2, 1 at L = 3, 2 at 32 by 128 and L = 4), and on both builds at 32 by 16 and L = 3 and 4 because its search waits a clock at the start of each sorting level phase and level-1 words pass a pick stage (3 and 6 clocks on the large build); `test_dec_lane_rate[large]` and `[small]`, strict xfail. On the large build one part of the noise case at 8 bits per sample and L = 2 to 4 loses clocks, cause not traced (`test_dec_lane_rate_full[large]`, strict xfail, `make test-slow`).
- Three lane rate cases of `make test-slow` are known to fail (strict xfail): the encoder loses 7-clock runs between one-decision group words in a sparse group phase (`encoder_rates_queue`, 32 by 2048 and L = 3: 184 clocks beyond the refill on the large build, 11 on the small), the decoder needs 9 and 11 clocks to refill the parts of a chunk whose every word splits in one plane (`decoder_rates_dense`, L = 3 and 4), and it loses one clock inside 20 of the 24 parts of the queue-full segment (`decoder_rates_queue`).
- On the large build decoder lanes 2 and 3 spend 95 and 457 clocks without a decision on the last segment of the throughput runs (periodic64, seed 3), where their three parts allow 24, so `top_throughput` and `top_throughput_periodic` are strict xfails (`make test-slow`, cause not traced). The xfail also hides a miss of their samples-per-clock target, which they met at 1.278 and 1.226.
- The forward transform holds its input while a coarse beat waits for the output port, so that level 1 stays within the tree writer's child table. At L = 4 and full rate this holds the input for 5,477 of 49,221 cycles at 2048 columns (large) and 5,482 of 46,532 at 1024 (small), and a segment at L = 4 takes 7.7% to 18% more cycles than without the hold (`test_fwd_keeps_up`, strict xfail). The forward 5/3 path runs the 9/7 pass schedule, and the shared engine switches level a row at a time rather than a row pair.
- The inverse level-1 engine starts only after the shared engine has produced the first LL rows through every coarser level, so the inverse transform gives 1.573 samples per clock at 2048 columns and L = 4 against 1.879 at L = 1 (large build).
- The decoder lane misses 480 MHz on the small build after its second attempt: its search misses by 76.6 ps at a logic depth of 62, from the search phase to the search position (`make synth`, small build, 112.2 ps in the linked top from the header's level count). The large build's `icu_dec_front` meets 480 MHz (+85.1 ps) and its linked top +40.4 ps (`make synth`, large build, 2026-12-21).
- Before placement, input ports that drive RAM macro pins directly show -5.0 ps of hold slack in per-unit timing (`icu_enc_lane`), because the SDC's 45 ps minimum input delay, a flip-flop's clock-to-output into one macro pin at the fast corner (46.6 ps), is below the macro's 50 ps hold time. In the linked top those pins are driven by flip-flops of other units and hold is positive; the linked top's own arrival at those pins has not been measured.
- Both lanes keep their search maps in flip-flops, against the rule that arrays over 4,096 bits go through the RAM wrappers: each encoder lane search keeps its three maps as one 6,144-bit vector (small build), and the decoder lane about 14,400 bits. The two-level summary in RAM that the plan now gives them is not built, and the lane cases for its review findings (R31 to R34 of the design review) run on the flip-flop maps.
- No cover task reaches the encoder's re-read of a written state word (about 80 clocks from reset), which is shown only in simulation (`state_read_coherent` of the lane checker), and no cover task shows the encoder reading a child word that was activated but never written. The proofs themselves are unbounded (`make formal`).
- `make pnr` has laid out `icu_regs`, `icu_quality` and `icu_sample_pack` (table above). The other small units of `PNR_UNITS` were not run, the four largest units and the whole top do not fit this machine's memory, and splitting them into their largest sub-blocks was not attempted. The gate-level reset check in Icarus has not been run.
- Both builds miss their area budget after two attempts (`make synth`): the small build has 651,430 logic cells outside the RAM macros against 300,000 (752,621 before the second attempt), and the large build 1,074,053 against 700,000 (`make synth` of 2026-12-21; 1,252,252 before the second attempt). The second attempt moved the reconstruction store's written flags into RAM (small 113,288 to 25,662 cells, large 234,699 to 78,491 in per-unit synthesis) and cut the encoder lane's search write-back (small 154,274 to 126,128), about 120,000 cells of the small build. The largest units are the decoder front end with its lanes and the encoder lane, whose two searches keep 12,288 map bits in flip-flops with wide read and write-back muxes, and the transforms. Most of the remaining `icu_recon_store` is the 64-way read mux of `icu_ram_1r1w` for 8,192-word arrays on 128-word macros.
- The small build's linked run is from the design before the RTL read-through and the SDC change (-112.2 ps, 651,430 cells), and was not repeated.
- `.ci/run` has not been shown to pass within 100 minutes on 2 cores: a run pinned to two cores on a machine loaded by other work was stopped after 76 minutes in its test step.
