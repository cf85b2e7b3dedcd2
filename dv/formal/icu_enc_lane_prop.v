`include "icu_defs.vh"

module icu_enc_lane_prop #(
    parameter ENTRY_BITS = 12,
    parameter STATE_WORD_BITS = 6,
    parameter CHECK_LOAD = 0
) (
    input wire clk,
    input wire rst_n,
    input wire [2:0] cfg_levels,
    input wire [2:0] quad_shift,
    input wire queue_pop,
    input wire load_sort,
    input wire [1:0] load_state,
    input wire [3:0] load_sig,
    input wire [ENTRY_BITS-1:0] load_q,
    input wire dec_valid_reg,
    input wire dec_write_reg,
    input wire [ENTRY_BITS-1:0] dec_entry_reg,
    input wire [ENTRY_BITS-1:0] quad_mask,
    input wire [STATE_WORD_BITS-1:0] dec_word_reg,
    input wire retire,
    input wire update_valid_reg,
    input wire [STATE_WORD_BITS-1:0] update_word_reg
);

  // geometry settles two clocks after reset
  reg [1:0] settle_reg;
  always @(posedge clk) begin
    if (!rst_n) settle_reg <= 2'd0;
    else if (settle_reg != 2'd3) settle_reg <= settle_reg + 2'd1;
  end
  wire settled = rst_n && (settle_reg == 2'd3);

  always @(*) begin
    if (settled) assert (quad_shift == {cfg_levels[1:0] - 2'd1, 1'b0});
  end

  // depth markers for the bounded table run
  always @(*) begin
    if (settled) begin
      cover (queue_pop && load_sort);
      cover (update_valid_reg);
    end
  end

  icu_state_rules_prop #(
      .WRITE_STAGE(2),
      .CHECK_LOAD (CHECK_LOAD)
  ) u_rules (
      .clk(clk),
      .rst_n(settled),
      .levels(cfg_levels),
      .entry_load(queue_pop),
      .entry_quad(load_q[5:0]),
      .entry_set(load_state),
      .entry_sig(load_sig),
      .entry_advance(retire),
      .stage_valid(dec_valid_reg && dec_write_reg),
      .stage_quad(dec_entry_reg[5:0] & quad_mask[5:0]),
      .stage_set(dec_word_reg[5:4]),
      .stage_sig(dec_word_reg[3:0]),
      .step_valid(1'b0),
      .step_next_set(2'd0),
      .step_next_sig(4'd0),
      .pending_valid(1'b0),
      .pending_tests(4'd0),
      .pending_d_test(1'b0),
      .pending_l_test(1'b0),
      .write_valid(update_valid_reg),
      .write_set(update_word_reg[5:4]),
      .write_sig(update_word_reg[3:0])
  );

endmodule
