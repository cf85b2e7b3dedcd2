`include "icu_defs.vh"

module icu_enc_lane #(
    parameter LANES = 4,
    parameter LANE = 0,
    parameter MAX_COLUMNS = 2048,
    parameter SAMPLE_BITS = 16,
    parameter BUFFER_WORDS = 1 << $clog2(lane_part_words(LANES, MAX_COLUMNS)),
    parameter MAG_BITS = SAMPLE_BITS + 5,
    parameter COEF_BITS = MAG_BITS + 1,
    parameter QUAD_BITS = 4 * COEF_BITS,
    parameter COEF_ADDR_BITS = $clog2(8 * MAX_COLUMNS / LANES),
    parameter LENGTH_BITS = $clog2(MAX_COLUMNS * 19),
    parameter BUFFER_ADDR_BITS = $clog2(BUFFER_WORDS)
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        start,
    input  wire                        flush,
    input  wire                        stop,
    input  wire [ `ICU_WIDTH_BITS-1:0] cfg_width,
    input  wire [                 2:0] cfg_levels,
    input  wire [ `ICU_PLANE_BITS-1:0] cfg_n_top,
    input  wire [ `ICU_PLANE_BITS-1:0] cfg_final,
    output wire                        busy,
    output wire                        done,
    output wire                        cr_en,
    output wire [  COEF_ADDR_BITS-1:0] cr_addr,
    input  wire [       QUAD_BITS-1:0] cr_quad,
    input  wire [ `ICU_PLANE_BITS-1:0] cr_dmax,
    input  wire [ `ICU_PLANE_BITS-1:0] cr_gmax,
    input  wire                        cr_corr,
    input  wire                        cr_uncorr,
    output wire                        ecc_corrected,
    output wire                        ecc_uncorrectable,
    output wire                        part_valid,
    input  wire                        part_ready,
    output wire [     LENGTH_BITS-1:0] part_bits,
    output wire [  BUFFER_ADDR_BITS:0] part_progress,
    input  wire                        buffer_read_enable,
    input  wire [BUFFER_ADDR_BITS-1:0] buffer_read_address,
    output wire [                63:0] buffer_read_data,
    input  wire [  BUFFER_ADDR_BITS:0] buffer_release
);

  `include "icu_part_bound.vh"

  localparam SUBS = 4 / LANES;
  localparam SLOT_BITS = (SUBS > 1) ? $clog2(SUBS) : 1;
  localparam ENTRY_BITS = $clog2(2 * MAX_COLUMNS);
  localparam ENTRY_COUNT_BITS = ENTRY_BITS + 1;
  localparam POSITION_BITS = ENTRY_BITS - 2;
  localparam TABLE_BITS = POSITION_BITS + ((SUBS > 1) ? SLOT_BITS : 0);
  localparam CHUNK_BITS = (POSITION_BITS < 6) ? POSITION_BITS : 6;
  localparam CHUNK = 1 << CHUNK_BITS;
  localparam PLANE_BITS = `ICU_PLANE_BITS;
  localparam CR_LATENCY = 3;
  localparam DELAY = CR_LATENCY + 1;
  localparam RECORDS = 8;
  localparam RECORD_BITS = 3;
  localparam QUEUE_DEPTH = 8;
  localparam QUEUE_COUNT_BITS = $clog2(QUEUE_DEPTH + 1);
  localparam SLOTS = 18;
  localparam GROUP_WORD_BITS = 52;
  localparam STATE_WORD_BITS = 24;

  // control states
  localparam [2:0] ST_PRESCAN = 3'd2;
  localparam [2:0] ST_RUN = 3'd4;
  localparam [2:0] ST_DRAIN = 3'd5;

  // phases of a step
  localparam [2:0] PH_ROOT = 3'd0;
  localparam [2:0] PH_GROUP = 3'd1;
  localparam [2:0] PH_LEVEL1 = 3'd2;

  // control and segment geometry
  wire [2:0] state_reg;
  wire scan_restart;
  wire [PLANE_BITS-1:0] plane_reg;
  wire [SLOT_BITS-1:0] slot_reg;
  wire sort_reg;
  wire [2:0] phase_reg;
  wire [POSITION_BITS:0] position_reg;
  wire clear_maps_reg;
  wire [2:0] levels_reg;
  wire [2:0] quad_shift_reg;
  wire [2:0] word_shift_reg;
  wire [3*CHUNK-1:0] level_masks_reg;
  wire [SUBS*ENTRY_COUNT_BITS-1:0] blocks_flat;
  wire [SUBS*COEF_ADDR_BITS-1:0] coef_base_flat;
  wire part_reg;
  wire part_close;
  wire scan_finished;
  wire search_take;
  wire search_exhausted;
  wire [POSITION_BITS-1:0] candidate;

  wire clear_pipeline = !rst_n || flush || stop || start;
  wire pipeline_empty;

  // prescan
  wire scan_issue;
  wire [COEF_ADDR_BITS-1:0] scan_address;
  wire scan_last;
  wire [1:0] scan_element;
  wire [SLOT_BITS-1:0] scan_slot;
  wire [POSITION_BITS-1:0] scan_group;
  wire [GROUP_WORD_BITS-1:0] scan_word;

  // search
  wire group_phase = (phase_reg == PH_ROOT) || (phase_reg == PH_GROUP);
  wire candidate_found;
  wire search_settling;
  wire state_written;
  wire [POSITION_BITS-1:0] pending_child;
  wire front_pending;
  wire [POSITION_BITS-1:0] front_child;
  wire [SLOT_BITS-1:0] fetch_slot;
  wire fetch_part;
  wire [7:0] fetch_old_writes;

  // stage S1: search result, drives the table read addresses
  reg s1_valid_reg;
  reg s1_sort_reg;
  reg [2:0] s1_phase_reg;
  reg [POSITION_BITS-1:0] s1_position_reg;
  reg [POSITION_BITS-1:0] s1_child_reg;
  reg [TABLE_BITS-1:0] s1_group_address_reg;
  reg [TABLE_BITS-1:0] s1_state_address_reg;
  reg s1_grandchildren_reg;
  reg s1_marker_reg;
  reg [SLOT_BITS-1:0] s1_slot_reg;
  reg [PLANE_BITS-1:0] s1_plane_reg;
  reg s1_part_reg;

  // stage S2: table words
  reg s2_valid_reg;
  reg s2_sort_reg;
  reg [2:0] s2_phase_reg;
  reg [POSITION_BITS-1:0] s2_position_reg;
  reg [POSITION_BITS-1:0] s2_child_reg;
  reg s2_grandchildren_reg;
  reg s2_word_valid_reg;
  reg s2_marker_reg;
  reg [SLOT_BITS-1:0] s2_slot_reg;
  reg [PLANE_BITS-1:0] s2_plane_reg;
  reg s2_part_reg;
  wire [GROUP_WORD_BITS-1:0] group_read_word;
  wire [STATE_WORD_BITS-1:0] state_read_word;

  // records from S2 to write-back
  wire [GROUP_WORD_BITS-1:0] visit_data;
  wire [23:0] visit_tests;
  wire [RECORD_BITS:0] rec_count_reg;
  wire [QUEUE_COUNT_BITS-1:0] credit_count_reg;
  wire delay_busy;
  wire arrive_scan;
  wire arrive_run;
  wire arrive_last;
  wire arrive_read;
  wire [1:0] arrive_element;
  wire head_sort;
  wire [2:0] head_phase;
  wire [POSITION_BITS-1:0] head_position;
  wire [POSITION_BITS-1:0] head_child;
  wire [GROUP_WORD_BITS-1:0] head_data;
  wire [3:0] head_exists;
  wire [11:0] head_bands;
  wire [23:0] head_tests;
  wire head_grandchildren;
  wire head_marker;
  wire head_part;
  wire [SLOT_BITS-1:0] head_slot;
  wire [PLANE_BITS-1:0] head_plane;

  // write-back stage
  reg wb_valid_reg;
  reg [POSITION_BITS-1:0] wb_position_reg;
  reg [SLOT_BITS-1:0] wb_slot_reg;
  reg wb_group_write_reg;
  reg wb_state_write_reg;
  reg [GROUP_WORD_BITS-1:0] wb_data_reg;
  reg [2:0] wb_bits_reg;
  reg wb_part_reg;
  reg [2:0] wb_phase_reg;
  wire set_valid;
  wire [POSITION_BITS-1:0] set_position;
  wire [3:0] set_mask;
  wire [2:0] set_shift;
  wire [1:0] set_level;
  reg wb_set_valid_reg;
  reg [POSITION_BITS-1:0] wb_set_position_reg;
  reg [3:0] wb_set_mask_reg;
  reg [2:0] wb_set_shift_reg;
  reg [1:0] wb_set_level_reg;
  reg [3:0] held_splits_reg;
  wire held_set_valid;

  // search order against the words in flight
  wire search_blocked;
  wire search_waits;
  wire [7:0] old_writes;

  // The part before this one is still being decided, and its sorting words write this sub-stream's tables
  // and search maps. A phase holds while words of its own phase or of the phase before it (for the group
  // table, the root and group phases) are still to be written back.
  wire [7:0] old_busy = old_writes |
      (((wb_group_write_reg || wb_state_write_reg) && wb_part_reg != part_reg && wb_slot_reg == slot_reg) ?
      (8'd1 << wb_phase_reg) : 8'd0);
  wire old_group_busy = old_busy[PH_ROOT] || old_busy[PH_GROUP];
  reg search_hold;
  always @(*) begin
    if (phase_reg <= PH_GROUP) search_hold = old_group_busy;
    else if (phase_reg == PH_LEVEL1) search_hold = old_group_busy || old_busy[PH_LEVEL1];
    else search_hold = old_busy[phase_reg] || old_busy[phase_reg-3'd1];
  end

  wire [RECORD_BITS+1:0] occupancy = {1'b0, rec_count_reg} + {{RECORD_BITS{1'b0}}, s1_valid_reg} +
      {{RECORD_BITS{1'b0}}, s2_valid_reg};
  wire search_room = (occupancy < RECORDS);
  wire search_active = (state_reg == ST_RUN) && search_room;
  assign search_take = search_active && !search_hold && candidate_found && !search_blocked;
  assign search_exhausted = search_active && !search_hold && !candidate_found && !search_waits && !search_settling;

  icu_enc_control #(
      .LANES(LANES),
      .LANE(LANE),
      .SUBS(SUBS),
      .SLOT_BITS(SLOT_BITS),
      .ENTRY_COUNT_BITS(ENTRY_COUNT_BITS),
      .POSITION_BITS(POSITION_BITS),
      .COEF_ADDR_BITS(COEF_ADDR_BITS),
      .CHUNK(CHUNK)
  ) u_control (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .flush(flush),
      .stop(stop),
      .cfg_width(cfg_width),
      .cfg_levels(cfg_levels),
      .cfg_n_top(cfg_n_top),
      .cfg_final(cfg_final),
      .scan_finished(scan_finished),
      .search_take(search_take),
      .search_exhausted(search_exhausted),
      .candidate(candidate),
      .pipeline_empty(pipeline_empty),
      .state(state_reg),
      .scan_restart(scan_restart),
      .plane(plane_reg),
      .slot(slot_reg),
      .sort(sort_reg),
      .phase(phase_reg),
      .position(position_reg),
      .clear_maps(clear_maps_reg),
      .levels(levels_reg),
      .quad_shift_out(quad_shift_reg),
      .word_shift(word_shift_reg),
      .level_masks(level_masks_reg),
      .blocks_flat(blocks_flat),
      .coef_base_flat(coef_base_flat),
      .part(part_reg),
      .part_close(part_close),
      .busy(busy),
      .done(done)
  );

  // search maps of both tables: first level in RAM, second level and written flags in flip-flops
  wire search_busy;

  icu_enc_search #(
      .SUBS(SUBS),
      .SLOT_BITS(SLOT_BITS),
      .POSITION_BITS(POSITION_BITS)
  ) u_search (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear_maps_reg),
      .discard(clear_pipeline),
      .enable(state_reg == ST_RUN),
      .level_masks(level_masks_reg),
      .levels(levels_reg),
      .sort(sort_reg),
      .phase(phase_reg),
      .slot(slot_reg),
      .part(part_reg),
      .position(position_reg),
      .advance(search_exhausted),
      .found(candidate_found),
      .found_position(candidate),
      .settling(search_settling),
      .split_pending(search_waits),
      .split_child(pending_child),
      .front_pending(front_pending),
      .front_child(front_child),
      .word_shift(word_shift_reg),
      .fetch_slot(fetch_slot),
      .fetch_part(fetch_part),
      .fetch_old_writes(fetch_old_writes),
      .lookup_slot(s1_slot_reg),
      .lookup_position(s1_position_reg),
      .lookup_written(state_written),
      .wb_group_write(wb_group_write_reg),
      .wb_state_write(wb_state_write_reg),
      .wb_slot(wb_slot_reg),
      .wb_position(wb_position_reg),
      .wb_bits(wb_bits_reg),
      .wb_part(wb_part_reg),
      .wb_phase(wb_phase_reg),
      .wb_set_valid(wb_set_valid_reg),
      .wb_set_position(wb_set_position_reg),
      .wb_set_mask(wb_set_mask_reg),
      .wb_set_shift(wb_set_shift_reg),
      .wb_set_level(wb_set_level_reg),
      .set_valid(set_valid),
      .set_slot(head_slot),
      .set_position(set_position),
      .set_mask(set_mask),
      .set_shift(set_shift),
      .set_level(set_level),
      .held_set_valid(held_set_valid),
      .held_set_slot(head_slot),
      .held_set_position(head_child),
      .held_set_mask(held_splits_reg),
      .held_set_level(set_level),
      .busy(search_busy)
  );

  // stage S1
  wire [POSITION_BITS-1:0] word_mask = ~({POSITION_BITS{1'b1}} << word_shift_reg);
  wire [POSITION_BITS-1:0] candidate_u = candidate & word_mask;
  wire [POSITION_BITS-1:0] candidate_block_base = candidate & ~word_mask;
  wire [POSITION_BITS-1:0] candidate_group_child = candidate << (word_shift_reg + 3'd2);
  wire [POSITION_BITS-1:0] candidate_group = (candidate >> word_shift_reg) >> 2;
  wire candidate_grandchildren = (levels_reg >= 3'd3) && ((candidate_u >> (word_shift_reg - 3'd2)) == 0);

  function [TABLE_BITS-1:0] table_address;
    input [SLOT_BITS-1:0] slot;
    input [POSITION_BITS-1:0] position;
    // the slot bit is absent when the lane codes one sub-stream
    /* verilator lint_off UNUSEDSIGNAL */
    reg [SLOT_BITS+POSITION_BITS-1:0] joined;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      joined = {slot, position};
      table_address = joined[TABLE_BITS-1:0];
    end
  endfunction

  always @(posedge clk) begin
    if (clear_pipeline) s1_valid_reg <= 1'b0;
    else s1_valid_reg <= search_take || part_close;
  end

  always @(posedge clk) begin
    s1_sort_reg <= sort_reg && !part_close;
    s1_marker_reg <= part_close;
    s1_slot_reg <= slot_reg;
    s1_plane_reg <= plane_reg;
    s1_part_reg <= part_reg;
    s1_phase_reg <= phase_reg;
    s1_position_reg <= candidate;
    s1_child_reg <= group_phase ? candidate_group_child :
        (candidate_block_base | (candidate_u << 2));
    s1_grandchildren_reg <= candidate_grandchildren;
    s1_group_address_reg <= table_address(slot_reg, group_phase ? candidate : candidate_group);
    s1_state_address_reg <= table_address(slot_reg, candidate);
  end

  // stage S2
  always @(posedge clk) begin
    if (clear_pipeline) s2_valid_reg <= 1'b0;
    else s2_valid_reg <= s1_valid_reg;
  end

  always @(posedge clk) begin
    s2_sort_reg <= s1_sort_reg;
    s2_phase_reg <= s1_phase_reg;
    s2_position_reg <= s1_position_reg;
    s2_child_reg <= s1_child_reg;
    s2_grandchildren_reg <= s1_grandchildren_reg;
    s2_word_valid_reg <= state_written;
    s2_marker_reg <= s1_marker_reg;
    s2_slot_reg <= s1_slot_reg;
    s2_plane_reg <= s1_plane_reg;
    s2_part_reg <= s1_part_reg;
  end

  wire group_read = s1_valid_reg && !s1_marker_reg && (s1_phase_reg <= PH_LEVEL1);
  wire state_read = s1_valid_reg && !s1_marker_reg && (s1_phase_reg >= PH_LEVEL1);

  // group word: root significance of four blocks, then band states, gd and gg
  wire [GROUP_WORD_BITS-1:0] group_write_word = wb_data_reg;
  wire [TABLE_BITS-1:0] group_write_address = table_address(wb_slot_reg, wb_position_reg);

  icu_ram_1r1w #(
      .DEPTH(1 << TABLE_BITS),
      .WIDTH(GROUP_WORD_BITS)
  ) u_group_ram (
      .clk(clk),
      .re(group_read),
      .raddr(s1_group_address_reg),
      .rdata(group_read_word),
      .we(wb_group_write_reg),
      .waddr(group_write_address),
      .wdata(group_write_word)
  );

  icu_ram_1r1w #(
      .DEPTH(1 << TABLE_BITS),
      .WIDTH(STATE_WORD_BITS)
  ) u_state_ram (
      .clk(clk),
      .re(state_read),
      .raddr(s1_state_address_reg),
      .rdata(state_read_word),
      .we(wb_state_write_reg),
      .waddr(group_write_address),
      .wdata(wb_data_reg[STATE_WORD_BITS-1:0])
  );

  // word decode
  wire [ENTRY_COUNT_BITS-1:0] s2_blocks = blocks_flat[s2_slot_reg*ENTRY_COUNT_BITS+:ENTRY_COUNT_BITS];
  wire [COEF_ADDR_BITS-1:0] s2_coef_base = coef_base_flat[s2_slot_reg*COEF_ADDR_BITS+:COEF_ADDR_BITS];
  wire [3:0] s2_exists;
  wire [3:0] s2_elements;
  wire [GROUP_WORD_BITS-1:0] s2_data;
  wire [11:0] s2_bands;

  icu_enc_decode #(
      .ENTRY_BITS(ENTRY_BITS),
      .GROUP_WORD_BITS(GROUP_WORD_BITS),
      .STATE_WORD_BITS(STATE_WORD_BITS)
  ) u_decode (
      .plane(s2_plane_reg),
      .levels(levels_reg),
      .blocks(s2_blocks),
      .sort(s2_sort_reg),
      .phase(s2_phase_reg),
      .position(s2_position_reg),
      .word_valid(s2_word_valid_reg),
      .group_read_word(group_read_word),
      .state_read_word(state_read_word),
      .exists(s2_exists),
      .elements(s2_elements),
      .data(s2_data),
      .bands(s2_bands)
  );

  // root results not yet in the group word that S2 read
  wire root_retire = arrive_run && arrive_last && head_sort && (head_phase == PH_ROOT);
  reg wb_root_reg;
  wire root_match = root_retire && (head_position == s2_position_reg) && (head_slot == s2_slot_reg);
  wire wb_root_match = wb_root_reg && (wb_position_reg == s2_position_reg) && (wb_slot_reg == s2_slot_reg);
  wire [15:0] root_forward = (root_match ? visit_data[15:0] : 16'd0) |
      (wb_root_match ? wb_data_reg[15:0] : 16'd0);
  wire [GROUP_WORD_BITS-1:0] s2_merged = (s2_phase_reg == PH_GROUP) ?
      {s2_data[GROUP_WORD_BITS-1:16], s2_data[15:0] | root_forward} : s2_data;

  // splits a word can still make: group bands found splitting, and level entries that are TYPE_B or can
  // become TYPE_B in this visit
  reg [3:0] s2_pending;
  integer e;
  always @(*) begin
    e = 0;
    s2_pending = 4'd0;
    if (s2_phase_reg == PH_GROUP) begin
      for (e = 1; e < 4; e = e + 1) begin
        if (s2_bands[4*(e-1)+2] && s2_bands[4*(e-1)+3] && levels_reg >= 3'd2) s2_pending[0] = 1'b1;
      end
    end else if (s2_phase_reg >= PH_LEVEL1) begin
      for (e = 0; e < 4; e = e + 1) begin
        s2_pending[e] = (s2_data[6*e+4+:2] == `ICU_SET_TYPE_B) ||
            (s2_data[6*e+4+:2] == `ICU_SET_TYPE_A && s2_grandchildren_reg);
      end
    end
    if (!s2_sort_reg) s2_pending = 4'd0;
  end

  wire [COEF_ADDR_BITS-1:0] s2_position_wide = {
    {(COEF_ADDR_BITS - POSITION_BITS) {1'b0}}, s2_position_reg
  };
  wire [COEF_ADDR_BITS-1:0] s2_group_offset = s2_position_wide << ({1'b0, quad_shift_reg} + 4'd2);
  wire [COEF_ADDR_BITS-1:0] s2_level_offset = s2_position_wide << 2;
  wire [COEF_ADDR_BITS-1:0] s2_base = s2_coef_base + ((s2_phase_reg <= PH_GROUP) ? s2_group_offset : s2_level_offset);

  // prescan of the group maxima
  wire [14:0] root_bitlen;

  icu_enc_prescan #(
      .SUBS(SUBS),
      .SLOT_BITS(SLOT_BITS),
      .ENTRY_BITS(ENTRY_BITS),
      .COEF_ADDR_BITS(COEF_ADDR_BITS),
      .GROUP_WORD_BITS(GROUP_WORD_BITS),
      .DELAY(DELAY)
  ) u_prescan (
      .clk(clk),
      .restart(scan_restart),
      .enable(state_reg == ST_PRESCAN),
      .levels(levels_reg),
      .quad_shift(quad_shift_reg),
      .blocks(blocks_flat),
      .coef_base(coef_base_flat),
      .scan_issue(scan_issue),
      .scan_address(scan_address),
      .scan_last(scan_last),
      .scan_element(scan_element),
      .scan_finished(scan_finished),
      .arrive_scan(arrive_scan),
      .arrive_element(arrive_element),
      .root_bitlen(root_bitlen),
      .cr_dmax(cr_dmax),
      .arrive_slot(scan_slot),
      .arrive_group(scan_group),
      .scan_word(scan_word)
  );

  // records, coefficient reads and their return
  wire dec_load;
  wire arrive;


  icu_enc_records #(
      .SLOT_BITS(SLOT_BITS),
      .COEF_ADDR_BITS(COEF_ADDR_BITS),
      .POSITION_BITS(POSITION_BITS),
      .GROUP_WORD_BITS(GROUP_WORD_BITS),
      .RECORDS(RECORDS),
      .RECORD_BITS(RECORD_BITS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .DELAY(DELAY)
  ) u_records (
      .clk(clk),
      .clear(clear_pipeline),
      .issue_enable(state_reg == ST_RUN || state_reg == ST_DRAIN),
      .quad_shift(quad_shift_reg),
      .push(s2_valid_reg),
      .push_sort(s2_sort_reg),
      .push_phase(s2_phase_reg),
      .push_position(s2_position_reg),
      .push_child(s2_child_reg),
      .push_grandchildren(s2_grandchildren_reg),
      .push_data(s2_merged),
      .push_elements(s2_marker_reg ? 4'd0 : s2_elements),
      .push_exists(s2_exists),
      .push_base(s2_base),
      .push_bands(s2_bands),
      .push_pending(s2_pending),
      .push_marker(s2_marker_reg),
      .push_slot(s2_slot_reg),
      .push_plane(s2_plane_reg),
      .push_part(s2_part_reg),
      .scan_issue(scan_issue),
      .scan_address(scan_address),
      .scan_last(scan_last),
      .scan_element(scan_element),
      .visit_data(visit_data),
      .patch_valid(root_retire),
      .patch_slot(head_slot),
      .patch_position(head_position),
      .patch_sig(visit_data[15:0]),
      .visit_tests(visit_tests),
      .dec_load(dec_load),
      .cr_en(cr_en),
      .cr_addr(cr_addr),
      .arrive(arrive),
      .arrive_scan(arrive_scan),
      .arrive_run(arrive_run),
      .arrive_last(arrive_last),
      .arrive_read(arrive_read),
      .arrive_element(arrive_element),
      .head_sort(head_sort),
      .head_phase(head_phase),
      .head_position(head_position),
      .head_child(head_child),
      .head_data(head_data),
      .head_exists(head_exists),
      .head_bands(head_bands),
      .head_tests(head_tests),
      .head_grandchildren(head_grandchildren),
      .head_marker(head_marker),
      .head_part(head_part),
      .head_slot(head_slot),
      .head_plane(head_plane),
      .record_count(rec_count_reg),
      .credit_count(credit_count_reg),
      .delay_busy(delay_busy),
      .phase(phase_reg),
      .sort(sort_reg),
      .part(part_reg),
      .slot(slot_reg),
      .candidate(candidate),
      .s1_valid(s1_valid_reg),
      .s1_sort(s1_sort_reg),
      .s1_phase(s1_phase_reg),
      .s1_child(s1_child_reg),
      .s1_part(s1_part_reg),
      .s1_slot(s1_slot_reg),
      .s2_valid(s2_valid_reg),
      .s2_sort(s2_sort_reg),
      .s2_phase(s2_phase_reg),
      .s2_child(s2_child_reg),
      .s2_part(s2_part_reg),
      .s2_slot(s2_slot_reg),
      .search_blocked(search_blocked),
      .search_waits(search_waits),
      .old_writes(old_writes),
      .split_child(pending_child),
      .front_pending(front_pending),
      .front_child(front_child),
      .fetch_slot(fetch_slot),
      .fetch_part(fetch_part),
      .fetch_old_writes(fetch_old_writes)
  );

  // ecc reports
  reg ecc_corrected_reg;
  reg ecc_uncorrectable_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_corrected_reg <= 1'b0;
      ecc_uncorrectable_reg <= 1'b0;
    end else begin
      ecc_corrected_reg <= arrive && arrive_read && cr_corr;
      ecc_uncorrectable_reg <= arrive && arrive_read && cr_uncorr;
    end
  end
  assign ecc_corrected = ecc_corrected_reg;
  assign ecc_uncorrectable = ecc_uncorrectable_reg;

  // visit of the arriving element against the oldest record
  wire visit_element;
  wire [SLOTS-1:0] visit_slots;
  wire [SLOTS-1:0] visit_bits;
  wire [SLOTS-1:0] visit_pairs;
  wire [SLOTS-1:0] visit_signs;
  wire visit_split;
  wire [3:0] visit_band_split;
  wire [2:0] visit_word_bits;

  icu_enc_visit #(
      .MAG_BITS(MAG_BITS),
      .COEF_BITS(COEF_BITS),
      .QUAD_BITS(QUAD_BITS),
      .GROUP_WORD_BITS(GROUP_WORD_BITS),
      .SLOTS(SLOTS)
  ) u_visit (
      .plane(head_plane),
      .head_sort(head_sort),
      .head_phase(head_phase),
      .head_data(head_data),
      .head_exists(head_exists),
      .head_bands(head_bands),
      .head_tests(head_tests),
      .head_grandchildren(head_grandchildren),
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

  wire record_retire = arrive_run && arrive_last;

  // write-back and search-map updates
  wire [POSITION_BITS-1:0] split_child = head_child + {{(POSITION_BITS - 2) {1'b0}}, arrive_element};
  wire [POSITION_BITS-1:0] band_child = head_position << (word_shift_reg + 3'd2);

  always @(posedge clk) begin
    if (clear_pipeline) begin
      wb_valid_reg <= 1'b0;
      wb_part_reg <= 1'b0;
      wb_phase_reg <= PH_ROOT;
      wb_root_reg <= 1'b0;
      wb_group_write_reg <= 1'b0;
      wb_state_write_reg <= 1'b0;
    end else begin
      wb_valid_reg <= record_retire;
      wb_part_reg <= head_part;
      wb_phase_reg <= head_phase;
      wb_root_reg <= root_retire;
      wb_group_write_reg <= (arrive_scan && arrive_last) || (record_retire && head_sort && head_phase <= PH_GROUP);
      wb_state_write_reg <= record_retire && head_sort && head_phase >= PH_LEVEL1;
    end
  end

  // a split sets its child word's search bit in the clock it is decided
  assign set_valid = arrive_run && head_sort && (visit_split || (head_phase == PH_GROUP && visit_element &&
      visit_band_split != 4'd0 && levels_reg >= 3'd2));
  assign set_position = (head_phase == PH_GROUP) ? band_child : split_child;
  assign set_mask = (head_phase == PH_GROUP) ? head_exists : 4'b0001;
  assign set_shift = (head_phase == PH_GROUP) ? word_shift_reg : 3'd0;
  assign set_level = head_phase[1:0] - 2'd1;

  // Splits of the oldest record reach the search maps in its write-back. Until then the search keeps them
  // in its queued chunks and second level.
  wire [3:0] split_bit = (arrive_run && visit_split) ? (4'd1 << arrive_element) : 4'd0;
  wire [3:0] record_splits = held_splits_reg | split_bit;
  assign held_set_valid = (held_splits_reg != 4'd0);

  always @(posedge clk) begin
    if (clear_pipeline || record_retire) held_splits_reg <= 4'd0;
    else held_splits_reg <= record_splits;
  end

  always @(posedge clk) begin
    if (clear_pipeline) wb_set_valid_reg <= 1'b0;
    else
      wb_set_valid_reg <= record_retire && ((head_phase == PH_GROUP) ? set_valid : (record_splits != 4'd0));
  end

  always @(posedge clk) begin
    wb_set_position_reg <= (head_phase == PH_GROUP) ? band_child : head_child;
    wb_set_mask_reg <= (head_phase == PH_GROUP) ? head_exists : record_splits;
    wb_set_shift_reg <= set_shift;
    wb_set_level_reg <= set_level;
  end

  always @(posedge clk) begin
    if (arrive_scan) begin
      wb_slot_reg <= scan_slot;
      wb_position_reg <= scan_group;
      wb_data_reg <= scan_word;
      wb_bits_reg <= 3'b110;
    end else begin
      wb_slot_reg <= head_slot;
      wb_position_reg <= head_position;
      wb_data_reg <= visit_data;
      wb_bits_reg <= visit_word_bits;
    end
  end

  // decisions, bit packing and the lane buffer
  wire queue_push = arrive_run && (visit_element || head_marker);
  wire dec_busy;
  // counted by the testbench as clocks spent waiting for the reader
  /* verilator lint_off UNUSEDSIGNAL */
  wire part_wait;
  /* verilator lint_on UNUSEDSIGNAL */

  icu_enc_emit #(
      .SLOTS(SLOTS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .SUBS(SUBS),
      .LENGTH_BITS(LENGTH_BITS),
      .BUFFER_WORDS(BUFFER_WORDS),
      .BUFFER_ADDR_BITS(BUFFER_ADDR_BITS)
  ) u_emit (
      .clk(clk),
      .rst_n(rst_n),
      .clear(flush || stop || start),
      .flush(flush),
      .start(start),
      .queue_push(queue_push),
      .queue_marker(head_marker),
      .visit_slots(visit_slots),
      .visit_bits(visit_bits),
      .visit_pairs(visit_pairs),
      .visit_signs(visit_signs),
      .dec_load(dec_load),
      .dec_busy(dec_busy),
      .part_wait(part_wait),

      .part_valid(part_valid),
      .part_ready(part_ready),
      .part_bits(part_bits),
      .part_progress(part_progress),
      .buffer_read_enable(buffer_read_enable),
      .buffer_read_address(buffer_read_address),
      .buffer_read_data(buffer_read_data),
      .buffer_release(buffer_release)
  );

  assign pipeline_empty = !s1_valid_reg && !s2_valid_reg && (rec_count_reg == {(RECORD_BITS + 1) {1'b0}}) &&
      !wb_valid_reg && !wb_group_write_reg && !search_busy && !delay_busy &&
      (credit_count_reg == {QUEUE_COUNT_BITS{1'b0}}) && !dec_busy;


endmodule
