Verification
============

The testbench is cocotb 2.1 on Verilator, run by pytest. Its reference is one Python and NumPy transaction model of
the codec (``dv/model/icu_model``), written from the specification in ``doc/interface.rst``, with zlib's CRC-32 as an
independent check of the stream trailer. A double-precision 9/7 transform and a classic linked-list SPIHT coder, both
coding to the same byte budgets with the same header and CRC, give the PSNR figures of ``make psnr``.

The top-level environment (``dv/tb/icu_tb``) drives the APB4 registers with cocotbext-apb, serves the AXI4 ports from
cocotbext-axi memories with programmable read latency, write-response delay and back-pressure, and compares every
completion record, stream and decoded segment with the model. A status monitor follows the descriptor fetches, the
record write responses and the APB accesses at the ports and checks ``STATUS.BUSY`` and ``CQ_HEAD`` in every read of
every top-level test. Between a record's last write response and the advance of ``CQ_HEAD`` the monitor accepts either
value of ``BUSY`` and holds it to the ``CQ_HEAD`` reads instead, so it does not check the cycle of that advance. Bound
SystemVerilog checkers (``dv/checkers``) state
the handshake, buffer and table rules of each unit, and every simulation runs with them.

Test sets
---------

``make test`` runs the model's own tests (``dv/tests/model``), the unit tests (``dv/tests/unit``) and the top-level
tests (``dv/tests/top``), leaving out the slow ones. ``make test-slow`` runs the tests marked slow in their files and
the cases listed in ``SLOW_CASES`` of ``dv/tests/conftest.py``.

The default set keeps at the top level, on both builds, every feature, both filters, every level count (1 to 4), the
sample widths each build takes (12 and 16 bits on the large build, 12 on the small) and every corner case. It also
keeps the lane cases of design review rows R31 to R34 on both builds, at the top level and in the lane units. A
top-level case moves to the slow set when a default case runs the same feature on the same build. A unit case moves
when its unit keeps a default run and the other default runs reach every line, branch and cover bin that the moved run
reaches. ``SLOW_CASES`` gives each moved case with its reason.

Features and their default cases
--------------------------------

Every case below runs on both builds in ``make test`` unless the row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Feature
     - Default cases
   * - Registers, reset values, field access
     - ``top_registers``, ``top_reset_register_values``
   * - Interrupts, enables, write-one-to-clear, descriptor fetch error, abort in a fetch and in mid-segment, full completion ring
     - ``top_features_queue``
   * - Abort at each stage, in an idle, disabled or halted queue and with records waiting for room
     - ``top_stage_abort``, ``top_abort_idle``, ``top_abort_disabled``, ``top_abort_after_fetch_halt``, ``top_abort_full_completion_ring``
   * - Software disable while consumed jobs run
     - ``top_disable_mid_traffic``
   * - Ring sizes: size writes, a descriptor ring of size 0 or below its tail, a completion ring of size 1
     - ``top_ring_size_writes``, ``top_ring_size_zero``, ``top_ring_size_below_tail``, ``top_ring_size_one``
   * - Descriptor checks and failed descriptor records
     - ``top_descriptor_errors``, ``top_failed_descriptor_records``
   * - Record order, record write error, failed record fields
     - ``top_record_order``, ``top_record_write_error``, ``top_failed_record_fields``
   * - Ring fit of the worst-case stream
     - ``top_ring_fit_worst_case``, ``top_ring_fit_geometries``
   * - Reset in the first cycle, in a fetch, in each stage
     - ``top_reset_first_cycle``, ``top_reset_mid_fetch``, ``top_reset_each_stage``
   * - 5/3 and 9/7, levels 1 to 4, every segment kind, lossless and budgets, a decode-only run of every third stream
     - ``top_sweep_53_l12`` and ``top_sweep_97_l34`` (large), ``top_sweep_53_l34`` and ``top_sweep_97_l12`` (small)
   * - 12-bit and 16-bit samples
     - both large sweeps and ``top_corner_all_zero`` (large), every case (small, 12-bit)
   * - Streams decoded on the other build
     - ``test_top_cross_build[large-small-default]``, ``[small-large-default]``
   * - Output ring wrap, small output ring, write-response delays, stream write error
     - ``top_back_to_back_wrap``, ``top_features_traffic``
   * - Random read latency and back-pressure
     - ``top_random_latency_backpressure``
   * - Read and write errors at each stage, DECERR
     - ``top_stage_read_errors``, ``top_stage_write_errors``, ``top_decerr_read``, ``top_decerr_write``
   * - Lossless fault
     - ``top_lossless_fault``
   * - SECDED in coefficients, reconstruction and a decode destination, decode-back figures after two failed data bits, with the counters and record word 7 exactly as the model counts them
     - ``top_ecc_coefficient_single``, ``_double``, ``_banks``, ``top_ecc_reconstruction_single``, ``_double``, ``top_ecc_decode_destination``, ``top_check_ecc_data_bits``
   * - ``STATUS.BUSY`` read back to back through jobs, fetch and record write errors, a software disable, and aborts during and around a descriptor fetch
     - ``top_status_busy_jobs``, ``top_status_busy_halts``, ``top_status_busy_disable_abort``, ``top_status_abort_after_tail``
   * - Abort ended by a failed record write, ``ABORTED`` records after every sample write's response, AXI error counts per burst, a reset of one clock edge, a reserved descriptor bit of a decode job (small), an abort while records wait for room (large)
     - ``top_queue_abort_record_error``, ``top_queue_abort_sample_responses``, ``top_queue_read_error_count``, ``top_queue_write_error_count``, ``top_queue_reset_one_clock``, ``top_queue_reserved_decode_bit``, ``top_queue_abort_full_ring``
   * - Decoder searches that meet a split of the word they wait at, write data offered before its address is taken, aborts in S4 with no SECDED event, a read-back read error with a corrupt stream
     - ``top_decode_l2_round_trip``, ``top_write_data_before_address``, ``top_abort_s4_no_ecc_events``, ``top_read_back_error_precedence``
   * - Corner segments: all zero, full-scale checkerboard, budgets inside the header and first pass
     - ``top_corner_all_zero``, ``top_corner_checkerboard``, ``top_corner_tiny_budget``
   * - Decode-only jobs: prefixes, corrupt headers, budget ladder, short complete streams
     - ``top_decode_prefix``, ``top_decode_corrupt_header``, ``top_budget_ladder``, ``top_decode_complete_short``
   * - S1 buffers, decode length fields, flat and empty decodes
     - ``top_features_decode``
   * - Jobs of alternating kind, decode-back stream error
     - ``top_alternating_jobs``, ``top_check_stream_error``
   * - Decode jobs whose four parts per pass differ widely in length (the detail in the blocks of one sub-stream, empty parts, budget cuts inside a long and a short part, an encode job with decode-back followed at once by a decode job, random read latency and back-pressure)
     - ``top_skew_short``
   * - Design review R20 (an encode job reading a decode job's destination, queued after its record)
     - ``top_decode_then_encode``
   * - Design review R30 (the first segment after reset splits every group set)
     - ``test_encoder_groups_first``, ``test_decoder_groups_first``
   * - Design review R31
     - ``top_lanes_cut_then_narrow``, ``encoder_stale_tables``, ``decoder_stale_tables``, ``test_encoder_first_segment``, ``test_decoder_first_segment``
   * - Design review R31 and R35, abort in mid-decode before narrow segments, and a full-width worst-case decode after an abort inside its first part
     - ``top_lanes_abort_check_then_narrow`` (small), ``top_lanes_abort_decode_then_narrow`` (large), ``top_lanes_abort_worst_then_worst``; each abort-then-narrow case runs on its other build in ``make test-slow``
   * - Design review R32 and R33
     - ``top_lanes_phase_ends``, ``encoder_phase_ends``, ``decoder_phase_ends``, ``test_dec_lane`` (``tables_across_chunks``)
   * - Design review R34
     - ``encoder_rates_sparse``, ``decoder_rates_sparse``
   * - Decoder summary: the merge that a held capture cancels
     - ``decoder_held_cancel`` of ``test_lane_cases``, at L = 2, 3 and 4
