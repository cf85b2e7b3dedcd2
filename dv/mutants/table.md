# Mutants

Each row is a deliberate one-line fault, a test bug put in on purpose. It is applied to a copy of rtl/ by
run.py and never to rtl/ itself. The lines are drawn by draw.py with shuf, half of them in control logic, from a
random source of 64 KiB that draw.py makes from the seed of each draw. A row leaves the table only when its mutant
does not build or its line is gone, and a later draw only adds rows until 30 are live. A row whose mutant is
proved equivalent stays in the table but is not live, so the next draw replaces it. The table is committed
before any run.

Each row names the one test that judges it, and run.py stops that test's regression at its first failing
cocotb test. Row 6 (a FIFO's write pointer) is judged by the read DMA's unit test, where the FIFO RAM's checker
fails within 100 ns; the top-level codec case it named before failed only at its cycle watchdog, after
12 minutes of wall-clock time on a loaded machine, near the 900 s wall-clock limit of CI.

A run that reaches the wall-clock limit is neither a kill nor a survival. Its row is not decided, and run.py fails
on it even when the row is listed below. Row 8 (the flush and reset clear of the inverse fetch's return collector)
is killed by the fetch checker's rule that a level pushes and offers no word from a flush or a reset to its next
start. The first case of its test flushes the transform in a clock in which a level below the top moves a word.

| row | line | kind | operator | old text | new text | test |
|---|---|---|---|---|---|---|
| 3 | icu_read_port.v:122 | control | swap_constant | `` beats_left_reg <= beats_left_reg - {{(ROW_BEAT_BITS - LEN_BITS) {1'b0}}, next_len}; `` | `` beats_left_reg <= beats_left_reg - {{(ROW_BEAT_BITS - LEN_BITS) {1'b1}}, next_len}; `` | dv/tests/unit/test_read_dma.py::test_read_dma[small] |
| 4 | icu_tree_writer.v:87 | control | invert_condition | `` if (!rst_n \|\| flush) begin `` | `` if (!(!rst_n \|\| flush)) begin `` | dv/tests/unit/test_tree_writer.py::test_tree_writer[small] |
| 5 | icu_scheduler.v:620 | control | off_by_one | `` s2_corr_reg <= 16'd0; `` | `` s2_corr_reg <= 16'd1; `` | dv/tests/unit/test_scheduler.py::test_scheduler[small] |
| 6 | icu_fifo.v:44 | control | swap_constant | `` wr_ptr_reg <= {PTR_BITS{1'b0}}; `` | `` wr_ptr_reg <= {PTR_BITS{1'b1}}; `` | dv/tests/unit/test_read_dma.py::test_read_dma[small] |
| 8 | icu_inv_fetch.v:167 | control | or_to_and | `` if (!rst_n \|\| flush \|\| start) begin `` | `` if (!rst_n && flush \|\| start) begin `` | dv/tests/unit/test_inv_dwt.py::test_inv_dwt[small] |
| 9 | icu_scheduler.v:671 | control | off_by_one | `` s3_corr_reg <= 16'd0; `` | `` s3_corr_reg <= 16'd1; `` | dv/tests/unit/test_scheduler.py::test_scheduler[small] |
| 10 | icu_scheduler.v:629 | control | and_to_or | `` if (s2_finish && (s2_status != `ICU_ST_OK)) begin `` | `` if (s2_finish \|\| (s2_status != `ICU_ST_OK)) begin `` | dv/tests/unit/test_scheduler.py::test_scheduler[small] |
| 11 | icu_regs.v:166 | control | swap_constant | `` enable_reg <= 1'b0; `` | `` enable_reg <= 1'b1; `` | dv/tests/unit/test_regs.py::test_regs[small] |
| 14 | icu_assembler.v:532 | control | invert_condition | `` if (count_reg < 9'd128) state_reg <= ST_CRC_BYTES; `` | `` if (!(count_reg < 9'd128)) state_reg <= ST_CRC_BYTES; `` | dv/tests/unit/test_assembler.py::test_assembler[small] |
| 15 | icu_enc_control.v:203 | control | swap_constant | `` plane_reg <= plane_reg - 1'b1; `` | `` plane_reg <= plane_reg - 1'b0; `` | dv/tests/unit/test_enc_lane.py::test_enc_lane[small0] |
| 17 | icu_assembler.v:270 | data | off_by_one | `` 3'd0, `` | `` 3'd1, `` | dv/tests/unit/test_assembler.py::test_assembler[small] |
| 18 | icu_job_queue.v:450 | data | off_by_one | `` 3'd0, `` | `` 3'd1, `` | dv/tests/unit/test_regs.py::test_regs[small] |
| 20 | icu_regs.v:270 | data | drop_term | `` assign enable_rise = enable_set && !enable_clear && !halt_set; `` | `` assign enable_rise = enable_set && !enable_clear; `` | dv/tests/unit/test_regs.py::test_regs[small] |
| 21 | icu_maxplane.v:63 | data | swap_constant | `` bit_length = {PLANE_BITS{1'b0}}; `` | `` bit_length = {PLANE_BITS{1'b1}}; `` | dv/tests/unit/test_tree_writer.py::test_tree_writer[small] |
| 23 | icu_read_port.v:121 | data | swap_constant | `` {BEAT_BYTES_LOG2{1'b0}}}; `` | `` {BEAT_BYTES_LOG2{1'b1}}}; `` | dv/tests/unit/test_read_dma.py::test_read_dma[small] |
| 24 | icu_write_dma.v:377 | data | and_to_or | `` assign queue_take = !w_active_reg && queue_out_valid; `` | `` assign queue_take = !w_active_reg \|\| queue_out_valid; `` | dv/tests/unit/test_write_dma.py::test_write_dma |
| 25 | icu_read_unpack.v:157 | data | and_to_or | `` assign err = smp_valid && smp_ready && smp_last && out_entry[OUT_BITS-2]; `` | `` assign err = smp_valid \|\| smp_ready && smp_last && out_entry[OUT_BITS-2]; `` | dv/tests/unit/test_read_dma.py::test_read_dma[small] |
| 30 | icu_job_queue.v:512 | data | swap_constant | `` event_lossless <= 1'b0; `` | `` event_lossless <= 1'b1; `` | dv/tests/unit/test_regs.py::test_regs[small] |
| 31 | icu_regs.v:188 | control | swap_constant | `` int_enable_reg <= {`ICU_INT_BITS{1'b0}}; `` | `` int_enable_reg <= {`ICU_INT_BITS{1'b1}}; `` | dv/tests/unit/test_regs.py::test_regs[small] |
| 32 | icu_scheduler.v:549 | control | invert_condition | `` if (s2_finish) begin `` | `` if (!(s2_finish)) begin `` | dv/tests/unit/test_scheduler.py::test_scheduler[small] |
| 33 | icu_inv_dwt.v:624 | control | swap_constant | `` if (start) ecc_error_reg <= 1'b0; `` | `` if (start) ecc_error_reg <= 1'b1; `` | dv/tests/unit/test_inv_dwt.py::test_inv_dwt[small] |
| 34 | icu_scheduler.v:495 | control | plus_to_minus | `` s4_ptr_reg  <= s4_ptr_reg + 1'b1; `` | `` s4_ptr_reg  <= s4_ptr_reg - 1'b1; `` | dv/tests/unit/test_scheduler.py::test_scheduler[small] |
| 35 | icu_dec_update.v:45 | control | plus_to_minus | `` valid_reg <= {(READ_DELAY + 1) {1'b0}}; `` | `` valid_reg <= {(READ_DELAY - 1) {1'b0}}; `` | dv/tests/unit/test_dec_lane.py::test_dec_lane[small] |
| 36 | icu_enc_control.v:241 | data | plus_to_minus | `` for (s = 0; s < SUBS; s = s + 1) begin `` | `` for (s = 0; s < SUBS; s = s - 1) begin `` | dv/tests/unit/test_enc_lane.py::test_enc_lane[small0] |
| 37 | icu_dec_front.v:238 | data | plus_to_minus | `` for (b = 0; b < 16; b = b + 1) swap_bytes[(15-b)*8+:8] = word[b*8+:8]; `` | `` for (b = 0; b < 16; b = b - 1) swap_bytes[(15-b)*8+:8] = word[b*8+:8]; `` | dv/tests/unit/test_dec_front.py::test_dec_front[lossless_round_trip-small] |
| 38 | icu_hdr_check.v:177 | data | off_by_one | `` 3'd1: high = n << 3; `` | `` 3'd2: high = n << 3; `` | dv/tests/unit/test_dec_front.py::test_dec_front[part_bounds-small] |
| 39 | icu_read_port.v:77 | data | swap_constant | `` assign row_len = (beats_left_reg < {{(ROW_BEAT_BITS - LEN_BITS) {1'b0}}, MAX_LEN}) ? `` | `` assign row_len = (beats_left_reg < {{(ROW_BEAT_BITS - LEN_BITS) {1'b1}}, MAX_LEN}) ? `` | dv/tests/unit/test_read_dma.py::test_read_dma[small] |
| 40 | icu_dec_decide.v:213 | data | ne_to_eq | `` (split_set && (sig != 4'b1111)); `` | `` (split_set && (sig == 4'b1111)); `` | dv/tests/unit/test_dec_lane.py::test_dec_lane[small] |
| 41 | icu_scheduler.v:466 | data | swap_constant | `` x_busy_reg[xbuf_reg[s2_slot_reg]] <= 1'b0; `` | `` x_busy_reg[xbuf_reg[s2_slot_reg]] <= 1'b1; `` | dv/tests/unit/test_scheduler.py::test_scheduler[small] |
| 42 | icu_inv_engine.v:193 | data | drop_term | `` assign kind[KIND_EMIT_ODD] = pass_odd && pass_late; `` | `` assign kind[KIND_EMIT_ODD] = pass_odd; `` | dv/tests/unit/test_inv_dwt.py::test_inv_dwt[small] |
| 43 | icu_quality.v:163 | control | or_to_and | `` if (!rst_n \|\| start) begin `` | `` if (!rst_n && start) begin `` | dv/tests/unit/test_quality.py::test_quality[small] |
| 44 | icu_inv_step.v:171 | control | off_by_one | `` odd_reg   <= (AHEAD != 0) ? updated : odd_3; `` | `` odd_reg   <= (AHEAD != 1) ? updated : odd_3; `` | dv/tests/unit/test_inv_dwt.py::test_inv_dwt[small] |
| 46 | icu_regs.v:79 | data | off_by_one | `` ((SAMPLE_BITS & 32'h1F) << 8) \| ((MAX_COLUMNS & 32'hFFF) << 16); `` | `` ((SAMPLE_BITS & 32'h1F) << 9) \| ((MAX_COLUMNS & 32'hFFF) << 16); `` | dv/tests/unit/test_regs.py::test_regs[small] |
| 47 | icu_enc_visit.v:61 | data | plus_to_minus | `` for (n = 0; n < MAG_BITS; n = n + 1) begin `` | `` for (n = 0; n < MAG_BITS; n = n - 1) begin `` | dv/tests/unit/test_enc_lane.py::test_enc_visit_bit_length[small] |

## Draws

| draw | seed | rows added |
|---|---|---|
| 1 | 20261220 | 1 to 30 |
| 2 | 20261221 | 31 to 42 |
| 3 | 20261222 | 43 to 45 |
| 4 | 20261223 | 46 to 46 |
| 5 | 20261224 | 47 to 47 |

## Survivors

Rows whose mutant passed its test. Rows 5, 20 and 35 are proved equivalent by eqy, and row 37 by a lemma on its loop, so none of them counts as live and run.py does not run them.

| row | reason |
|---|---|
| 5 | equivalent, proved by eqy on both builds (`dv/mutants/equiv/row05_scheduler_corrected_count_large.eqy` and `_small.eqy`, `icu_scheduler` from reset, every partition proved by induction or abc pdr without a bound): `s2_corr_reg` is read only at `s2_finish`, which needs `s2_busy_reg`, and the `s2_go` that sets `s2_busy_reg` also clears the count |
| 20 | equivalent, proved by eqy on both builds (`dv/mutants/equiv/row20_regs_enable_rise_large.eqy` and `_small.eqy`, `icu_top` from reset with `icu_regs` and `icu_job_queue` only, every other unit removed and its outputs free, all 3,533 partitions proved by induction): `icu_job_queue` loads `halt_set` and `enable_clear` from the same registered halt event, so `!enable_clear` implies `!halt_set`. The mutant is not equivalent in `icu_regs` alone, where the two are independent inputs |
| 35 | equivalent, proved by eqy on both builds (`dv/mutants/equiv/row35_dec_update_valid_reset_large.eqy` and `_small.eqy`, `icu_dec_update` from reset, induction or abc pdr without a bound): the narrower zero constant is zero-extended to the register's width, so the reset value is unchanged |
| 37 | equivalent, proved by sby (`dv/mutants/equiv/row37_swap_loop.sby`, no build parameter enters the function): the mutated loop steps its 32-bit signed index down from 0 to -2^31 and leaves when it wraps to 2^31 - 1. In every pass the write base (15 - b) * 8 and the read base b * 8 add up to 120 modulo 2^32, so a pass whose write lies inside the result moves byte 15 - j of the word to byte j, and every other pass writes outside the result, which has no effect. The passes at b = 0 and b = 15 - j - 2^29 write every byte, so the function returns the byte swap for every word, as the unchanged line does. The mutant costs only simulation time (its first clock edge in `icu_dec_tb` came after 326 s), and eqy cannot unroll the loop, so the lemma is proved on one pass with the index free |
