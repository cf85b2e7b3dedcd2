`include "icu_defs.vh"

module icu_tree_addr_formal #(
    parameter LANES = 4,
    parameter MAX_COLUMNS = 80,
    parameter WIDTH_LIMIT = 80,
    parameter LEVELS_LOW = 1,
    parameter LEVELS_HIGH = 4,
    parameter COEF_ADDR_BITS = $clog2(8 * MAX_COLUMNS / LANES)
) (
    input wire clk
);

  // 16 bits hold every value of the reference up to 2,048 columns (a block number stays below 2^14 and a bank word
  // below 2^15), and wider arithmetic only slows the solver
  localparam WIDE = 16;

  // reference map from a coefficient position to its tree place
  function [7:0] node_of;
    input [2:0] levels;
    input [2:0] level;
    input [1:0] band;
    input [4:0] row;
    input [10:0] col;
    reg [2:0] depth;
    reg [3:0] y;
    reg [3:0] x;
    begin
      depth = levels - level;
      y = (row[3:0] & ~(4'hF << depth)) | ({3'd0, band[1]} << depth);
      x = (col[3:0] & ~(4'hF << depth)) | ({3'd0, band[0]} << depth);
      node_of = {y[3], x[3], y[2], x[2], y[1], x[1], y[0], x[0]};
    end
  endfunction

  function [WIDE-1:0] block_of;
    input [11:0] width;
    input [2:0] levels;
    input [2:0] level;
    input [4:0] row;
    input [10:0] col;
    reg [2:0] depth;
    begin
      depth = levels - level;
      block_of = (row >> depth) * (width >> levels) + (col >> depth);
    end
  endfunction

  function [1:0] digit_sum;
    input [WIDE-1:0] block;
    integer d;
    begin
      digit_sum = 2'd0;
      for (d = 0; d < WIDE / 2; d = d + 1) digit_sum = digit_sum + block[2*d+:2];
    end
  endfunction

  // segment geometry, fixed for the whole trace
  (* anyconst *) reg [`ICU_WIDTH_BITS-1:0] cfg_width;
  (* anyconst *) reg [2:0] cfg_levels;

  always @(*) begin
    assume (cfg_width[3:0] == 4'd0);
    assume (cfg_width >= 12'd16 && cfg_width <= WIDTH_LIMIT && cfg_width <= MAX_COLUMNS);
    assume (cfg_levels >= LEVELS_LOW && cfg_levels <= LEVELS_HIGH);
  end

  always @(*) assert (WIDTH_LIMIT <= 2048);

  wire [WIDE-1:0] blocks_per_row = cfg_width >> cfg_levels;
  wire [WIDE-1:0] nblocks = (32 >> cfg_levels) * blocks_per_row;
  wire [WIDE-1:0] stride = (nblocks + 3) >> 2;
  wire [WIDE-1:0] quads = 1 << (2 * (cfg_levels - 1));
  wire [WIDE-1:0] bank_words = (4 / LANES) * stride * quads;

  reg reset_done = 1'b0;
  always @(posedge clk) reset_done <= 1'b1;
  wire rst_n = reset_done;

  // two requests per cycle, each a coefficient position
  (* anyseq *) reg valid_a;
  (* anyseq *) reg [2:0] level_a;
  (* anyseq *) reg [1:0] band_a;
  (* anyseq *) reg [4:0] row_a;
  (* anyseq *) reg [10:0] col_a;
  (* anyseq *) reg valid_b;
  (* anyseq *) reg [2:0] level_b;
  (* anyseq *) reg [1:0] band_b;
  (* anyseq *) reg [4:0] row_b;
  (* anyseq *) reg [10:0] col_b;

  wire top_a = (level_a == cfg_levels);
  wire top_b = (level_b == cfg_levels);

  always @(*) begin
    if (valid_a) begin
      assume (level_a >= 3'd1 && level_a <= cfg_levels);
      assume (top_a || band_a != `ICU_BAND_LL);
      assume (row_a < (6'd32 >> level_a));
      assume (col_a < (cfg_width >> level_a));
    end
    if (valid_b) begin
      assume (level_b >= 3'd1 && level_b <= cfg_levels);
      assume (top_b || band_b != `ICU_BAND_LL);
      assume (row_b < (6'd32 >> level_b));
      assume (col_b < (cfg_width >> level_b));
    end
  end

  wire out_valid_a;
  wire [1:0] out_bank_a;
  wire [COEF_ADDR_BITS-1:0] out_addr_a;
  wire [1:0] out_v_a;
  wire [13:0] out_block_a;
  wire [11:0] out_local_a;
  wire [5:0] out_quad_a;

  wire out_valid_b;
  wire [1:0] out_bank_b;
  wire [COEF_ADDR_BITS-1:0] out_addr_b;
  wire [1:0] out_v_b;
  wire [13:0] out_block_b;
  wire [11:0] out_local_b;
  wire [5:0] out_quad_b;

  icu_tree_addr #(
      .LANES(LANES),
      .MAX_COLUMNS(MAX_COLUMNS),
      .COEF_ADDR_BITS(COEF_ADDR_BITS)
  ) u_addr_a (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_width(cfg_width),
      .cfg_levels(cfg_levels),
      .in_valid(valid_a),
      .in_level(level_a),
      .in_band(band_a),
      .in_qrow(top_a ? row_a : {1'b0, row_a[4:1]}),
      .in_qcol(top_a ? col_a : {1'b0, col_a[10:1]}),
      .out_valid(out_valid_a),
      .out_bank(out_bank_a),
      .out_addr(out_addr_a),
      .out_v(out_v_a),
      .out_block(out_block_a),
      .out_local(out_local_a),
      .out_quad(out_quad_a)
  );

  icu_tree_addr #(
      .LANES(LANES),
      .MAX_COLUMNS(MAX_COLUMNS),
      .COEF_ADDR_BITS(COEF_ADDR_BITS)
  ) u_addr_b (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_width(cfg_width),
      .cfg_levels(cfg_levels),
      .in_valid(valid_b),
      .in_level(level_b),
      .in_band(band_b),
      .in_qrow(top_b ? row_b : {1'b0, row_b[4:1]}),
      .in_qcol(top_b ? col_b : {1'b0, col_b[10:1]}),
      .out_valid(out_valid_b),
      .out_bank(out_bank_b),
      .out_addr(out_addr_b),
      .out_v(out_v_b),
      .out_block(out_block_b),
      .out_local(out_local_b),
      .out_quad(out_quad_b)
  );

  // requests in flight
  reg [1:0] valid_a_pipe;
  reg [1:0] valid_b_pipe;
  reg [20:0] position_a_pipe[0:1];
  reg [20:0] position_b_pipe[0:1];

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_a_pipe <= 2'b00;
      valid_b_pipe <= 2'b00;
    end else begin
      valid_a_pipe <= {valid_a_pipe[0], valid_a};
      valid_b_pipe <= {valid_b_pipe[0], valid_b};
    end
    position_a_pipe[0] <= {level_a, band_a, row_a, col_a};
    position_a_pipe[1] <= position_a_pipe[0];
    position_b_pipe[0] <= {level_b, band_b, row_b, col_b};
    position_b_pipe[1] <= position_b_pipe[0];
  end

  wire [2:0] level_a_out;
  wire [1:0] band_a_out;
  wire [4:0] row_a_out;
  wire [10:0] col_a_out;
  wire [2:0] level_b_out;
  wire [1:0] band_b_out;
  wire [4:0] row_b_out;
  wire [10:0] col_b_out;
  assign {level_a_out, band_a_out, row_a_out, col_a_out} = position_a_pipe[1];
  assign {level_b_out, band_b_out, row_b_out, col_b_out} = position_b_pipe[1];

  // expected place of request a
  wire [7:0] node_a = node_of(cfg_levels, level_a_out, band_a_out, row_a_out, col_a_out);
  wire [WIDE-1:0] block_a = block_of(cfg_width, cfg_levels, level_a_out, row_a_out, col_a_out);
  wire [1:0] v_a = digit_sum(block_a);
  wire [WIDE-1:0] local_a = block_a >> 2;
  wire [WIDE-1:0] quad_a = {{(WIDE - 6) {1'b0}}, node_a[7:2]};
  wire [WIDE-1:0] group_a = v_a / LANES;
  wire [WIDE-1:0] addr_a = (group_a * stride + local_a) * quads + quad_a;

  // node inside the quad word, as the outputs give it
  wire [1:0] slot_a = node_a[1:0];
  wire [1:0] slot_b = node_of(cfg_levels, level_b_out, band_b_out, row_b_out, col_b_out) & 8'd3;

  // inverse map from the answer of request a back to its position
  wire [WIDE-1:0] inverse_quad = out_addr_a & (quads - 1);
  wire [WIDE-1:0] inverse_tree = out_addr_a >> (2 * (cfg_levels - 1));
  wire [WIDE-1:0] inverse_local = inverse_tree % stride;
  wire [1:0] inverse_v = (inverse_tree / stride) * LANES + out_bank_a;
  wire [WIDE-1:0] inverse_block = {inverse_local[WIDE-3:0], inverse_v - digit_sum(inverse_local)};
  wire [7:0] inverse_node = {inverse_quad[5:0], slot_a};
  wire [2:0] inverse_depth = (inverse_node[7:6] != 2'd0) ? 3'd3 : (inverse_node[5:4] != 2'd0) ? 3'd2 :
      (inverse_node[3:2] != 2'd0) ? 3'd1 : 3'd0;
  wire [2:0] inverse_level = cfg_levels - inverse_depth;
  wire [1:0] inverse_band = inverse_node >> (2 * inverse_depth);
  wire [3:0] inverse_y = {inverse_node[7], inverse_node[5], inverse_node[3], inverse_node[1]} & ~(4'hF << inverse_depth);
  wire [3:0] inverse_x = {inverse_node[6], inverse_node[4], inverse_node[2], inverse_node[0]} & ~(4'hF << inverse_depth);
  wire [WIDE-1:0] inverse_row = ((inverse_block / blocks_per_row) << inverse_depth) | inverse_y;
  wire [WIDE-1:0] inverse_col = ((inverse_block % blocks_per_row) << inverse_depth) | inverse_x;

  wire answer_a = valid_a_pipe[1];
  wire answer_b = valid_b_pipe[1];

  always @(*) begin
    if (reset_done) begin
      // latency
      assert (out_valid_a == answer_a);

      // every field as the specification defines it
      if (answer_a) begin
        assert (out_block_a == block_a);
        assert (out_v_a == v_a);
        assert (out_local_a == local_a);
        assert (out_quad_a == quad_a);
        assert (out_bank_a == v_a % LANES);
        assert (out_addr_a == addr_a);
      end

      // inside the segment and inside the bank's words for the segment
      if (answer_a) begin
        assert (out_block_a < nblocks);
        assert (out_quad_a < quads);
        assert (out_addr_a < bank_words);
        assert (bank_words <= (1 << COEF_ADDR_BITS));
      end

      // the answer gives the position back
      if (answer_a) begin
        assert (inverse_level == level_a_out);
        assert (inverse_band == band_a_out);
        assert (inverse_row == row_a_out);
        assert (inverse_col == col_a_out);
      end

      // two different positions never share a bank word and node
      if (answer_a && answer_b && position_a_pipe[1] != position_b_pipe[1]) begin
        assert ({out_bank_a, out_addr_a, slot_a} != {out_bank_b, out_addr_b, slot_b});
      end
    end
  end

  // reachability of the interesting answers
  always @(*) begin
    if (reset_done) begin
      cover (answer_a && answer_b && position_a_pipe[1] != position_b_pipe[1] && out_bank_a == out_bank_b &&
             out_addr_a == out_addr_b);
      cover (answer_a && cfg_width == WIDTH_LIMIT && cfg_levels == 3'd4 && out_addr_a == bank_words - 1);
      cover (answer_a && cfg_levels == 3'd1 && out_bank_a == LANES - 1 && out_addr_a == bank_words - 1);
      cover (answer_a && cfg_levels == 3'd3 && level_a_out == 3'd1 && band_a_out == `ICU_BAND_HH);
    end
  end

endmodule
