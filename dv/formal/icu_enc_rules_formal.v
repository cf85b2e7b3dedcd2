`include "icu_defs.vh"

module icu_enc_rules_formal #(
    parameter MAX_COLUMNS = 64,
    parameter SAMPLE_BITS = 12,
    parameter ENTRY_BITS = $clog2(2 * MAX_COLUMNS),
    parameter POSITION_BITS = ENTRY_BITS - 2,
    parameter MAG_BITS = SAMPLE_BITS + 5,
    parameter COEF_BITS = MAG_BITS + 1,
    parameter QUAD_BITS = 4 * COEF_BITS
) (
    input wire                       clk,
    input wire [`ICU_PLANE_BITS-1:0] plane,
    input wire [                2:0] levels,
    input wire [       ENTRY_BITS:0] blocks,
    input wire                       sort,
    input wire [                2:0] phase,
    input wire [  POSITION_BITS-1:0] position,
    input wire                       word_valid,
    input wire                       grandchildren,
    input wire [               51:0] group_read_word,
    input wire [               23:0] state_read_word,
    input wire [               23:0] head_tests,
    input wire                       arrive_read,
    input wire                       arrive_last,
    input wire [                1:0] arrive_element,
    input wire [      QUAD_BITS-1:0] cr_quad,
    input wire [`ICU_PLANE_BITS-1:0] cr_dmax,
    input wire [`ICU_PLANE_BITS-1:0] cr_gmax
);

  localparam [2:0] PH_ROOT = 3'd0;
  localparam [2:0] PH_GROUP = 3'd1;
  localparam [2:0] PH_LEVEL1 = 3'd2;
  localparam [1:0] SET_IDLE = `ICU_SET_IDLE;
  localparam [1:0] SET_TYPE_A = `ICU_SET_TYPE_A;
  localparam [1:0] SET_TYPE_B = `ICU_SET_TYPE_B;
  localparam [1:0] SET_DONE = `ICU_SET_DONE;

  // any table words that keep the rules, as the lane reads them
  integer b;
  integer j;
  reg [1:0] band;
  reg [1:0] state;
  reg [3:0] sig;
  always @(*) begin
    assume (levels >= 3'd1 && levels <= 3'd4);
    assume (phase <= 3'd4);
    assume (phase < PH_LEVEL1 || phase <= levels);
    assume (!grandchildren || (levels >= 3'd3 && phase < levels));
    for (b = 1; b < 4; b = b + 1) begin
      band = group_read_word[16+2*(b-1)+:2];
      assume (band != SET_IDLE);
      assume (levels >= 3'd2 || band != SET_TYPE_B);
      for (j = 0; j < 4; j = j + 1) assume (band != SET_TYPE_A || !group_read_word[4*j+b]);
    end
    if (word_valid) begin
      for (j = 0; j < 4; j = j + 1) begin
        state = state_read_word[6*j+4+:2];
        sig = state_read_word[6*j+:4];
        assume (state == SET_TYPE_B || state == SET_DONE || sig == 4'd0);
        assume (state != SET_TYPE_B || grandchildren);
        if (phase == PH_LEVEL1 && j == 0) assume (state == SET_IDLE && sig == 4'd0);
        if (phase == PH_LEVEL1 && j != 0 && state != SET_IDLE)
          assume (group_read_word[16+2*(j-1)+:2] == SET_DONE);
      end
    end
  end

  wire [3:0] exists;
  wire [3:0] elements;
  wire [51:0] data;
  wire [11:0] bands;

  icu_enc_decode #(
      .ENTRY_BITS(ENTRY_BITS)
  ) u_decode (
      .plane(plane),
      .levels(levels),
      .blocks(blocks),
      .sort(sort),
      .phase(phase),
      .position(position),
      .word_valid(word_valid),
      .group_read_word(group_read_word),
      .state_read_word(state_read_word),
      .exists(exists),
      .elements(elements),
      .data(data),
      .bands(bands)
  );

  wire [51:0] visit_data;
  wire [23:0] visit_tests;
  wire visit_element;
  wire [17:0] visit_slots;
  wire [17:0] visit_bits;
  wire [17:0] visit_pairs;
  wire [17:0] visit_signs;
  wire visit_split;
  wire [3:0] visit_band_split;
  wire [2:0] visit_word_bits;
  wire [14:0] root_bitlen;

  icu_enc_visit #(
      .MAG_BITS(MAG_BITS)
  ) u_visit (
      .plane(plane),
      .head_sort(sort),
      .head_phase(phase),
      .head_data(data),
      .head_exists(exists),
      .head_bands(bands),
      .head_tests(head_tests),
      .head_grandchildren(grandchildren),
      .arrive_read(arrive_read),
      .arrive_last(arrive_last),
      .arrive_element(arrive_element),
      .cr_quad(cr_quad),
      .cr_dmax(cr_dmax),
      .cr_gmax(cr_gmax),
      .visit_data(visit_data),
      .visit_tests(visit_tests),
      .visit_element(visit_element),
      .visit_slots(visit_slots),
      .visit_bits(visit_bits),
      .visit_pairs(visit_pairs),
      .visit_signs(visit_signs),
      .visit_split(visit_split),
      .visit_band_split(visit_band_split),
      .visit_word_bits(visit_word_bits),
      .root_bitlen(root_bitlen)
  );

  // the rules on the decoded word and on the visit of every element
  wire [2:0] read_bands;
  wire [2:0] visit_bands;
  genvar g;
  generate
    for (g = 1; g < 4; g = g + 1) begin : g_reached
      assign read_bands[g-1]  = (data[16+2*(g-1)+:2] != SET_TYPE_A);
      assign visit_bands[g-1] = (visit_data[16+2*(g-1)+:2] != SET_TYPE_A);
    end
    for (g = 0; g < 4; g = g + 1) begin : g_entry
      wire root_word = (phase <= PH_GROUP);
      wire entry_visit = sort && (phase == PH_GROUP ? arrive_last : (arrive_read && arrive_element == g));

      icu_state_rules_prop u_rules (
          .clk(clk),
          .rst_n(1'b1),
          .levels(levels),
          .entry_valid(entry_visit),
          .entry_root(root_word),
          .entry_grandchildren(grandchildren),
          .entry_bands_reached(phase == PH_ROOT ? read_bands : visit_bands),
          .entry_old_set(root_word ? SET_IDLE : data[6*g+4+:2]),
          .entry_old_sig(root_word ? data[4*g+:4] : data[6*g+:4]),
          .entry_new_set(root_word ? SET_IDLE : visit_data[6*g+4+:2]),
          .entry_new_sig(root_word ? visit_data[4*g+:4] : visit_data[6*g+:4]),
          .entry_split(!root_word && entry_visit && visit_split),
          .group_valid((g == 0) && sort && phase == PH_GROUP),
          .group_old(group_read_word[21:16]),
          .group_new(data[21:16]),
          .load_valid(1'b1),
          .load_root(root_word || (phase == PH_LEVEL1 && g == 0)),
          .load_grandchildren(grandchildren),
          .load_bands_reached(root_word ? read_bands : 3'b000),
          .load_set(root_word ? SET_IDLE : data[6*g+4+:2]),
          .load_sig(root_word ? group_read_word[4*g+:4] : data[6*g+:4]),
          .activate_valid(1'b0),
          .activate_allowed(1'b0)
      );
    end
  endgenerate

endmodule
