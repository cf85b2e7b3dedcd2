`include "icu_defs.vh"

module icu_enc_prescan #(
    parameter SUBS = 1,
    parameter SLOT_BITS = 1,
    parameter ENTRY_BITS = 12,
    parameter ENTRY_COUNT_BITS = ENTRY_BITS + 1,
    parameter POSITION_BITS = ENTRY_BITS - 2,
    parameter COEF_ADDR_BITS = 14,
    parameter GROUP_WORD_BITS = 52,
    parameter DELAY = 4
) (
    input  wire                             clk,
    input  wire                             restart,
    input  wire                             enable,
    input  wire [                      2:0] levels,
    input  wire [                      2:0] quad_shift,
    input  wire [SUBS*ENTRY_COUNT_BITS-1:0] blocks,
    input  wire [  SUBS*COEF_ADDR_BITS-1:0] coef_base,
    output wire                             scan_issue,
    output wire [       COEF_ADDR_BITS-1:0] scan_address,
    output wire                             scan_last,
    output wire [                      1:0] scan_element,
    output wire                             scan_finished,
    input  wire                             arrive_scan,
    input  wire [                      1:0] arrive_element,
    input  wire [                     14:0] root_bitlen,
    input  wire [      `ICU_PLANE_BITS-1:0] cr_dmax,
    output wire [            SLOT_BITS-1:0] arrive_slot,
    output wire [        POSITION_BITS-1:0] arrive_group,
    output wire [      GROUP_WORD_BITS-1:0] scan_word
);

  localparam [1:0] SET_TYPE_A = `ICU_SET_TYPE_A;

  // counters
  reg [SLOT_BITS-1:0] scan_slot_reg;
  reg [ENTRY_BITS-1:0] scan_block_reg;
  reg [1:0] scan_quad_reg;
  wire [ENTRY_COUNT_BITS-1:0] scan_blocks = blocks[scan_slot_reg*ENTRY_COUNT_BITS+:ENTRY_COUNT_BITS];
  wire scan_slot_empty = (scan_blocks == {ENTRY_COUNT_BITS{1'b0}});
  wire scan_last_quad = (levels == 3'd1) || (scan_quad_reg == 2'd3);
  wire scan_last_block = ({1'b0, scan_block_reg} + 1'b1 == scan_blocks);
  wire scan_slot_done = scan_slot_empty || (scan_last_quad && scan_last_block);
  wire scan_last_slot = (scan_slot_reg == SUBS[SLOT_BITS-1:0] - 1'b1);

  always @(posedge clk) begin
    if (restart) begin
      scan_slot_reg  <= {SLOT_BITS{1'b0}};
      scan_block_reg <= {ENTRY_BITS{1'b0}};
      scan_quad_reg  <= 2'd0;
    end else if (enable) begin
      if (scan_slot_done) begin
        scan_block_reg <= {ENTRY_BITS{1'b0}};
        scan_quad_reg  <= 2'd0;
        if (!scan_last_slot) scan_slot_reg <= scan_slot_reg + 1'b1;
      end else if (scan_last_quad) begin
        scan_quad_reg  <= 2'd0;
        scan_block_reg <= scan_block_reg + 1'b1;
      end else begin
        scan_quad_reg <= scan_quad_reg + 1'b1;
      end
    end
  end

  assign scan_issue = enable && !scan_slot_empty;
  assign scan_finished = enable && scan_slot_done && scan_last_slot;
  assign scan_last = scan_last_quad && (scan_last_block || (scan_block_reg[1:0] == 2'd3));
  assign scan_element = scan_quad_reg;
  assign scan_address = coef_base[scan_slot_reg*COEF_ADDR_BITS+:COEF_ADDR_BITS] +
      ({{(COEF_ADDR_BITS - ENTRY_BITS) {1'b0}}, scan_block_reg} << quad_shift) +
      {{(COEF_ADDR_BITS - 2) {1'b0}}, scan_quad_reg};

  // group of each read, carried to its return
  reg [DELAY-1:0] delay_first_reg;
  reg [SLOT_BITS*DELAY-1:0] delay_slot_reg;
  reg [POSITION_BITS*DELAY-1:0] delay_group_reg;
  wire scan_first = (scan_quad_reg == 2'd0) && (scan_block_reg[1:0] == 2'd0);
  wire [POSITION_BITS-1:0] scan_group = scan_block_reg[ENTRY_BITS-1:2];

  always @(posedge clk) begin
    delay_first_reg <= {delay_first_reg[DELAY-2:0], scan_first};
    delay_slot_reg  <= {delay_slot_reg[SLOT_BITS*(DELAY-1)-1:0], scan_slot_reg};
    delay_group_reg <= {delay_group_reg[POSITION_BITS*(DELAY-1)-1:0], scan_group};
  end

  wire arrive_first = delay_first_reg[DELAY-1];
  assign arrive_slot  = delay_slot_reg[SLOT_BITS*DELAY-1-:SLOT_BITS];
  assign arrive_group = delay_group_reg[POSITION_BITS*DELAY-1-:POSITION_BITS];

  // gd and gg of each band, gathered over the blocks of a group
  integer b;
  reg [14:0] scan_gd_reg;
  reg [14:0] scan_gg_reg;
  reg [14:0] scan_gd_next;
  reg [14:0] scan_gg_next;
  always @(*) begin
    scan_gd_next = arrive_first ? 15'd0 : scan_gd_reg;
    scan_gg_next = arrive_first ? 15'd0 : scan_gg_reg;
    for (b = 1; b < 4; b = b + 1) begin
      if (arrive_element == 2'd0) begin
        if (root_bitlen[5*(b-1)+:5] > scan_gd_next[5*(b-1)+:5])
          scan_gd_next[5*(b-1)+:5] = root_bitlen[5*(b-1)+:5];
      end else if (arrive_element == b[1:0]) begin
        if (cr_dmax > scan_gd_next[5*(b-1)+:5]) scan_gd_next[5*(b-1)+:5] = cr_dmax;
        if (cr_dmax > scan_gg_next[5*(b-1)+:5]) scan_gg_next[5*(b-1)+:5] = cr_dmax;
      end
    end
  end

  always @(posedge clk) begin
    if (arrive_scan) begin
      scan_gd_reg <= scan_gd_next;
      scan_gg_reg <= scan_gg_next;
    end
  end

  assign scan_word = {scan_gg_next, scan_gd_next, {3{SET_TYPE_A}}, 16'd0};

endmodule
