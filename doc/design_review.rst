Design review
=============

The plan of Chimes-ICU was reviewed before design work by reviewers who had only the requirements and the plan.
They worked concrete cases through it, recomputed its budgets and reported faults they could show.
A second reading of the plan against the requirements added the cases R16 to R20.
The later change to group sets and compact length fields was reviewed in the same way, which gave R21 to R26, and its written rules were reviewed once more before the RTL, which gave R27 to R30.
Each finding is listed with its failing case, its severity, the fix taken and the test or run that covers it.
A test named in the last column is in the repository; where a row says the test is known to fail or not built, the README's known-issues list carries it.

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
     - ``test_lossless_round_trip`` and ``test_state_invariants_every_pass`` (model, L = 1 to 4); ``test_enc_lane`` and ``test_dec_lane`` at L = 1 to 4; top-level ``top_codec_*`` cases.
   * - R2
     - Sub-streams with unequal block counts (W = 48 at L = 4 gives 2, 2, 1, 1 blocks) skipped blocks or coded blocks that do not exist.
     - serious
     - Each sub-stream keeps its own block count, the address stride is ceil(blocks / 4), and a sub-stream with no blocks emits empty parts.
     - ``test_bijection_small``, ``test_substream_counts_listed`` (model); ``test_tree_addr``, ``test_tree_writer``, ``test_enc_lane`` and ``test_dec_front`` at W = 16, 48 and 80; the tree-map proof of ``make formal``.
   * - R3
     - With decode-back off a record could report OK while the last stream bursts still awaited their write response, so a late SLVERR left a partial stream marked complete.
     - serious
     - A stage that writes data ends only when all its write responses are in, and the record follows with their status.
     - ``top_stream_write_error`` and ``top_bresp_delays`` (top level); ``test_write_dma`` (write responses delayed 150 to 400 cycles).
   * - R4
     - A prefix of a stream made the decoder wait for bytes that never come, or read unrelated memory.
     - serious
     - The body ends at the first of the budget, the final pass and the available length; a prefix is decoded without a CRC check and reported as truncated.
     - ``test_truncated_sweep`` (model); ``test_dec_front`` case ``prefixes``; ``top_decode_prefix`` (top level).
   * - R5
     - A decode job's header was used unchecked, so a width beyond the build or a corrupt header overflowed the tables and wrote past the destination.
     - serious
     - The header and every length field are checked before use; on failure the job writes nothing.
     - ``test_header_checks`` and ``test_length_field_above_limit`` (model); ``test_dec_front`` cases ``corrupted_headers`` and ``stream_errors``; ``top_decode_corrupt_header`` and ``top_decode_length_fields``.
   * - R6
     - A full output ring deadlocked the block, because a stream waiting for room held the only write path that the record freeing the room needed.
     - serious
     - A stream waiting for room holds no write channel, and records and decoded samples are arbitrated separately.
     - ``test_write_dma`` case ``room_wait_others_proceed``; ``top_small_output_ring``.
   * - R7
     - The encode stage's cycle budget did not close once full-length fields, decoding after encoding, table clearing and periodic content were counted.
     - serious
     - Cut-pass lengths as cut, stream read back in its own stage, lazily initialised state tables, sub-streams by base-4 digit sum.
     - ``top_throughput`` (``make test-slow``) on textured segments; the 64-column periodic case and the per-lane shares are not reported yet.
   * - R8
     - Read-modify-write on single-port RAMs halved the decoder's decision rate.
     - serious
     - State tables and reconstruction buffers are banked or 1R1W.
     - ``test_dec_lane`` case ``decision_rate`` (8 bits per sample noise, 0.99 decisions per clock).
   * - R9
     - Header, CRC and length fields cost up to 0.7 dB at 32 by 128, against the 0.3 dB scan-order target.
     - serious
     - Field width follows the geometry; the classic SPIHT model carries the same header and CRC. The fixed-width fields were later replaced by per-pass width codes (R26).
     - ``make psnr``; the 0.3 dB target is missed and listed in the README.
   * - R10
     - A read error on the second source read of one segment arrives after the next segment's stream is placed behind it.
     - lesser
     - A stream written with OKAY responses is complete; a later decode-back failure is reported without invalidating it.
     - ``top_read_errors``.
   * - R11
     - Reconstruction-buffer quads that the decoder never reached kept values from an earlier segment.
     - lesser
     - Every quad of the reconstruction buffer is written for every segment.
     - ``test_dec_front`` case ``buffer_reuse``; no top-level case yet.
   * - R12
     - Abort during a descriptor fetch left a consumed descriptor without a tag for its record.
     - lesser
     - A descriptor whose fetch has not completed is not consumed.
     - ``top_abort_fetch``.
   * - R13
     - Read literally, a decode job's sample writes blocked the next encode job's stream writes.
     - lesser
     - The DMA engines are shared by per-burst arbitration.
     - No test yet; listed in the README.
   * - R14
     - The 9/7 gain bound was misstated, the row-pairing buffer was missing from the memory table, and the 5/3 adds and the squared-error accumulator were not pipelined.
     - lesser
     - Bound, memory table and pipelining corrected.
     - Per-unit synthesis at 480 MHz (``syn/run.sh synth``); ``test_checkerboard_coefficients`` and ``test_node_bounds_hold`` (model).
   * - R15
     - The header's budget field differs between budgets, so the prefix property as stated was false.
     - lesser
     - The budget field is set aside with the cut pass's fields and the CRC.
     - ``test_budget_and_prefix`` (model); ``test_assembler`` ladder; ``top_budget_ladder``.
   * - R16
     - With unit-gain 9/7 bands an error of one count weighs 16 in LL4 and 0.5 in HH1 under one bit-plane threshold, which loses about 5 dB at every rate.
     - serious
     - Orthonormal subband scaling up to one common power of two, with node widths recomputed for it.
     - ``make psnr`` (fixed against double 9/7 within 0.05 dB); ``test_97_fixed_tracks_double`` and ``test_node_bounds_hold`` (model); ``test_fwd_dwt`` and ``test_inv_dwt`` 9/7 cases.
   * - R17
     - A flat segment (n_top 0), or a final plane at or above n_top, gave a valid stream that the decoder rejected.
     - serious
     - The final plane is checked against the magnitude range only; when it is not below n_top the body is empty and every coefficient decodes to zero.
     - ``test_flat_segment`` and ``test_final_plane_at_or_above_top`` (model); ``test_dec_front`` case ``final_planes``; ``top_decode_flat_and_empty``.
   * - R18
     - One flipped bit in a length field of a complete stream moved the body end past the data, so the stream passed as a prefix without its CRC and wrong samples were written.
     - serious
     - Decode descriptors carry a complete-stream flag, always set for decode-back; the CRC is then checked before any write and the body must end where the CRC starts.
     - ``test_complete_flag_errors`` (model); ``test_dec_front`` case ``stream_errors``; ``top_decode_length_fields``.
   * - R19
     - Five upper planes of a smooth segment spent three root bits and three set bits per block each, about 0.6 dB against the scan-order target.
     - serious
     - Entry 0 carried one set covering nodes 1 to 4^L - 1. The group sets of R21 replaced it.
     - ``test_group_split_same_visit`` and ``test_state_invariants_every_pass`` (model); ``make psnr``.
   * - R20
     - An encode job read its source before an earlier decode job had written it, so stale data was committed and a false lossless fault raised.
     - lesser
     - The specification states that descriptors are not ordered through memory and that software orders such jobs by records.
     - None; the behaviour is specified, not checked.
   * - R21
     - Group sets over four blocks overlapped the root set of entry 0. When the HL group set split, node 1 needed a state while nodes 2 and 3 stayed grouped, and quad 0 had one reached flag, so node 2 could be listed twice or node 1 not at all.
     - serious
     - The group sets replace the root set. Entry 0 holds no set, and nodes 1 to 3 and their sets are reached only through the group set of their band.
     - ``test_state_invariants_every_pass`` and ``test_one_band_one_block`` (model, L = 1 to 4, each band); lane tests and state-rule proofs of the group table are still to be written.
   * - R22
     - The look-ahead fetch chose the next table word before a split in the last word of a level phase had set its child word's summary bit, so the new entries were skipped in that plane and the decoder lost sync.
     - serious
     - A split sets its child word's summary bit when the decision is made, and the search is repeated after the last set decision of a phase, a step and a pass.
     - ``test_split_in_last_word`` and ``test_found_in_last_entry`` (model, cases ``split_in_last_word`` and ``found_in_last_entry``); lane and top-level runs of these cases on both builds are still to be written.
   * - R23
     - A cut-pass field width taken from the whole parts was known only when the slowest lane finished the pass, so every lane had to finish the cut pass.
     - serious
     - The cut pass's width code and part room depend on the room alone, and the prefix property sets every width code and length field aside.
     - ``test_budget_and_prefix``, ``test_prefix_inside_one_pass``, ``test_cut_room_steps`` and ``test_cut_pass_lengths`` (model); the throughput run showing lanes stopping at the cut is still to be written.
   * - R24
     - The worst-case part counted only D and L sets (37,760 bits at 32 by 2048), so a lane buffer of that size hung in mid-pass and a field check at that figure rejected valid streams.
     - serious
     - One formula, ``P_v = n_v * T(L) + G_v * U(L)`` (37,856 bits at 32 by 2048 and L = 4), sizes the lane buffers, the geometry bound and the field check.
     - ``test_every_set_first_pass`` (model, magnitudes 32 to 63 made by the inverse 5/3, at 32 by 2048 with 16-bit samples, 32 by 1024 with 12-bit samples and 32 by 128) and ``test_worst_case_part``.
   * - R25
     - A table word of four ``TYPE_B`` entries that all split needed four child-word writes and its own write-back on the 1R1W port, which is 0.8 decisions per clock.
     - lesser
     - A per-word activation flag in flip-flops makes a split write no RAM, and the child word's entries read as ``TYPE_A`` on their first read.
     - The lane rate report on a segment where whole words split in one plane is still to be written.
   * - R26
     - Compact length fields were estimated at about 0.9 dB at 32 by 128 and 0.5 bits per sample, against the 0.3 dB scan-order target.
     - lesser
     - Per-pass width codes were measured against fields coded as changes from the previous pass, which gained less than 0.1 dB, so the width code was kept.
     - ``make psnr``; the target is met at 32 by 2048 and missed at 32 by 128, which the README lists.
   * - R27
     - A pass that fitted with its own fields was cut. At 32 by 128 a final pass of four 1,000-bit parts (w_p = 10) with exactly 4,044 bits of room got w_c = 12 and R = 3,992, so sub-stream 3 lost 8 bits and a lossless job given its own length came back lossy.
     - serious
     - A pass is whole when ``c + 4 * w_p`` plus its parts fits the room. Only a pass that does not fit is cut with w_c and R.
     - ``test_budget_at_stream_length`` (model, budgets of the stream length, one and two bytes more, and at every pass end, at 32 by 128 and 32 by 2048).
   * - R28
     - Lane buffers sized by the earlier figures (37,760 bits, and 75,520 for the small build's lane) were below the new worst-case part (37,856 and 75,712), so the worst-case segment hung.
     - serious
     - Lane buffers and decoder input buffers are sized by ``P_v``.
     - ``test_every_set_first_pass`` (model) gives the part sizes; the worst-case run on both builds is still to be written.
   * - R29
     - A group split made entry β of four blocks ``TYPE_A`` in one decision, which is four table words. A per-word activation flag would also have activated entries 0, 2 and 3 and listed D(2) twice, and writing the words costs three extra clocks per split.
     - lesser
     - Entry β reads as ``TYPE_A`` while it is stored ``IDLE`` and its group set is ``DONE``, so a split writes only the group word. The lane bypasses a word rewritten within its pipeline depth.
     - ``test_one_band_one_block`` (model); the lane state comparison and a rate report where every group set splits in one plane are still to be written.
   * - R30
     - A decoder lane's group table kept the ``DONE`` states of the previous segment, so a second segment at the same levels lost sync in its first pass.
     - lesser
     - The group table is initialised lazily at the start of every segment, like the state table.
     - Two segments back to back in one decoder lane at L = 1 and L = 2 are still to be written.
