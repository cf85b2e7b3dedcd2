`include "icu_defs.vh"

module icu_enc_lane_prop #(
    parameter GROUP_WORD_BITS = 52,
    parameter STATE_WORD_BITS = 24
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       start,
    input wire                       flush,
    input wire                       stop,
    input wire [                2:0] levels_reg,
    input wire                       arrive_run,
    input wire                       arrive_read,
    input wire                       arrive_last,
    input wire [                1:0] arrive_element,
    input wire                       head_sort,
    input wire [                2:0] head_phase,
    input wire                       head_grandchildren,
    input wire [GROUP_WORD_BITS-1:0] head_data,
    input wire [GROUP_WORD_BITS-1:0] visit_data,
    input wire                       visit_split,
    input wire                       visit_element,
    input wire [                3:0] visit_band_split,
    input wire                       s2_valid_reg,
    input wire                       s2_marker_reg,
    input wire                       s2_sort_reg,
    input wire [                2:0] s2_phase_reg,
    input wire                       s2_grandchildren_reg,
    input wire [                3:0] s2_exists,
    input wire [GROUP_WORD_BITS-1:0] s2_data,
    input wire [GROUP_WORD_BITS-1:0] group_read_word,
    input wire                       set_valid,
    input wire                       wb_group_write_reg
);

  localparam [2:0] PH_ROOT = 3'd0;
  localparam [2:0] PH_GROUP = 3'd1;
  localparam [2:0] PH_LEVEL1 = 3'd2;
  localparam [1:0] SET_IDLE = `ICU_SET_IDLE;
  localparam [1:0] SET_TYPE_A = `ICU_SET_TYPE_A;

  wire running = rst_n && !flush && !stop && !start;
  wire split_seen = arrive_run && head_sort &&
      (visit_split || (head_phase == PH_GROUP && visit_element && visit_band_split != 4'd0));

  // depth marker for the bounded run: the first prescan write
  always @(*) begin
    if (running) cover (wb_group_write_reg);
  end

  wire [2:0] head_bands;
  wire [2:0] visit_bands;
  wire [2:0] read_bands;
  genvar b;
  generate
    for (b = 1; b < 4; b = b + 1) begin : g_reached
      assign head_bands[b-1]  = (head_data[16+2*(b-1)+:2] != SET_TYPE_A);
      assign visit_bands[b-1] = (visit_data[16+2*(b-1)+:2] != SET_TYPE_A);
      assign read_bands[b-1]  = (group_read_word[16+2*(b-1)+:2] != SET_TYPE_A);
    end
  endgenerate

  genvar j;
  generate
    for (j = 0; j < 4; j = j + 1) begin : g_entry
      wire root_visit = arrive_run && head_sort && head_phase == PH_ROOT && arrive_read && arrive_element == j;
      wire group_visit = arrive_run && head_sort && head_phase == PH_GROUP && arrive_last;
      wire level_visit = arrive_run && head_sort && head_phase >= PH_LEVEL1 && arrive_read && arrive_element == j;
      wire root_load = s2_valid_reg && !s2_marker_reg && s2_phase_reg <= PH_GROUP && s2_exists[j];
      wire level_load = s2_valid_reg && !s2_marker_reg && s2_phase_reg >= PH_LEVEL1;

      icu_state_rules_prop u_rules (
          .clk(clk),
          .rst_n(running),
          .levels(levels_reg),
          .entry_valid(root_visit || group_visit || level_visit),
          .entry_root(head_phase <= PH_GROUP),
          .entry_grandchildren(head_grandchildren),
          .entry_bands_reached(head_phase == PH_ROOT ? head_bands : visit_bands),
          .entry_old_set(head_phase <= PH_GROUP ? SET_IDLE : head_data[6*j+4+:2]),
          .entry_old_sig(head_phase <= PH_GROUP ? head_data[4*j+:4] : head_data[6*j+:4]),
          .entry_new_set(head_phase <= PH_GROUP ? SET_IDLE : visit_data[6*j+4+:2]),
          .entry_new_sig(head_phase <= PH_GROUP ? visit_data[4*j+:4] : visit_data[6*j+:4]),
          .entry_split(level_visit && visit_split),
          .group_valid((j == 0) && s2_valid_reg && s2_sort_reg && s2_phase_reg == PH_GROUP),
          .group_old(group_read_word[21:16]),
          .group_new(s2_data[21:16]),
          .load_valid(root_load || level_load),
          .load_root(root_load || (s2_phase_reg == PH_LEVEL1 && j == 0)),
          .load_grandchildren(s2_grandchildren_reg),
          .load_bands_reached(root_load ? read_bands : 3'b000),
          .load_set(root_load ? SET_IDLE : s2_data[6*j+4+:2]),
          .load_sig(root_load ? group_read_word[4*j+:4] : s2_data[6*j+:4]),
          .activate_valid((j == 0) && set_valid),
          .activate_allowed(split_seen)
      );
    end
  endgenerate

endmodule
