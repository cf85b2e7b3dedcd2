# Chimes-ICU

Chimes-ICU is an embedded wavelet image compression unit for Earth-observation payloads.
It reads 32-row segments of 12- or 16-bit samples over AXI4, applies a 5/3 or 9/7 lifting transform of up to four levels, and codes the coefficients in tree order by SPIHT-style set partitioning in four sub-streams, to an exact byte budget per segment, into an output ring.
The stream can be decoded back on chip and compared with a second read of the source.
Software drives the unit through APB4 registers and descriptor rings in memory.

The RTL is in `rtl/`, the cocotb testbench in `dv/` and the register header in `sw/icu_regs.h`.
`doc/interface.rst` is the specification, and `doc/results.rst` gives every measured figure with its command.

Version 1.0 (`VERSION` reads 0x00010000) runs the whole path on both builds.
It is not released, because both builds miss the area budget (`make synth`) and `make pnr` has not passed on every unit.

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

Both file lists name the same files, and `BUILD_PARAMS` of `dv/tests/icu_sim.py` holds the parameters.
Both builds write the same stream for the same segment.

## Features

- APB4 registers, descriptor, completion and output rings, one interrupt, counters and abort.
- AXI4 128-bit read and write DMA, 12-bit packed or 16-bit samples.
- Forward and inverse 5/3 and 9/7 lifting.
- Tree-order coefficient buffers with SECDED and double buffering.
- Encoder and decoder lanes, stream format version 2 with exact byte budgets and CRC-32.
- Decode-back, decode-only jobs and a quality monitor.

## Build and test

| Target | What it does |
|---|---|
| `make` | `lint`, `test` and `elab` |
| `make lint` | Verilator, slang and Verible |
| `make test` | the tests without the slow cases |
| `make test-slow` | the slow cases |
| `make test-icarus` | one top-level case per build on Icarus Verilog |
| `make elab` | Yosys elaboration, failing on latches, loops, undriven or multiply driven nets |
| `make coverage`, `make coverage-report` | coverage per RTL file against 90% |
| `make formal` | the SymbiYosys proofs |
| `make mutants` | the mutation run |
| `make psnr` | PSNR reports of the model |
| `make synth` | ASAP7 synthesis of both builds at 480 MHz |
| `make pnr` | OpenROAD layout of `PNR_UNITS` and `PNR_REDUCED` |
| `make gate` | the small build's netlist in Icarus |

CI runs `.ci/run` on a clean clone.
It installs what is missing, runs `make formal`, `make lint` and `make elab` beside `make test` with coverage at initial-state seed 1, and then `make coverage-report`, the mutant rows' own slow tests, `make mutants`, and the unit tests again at seed 2.

## Measured results

| Target | Measured | Make target | Met |
|---|---|---|---|
| Large build, 1 sample per clock at 2 bits per sample with decode-back, read latency 100 cycles | 1.278 (51,288 cycles per 32 by 2048 segment) | `make test-slow` (`top_throughput`) | yes |
| Small build, 0.25 samples per clock, same conditions | 0.600 (54,570 cycles per 32 by 1024 segment) | `make test-slow` (`top_throughput_small`) | yes |
| 9/7 mean PSNR within 0.05 dB of double precision at 0.5, 1 and 2 bits per sample | 0.017 dB at most | `make psnr` | yes |
| Tree-order scan within 0.3 dB of classic SPIHT | 0.19 dB at 32 by 2048, 1.35 dB at 32 by 128 | `make psnr` | no, at 32 by 128 |
| 5/3 bit-exact on every test segment | every lossless case exact | `make test` | yes |
| 480 MHz, no negative slack at WC and BC, before placement | linked tops +369.0 ps (small) and +350.1 ps (large) setup, +10.8 ps hold; alone, three units -6.0 ps hold at ports wired to RAM macro pins | `make synth` | yes for the linked tops |
| The same after route | `icu_regs`, `icu_quality`, `icu_sample_pack`, `icu_assembler`, `icu_scheduler` and `icu_read_dma` pass; `icu_coef_store` BC hold -8.8 ps, `icu_job_queue` BC hold -2.9 ps, `icu_write_dma` BC hold -17.1 ps, `icu_recon_store` -221.7 ps WC setup after clock tree synthesis; the others not routed | `make pnr` | no |
| Logic outside the RAM macros of about 300,000 cells (small) and 700,000 (large) | 648,081 (small), 1,225,003 (large) | `make synth` | no |
| 90% of lines and branches per RTL file, every cover point | every `.v` file at 90% or more, every bin hit | `make coverage` | yes |
| 30 one-line RTL faults caught, a survivor proved equivalent, at most two waived | 30 killed, 7 proved equivalent, none surviving or waived | `make mutants` | yes |
| SymbiYosys proofs at small sizes, a bounded one stating its depth | 30 of 30 tasks, 21 unbounded by k-induction, 9 cover | `make formal` | yes |

Throughput and PSNR are measured on the segments of `dv/tests/cases/cases.py`.
The throughput, coverage, mutant and proof figures are of the shipped sources, and the PSNR figures are of the model on 2026-12-21.
The synthesis and gate-level figures are of the shipped sources, and `doc/results.rst` names the sources of each layout.

## Checks not run

- `make pnr` as a whole, because detailed routes of up to 18 GB take turns on a 24 GB machine and did not all fit in the time given to layout. No second attempt at `icu_write_dma` was run, the second attempts at `icu_job_queue` and `icu_coef_store` were not routed, the second attempt at `icu_recon_store` and the reduced blocks reached global route only, `icu_tree_writer` was stopped in detailed route, and the encoder lane at 128 columns has not been laid out since its lane buffer changed.
- The top-level test of `make gate` in Verilator, which ran out of memory at 6.3 GB on the flat netlist.
- `make test-slow` as a whole, because CI runs only the mutant rows' slow tests. Its throughput cases ran on the shipped sources, and the others on older sources.

## Known issues

- The scan order misses its 0.3 dB target at 32 by 128 (1.35 dB, `make psnr`), where width codes and length fields cost 0.16 to 0.88 dB.
- Both builds miss the area budget (`make synth`), mostly in the decoder's visit, the encoder's searches and the transforms' column engines.
- The encoder's search maps are flip-flops (two searches of three 2,048-bit maps, small build), because a two-level summary in RAM missed 480 MHz by 267.8 ps.
- Two units not laid out whole have less than the 200 ps of setup slack before placement that the architecture asks of them: `icu_enc_lane` (+4.9 ps to +114.2 ps, from the maximum-plane port `cr_dmax` through the split decision into the search summary) and `icu_dec_front` (+182.1 ps small, +193.9 ps large) (`make synth`). The reduced `icu_dec_summary_kind` had -7.9 ps after global route (`make pnr`).
- `icu_coef_store` missed BC hold by 8.8 ps (`wr_maxplane[6]` into a `fakeram_512x8`) and had rows without a supply. Its second attempt, with rows that reach the supply and hold repaired to 20 ps, has -0.3 ps of WC setup after global route and no detailed route (`make pnr`).
- `icu_job_queue` misses BC hold by 2.9 ps after route (`desc_data[36]` into the descriptor register). Its second attempt, with hold repaired to 20 ps, was not routed (`make pnr`).
- `icu_write_dma` misses BC hold by 17.1 ps after its first layout (`smp_data` into the row buffer RAM's write data, `make pnr`).
- `icu_recon_store` misses WC setup by 221.7 ps after clock tree synthesis, from its read-address ports into the read addresses of its 260 macros, after two attempts (`make pnr`).
- The port budgets take the small build's synthesis delays for both builds and leave the 28 cells of top-level glue out. The layouts on 63f3a5b had a table that differs from the shipped one by up to 109 ps at `out_ready` of `icu_inv_dwt`.
- On sparse segments at L = 3 and 4 the encoder's level phase waits about 9 clocks per part for the phase before (`test_enc_lane`, within its allowance).
- The encoder lane loses runs of 7 clocks between one-decision group words in a sparse group phase (`encoder_rates_queue`, strict xfail).
- The decoder lane loses 1 to 3 clocks after a group split or a sorting level-1 word (`test_dec_lane_rate[small]`, `test_dec_lane_rate_full`), and 6 to 14 at full width where the summary read-ahead lacks the next word (`test_dec_lane_full_width`), all strict xfails.
- The forward transform holds its input while a coarse beat waits for the output port, so L = 4 takes 7.7% to 18% more cycles (`test_fwd_keeps_up`, strict xfail).
- The inverse level-1 engine waits for the first LL rows of every coarser level, giving 1.573 samples per clock at L = 4 against 1.879 at L = 1 (2048 columns, `test_inv_dwt`).
- The read DMA's 64-beat stream port keeps the decoder lanes fed at a read latency of 100 cycles, and a longer latency needs more bursts in flight.
- No cover task reaches the encoder's re-read of a written state word (seen only in simulation) or its read of an activated child word never written (`make formal`).
- Mutant rows 48 and 50 are proved by sby on a copy of the mutated line or loop, because eqy of their units proved one of row 48's four instances and did not finish for row 50.
- S2 counts at most four corrected coefficient words per bank and segment, as the specification allows. It meets errors past the budget cut only through the lanes' read-ahead, never finds one in a reconstruction word not yet written, and with both kinds in one stage its count depends on read order.
- A corrected error in a stage's last cycle reaches `CNT_ECC_CORR` but not the record's count, and no test reaches it.
- The status monitor accepts either `STATUS.BUSY` between a record's last write response and the `CQ_HEAD` advance, so that cycle is not checked.
- A decode job whose stream read stops early can have read bursts in flight after its record, so `STATUS.BUSY` can read 0 meanwhile, and no test checks it.
- A decode job whose available length runs past its stream reports `READ_ERROR` for error responses only past the stream, and no top-level test covers it.
- No 5/3 segment was found that reaches the decoder's double issue of a table word after a split, so the lossless path of its mend rests on round trips that were exact before it (`top_decode_l2_round_trip`).
- Coverage and the mutant draw take only the `.v` files, so the functions in `rtl/*.vh` are outside both.
- `decoder_held_cancel` reaches the decoder summary's cancel of a held word, but only the summary checker's hit count shows it.
- The forward transform check and top-level test of `make gate` start with every flip-flop at 0, because from X a reset counter bit of the forward engine stays X in the cell models.
