`include "icu_defs.vh"

module icu_enc_control #(
    parameter LANES = 4,
    parameter LANE = 0,
    parameter SUBS = 1,
    parameter SLOT_BITS = 1,
    parameter ENTRY_COUNT_BITS = 13,
    parameter POSITION_BITS = 10,
    parameter COEF_ADDR_BITS = 14,
    parameter CHUNK = 64
) (
    input  wire                             clk,
    input  wire                             rst_n,
    input  wire                             start,
    input  wire                             flush,
    input  wire                             stop,
    input  wire [      `ICU_WIDTH_BITS-1:0] cfg_width,
    input  wire [                      2:0] cfg_levels,
    input  wire [      `ICU_PLANE_BITS-1:0] cfg_n_top,
    input  wire [      `ICU_PLANE_BITS-1:0] cfg_final,
    input  wire                             scan_finished,
    input  wire                             search_take,
    input  wire                             search_exhausted,
    input  wire [        POSITION_BITS-1:0] candidate,
    input  wire                             pipeline_empty,
    output wire [                      2:0] state,
    output wire                             scan_restart,
    output wire [      `ICU_PLANE_BITS-1:0] plane,
    output wire [            SLOT_BITS-1:0] slot,
    output wire                             sort,
    output wire [                      2:0] phase,
    output wire [          POSITION_BITS:0] position,
    output wire                             clear_maps,
    output wire [                      2:0] levels,
    output wire [                      2:0] quad_shift_out,
    output wire [                      2:0] word_shift,
    output wire [              3*CHUNK-1:0] level_masks,
    output wire [SUBS*ENTRY_COUNT_BITS-1:0] blocks_flat,
    output wire [  SUBS*COEF_ADDR_BITS-1:0] coef_base_flat,
    output wire                             part,
    output wire                             part_close,
    output wire                             busy,
    output wire                             done
);

  localparam PLANE_BITS = `ICU_PLANE_BITS;
  localparam SETUP_CYCLES = 3'd4;

  // control states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SETUP = 3'd1;
  localparam [2:0] ST_PRESCAN = 3'd2;
  localparam [2:0] ST_PRESCAN_WAIT = 3'd3;
  localparam [2:0] ST_RUN = 3'd4;
  localparam [2:0] ST_DRAIN = 3'd5;

  // phases of a step
  localparam [2:0] PH_ROOT = 3'd0;
  localparam [2:0] PH_GROUP = 3'd1;
  localparam [2:0] PH_LEVEL1 = 3'd2;

  // geometry
  wire [2:0] quad_shift;
  wire [ENTRY_COUNT_BITS-1:0] stride_entries;
  // a lane uses only the limits of its own sub-streams
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4*ENTRY_COUNT_BITS-1:0] entry_limit;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [4:0] unused_field_width;

  icu_enc_geometry #(
      .ENTRY_COUNT_BITS(ENTRY_COUNT_BITS),
      .FIELD_WIDTH_BITS(5)
  ) u_geometry (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_width(cfg_width),
      .cfg_levels(cfg_levels),
      .quad_shift(quad_shift),
      .stride_entries(stride_entries),
      .entry_limit(entry_limit),
      .field_width(unused_field_width)
  );

  // segment geometry, captured at the end of setup
  reg [2:0] levels_reg;
  reg [2:0] quad_shift_reg;
  reg [2:0] word_shift_reg;
  reg [ENTRY_COUNT_BITS-1:0] blocks_reg[0:SUBS-1];
  reg [COEF_ADDR_BITS-1:0] coef_base_reg[0:SUBS-1];
  reg [3*CHUNK-1:0] level_masks_reg;

  wire [2:0] levels_now = (quad_shift >> 1) + 3'd1;
  wire [2:0] word_shift_now = (quad_shift >= 3'd2) ? (quad_shift - 3'd2) : 3'd0;

  reg [3*CHUNK-1:0] level_masks_now;
  integer p;
  always @(*) begin
    for (p = 0; p < CHUNK; p = p + 1) begin
      level_masks_now[p] = ((p & ((1 << word_shift_now) - 1)) == 0);
      level_masks_now[CHUNK+p] = ((p & ((1 << word_shift_now) - 1)) >= 1) &&
          ((p & ((1 << word_shift_now) - 1)) < 4);
      level_masks_now[2*CHUNK+p] = ((p & ((1 << word_shift_now) - 1)) >= 4) &&
          ((p & ((1 << word_shift_now) - 1)) < 16);
    end
  end

  // control registers
  reg [2:0] state_reg;
  reg [2:0] setup_count_reg;
  reg [PLANE_BITS-1:0] plane_reg;
  reg [PLANE_BITS-1:0] final_reg;
  reg [SLOT_BITS-1:0] slot_reg;
  reg sort_reg;
  reg [2:0] phase_reg;
  reg [POSITION_BITS:0] position_reg;
  reg done_reg;
  reg part_reg;
  reg clear_maps_reg;

  genvar sub;
  generate
    for (sub = 0; sub < SUBS; sub = sub + 1) begin : g_slot
      assign blocks_flat[sub*ENTRY_COUNT_BITS+:ENTRY_COUNT_BITS] = blocks_reg[sub];
      assign coef_base_flat[sub*COEF_ADDR_BITS+:COEF_ADDR_BITS]  = coef_base_reg[sub];
    end
  endgenerate

  wire [2:0] last_phase = (levels_reg >= 3'd2) ? levels_reg : (sort_reg ? PH_GROUP : PH_ROOT);
  wire [2:0] next_phase = (!sort_reg && phase_reg == PH_ROOT) ? PH_LEVEL1 : (phase_reg + 3'd1);
  wire last_slot = (slot_reg == SUBS[SLOT_BITS-1:0] - 1'b1);
  wire [SLOT_BITS-1:0] slot_next = slot_reg + 1'b1;

  // sequencing of passes, sub-streams, steps and phases
  always @(posedge clk) begin
    if (!rst_n || flush || stop) begin
      state_reg <= ST_IDLE;
      setup_count_reg <= 3'd0;
      plane_reg <= {PLANE_BITS{1'b0}};
      final_reg <= {PLANE_BITS{1'b0}};
      slot_reg <= {SLOT_BITS{1'b0}};
      sort_reg <= 1'b0;
      phase_reg <= PH_ROOT;
      position_reg <= {(POSITION_BITS + 1) {1'b0}};
      done_reg <= 1'b0;
      clear_maps_reg <= 1'b0;
      part_reg <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      clear_maps_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg <= ST_SETUP;
            setup_count_reg <= 3'd0;
            plane_reg <= cfg_n_top - 1'b1;
            final_reg <= cfg_final;
            slot_reg <= {SLOT_BITS{1'b0}};
            sort_reg <= 1'b0;
            phase_reg <= PH_ROOT;
            position_reg <= {(POSITION_BITS + 1) {1'b0}};
            clear_maps_reg <= 1'b1;
          end
        end
        ST_SETUP: begin
          setup_count_reg <= setup_count_reg + 1'b1;
          if (setup_count_reg == SETUP_CYCLES) begin
            if (cfg_n_top <= cfg_final) begin
              state_reg <= ST_IDLE;
              done_reg  <= 1'b1;
            end else begin
              state_reg <= ST_PRESCAN;
            end
          end
        end
        ST_PRESCAN: begin
          if (scan_finished) state_reg <= ST_PRESCAN_WAIT;
        end
        ST_PRESCAN_WAIT: begin
          if (pipeline_empty) state_reg <= ST_RUN;
        end
        ST_RUN: begin
          if (search_take) begin
            position_reg <= {1'b0, candidate} + 1'b1;
          end else if (search_exhausted) begin
            position_reg <= {(POSITION_BITS + 1) {1'b0}};
            if (phase_reg != last_phase) begin
              phase_reg <= next_phase;
            end else if (!sort_reg) begin
              sort_reg  <= 1'b1;
              phase_reg <= PH_ROOT;
            end else begin
              sort_reg  <= 1'b0;
              phase_reg <= PH_ROOT;
              part_reg  <= !part_reg;
              if (!last_slot) begin
                slot_reg <= slot_next;
              end else if (plane_reg == final_reg) begin
                state_reg <= ST_DRAIN;
              end else begin
                slot_reg  <= {SLOT_BITS{1'b0}};
                plane_reg <= plane_reg - 1'b1;
              end
            end
          end
        end
        ST_DRAIN: begin
          if (pipeline_empty) begin
            state_reg <= ST_IDLE;
            done_reg  <= 1'b1;
          end
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end


  function [COEF_ADDR_BITS-1:0] slot_base;
    input [1:0] index;
    input [ENTRY_COUNT_BITS-1:0] stride;
    // the product stays inside the bank, so its top bits are always zero
    /* verilator lint_off UNUSEDSIGNAL */
    reg [ENTRY_COUNT_BITS+1:0] product;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      product   = {2'b00, stride} * index;
      slot_base = product[COEF_ADDR_BITS-1:0];
    end
  endfunction

  // geometry of the segment, once per segment
  integer s;
  always @(posedge clk) begin
    if (state_reg == ST_SETUP && setup_count_reg == SETUP_CYCLES - 3'd1) begin
      levels_reg <= levels_now;
      quad_shift_reg <= quad_shift;
      word_shift_reg <= word_shift_now;
      level_masks_reg <= level_masks_now;
      for (s = 0; s < SUBS; s = s + 1) begin
        blocks_reg[s] <= entry_limit[(LANE+LANES*s)*ENTRY_COUNT_BITS+:ENTRY_COUNT_BITS] >> quad_shift;
        coef_base_reg[s] <= slot_base(s[1:0], stride_entries);
      end
    end
  end

  assign state = state_reg;
  assign scan_restart = !rst_n || flush || stop || (state_reg == ST_SETUP && setup_count_reg == SETUP_CYCLES);
  assign plane = plane_reg;
  assign slot = slot_reg;
  assign sort = sort_reg;
  assign phase = phase_reg;
  assign position = position_reg;
  assign clear_maps = clear_maps_reg;
  assign levels = levels_reg;
  assign quad_shift_out = quad_shift_reg;
  assign word_shift = word_shift_reg;
  assign level_masks = level_masks_reg;
  assign part = part_reg;
  assign part_close = (state_reg == ST_RUN) && search_exhausted && sort_reg && (phase_reg == last_phase);
  assign busy = (state_reg != ST_IDLE);
  assign done = done_reg;

endmodule
