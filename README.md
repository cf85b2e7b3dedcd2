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

Both builds write the same stream for the same segment.

## Features

- APB4 registers, descriptor, completion and output rings, one interrupt with enable and write-one-to-clear status, saturating error and job counters, abort.
- AXI4 128-bit read DMA with four requesters, up to 16 bursts in flight, row strides and 12-bit packed or 16-bit samples.
- AXI4 128-bit write DMA with per-burst arbitration of the stream, records and decoded samples, and an output ring with a committed write pointer.
- 5/3 reversible and 9/7 fixed-point lifting with orthonormal band scaling, 1 to 4 levels, widths from 16 to `MAX_COLUMNS` in steps of 16, `SAMPLES_PER_CLOCK` samples per clock.
- Tree-order coefficient buffers with SECDED, built-in max-plane tables, double buffering.
- Encoder lanes with lazily initialised state tables and summary bitmaps, four sub-streams per pass, exact byte budgets, CRC-32.
- Decoder lanes that rebuild the state tables and reconstruct at interval midpoints, decode-back of every encode stream from the output ring, and decode-only jobs with header, length-field and CRC checks.
- Inverse transforms bit-exact with the forward path, and a quality monitor giving maximum absolute error and the 48-bit sum of squared errors.

## Using the repository

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | model self-tests, unit tests and top-level tests (pytest running cocotb 2.1 on Verilator), without the tests marked slow |
| `make test-slow` | the tests marked slow: full-width codec runs, the throughput runs and repeated lane variants |
| `make elab` | Yosys `read_slang` of both builds, failing on latches, combinational loops, undriven or multiply driven nets |
| `make formal` | SymbiYosys proofs of the tree address map and the state-table rules (`dv/formal/README.md`) |
| `make mutants` | the mutation run of `dv/mutants/table.md` |
| `make psnr` | the PSNR measurements of the model |

The test command is `make test`.
CI runs `.ci/run`, which installs what is missing, makes a Python environment in `.venv` and runs `make lint test elab mutants`.
`make coverage`, `make synth` and `make pnr` are not built yet and fail with a message saying so.

## Measured results

Every figure below names the command that measured it.
`.ci/run` on a clean clone with an empty HOME passed lint and elaboration of both builds and 199 tests of `make test`, and `make mutants` killed 25 of the 30 mutants and found the other five in the table's survivor list, in 19 minutes on 8 cores.
Throughput and PSNR are measured on the segments of `dv/tests/cases/cases.py`.

| Target (requirements) | Measured | Command | Met |
|---|---|---|---|
| Large build sustains 1 sample per clock at 2 bits per sample, decode-back on, 100-cycle read latency | 1.599 samples per clock (40,983 cycles per 32 by 2048 segment) | `make test-slow` (`top_throughput`) | yes |
| Small build sustains 0.25 samples per clock under the same conditions | 0.590 samples per clock (55,517 cycles per 32 by 1024 segment) | `make test-slow` (`top_throughput_small`) | yes |
| 9/7 fixed point within 0.05 dB of double precision at 0.5, 1 and 2 bits per sample | largest difference 0.023 dB (12-bit, 32 by 128, 2 bits per sample) | `make psnr` | yes |
| Tree-order scan within 0.3 dB of classic SPIHT at the same budgets | losses of 0.04 to 2.87 dB; met only at 2 bits per sample and full width | `make psnr` | no |
| 5/3 bit-exact on every test segment | every lossless case of the model, unit and top-level tests decodes exactly | `make test` | yes |

Scan-order loss in dB (classic SPIHT minus tree order, mean over the textured, gradient, edge, periodic and noise cases, 4 levels), with the part caused by the per-pass length fields in brackets:

| Segment | 0.5 bit/sample | 1 bit/sample | 2 bit/sample |
|---|---|---|---|
| 12-bit, 32 by 128 | 2.87 (2.47) | 1.42 (1.10) | 0.55 (0.27) |
| 12-bit, 32 by 2048 | 0.66 (0.09) | 0.90 (0.10) | 0.04 (0.01) |
| 16-bit, 32 by 128 | 2.12 (1.11) | 2.31 (2.26) | 0.67 (0.64) |
| 16-bit, 32 by 2048 | 0.77 (0.11) | 1.37 (0.09) | -0.25 (0.14) |

Unit rates, from the unit tests' own reports (`make test`):

| Unit | Measured |
|---|---|
| encoder lane | 0.985 to 0.994 decisions per clock on 32 by 512 segments; 0.84 to 0.95 on 32 by 16 to 32 by 128 |
| decoder lane | 0.94 to 0.99 decisions per clock at L = 1 and 4; 0.72 to 0.87 at L = 2 and 3 |
| forward transform | 2.000 samples per clock while taking input (large build), 36,657 cycles per 32 by 2048 segment at L = 4 |
| read DMA | 0.987 sample groups per clock at 100-cycle latency |

Per-unit synthesis of the small build at 480 MHz on ASAP7 (`syn/run.sh synth <unit> small`), worst setup slack at the slow corner: `icu_regs` +486 ps, `icu_job_queue` +234 ps, `icu_quality` +807 ps, `icu_read_dma` +591 ps, `icu_write_dma` +549 ps, `icu_fwd_dwt` +182 ps, `icu_enc_lane` +89 ps, `icu_tree_writer` -132 ps, `icu_dec_lane` -280 ps, `icu_inv_dwt` -31 ps.
`icu_regs` was taken through layout (`syn/run.sh pnr icu_regs small`): every net routed, no router DRC violation, setup and hold slack +319 and +8 ps at the slow corner and +601 and +9 ps at the fast corner.

`make formal` proves the tree address map a bijection (k-induction, every width at both builds' sizes) and the state-table rules of both lanes (k-induction on the rules, bounded to 24 clocks on table coherence); `dv/formal/README.md` lists each property.

## Status

The main path runs end to end on the small build in the top-level environment: descriptor fetch and checks, 5/3 and 9/7 encoding, budget cuts, the output ring, decode-back with the quality figures, decode-only jobs, errors, abort and reset in mid-traffic.
The large build passes lint, elaboration and the top-level register, reset, descriptor-error, record-order, decode, budget-ladder and traffic cases of `make test`, and its throughput run.

## Known issues

- The scan-order target of 0.3 dB against classic SPIHT is missed (table above). At 32 by 128 most of the loss is the per-pass length fields; at full width most of it is the gradient case, where a root set per block splits far more often than classic SPIHT's root sets, which cover four blocks each.
- Three units miss 480 MHz in per-unit synthesis: `icu_tree_writer` (-132 ps, `cfg_levels` through the child-table address compare into `in_ready`), `icu_dec_lane` (-280 ps, an unregistered address output `yl_rd_addr`) and `icu_inv_dwt` (-31 ps, the first stage of `icu_tree_addr`, whose configuration-only terms can be registered once per segment).
- The design is large: the units of the small build add up to about 1.02 million cells, mostly the encoder lane's summary bitmaps in flip-flops (25,320 of its 26,699 flops) and both filters' datapaths at every transform level. Neither top level has been synthesized (the small top ran out of memory), so `make synth` and `make pnr` of the whole block have not been run; `make pnr` covers `icu_regs` only.
- The encoder lane falls to 0.84 decisions per clock on 32 by 16 segments and at L = 2, and the decoder lane to 0.72 at L = 2, because of pipeline drains between entry groups and speculative visits of entries 1 to 3.
- The 9/7 inverse and forward transforms run at 0.65 samples per clock on 16-column segments, because a line-buffer word is re-read only after its write-back has left the pipeline.
- The tree writer's row-pairing buffer holds about 180 kbit in the large build, against 118 kbit in the architecture's memory table.
- Bound checkers can fire at time 0 for some random initial states other than the fixed seeds, because each instance's copy of the clock starts at its own random value; the tests use fixed seeds on which this does not happen.
- The proof of state-table coherence is bounded to 24 clocks, within which the encoder never re-reads an entry it wrote; the rule that an entry leaves `IDLE` only when its parent's set splits is not proved.
- Not tested yet: alternating encode and decode-only jobs, a rich segment followed by a tightly budgeted one at the top level, the 64-column periodic throughput run with each lane's share of decisions, and uncorrectable SECDED errors at the top level.
- Four mutants of `dv/mutants/table.md` survive their tests and wait for a test that kills them: row 5 (the reset value of the scheduler's stage-2 corrected count), row 8 (the inverse fetcher's reset term), row 20 (an ENABLE write in the cycle the queue halts) and row 28 (the 9/7 inverse column's odd write enable). Row 16 is waived as equivalent.
- `make coverage` is not built.
- The platform's `fakeregfile` simulation models carry the one-port pin list, so the gate-level reset check in Icarus needs project models of the 1R1W macros; it has not been run.
