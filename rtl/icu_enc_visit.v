`include "icu_defs.vh"

module icu_enc_visit #(
    parameter MAG_BITS = 21,
    parameter COEF_BITS = MAG_BITS + 1,
    parameter QUAD_BITS = 4 * COEF_BITS,
    parameter GROUP_WORD_BITS = 52,
    parameter SLOTS = 18
) (
    input  wire [`ICU_PLANE_BITS-1:0] plane,
    input  wire                       head_sort,
    input  wire [                2:0] head_phase,
    input  wire [GROUP_WORD_BITS-1:0] head_data,
    input  wire [                3:0] head_exists,
    input  wire [               11:0] head_bands,
    input  wire [               23:0] head_tests,
    input  wire                       head_grandchildren,
    input  wire                       arrive_read,
    input  wire                       arrive_last,
    input  wire [                1:0] arrive_element,
    input  wire [      QUAD_BITS-1:0] cr_quad,
    input  wire [`ICU_PLANE_BITS-1:0] cr_dmax,
    input  wire [`ICU_PLANE_BITS-1:0] cr_gmax,
    output reg  [GROUP_WORD_BITS-1:0] visit_data,
    output reg  [               23:0] visit_tests,
    output reg                        visit_element,
    output reg  [          SLOTS-1:0] visit_slots,
    output reg  [          SLOTS-1:0] visit_bits,
    output reg  [          SLOTS-1:0] visit_pairs,
    output reg  [          SLOTS-1:0] visit_signs,
    output reg                        visit_split,
    output reg  [                3:0] visit_band_split,
    output reg  [                2:0] visit_word_bits,
    output wire [               14:0] root_bitlen
);

  localparam [2:0] PH_ROOT = 3'd0;
  localparam [2:0] PH_GROUP = 3'd1;
  localparam [1:0] SET_IDLE = `ICU_SET_IDLE;
  localparam [1:0] SET_TYPE_A = `ICU_SET_TYPE_A;
  localparam [1:0] SET_TYPE_B = `ICU_SET_TYPE_B;
  localparam [1:0] SET_DONE = `ICU_SET_DONE;

  // group word fields
  localparam GW_STATE = 16;


  // coefficient tests of the arriving quad
  reg [3:0] coef_sig;
  reg [3:0] coef_refine;
  reg [3:0] coef_sign;
  reg [4:0] coef_bitlen[0:3];
  integer c;
  integer n;
  always @(*) begin
    for (c = 0; c < 4; c = c + 1) begin
      coef_sig[c] = ((cr_quad[c*COEF_BITS+:MAG_BITS] >> plane) != {MAG_BITS{1'b0}});
      coef_refine[c] = cr_quad[c*COEF_BITS+{27'd0, plane}];
      coef_sign[c] = cr_quad[c*COEF_BITS+COEF_BITS-1];
      coef_bitlen[c] = 5'd0;
      for (n = 0; n < MAG_BITS; n = n + 1) begin
        if (cr_quad[c*COEF_BITS+n]) coef_bitlen[c] = n[4:0] + 5'd1;
      end
    end
  end


  assign root_bitlen = {coef_bitlen[3], coef_bitlen[2], coef_bitlen[1]};

  // visit of the arriving element against the oldest record
  reg [3:0] old_sig;
  reg [3:0] tested;
  reg [1:0] old_state;
  reg is_type_a;
  reg set_test;
  reg [3:0] children;
  reg [1:0] after_a;
  reg level_test_valid;
  reg level_test;
  reg [1:0] state_new;
  reg [3:0] reached_before;
  reg [3:0] group_reached;
  integer b;
  integer j;
  always @(*) begin
    b = 0;
    j = 0;
    visit_data = head_data;
    visit_tests = head_tests;
    visit_element = 1'b0;
    visit_slots = {SLOTS{1'b0}};
    visit_bits = {SLOTS{1'b0}};
    visit_pairs = {SLOTS{1'b0}};
    visit_signs = {SLOTS{1'b0}};
    visit_split = 1'b0;
    visit_band_split = 4'd0;
    old_sig = 4'd0;
    tested = 4'd0;
    old_state = SET_IDLE;
    is_type_a = 1'b0;
    set_test = 1'b0;
    children = 4'd0;
    after_a = SET_IDLE;
    level_test_valid = 1'b0;
    level_test = 1'b0;
    state_new = SET_IDLE;
    reached_before = 4'd0;
    for (b = 1; b < 4; b = b + 1) group_reached[b] = (head_data[GW_STATE+2*(b-1)+:2] != SET_TYPE_A);
    group_reached[0] = 1'b1;

    if (head_phase == PH_ROOT) begin
      old_sig = head_data[4*arrive_element+:4];
      visit_element = arrive_read;
      if (!head_sort) begin
        visit_slots[3:0] = old_sig;
        visit_bits[3:0]  = coef_refine;
      end else begin
        tested = group_reached & ~old_sig;
        visit_slots[3:0] = tested;
        visit_bits[3:0] = coef_sig;
        visit_pairs[3:0] = tested & coef_sig;
        visit_signs[3:0] = coef_sign;
        visit_data[4*arrive_element+:4] = old_sig | (tested & coef_sig);
      end
    end else if (head_phase == PH_GROUP) begin
      if (arrive_read) visit_tests[6*arrive_element+:6] = {coef_sign[3:1], coef_sig[3:1]};
      visit_element = arrive_last;
      for (b = 1; b < 4; b = b + 1) begin
        visit_slots[6*(b-1)] = head_bands[4*(b-1)];
        visit_bits[6*(b-1)]  = head_bands[4*(b-1)+1];
        for (j = 0; j < 4; j = j + 1) begin
          visit_slots[6*(b-1)+1+j] = head_bands[4*(b-1)] && head_bands[4*(b-1)+1] && head_exists[j];
          visit_bits[6*(b-1)+1+j] = visit_tests[6*j+b-1];
          visit_pairs[6*(b-1)+1+j] = visit_slots[6*(b-1)+1+j] && visit_tests[6*j+b-1];
          visit_signs[6*(b-1)+1+j] = visit_tests[6*j+3+b-1];
          if (visit_pairs[6*(b-1)+1+j]) visit_data[4*j+b] = 1'b1;
        end
        visit_slots[6*(b-1)+5] = head_bands[4*(b-1)+2];
        visit_bits[6*(b-1)+5] = head_bands[4*(b-1)+3];
        visit_band_split[b] = head_bands[4*(b-1)+2] && head_bands[4*(b-1)+3];
      end
    end else begin
      old_state = head_data[6*arrive_element+4+:2];
      old_sig = head_data[6*arrive_element+:4];
      visit_element = arrive_read;
      if (!head_sort) begin
        visit_slots[3:0] = old_sig;
        visit_bits[3:0]  = coef_refine;
      end else begin
        reached_before = {4{(old_state == SET_TYPE_B) || (old_state == SET_DONE)}};
        tested = reached_before & ~old_sig;
        is_type_a = (old_state == SET_TYPE_A);
        set_test = (cr_dmax > plane);
        children = (is_type_a && set_test) ? 4'b1111 : 4'b0000;
        after_a = !is_type_a ? old_state : (!set_test ? SET_TYPE_A :
            (head_grandchildren ? SET_TYPE_B : SET_DONE));
        level_test_valid = (after_a == SET_TYPE_B);
        level_test = (cr_gmax > plane);
        visit_split = level_test_valid && level_test;
        state_new = visit_split ? SET_DONE : after_a;
        visit_slots[9:0] = {level_test_valid, children, is_type_a, tested};
        visit_bits[9:0] = {level_test, coef_sig, set_test, coef_sig};
        visit_pairs[9:0] = {1'b0, children & coef_sig, 1'b0, tested & coef_sig};
        visit_signs[9:0] = {1'b0, coef_sign, 1'b0, coef_sign};
        visit_data[6*arrive_element+:6] = {state_new, old_sig | ((tested | children) & coef_sig)};
      end
    end
  end

  // search bits of the word as it will be written
  reg [3:0] word_reached;
  reg [1:0] word_state;
  integer e;
  integer q;
  always @(*) begin
    e = 0;
    q = 0;
    visit_word_bits = 3'd0;
    word_reached = 4'd0;
    word_state = SET_IDLE;
    if (head_phase <= PH_GROUP) begin
      for (e = 1; e < 4; e = e + 1) begin
        word_reached[e] = (visit_data[GW_STATE+2*(e-1)+:2] != SET_TYPE_A);
        if (visit_data[GW_STATE+2*(e-1)+:2] != SET_DONE) visit_word_bits[2] = 1'b1;
      end
      word_reached[0] = 1'b1;
      for (e = 0; e < 4; e = e + 1) begin
        if (head_exists[e] && visit_data[4*e+:4] != 4'd0) visit_word_bits[0] = 1'b1;
        if (head_exists[e] && ((word_reached & ~visit_data[4*e+:4]) != 4'd0))
          visit_word_bits[1] = 1'b1;
      end
    end else begin
      visit_word_bits[2] = 1'b1;
      for (q = 0; q < 4; q = q + 1) begin
        word_state   = visit_data[6*q+4+:2];
        word_reached = {4{(word_state == SET_TYPE_B) || (word_state == SET_DONE)}};
        if (visit_data[6*q+:4] != 4'd0) visit_word_bits[0] = 1'b1;
        if (word_state == SET_TYPE_A || word_state == SET_TYPE_B || ((word_reached & ~visit_data[6*q+:4]) != 4'd0))
          visit_word_bits[1] = 1'b1;
      end
    end
  end


endmodule
