`include "icu_defs.vh"

module icu_dec_lane_prop #(
    parameter CHECK_LOAD = 0
) (
    input wire clk,
    input wire rst_n,
    input wire [2:0] cfg_levels,
    input wire sort_reg,
    input wire load,
    input wire [5:0] rec_quad,
    input wire rec_written,
    input wire [1:0] load_set,
    input wire [3:0] load_sig,
    input wire vis_active_reg,
    input wire [5:0] vis_quad_reg,
    input wire [1:0] vis_set_reg,
    input wire [3:0] vis_sig_reg,
    input wire [3:0] vis_mask1_reg,
    input wire [3:0] vis_mask2_reg,
    input wire vis_dtest_reg,
    input wire vis_ltest_reg,
    input wire [1:0] set_next,
    input wire [3:0] sig_next,
    input wire state_we,
    input wire [5:0] state_wdata
);

  icu_state_rules_prop #(
      .WRITE_STAGE(1),
      .CHECK_LOAD (CHECK_LOAD)
  ) u_rules (
      .clk(clk),
      .rst_n(rst_n),
      .levels(cfg_levels),
      .entry_load(load),
      .entry_quad(rec_quad),
      .entry_set(load_set),
      .entry_sig(load_sig),
      .entry_advance(1'b0),
      .stage_valid(vis_active_reg),
      .stage_quad(vis_quad_reg),
      .stage_set(vis_set_reg),
      .stage_sig(vis_sig_reg),
      .step_valid(vis_active_reg),
      .step_next_set(set_next),
      .step_next_sig(sig_next),
      .pending_valid(vis_active_reg),
      .pending_tests(vis_mask1_reg | vis_mask2_reg),
      .pending_d_test(vis_dtest_reg),
      .pending_l_test(vis_ltest_reg),
      .write_valid(state_we),
      .write_set(state_wdata[5:4]),
      .write_sig(state_wdata[3:0])
  );

  // depth markers for the bounded table run
  always @(*) begin
    if (rst_n) begin
      cover (load && sort_reg);
      cover (state_we);
      cover (load && rec_written);
    end
  end

endmodule
