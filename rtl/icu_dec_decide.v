`include "icu_defs.vh"

module icu_dec_decide #(
    parameter WORD_BITS   = 10,
    parameter ADDR_BITS   = WORD_BITS + 2,
    parameter BLOCK_BITS  = 13,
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
  reg [2:0] levels_reg;

  // per slot: an entry of a table word, or a member block and a band of a group word
  reg [7:0] set_reg;
  reg [15:0] sig_reg;
  reg [15:0] refine_reg;
  reg [15:0] test_reg;
  reg [3:0] dtest_reg;
  reg [15:0] child_reg;
  reg [3:0] ltest_reg;

  // word offset inside its block and the sets with grandchildren
  wire [3:0] word_offset = (levels_reg == 3'd4) ? addr_reg[3:0] : (levels_reg == 3'd3) ? {2'b00, addr_reg[1:0]} : 4'd0;
  wire state_grandchildren = ((levels_reg == 3'd4) && (word_offset[3:2] == 2'b00)) ||
      ((levels_reg == 3'd3) && (word_offset == 4'd0));
  wire grandchildren = group_reg ? (levels_reg >= 3'd2) : state_grandchildren;
  wire [3:0] child_tests = group_reg ? members_reg : 4'b1111;

  `include "icu_two_of.vh"

  // next item: first slot with work, then refinement, tests, D set, children, L set
  wire [3:0] slot_pending;
  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < 4; slot_index = slot_index + 1) begin : g_pending
      assign slot_pending[slot_index] = (refine_reg[4*slot_index+:4] != 4'd0) ||
          (test_reg[4*slot_index+:4] != 4'd0) || dtest_reg[slot_index] || (child_reg[4*slot_index+:4] != 4'd0) ||
          ltest_reg[slot_index];
    end
  endgenerate

  wire [1:0] slot = slot_pending[0] ? 2'd0 : slot_pending[1] ? 2'd1 : slot_pending[2] ? 2'd2 : 2'd3;

  // item and node of every slot, so that the first slot with work only picks one
  wire [11:0] slot_items;
  wire [7:0] slot_nodes;
  generate
    for (slot_index = 0; slot_index < 4; slot_index = slot_index + 1) begin : g_item
      wire [3:0] refine_slot = refine_reg[4*slot_index+:4];
      wire [3:0] test_slot = test_reg[4*slot_index+:4];
      wire [3:0] child_slot = child_reg[4*slot_index+:4];
      wire [1:0] refine_node = refine_slot[0] ? 2'd0 : refine_slot[1] ? 2'd1 : refine_slot[2] ? 2'd2 : 2'd3;
      wire [1:0] test_node = test_slot[0] ? 2'd0 : test_slot[1] ? 2'd1 : test_slot[2] ? 2'd2 : 2'd3;
      wire [1:0] child_node = child_slot[0] ? 2'd0 : child_slot[1] ? 2'd1 : child_slot[2] ? 2'd2 : 2'd3;
      assign slot_items[3*slot_index+:3] = (refine_slot != 4'd0) ? ITEM_REFINE : (test_slot != 4'd0) ? ITEM_TEST :
          dtest_reg[slot_index] ? ITEM_SET_D : (child_slot != 4'd0) ? ITEM_CHILD : ITEM_SET_L;
      assign slot_nodes[2*slot_index+:2] = (refine_slot != 4'd0) ? refine_node : (test_slot != 4'd0) ? test_node :
          dtest_reg[slot_index] ? 2'd0 : (child_slot != 4'd0) ? child_node : 2'd0;
    end
  endgenerate

  wire any_pending = active_reg && (slot_pending != 4'd0);
  wire [2:0] item = any_pending ? slot_items[3*slot+:3] : ITEM_NONE;
  wire [1:0] node = any_pending ? slot_nodes[2*slot+:2] : 2'd0;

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

  reg [7:0] set_next;
  reg [15:0] sig_next;
  reg [15:0] refine_next;
  reg [15:0] test_next;
  reg [3:0] dtest_next;
  reg [15:0] child_next;
  reg [3:0] ltest_next;
  always @(*) begin
    set_next = set_reg;
    sig_next = sig_reg;
    refine_next = refine_reg;
    test_next = test_reg;
    child_next = child_reg;
    dtest_next = dtest_reg;
    ltest_next = ltest_reg;
    if (fire) begin
      case (item)
        ITEM_REFINE: refine_next[{slot, node}] = 1'b0;
        ITEM_TEST:   test_next[{slot, node}] = 1'b0;
        ITEM_SET_D: begin
          dtest_next[slot] = 1'b0;
          if (bit0) begin
            child_next[4*slot+:4] = child_tests;
            set_next[2*slot+:2] = grandchildren ? `ICU_SET_TYPE_B : `ICU_SET_DONE;
            ltest_next[slot] = grandchildren;
          end
        end
        ITEM_CHILD:  child_next[{slot, node}] = 1'b0;
        ITEM_SET_L: begin
          ltest_next[slot] = 1'b0;
          if (bit0) set_next[2*slot+:2] = `ICU_SET_DONE;
        end
        default: begin
        end
      endcase
      if (significance && bit0) sig_next[{hit_slot, hit_node}] = 1'b1;
    end
  end

  // Work left after a decision, found from the registers: the item decided is one pending bit, and a D set
  // found significant adds its children and its L set.
  wire [55:0] pending_bits = {refine_reg, test_reg, dtest_reg, child_reg, ltest_reg};
  wire work_after = two_of_64({8'd0, pending_bits}) ||
      ((item == ITEM_SET_D) && bit0 && ((child_tests != 4'd0) || grandchildren));
  wire changes = fire && (item != ITEM_REFINE) && bit0;
  assign visit_done = active_reg && (!has_item || stop || (fire && !work_after));
  assign write_en   = visit_done && (dirty_reg || changes);

  // word after this clock, and its work in the next pass
  wire [23:0] word_next;
  wire [3:0] slot_sort;
  wire [3:0] slot_root;
  wire [3:0] root_reached = {
    set_next[7:6] != `ICU_SET_TYPE_A, set_next[5:4] != `ICU_SET_TYPE_A, set_next[3:2] != `ICU_SET_TYPE_A, 1'b1
  };
  generate
    for (slot_index = 0; slot_index < 4; slot_index = slot_index + 1) begin : g_word
      wire [1:0] set = set_next[2*slot_index+:2];
      wire [3:0] sig = sig_next[4*slot_index+:4];
      wire split_set = (set == `ICU_SET_TYPE_B) || (set == `ICU_SET_DONE);
      assign word_next[6*slot_index+:6] = {set, sig};
      assign slot_sort[slot_index] = (set == `ICU_SET_TYPE_A) || (set == `ICU_SET_TYPE_B) ||
          (split_set && (sig != 4'b1111));
      assign slot_root[slot_index] = members_reg[slot_index] && ((root_reached & ~sig) != 4'd0);
    end
  endgenerate

  assign final_word = word_next;
  assign final_refine = (sig_next != 16'd0);
  assign final_sort = (slot_sort != 4'd0);
  assign final_root = (slot_root != 4'd0);
  assign final_band = (set_next[3:2] != `ICU_SET_DONE) || (set_next[5:4] != `ICU_SET_DONE) ||
      (set_next[7:6] != `ICU_SET_DONE);

  // splits activate the child word, or entry beta of each member block
  wire split = fire && (item == ITEM_SET_L) && bit0;
  wire [WORD_BITS-1:0] children_base = addr_reg + {{(WORD_BITS - 5) {1'b0}}, word_offset, 1'b0} +
      {{(WORD_BITS - 4) {1'b0}}, word_offset};
  assign child_en   = split && !group_reg;
  localparam [WORD_BITS-1:0] CHILD1 = 1;
  localparam [WORD_BITS-1:0] CHILD2 = 2;
  localparam [WORD_BITS-1:0] CHILD3 = 3;

  // the four child addresses are summed ahead of the slot that picks one
  wire [4*WORD_BITS-1:0] child_choices = {
    children_base + CHILD3, children_base + CHILD2, children_base + CHILD1, children_base
  };
  assign child_addr = child_choices[slot*WORD_BITS+:WORD_BITS];

  // first word that a set still undecided in this visit can activate
  wire [3:0] slot_open = ltest_reg | (grandchildren ? dtest_reg : 4'd0);
  assign open_valid = active_reg && step_reg && (slot_open != 4'd0);
  wire [1:0] open_slot_first = slot_open[0] ? 2'd0 : slot_open[1] ? 2'd1 : slot_open[2] ? 2'd2 : 2'd3;
  assign open_addr = group_reg ? members_addr : child_choices[open_slot_first*WORD_BITS+:WORD_BITS];
  wire [3:0] block_shift = (levels_reg == 3'd4) ? 4'd4 : (levels_reg == 3'd3) ? 4'd2 : 4'd0;
  assign members_en   = split && group_reg;
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  assign members_addr = state_base + (block_reg << block_shift);
  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */
  assign members_mask = members_reg;

  // reconstruction update of the coefficient decided
  wire [BLOCK_BITS-1:0] member_block = block_base + block_reg + {{(BLOCK_BITS - 2) {1'b0}}, hit_slot};
  wire [3:0] quad_shift = {levels_reg - 3'd1, 1'b0};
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
  wire [3:0] load_root_reached = {
    load_word[23:22] != `ICU_SET_TYPE_A, load_word[17:16] != `ICU_SET_TYPE_A, load_word[11:10] != `ICU_SET_TYPE_A, 1'b1
  };
  wire [7:0] load_set;
  wire [15:0] load_sig;
  wire [15:0] load_refine;
  wire [15:0] load_test;
  wire [3:0] load_dtest;
  wire [3:0] load_ltest;
  generate
    for (slot_index = 0; slot_index < 4; slot_index = slot_index + 1) begin : g_load
      wire [1:0] set = load_word[6*slot_index+4+:2];
      wire [3:0] sig = load_word[6*slot_index+:4];
      wire [3:0] reached = ((set == `ICU_SET_TYPE_B) || (set == `ICU_SET_DONE)) ? 4'b1111 : 4'b0000;
      wire member = load_members[slot_index];
      wire band = (slot_index != 0);
      assign load_set[2*slot_index+:2] = set;
      assign load_sig[4*slot_index+:4] = sig;
      assign load_refine[4*slot_index+:4] = (load_step || (load_group && !member)) ? 4'd0 : sig;
      assign load_test[4*slot_index+:4] = !load_step ? 4'd0 :
          load_group ? ((load_phase == PHASE_ROOT) && member ? (load_root_reached & ~sig) : 4'd0) : (reached & ~sig);
      assign load_dtest[slot_index] = load_step && (!load_group || ((load_phase == PHASE_GROUP) && band)) &&
          (set == `ICU_SET_TYPE_A);
      assign load_ltest[slot_index] = load_step && (!load_group || ((load_phase == PHASE_GROUP) && band)) &&
          (set == `ICU_SET_TYPE_B);
    end
  endgenerate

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
      levels_reg <= cfg_levels;
      group_reg <= load_group;
      step_reg <= load_step;
      phase_reg <= load_phase;
      addr_reg <= load_addr;
      block_reg <= load_block;
      members_reg <= load_group ? load_members : 4'b0000;
      dirty_reg <= 1'b0;
      set_reg <= load_set;
      sig_reg <= load_sig;
      refine_reg <= load_refine;
      test_reg <= load_test;
      dtest_reg <= load_dtest;
      child_reg <= 16'd0;
      ltest_reg <= load_ltest;
    end else if (active_reg) begin
      dirty_reg <= dirty_reg || changes;
      set_reg <= set_next;
      sig_reg <= sig_next;
      refine_reg <= refine_next;
      test_reg <= test_next;
      dtest_reg <= dtest_next;
      child_reg <= child_next;
      ltest_reg <= ltest_next;
    end
  end

endmodule
