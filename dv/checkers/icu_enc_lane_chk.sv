module icu_enc_lane_chk #(
    parameter QUEUE_COUNT_BITS = 4,
    parameter QUEUE_DEPTH = 8,
    parameter RECORDS = 8,
    parameter RECORD_BITS = 3,
    parameter TABLE_BITS = 10,
    parameter GROUP_WORD_BITS = 52,
    parameter STATE_WORD_BITS = 24,
    parameter SLOT_BITS = 1,
    parameter POSITION_BITS = 10
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         start,
    input wire                         flush,
    input wire                         stop,
    input wire [2:0]                   levels_reg,
    input wire [QUEUE_COUNT_BITS-1:0]  credit_count_reg,
    input wire [RECORD_BITS:0]         rec_count_reg,
    input wire                         arrive_run,
    input wire                         arrive_read,
    input wire                         arrive_last,
    input wire [1:0]                   arrive_element,
    input wire                         head_sort,
    input wire [2:0]                   head_phase,
    input wire                         head_grandchildren,
    input wire [GROUP_WORD_BITS-1:0]   head_data,
    input wire [GROUP_WORD_BITS-1:0]   visit_data,
    input wire                         visit_split,
    input wire                         visit_element,
    input wire [3:0]                   visit_band_split,
    input wire                         s2_valid_reg,
    input wire                         s2_marker_reg,
    input wire                         s2_sort_reg,
    input wire [2:0]                   s2_phase_reg,
    input wire                         s2_word_valid_reg,
    input wire                         s2_grandchildren_reg,
    input wire [3:0]                   s2_exists,
    input wire [GROUP_WORD_BITS-1:0]   s2_data,
    input wire [GROUP_WORD_BITS-1:0]   group_read_word,
    input wire [STATE_WORD_BITS-1:0]   state_read_word,
    input wire                         set_valid,
    input wire                         group_read,
    input wire                         state_read,
    input wire                         wb_group_write_reg,
    input wire                         wb_state_write_reg,
    input wire [TABLE_BITS-1:0]        s1_group_address_reg,
    input wire [TABLE_BITS-1:0]        s1_state_address_reg,
    input wire [TABLE_BITS-1:0]        group_write_address,
    input wire                         busy,
    input wire                         done,
    input wire [GROUP_WORD_BITS-1:0]   wb_data_reg,
    input wire [SLOT_BITS-1:0]         head_slot,
    input wire [POSITION_BITS-1:0]     set_position,
    input wire [SLOT_BITS-1:0]         s1_slot_reg,
    input wire [POSITION_BITS-1:0]     s1_position_reg
);

  localparam [2:0] PH_ROOT = 3'd0;
  localparam [2:0] PH_GROUP = 3'd1;
  localparam [2:0] PH_LEVEL1 = 3'd2;
  localparam [1:0] SET_IDLE = 2'd0;
  localparam [1:0] SET_TYPE_A = 2'd1;
  localparam [1:0] SET_DONE = 2'd3;

  wire running = rst_n && !flush && !stop && !start;
  // fixed-latency reads always find a record, and the credits bound the decision queue
  assert property (@(posedge clk) disable iff (!running) credit_count_reg <= QUEUE_DEPTH);
  assert property (@(posedge clk) disable iff (!running) rec_count_reg <= RECORDS);
  assert property (@(posedge clk) disable iff (!running) arrive_run |-> rec_count_reg != 0);

  // no table read meets a write of the same word
  assert property (@(posedge clk) disable iff (!running)
                   group_read && wb_group_write_reg |-> s1_group_address_reg != group_write_address);
  assert property (@(posedge clk) disable iff (!running)
                   state_read && wb_state_write_reg |-> s1_state_address_reg != group_write_address);

  // last word written to each table word in this segment, as a read of the clock before sees it
  localparam TABLE_WORDS = 1 << TABLE_BITS;

  logic [TABLE_WORDS-1:0] group_written_reg;
  logic [TABLE_WORDS-1:0] state_written_reg;
  logic [TABLE_WORDS-1:0] activated_reg;
  logic [GROUP_WORD_BITS-1:0] group_shadow_reg[TABLE_WORDS];
  logic [STATE_WORD_BITS-1:0] state_shadow_reg[TABLE_WORDS];
  wire [SLOT_BITS+POSITION_BITS-1:0] set_joined = {head_slot, set_position};
  wire [TABLE_BITS-1:0] set_address = set_joined[TABLE_BITS-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      group_written_reg <= '0;
      state_written_reg <= '0;
      activated_reg <= '0;
    end else begin
      if (wb_group_write_reg) group_written_reg[group_write_address] <= 1'b1;
      if (wb_state_write_reg) state_written_reg[group_write_address] <= 1'b1;
      if (set_valid && head_phase >= PH_LEVEL1) activated_reg[set_address] <= 1'b1;
    end
    if (wb_group_write_reg) group_shadow_reg[group_write_address] <= wb_data_reg;
    if (wb_state_write_reg) state_shadow_reg[group_write_address] <= wb_data_reg[STATE_WORD_BITS-1:0];
  end

  logic expect_group_written_reg;
  logic expect_state_written_reg;
  logic expect_activated_reg;
  logic [GROUP_WORD_BITS-1:0] expect_group_reg;
  logic [STATE_WORD_BITS-1:0] expect_state_reg;
  always_ff @(posedge clk) begin
    expect_group_written_reg <= group_written_reg[s1_group_address_reg];
    expect_state_written_reg <= state_written_reg[s1_state_address_reg];
    expect_activated_reg <= activated_reg[s1_state_address_reg];
    expect_group_reg <= group_shadow_reg[s1_group_address_reg];
    expect_state_reg <= state_shadow_reg[s1_state_address_reg];
  end

  // every table read returns the last word written in the segment, and the lane takes a state word
  // not yet written as its initial word
  wire s2_group_read = s2_valid_reg && !s2_marker_reg && s2_phase_reg <= PH_LEVEL1;
  wire s2_state_read = s2_valid_reg && !s2_marker_reg && s2_phase_reg >= PH_LEVEL1;
  group_read_coherent: assert property (@(posedge clk) disable iff (!running)
      s2_group_read |-> expect_group_written_reg && group_read_word == expect_group_reg);
  state_valid_coherent: assert property (@(posedge clk) disable iff (!running)
      s2_state_read |-> s2_word_valid_reg == expect_state_written_reg);
  state_read_coherent: assert property (@(posedge clk) disable iff (!running)
      s2_state_read && expect_state_written_reg |-> state_read_word == expect_state_reg);

  // a word below level 1 is taken as its initial word, every entry TYPE_A, only after its parent split
  state_activated: assert property (@(posedge clk) disable iff (!running)
      s2_state_read && s2_phase_reg > PH_LEVEL1 && !s2_word_valid_reg |-> expect_activated_reg);

  // done only from a running lane
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy);
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  // entry beta of word 0 is stored non-IDLE only once group set beta is done
  genvar b;
  generate
    for (b = 1; b < 4; b = b + 1) begin : g_band
      assert property (@(posedge clk) disable iff (!running)
                       s2_valid_reg && !s2_marker_reg && s2_phase_reg == PH_LEVEL1 && s2_word_valid_reg &&
                       state_read_word[6*b+4+:2] != SET_IDLE |-> group_read_word[16+2*(b-1)+:2] == SET_DONE);
    end
  endgenerate

  // state rules on every visit and every word read
  wire split_seen = arrive_run && head_sort &&
      (visit_split || (head_phase == PH_GROUP && visit_element && visit_band_split != 4'd0));

  wire [2:0] head_bands;
  wire [2:0] visit_bands;
  wire [2:0] read_bands;
  generate
    for (b = 1; b < 4; b = b + 1) begin : g_reached
      assign head_bands[b-1] = (head_data[16+2*(b-1)+:2] != SET_TYPE_A);
      assign visit_bands[b-1] = (visit_data[16+2*(b-1)+:2] != SET_TYPE_A);
      assign read_bands[b-1] = (group_read_word[16+2*(b-1)+:2] != SET_TYPE_A);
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

      icu_formal_rules_chk u_rules (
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

bind icu_enc_lane icu_enc_lane_chk #(
    .QUEUE_COUNT_BITS(QUEUE_COUNT_BITS),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .RECORDS(RECORDS),
    .RECORD_BITS(RECORD_BITS),
    .TABLE_BITS(TABLE_BITS),
    .GROUP_WORD_BITS(GROUP_WORD_BITS),
    .STATE_WORD_BITS(STATE_WORD_BITS),
    .SLOT_BITS(SLOT_BITS),
    .POSITION_BITS(POSITION_BITS)
) u_enc_lane_chk (.*);
