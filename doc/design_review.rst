Design review
=============

The plan of Chimes-ICU was reviewed before design work by reviewers who had only the requirements and the plan.
They worked concrete cases through it, recomputed its budgets and reported the faults they could show, and the plan was fixed.
A second reading of the plan against the requirements added R16 to R20.
The later change to group sets and compact length fields was reviewed in the same way, which gave R21 to R26, and its written coder rules were reviewed once more before the RTL was written, which gave R27 to R30.
The move of the lanes' summary maps from flip-flops into RAM behind a two-level search was reviewed against the requirements, the plan and the specification, which gave R31 to R34. Both lanes search their summaries in RAM as these rows describe. The encoder lane holds no first-level word of its own beside the RAM. It fetches copies of the words with work into a queue, sets and updates reach both the copies and the RAM, and the RAM is written only by read-modify-write.

R35 is a fault that the top-level tests found in the RTL, recorded in the same form.

Each row gives the failing case, its severity, the fix and the tests or runs that cover it.
A test named here is in the default ``make test`` set unless the row names another target (``make test-slow``, ``make formal``, ``make psnr`` or ``make synth``).
Unit and top-level tests are named by their cocotb test, with the pytest test that runs it where the name alone is not clear.
A row that says part of a fix has no test, or that its test is known to fail, belongs in the README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 30 6 30 30

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - At one level the entry groups ran from 0 to -1, so nothing was coded and every one-level segment decoded to zeros.
     - serious
     - Groups run from 0 to max(L-2, 0), and group 0 is entries 0 to min(3, Q-1).
     - The model tests ``test_lossless_round_trip`` and ``test_state_invariants_every_pass`` cover L = 1 to 4, as do ``levels_and_widths`` of ``test_dec_lane`` and ``lane_cases`` of ``test_enc_lane`` (``make test-slow``).
       At the top level the large build runs ``top_sweep_53_l12`` and ``top_sweep_97_l34`` and the small build ``top_sweep_53_l34`` and ``top_sweep_97_l12``, so each build encodes at every level count and compares records and streams with the model. ``make test-slow`` runs the other two sweeps of each build.
       ``top_alternating_jobs`` adds a lossless 5/3 segment at L = 1 on both builds.
   * - R2
     - Sub-streams with unequal block counts (W = 48 at L = 4 gives 1, 2, 2 and 1 blocks) skipped blocks or coded blocks that do not exist.
     - serious
     - Each sub-stream keeps its own block count, the address stride is ceil(blocks / 4), and a sub-stream with no blocks emits empty parts.
     - The model tests ``test_bijection_small`` (widths 16 to 160 at every L), ``test_substream_counts_listed`` and ``test_empty_substreams`` cover the counts.
       ``test_tree_addr`` (both builds) and ``segments_match_model`` of ``test_tree_writer`` (small build, the large build in ``make test-slow``) run W = 16, 48 and 80 at every L, ``lane_cases`` of the encoder lane (``make test-slow``) runs W = 16, 48, 80 and 128, and ``test_dec_front`` runs W = 16 and 48 in ``lossless_round_trip`` and in ``budget_passes`` (``make test-slow``).
       The ``top_sweep`` cases of R1 include W = 16, 48 and 80, and the tree-map proofs of ``make formal`` cover every width up to the build's maximum.
   * - R3
     - With decode-back off a record could report OK while the last stream bursts still awaited their write response, so a late SLVERR left a partial stream marked complete.
     - serious
     - A stage that writes data ends only when all its write responses are in, and the record follows with their status.
     - ``top_stream_write_error`` puts SLVERR on the last stream burst with decode-back off and on, and on the last sample row of a decode job.
       ``top_bresp_delays`` delays the response of the last stream burst by 4,000 cycles with decode-back off and on and checks that the record follows it.
       ``top_features_traffic`` runs both on both builds, and their own runs on the small build are in ``make test-slow``.
       ``late_responses`` of ``test_write_dma`` checks that stream, record and sample requests end after their last response, with responses delayed 150 to 400 cycles.
   * - R4
     - A prefix of a stream made the decoder wait for bytes that never come, or read unrelated memory.
     - serious
     - The body ends at the first of the budget, the final pass and the available length. A prefix is decoded without a CRC check and reported as truncated.
     - ``test_truncated_sweep`` (model, ``make test-slow``), ``prefixes`` of ``test_dec_front`` (prefixes inside the header, a width code, the fields, the parts and the CRC, ``make test-slow``) and ``top_decode_prefix`` on both builds.
       The unit and top-level testbenches fail any read past the available length.
   * - R5
     - A decode job's header was used unchecked, so a width beyond the build or a corrupt header overflowed the tables and wrote past the destination.
     - serious
     - The header and every length field are checked before use, and on failure the job writes nothing at its destination.
     - ``test_header_checks``, ``test_header_checks_build_and_stride`` and ``test_length_field_above_limit`` (model), ``corrupted_headers`` and ``stream_errors`` (``make test-slow``) of ``test_dec_front``, ``top_decode_corrupt_header`` on both builds, and the length-field jobs of ``top_decode_length_fields``, which ``top_features_decode`` runs on both builds.
       The top-level scoreboard fails any write at the destination of a failed decode job.
   * - R6
     - A full output ring deadlocked the block, because a stream waiting for room held the only write path that the record freeing the room needed.
     - serious
     - A stream waiting for room holds no write channel, and records and decoded samples are arbitrated separately.
     - ``room_wait_others_proceed`` of ``test_write_dma``, and the jobs of ``top_small_output_ring``, whose ring holds less than two streams and is freed only as records are read. ``top_features_traffic`` runs them on both builds, and ``top_small_output_ring`` itself is in ``make test-slow``.
   * - R7
     - The encode stage's cycle budget did not close once full-length fields, decoding after encoding, table clearing and periodic content were counted.
     - serious
     - Cut-pass lengths as cut, the stream read back in its own stage, lazily initialised state tables, and sub-streams chosen by the base-4 digit sum of the block number.
     - ``top_throughput`` and ``top_throughput_small`` (``make test-slow``) run texture and 64-column periodic segments at 2 bits per sample with decode-back on and 100-cycle read latency, and check 1 and 0.25 samples per clock.
       ``top_throughput_periodic`` (``make test-slow``, large build) runs periodic segments alone and reports each lane's share of the part bits, which it takes from the model's stream rather than from the lanes.
       No run checks the lane shares against a limit.
   * - R8
     - Read-modify-write on single-port RAMs halved the decoder's decision rate.
     - serious
     - State tables and reconstruction buffers are banked or 1R1W.
     - ``decision_rate`` of ``test_dec_lane`` fails when a part loses a clock between its decisions or takes more than 8 clocks to refill.
       ``test_dec_lane_rate`` runs it on texture at 2 bits per sample, and ``test_dec_lane_rate_full`` adds noise at 8 bits per sample (both ``make test-slow``).
       The small build's cases and the large build's noise case are strict known failures.
       ``refinement_heavy`` decodes segments with about one significant coefficient per quad against the model.
       ``decoder_rates_refine`` of ``test_lane_cases`` (``make test-slow``) decodes such segments at full width and L = 2 and 4 on both builds, reports each lane's decisions per clock and fails beyond the allowance of R34, and ``encoder_rates_refine`` does the same for the encoder lane.
       No top-level throughput run includes such a segment.
   * - R9
     - Header, CRC and length fields cost up to 0.7 dB at 32 by 128, against the 0.3 dB scan-order target.
     - serious
     - Field width follows the geometry, and the classic SPIHT model carries the same header and CRC. The fixed-width fields were later replaced by per-pass width codes (R26).
     - ``make psnr`` at 32 by 2048 and 32 by 128 for 0.5, 1 and 2 bits per sample. The target is missed at 32 by 128.
   * - R10
     - A read error on the second source read of one segment arrives after the next segment's stream is placed behind it.
     - lesser
     - A stream written with OKAY responses is complete, and a later decode-back failure is reported without invalidating it.
     - ``top_stage_read_errors`` on both builds (read errors in S1, S3 and S4, each followed by a segment that completes), and ``top_read_errors`` on the small build (second source read and stream read-back, ``make test-slow``).
   * - R11
     - Reconstruction-buffer quads that the decoder never reached kept values from an earlier segment.
     - lesser
     - Every quad of the reconstruction buffer is written for every segment.
     - ``buffer_reuse`` of ``test_dec_front``, and ``top_rich_then_tight`` on both builds (``make test-slow``), which decodes two tightly budgeted segments in buffers that last held full-scale noise.
   * - R12
     - Abort during a descriptor fetch left a consumed descriptor without a tag for its record.
     - lesser
     - A descriptor whose fetch has not completed is not consumed.
     - ``abort_during_fetch`` of ``test_regs``, and the abort of ``top_abort_fetch``, which checks that the head index and the completion ring stay at 0 and that the descriptor completes after the unit is enabled again. ``top_features_queue`` runs it on both builds, and ``top_abort_fetch`` itself is in ``make test-slow``.
   * - R13
     - Read literally, a decode job's sample writes blocked the next encode job's stream writes.
     - lesser
     - The DMA engines are shared by per-burst arbitration.
     - ``top_alternating_jobs`` on both builds alternates encode and decode-only jobs and checks every record, the stream and the decoded samples against the model and the record order.
       ``top_alternating_throughput`` (``make test-slow``, large build) alternates full-width encode jobs with decode-back and decode-only jobs at 2 bits per sample and 100-cycle read latency, and fails when a pair of jobs takes more than 2 × 65,536 cycles in steady state.
   * - R14
     - The 9/7 gain bound was misstated, the row-pairing buffer was missing from the memory table, and the 5/3 adds and the squared-error accumulator were not pipelined.
     - lesser
     - Bound, memory table and pipelining corrected.
     - ``make synth`` times every unit at 480 MHz. Every unit and both linked tops meet setup at the slow corner and hold at both corners before placement (Results, section Synthesis).
       ``test_checkerboard_coefficients`` and ``test_node_bounds_hold`` (model) and ``top_corner_checkerboard`` (both builds, so 12 and 16 bits) cover the bound.
   * - R15
     - The header's budget field differs between budgets, so the prefix property as stated was false.
     - lesser
     - The budget field is set aside with the cut pass's fields and the CRC.
     - ``test_budget_and_prefix`` (model, its 32 by 128 case at L = 4 in ``make test-slow``), ``stage_ladder`` of ``test_assembler`` (small build, the large build in ``make test-slow``) and ``top_budget_ladder`` on both builds.
   * - R16
     - With unit-gain 9/7 bands an error of one count weighs 16 in LL4 and 0.5 in HH1 under one bit-plane threshold, which loses about 5 dB at every rate.
     - serious
     - Orthonormal subband scaling up to one common power of two, with node widths recomputed for it.
     - ``make psnr`` compares the fixed-point path with double precision against the 0.05 dB target.
       ``test_97_fixed_tracks_double``, ``test_scale_pair`` and ``test_node_bounds_hold`` (model), and ``fwd97_matches_model`` and ``inv97_matches_model`` of the transform tests.
   * - R17
     - A flat segment (n_top 0), or a final plane at or above n_top, gave a valid stream that the decoder rejected.
     - serious
     - The final plane is checked against the magnitude range only. When it is not below n_top the body is empty and every coefficient decodes to zero.
     - ``test_flat_segment`` and ``test_final_plane_at_or_above_top`` (model), ``final_planes`` of ``test_dec_front``, and the jobs of ``top_decode_flat_and_empty``, which ``top_features_decode`` runs on both builds.
   * - R18
     - One flipped bit in a length field of a complete stream moved the body end past the data, so the stream passed as a prefix without its CRC and wrong samples were written.
     - serious
     - Decode descriptors carry a complete-stream flag, which decode-back always sets. The CRC is then checked before any write, and the body must end where the CRC starts.
     - ``test_complete_flag_errors`` (model), ``stream_errors`` of ``test_dec_front`` (``make test-slow``), and the flipped length bits of ``top_decode_length_fields``, which ``top_features_decode`` runs on both builds.
   * - R19
     - Five upper planes of a smooth segment spent three root bits and three set bits per block each, about 0.6 dB against the scan-order target.
     - serious
     - Entry 0 carried one set covering nodes 1 to 4^L - 1. The group sets of R21 replaced it.
     - ``test_group_split_same_visit`` and ``test_state_invariants_every_pass`` (model), and ``make psnr``.
   * - R20
     - An encode job read its source before an earlier decode job had written it, so stale data was committed and a false lossless fault raised.
     - lesser
     - The specification states that descriptors are not ordered through memory and that software orders such jobs by their records.
     - ``top_decode_then_encode`` on both builds decodes four streams (5/3 and 9/7, L = 1 to 4, 12-bit and, on the large build, 16-bit samples) and queues each encode job that reads a decode job's destination only once that job's record has arrived. The encode's record and stream must match the model's encode of the model's decoded samples, and every read of its source must follow the decode job's last write response there.
       Jobs queued without that wait, whose order the specification leaves free, are not tested.
   * - R21
     - Group sets over four blocks overlapped the root set of entry 0. When the HL group set split, node 1 needed a state while nodes 2 and 3 stayed grouped, and quad 0 had one reached flag, so node 2 could be listed twice or node 1 not at all.
     - serious
     - The group sets replace the root set. Entry 0 holds no set, and nodes 1 to 3 and their sets are reached only through the group set of their band.
     - ``test_state_invariants_every_pass`` and ``test_one_band_one_block`` (model, L = 1 to 4, each band).
       ``directed_sets`` of the decoder lane and ``lane_directed`` of the encoder lane (``make test-slow``) run one band of one block at L = 1 to 4 on both builds and compare the state and group tables with the model.
       The ``rules`` proofs of both lanes in ``make formal`` cover the group words, and the lanes' bound checkers assert the same rules in every simulation.
   * - R22
     - The look-ahead fetch chose the next table word before a split in the last word of a level phase had set its child word's summary bit, so the new entries were skipped in that plane and the decoder lost sync.
     - serious
     - A split sets its child word's summary bit when the decision is made, and the search is repeated after the last set decision of a phase, a step and a pass.
     - ``test_split_in_last_word`` and ``test_found_in_last_entry`` (model), and the same cases in ``directed_sets`` (decoder lane) and ``lane_directed`` (encoder lane, ``make test-slow``) on both builds.
       ``top_lanes_phase_ends`` encodes both cases at 32 by 128 and L = 3 and 4 on both builds with decode-back and decodes the model's streams as decode jobs.
   * - R23
     - A cut-pass field width taken from the whole parts was known only when the slowest lane finished the pass, so every lane had to finish the cut pass.
     - serious
     - The cut pass's width code and part room depend on the room alone, and the prefix property sets every width code and length field aside.
     - ``test_budget_and_prefix``, ``test_prefix_inside_one_pass``, ``test_cut_room_steps`` and ``test_cut_pass_lengths`` (model).
       ``test_budget_and_prefix`` at 32 by 128 and L = 4 and ``test_cut_pass_lengths`` are in ``make test-slow``.
       ``stage_inside_pass`` and ``stage_ladder`` of ``test_assembler`` check the prefix property with every width code and field set aside, and the assembler checker asserts that the lanes are stopped only under a budget.
       ``stage_stops_at_cut`` of ``test_assembler`` cuts sub-stream 0 early in the longest pass of 32 by 128 and 32 by 80 segments and fails unless the stage ends while a lane still has decisions of the cut pass ahead.
       The assembler cases run on the small build in the default set and on the large build in ``make test-slow``.
       The top-level throughput runs log each encoder lane's decisions with the model's decisions up to the cut and through the cut pass, and name the lanes that stopped before the end of the cut pass, but they check neither.
   * - R24
     - The worst-case part counted only D and L sets (37,760 bits at 32 by 2048), so a lane buffer of that size hung in mid-pass and a field check at that figure rejected valid streams.
     - serious
     - One formula, ``P_v = n_v * T(L) + G_v * U(L)`` (37,856 bits at 32 by 2048 and L = 4), sizes the lane buffers, the geometry bound and the field check. It is written once, in ``rtl/icu_part_bound.vh``, whose functions ``icu_desc_check``, ``icu_hdr_check``, ``icu_enc_geometry`` and the lane-buffer constants of ``icu_top`` and ``icu_enc_lane`` call.
     - ``test_every_set_first_pass`` (model, magnitudes 32 to 63 made by the inverse 5/3, at 32 by 2048 with 16-bit samples, 32 by 1024 with 12-bit samples and 32 by 128) and ``test_worst_case_part``.
       ``lane_worst_case`` (encoder lane, ``make test-slow``) and ``stage_worst_part`` (assembler, small build, the large build in ``make test-slow``) code that segment at full width, with each part equal to ``P_v`` and the width code at w, and ``top_worst_part`` (``make test-slow``) decodes a stream of worst-case parts and encodes the same segment at full width on both builds.
       Of ``test_dec_front``, ``part_bounds_deep`` checks at L = 3 and 4 that a field at ``P_v`` is accepted and one above it is refused, and ``part_bounds`` (L = 1 and 2) and ``stream_errors`` (L = 1 and 4) check the same in ``make test-slow``.
       ``top_ring_fit_worst_case`` (32 by 32, L = 4) and ``top_ring_fit_geometries`` (L = 1 to 4, 12-bit and, on the large build, 16-bit samples) check the descriptor's ring fit one beat below and at the worst-case stream on both builds.
   * - R25
     - A table word of four ``TYPE_B`` entries that all split needed four child-word writes and its own write-back on the 1R1W port, which is 0.8 decisions per clock.
     - lesser
     - A per-word activation flag in flip-flops makes a split write no RAM, and the child word's entries read as ``TYPE_A`` on their first read.
     - ``lane_directed`` codes a segment where every D set of a word splits in one plane, and ``lane_directed_rate`` checks that it loses no clock beyond the refill of each part (both ``make test-slow``).
       ``directed_sets`` decodes a segment where every L set of a block splits in one plane, against the model but without a rate.
       The rate reports of ``encoder_rates_dense`` and ``decoder_rates_dense`` (``make test-slow``) include full-width chunks in which every word splits in one plane, and they fail beyond the allowance of R34.
   * - R26
     - Compact length fields were estimated at about 0.9 dB at 32 by 128 and 0.5 bits per sample, against the 0.3 dB scan-order target.
     - lesser
     - Per-pass width codes were measured against fields coded as changes from the previous pass, which gained less than 0.1 dB, so the width code was kept.
     - ``make psnr``, which reports the share of the loss due to width codes and fields. The target is met at 32 by 2048 and missed at 32 by 128.
   * - R27
     - A pass that fitted with its own fields was cut. At 32 by 128 a final pass of four 1,000-bit parts (w_p = 10) with 4,044 bits of room got w_c = 12 and R = 3,992, so sub-stream 3 lost 8 bits and a lossless job given its own length came back lossy.
     - serious
     - A pass is whole when ``c + 4 * w_p`` plus its parts fits the room. Only a pass that does not fit is cut with w_c and R.
     - ``test_budget_at_stream_length`` (model, budgets at the stream length, one and two bytes more, and at every pass end, at 32 by 128 and, in ``make test-slow``, at 32 by 2048).
       The budget ladders of ``stage_ladder`` include the unbudgeted length and one byte on either side.
   * - R28
     - Lane buffers sized by the earlier figures (37,760 bits, and 75,520 for the small build's lane) were below the new worst-case part (37,856 and 75,712), so the worst-case segment hung.
     - serious
     - Lane buffers and decoder input buffers are sized by ``P_v``.
     - ``test_every_set_first_pass`` (model) gives the part sizes, and ``lane_worst_case`` (``make test-slow``) and ``stage_worst_part`` (small build, the large build in ``make test-slow``) run the worst-case segment at full width.
       ``top_worst_part`` in ``make test-slow`` decodes a stream of worst-case parts and encodes the same segment at full width on both builds.
   * - R29
     - A group split made entry β of four blocks ``TYPE_A`` in one decision, which is four table words. A per-word activation flag would also have activated entries 0, 2 and 3 and listed D(2) twice, and writing the words costs three extra clocks per split.
     - lesser
     - Entry β reads as ``TYPE_A`` while it is stored ``IDLE`` and its group set is ``DONE``, so a split writes only the group word. The lane bypasses a word rewritten within its pipeline depth.
     - ``test_one_band_one_block`` (model), and ``directed_sets`` and ``lane_directed`` (``make test-slow``), which compare the lanes' state and group tables with the model.
       The ``groups_all_split`` segments of ``encoder_rates_dense`` and ``decoder_rates_dense`` in ``make test-slow`` split every group set in one plane and report the lanes' rates.
   * - R30
     - A decoder lane's group table kept the ``DONE`` states of the previous segment, so a second segment at the same levels lost sync in its first pass.
     - lesser
     - The group table is initialised lazily at the start of every segment, like the state table.
     - ``directed_sets`` and ``levels_and_widths`` of the decoder lane run many segments back to back in one lane at L = 1 to 4 and compare the group tables with the model.
       ``decoder_groups_first`` and ``encoder_groups_first`` of ``test_lane_cases`` (``test_decoder_groups_first`` and ``test_encoder_groups_first``, both builds) reset the lane before each first segment at L = 1 to 4. That segment, 32 by 176, splits every group set, either in its first plane or over its passes, and a segment at the same levels with a single coefficient follows. Both compare the state and group tables with the model after each segment.
   * - R31
     - The summary RAM kept the previous segment's bits. A 32 by 2048 segment at L = 4 cut in its third pass left words across chunk 0 of lane 0, and a 32 by 16 segment at L = 4 in the same lane then read them, visited table words that it does not have and coded tests from stale maxima. After reset the words hold power-up values.
     - serious
     - The plan gives each first-level word a valid bit in flip-flops, cleared at segment start, so that a word not written in the segment reads as its kind's initial word, and discards held words and pending sets at segment start, abort and reset. Built in both lanes. The encoder lane keeps a stored bit per first-level word in flip-flops and drops its queue and the updates in flight at segment start, abort and reset.
     - ``encoder_stale_tables`` and ``decoder_stale_tables`` of ``test_lane_cases`` (a full-width segment cut in its third pass, then 32 by 16 at L = 4, with and without a reset between, both builds), ``test_encoder_first_segment`` and ``test_decoder_first_segment`` (the first segment after power-up, with the RAM models holding the random words of the simulator's initial state), and ``top_lanes_cut_then_narrow`` on both builds.
       ``top_lanes_abort_decode_then_narrow`` and ``top_lanes_abort_check_then_narrow`` abort a full-width decode job, or the decode-back of a full-width encode job, before its first part, inside a part and in its last pass. Each abort is followed by 32 by 16 segments at L = 4 and L = 1, encoded with decode-back and decoded again as decode jobs, and after the three aborts the same runs without one. The small build runs the decode-back case in the default set and the decode-job case in ``make test-slow``, and both pass. The large build runs the decode-job case in the default set and the decode-back case in ``make test-slow``, and both pass with the fix of R35.
   * - R32
     - A read-ahead copy of the held chunk lost a split. At 32 by 128 and L = 4 each table is one chunk per kind, a split in level phase 2 set its child word in the held word, and level phase 3 read the same chunk from RAM before the held word's write-back landed, so the copy lacked the bit and its later write-back erased it.
     - serious
     - The plan applies a set to a word held in a register there, reads nothing when the next chunk with work is held, lets a read of a word whose write-back has not landed take the write-back's data, and issues no read to a word in the clock it is written. Built in the decoder lane, as for R31. The encoder lane applies every set to the queued copies of its chunk, and a read of a word written in the same clock takes the written word.
     - ``encoder_phase_ends`` and ``decoder_phase_ends`` of ``test_lane_cases`` (a split in one level phase that makes the only work of the next, at 32 by 16 and L = 4 and at 32 by 128 and L = 3, and on the small build, where sub-streams share a chunk, widths 16, 32 and 48), against the model on both builds.
       ``test_encoder_phase_ends_all`` and ``test_decoder_phase_ends_all`` (``make test-slow``) run both widths at L = 3 and 4 and the small build's widths 16 to 64.
       ``top_lanes_phase_ends`` encodes one such segment at 32 by 16 and L = 4 on both builds.
   * - R33
     - A queued set raced the read of its chunk. The last sorting decision of plane n found a node significant and queued a set for the refinement chunk that plane n - 1 starts with, and a read of that chunk could land before the queued write, so the refinement bit was never sent.
     - serious
     - The plan keeps a queued set pending and merges it into every read of its word until its write lands, and applies sets to held words in their registers. Built in the decoder lane, as for R31. The encoder lane ORs the sets decided and not yet written into every fetch of their chunk and into the second-level bits that a rewrite of the chunk computes. Its search waits at a word of a later chunk only once the chunk it searches is known to hold no more work, because a load landing late could otherwise let a later word pass an earlier one.
     - The ``last_sort_first_refine`` and ``group_split_last`` segments of ``encoder_phase_ends`` and ``decoder_phase_ends`` on both builds, and ``top_lanes_phase_ends`` on both builds.
       ``tables_across_chunks`` of ``test_dec_lane`` (sub-stream tables that cross a chunk boundary at L = 3 and 4 with gaps in the feed, both builds), with ``icu_dec_visit_chk`` asserting that the search waits only when no earlier word can still be issued.
       ``icu_dec_summary.sby`` proves the held word, the queue of pending sets and the reads that meet a write coherent by k-induction (``make formal``), and ``icu_dec_summary_kind_chk`` asserts in every decoder simulation that the held word and each word read ahead equal their chunk's word with every set and clear applied.
   * - R34
     - A change of chunk costs clocks on sparse sweeps. With one decision per chunk, each decision needs a read of the next chunk and a write-back of the current one, which takes about three clocks per decision.
     - lesser
     - The plan reads more than one chunk ahead and counts any fixed cost per chunk change in the rate allowance, which the specification must then state. The specification allows the decoder lane 3 clocks per first-level word it does not hold. The decoder lane reads the next two chunks with work ahead. The encoder lane fetches the chunks with work into a queue of six, up to one phase ahead, so a change of chunk costs it no clock, and its rate cases allow none.
     - The sparse rate cases (``encoder_rates_sparse``, ``decoder_rates_sparse``, one word of work per chunk across the tables at full width, L = 3 and 4, both builds) report decisions per clock and fail beyond the allowance.
       The dense and queue-full rate cases run in ``make test-slow``. The encoder's queue-full case is known to fail and is listed in the README's known issues.
   * - R35
     - An abort inside a part of a full-width decode, as a decode job or as decode-back. The scheduler clears its stage state at the end of the one-clock flush, so the lanes' reconstruction buffer select moves to the other buffer at that edge, but ``icu_dec_update`` still presented reads and writes in the flush clock. The store completes a lane write one clock after taking it and selects a lane read's data and written flag one clock after the read, both under the new select. The large build wrote the quad and its written flag into the other buffer, and on both builds a read in the flush clock returned stale data from the other buffer marked as written. Every record, stream and sample still matched the model, because the flushed lanes drop that read and the other buffer is cleared before its next segment, but the store's rule that the lanes' buffer does not change under an access was broken.
     - serious
     - ``icu_dec_update`` presents no reconstruction read or write in a flush clock. A write taken before the abort lands in its own segment's buffer, and a buffer is cleared in the start clock of the segment that uses it, with no lane write in the store.
     - ``top_lanes_abort_decode_then_narrow`` and ``top_lanes_abort_check_then_narrow`` (R31), and ``top_lanes_abort_worst_then_worst``, which aborts a full-width segment with every coefficient significant in its first pass halfway through that pass's first part, as a decode job and as decode-back, and follows each abort with two such decode jobs, so that every quad of both buffers is read. All three compare records and reconstructions with the model on both builds.
       ``icu_recon_store_chk`` asserts that the select does not change in the clock after a lane read or write, that no lane write is taken with a clear, and that a segment starts on a buffer whose written flags are all clear with no write of the last segment in the store. Its reference flags follow the buffer selected when a write is taken. ``icu_dec_update_chk`` asserts that nothing reaches the store in a flush clock.
