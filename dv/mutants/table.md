# Mutants

Each row is a deliberate one-line fault, a test bug put in on purpose. It is applied to a copy of rtl/ by
run.py and never to rtl/ itself. The lines are drawn by draw.py with shuf, half of them in control logic, from a
random source of 64 KiB that draw.py makes from the seed of each draw. A row leaves the table only when its mutant
does not build or its line is gone, and a later draw only adds rows until 30 are live. A row whose mutant is
proved equivalent stays in the table but is not live, so the next draw replaces it. The table is committed
before any run. `run.py --check-lines` checks that the old text of every row stands at its line, and run.py and
draw.py stop with the rows that do not. `run.py --renumber` moves a row whose old text now stands on exactly one
other line of the same file to that line and rewrites the table. Any other row is renumbered by hand or leaves
the table with its reason.

Each row names the one test that judges it, and run.py stops that test's regression at its first failing
cocotb test. Row 6 (a FIFO's write pointer) is judged by the read DMA's unit test, where the FIFO RAM's checker
fails within 100 ns; the top-level codec case it named before failed only at its cycle watchdog, after
12 minutes of wall-clock time on a loaded machine, near the 900 s wall-clock limit of CI.

A run that reaches the wall-clock limit is neither a kill nor a survival. Its row is not decided, and run.py fails
on it even when the row is listed below. Row 8 (the flush and reset clear of the inverse fetch's return collector)
is killed by the fetch checker's rule that a level pushes and offers no word from a flush or a reset to its next
start. The first case of its test flushes the transform in a clock in which a level below the top moves a word.

Rows 16 and 28 left the table when the transform and coder rework deleted `icu_enc_scan.v` and
`icu_inv97_col.v`. Both had survived, and the logic of both lines is still in the design. Row 45 left when the
decoder's search moved to its two-level summary in RAM, with no verdict recorded, and its loop over the summary
rows is now a loop over the chunks of the same summary. Each comes back with its old operator on the line that now
does its job.

| old row | old line | job | line now | row now |
|---|---|---|---|---|
| 16 | `icu_enc_scan.v:110`, `` padded = {{(64 - WORDS) {1'b0}}, value}; `` | pads the summary of words with work into the 64-bit first-set search for the next word | `icu_enc_search.v:107`, the same padding of the slot's chunk summary for the next chunk | 48 |
| 28 | `icu_inv97_col.v:234`, `` assign odd_we = leave && end_kind_reg[KIND_EMIT_EVEN]; `` | write enable of the odd row's line buffer, gated by the beat kind | `icu_inv_col.v:99`, the write enable of all five line buffers, and `icu_inv_engine.v:191`, the beat kind that enables the odd buffer alone | 49 and 51 |
| 45 | `icu_dec_visit.v:174`, `` for (row = 0; row < ROWS; row = row + 1) begin `` | loop over the summary rows of the decoder's search | `icu_dec_visit.v:253`, the loop over the summary's chunks | 50 |

Line 99 of `icu_inv_col.v` is one generate line for the five line buffers, so row 49 widens the writes of all of
them, and its test fails on a wrong sample. Row 51 puts the operator on the odd buffer's own kind. The operator
drops the last term, `pass_late`, so the odd buffer is also written in pass 0 of each level. The old fault wrote the
odd buffer on every beat, and a probe outside the table that sets the odd buffer's kind to 1 passed
`test_inv_dwt[small]` as well.

Rows 1, 2, 7, 12, 13, 19, 22, 26, 27 and 29 left in the same rework after their tests had killed them (the
survivor list of that time names rows 5, 8, 16, 20 and 28 only), so they do not come back. No fault has been
rewritten and no line redrawn. Rows whose lines moved follow them to their new line numbers or files (row 15 into
`icu_enc_control.v`, and row 38 into `icu_part_bound.vh`, the worst-case part shared by the header check, the
descriptor check, the encoder geometry and the lane buffer sizes, so its mutant reaches all of them). Three rows name another test than at their draw: row 6 the read DMA's
unit test instead of a top-level codec case, row 38 `part_bounds` instead of `corrupted_headers`, and row 47 the
visit stage's bit-length bench instead of `test_enc_lane[small0]`.

Row 36 (`icu_enc_control.v:241`, `` for (s = 0; s < SUBS; s = s + 1) begin `` with `s = s - 1`) left the table
because its mutant does not build. Its loop ends only when the integer wraps, and `make elab` on a copy of the
repository with the row applied fails in both builds at that line:

```
rtl/icu_enc_control.v:241:7: error: unroll limit of 4000 exhausted [--unroll-limit=]
```

Verilator does build it, and its simulation runs out of memory within the first clock edge, before the
testbench's watchdog can fire. That is a crash, which kills nothing.

run.py prints every row's result with its wall-clock and processor seconds, and at the end the counts of rows
killed, survived, equivalent and not decided. Equivalent rows are reported from their proofs and not run.

| row | line | kind | operator | old text | new text | test |
|---|---|---|---|---|---|---|
| 3 | icu_read_port.v:122 | control | swap_constant | `` beats_left_reg <= beats_left_reg - {{(ROW_BEAT_BITS - LEN_BITS) {1'b0}}, next_len}; `` | `` beats_left_reg <= beats_left_reg - {{(ROW_BEAT_BITS - LEN_BITS) {1'b1}}, next_len}; `` | dv/tests/unit/test_read_dma.py::test_read_dma[small] |
| 4 | icu_tree_writer.v:87 | control | invert_condition | `` if (!rst_n \|\| flush) begin `` | `` if (!(!rst_n \|\| flush)) begin `` | dv/tests/unit/test_tree_writer.py::test_tree_writer[small] |
| 5 | icu_scheduler.v:653 | control | off_by_one | `` s2_corr_reg <= 16'd0; `` | `` s2_corr_reg <= 16'd1; `` | dv/tests/unit/test_scheduler.py::test_scheduler[small] |
| 6 | icu_fifo.v:44 | control | swap_constant | `` wr_ptr_reg <= {PTR_BITS{1'b0}}; `` | `` wr_ptr_reg <= {PTR_BITS{1'b1}}; `` | dv/tests/unit/test_read_dma.py::test_read_dma[small] |
| 8 | icu_inv_fetch.v:167 | control | or_to_and | `` if (!rst_n \|\| flush \|\| start) begin `` | `` if (!rst_n && flush \|\| start) begin `` | dv/tests/unit/test_inv_dwt.py::test_inv_dwt[small] |
| 9 | icu_scheduler.v:704 | control | off_by_one | `` s3_corr_reg <= 16'd0; `` | `` s3_corr_reg <= 16'd1; `` | dv/tests/unit/test_scheduler.py::test_scheduler[small] |
| 10 | icu_scheduler.v:662 | control | and_to_or | `` if (s2_finish && (s2_status != `ICU_ST_OK)) begin `` | `` if (s2_finish \|\| (s2_status != `ICU_ST_OK)) begin `` | dv/tests/unit/test_scheduler.py::test_scheduler[small] |
| 11 | icu_regs.v:166 | control | swap_constant | `` enable_reg <= 1'b0; `` | `` enable_reg <= 1'b1; `` | dv/tests/unit/test_regs.py::test_regs[small] |
| 14 | icu_assembler.v:532 | control | invert_condition | `` if (count_reg < 9'd128) state_reg <= ST_CRC_BYTES; `` | `` if (!(count_reg < 9'd128)) state_reg <= ST_CRC_BYTES; `` | dv/tests/unit/test_assembler.py::test_assembler[small] |
| 15 | icu_enc_control.v:203 | control | swap_constant | `` plane_reg <= plane_reg - 1'b1; `` | `` plane_reg <= plane_reg - 1'b0; `` | dv/tests/unit/test_enc_lane.py::test_enc_lane[small0] |
| 17 | icu_assembler.v:270 | data | off_by_one | `` 3'd0, `` | `` 3'd1, `` | dv/tests/unit/test_assembler.py::test_assembler[small] |
| 18 | icu_job_queue.v:471 | data | off_by_one | `` 3'd0, `` | `` 3'd1, `` | dv/tests/unit/test_regs.py::test_regs[small] |
| 20 | icu_regs.v:270 | data | drop_term | `` assign enable_rise = enable_set && !enable_clear && !halt_set; `` | `` assign enable_rise = enable_set && !enable_clear; `` | dv/tests/unit/test_regs.py::test_regs[small] |
| 21 | icu_maxplane.v:63 | data | swap_constant | `` bit_length = {PLANE_BITS{1'b0}}; `` | `` bit_length = {PLANE_BITS{1'b1}}; `` | dv/tests/unit/test_tree_writer.py::test_tree_writer[small] |
| 23 | icu_read_port.v:121 | data | swap_constant | `` {BEAT_BYTES_LOG2{1'b0}}}; `` | `` {BEAT_BYTES_LOG2{1'b1}}}; `` | dv/tests/unit/test_read_dma.py::test_read_dma[small] |
| 24 | icu_write_dma.v:379 | data | and_to_or | `` assign queue_take = !w_active_reg && queue_out_valid; `` | `` assign queue_take = !w_active_reg \|\| queue_out_valid; `` | dv/tests/unit/test_write_dma.py::test_write_dma |
| 25 | icu_read_unpack.v:157 | data | and_to_or | `` assign err = smp_valid && smp_ready && smp_last && out_entry[OUT_BITS-2]; `` | `` assign err = smp_valid \|\| smp_ready && smp_last && out_entry[OUT_BITS-2]; `` | dv/tests/unit/test_read_dma.py::test_read_dma[small] |
| 30 | icu_job_queue.v:556 | data | swap_constant | `` event_lossless <= 1'b0; `` | `` event_lossless <= 1'b1; `` | dv/tests/unit/test_regs.py::test_regs[small] |
| 31 | icu_regs.v:188 | control | swap_constant | `` int_enable_reg <= {`ICU_INT_BITS{1'b0}}; `` | `` int_enable_reg <= {`ICU_INT_BITS{1'b1}}; `` | dv/tests/unit/test_regs.py::test_regs[small] |
| 32 | icu_scheduler.v:582 | control | invert_condition | `` if (s2_finish) begin `` | `` if (!(s2_finish)) begin `` | dv/tests/unit/test_scheduler.py::test_scheduler[small] |
| 33 | icu_inv_dwt.v:658 | control | swap_constant | `` if (start) ecc_error_reg <= 1'b0; `` | `` if (start) ecc_error_reg <= 1'b1; `` | dv/tests/unit/test_inv_dwt.py::test_inv_dwt[small] |
| 34 | icu_scheduler.v:528 | control | plus_to_minus | `` s4_ptr_reg  <= s4_ptr_reg + 1'b1; `` | `` s4_ptr_reg  <= s4_ptr_reg - 1'b1; `` | dv/tests/unit/test_scheduler.py::test_scheduler[small] |
| 35 | icu_dec_update.v:45 | control | plus_to_minus | `` valid_reg <= {(READ_DELAY + 1) {1'b0}}; `` | `` valid_reg <= {(READ_DELAY - 1) {1'b0}}; `` | dv/tests/unit/test_dec_lane.py::test_dec_lane[small] |
| 37 | icu_dec_front.v:246 | data | plus_to_minus | `` for (b = 0; b < 16; b = b + 1) swap_bytes[(15-b)*8+:8] = word[b*8+:8]; `` | `` for (b = 0; b < 16; b = b - 1) swap_bytes[(15-b)*8+:8] = word[b*8+:8]; `` | dv/tests/unit/test_dec_front.py::test_dec_front[lossless_round_trip-small] |
| 38 | icu_part_bound.vh:13 | data | off_by_one | `` 3'd1: high = n << 3; `` | `` 3'd2: high = n << 3; `` | dv/tests/unit/test_dec_front.py::test_dec_front[part_bounds-small] |
| 39 | icu_read_port.v:77 | data | swap_constant | `` assign row_len = (beats_left_reg < {{(ROW_BEAT_BITS - LEN_BITS) {1'b0}}, MAX_LEN}) ? `` | `` assign row_len = (beats_left_reg < {{(ROW_BEAT_BITS - LEN_BITS) {1'b1}}, MAX_LEN}) ? `` | dv/tests/unit/test_read_dma.py::test_read_dma[small] |
| 40 | icu_dec_decide.v:212 | data | ne_to_eq | `` (split_set && (sig != 4'b1111)); `` | `` (split_set && (sig == 4'b1111)); `` | dv/tests/unit/test_dec_lane.py::test_dec_lane[small] |
| 41 | icu_scheduler.v:499 | data | swap_constant | `` x_busy_reg[xbuf_reg[s2_slot_reg]] <= 1'b0; `` | `` x_busy_reg[xbuf_reg[s2_slot_reg]] <= 1'b1; `` | dv/tests/unit/test_scheduler.py::test_scheduler[small] |
| 42 | icu_inv_engine.v:193 | data | drop_term | `` assign kind[KIND_EMIT_ODD] = pass_odd && pass_late; `` | `` assign kind[KIND_EMIT_ODD] = pass_odd; `` | dv/tests/unit/test_inv_dwt.py::test_inv_dwt[small] |
| 43 | icu_quality.v:163 | control | or_to_and | `` if (!rst_n \|\| start) begin `` | `` if (!rst_n && start) begin `` | dv/tests/unit/test_quality.py::test_quality[small] |
| 44 | icu_inv_step.v:172 | control | off_by_one | `` odd_reg   <= (AHEAD != 0) ? updated : odd_3; `` | `` odd_reg   <= (AHEAD != 1) ? updated : odd_3; `` | dv/tests/unit/test_inv_dwt.py::test_inv_dwt[small] |
| 46 | icu_regs.v:79 | data | off_by_one | `` ((SAMPLE_BITS & 32'h1F) << 8) \| ((MAX_COLUMNS & 32'hFFF) << 16); `` | `` ((SAMPLE_BITS & 32'h1F) << 9) \| ((MAX_COLUMNS & 32'hFFF) << 16); `` | dv/tests/unit/test_regs.py::test_regs[small] |
| 47 | icu_enc_visit.v:61 | data | plus_to_minus | `` for (n = 0; n < MAG_BITS; n = n + 1) begin `` | `` for (n = 0; n < MAG_BITS; n = n - 1) begin `` | dv/tests/unit/test_enc_lane.py::test_enc_visit_bit_length[small] |
| 48 | icu_enc_search.v:155 | data | off_by_one | `` index = first_of_64({{(64 - SLOT_CHUNKS) {1'b0}}, value}); `` | `` index = first_of_64({{(65 - SLOT_CHUNKS) {1'b0}}, value}); `` | dv/tests/unit/test_enc_lane.py::test_enc_lane[small0] |
| 49 | icu_inv_col.v:161 | data | drop_term | `` wire write = valid_reg[USE_STAGE] && use_kind[WRITE_KIND]; `` | `` wire write = valid_reg[USE_STAGE]; `` | dv/tests/unit/test_inv_dwt.py::test_inv_dwt[small] |
| 50 | icu_dec_visit.v:253 | data | less_to_less_equal | `` for (chunk_index = 0; chunk_index < CHUNKS; chunk_index = chunk_index + 1) begin `` | `` for (chunk_index = 0; chunk_index <= CHUNKS; chunk_index = chunk_index + 1) begin `` | dv/tests/unit/test_dec_lane.py::test_dec_lane[small] |
| 51 | icu_inv_engine.v:191 | data | drop_term | `` assign kind[KIND_WRITE_ODD] = !pass_odd && pass_late; `` | `` assign kind[KIND_WRITE_ODD] = !pass_odd; `` | dv/tests/unit/test_inv_dwt.py::test_inv_dwt[small] |

## Draws

| draw | seed | rows added |
|---|---|---|
| 1 | 20261220 | 1 to 30 |
| 2 | 20261221 | 31 to 42 |
| 3 | 20261222 | 43 to 45 |
| 4 | 20261223 | 46 to 46 |
| 5 | 20261224 | 47 to 47 |

Rows 48 to 51 are not drawn. They restore rows 16, 28 and 45 as described above. Row 48 moved again when the
encoder's search maps moved into RAM: the padding of the slot's chunk summary into the first-set search now
stands in the fetch's `first_chunk`, which picks the next chunk with work, and the row keeps its operator there.

With row 51 proved equivalent and row 36 gone, the table holds 30 live rows, 15 of each kind, so draw.py adds no row.

## Survivors

Rows whose mutant passed its test. Rows 5, 20 and 35 are proved equivalent by eqy, rows 37, 48 and 50 by sby on a
copy of the mutated logic with its inputs free, and row 51 by sby on a miter of its whole unit, so none of them counts
as live and run.py does not run them. No row is waived.

| row | reason |
|---|---|
| 5 | equivalent, proved by eqy on both builds (`dv/mutants/equiv/row05_scheduler_corrected_count_large.eqy` and `_small.eqy`, `icu_scheduler` from reset, every partition proved by induction or abc pdr without a bound): `s2_corr_reg` is read only at `s2_finish`, which needs `s2_busy_reg`, and the `s2_go` that sets `s2_busy_reg` also clears the count. Both builds were proved again on the present scheduler, which takes SECDED flags only while their stage runs, the large in 158 s and the small in 151 s |
| 20 | equivalent, proved by eqy on both builds (`dv/mutants/equiv/row20_regs_enable_rise_large.eqy` and `_small.eqy`, `icu_top` from reset with `icu_regs` and `icu_job_queue` only, every other unit removed and its outputs free, all 3,535 partitions proved by induction): `icu_job_queue` loads `halt_set` and `enable_clear` from the same registered halt event, so `!enable_clear` implies `!halt_set`. The mutant is not equivalent in `icu_regs` alone, where the two are independent inputs |
| 35 | equivalent, proved by eqy on both builds (`dv/mutants/equiv/row35_dec_update_valid_reset_large.eqy` and `_small.eqy`, `icu_dec_update` from reset, induction or abc pdr without a bound): the narrower zero constant is zero-extended to the register's width, so the reset value is unchanged |
| 37 | equivalent, proved by sby (`dv/mutants/equiv/row37_swap_loop.sby`, no build parameter enters the function). The task `loop` runs the mutated loop one pass a clock on a free word held for the run (`row37_loop_model.v`): the 32-bit signed index starts at 0 and steps down while it is below 16, and a pass writes its byte only when the write base lies inside the 128-bit result. k-induction proves that the index stays at or below 0 until it wraps to 2^31 - 1, that the bytes written so far follow from the index alone, that every written byte holds the mirrored byte of the word, and that every byte is written when the loop leaves, so the result is the byte swap of the unchanged line. The tasks `prove` and `cover` show the step that the model rests on for every index value and reach a write of every byte. The model is a copy of the loop, in which a write outside the result is left out, as the language rule for an out-of-range part select gives. eqy cannot elaborate a loop of 2^31 + 1 passes. The mutant costs simulation time only (its first clock edge in `icu_dec_tb` came after 326 s) |
| 48 | equivalent, proved by sby on both builds (`dv/mutants/equiv/row48_padding.sby`, `POSITION_BITS` 10 for the large build and 9 for the small, the value of the one `icu_enc_search` of each build): the lemma holds the line and its mutant with the chunk summary free and proves the padded words equal, because the extra zero falls off the 64-bit argument. The lemma is a copy of the line, and nothing else in the unit differs. The eqy runs of the whole unit were made on the flip-flop search that the RAM search replaced, and left with it |
| 50 | equivalent, proved by sby on both builds (`dv/mutants/equiv/row50_chunk_loop.sby`, `WORD_BITS` 10 and 11, 16 and 32 chunks, the value of the one `icu_dec_visit` of each lane): the lemma holds the design's block and the mutated one with `window_level2`, `chunk_reg` and `range_end_reg` free and proves `later_chunks` equal. The extra pass at `chunk_index` = `CHUNKS` writes outside the vector, which has no effect. The cover tasks reach a set bit in every chunk after the first. The lemma is a copy of the block, and nothing else in the unit differs. No eqy run of the whole `icu_dec_visit` was made: its partitioning of the large build had not ended after 12 minutes |
| 51 | equivalent, proved by sby on both builds (`dv/mutants/equiv/row51_odd_buffer.sby`, `prove.py 51`), on a miter of the whole `icu_inv_engine`, gold and mutant on the same free inputs with the RAM model of `dv/formal`, for its level-1 instance and its shared instance of levels 2 to 4 in each build. The proof follows one place of the line buffers, picked by a free constant. The odd buffer is read only for the odd rows that pass 3 and later passes emit, and k-induction to depth 24 shows that an odd word that the mutant's pass-0 write made different is written again by the gold's pass-2 beat of the same word before any such read, or lies beyond the width of the segment (a wider segment aborted after its pass 0 leaves it there), so the column units deliver the same pairs (`column_*`). The row engines then deliver the same beats (`unit_*`, depth 8). The mutant's own write and an odd row of the same place after it are reached (`cover_shared_*`). The old fault of row 28 (a write on every beat) passed the same test in a probe |
