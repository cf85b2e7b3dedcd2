`include "icu_defs.vh"

module icu_dec_decide #(
    parameter WORD_BITS = 10,
    parameter ADDR_BITS = WORD_BITS + 2,
    parameter BLOCK_BITS = 13,
    parameter LENGTH_BITS = 16
) (
    input wire clk,
    input wire rst_n,
    input wire abort,

    input wire [           2:0] cfg_levels,
    input wire [ WORD_BITS-1:0] state_base,
    input wire [BLOCK_BITS-1:0] block_base,

    input wire                  load,
    input wire                  load_group,
    input wire                  load_step,
    input wire [           2:0] load_phase,
    input wire [ WORD_BITS-1:0] load_addr,
    input wire [BLOCK_BITS-1:0] load_block,
    input wire [          23:0] load_word,
    input wire [           3:0] load_members,

    input  wire                   bit0,
    input  wire                   bit1,
    input  wire                   reader_ready,
    input  wire [LENGTH_BITS-1:0] bits_left,
    output wire [            1:0] consume,

    output wire                  active,
    output wire                  visit_done,
    output wire                  stop,
    output wire                  fire,
    output wire                  cur_group,
    output wire                  cur_step,
    output wire [           2:0] cur_phase,
    output wire [ WORD_BITS-1:0] cur_addr,
    output wire [BLOCK_BITS-1:0] cur_block,

    output wire [23:0] final_word,
    output wire        write_en,
    output wire        final_refine,
    output wire        final_sort,
    output wire        final_root,
    output wire        final_band,

    output wire                 child_en,
    output wire [WORD_BITS-1:0] child_addr,
    output wire                 open_valid,
    output wire [WORD_BITS-1:0] open_addr,
    output wire                 members_en,
    output wire [WORD_BITS-1:0] members_addr,
    output wire [          3:0] members_mask,

    output wire                 y_valid,
    output wire [ADDR_BITS-1:0] y_addr,
    output wire [          1:0] y_node,
    output wire                 y_sig,
    output wire                 y_bit
);

  localparam [2:0] PHASE_ROOT = 3'd0;
  localparam [2:0] PHASE_GROUP = 3'd1;

  localparam [2:0] ITEM_NONE = 3'd0;
  localparam [2:0] ITEM_REFINE = 3'd1;
  localparam [2:0] ITEM_TEST = 3'd2;
  localparam [2:0] ITEM_SET_D = 3'd3;
  localparam [2:0] ITEM_CHILD = 3'd4;
  localparam [2:0] ITEM_SET_L = 3'd5;

  reg active_reg;
  reg group_reg;
  reg step_reg;
  reg [2:0] phase_reg;
  reg [WORD_BITS-1:0] addr_reg;
  reg [BLOCK_BITS-1:0] block_reg;
  reg [3:0] members_reg;
  reg dirty_reg;

  // per slot: an entry of a table word, or a member block and a band of a group word
  reg [1:0] set_reg[0:3];
  reg [3:0] sig_reg[0:3];
  reg [3:0] refine_reg[0:3];
  reg [3:0] test_reg[0:3];
  reg [3:0] dtest_reg;
  reg [3:0] child_reg[0:3];
  reg [3:0] ltest_reg;

  function [3:0] reached;
    input [1:0] set;
    begin
      reached = ((set == `ICU_SET_TYPE_B) || (set == `ICU_SET_DONE)) ? 4'b1111 : 4'b0000;
    end
  endfunction

  // a mask of one bit left is the top bit
  /* verilator lint_off UNUSEDSIGNAL */
  function [1:0] lowest;
    input [3:0] mask;
    begin
      lowest = mask[0] ? 2'd0 : mask[1] ? 2'd1 : mask[2] ? 2'd2 : 2'd3;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // word offset inside its block and the sets with grandchildren
  wire [3:0] word_offset = (cfg_levels == 3'd4) ? addr_reg[3:0] : (cfg_levels == 3'd3) ? {2'b00, addr_reg[1:0]} : 4'd0;
  wire state_grandchildren = ((cfg_levels == 3'd4) && (word_offset[3:2] == 2'b00)) ||
      ((cfg_levels == 3'd3) && (word_offset == 4'd0));
  wire grandchildren = group_reg ? (cfg_levels >= 3'd2) : state_grandchildren;
  wire [3:0] child_tests = group_reg ? members_reg : 4'b1111;

  // next item: first slot with work, then refinement, tests, D set, children, L set
  reg [3:0] slot_pending;
  integer s;
  always @(*) begin
    for (s = 0; s < 4; s = s + 1) begin
      slot_pending[s] = (refine_reg[s] != 4'd0) || (test_reg[s] != 4'd0) || dtest_reg[s] ||
          (child_reg[s] != 4'd0) || ltest_reg[s];
    end
  end
  wire [1:0] slot = lowest(slot_pending);

  reg [2:0] item;
  reg [1:0] node;
  always @(*) begin
    item = ITEM_NONE;
    node = 2'd0;
    if (active_reg && (slot_pending != 4'd0)) begin
      if (refine_reg[slot] != 4'd0) begin
        item = ITEM_REFINE;
        node = lowest(refine_reg[slot]);
      end else if (test_reg[slot] != 4'd0) begin
        item = ITEM_TEST;
        node = lowest(test_reg[slot]);
      end else if (dtest_reg[slot]) begin
        item = ITEM_SET_D;
      end else if (child_reg[slot] != 4'd0) begin
        item = ITEM_CHILD;
        node = lowest(child_reg[slot]);
      end else begin
        item = ITEM_SET_L;
      end
    end
  end

  // a significance bit needs its sign in the part too, or the decision is dropped
  wire significance = (item == ITEM_TEST) || (item == ITEM_CHILD);
  wire has_item = (item != ITEM_NONE);
  assign stop = has_item && reader_ready &&
      ((bits_left == {LENGTH_BITS{1'b0}}) || (significance && bit0 && (bits_left == 1)));
  assign fire = has_item && reader_ready && !stop;
  assign consume = !fire ? 2'd0 : (significance && bit0) ? 2'd2 : 2'd1;

  // group children are the member blocks, tested at the band's node
  wire band_child = group_reg && (item == ITEM_CHILD);
  wire [1:0] hit_slot = band_child ? node : slot;
  wire [1:0] hit_node = band_child ? slot : node;

  reg [1:0] set_next[0:3];
  reg [3:0] sig_next[0:3];
  reg [3:0] refine_next[0:3];
  reg [3:0] test_next[0:3];
  reg [3:0] dtest_next;
  reg [3:0] child_next[0:3];
  reg [3:0] ltest_next;
  always @(*) begin
    for (s = 0; s < 4; s = s + 1) begin
      set_next[s] = set_reg[s];
      sig_next[s] = sig_reg[s];
      refine_next[s] = refine_reg[s];
      test_next[s] = test_reg[s];
      child_next[s] = child_reg[s];
    end
    dtest_next = dtest_reg;
    ltest_next = ltest_reg;
    if (fire) begin
      case (item)
        ITEM_REFINE: refine_next[slot][node] = 1'b0;
        ITEM_TEST: test_next[slot][node] = 1'b0;
        ITEM_SET_D: begin
          dtest_next[slot] = 1'b0;
          if (bit0) begin
            child_next[slot] = child_tests;
            set_next[slot] = grandchildren ? `ICU_SET_TYPE_B : `ICU_SET_DONE;
            ltest_next[slot] = grandchildren;
          end
        end
        ITEM_CHILD: child_next[slot][node] = 1'b0;
        ITEM_SET_L: begin
          ltest_next[slot] = 1'b0;
          if (bit0) set_next[slot] = `ICU_SET_DONE;
        end
        default: begin
        end
      endcase
      if (significance && bit0) sig_next[hit_slot][hit_node] = 1'b1;
    end
  end

  reg [3:0] left_next;
  always @(*) begin
    for (s = 0; s < 4; s = s + 1) begin
      left_next[s] = (refine_next[s] != 4'd0) || (test_next[s] != 4'd0) || dtest_next[s] ||
          (child_next[s] != 4'd0) || ltest_next[s];
    end
  end

  wire changes = fire && (item != ITEM_REFINE) && bit0;
  assign visit_done = active_reg && (!has_item || stop || (fire && (left_next == 4'd0)));
  assign write_en = visit_done && (dirty_reg || changes);

  // word after this clock, and its work in the next pass
  reg [23:0] word_next;
  reg sort_work;
  reg root_work;
  reg refine_work;
  wire [3:0] root_reached = {set_next[3] != `ICU_SET_TYPE_A, set_next[2] != `ICU_SET_TYPE_A,
      set_next[1] != `ICU_SET_TYPE_A, 1'b1};
  always @(*) begin
    sort_work = 1'b0;
    root_work = 1'b0;
    refine_work = 1'b0;
    for (s = 0; s < 4; s = s + 1) begin
      word_next[6*s+:6] = {set_next[s], sig_next[s]};
      if ((set_next[s] == `ICU_SET_TYPE_A) || (set_next[s] == `ICU_SET_TYPE_B) ||
          ((reached(set_next[s]) & ~sig_next[s]) != 4'd0)) begin
        sort_work = 1'b1;
      end
      if (members_reg[s] && ((root_reached & ~sig_next[s]) != 4'd0)) root_work = 1'b1;
      if (sig_next[s] != 4'd0) refine_work = 1'b1;
    end
  end

  assign final_word = word_next;
  assign final_refine = refine_work;
  assign final_sort = sort_work;
  assign final_root = root_work;
  assign final_band = (set_next[1] != `ICU_SET_DONE) || (set_next[2] != `ICU_SET_DONE) ||
      (set_next[3] != `ICU_SET_DONE);

  // splits activate the child word, or entry beta of each member block
  wire split = fire && (item == ITEM_SET_L) && bit0;
  wire [WORD_BITS-1:0] children_base = addr_reg + {{(WORD_BITS - 5) {1'b0}}, word_offset, 1'b0} +
      {{(WORD_BITS - 4) {1'b0}}, word_offset};
  assign child_en = split && !group_reg;
  assign child_addr = children_base + {{(WORD_BITS - 2) {1'b0}}, slot};

  // first word that a set still undecided in this visit can activate
  reg [3:0] slot_open;
  always @(*) begin
    for (s = 0; s < 4; s = s + 1) slot_open[s] = ltest_reg[s] || (dtest_reg[s] && grandchildren);
  end
  assign open_valid = active_reg && step_reg && (slot_open != 4'd0);
  assign open_addr = group_reg ? members_addr : (children_base + {{(WORD_BITS - 2) {1'b0}}, lowest(slot_open)});
  wire [3:0] block_shift = (cfg_levels == 3'd4) ? 4'd4 : (cfg_levels == 3'd3) ? 4'd2 : 4'd0;
  assign members_en = split && group_reg;
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  assign members_addr = state_base + (block_reg << block_shift);
  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */
  assign members_mask = members_reg;

  // reconstruction update of the coefficient decided
  wire [BLOCK_BITS-1:0] member_block = block_base + block_reg + {{(BLOCK_BITS - 2) {1'b0}}, hit_slot};
  wire [3:0] quad_shift = {cfg_levels - 3'd1, 1'b0};
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  wire [ADDR_BITS-1:0] member_quad = member_block << quad_shift;
  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */
  assign y_valid = fire && ((item == ITEM_REFINE) || (significance && bit0));
  assign y_addr = group_reg ? member_quad : {addr_reg, slot};
  assign y_node = hit_node;
  assign y_sig = significance;
  assign y_bit = significance ? bit1 : bit0;

  assign active = active_reg;
  assign cur_group = group_reg;
  assign cur_step = step_reg;
  assign cur_phase = phase_reg;
  assign cur_addr = addr_reg;
  assign cur_block = block_reg;

  // work of a word as it is loaded
  wire [1:0] load_set[0:3];
  wire [3:0] load_sig[0:3];
  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < 4; slot_index = slot_index + 1) begin : g_load
      assign load_set[slot_index] = load_word[6*slot_index+4+:2];
      assign load_sig[slot_index] = load_word[6*slot_index+:4];
    end
  endgenerate
  wire [3:0] load_root_reached = {load_set[3] != `ICU_SET_TYPE_A, load_set[2] != `ICU_SET_TYPE_A,
      load_set[1] != `ICU_SET_TYPE_A, 1'b1};

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      active_reg <= 1'b0;
    end else if (load) begin
      active_reg <= 1'b1;
    end else if (visit_done) begin
      active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      group_reg <= load_group;
      step_reg <= load_step;
      phase_reg <= load_phase;
      addr_reg <= load_addr;
      block_reg <= load_block;
      members_reg <= load_group ? load_members : 4'b0000;
      dirty_reg <= 1'b0;
      for (s = 0; s < 4; s = s + 1) begin
        set_reg[s] <= load_set[s];
        sig_reg[s] <= load_sig[s];
        refine_reg[s] <= 4'd0;
        test_reg[s] <= 4'd0;
        child_reg[s] <= 4'd0;
        dtest_reg[s] <= 1'b0;
        ltest_reg[s] <= 1'b0;
        if (!load_step) begin
          refine_reg[s] <= (load_group && !load_members[s]) ? 4'd0 : load_sig[s];
        end else if (load_group && (load_phase == PHASE_ROOT)) begin
          test_reg[s] <= load_members[s] ? (load_root_reached & ~load_sig[s]) : 4'd0;
        end else if (load_group && (load_phase == PHASE_GROUP)) begin
          dtest_reg[s] <= (s != 0) && (load_set[s] == `ICU_SET_TYPE_A);
          ltest_reg[s] <= (s != 0) && (load_set[s] == `ICU_SET_TYPE_B);
        end else if (!load_group) begin
          test_reg[s]  <= reached(load_set[s]) & ~load_sig[s];
          dtest_reg[s] <= (load_set[s] == `ICU_SET_TYPE_A);
          ltest_reg[s] <= (load_set[s] == `ICU_SET_TYPE_B);
        end
      end
    end else if (active_reg) begin
      dirty_reg <= dirty_reg || changes;
      for (s = 0; s < 4; s = s + 1) begin
        set_reg[s] <= set_next[s];
        sig_reg[s] <= sig_next[s];
        refine_reg[s] <= refine_next[s];
        test_reg[s] <= test_next[s];
        child_reg[s] <= child_next[s];
      end
      dtest_reg <= dtest_next;
      ltest_reg <= ltest_next;
    end
  end

endmodule
