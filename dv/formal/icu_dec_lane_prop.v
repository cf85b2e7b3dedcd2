`include "icu_defs.vh"

module icu_dec_lane_prop #(
    parameter WORD_BITS = 10,
    parameter CHECK_LOAD = 0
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
    input wire [          2:0] phase_reg,
    input wire [WORD_BITS-1:0] addr_reg,
    input wire [          3:0] members_reg,
    input wire [         23:0] word_next,
    input wire [          7:0] set_reg,
    input wire [         15:0] sig_reg,
    input wire [         15:0] refine_reg,
    input wire [         15:0] test_reg,
    input wire [         15:0] child_reg,
    input wire [          3:0] dtest_reg,
    input wire [          3:0] ltest_reg,
    input wire [          2:0] item,
    input wire [          1:0] slot,
    input wire                 fire,
    input wire                 bit0,
    input wire                 child_en,
    input wire                 members_en,
    input wire                 write_en
);

  localparam [1:0] SET_IDLE = 2'd0;
  localparam [1:0] SET_TYPE_A = 2'd1;
  localparam [1:0] SET_TYPE_B = 2'd2;
  localparam [1:0] SET_DONE = 2'd3;
  localparam [2:0] ITEM_SET_L = 3'd5;

  // the word under decision, packed from the slot registers
  wire [1:0] set_now[0:3];
  wire [3:0] sig_now[0:3];
  wire [3:0] test_now[0:3];
  wire [3:0] child_now[0:3];
  wire [3:0] refine_now[0:3];
  wire [23:0] word_now;

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_slot
      assign set_now[g] = set_reg[2*g+:2];
      assign sig_now[g] = sig_reg[4*g+:4];
      assign test_now[g] = test_reg[4*g+:4];
      assign child_now[g] = child_reg[4*g+:4];
      assign refine_now[g] = refine_reg[4*g+:4];
      assign word_now[6*g+:6] = {set_now[g], sig_now[g]};
    end
  endgenerate

  function automatic [3:0] reached;
    input [1:0] set;
    begin
      reached = ((set == SET_TYPE_B) || (set == SET_DONE)) ? 4'b1111 : 4'b0000;
    end
  endfunction

  function automatic grandchildren;
    input [WORD_BITS-1:0] addr;
    input [2:0] levels;
    begin
      if (levels == 3'd4) grandchildren = (addr[3:2] == 2'b00);
      else if (levels == 3'd3) grandchildren = (addr[1:0] == 2'b00);
      else grandchildren = 1'b0;
    end
  endfunction

  // every node of the word in exactly one state
  function automatic word_ok;
    input [23:0] word;
    input group;
    input [WORD_BITS-1:0] addr;
    input [3:0] members;
    input [2:0] levels;
    integer s;
    reg [3:0] band_reached;
    begin
      word_ok = 1'b1;
      band_reached = {word[23:22] != SET_TYPE_A, word[17:16] != SET_TYPE_A, word[11:10] != SET_TYPE_A, 1'b1};
      for (s = 0; s < 4; s = s + 1) begin
        if (group) begin
          if ((word[6*s+:4] & ~band_reached) != 4'd0) word_ok = 1'b0;
          if (!members[s] && (word[6*s+:4] != 4'd0)) word_ok = 1'b0;
          if ((s == 0) && (word[5:4] != SET_IDLE)) word_ok = 1'b0;
          if ((s != 0) && (word[6*s+4+:2] == SET_IDLE)) word_ok = 1'b0;
          if ((s != 0) && (word[6*s+4+:2] == SET_TYPE_B) && (levels < 3'd2)) word_ok = 1'b0;
        end else begin
          if ((word[6*s+:4] & ~reached(word[6*s+4+:2])) != 4'd0) word_ok = 1'b0;
          if ((word[6*s+4+:2] == SET_TYPE_B) && !grandchildren(addr, levels)) word_ok = 1'b0;
        end
      end
    end
  endfunction

  // forward only, IDLE never left inside a visit, significance kept
  function automatic step_ok;
    input [23:0] old_word;
    input [23:0] new_word;
    integer s;
    begin
      step_ok = 1'b1;
      for (s = 0; s < 4; s = s + 1) begin
        if (new_word[6*s+4+:2] < old_word[6*s+4+:2]) step_ok = 1'b0;
        if ((old_word[6*s+4+:2] == SET_IDLE) && (new_word[6*s+4+:2] != SET_IDLE)) step_ok = 1'b0;
        if ((old_word[6*s+:4] & ~new_word[6*s+:4]) != 4'd0) step_ok = 1'b0;
      end
    end
  endfunction

  // tests still pending in a visit: on reached insignificant nodes, D only on TYPE_A, L only on TYPE_B
  reg pending_ok;
  integer s;
  reg [3:0] band_reached_now;
  always @(*) begin
    pending_ok = 1'b1;
    band_reached_now = {set_now[3] != SET_TYPE_A, set_now[2] != SET_TYPE_A, set_now[1] != SET_TYPE_A, 1'b1};
    for (s = 0; s < 4; s = s + 1) begin
      if (dtest_reg[s] && (set_now[s] != SET_TYPE_A)) pending_ok = 1'b0;
      if (ltest_reg[s] && (set_now[s] != SET_TYPE_B)) pending_ok = 1'b0;
      if (group_reg) begin
        if ((test_now[s] & ~(band_reached_now & ~sig_now[s])) != 4'd0) pending_ok = 1'b0;
        if (test_now[s] != 4'd0 && !members_reg[s]) pending_ok = 1'b0;
        if ((child_now[s] & ~members_reg) != 4'd0) pending_ok = 1'b0;
        if ((child_now[s] != 4'd0) && (set_now[s] == SET_TYPE_A)) pending_ok = 1'b0;
        if ((child_now[s][0] && sig_now[0][s]) || (child_now[s][1] && sig_now[1][s]) ||
            (child_now[s][2] && sig_now[2][s]) || (child_now[s][3] && sig_now[3][s])) pending_ok = 1'b0;
        if ((s == 0) && (dtest_reg[0] || ltest_reg[0] || (child_now[0] != 4'd0))) pending_ok = 1'b0;
      end else begin
        if ((test_now[s] & ~(reached(set_now[s]) & ~sig_now[s])) != 4'd0) pending_ok = 1'b0;
        if ((child_now[s] & ~(reached(set_now[s]) & ~sig_now[s])) != 4'd0) pending_ok = 1'b0;
      end
    end
  end

  // a slot moves from its tests to its D set, its children and its L set, in that order
  reg order_ok;
  integer order_slot;
  always @(*) begin
    order_ok = 1'b1;
    for (order_slot = 0; order_slot < 4; order_slot = order_slot + 1) begin
      if (dtest_reg[order_slot] && ((child_reg[4*order_slot+:4] != 4'd0) || ltest_reg[order_slot])) order_ok = 1'b0;
      if (!group_reg && dtest_reg[order_slot] && (test_reg[4*order_slot+:4] != 4'd0)) order_ok = 1'b0;
      if (!group_reg && (child_reg[4*order_slot+:4] != 4'd0) && (test_reg[4*order_slot+:4] != 4'd0)) order_ok = 1'b0;
    end
  end

  // a refinement visit holds only refinement bits, a sorting visit none
  // and a group word holds root tests in the root phase and set tests in the group phase
  wire steps_ok = (step_reg ? (refine_reg == 16'd0) :
      ((test_reg == 16'd0) && (child_reg == 16'd0) && (dtest_reg == 4'd0) && (ltest_reg == 4'd0))) &&
      (!group_reg || (phase_reg != 3'd0) || ((child_reg == 16'd0) && (dtest_reg == 4'd0) && (ltest_reg == 4'd0))) &&
      (!group_reg || (phase_reg != 3'd1) || (test_reg == 16'd0)) && (!group_reg || (phase_reg <= 3'd1)) &&
      (group_reg || (members_reg == 4'd0)) && ((test_reg & child_reg) == 16'd0) && order_ok;

  wire now_ok = word_ok(word_now, group_reg, addr_reg, members_reg, cfg_levels);

  // a visit whose word kept the rules when it was read keeps them at every clock
  reg load_ok_reg;
  always @(posedge clk) begin
    if (load) load_ok_reg <= word_ok(load_word, load_group, load_addr, load_group ? load_members : 4'b0000, cfg_levels);
  end

  always @(*) begin
    if (rst_n && !abort) begin
      if (active_reg && load_ok_reg) begin
        assert (pending_ok && now_ok);
        assert (step_ok(word_now, word_next));
        assert (word_ok(word_next, group_reg, addr_reg, members_reg, cfg_levels));
        assert (!(child_en || members_en) || (set_now[slot] == SET_TYPE_B));
      end
      if (active_reg) begin
        assert (levels_reg == cfg_levels);
        assert (steps_ok);
        assert (step_reg || (word_next == word_now));
      end
      assert (!(child_en || members_en) || (fire && step_reg && (item == ITEM_SET_L) && bit0));
      if (CHECK_LOAD != 0 && load) begin
        assert (word_ok(load_word, load_group, load_addr, load_group ? load_members : 4'b0000, cfg_levels));
      end
    end
  end

  // depth markers for the bounded run
  always @(*) begin
    if (rst_n) begin
      cover (load && load_step);
      cover (write_en);
      cover (child_en || members_en);
    end
  end

endmodule
