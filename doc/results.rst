Results
=======

Every figure here was measured on one machine of 8 cores and 24 GB, shared with other simulations, syntheses and
layouts. Each row gives the command that measured it and its sources, either as a commit or as the sources of the
date on which the figure was recorded.

The synthesis and gate-level rows are of the shipped RTL. The layout rows name their own sources, and the units
laid out in this release ran on the RTL of 63f3a5b, which differs from the shipped RTL only in ``icu_dec_front``,
``icu_enc_lane`` and ``icu_inv_dwt``, where ports were taken into registers. None of these three is laid out whole.
The throughput rows of ``top_throughput`` and ``top_throughput_small`` are of the shipped sources (``make
test-slow``, 2026-12-23).

Throughput
----------

The throughput runs offer texture and 64-column-periodic segments in turn at 2 bits per sample, with decode-back on
and a read latency of 100 cycles. They check every lane's decisions against the model and each lane's decisions per
clock against the limit its parts allow.

.. list-table::
   :header-rows: 1
   :widths: 18 8 44 10 20

   * - Case
     - Build
     - Measured
     - Sources
     - Command, date
   * - ``top_throughput``
     - large
     - 1.278 samples per clock (51,288 cycles per 32 by 2048 segment of 16-bit samples). Encoder lanes at 0.9998 to
       0.9999 decisions per clock against limits of 0.9970 to 0.9984, decoder lanes at 0.9988 to 0.9996 against
       0.9983 to 0.9993.
     - shipped sources
     - ``make test-slow``, 2026-12-23
   * - ``top_throughput_small``
     - small
     - 0.600 samples per clock (54,570 cycles per 32 by 1024 segment). Encoder lane at 0.9996 to 0.9997, decoder lane
       at 0.9979 to 0.9988 against 0.9975 to 0.9982.
     - shipped sources
     - ``make test-slow``, 2026-12-23
   * - ``top_throughput_periodic``
     - large
     - 1.225 samples per clock (53,506 cycles per segment) on periodic segments only. Decoder lanes at 0.9991 to
       0.9996 against 0.9986 to 0.9993.
     - ad56a7d
     - ``make test-slow``, 2026-12-22
   * - ``top_alternating_throughput``
     - large
     - 83,411 cycles per pair of an encode and a decode-only job at 32 by 2048 (1.571 samples per clock), against
       the 131,072 that stages of 65,536 cycles allow when S3 and S4 serve both jobs.
     - sources of 2026-12-21
     - ``make test-slow``, 2026-12-21
   * - ``top_worst_part``
     - both
     - Parts in which every coefficient and set is coded in the first pass (37,856 bits at 32 by 2048 and 18,928 at
       32 by 1024). A decode of the stream and an encode with decode-back match the model.
     - sources of 2026-12-21
     - ``make test-slow``, 2026-12-21

PSNR
----

``make psnr`` codes the texture, gradient, edge, periodic and noise cases of ``dv/tests/cases/cases.py`` with the
model at four levels and compares mean PSNR at 0.5, 1 and 2 bits per sample. The figures are of 2026-12-21, and the
model has not changed since.

The 9/7 fixed-point path is within 0.017 dB of the double-precision model at every budget (largest at 16 bits,
32 by 2048 and 2 bits per sample), against a target of 0.05 dB.

The table gives the scan-order loss (classic SPIHT minus tree order, same header and CRC) in dB, with the part caused
by the width codes and length fields in brackets. The target is 0.3 dB. It is met at 32 by 2048 and missed at
32 by 128, where the width codes and length fields cost 0.16 to 0.88 dB. In the model a four-way tree of sets above
the groups of four blocks measured 0.15 dB better at 16 bits and 0.03 dB at 12 bits, and it is not built.

.. list-table::
   :header-rows: 1

   * - Segment
     - 0.5 bit per sample
     - 1 bit per sample
     - 2 bits per sample
   * - 12-bit, 32 by 2048
     - -0.00 (0.04)
     - 0.09 (0.03)
     - 0.02 (0.02)
   * - 16-bit, 32 by 2048
     - 0.19 (0.05)
     - -0.11 (0.03)
     - -0.41 (0.23)
   * - 12-bit, 32 by 128
     - 1.25 (0.88)
     - 0.80 (0.63)
     - 0.43 (0.16)
   * - 16-bit, 32 by 128
     - 1.35 (0.78)
     - 0.39 (0.52)
     - 0.49 (0.50)

Unit rates
----------

The unit tests report the rates below. A lane's rate is decisions per clock of pass time, and a transform's is input
samples per clock at full rate.

.. list-table::
   :header-rows: 1
   :widths: 14 50 18 18

   * - Unit
     - Measured
     - Sources
     - Command, date
   * - encoder lane
     - On texture coded to plane 0 (lane 0, L = 1 to 4, both builds), 0.977 to 0.990 at 16 columns, 0.997 to 0.9987
       at 128 and 0.9995 to 0.9999 at full width. The prescan adds 4 clocks per block at L = 2 to 4 and 1 at L = 1.
     - sources of 2026-12-21
     - ``make test-slow`` (``test_enc_lane``), 2026-12-21
   * - decoder lane
     - On texture at 2 bits per sample (L = 1 to 4, both builds), 0.871 to 0.958 in parts at 16 columns and 0.981 to
       0.992 at 128, with a refill of 5 to 8 clocks per part.
     - sources of 2026-12-21, with the summary maps in flip-flops
     - ``make test-slow`` (``test_dec_lane_rate``), 2026-12-21
   * - decoder lane, full width
     - On the dense cases the refill is at most 8 clocks per part, with no clock lost between decisions. On the
       throughput segments the lanes give 0.9988 to 0.9996 against limits of 0.9983 to 0.9993 (large) and 0.9979 to
       0.9988 against 0.9975 to 0.9982 (small). On refinement-heavy segments they give 0.9997 (large) and 0.9994
       (small), where the encoder lane gives 0.9999 and 0.9998.
     - sources of 2026-12-22
     - ``make test-slow`` (``decoder_rates_dense``, ``decoder_rates_throughput``, ``decoder_rates_refine`` and
       ``encoder_rates_refine`` of ``test_lane_cases``), 2026-12-22
   * - forward transform
     - Large build 2.000 at L = 1 and 1.714 at L = 4 at 2048 columns (1.99 and 1.60 at 16 columns), counted up to the
       last input beat. A segment at L = 4 takes 49,221 cycles up to the last output beat (about 1.33 samples per
       clock). Small build 0.998 to 1.000 at L = 1 and 0.81 to 0.86 at L = 4.
     - sources of 2026-12-20
     - ``make test`` (``test_fwd_dwt``), 2026-12-20
   * - inverse transform
     - Large build 1.573 to 1.879 at 2048 columns, 1.516 to 1.838 at 128 and 1.039 to 1.575 at 16. Small build 0.855
       to 0.940 at 1024 columns and 0.669 to 0.855 at 16. Both filters give the same rate.
     - sources of 2026-12-20
     - ``make test`` (``test_inv_dwt``), 2026-12-20
   * - read DMA
     - 0.987 sample groups per clock at a read latency of 100 cycles.
     - sources of 2026-12-20
     - ``make test`` (``test_read_dma``), 2026-12-20
   * - decoder front end
     - No clock in which a lane waits with no part offered, or with an empty buffer in mid-part, on the four
       throughput segments of either build, through the 64-beat stream port and with room for 16 bursts.
     - sources of 2026-12-22
     - ``make test-slow`` (``lane_feed_port`` and ``lane_feed_wide`` of ``test_dec_front``), 2026-12-22

The forward transform holds its input for 5,477 of the 49,221 cycles of a segment at L = 4 and 2048 columns (large
build) and for 5,482 of 46,532 at 1024 columns (small build), because the output port carries one beat per clock and
level 1 alone fills it. ``test_fwd_keeps_up`` is a strict xfail for this. The inverse transform's lower rate at L = 4
comes from its level-1 engine, which starts only after the shared engine has produced the first LL rows of every
coarser level.

Synthesis
---------

``make synth`` runs ``syn/run.sh design <build>`` for both builds. It synthesizes the top with its fifteen units as
black boxes to find the parameters of every unit instance, synthesizes each unit variant alone in the OpenROAD flow on
ASAP7, and links the unit netlists under the top for one timing run, because the whole top does not fit the machine's
memory in one synthesis. OpenSTA times every netlist at 480 MHz with ``syn/constraint.sdc`` at the slow (WC) and fast
(BC) corners. Before placement the reset is not timed, and high-fanout nets are buffered as placement would buffer
them. ABC maps with the flow's area script, because the speed script had not finished the large decoder front end
after 2 h 21 min.

Both builds' rows are of the sources of 1468b20, whose RTL is the shipped RTL (2026-12-23, ``syn/run.sh design
<build>``), with the port budgets of 63f3a5b in the SDC. The small build took 54 min with three units at a time and a
peak of 3.4 GB. For the large build, 14 of its 18 unit variants were synthesized ahead of the run by the flow command
that the run itself uses, two at a time, and the run reused them (``ICU_SYN_REUSE=1``). It took 88 min with a peak of
8.7 GB. Both shared the machine with layouts and CI. Slack is in ps. Cells include the RAM macros, and the linked
top's logic cells are its cells less its macros.

.. list-table::
   :header-rows: 1
   :widths: 22 6 9 8 6 10 7 7 7 7

   * - Unit
     - Build
     - Cells
     - Flip-flops
     - Macros
     - Macro bits
     - WC setup
     - WC hold
     - BC setup
     - BC hold
   * - ``icu_dec_front`` with one decoder lane
     - small
     - 154,568
     - 14,975
     - 45
     - 348,160
     - 182.1
     - 46.3
     - 236.2
     - 11.8
   * - ``icu_enc_lane``
     - small
     - 129,560
     - 15,618
     - 48
     - 393,216
     - 112.9
     - -6.0
     - 357.2
     - -6.0
   * - ``icu_inv_dwt``
     - small
     - 97,746
     - 18,577
     - 82
     - 614,720
     - 303.0
     - 39.3
     - 412.7
     - 10.8
   * - ``icu_fwd_dwt``
     - small
     - 97,704
     - 14,393
     - 51
     - 393,216
     - 462.8
     - 59.5
     - 686.9
     - 11.2
   * - ``icu_tree_writer``
     - small
     - 27,478
     - 4,839
     - 46
     - 286,720
     - 57.9
     - 55.6
     - 375.8
     - 10.9
   * - ``icu_assembler``
     - small
     - 11,584
     - 977
     - 0
     - 0
     - 168.7
     - 55.6
     - 507.6
     - 43.2
   * - ``icu_read_dma``
     - small
     - 24,652
     - 3,028
     - 9
     - 36,864
     - 225.5
     - 55.6
     - 361.2
     - 10.8
   * - ``icu_write_dma``
     - small
     - 31,137
     - 5,636
     - 4
     - 5,888
     - 353.8
     - -6.0
     - 492.8
     - -6.0
   * - ``icu_job_queue``
     - small
     - 9,141
     - 1,847
     - 0
     - 0
     - 224.9
     - 26.6
     - 278.2
     - 36.1
   * - ``icu_scheduler``
     - small
     - 26,851
     - 3,279
     - 0
     - 0
     - 197.4
     - 57.2
     - 238.3
     - 43.2
   * - ``icu_regs``
     - small
     - 3,536
     - 479
     - 0
     - 0
     - 388.8
     - 41.0
     - 443.5
     - 42.9
   * - ``icu_coef_store``
     - small
     - 3,535
     - 254
     - 88
     - 2,179,072
     - 314.3
     - 26.6
     - 494.6
     - 36.1
   * - ``icu_recon_store``
     - small
     - 25,769
     - 1,059
     - 260
     - 2,129,920
     - 315.9
     - -6.0
     - 452.7
     - -6.0
   * - ``icu_quality``
     - small
     - 2,094
     - 183
     - 0
     - 0
     - 428.8
     - 55.6
     - 452.5
     - 43.2
   * - ``icu_sample_pack``
     - small
     - 3,345
     - 584
     - 0
     - 0
     - 365.2
     - 77.9
     - 577.1
     - 50.9
   * - linked top
     - small
     - 648,714
     - 85,728
     - 633
     - 6,387,776
     - 369.0
     - 47.3
     - 727.8
     - 10.8
   * - ``icu_dec_front`` with four decoder lanes
     - large
     - 480,268
     - 45,190
     - 116
     - 868,352
     - 193.9
     - 46.3
     - 236.2
     - 11.6
   * - ``icu_enc_lane``, lane 0
     - large
     - 72,290
     - 8,845
     - 24
     - 196,608
     - 114.2
     - -6.0
     - 439.0
     - -6.0
   * - ``icu_enc_lane``, lane 1
     - large
     - 72,497
     - 8,845
     - 24
     - 196,608
     - 82.2
     - -6.0
     - 453.2
     - -6.0
   * - ``icu_enc_lane``, lane 2
     - large
     - 72,478
     - 8,845
     - 24
     - 196,608
     - 4.9
     - -6.0
     - 445.8
     - -6.0
   * - ``icu_enc_lane``, lane 3
     - large
     - 72,002
     - 8,845
     - 24
     - 196,608
     - 15.4
     - -6.0
     - 453.2
     - -6.0
   * - ``icu_inv_dwt``
     - large
     - 107,953
     - 19,040
     - 161
     - 1,298,432
     - 272.4
     - 54.3
     - 412.7
     - 10.8
   * - ``icu_fwd_dwt``
     - large
     - 120,088
     - 17,157
     - 96
     - 786,432
     - 413.5
     - 59.5
     - 678.4
     - 11.6
   * - ``icu_tree_writer``
     - large
     - 32,744
     - 5,597
     - 68
     - 671,744
     - 57.2
     - 55.6
     - 375.8
     - 12.6
   * - ``icu_assembler``
     - large
     - 12,534
     - 1,018
     - 0
     - 0
     - 142.0
     - 62.0
     - 496.7
     - 43.2
   * - ``icu_read_dma``
     - large
     - 24,696
     - 3,106
     - 9
     - 36,864
     - 271.8
     - 55.6
     - 361.8
     - 10.8
   * - ``icu_write_dma``
     - large
     - 31,137
     - 5,636
     - 4
     - 5,888
     - 353.8
     - -6.0
     - 492.8
     - -6.0
   * - ``icu_job_queue``
     - large
     - 9,123
     - 1,847
     - 0
     - 0
     - 224.9
     - 26.6
     - 278.2
     - 36.1
   * - ``icu_scheduler``
     - large
     - 26,874
     - 3,281
     - 0
     - 0
     - 196.6
     - 57.2
     - 238.3
     - 43.2
   * - ``icu_regs``
     - large
     - 3,561
     - 479
     - 0
     - 0
     - 388.8
     - 55.6
     - 443.5
     - 43.4
   * - ``icu_coef_store``
     - large
     - 10,784
     - 1,149
     - 176
     - 4,358,144
     - 263.4
     - 26.6
     - 481.2
     - 36.1
   * - ``icu_recon_store``
     - large
     - 66,326
     - 3,739
     - 528
     - 4,259,840
     - 303.7
     - -6.0
     - 452.2
     - -6.0
   * - ``icu_quality``
     - large
     - 7,100
     - 323
     - 0
     - 0
     - 342.4
     - 57.2
     - 409.9
     - 43.2
   * - ``icu_sample_pack``
     - large
     - 3,788
     - 583
     - 0
     - 0
     - 304.1
     - 77.9
     - 553.5
     - 50.9
   * - linked top
     - large
     - 1,226,257
     - 143,525
     - 1,254
     - 13,072,128
     - 350.1
     - 47.3
     - 727.8
     - 10.8

Every unit and both linked tops meet 480 MHz at WC before placement. The linked tops have +369.0 ps (small) and
+350.1 ps (large) of setup slack at WC and +10.8 ps of hold slack at BC. Their worst paths run in the encoder lanes
from ``u_control.sort`` or ``u_control.phase`` into ``u_control.position`` (logic depth 53 and 54). Alone,
``icu_enc_lane``, ``icu_write_dma`` and ``icu_recon_store`` miss hold by 6.0 ps at both corners. The figure is the RAM
macros' 50 ps hold time against the SDC's minimum input delay of 44 ps on an input port wired straight to a macro pin,
and hold repair in layout buffers such paths. The linked tops, where a neighbour's register drives these pins, keep
their hold slack.

Units that are not laid out must keep at least 200 ps of setup slack at WC before placement, because the units laid
out with port delays from the ideal clock edge lost 9 to 383 ps between synthesis and route. Two units keep less,
both on port paths:

- ``icu_enc_lane`` (+112.9 ps small, +4.9 ps to +114.2 ps for the four large lanes), from the coefficient store's
  maximum-plane port ``cr_dmax`` through the visit's split decision into the state search's summary. The search bit
  is set in the clock in which the split is decided, so the path cannot be cut at the port without a change of the
  visit. The lane takes its release pointer from the stream assembler into a register, which removed the earlier
  worst path (-57.2 ps, ``buffer_release`` into the emit queue).
- ``icu_dec_front`` (+182.1 ps small, +193.9 ps large), from the byte count of the stream body into
  ``bytes_consumed`` and from ``strm_cmd_ready`` into the count of issued read commands. The job's settings are taken
  into registers at the start, which removed the earlier worst path (-89.0 ps, ``cfg_length`` into the header
  check's body limit).

Of the units laid out whole, ``icu_tree_writer`` (+57.9 ps small, from ``cfg_levels`` into the block count),
``icu_assembler`` (+168.7 ps small, +142.0 ps large, ``lane_part_bits`` to ``lane_part_ready``) and
``icu_scheduler`` (+197.4 ps small) keep less than 200 ps before placement. The inverse transform holds a beat behind
its output register, so ``out_ready`` reaches only that register and a flag (+303.0 ps small, against +189.2 ps
before).

The minimum input delay of 44 ps in the SDC is the earliest arrival from a register of another unit in the small
linked top, at a register data pin (the register block's descriptor ring base into the job queue's fetch address,
44.0 ps at BC). The earliest at a RAM macro pin is 74.6 ps (the sample packer into the write DMA's buffer). Both are
before placement with ideal clocks (``syn/run.sh arrival small``). Earlier runs used 74 ps, the macro-pin figure
alone.

Both builds miss the design's area budget for logic outside the RAM macros:

.. list-table::
   :header-rows: 1

   * - Build
     - Logic cells
     - Budget
     - Sources
     - Command, date
   * - small
     - 648,081
     - 300,000
     - 1468b20
     - ``syn/run.sh design small``, 2026-12-23
   * - large
     - 1,225,003
     - 700,000
     - 1468b20
     - ``syn/run.sh design large``, 2026-12-23

No unit was redesigned for area. A run that keeps the hierarchy (``syn/run.sh breakdown <unit> <build>``, sources of
2026-12-21 and 2026-12-22) places most of the generic cells in the decoder's visit (79.6% of the small decoder front
end, and most of the four lanes that take 96.5% of the large one), the encoder's two searches (77.1% of the small
lane and 67.9% of large lane 0) and the column engines of both transforms (about half of each inverse transform and
69% of each forward transform).
The decoder lane's summary read-ahead raised ``icu_dec_front`` from 125,106 to 152,336 cells on the small build and
from 368,669 to 474,365 on the large build (``syn/run.sh synth icu_dec_front <build>``, sources of 2026-12-21).

The encoder lane keeps its search maps in flip-flops because the two-level summary in RAM missed 480 MHz. Its best
attempt gave 91,569 cells, 7,877 flip-flops and 50 macros with WC setup of -267.8 ps at a logic depth of 65, from a
register of the decision stage through the state search's choice of lines into its second-level bits
(``syn/run.sh synth icu_enc_lane small``, sources of 2026-12-21).

Layout
------

``make pnr`` runs the stock OpenROAD flow on ASAP7 through detailed route at 480 MHz, from ``syn/config.mk`` and
``syn/constraint.sdc``, with the RAM macros placed. It lays out each unit of ``PNR_UNITS`` whole with the small
build's parameters, and each block of ``PNR_REDUCED`` with its ``PNR_PARAMS_<module>``. ``syn/report.py --layout``
then fails on a missing report, an unparsed line or a flow that stopped early. ``ICU_PNR_STOP=grt`` ends a run after
global route and ``ICU_PNR_RESUME=1`` carries it on from the stages already built. Detailed routes need 7 to 18 GB, so
they take turns on one lock (``/tmp/icu_detail_route.lock``).

The whole top is not laid out. About 60,000 cells take 18 GB in layout, and these machines have 24 GB.

A path between two units has one cycle less the skew allowance of 50 ps, and the SDC splits it at the boundary.
Every data input has a maximum delay of half the cycle and a minimum of 44 ps, and every output a maximum of half the
cycle and a minimum of 0 ps, counted from the clock edge at the neighbouring unit's registers. A net on a
combinational path through a unit crosses more than one boundary, so its ports take their arrivals from
``syn/port_budgets.tcl`` instead. That table is written by ``syn/run.sh budgets small`` after ``syn/run.sh design
small``: each unit on such a path gets its own delay from the small build's synthesis and an equal share of the rest
of the cycle, and the step fails where a path through a unit does not fit. Up to clock tree synthesis the clock is
ideal. From clock tree synthesis on, ``syn/cts_ports.tcl`` refers every port delay to the clock pin of the register
or macro nearest the unit's mean insertion delay at both corners, and moves only the input minimum 50 ps earlier and
the output maximum 50 ps later, so the skew allowance is charged once at hold and once at setup on every boundary.
This happens before the hold repair that follows clock tree synthesis. The flow keeps the ideal-edge delays in
``ideal_port_delays.sdc`` in the unit's objects folder, and every later SDC it writes (``4_cts.sdc`` to
``6_final.sdc``) carries the referred ones. Referred to the ideal edge, an input path was credited with the whole
insertion delay at setup and charged it at hold, and hold repair made up the difference with buffers
(9,865 buffers and 14.6% more cell area in ``icu_write_dma``).

Port paths after clock tree synthesis
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One input path and one output path of ``icu_quality`` (sources a7ad0d9) show the referred delays reaching the port
paths. Both were reported by OpenSTA on the unit's clock-tree database, with propagated clocks and placement
parasitics, once with the ideal-edge delays and once with the referred ones. The netlist is the same in both,
including the hold buffers that the flow inserted against the referred delays (``hold139`` on the input path). The
reference pin is ``sum_low_reg[2]$_SDFFE_PP0P_/CLK``. Clock latencies are the clock's arrival at the launching and
capturing ends, where the referred delays put the neighbour's register on the reference pin. Times are in ps.

.. list-table::
   :header-rows: 1
   :widths: 26 12 12 10 10 10 10 10

   * - Path
     - Check
     - Port delays
     - Launch clock
     - Capture clock
     - Arrival
     - Required
     - Slack
   * - ``dec_data[0]`` to ``dec_reg[0]$_DFFE_PP_/D``
     - setup, WC
     - ideal edge
     - 0.0
     - 120.3
     - 693.1
     - 2188.4
     - 1495.4
   * -
     -
     - referred
     - 129.3
     - 120.3
     - 772.4
     - 2188.4
     - 1416.0
   * -
     - hold, BC
     - ideal edge
     - 0.0
     - 80.8
     - 80.3
     - 90.5
     - -10.2
   * -
     -
     - referred
     - 63.8
     - 80.8
     - 94.1
     - 90.5
     - 3.6
   * - ``max_reg[0]$_SDFFE_PP0P_/CLK`` to ``max_error[0]``
     - setup, WC
     - ideal edge
     - 128.1
     - 0.0
     - 273.6
     - 1458.1
     - 1184.5
   * -
     -
     - referred
     - 128.1
     - 129.3
     - 273.6
     - 1537.4
     - 1263.8
   * -
     - hold, BC
     - ideal edge
     - 62.9
     - 0.0
     - 126.7
     - 0.0
     - 126.7
   * -
     -
     - referred
     - 62.9
     - 63.8
     - 126.7
     - 13.8
     - 112.9

The referred input delay launches at the reference pin's clock arrival, so the input path's arrival moves later by
that arrival less 50 ps (79.3 ps at WC setup, 13.8 ps at BC hold). The output path's required time moves later by the
same amount, and its hold check now charges the 50 ps allowance. The input path's hold check, which the ideal edge
fails by 10.2 ps, passes by 3.6 ps. The reports were made from ``$ICU_BUILD_DIR/syn`` with ``openroad -no_init -exit``
on these commands, once with each SDC:

.. code-block:: tcl

   define_corners WC BC
   # read_liberty -corner WC for every file of the flow's WC_LIB_FILES, and likewise for BC
   read_db results/asap7/icu_quality/small/4_cts.odb
   read_sdc objects/asap7/icu_quality/small/ideal_port_delays.sdc
   # the referred delays: read_sdc results/asap7/icu_quality/small/4_cts.sdc
   set_propagated_clock [all_clocks]
   source $env(FLOW_HOME)/platforms/asap7/setRC.tcl
   estimate_parasitics -placement
   report_checks -corner WC -path_delay max -from [get_ports {dec_data[0]}] -format full_clock_expanded
   report_checks -corner BC -path_delay min -from [get_ports {dec_data[0]}] -format full_clock_expanded
   report_checks -corner WC -path_delay max -to [get_ports {max_error[0]}] -format full_clock_expanded
   report_checks -corner BC -path_delay min -to [get_ports {max_error[0]}] -format full_clock_expanded

Three set-up files deal with problems met in the unit runs:

- ``syn/macro_rows.tcl`` places the macros of the two RAM stores in rows of one type around clock channels, with the
  clock pins along each channel. With the default placement the coefficient store's clock reached the macros 2.5 to
  2.9 ns after the port, and hold repair failed at -2,122.6 ps.
- ``syn/pdn_asap7.tcl`` adds M5 stripe pairs over every ``fakeram_512x8`` of the tree writer. This macro is 4.18 µm
  wide, narrower than the 5.4 µm pitch of the platform's stripes, so a macro placed between two pairs gets no supply
  (PDN-0232).
- ``syn/hold_buffers.tcl`` raises the hold repair's buffer limit from 20% to 50% of the instances for the write DMA
  and the tree writer.

Layout runs
~~~~~~~~~~~

Every row was laid out with ``syn/run.sh pnr <unit> small`` on the small build's parameters, or on the reduced block's
``PNR_PARAMS_<module>``, with the port delays referred to the clock tree. The Sources column gives the commit of the
RTL, and the Set-up column the commit of ``syn/constraint.sdc``, ``syn/cts_ports.tcl`` and ``syn/config.mk``. Area is
the placed area of cells and macros in µm² and its share of the core. Slack is the worst after route in ps at each
corner, read by ``syn/report.py``, and a passing row has no negative total. The insertion delay is the mean clock
arrival in ps at the clock pins of registers and macros after route, WC / BC. Peak memory and run time are those of
the flow's own stages, synthesis included, with four threads (eight for ``icu_quality`` and for the runs on 63f3a5b, which shared the machine with
two syntheses and CI), and leave out the time spent waiting for another detailed route. The runs on 63f3a5b
had the port budgets of that commit, which differ from the shipped ``syn/port_budgets.tcl`` by up to 109 ps
(``out_ready`` of ``icu_inv_dwt`` and ``inv_out_ready`` of ``icu_scheduler``) since the inverse transform's
output register.

.. list-table::
   :header-rows: 1
   :widths: 12 6 6 7 5 6 5 6 5 4 5 8 5 7 13

   * - Unit
     - Sources
     - Set-up
     - Area
     - Use
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Unrouted nets
     - Insertion delay
     - Peak memory
     - Run time
     - Result
   * - ``icu_regs``
     - e4771db
     - c15d3e4
     - 512.0
     - 43%
     - 185.7
     - 11.8
     - 396.7
     - 1.3
     - 0
     - 0
     - 156.0 / 78.2
     - 2.6 GB
     - 7 min 56 s
     - pass. The first attempt, on 037599b, missed setup by 92.0 ps at WC and 69.9 ps at BC from ``rst_n`` to
       ``s_apb_pready``, a path through the unit that the port budgets of that set-up did not cover (WC hold +15.2 ps,
       BC hold +2.7 ps, no DRC violation, 9 min 03 s, 2.6 GB).
   * - ``icu_quality``
     - e4771db
     - d291e94
     - 275.0
     - 43%
     - 252.3
     - 6.4
     - 315.6
     - 15.8
     - 0
     - 0
     - 126.1 / 54.7
     - 1.9 GB
     - 3 min 03 s
     - pass. An attempt on 037599b also passed (WC setup +251.3 ps, BC hold +0.8 ps).
   * - ``icu_sample_pack``
     - e4771db
     - 037599b
     - 495.0
     - 42%
     - 186.4
     - 36.6
     - 499.4
     - 14.7
     - 0
     - 0
     - 138.2 / 70.2
     - 2.5 GB
     - 5 min 32 s
     - pass. The later set-up lowers only the maximum delay of ``rst_n``.
   * - ``icu_job_queue``
     - 63f3a5b
     - 63f3a5b
     - 1,473.0
     - 44%
     - 140.7
     - 7.6
     - 213.0
     - -2.9
     - 0
     - 0
     - 170.0 / 94.9
     - 5.1 GB
     - 64 min 43 s
     - fail after one attempt. BC hold misses by 2.9 ps (total -4.1 ps) from ``desc_data[36]`` into the
       descriptor register. The set-up of 7fe667c repairs its hold to 20 ps, and the second attempt with it had not
       reached detailed route when the layout runs ended.
   * - ``icu_assembler``
     - e4771db
     - 037599b
     - 1,492.0
     - 41%
     - 68.2
     - 18.9
     - 458.2
     - 4.4
     - 0
     - 0
     - 164.0 / 94.1
     - 4.5 GB
     - 21 min 17 s
     - pass. The worst path is the one through the unit, ``lane_part_bits[1]`` to ``lane_part_ready``. The later set-up
       lowers only the maximum delay of ``rst_n``.
   * - ``icu_read_dma``
     - 63f3a5b
     - 63f3a5b
     - 5,326.0
     - 42%
     - 178.3
     - 16.5
     - 278.0
     - 3.5
     - 0
     - 0
     - 261.1 / 155.2
     - 10.3 GB
     - 91 min 57 s
     - pass. The worst path runs from ``m_axi_arready`` into the row registers of requester port 2.
   * - ``icu_scheduler``
     - 63f3a5b
     - 63f3a5b
     - 3,416.0
     - 42%
     - 52.0
     - 11.9
     - 161.8
     - 0.6
     - 0
     - 0
     - 198.7 / 118.4
     - 9.6 GB
     - 104 min 51 s
     - pass
   * - ``icu_tree_writer``
     - a7ad0d9
     - c21bc68
     - 14,670.0
     - 41%
     - 340.4
     - 22.6
     - 833.2
     - -1.1
     - 0
     - 0
     - 338.5 / 201.1
     - 13.0 GB
     - 49 min 33 s
     - fail after two attempts. BC hold misses by 1.1 ps from ``ev_low_reg[3]`` into the write data of a pairing RAM
       (``fakeram_512x8``). The first attempt, on 1cdeb35, missed BC hold by 54.8 ps at the child tables' read
       enables (WC setup +308.4 ps, 13.1 GB, 69 min), and the row above one line of pairing RAMs had no VDD
       connection (PSM-0069). The second has the row and clock tree settings of ``syn/config.mk``.
   * - ``icu_write_dma``
     - 63f3a5b
     - 63f3a5b
     - 5,002.0
     - 42%
     - 95.3
     - 18.5
     - 464.9
     - -17.1
     - 0
     - 0
     - 261.5 / 154.2
     - 11.6 GB
     - 101 min 41 s
     - fail after one attempt. BC hold misses by 17.1 ps (total -1,882.1 ps) from ``smp_data`` into the write data of
       the row buffer RAM (``fakeram_32x46``). A second attempt was not run before the layout runs ended.
   * - ``icu_coef_store``
     - e4771db
     - d291e94
     - 94,235.0
     - 71%
     - 16.7
     - 16.9
     - 313.4
     - -8.8
     - 0
     - 0
     - 276.6 / 176.8
     - 9.4 GB
     - 45 min 57 s
     - fail after two attempts. BC hold misses by 8.8 ps (total -21.2 ps) from ``wr_maxplane[6]`` into the write data of
       a maximum-plane RAM (``fakeram_512x8``), and the final report stopped on PSM-0069, because 35 edge-row cells at
       x = 31.968 µm have no VDD connection, so the figures were read by ``syn/run.sh report`` with the SDC of the fill
       stage. The cells lay in short rows across the pin gaps where the two kinds of macro row meet, and a pin-gap column
       of each coefficient row began on a VSS stripe. The set-up of a6a7592 removes those rows, centres the pin gaps on
       stripe pairs and repairs hold to 20 ps. The second attempt with it was run to global route (``ICU_PNR_STOP=grt``):
       every row of its placement reaches VDD and VSS, and it has -0.3 ps of WC setup at one endpoint
       (``wr_quad[116]`` into the write data of a coefficient RAM), +57.6 ps WC hold, +274.9 ps BC setup and +20.8 ps BC
       hold. Its detailed route was not run.
   * - ``icu_recon_store``
     - ab86c73
     - ab86c73
     -
     -
     -
     -
     -
     -
     -
     -
     -
     - 2.8 GB
     - not run to route
     - fail after two attempts. The second reached global route with ``ICU_PNR_STOP=grt`` and no overflow on any
       layer, and every row of its placement reaches VDD and VSS. After clock tree synthesis it missed WC setup by
       221.7 ps at 799 endpoints, from the read-address input ports into the read addresses of the 260 macros. Its
       detailed route was not run. The first attempt, on a7ad0d9 with the set-up of 1cdeb35, had -2.7 ps at WC after
       global route and was stopped in its second detailed route iteration at 18.1 GB with 14,448 violations left.
   * - ``icu_inv_col`` (reduced)
     - a7ad0d9
     - 1cdeb35
     - 9,384.0
     - 42%
     - 640.8
     - 20.9
     - 1,078.6
     - 3.3
     - 0
     - 0
     - 289.0 / 176.5
     - 10.8 GB
     - 40 min 07 s
     - pass
   * - ``icu_enc_lane`` at 128 columns (reduced)
     - aed5de3
     - c21bc68
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     - not finished. The run reached global route (setup slack +157.8 ps at WC) and the detailed route was not
       started before the layout runs ended.
   * - ``icu_fwd_col`` (reduced)
     - a7ad0d9
     - 1cdeb35
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     - not finished. The run reached global route (setup slack +328.2 ps at WC) and the detailed route was not
       started before the layout runs ended.
   * - ``icu_dec_summary_kind`` (reduced)
     - aed5de3
     - c21bc68
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     - not finished. The run reached global route (setup slack +0.7 ps at WC) and the detailed route was not started
       before the layout runs ended.

With the port budgets that compose, the detailed route of ``icu_tree_writer`` was stopped for memory at 13.3 GB, 30%
through its first iteration, and the four reduced blocks reached global route only, because detailed routes run one
at a time. Their setup slack at WC after global route is +69.4 ps (``icu_fwd_col``), +2.1 ps (``icu_enc_lane``),
-7.9 ps (``icu_dec_summary_kind``) and +194.5 ps (``icu_inv_col``). The encoder lane at 128 columns has not been laid
out since its lane buffer took the release pointer into a register. No unit was changed by an ECO or metal change:
every unit whose RTL changed is laid out again from its sources.

Reduced blocks
~~~~~~~~~~~~~~

Each of the four units past 40,000 cells is laid out as one of its sub-blocks or at fewer columns. A sub-block alone
sees its neighbours only through the SDC's port budgets, so a path across its boundary is timed against half the
cycle at each end, or the arrivals of ``syn/port_budgets.tcl`` on a path through the block. Every path of the whole unit that a reduced run shortens or leaves out keeps more than 200 ps of
setup slack before placement (section Synthesis).

.. list-table::
   :header-rows: 1
   :widths: 14 18 22 46

   * - Unit
     - Laid out
     - Parameters
     - Left out or shortened
   * - ``icu_inv_dwt``
     - ``icu_inv_col``, the column engine of the level-1 engine
     - ``NODE_BITS=27 FIRST_LEVEL=1 CONTEXTS=1 CONTEXT_BITS=1 KIND_BITS=11 BYPASS=0``
     - The coefficient fetch, the row engine, the shared engine and the tree address stage. The unit's worst path
       (``yr_quad`` into the write data of a coefficient fetch RAM, +736.9 ps) is left out.
   * - ``icu_enc_lane``
     - the whole lane at 128 columns
     - ``MAX_COLUMNS=128``
     - Each search holds 256 words per map instead of 2,048, so its choice among chunks is shorter. The unit's worst
       path (``u_control.sort`` to ``u_control.position``, depth 49, +316.9 ps) is shortened to depth 39.
   * - ``icu_fwd_dwt``
     - ``icu_fwd_col``, the column engine of the level-1 engine
     - ``FIRST_LEVEL=1 LAST_LEVEL=1 NODE_BITS=25 COEF_BITS=18``
     - The row engine, the pack stage, the shared engine, the input hold and the output register. The unit's worst
       path (the level-1 pack stage's entry count to ``in_ready``, +831.4 ps on b6ef105) is left out.
   * - ``icu_dec_front``
     - ``icu_dec_summary_kind``, the sorting summary of the decoder lane
     - ``CHUNKS=32 CHUNK_BITS=5 ROW_BITS=64 GROUPS=3 INIT=0 CLEARS=1 DEPTH=12 SPARE=10 AHEAD=2``
     - The decision stage, the visit and its search, the other four summaries, the header check, bit reader, fetch
       and update stages. The worst register path of the unit ends in this summary and starts at its ports here.

Only the whole decoder lane holds the front end's worst path at full logic depth, and it stays past 30,000 cells at
any column count (87,552 cells at 32 columns, ``syn/run.sh synth icu_dec_lane small MAX_COLUMNS=32``, sources
b6ef105), so the summary in which that path ends is laid out at full size instead.

Gate-level checks
-----------------

``make gate`` simulates the small build's linked netlist from ``syn/run.sh design small`` in Icarus on the platform's
``*RVT*.v`` and ``empty.v`` cell models. The RAM macros are simulated by the RTL's own RAM models, because the
platform's RAM models OR each written word into the old one. A missing tool, netlist or cell model, a crash or a
watchdog stop fails the run.

forward transform (``dv/gate/icu_gate_fwd_tb.v``)
   The unit netlist of ``icu_fwd_dwt`` runs alone through 16 cycles of reset, 400 idle cycles and one 9/7 segment of
   32 by 16 at three levels. ``out_valid``, ``in_ready`` and ``done`` must be known in every cycle, and the 512 beats
   must carry no X.

reset check (``dv/gate/icu_gate_reset_tb.v``)
   The whole netlist runs from X through register accesses and idle cycles. Every AXI valid and ready output,
   ``PREADY``, ``PSLVERR`` and ``irq`` must be known in every cycle after reset.

top-level test (``dv/gate/test_gate.py``)
   One 32 by 16 texture segment, 9/7 at three levels, is cut at 200 bytes with decode-back, with a watchdog of 20,000
   cycles. The record, the stream and the decode-back error are checked against the model.

The reset check always starts from X. The forward transform check and the top-level test start with every flip-flop
of the netlist at 0 (``GATE_START=zero``, the default), while the RAM words and the testbench inputs start X.
``GATE_START=x`` runs them from X. For the start from 0, ``dv/gate/run.py`` compiles a copy of the library's
flip-flop primitive ``altos_dff`` with an initial value of 0. The copy also holds its state when its data input
changes while the clock is still X, because the library's table turns the state X then, which at time 0 would undo
the start.

Start from 0
~~~~~~~~~~~~

From X, the top-level test ran into its watchdog with no record written and no X on a handshake the testbench reads.
The stop was laid at one unit by bisection: ``dv/gate/run.py --checks unit --units <unit> --start x`` places one
unit's netlist in the RTL top, keeps the other units as RTL and runs the same job from X. The RTL alone
(``--checks rtl``) and 14 of the 15 unit netlists finish the job in 4,062 cycles. With the netlist of
``icu_fwd_dwt`` the job stops at the watchdog, and the forward transform check alone fails with ``in_ready`` X in
cycle 483 after reset, after 80 of the 512 samples.

A dump of that unit's nets shows exactly one flip-flop that the RTL resets still X after reset: bit 0 of the level-1
pass count of the first engine (``u_first.next_pass_reg[1][0]`` in ``icu_fwd_engine``). Its synchronous reset and
its increment are mapped so that the bit reaches its own D input both directly and through a NOR2, and the cell
models give X where the function is 0:

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Cell
     - Inputs in reset
     - Output
   * - NOR2x1 ``_145714_``
     - A = ``next_pass_reg[1][0]`` (X), B = ``_079277_`` (0)
     - X
   * - AOI21x1 ``_145715_``, the flip-flop's D input
     - A1 = ``next_pass_reg[1][0]`` (X), A2 = ``_050154_`` (1), B = ``_145714_`` (X)
     - X, where the function is 0

The bit stays X through reset and through each segment start, which clears the count by the same logic. Once the count
is incremented its upper bits turn X too, and after the fifth row of a segment (80 samples at 16 columns) the pass
choice and with it ``in_ready`` turn X. In the top the job then stalls. With the D input forced to 0 for one clock in
reset and every other flip-flop still from X, the forward transform check passed and the job with the netlist of
``icu_fwd_dwt`` finished in 4,062 cycles. The RTL resets this count, so the X comes from the cell models where the bit
and its inverse reconverge, and no RTL was changed. Which flip-flop is mapped this way can differ from one synthesis
run to the next.

Results
~~~~~~~

The release's netlist is that of ``syn/run.sh design small`` on the sources of 1468b20, the shipped RTL (section
Synthesis). ``make gate`` with ``GATE_NETLIST`` at a copy of it passed all three checks on 2026-12-23 in 27 min 41 s
with a peak of 6.9 GB, almost all of it the Icarus compile of the whole netlist, on a machine shared with layouts:

.. list-table::
   :header-rows: 1
   :widths: 18 10 52 20

   * - Check
     - Start
     - Result
     - Run time
   * - forward transform
     - 0
     - PASS. Handshakes known in each of the 1,298 cycles after reset, 512 beats, ``done`` 300 cycles after the last
       sample.
     - 80 s
   * - reset check
     - X
     - PASS. Every control output known from reset cycle 2 of 16 and in each of the 612 cycles after reset.
     - 448 s
   * - top-level test
     - 0
     - PASS. The encode job with decode-back matches the model.
     - 1,131 s

The netlist of the sources of ab86c73, whose RTL differs only in the three units with registered ports, passed the
same three checks on the same day (``make gate``, 65 min 23 s on a more loaded machine).

The bisection and the runs below are of the netlist of ``syn/run.sh design small`` on the sources of 295b452
(2026-12-22, 37 min with one unit at a time, peak 3.5 GB), whose RTL is that of main at a7ad0d9. Its summary gives
648,412 cells, of which 647,779 are logic cells outside the RAM macros, and the linked top meets 480 MHz with
+371.0 ps of setup slack at WC and +10.8 ps of hold slack at BC. The run ends in FAIL because the build misses its
area budget.

.. list-table::
   :header-rows: 1
   :widths: 18 10 38 14 20

   * - Check
     - Start
     - Result
     - Run time, memory
     - Command, date
   * - forward transform
     - 0
     - PASS. Handshakes known in each of the 1,298 cycles after reset, 512 beats, ``done`` 300 cycles after the last
       sample.
     - 39 s
     - ``make gate`` with ``GATE_NETLIST`` at a copy of the linked netlist, 2026-12-22
   * - reset check
     - X
     - PASS. Every control output known from reset cycle 2 of 16 and in each of the 612 cycles after reset.
     - 160 s
     - the same run
   * - top-level test
     - 0
     - PASS. Job 0x101 with status 0x00, 200 bytes, maximum error 293 and squared error 4,632,354 as the model
       gives, in 4,062 cycles.
     - 593 s, 6.9 GB for the three checks (13 min 14 s)
     - the same run
   * - top-level test, one unit's netlist in the RTL top
     - X
     - PASS with each unit but ``icu_fwd_dwt``, in 4,062 cycles
     - 16 s to 200 s, up to 1.7 GB
     - ``dv/gate/run.py --checks unit --units <unit> --start x --watchdog 20000``, 2026-12-22
   * - the same with ``icu_fwd_dwt``
     - X
     - FAIL. The watchdog stopped the run after 20,000 cycles with no record written.
     - 641 s, 1.1 GB
     - the same command
   * - the same with ``icu_fwd_dwt``
     - 0
     - PASS in 4,062 cycles
     - 102 s, 1.1 GB
     - the same command with ``--start zero``
   * - forward transform
     - X
     - FAIL. ``in_ready`` X in cycle 483 after reset, 80 of 512 samples taken.
     - 34 s, 1.0 GB
     - ``dv/gate/run.py --checks fwd``, 2026-12-22
   * - top-level test on the RTL
     - X
     - PASS in 4,062 cycles
     - 16 s
     - ``dv/gate/run.py --checks rtl --watchdog 20000``, 2026-12-22
   * - top-level test, Verilator
     - random
     - Not run to a result. On the netlist of 2026-12-21, Verilator held 6.3 GB on the flat netlist without
       finishing verilation and was stopped by the kernel, and in hierarchical mode the encoder lane's block reached
       4.7 GB before it was stopped.
     -
     - ``dv/gate/run.py --checks test``, 2026-12-21

The runs with the forced D input were made by hand on a copy of the top and are not part of ``make gate``. The whole
netlist was not run from X in this release. The earlier netlists of ad56a7d and of the sources with 2264580 also
stopped the top-level test from X, and on the latter the forward transform check failed in cycle 483 as above.
Whether the same flip-flop caused it was not checked. Memory is the peak resident size of the Icarus compiler and of
``vvp``. The compiler of the whole netlist takes most of it, and ``vvp`` held about 2.5 GB when sampled. Icarus ran
the whole netlist at about 8 cycles per second.

Continuous integration
----------------------

On 8 cores, ``env -u HOME .ci/run`` on a clean clone of 7fe667c passed in 53 min 22 s on 2026-12-23, with two
syntheses, layouts and ``make gate`` running beside it. 407 tests passed in 2,443 s, then coverage, lint and elab
passed, with 30 of 30 formal tasks, 30 mutants killed and 7 proved equivalent, and 68 unit tests at seed 2. The run
was not timed on 2 cores, where the last run, of older code with about 100 fewer cases, took 43 min 53 s.

``make test-icarus``, which CI does not run, passed its two cases on the shipped sources on 2026-12-23 in
3 min 49 s.
