module icu_tree_addr_chk #(
    parameter LANES = 4,
    parameter MAX_COLUMNS = 2048,
    parameter COEF_ADDR_BITS = 12
) (
    input logic clk,
    input logic rst_n,
    input logic [11:0] cfg_width,
    input logic [2:0] cfg_levels,
    input logic in_valid,
    input logic [2:0] in_level,
    input logic [1:0] in_band,
    input logic [4:0] in_qrow,
    input logic [10:0] in_qcol,
    input logic out_valid,
    input logic [1:0] out_bank,
    input logic [COEF_ADDR_BITS-1:0] out_addr,
    input logic [1:0] out_v,
    input logic [13:0] out_block,
    input logic [11:0] out_local,
    input logic [5:0] out_quad
);

  localparam int WIDE = 24;

  function automatic logic [1:0] digit_sum(input logic [WIDE-1:0] value);
    logic [1:0] sum = 2'd0;
    for (int d = 0; d < WIDE / 2; d++) sum += value[2*d+:2];
    return sum;
  endfunction

  // reference place of a request, from the block numbering and the Morton order
  logic top_level;
  logic [2:0] depth;
  logic [4:0] row;
  logic [10:0] col;
  logic [2:0] y;
  logic [2:0] x;
  logic [5:0] node_quad;
  logic [WIDE-1:0] blocks_per_row;
  logic [WIDE-1:0] nblocks;
  logic [WIDE-1:0] stride;
  logic [WIDE-1:0] quads;
  logic [WIDE-1:0] bank_words;
  logic [WIDE-1:0] expected_block;
  logic [1:0] expected_v;
  logic [WIDE-1:0] expected_quad;
  logic [WIDE-1:0] expected_addr;
  logic in_segment;

  always_comb begin
    top_level = (in_level == cfg_levels);
    depth = cfg_levels - in_level;
    row = top_level ? in_qrow : {in_qrow[3:0], 1'b0};
    col = top_level ? in_qcol : {in_qcol[9:0], 1'b0};
    y = 3'(((4'(row) & ~(4'hF << depth)) | (4'(in_band[1]) << depth)) >> 1);
    x = 3'(((4'(col) & ~(4'hF << depth)) | (4'(in_band[0]) << depth)) >> 1);
    node_quad = top_level ? 6'd0 : {y[2], x[2], y[1], x[1], y[0], x[0]};
    blocks_per_row = WIDE'(cfg_width >> cfg_levels);
    nblocks = WIDE'(32 >> cfg_levels) * blocks_per_row;
    stride = (nblocks + 3) >> 2;
    quads = WIDE'(1) << (2 * (cfg_levels - 1));
    bank_words = WIDE'(4 / LANES) * stride * quads;
    expected_block = WIDE'(row >> depth) * blocks_per_row + WIDE'(col >> depth);
    expected_v = digit_sum(expected_block);
    expected_quad = WIDE'(node_quad);
    expected_addr = (WIDE'(expected_v) / WIDE'(LANES) * stride + (expected_block >> 2)) * quads + expected_quad;
    in_segment = in_valid && cfg_width <= 12'(MAX_COLUMNS) && in_level >= 3'd1 && in_level <= cfg_levels && (top_level || in_band != 2'd0) &&
        WIDE'(in_qrow) < (WIDE'(32 >> in_level) >> (top_level ? 0 : 1)) &&
        WIDE'(in_qcol) < (WIDE'(cfg_width >> in_level) >> (top_level ? 0 : 1));
  end

  // inverse map from the answer back to the request
  logic [WIDE-1:0] answer_quad;
  logic [WIDE-1:0] answer_tree;
  logic [WIDE-1:0] answer_local;
  logic [1:0] answer_v;
  logic [WIDE-1:0] answer_block;
  logic [2:0] answer_depth;
  logic [2:0] answer_level;
  logic [1:0] answer_band;
  logic [3:0] low_row;
  logic [3:0] low_col;
  logic [4:0] answer_qrow;
  logic [10:0] answer_qcol;
  logic [WIDE-1:0] blocks_per_row_pipe[2];
  logic [WIDE-1:0] stride_pipe[2];
  logic [2:0] levels_pipe[2];
  logic [WIDE-1:0] past_blocks_per_row;
  logic [WIDE-1:0] past_stride;
  logic [2:0] past_levels;

  always_ff @(posedge clk) begin
    blocks_per_row_pipe <= '{blocks_per_row, blocks_per_row_pipe[0]};
    stride_pipe <= '{stride, stride_pipe[0]};
    levels_pipe <= '{cfg_levels, levels_pipe[0]};
  end

  always_comb begin
    past_levels = levels_pipe[1];
    past_blocks_per_row = blocks_per_row_pipe[1];
    past_stride = stride_pipe[1];
    answer_quad = WIDE'(out_addr) & ((WIDE'(1) << (2 * (past_levels - 1))) - 1);
    answer_tree = WIDE'(out_addr) >> (2 * (past_levels - 1));
    answer_local = answer_tree % past_stride;
    answer_v = 2'((answer_tree / past_stride) * WIDE'(LANES) + WIDE'(out_bank));
    answer_block = {answer_local[WIDE-3:0], 2'(answer_v - digit_sum(answer_local))};
    answer_depth = 3'd0;
    for (int d = 1; d < 3; d++) if ((answer_quad >> (2 * d)) != 0) answer_depth = 3'(d);
    answer_level = (answer_quad == 0) ? past_levels : past_levels - 3'd1 - answer_depth;
    answer_band = 2'(answer_quad >> (2 * answer_depth));
    low_row = {1'b0, answer_quad[5], answer_quad[3], answer_quad[1]} & ~(4'hF << answer_depth);
    low_col = {1'b0, answer_quad[4], answer_quad[2], answer_quad[0]} & ~(4'hF << answer_depth);
    answer_qrow = 5'(((answer_block / past_blocks_per_row) << answer_depth) | WIDE'(low_row));
    answer_qcol = 11'(((answer_block % past_blocks_per_row) << answer_depth) | WIDE'(low_col));
  end

  request_level: assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> in_level >= 3'd1 && in_level <= cfg_levels);
  request_band: assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_level != cfg_levels |-> in_band != 2'd0);
  config_held: assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> $stable(cfg_width) && $stable(cfg_levels));
  answer_latency: assert property (@(posedge clk) disable iff (!rst_n)
      ##2 out_valid == $past(in_valid, 2));

  // every request lies inside the segment
  request_inside: assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_segment);

  // answer fields as the block numbering and the buffer address define them
  answer_block_number: assert property (@(posedge clk) disable iff (!rst_n)
      in_segment |-> ##2 WIDE'(out_block) == $past(expected_block, 2));
  answer_sub_stream: assert property (@(posedge clk) disable iff (!rst_n)
      in_segment |-> ##2 out_v == $past(expected_v, 2) && out_bank == 2'(WIDE'($past(expected_v, 2)) % WIDE'(LANES)));
  answer_local_block: assert property (@(posedge clk) disable iff (!rst_n)
      in_segment |-> ##2 WIDE'(out_local) == ($past(expected_block, 2) >> 2));
  answer_quad_index: assert property (@(posedge clk) disable iff (!rst_n)
      in_segment |-> ##2 WIDE'(out_quad) == $past(expected_quad, 2));
  answer_address: assert property (@(posedge clk) disable iff (!rst_n)
      in_segment |-> ##2 WIDE'(out_addr) == $past(expected_addr, 2));

  // inside the segment's words of the bank
  answer_range: assert property (@(posedge clk) disable iff (!rst_n)
      in_segment |-> ##2 WIDE'(out_block) < $past(nblocks, 2) && WIDE'(out_quad) < $past(quads, 2) &&
          WIDE'(out_addr) < $past(bank_words, 2) && $past(bank_words, 2) <= (WIDE'(1) << COEF_ADDR_BITS));

  // the answer gives the request back, so no two requests share a word
  answer_inverse: assert property (@(posedge clk) disable iff (!rst_n)
      in_segment |-> ##2 answer_level == $past(in_level, 2) && answer_qrow == $past(in_qrow, 2) &&
          answer_qcol == $past(in_qcol, 2) && (answer_level == past_levels || answer_band == $past(in_band, 2)));

endmodule

bind icu_tree_addr icu_tree_addr_chk #(
    .LANES(LANES),
    .MAX_COLUMNS(MAX_COLUMNS),
    .COEF_ADDR_BITS(COEF_ADDR_BITS)
) u_tree_addr_chk (.*);
