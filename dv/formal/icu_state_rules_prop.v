`include "icu_defs.vh"

module icu_state_rules_prop (
    input wire clk,
    input wire rst_n,
    input wire [2:0] levels,

    input wire entry_valid,
    input wire entry_root,
    input wire entry_grandchildren,
    input wire [2:0] entry_bands_reached,
    input wire [1:0] entry_old_set,
    input wire [3:0] entry_old_sig,
    input wire [1:0] entry_new_set,
    input wire [3:0] entry_new_sig,
    input wire entry_split,

    input wire group_valid,
    input wire [5:0] group_old,
    input wire [5:0] group_new,

    input wire load_valid,
    input wire load_root,
    input wire load_grandchildren,
    input wire [2:0] load_bands_reached,
    input wire [1:0] load_set,
    input wire [3:0] load_sig,
    input wire activate_valid,
    input wire activate_allowed
);

  // nodes of an entry that are in the lists: entry 0 has node 0 and the nodes of bands whose group set split
  function [3:0] reached;
    input [1:0] set;
    input root;
    input [2:0] bands;
    reg split;
    begin
      split = (set == `ICU_SET_TYPE_B) || (set == `ICU_SET_DONE);
      reached = root ? {bands, 1'b1} : {4{split}};
    end
  endfunction

  // each node in exactly one state, TYPE_B only where an L set exists, entry 0 without a set
  function entry_ok;
    input [1:0] set;
    input [3:0] sig;
    input root;
    input grandchildren;
    input [2:0] bands;
    begin
      entry_ok = ((sig & ~reached(set, root, bands)) == 4'd0) && (set != `ICU_SET_TYPE_B || grandchildren) &&
          (!root || set == `ICU_SET_IDLE);
    end
  endfunction

  // forward only, IDLE never left inside a visit, significance kept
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

  function group_ok;
    input [5:0] old_states;
    input [5:0] new_states;
    input [2:0] levels_in;
    integer b;
    begin
      group_ok = 1'b1;
      for (b = 0; b < 3; b = b + 1) begin
        if (new_states[2*b+:2] < old_states[2*b+:2]) group_ok = 1'b0;
        if (new_states[2*b+:2] == `ICU_SET_IDLE) group_ok = 1'b0;
        if (levels_in == 3'd1 && new_states[2*b+:2] == `ICU_SET_TYPE_B) group_ok = 1'b0;
      end
    end
  endfunction

  always @(*) begin
    if (rst_n) begin
      if (entry_valid) begin
        assert (step_ok(entry_old_set, entry_old_sig, entry_new_set, entry_new_sig));
        assert (!entry_ok(entry_old_set, entry_old_sig, entry_root, entry_grandchildren, entry_bands_reached) ||
                entry_ok(entry_new_set, entry_new_sig, entry_root, entry_grandchildren, entry_bands_reached));
        assert (!entry_split || (entry_new_set == `ICU_SET_DONE && entry_old_set != `ICU_SET_DONE &&
                                 entry_grandchildren));
      end
      if (group_valid) assert (group_ok(group_old, group_new, levels));
      if (load_valid) assert (entry_ok(load_set, load_sig, load_root, load_grandchildren, load_bands_reached));
      if (activate_valid) assert (activate_allowed);
    end
  end

endmodule
