module icu_dec_decide_chk #(
    parameter WORD_BITS = 10
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 abort,
    input wire [          2:0] cfg_levels,
    input wire [          2:0] levels_reg,
    input wire                 load,
    input wire                 load_group,
    input wire                 load_step,
    input wire [          2:0] load_phase,
    input wire [WORD_BITS-1:0] load_addr,
    input wire [         23:0] load_word,
    input wire [          3:0] load_members,
    input wire                 active_reg,
    input wire                 group_reg,
    input wire                 step_reg,
    input wire [WORD_BITS-1:0] addr_reg,
    input wire [          3:0] members_reg,
    input wire [         23:0] word_next,
    input wire                 fire,
    input wire [          1:0] consume,
    input wire                 stop,
    input wire                 visit_done,
    input wire                 write_en,
    input wire                 child_en,
    input wire                 members_en
);

  localparam logic [1:0] SET_IDLE = 2'd0;
  localparam logic [1:0] SET_TYPE_A = 2'd1;
  localparam logic [1:0] SET_TYPE_B = 2'd2;
  localparam logic [1:0] SET_DONE = 2'd3;

  function automatic logic [1:0] set_of(input logic [23:0] word, input int slot);
    return word[6*slot+4+:2];
  endfunction

  function automatic logic [3:0] sig_of(input logic [23:0] word, input int slot);
    return word[6*slot+:4];
  endfunction

  function automatic logic [3:0] reached(input logic [1:0] set);
    return ((set == SET_TYPE_B) || (set == SET_DONE)) ? 4'b1111 : 4'b0000;
  endfunction

  // entries of a table word with an L set: below 4^(L-2) inside the block
  function automatic logic grandchildren(input logic [WORD_BITS-1:0] addr, input logic [2:0] levels);
    if (levels == 3'd4) return addr[3:2] == 2'b00;
    if (levels == 3'd3) return addr[1:0] == 2'b00;
    return 1'b0;
  endfunction

  // every node of the word in exactly one state: reached, or inside one pending set
  function automatic logic word_ok(input logic [23:0] word, input logic group, input logic [WORD_BITS-1:0] addr,
                                   input logic [3:0] members, input logic [2:0] levels);
    logic ok = 1'b1;
    logic [3:0] band_reached;
    if (group) begin
      band_reached = {set_of(word, 3) != SET_TYPE_A, set_of(word, 2) != SET_TYPE_A, set_of(word, 1) != SET_TYPE_A, 1'b1};
      if (set_of(word, 0) != SET_IDLE) ok = 1'b0;
      for (int s = 1; s < 4; s++) begin
        if (set_of(word, s) == SET_IDLE) ok = 1'b0;
        if (set_of(word, s) == SET_TYPE_B && levels < 3'd2) ok = 1'b0;
      end
      for (int m = 0; m < 4; m++) begin
        if ((sig_of(word, m) & ~band_reached) != 4'd0) ok = 1'b0;
        if (!members[m] && sig_of(word, m) != 4'd0) ok = 1'b0;
      end
    end else begin
      for (int s = 0; s < 4; s++) begin
        if ((sig_of(word, s) & ~reached(set_of(word, s))) != 4'd0) ok = 1'b0;
        if (set_of(word, s) == SET_TYPE_B && !grandchildren(addr, levels)) ok = 1'b0;
      end
      // entry 0 belongs to the group word
      if (((levels == 3'd2) || (levels == 3'd3 && addr[1:0] == 2'd0) || (levels == 3'd4 && addr[3:0] == 4'd0)) &&
          (word[5:0] != 6'd0)) ok = 1'b0;
    end
    return ok;
  endfunction

  // forward only, IDLE left only through the parent's split at activation, significance kept
  function automatic logic step_ok(input logic [23:0] old_word, input logic [23:0] new_word);
    logic ok = 1'b1;
    for (int s = 0; s < 4; s++) begin
      if (set_of(new_word, s) < set_of(old_word, s)) ok = 1'b0;
      if (set_of(old_word, s) == SET_IDLE && set_of(new_word, s) != SET_IDLE) ok = 1'b0;
      if ((sig_of(old_word, s) & ~sig_of(new_word, s)) != 4'd0) ok = 1'b0;
    end
    return ok;
  endfunction

  // word under decision, as loaded and then as decided clock by clock
  logic [23:0] word_reg;
  always_ff @(posedge clk) begin
    if (load) word_reg <= load_word;
    else if (active_reg) word_reg <= word_next;
  end

  load_one_state: assert property (@(posedge clk) disable iff (!rst_n || abort)
      load |-> word_ok(load_word, load_group, load_addr, load_group ? load_members : 4'b0000, cfg_levels));
  levels_of_word: assert property (@(posedge clk) disable iff (!rst_n || abort) active_reg |-> levels_reg == cfg_levels);
  step_one_state: assert property (@(posedge clk) disable iff (!rst_n || abort)
      active_reg |-> word_ok(word_next, group_reg, addr_reg, members_reg, cfg_levels));
  step_forward: assert property (@(posedge clk) disable iff (!rst_n || abort)
      active_reg |-> step_ok(word_reg, word_next));
  refinement_keeps_state: assert property (@(posedge clk) disable iff (!rst_n || abort)
      active_reg && !step_reg |-> word_next == word_reg && !child_en && !members_en);

  // one decision a clock at most, and only while a word is held
  decision_bits: assert property (@(posedge clk) disable iff (!rst_n || abort)
      fire |-> active_reg && consume != 2'd0 && !stop);
  write_at_end: assert property (@(posedge clk) disable iff (!rst_n || abort) write_en |-> visit_done);
  split_is_decision: assert property (@(posedge clk) disable iff (!rst_n || abort)
      (child_en || members_en) |-> fire && step_reg);

endmodule

bind icu_dec_decide icu_dec_decide_chk #(
    .WORD_BITS(WORD_BITS)
) u_dec_decide_chk (.*);
