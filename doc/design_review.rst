Design review
=============

The plan of Chimes-ICU was reviewed before design work by reviewers who had only the requirements and the plan.
They worked concrete cases through it, recomputed its budgets and reported faults they could show.
A second reading of the plan against the requirements added the cases from R16 on.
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
     - Field width follows the geometry; the classic SPIHT model carries the same header and CRC.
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
     - Entry 0 carries one set covering nodes 1 to 4^L - 1, so until it is significant one bit per block covers everything but LL.
     - ``test_same_visit_type_b`` and ``test_state_invariants_every_pass`` (model); ``make psnr``, where the scan-order target is still missed.
   * - R20
     - An encode job read its source before an earlier decode job had written it, so stale data was committed and a false lossless fault raised.
     - lesser
     - The specification states that descriptors are not ordered through memory and that software orders such jobs by records.
     - None; the behaviour is specified, not checked.
