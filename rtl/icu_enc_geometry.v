`include "icu_defs.vh"

module icu_enc_geometry #(
    parameter ENTRY_COUNT_BITS = 13,
    parameter FIELD_WIDTH_BITS = 5
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [   `ICU_WIDTH_BITS-1:0] cfg_width,
    input  wire [                   2:0] cfg_levels,
    output wire [                   2:0] quad_shift,
    output wire [  ENTRY_COUNT_BITS-1:0] stride_entries,
    output wire [4*ENTRY_COUNT_BITS-1:0] entry_limit,
    output wire [  FIELD_WIDTH_BITS-1:0] field_width
);

  localparam BLOCK_BITS = 17;
  localparam PART_BITS = `ICU_PART_BITS;

  // stage 1: block count of the segment
  reg [2:0] levels_reg;
  reg [BLOCK_BITS-1:0] blocks_reg;

  wire [2:0] levels = (cfg_levels == 3'd0) ? 3'd1 : ((cfg_levels > 3'd4) ? 3'd4 : cfg_levels);
  wire [3:0] level_shift = {levels, 1'b0};
  wire [BLOCK_BITS-1:0] columns_x32 = {
    {(BLOCK_BITS - `ICU_WIDTH_BITS - 5) {1'b0}}, cfg_width, 5'd0
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      levels_reg <= 3'd1;
      blocks_reg <= {BLOCK_BITS{1'b0}};
    end else begin
      levels_reg <= levels;
      blocks_reg <= columns_x32 >> level_shift;
    end
  end

  // stage 2: blocks per sub-stream and stride
  wire [BLOCK_BITS-1:0] full_groups = blocks_reg >> 2;
  wire [1:0] leftover = blocks_reg[1:0];
  wire [BLOCK_BITS-1:0] stride_blocks = full_groups + {{(BLOCK_BITS - 1) {1'b0}}, leftover != 2'd0};
  wire [1:0] levels_below = levels_reg[1:0] - 2'd1;
  wire [2:0] shift_q = {levels_below, 1'b0};

  // the blocks of the partial group have digit sums ds, ds+1, ds+2 (mod 4)
  reg [1:0] digit_sum;
  integer d;
  always @(*) begin
    digit_sum = 2'd0;
    for (d = 0; d < BLOCK_BITS / 2; d = d + 1) begin
      digit_sum = digit_sum + full_groups[2*d+:2];
    end
  end

  reg [4*ENTRY_COUNT_BITS-1:0] entry_limit_reg;
  reg [ENTRY_COUNT_BITS-1:0] stride_entries_reg;
  reg [2:0] quad_shift_reg;
  reg [3*PART_BITS-1:0] part_terms_reg;
  reg [PART_BITS-1:0] part_max_reg;
  reg [FIELD_WIDTH_BITS-1:0] field_width_reg;

  // largest part, S blocks and their group sets
  `include "icu_part_bound.vh"

  wire [PART_BITS-1:0] stride_wide = {{(PART_BITS - BLOCK_BITS) {1'b0}}, stride_blocks};

  genvar v;
  generate
    for (v = 0; v < 4; v = v + 1) begin : g_sub
      wire [1:0] offset = v[1:0] - digit_sum;
      wire extra = ({1'b0, offset} < {1'b0, leftover});
      wire [BLOCK_BITS-1:0] owned = full_groups + {{(BLOCK_BITS - 1) {1'b0}}, extra};
      // a sub-stream never owns more than 2 x MAX_COLUMNS entries, so the top bits stay zero
      /* verilator lint_off UNUSEDSIGNAL */
      wire [BLOCK_BITS+6-1:0] owned_entries = {6'd0, owned} << shift_q;
      /* verilator lint_on UNUSEDSIGNAL */
      always @(posedge clk) begin
        if (!rst_n)
          entry_limit_reg[v*ENTRY_COUNT_BITS+:ENTRY_COUNT_BITS] <= {ENTRY_COUNT_BITS{1'b0}};
        else
          entry_limit_reg[v*ENTRY_COUNT_BITS+:ENTRY_COUNT_BITS] <= owned_entries[ENTRY_COUNT_BITS-1:0];
      end
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */
  wire [BLOCK_BITS+6-1:0] stride_all = {6'd0, stride_blocks} << shift_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      stride_entries_reg <= {ENTRY_COUNT_BITS{1'b0}};
      quad_shift_reg <= 3'd0;
      part_terms_reg <= {3 * PART_BITS{1'b0}};
      part_max_reg <= {PART_BITS{1'b0}};
    end else begin
      stride_entries_reg <= stride_all[ENTRY_COUNT_BITS-1:0];
      quad_shift_reg <= shift_q;
      part_terms_reg <= part_terms(stride_wide, group_sets(stride_wide), levels_reg);
      part_max_reg <= part_total(part_terms_reg);
    end
  end

  // field bound w, a cycle after the largest part
  reg [FIELD_WIDTH_BITS-1:0] bit_length;
  integer b;
  always @(*) begin
    bit_length = {FIELD_WIDTH_BITS{1'b0}};
    for (b = 0; b < PART_BITS; b = b + 1) begin
      if (part_max_reg[b]) bit_length = b[FIELD_WIDTH_BITS-1:0] + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) field_width_reg <= {FIELD_WIDTH_BITS{1'b0}};
    else field_width_reg <= bit_length;
  end

  assign quad_shift = quad_shift_reg;
  assign stride_entries = stride_entries_reg;
  assign entry_limit = entry_limit_reg;
  assign field_width = field_width_reg;

endmodule
