`include "icu_defs.vh"

module icu_state_rules_prop #(
    parameter WRITE_STAGE = 1,
    parameter CHECK_LOAD = 0
) (
    input wire clk,
    input wire rst_n,
    input wire [2:0] levels,

    input wire entry_load,
    input wire [5:0] entry_quad,
    input wire [1:0] entry_set,
    input wire [3:0] entry_sig,
    input wire entry_advance,

    input wire stage_valid,
    input wire [5:0] stage_quad,
    input wire [1:0] stage_set,
    input wire [3:0] stage_sig,

    input wire step_valid,
    input wire [1:0] step_next_set,
    input wire [3:0] step_next_sig,

    input wire pending_valid,
    input wire [3:0] pending_tests,
    input wire pending_d_test,
    input wire pending_l_test,

    input wire write_valid,
    input wire [1:0] write_set,
    input wire [3:0] write_sig
);

  // sets of an entry by its quad index inside the block
  function has_grandchildren;
    input [5:0] quad;
    input [2:0] levels_in;
    begin
      if (quad == 6'd0) has_grandchildren = (levels_in >= 3'd2);
      else if (levels_in == 3'd4) has_grandchildren = (quad < 6'd16);
      else if (levels_in == 3'd3) has_grandchildren = (quad < 6'd4);
      else has_grandchildren = 1'b0;
    end
  endfunction

  function [3:0] reached;
    input [1:0] set;
    input root;
    reg split;
    begin
      split = (set == `ICU_SET_TYPE_B) || (set == `ICU_SET_DONE);
      reached = {{3{split}}, split || root};
    end
  endfunction

  // each node in exactly one state, TYPE_B only where an L set exists, entry 0 never IDLE
  function word_ok;
    input [1:0] set;
    input [3:0] sig;
    input root;
    input grandchildren;
    begin
      word_ok = ((sig & ~reached(set, root)) == 4'd0) && (set != `ICU_SET_TYPE_B || grandchildren) &&
          (!root || set != `ICU_SET_IDLE);
    end
  endfunction

  // forward only, IDLE left only by the parent's split, significance kept
  function step_ok;
    input [1:0] old_set;
    input [3:0] old_sig;
    input [1:0] new_set;
    input [3:0] new_sig;
    begin
      step_ok = (new_set >= old_set) && (old_set != `ICU_SET_IDLE || new_set == `ICU_SET_IDLE) &&
          ((old_sig & ~new_sig) == 4'd0);
    end
  endfunction

  // word of the entry under decision, and of the entry being written back
  reg [1:0] old_set_reg;
  reg [3:0] old_sig_reg;
  reg [5:0] old_quad_reg;
  reg [1:0] late_set_reg;
  reg [3:0] late_sig_reg;
  reg [5:0] late_quad_reg;

  always @(posedge clk) begin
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

  wire old_root = (old_quad_reg == 6'd0);
  wire old_grandchildren = has_grandchildren(old_quad_reg, levels);
  wire old_ok = word_ok(old_set_reg, old_sig_reg, old_root, old_grandchildren);

  wire [1:0] base_set = (WRITE_STAGE == 2) ? late_set_reg : old_set_reg;
  wire [3:0] base_sig = (WRITE_STAGE == 2) ? late_sig_reg : old_sig_reg;
  wire [5:0] base_quad = (WRITE_STAGE == 2) ? late_quad_reg : old_quad_reg;
  wire base_root = (base_quad == 6'd0);
  wire base_grandchildren = has_grandchildren(base_quad, levels);
  wire base_ok = word_ok(base_set, base_sig, base_root, base_grandchildren);

  always @(*) begin
    if (rst_n) begin
      // entry under decision against the word it was loaded with
      if (stage_valid) begin
        assert (stage_quad == old_quad_reg);
        assert (step_ok(old_set_reg, old_sig_reg, stage_set, stage_sig));
        assert (!old_ok || word_ok(stage_set, stage_sig, old_root, old_grandchildren));
      end

      // one clock of a decision
      if (step_valid) begin
        assert (step_ok(stage_set, stage_sig, step_next_set, step_next_sig));
        assert (!old_ok || !word_ok(stage_set, stage_sig, old_root, old_grandchildren) ||
                word_ok(step_next_set, step_next_sig, old_root, old_grandchildren));
      end

      // tests still to run in this visit: only on reached nodes, D test only on TYPE_A, L test only on TYPE_B
      if (pending_valid) begin
        assert ((pending_tests & ~reached(stage_set, old_root)) == 4'd0);
        assert (!pending_d_test || stage_set == `ICU_SET_TYPE_A);
        assert (!pending_l_test || stage_set == `ICU_SET_TYPE_B);
      end

      // write-back against the word read for that visit
      if (write_valid) begin
        assert (step_ok(base_set, base_sig, write_set, write_sig));
        assert (!base_ok || word_ok(write_set, write_sig, base_root, base_grandchildren));
      end

      // every word read from the table keeps the rules (needs the lane from reset)
      if (CHECK_LOAD != 0 && entry_load) begin
        assert (word_ok(entry_set, entry_sig, entry_quad == 6'd0, has_grandchildren(entry_quad, levels)));
      end
    end
  end

endmodule
