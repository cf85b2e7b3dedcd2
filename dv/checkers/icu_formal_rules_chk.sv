module icu_formal_rules_chk #(
    parameter int WRITE_STAGE = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [2:0] levels,

    input logic entry_load,
    input logic [5:0] entry_quad,
    input logic [1:0] entry_set,
    input logic [3:0] entry_sig,
    input logic entry_advance,

    input logic stage_valid,
    input logic [5:0] stage_quad,
    input logic [1:0] stage_set,
    input logic [3:0] stage_sig,

    input logic step_valid,
    input logic [1:0] step_next_set,
    input logic [3:0] step_next_sig,

    input logic pending_valid,
    input logic [3:0] pending_tests,
    input logic pending_d_test,
    input logic pending_l_test,

    input logic write_valid,
    input logic [1:0] write_set,
    input logic [3:0] write_sig
);

  localparam logic [1:0] SET_IDLE = 2'd0;
  localparam logic [1:0] SET_TYPE_A = 2'd1;
  localparam logic [1:0] SET_TYPE_B = 2'd2;
  localparam logic [1:0] SET_DONE = 2'd3;

  // sets of an entry by its quad index inside the block
  function automatic logic has_grandchildren(input logic [5:0] quad, input logic [2:0] levels_in);
    if (quad == 6'd0) return levels_in >= 3'd2;
    if (levels_in == 3'd4) return quad < 6'd16;
    if (levels_in == 3'd3) return quad < 6'd4;
    return 1'b0;
  endfunction

  function automatic logic [3:0] reached(input logic [1:0] set, input logic root);
    logic split = (set == SET_TYPE_B) || (set == SET_DONE);
    return {{3{split}}, split || root};
  endfunction

  // each node in exactly one state, TYPE_B only where an L set exists, entry 0 never IDLE
  function automatic logic word_ok(input logic [1:0] set, input logic [3:0] sig, input logic root,
                                   input logic grandchildren);
    return ((sig & ~reached(set, root)) == 4'd0) && (set != SET_TYPE_B || grandchildren) &&
        (!root || set != SET_IDLE);
  endfunction

  // forward only, IDLE left only by the parent's split, significance kept
  function automatic logic step_ok(input logic [1:0] old_set, input logic [3:0] old_sig, input logic [1:0] new_set,
                                   input logic [3:0] new_sig);
    return (new_set >= old_set) && (old_set != SET_IDLE || new_set == SET_IDLE) && ((old_sig & ~new_sig) == 4'd0);
  endfunction

  // checks start with the first reset, not with the random power-up state, so the flag needs a power-up value
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  always_ff @(posedge clk) if (!rst_n) reset_seen <= 1'b1;
  /* verilator lint_on PROCASSINIT */

  // word of the entry under decision, and of the entry being written back
  logic [1:0] old_set_reg;
  logic [3:0] old_sig_reg;
  logic [5:0] old_quad_reg;
  logic [1:0] late_set_reg;
  logic [3:0] late_sig_reg;
  logic [5:0] late_quad_reg;

  always_ff @(posedge clk) begin
    if (entry_load) begin
      old_set_reg  <= entry_set;
      old_sig_reg  <= entry_sig;
      old_quad_reg <= entry_quad;
    end
    if (entry_advance) begin
      late_set_reg  <= old_set_reg;
      late_sig_reg  <= old_sig_reg;
      late_quad_reg <= old_quad_reg;
    end
  end

  logic old_root;
  logic old_grandchildren;
  logic old_ok;
  logic [1:0] base_set;
  logic [3:0] base_sig;
  logic [5:0] base_quad;
  logic base_grandchildren;
  logic base_ok;

  always_comb begin
    old_root = (old_quad_reg == 6'd0);
    old_grandchildren = has_grandchildren(old_quad_reg, levels);
    old_ok = word_ok(old_set_reg, old_sig_reg, old_root, old_grandchildren);
    base_set = (WRITE_STAGE == 2) ? late_set_reg : old_set_reg;
    base_sig = (WRITE_STAGE == 2) ? late_sig_reg : old_sig_reg;
    base_quad = (WRITE_STAGE == 2) ? late_quad_reg : old_quad_reg;
    base_grandchildren = has_grandchildren(base_quad, levels);
    base_ok = word_ok(base_set, base_sig, base_quad == 6'd0, base_grandchildren);
  end

  // entry under decision against the word it was loaded with
  stage_entry: assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      stage_valid |-> stage_quad == old_quad_reg);
  stage_forward: assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      stage_valid |-> step_ok(old_set_reg, old_sig_reg, stage_set, stage_sig));
  stage_one_state: assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      stage_valid && old_ok |-> word_ok(stage_set, stage_sig, old_root, old_grandchildren));

  // one clock of a decision
  step_forward: assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      step_valid |-> step_ok(stage_set, stage_sig, step_next_set, step_next_sig));
  step_one_state: assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      step_valid && old_ok && word_ok(stage_set, stage_sig, old_root, old_grandchildren) |->
      word_ok(step_next_set, step_next_sig, old_root, old_grandchildren));

  // tests still to run in this visit: only on reached nodes, D test only on TYPE_A, L test only on TYPE_B
  pending_reached: assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pending_valid |-> (pending_tests & ~reached(stage_set, old_root)) == 4'd0);
  pending_d_set: assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pending_valid && pending_d_test |-> stage_set == SET_TYPE_A);
  pending_l_set: assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pending_valid && pending_l_test |-> stage_set == SET_TYPE_B);

  // write-back against the word read for that visit
  write_forward: assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      write_valid |-> step_ok(base_set, base_sig, write_set, write_sig));
  write_one_state: assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      write_valid && base_ok |-> word_ok(write_set, write_sig, base_quad == 6'd0, base_grandchildren));

  // every word read from the table keeps the rules
  load_one_state: assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      entry_load |-> word_ok(entry_set, entry_sig, entry_quad == 6'd0, has_grandchildren(entry_quad, levels)));

endmodule

bind icu_enc_lane icu_formal_rules_chk #(
    .WRITE_STAGE(2)
) u_formal_rules_chk (
    .clk(clk),
    .rst_n(rst_n),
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

bind icu_dec_lane icu_formal_rules_chk #(
    .WRITE_STAGE(1)
) u_formal_rules_chk (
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
