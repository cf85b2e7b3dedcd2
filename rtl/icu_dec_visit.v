`include "icu_defs.vh"

// Entry visit order of one step, skipping entries without work through two
// bitmaps. At one or two levels the visit order is the address order, so the
// whole sub-stream is scanned 64 entries a row. Otherwise each block's window
// of the current group is scanned, and sorting drains between groups so that
// the sets a group activates are in the bitmap before the next group.
module icu_dec_visit #(
    parameter BANK_QUADS = 4096,
    parameter ADDR_BITS  = $clog2(BANK_QUADS),
    parameter BLOCK_BITS = 13
) (
    input wire clk,
    input wire rst_n,

    input wire clear,
    input wire [2:0] cfg_levels,

    input  wire                  step_start,
    input  wire                  step_sort,
    input  wire [ ADDR_BITS-1:0] step_base,
    input  wire [BLOCK_BITS-1:0] step_blocks,
    input  wire                  abort,
    input  wire                  quiet,
    output wire                  step_issued,

    output wire                 issue_valid,
    input  wire                 issue_ready,
    output wire [ADDR_BITS-1:0] issue_addr,
    output wire [          5:0] issue_quad,

    input wire                 update_en,
    input wire [ADDR_BITS-1:0] update_addr,
    input wire                 update_refine,
    input wire                 update_sort,
    input wire                 activate_en,
    input wire [ADDR_BITS-3:0] activate_group
);

  localparam ROW_BITS = 64;
  localparam ROWS = (BANK_QUADS + ROW_BITS - 1) / ROW_BITS;
  localparam ROW_INDEX_BITS = (ROWS > 1) ? $clog2(ROWS) : 1;

  localparam [2:0] IT_IDLE = 3'd0;
  localparam [2:0] IT_FLAT_LOAD = 3'd1;
  localparam [2:0] IT_FLAT_SCAN = 3'd2;
  localparam [2:0] IT_LOAD = 3'd3;
  localparam [2:0] IT_SCAN = 3'd4;
  localparam [2:0] IT_DRAIN = 3'd5;
  localparam [2:0] IT_END = 3'd6;

  reg [2:0] state_reg;
  reg sort_reg;
  reg [1:0] group_reg;
  reg [BLOCK_BITS-1:0] block_reg;
  reg [BLOCK_BITS-1:0] blocks_reg;
  reg [ADDR_BITS-1:0] step_base_reg;
  reg [ADDR_BITS-1:0] base_reg;
  reg [ADDR_BITS:0] flat_end_reg;
  reg [ROW_BITS-1:0] mask_reg;

  // geometry of the levels
  wire flat = (cfg_levels <= 3'd2);
  wire [ADDR_BITS-1:0] quads_per_block = {{(ADDR_BITS - 1) {1'b0}}, 1'b1} << {cfg_levels - 3'd1, 1'b0};
  wire [1:0] last_group = (cfg_levels >= 3'd3) ? (cfg_levels[1:0] + 2'd2) : 2'd0;
  wire last_block = (block_reg + 1'b1 == blocks_reg);

  // entries 0 to 3 of every block start with sorting work: entry 0 is TYPE_A,
  // and entries 1 to 3 stay candidates until written, because entry 0 can
  // activate them one visit earlier
  wire [ROW_BITS-1:0] root_pattern = flat ? {ROW_BITS{1'b1}} :
      (cfg_levels == 3'd3) ? 64'h000F_000F_000F_000F : 64'h0000_0000_0000_000F;

  // work bitmaps: entries with sig bits (refinement) and entries with sorting
  // work, which for an entry never written means its set was activated
  reg [ROWS*ROW_BITS-1:0] refine_work_reg;
  reg [ROWS*ROW_BITS-1:0] sort_work_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      refine_work_reg <= {(ROWS * ROW_BITS) {1'b0}};
      sort_work_reg   <= {(ROWS * ROW_BITS) {1'b0}};
    end else if (clear) begin
      refine_work_reg <= {(ROWS * ROW_BITS) {1'b0}};
      sort_work_reg   <= {ROWS{root_pattern}};
    end else begin
      if (update_en) begin
        refine_work_reg[update_addr] <= update_refine;
        sort_work_reg[update_addr]   <= update_sort;
      end
      if (activate_en) sort_work_reg[{activate_group, 2'b00}+:4] <= 4'b1111;
    end
  end

  // row of the bitmap holding the current position
  wire [ROW_INDEX_BITS-1:0] row_index = base_reg[ADDR_BITS-1:6];
  wire [ROW_BITS-1:0] row = sort_reg ? sort_work_reg[row_index*ROW_BITS+:ROW_BITS] :
      refine_work_reg[row_index*ROW_BITS+:ROW_BITS];

  // block window: the block starts on a multiple of 16 entries
  wire [ROW_BITS-1:0] row_shifted = row >> {base_reg[5:4], 4'd0};
  wire [ROW_BITS-1:0] group_mask = (group_reg == 2'd0) ? 64'h0000_0000_0000_000F :
      (group_reg == 2'd1) ? 64'h0000_0000_0000_FFF0 : 64'hFFFF_FFFF_FFFF_0000;
  wire [ROW_BITS-1:0] window = row_shifted & group_mask;

  // flat window: the row from the position up to the end of the sub-stream
  wire [ADDR_BITS:0] row_start = {1'b0, base_reg[ADDR_BITS-1:6], 6'd0};
  wire [ADDR_BITS:0] row_next = row_start + {{(ADDR_BITS - 6) {1'b0}}, 7'd64};
  wire [ADDR_BITS:0] end_offset = flat_end_reg - row_start;
  wire [ROW_BITS-1:0] upper_mask = (end_offset >= {{(ADDR_BITS - 6) {1'b0}}, 7'd64}) ? {ROW_BITS{1'b1}} :
      (({{(ROW_BITS - 1) {1'b0}}, 1'b1} << end_offset[5:0]) - 1'b1);
  wire [ROW_BITS-1:0] lower_mask = {ROW_BITS{1'b1}} << base_reg[5:0];
  wire [ROW_BITS-1:0] flat_window = row & upper_mask & lower_mask;
  wire flat_last_row = (row_next >= flat_end_reg);

  // lowest entry of the scan mask
  reg [5:0] lowest;
  integer bit_index;
  always @(*) begin
    lowest = 6'd0;
    for (bit_index = ROW_BITS - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      if (mask_reg[bit_index]) lowest = bit_index[5:0];
    end
  end
  wire [ROW_BITS-1:0] mask_after = mask_reg & ~({{(ROW_BITS - 1) {1'b0}}, 1'b1} << lowest);

  wire scanning = (state_reg == IT_SCAN) || (state_reg == IT_FLAT_SCAN);
  assign issue_valid = !abort && scanning && (mask_reg != 0);
  assign issue_addr = (state_reg == IT_FLAT_SCAN) ? {base_reg[ADDR_BITS-1:6], lowest} :
      base_reg + {{(ADDR_BITS - 6) {1'b0}}, lowest};
  assign issue_quad = (state_reg == IT_FLAT_SCAN) ? (lowest & (quads_per_block[5:0] - 6'd1)) : lowest;
  assign step_issued = (state_reg == IT_END);
  wire issued = issue_valid && issue_ready;
  wire scan_ends = (mask_reg == 0) || (issued && (mask_after == 0));

  // next group or end of step; sorting drains first so activations are seen
  wire [2:0] group_end_state = (sort_reg && (group_reg != last_group)) ? IT_DRAIN :
      ((group_reg == last_group) ? IT_END : IT_LOAD);
  wire group_ends = ((state_reg == IT_LOAD) && ((window == 0) || (blocks_reg == 0)) &&
      (last_block || (blocks_reg == 0))) || ((state_reg == IT_SCAN) && scan_ends && last_block);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= IT_IDLE;
    end else if (abort) begin
      state_reg <= IT_IDLE;
    end else if (step_start) begin
      state_reg <= flat ? IT_FLAT_LOAD : IT_LOAD;
    end else begin
      case (state_reg)
        IT_FLAT_LOAD: begin
          if (flat_window != 0) state_reg <= IT_FLAT_SCAN;
          else if (flat_last_row) state_reg <= IT_END;
        end
        IT_FLAT_SCAN: begin
          if (scan_ends) state_reg <= flat_last_row ? IT_END : IT_FLAT_LOAD;
        end
        IT_LOAD: begin
          if (group_ends) state_reg <= group_end_state;
          else if (window != 0) state_reg <= IT_SCAN;
        end
        IT_SCAN: begin
          if (scan_ends) state_reg <= last_block ? group_end_state : IT_LOAD;
        end
        IT_DRAIN: begin
          if (quiet) state_reg <= IT_LOAD;
        end
        IT_END:  state_reg <= IT_END;
        default: state_reg <= IT_IDLE;
      endcase
    end
  end

  // position, block, group and scan mask
  always @(posedge clk) begin
    if (step_start) begin
      sort_reg <= step_sort;
      group_reg <= 2'd0;
      block_reg <= {BLOCK_BITS{1'b0}};
      blocks_reg <= step_blocks;
      step_base_reg <= step_base;
      base_reg <= step_base;
      flat_end_reg <= {1'b0, step_base} + ({{(ADDR_BITS + 1 - BLOCK_BITS) {1'b0}}, step_blocks} <<
          {cfg_levels[0] ? 1'b0 : 1'b1, 1'b0});
    end else begin
      case (state_reg)
        IT_FLAT_LOAD: begin
          if (flat_window != 0) mask_reg <= flat_window;
          else base_reg <= row_next[ADDR_BITS-1:0];
        end
        IT_FLAT_SCAN: begin
          if (issued) mask_reg <= mask_after;
          if (scan_ends) base_reg <= row_next[ADDR_BITS-1:0];
        end
        IT_LOAD: begin
          if (group_ends) begin
            if (!sort_reg) group_reg <= group_reg + 1'b1;
            block_reg <= {BLOCK_BITS{1'b0}};
            base_reg  <= step_base_reg;
          end else if (window != 0) begin
            mask_reg <= window;
          end else begin
            block_reg <= block_reg + 1'b1;
            base_reg  <= base_reg + quads_per_block;
          end
        end
        IT_SCAN: begin
          if (issued) mask_reg <= mask_after;
          if (scan_ends) begin
            if (last_block) begin
              if (!sort_reg) group_reg <= group_reg + 1'b1;
              block_reg <= {BLOCK_BITS{1'b0}};
              base_reg  <= step_base_reg;
            end else begin
              block_reg <= block_reg + 1'b1;
              base_reg  <= base_reg + quads_per_block;
            end
          end
        end
        IT_DRAIN: begin
          if (quiet) group_reg <= group_reg + 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

endmodule
