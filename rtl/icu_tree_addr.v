`include "icu_defs.vh"

module icu_tree_addr #(
    parameter LANES = 4,
    parameter MAX_COLUMNS = 2048,
    parameter COEF_ADDR_BITS = $clog2(8 * MAX_COLUMNS / LANES)
) (
    input wire clk,
    input wire rst_n,

    input wire [`ICU_WIDTH_BITS-1:0] cfg_width,
    input wire [                2:0] cfg_levels,

    input wire        in_valid,
    input wire [ 2:0] in_level,
    input wire [ 1:0] in_band,
    input wire [ 4:0] in_qrow,
    input wire [10:0] in_qcol,

    output wire                      out_valid,
    output wire [               1:0] out_bank,
    output wire [COEF_ADDR_BITS-1:0] out_addr,
    output wire [               1:0] out_v,
    output wire [              13:0] out_block,
    output wire [              11:0] out_local,
    output wire [               5:0] out_quad
);

  localparam BLOCK_BITS = 14;
  localparam LOCAL_BITS = BLOCK_BITS - 2;
  localparam QUAD_BITS = 6;
  localparam ROW_BITS = 5;
  localparam COL_BITS = 11;
  localparam STRIDE_BITS = LOCAL_BITS + 1;

  // segment geometry, registered because it depends on the configuration only
  reg [COL_BITS-1:0] blocks_per_row_reg;
  reg [STRIDE_BITS-1:0] stride_reg;
  reg [STRIDE_BITS-1:0] stride_3_reg;
  reg [1:0] levels_reg;
  reg [2:0] top_level_reg;

  wire [`ICU_WIDTH_BITS-1:0] width_blocks = cfg_width >> cfg_levels;

  // sub-stream stride S = ceil(nblocks / 4) = ceil(8W / 4^L)
  wire [15:0] eight_width = {1'b0, cfg_width, 3'd0};
  wire [15:0] round_up = (16'd1 << {cfg_levels, 1'b0}) - 16'd1;
  wire [15:0] stride_sum = eight_width + round_up;
  wire [15:0] stride_wide = stride_sum >> {cfg_levels, 1'b0};
  wire [STRIDE_BITS-1:0] stride = stride_wide[STRIDE_BITS-1:0];
  wire unused_stride = &{1'b0, stride_wide[15:STRIDE_BITS], width_blocks[`ICU_WIDTH_BITS-1]};

  always @(posedge clk) begin
    blocks_per_row_reg <= width_blocks[COL_BITS-1:0];
    stride_reg <= stride;
    stride_3_reg <= stride + {stride[STRIDE_BITS-2:0], 1'b0};
    levels_reg <= cfg_levels[1:0] - 2'd1;
    top_level_reg <= cfg_levels;
  end

  // stage 1: block coordinates and quad
  wire top_level = (in_level == top_level_reg);
  wire [1:0] depth = top_level_reg[1:0] - in_level[1:0] - 2'd1;
  wire [ROW_BITS-1:0] block_row = top_level ? in_qrow : (in_qrow >> depth);
  wire [COL_BITS-1:0] block_col = top_level ? in_qcol : (in_qcol >> depth);
  wire [BLOCK_BITS-1:0] block = block_row * blocks_per_row_reg + {{(BLOCK_BITS - COL_BITS) {1'b0}}, block_col};

  // low quad position bits inside the band, interleaved row over column
  wire [1:0] low_row = in_qrow[1:0] & ~(2'b11 << depth);
  wire [1:0] low_col = in_qcol[1:0] & ~(2'b11 << depth);
  wire [3:0] morton = {low_row[1], low_col[1], low_row[0], low_col[0]};
  wire [QUAD_BITS-1:0] band_quad = ({4'd0, in_band} << {depth, 1'b0}) | {2'd0, morton};
  wire [QUAD_BITS-1:0] quad = top_level ? {QUAD_BITS{1'b0}} : band_quad;

  reg valid_1_reg;
  reg [BLOCK_BITS-1:0] block_1_reg;
  reg [QUAD_BITS-1:0] quad_1_reg;

  always @(posedge clk) begin
    if (!rst_n) valid_1_reg <= 1'b0;
    else valid_1_reg <= in_valid;
  end

  always @(posedge clk) begin
    block_1_reg <= block;
    quad_1_reg  <= quad;
  end

  // stage 2: sub-stream, local block, word address
  wire [1:0] digit_sum = block_1_reg[1:0] + block_1_reg[3:2] + block_1_reg[5:4] + block_1_reg[7:6] +
      block_1_reg[9:8] + block_1_reg[11:10] + block_1_reg[13:12];
  wire [LOCAL_BITS-1:0] local_block = block_1_reg[BLOCK_BITS-1:2];
  wire [1:0] lane_group = (LANES == 4) ? 2'd0 : (LANES == 2) ? {1'b0, digit_sum[1]} : digit_sum;
  reg [STRIDE_BITS-1:0] group_base;

  always @(*) begin
    case (lane_group)
      2'd0: group_base = {STRIDE_BITS{1'b0}};
      2'd1: group_base = stride_reg;
      2'd2: group_base = {stride_reg[STRIDE_BITS-2:0], 1'b0};
      default: group_base = stride_3_reg;
    endcase
  end

  wire [STRIDE_BITS-1:0] tree_index = group_base + {1'b0, local_block};
  wire unused_index = &{1'b0, tree_index};
  wire [COEF_ADDR_BITS-1:0] tree_base = tree_index[COEF_ADDR_BITS-1:0] << {levels_reg, 1'b0};
  wire [COEF_ADDR_BITS-1:0] addr = tree_base | {{(COEF_ADDR_BITS - QUAD_BITS) {1'b0}}, quad_1_reg};

  reg valid_2_reg;
  reg [1:0] bank_2_reg;
  reg [COEF_ADDR_BITS-1:0] addr_2_reg;
  reg [1:0] v_2_reg;
  reg [BLOCK_BITS-1:0] block_2_reg;
  reg [QUAD_BITS-1:0] quad_2_reg;

  always @(posedge clk) begin
    if (!rst_n) valid_2_reg <= 1'b0;
    else valid_2_reg <= valid_1_reg;
  end

  always @(posedge clk) begin
    bank_2_reg  <= (LANES == 1) ? 2'd0 : (LANES == 2) ? {1'b0, digit_sum[0]} : digit_sum;
    addr_2_reg  <= addr;
    v_2_reg     <= digit_sum;
    block_2_reg <= block_1_reg;
    quad_2_reg  <= quad_1_reg;
  end

  assign out_valid = valid_2_reg;
  assign out_bank  = bank_2_reg;
  assign out_addr  = addr_2_reg;
  assign out_v     = v_2_reg;
  assign out_block = block_2_reg;
  assign out_local = block_2_reg[BLOCK_BITS-1:2];
  assign out_quad  = quad_2_reg;

endmodule
