module icu_formal_rules_chk (
    input logic clk,
    input logic rst_n,
    input logic [2:0] levels,

    // one entry visit: the state read for it and the state written back
    input logic entry_valid,
    input logic entry_root,
    input logic entry_grandchildren,
    input logic [2:0] entry_bands_reached,
    input logic [1:0] entry_old_set,
    input logic [3:0] entry_old_sig,
    input logic [1:0] entry_new_set,
    input logic [3:0] entry_new_sig,
    input logic entry_split,

    // one group word visit: three band states before and after
    input logic group_valid,
    input logic [5:0] group_old,
    input logic [5:0] group_new,

    // entries read from the tables, and the activation of child words
    input logic load_valid,
    input logic load_root,
    input logic load_grandchildren,
    input logic [2:0] load_bands_reached,
    input logic [1:0] load_set,
    input logic [3:0] load_sig,
    input logic activate_valid,
    input logic activate_allowed
);

  localparam logic [1:0] SET_IDLE = 2'd0;
  localparam logic [1:0] SET_TYPE_A = 2'd1;
  localparam logic [1:0] SET_TYPE_B = 2'd2;
  localparam logic [1:0] SET_DONE = 2'd3;

  // nodes of an entry that are in the lists: entry 0 has node 0 and the nodes of bands whose group set split
  function automatic logic [3:0] reached(input logic [1:0] set, input logic root, input logic [2:0] bands);
    logic split = (set == SET_TYPE_B) || (set == SET_DONE);
    return root ? {bands, 1'b1} : {4{split}};
  endfunction

  // each node in exactly one state, TYPE_B only where an L set exists, entry 0 without a set
  function automatic logic entry_ok(input logic [1:0] set, input logic [3:0] sig, input logic root,
                                    input logic grandchildren, input logic [2:0] bands);
    return ((sig & ~reached(set, root, bands)) == 4'd0) && (set != SET_TYPE_B || grandchildren) &&
        (!root || set == SET_IDLE);
  endfunction

  // forward only, IDLE never left inside a visit, significance kept
  function automatic logic step_ok(input logic [1:0] old_set, input logic [3:0] old_sig, input logic [1:0] new_set,
                                   input logic [3:0] new_sig);
    return (new_set >= old_set) && (old_set != SET_IDLE || new_set == SET_IDLE) && ((old_sig & ~new_sig) == 4'd0);
  endfunction

  function automatic logic group_ok(input logic [5:0] old_states, input logic [5:0] new_states,
                                    input logic [2:0] levels_in);
    logic ok = 1'b1;
    for (int b = 0; b < 3; b++) begin
      if (new_states[2*b+:2] < old_states[2*b+:2]) ok = 1'b0;
      if (new_states[2*b+:2] == SET_IDLE) ok = 1'b0;
      if (levels_in == 3'd1 && new_states[2*b+:2] == SET_TYPE_B) ok = 1'b0;
    end
    return ok;
  endfunction

  entry_forward: assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid |-> step_ok(entry_old_set, entry_old_sig, entry_new_set, entry_new_sig));
  entry_one_state: assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid && entry_ok(entry_old_set, entry_old_sig, entry_root, entry_grandchildren, entry_bands_reached) |->
      entry_ok(entry_new_set, entry_new_sig, entry_root, entry_grandchildren, entry_bands_reached));
  entry_split_done: assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid && entry_split |-> entry_new_set == SET_DONE && entry_old_set != SET_DONE && entry_grandchildren);

  group_forward: assert property (@(posedge clk) disable iff (!rst_n)
      group_valid |-> group_ok(group_old, group_new, levels));

  load_one_state: assert property (@(posedge clk) disable iff (!rst_n)
      load_valid |-> entry_ok(load_set, load_sig, load_root, load_grandchildren, load_bands_reached));

  // a child word leaves IDLE only through the split of the set above it
  activate_split: assert property (@(posedge clk) disable iff (!rst_n) activate_valid |-> activate_allowed);

endmodule
