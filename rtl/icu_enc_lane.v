`include "icu_defs.vh"

module icu_enc_lane #(
    parameter LANES = 4,
    parameter LANE = 0,
    parameter MAX_COLUMNS = 2048,
    parameter SAMPLE_BITS = 16,
    // The buffer holds one worst-case part per sub-stream. L = 4 gives the largest part at every width,
    // MAX_COLUMNS / 32 blocks of 2 * 256 + 63 + 15 bits and six bits for each group of four blocks.
    parameter BUFFER_WORDS = 1 << $clog2(
        (4 / LANES) * ((MAX_COLUMNS / 32 * 590 + (MAX_COLUMNS / 32 + 3) / 4 * 6 + 63) / 64) + 2
    ),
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
  localparam SETUP_CYCLES = 3'd4;
  localparam RECORDS = 8;
  localparam RECORD_BITS = 3;
  localparam QUEUE_DEPTH = 8;
  localparam QUEUE_COUNT_BITS = $clog2(QUEUE_DEPTH + 1);
  localparam SLOTS = 18;
  localparam GROUP_WORD_BITS = 52;
  localparam STATE_WORD_BITS = 24;

  // control states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SETUP = 3'd1;
  localparam [2:0] ST_PRESCAN = 3'd2;
  localparam [2:0] ST_PRESCAN_WAIT = 3'd3;
  localparam [2:0] ST_RUN = 3'd4;
  localparam [2:0] ST_DRAIN = 3'd5;

  // phases of a step
  localparam [2:0] PH_ROOT = 3'd0;
  localparam [2:0] PH_GROUP = 3'd1;
  localparam [2:0] PH_LEVEL1 = 3'd2;

  // set states
  localparam [1:0] SET_TYPE_A = `ICU_SET_TYPE_A;

  // geometry
  wire [2:0] quad_shift;
  wire [ENTRY_COUNT_BITS-1:0] stride_entries;
  // a lane uses only the limits of its own sub-streams
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4*ENTRY_COUNT_BITS-1:0] entry_limit;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [4:0] unused_field_width;

  icu_enc_geometry #(
      .ENTRY_COUNT_BITS(ENTRY_COUNT_BITS),
      .FIELD_WIDTH_BITS(5)
  ) u_geometry (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_width(cfg_width),
      .cfg_levels(cfg_levels),
      .quad_shift(quad_shift),
      .stride_entries(stride_entries),
      .entry_limit(entry_limit),
      .field_width(unused_field_width)
  );

  // segment geometry, captured at the end of setup
  reg [2:0] levels_reg;
  reg [2:0] quad_shift_reg;
  reg [2:0] word_shift_reg;
  reg [ENTRY_COUNT_BITS-1:0] blocks_reg[0:SUBS-1];
  reg [COEF_ADDR_BITS-1:0] coef_base_reg[0:SUBS-1];
  reg [3*CHUNK-1:0] level_masks_reg;

  wire [2:0] levels_now = (quad_shift >> 1) + 3'd1;
  wire [2:0] word_shift_now = (quad_shift >= 3'd2) ? (quad_shift - 3'd2) : 3'd0;

  reg [3*CHUNK-1:0] level_masks_now;
  integer p;
  always @(*) begin
    for (p = 0; p < CHUNK; p = p + 1) begin
      level_masks_now[p] = ((p & ((1 << word_shift_now) - 1)) == 0);
      level_masks_now[CHUNK+p] = ((p & ((1 << word_shift_now) - 1)) >= 1) &&
          ((p & ((1 << word_shift_now) - 1)) < 4);
      level_masks_now[2*CHUNK+p] = ((p & ((1 << word_shift_now) - 1)) >= 4) &&
          ((p & ((1 << word_shift_now) - 1)) < 16);
    end
  end

  // control registers
  reg [2:0] state_reg;
  reg [2:0] setup_count_reg;
  reg [PLANE_BITS-1:0] plane_reg;
  reg [PLANE_BITS-1:0] final_reg;
  reg [SLOT_BITS-1:0] slot_reg;
  reg sort_reg;
  reg [2:0] phase_reg;
  reg [POSITION_BITS:0] position_reg;
  reg done_reg;
  reg clear_maps_reg;

  wire [ENTRY_COUNT_BITS-1:0] slot_blocks = blocks_reg[slot_reg];
  wire [COEF_ADDR_BITS-1:0] slot_coef_base = coef_base_reg[slot_reg];
  wire [2:0] last_phase = (levels_reg >= 3'd2) ? levels_reg : (sort_reg ? PH_GROUP : PH_ROOT);
  wire [2:0] next_phase = (!sort_reg && phase_reg == PH_ROOT) ? PH_LEVEL1 : (phase_reg + 3'd1);
  wire last_slot = (slot_reg == SUBS[SLOT_BITS-1:0] - 1'b1);
  wire [SLOT_BITS-1:0] slot_next = slot_reg + 1'b1;

  wire clear_pipeline = !rst_n || flush || stop || start;
  wire pipeline_empty;
  wire part_end;
  wire part_room;

  // prescan counters
  reg [SLOT_BITS-1:0] scan_slot_reg;
  reg [ENTRY_BITS-1:0] scan_block_reg;
  reg [1:0] scan_quad_reg;
  wire [ENTRY_COUNT_BITS-1:0] scan_blocks = blocks_reg[scan_slot_reg];
  wire scan_slot_empty = (scan_blocks == {ENTRY_COUNT_BITS{1'b0}});
  wire scan_last_quad = (levels_reg == 3'd1) || (scan_quad_reg == 2'd3);
  wire scan_last_block = ({1'b0, scan_block_reg} + 1'b1 == scan_blocks);
  wire scan_last_of_group = scan_last_quad && (scan_last_block || (scan_block_reg[1:0] == 2'd3));
  wire scan_issue = (state_reg == ST_PRESCAN) && !scan_slot_empty;
  wire scan_slot_done = scan_slot_empty || (scan_last_quad && scan_last_block);
  wire scan_last_slot = (scan_slot_reg == SUBS[SLOT_BITS-1:0] - 1'b1);

  // search
  wire group_phase = (phase_reg == PH_ROOT) || (phase_reg == PH_GROUP);
  wire [1:0] group_kind = (phase_reg == PH_GROUP) ? 2'd2 : {1'b0, sort_reg};
  wire [1:0] state_kind = {1'b0, sort_reg};
  wire [1:0] state_mask = phase_reg[1:0] - 2'd2;
  wire group_found;
  wire [POSITION_BITS-1:0] group_found_position;
  wire state_found;
  wire [POSITION_BITS-1:0] state_found_position;
  wire state_written;
  // group words are written by the prescan before they are read, so their written bits go unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_group_written;
  /* verilator lint_on UNUSEDSIGNAL */
  wire candidate_found = group_phase ? group_found : state_found;
  wire [POSITION_BITS-1:0] candidate = group_phase ? group_found_position : state_found_position;

  // stage S1: search result, drives the table read addresses
  reg s1_valid_reg;
  reg s1_sort_reg;
  reg [2:0] s1_phase_reg;
  reg [POSITION_BITS-1:0] s1_position_reg;
  reg [POSITION_BITS-1:0] s1_child_reg;
  reg [TABLE_BITS-1:0] s1_group_address_reg;
  reg [TABLE_BITS-1:0] s1_state_address_reg;
  reg s1_grandchildren_reg;

  // stage S2: table words
  reg s2_valid_reg;
  reg s2_sort_reg;
  reg [2:0] s2_phase_reg;
  reg [POSITION_BITS-1:0] s2_position_reg;
  reg [POSITION_BITS-1:0] s2_child_reg;
  reg s2_grandchildren_reg;
  reg s2_word_valid_reg;
  wire [GROUP_WORD_BITS-1:0] group_read_word;
  wire [STATE_WORD_BITS-1:0] state_read_word;

  // records from S2 to write-back
  reg rec_sort_reg[0:RECORDS-1];
  reg [2:0] rec_phase_reg[0:RECORDS-1];
  reg [POSITION_BITS-1:0] rec_position_reg[0:RECORDS-1];
  reg [POSITION_BITS-1:0] rec_child_reg[0:RECORDS-1];
  reg rec_grandchildren_reg[0:RECORDS-1];
  reg [GROUP_WORD_BITS-1:0] rec_data_reg[0:RECORDS-1];
  reg [3:0] rec_elements_reg[0:RECORDS-1];
  reg [3:0] rec_exists_reg[0:RECORDS-1];
  reg [COEF_ADDR_BITS-1:0] rec_base_reg[0:RECORDS-1];
  reg [11:0] rec_bands_reg[0:RECORDS-1];
  reg [23:0] rec_tests_reg[0:RECORDS-1];
  reg [RECORD_BITS-1:0] rec_write_ptr_reg;
  reg [RECORD_BITS-1:0] rec_issue_ptr_reg;
  reg [RECORD_BITS-1:0] rec_retire_ptr_reg;
  reg [RECORD_BITS:0] rec_count_reg;

  // write-back stage
  reg wb_valid_reg;
  reg [POSITION_BITS-1:0] wb_position_reg;
  reg [SLOT_BITS-1:0] wb_slot_reg;
  reg wb_group_write_reg;
  reg wb_state_write_reg;
  reg [GROUP_WORD_BITS-1:0] wb_data_reg;
  reg [2:0] wb_bits_reg;
  wire set_valid;
  wire [POSITION_BITS-1:0] set_position;
  wire [3:0] set_mask;
  wire [2:0] set_shift;

  // words in flight, oldest first: records, S2, S1
  localparam FLIGHT = RECORDS + 2;
  reg [FLIGHT-1:0] flight_valid;
  reg [FLIGHT-1:0] flight_sort;
  reg [3*FLIGHT-1:0] flight_phase;
  reg [POSITION_BITS*FLIGHT-1:0] flight_position;
  reg [POSITION_BITS*FLIGHT-1:0] flight_child;
  reg [RECORD_BITS-1:0] flight_index;
  integer f;
  always @(*) begin
    for (f = 0; f < RECORDS; f = f + 1) begin
      flight_index = rec_retire_ptr_reg + f[RECORD_BITS-1:0];
      flight_valid[f] = ({1'b0, f[RECORD_BITS-1:0]} < rec_count_reg);
      flight_sort[f] = rec_sort_reg[flight_index];
      flight_phase[3*f+:3] = rec_phase_reg[flight_index];
      flight_position[f*POSITION_BITS+:POSITION_BITS] = rec_position_reg[flight_index];
      flight_child[f*POSITION_BITS+:POSITION_BITS] = rec_child_reg[flight_index];
    end
    flight_valid[RECORDS] = s2_valid_reg;
    flight_sort[RECORDS] = s2_sort_reg;
    flight_phase[3*RECORDS+:3] = s2_phase_reg;
    flight_position[RECORDS*POSITION_BITS+:POSITION_BITS] = s2_position_reg;
    flight_child[RECORDS*POSITION_BITS+:POSITION_BITS] = s2_child_reg;
    flight_valid[RECORDS+1] = s1_valid_reg;
    flight_sort[RECORDS+1] = s1_sort_reg;
    flight_phase[3*(RECORDS+1)+:3] = s1_phase_reg;
    flight_position[(RECORDS+1)*POSITION_BITS+:POSITION_BITS] = s1_position_reg;
    flight_child[(RECORDS+1)*POSITION_BITS+:POSITION_BITS] = s1_child_reg;
  end

  // oldest sorting word of the root phase, of the group phase, and of the level phase before this one. A
  // record in write-back no longer bounds the search: its splits have set their search bits, and its table
  // write lands a clock before any read the search can start.
  reg root_pending;
  reg [POSITION_BITS-1:0] root_position;
  reg [POSITION_BITS-1:0] root_child;
  reg group_pending;
  reg [POSITION_BITS-1:0] group_child;
  reg level_pending;
  reg [POSITION_BITS-1:0] level_child;
  always @(*) begin
    root_pending = 1'b0;
    root_position = {POSITION_BITS{1'b0}};
    root_child = {POSITION_BITS{1'b0}};
    group_pending = 1'b0;
    group_child = {POSITION_BITS{1'b0}};
    level_pending = 1'b0;
    level_child = {POSITION_BITS{1'b0}};
    for (f = FLIGHT - 1; f >= 0; f = f - 1) begin
      if (flight_valid[f] && flight_sort[f]) begin
        if (flight_phase[3*f+:3] == PH_ROOT) begin
          root_pending = 1'b1;
          root_position = flight_position[f*POSITION_BITS+:POSITION_BITS];
          root_child = flight_child[f*POSITION_BITS+:POSITION_BITS];
        end
        if (flight_phase[3*f+:3] == PH_GROUP) begin
          group_pending = 1'b1;
          group_child = flight_child[f*POSITION_BITS+:POSITION_BITS];
        end
        if (flight_phase[3*f+:3] == phase_reg - 3'd1) begin
          level_pending = 1'b1;
          level_child = flight_child[f*POSITION_BITS+:POSITION_BITS];
        end
      end
    end
  end

  // A word of a level phase can still be activated by a split in flight from the phase before it,
  // so the search waits at the first word such a split could reach. The group phase rereads root
  // words, so it waits for their write-back.
  reg search_blocked;
  reg search_waits;
  always @(*) begin
    search_blocked = 1'b0;
    search_waits = 1'b0;
    if (sort_reg) begin
      if (phase_reg == PH_GROUP) begin
        search_blocked = root_pending && (candidate >= root_position);
      end else if (phase_reg == PH_LEVEL1) begin
        search_blocked = (root_pending && (candidate >= root_child)) ||
            (group_pending && (candidate >= group_child));
        search_waits = group_pending;
      end else if (phase_reg != PH_ROOT) begin
        search_blocked = level_pending && (candidate >= level_child);
        search_waits = level_pending;
      end
    end
  end

  wire [RECORD_BITS+1:0] occupancy = {1'b0, rec_count_reg} + {{RECORD_BITS{1'b0}}, s1_valid_reg} +
      {{RECORD_BITS{1'b0}}, s2_valid_reg};
  wire search_room = (occupancy < RECORDS);
  wire search_active = (state_reg == ST_RUN) && search_room;
  wire search_take = search_active && candidate_found && !search_blocked;
  wire search_exhausted = search_active && !candidate_found && !search_waits;

  // control
  always @(posedge clk) begin
    if (!rst_n || flush || stop) begin
      state_reg <= ST_IDLE;
      setup_count_reg <= 3'd0;
      plane_reg <= {PLANE_BITS{1'b0}};
      final_reg <= {PLANE_BITS{1'b0}};
      slot_reg <= {SLOT_BITS{1'b0}};
      sort_reg <= 1'b0;
      phase_reg <= PH_ROOT;
      position_reg <= {(POSITION_BITS + 1) {1'b0}};
      done_reg <= 1'b0;
      clear_maps_reg <= 1'b0;
      scan_slot_reg <= {SLOT_BITS{1'b0}};
      scan_block_reg <= {ENTRY_BITS{1'b0}};
      scan_quad_reg <= 2'd0;
    end else begin
      done_reg <= 1'b0;
      clear_maps_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg <= ST_SETUP;
            setup_count_reg <= 3'd0;
            plane_reg <= cfg_n_top - 1'b1;
            final_reg <= cfg_final;
            slot_reg <= {SLOT_BITS{1'b0}};
            sort_reg <= 1'b0;
            phase_reg <= PH_ROOT;
            position_reg <= {(POSITION_BITS + 1) {1'b0}};
            clear_maps_reg <= 1'b1;
          end
        end
        ST_SETUP: begin
          setup_count_reg <= setup_count_reg + 1'b1;
          if (setup_count_reg == SETUP_CYCLES) begin
            scan_slot_reg  <= {SLOT_BITS{1'b0}};
            scan_block_reg <= {ENTRY_BITS{1'b0}};
            scan_quad_reg  <= 2'd0;
            if (cfg_n_top <= cfg_final) begin
              state_reg <= ST_IDLE;
              done_reg  <= 1'b1;
            end else begin
              state_reg <= ST_PRESCAN;
            end
          end
        end
        ST_PRESCAN: begin
          if (scan_slot_done) begin
            scan_block_reg <= {ENTRY_BITS{1'b0}};
            scan_quad_reg  <= 2'd0;
            if (scan_last_slot) state_reg <= ST_PRESCAN_WAIT;
            else scan_slot_reg <= scan_slot_reg + 1'b1;
          end else if (scan_last_quad) begin
            scan_quad_reg  <= 2'd0;
            scan_block_reg <= scan_block_reg + 1'b1;
          end else begin
            scan_quad_reg <= scan_quad_reg + 1'b1;
          end
        end
        ST_PRESCAN_WAIT: begin
          if (pipeline_empty) state_reg <= ST_RUN;
        end
        ST_RUN: begin
          if (search_take) begin
            position_reg <= {1'b0, candidate} + 1'b1;
          end else if (search_exhausted) begin
            position_reg <= {(POSITION_BITS + 1) {1'b0}};
            if (phase_reg != last_phase) begin
              phase_reg <= next_phase;
            end else if (!sort_reg) begin
              sort_reg  <= 1'b1;
              phase_reg <= PH_ROOT;
            end else begin
              state_reg <= ST_DRAIN;
            end
          end
        end
        ST_DRAIN: begin
          if (pipeline_empty && part_room) begin
            sort_reg  <= 1'b0;
            phase_reg <= PH_ROOT;
            if (!last_slot) begin
              slot_reg  <= slot_next;
              state_reg <= ST_RUN;
            end else if (plane_reg == final_reg) begin
              state_reg <= ST_IDLE;
              done_reg  <= 1'b1;
            end else begin
              slot_reg  <= {SLOT_BITS{1'b0}};
              plane_reg <= plane_reg - 1'b1;
              state_reg <= ST_RUN;
            end
          end
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  assign part_end = (state_reg == ST_DRAIN) && pipeline_empty && part_room;
  assign busy = (state_reg != ST_IDLE);
  assign done = done_reg;

  function [COEF_ADDR_BITS-1:0] slot_base;
    input [1:0] slot;
    input [ENTRY_COUNT_BITS-1:0] stride;
    // the product stays inside the bank, so its top bits are always zero
    /* verilator lint_off UNUSEDSIGNAL */
    reg [ENTRY_COUNT_BITS+1:0] product;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      product = {2'b00, stride} * slot;
      slot_base = product[COEF_ADDR_BITS-1:0];
    end
  endfunction

  // geometry of the segment, once per segment
  integer s;
  always @(posedge clk) begin
    if (state_reg == ST_SETUP && setup_count_reg == SETUP_CYCLES - 3'd1) begin
      levels_reg <= levels_now;
      quad_shift_reg <= quad_shift;
      word_shift_reg <= word_shift_now;
      level_masks_reg <= level_masks_now;
      for (s = 0; s < SUBS; s = s + 1) begin
        blocks_reg[s] <= entry_limit[(LANE+LANES*s)*ENTRY_COUNT_BITS+:ENTRY_COUNT_BITS] >> quad_shift;
        coef_base_reg[s] <= slot_base(s[1:0], stride_entries);
      end
    end
  end

  // search maps: group words (root refinement, root sorting, group sorting) and state words
  // (refinement, sorting, written)

  icu_enc_search #(
      .SLOTS(SUBS),
      .SLOT_BITS(SLOT_BITS),
      .POSITION_BITS(POSITION_BITS),
      .MASKS(1)
  ) u_group_search (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear_maps_reg),
      .cfg_masks({CHUNK{1'b1}}),
      .find_kind(group_kind),
      .find_mask(2'd0),
      .find_slot(slot_reg),
      .find_position(position_reg),
      .found(group_found),
      .found_position(group_found_position),
      .lookup_slot(slot_reg),
      .lookup_position(s1_position_reg),
      .lookup_written(unused_group_written),
      .write_valid(wb_group_write_reg),
      .write_slot(wb_slot_reg),
      .write_position(wb_position_reg),
      .write_bits(wb_bits_reg),
      .set_valid(1'b0),
      .set_slot(slot_reg),
      .set_position({POSITION_BITS{1'b0}}),
      .set_mask(4'd0),
      .set_shift(3'd0)
  );

  icu_enc_search #(
      .SLOTS(SUBS),
      .SLOT_BITS(SLOT_BITS),
      .POSITION_BITS(POSITION_BITS),
      .MASKS(3)
  ) u_state_search (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear_maps_reg),
      .cfg_masks(level_masks_reg),
      .find_kind(state_kind),
      .find_mask(state_mask),
      .find_slot(slot_reg),
      .find_position(position_reg),
      .found(state_found),
      .found_position(state_found_position),
      .lookup_slot(slot_reg),
      .lookup_position(s1_position_reg),
      .lookup_written(state_written),
      .write_valid(wb_state_write_reg),
      .write_slot(wb_slot_reg),
      .write_position(wb_position_reg),
      .write_bits(wb_bits_reg),
      .set_valid(set_valid),
      .set_slot(slot_reg),
      .set_position(set_position),
      .set_mask(set_mask),
      .set_shift(set_shift)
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
    else s1_valid_reg <= search_take;
  end

  always @(posedge clk) begin
    s1_sort_reg <= sort_reg;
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
  end

  wire group_read = s1_valid_reg && (s1_phase_reg <= PH_LEVEL1);
  wire state_read = s1_valid_reg && (s1_phase_reg >= PH_LEVEL1);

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
  wire [3:0] s2_exists;
  wire [3:0] s2_elements;
  wire [GROUP_WORD_BITS-1:0] s2_data;
  wire [11:0] s2_bands;

  icu_enc_decode #(
      .ENTRY_BITS(ENTRY_BITS),
      .GROUP_WORD_BITS(GROUP_WORD_BITS),
      .STATE_WORD_BITS(STATE_WORD_BITS)
  ) u_decode (
      .plane(plane_reg),
      .levels(levels_reg),
      .blocks(slot_blocks),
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

  wire [COEF_ADDR_BITS-1:0] s2_position_wide = {{(COEF_ADDR_BITS - POSITION_BITS) {1'b0}}, s2_position_reg};
  wire [COEF_ADDR_BITS-1:0] s2_group_offset = s2_position_wide << ({1'b0, quad_shift_reg} + 4'd2);
  wire [COEF_ADDR_BITS-1:0] s2_level_offset = s2_position_wide << 2;
  wire [COEF_ADDR_BITS-1:0] s2_base = slot_coef_base + ((s2_phase_reg <= PH_GROUP) ? s2_group_offset : s2_level_offset);

  // issue: one coefficient read per clock from the record at the issue pointer
  reg [QUEUE_COUNT_BITS-1:0] credit_count_reg;
  reg [3:0] issued_reg;
  wire dec_load;
  reg [RECORD_BITS:0] unissued_count_reg;
  wire issue_ready = (unissued_count_reg != {(RECORD_BITS + 1) {1'b0}});
  wire [3:0] issue_pending = rec_elements_reg[rec_issue_ptr_reg] & ~issued_reg;
  wire [2:0] issue_phase = rec_phase_reg[rec_issue_ptr_reg];
  wire issue_dummy = (issue_pending == 4'd0);
  wire [1:0] issue_element = issue_pending[0] ? 2'd0 : (issue_pending[1] ? 2'd1 : (issue_pending[2] ? 2'd2 : 2'd3));
  wire [3:0] issue_rest = issue_pending & ~(4'd1 << issue_element);
  wire issue_last = (issue_rest == 4'd0);
  wire issue_makes_element = (issue_phase == PH_GROUP) ? issue_last : !issue_dummy;
  wire credit_ok = (credit_count_reg < QUEUE_DEPTH[QUEUE_COUNT_BITS-1:0]);
  wire issue = (state_reg == ST_RUN || state_reg == ST_DRAIN) && issue_ready &&
      (!issue_makes_element || credit_ok);
  wire [COEF_ADDR_BITS-1:0] issue_stride = (issue_phase <= PH_GROUP) ?
      ({{(COEF_ADDR_BITS - 1) {1'b0}}, 1'b1} << quad_shift_reg) : {{(COEF_ADDR_BITS - 1) {1'b0}}, 1'b1};
  wire [COEF_ADDR_BITS-1:0] issue_address = rec_base_reg[rec_issue_ptr_reg] +
      (issue_element[1] ? (issue_stride << 1) : {COEF_ADDR_BITS{1'b0}}) +
      (issue_element[0] ? issue_stride : {COEF_ADDR_BITS{1'b0}});

  // coefficient port and its fixed-latency return
  reg cr_en_reg;
  reg [COEF_ADDR_BITS-1:0] cr_addr_reg;
  reg [DELAY-1:0] delay_valid_reg;
  reg [DELAY-1:0] delay_scan_reg;
  reg [DELAY-1:0] delay_last_reg;
  reg [DELAY-1:0] delay_read_reg;
  reg [2*DELAY-1:0] delay_element_reg;
  reg [DELAY-1:0] delay_first_reg;
  reg [SLOT_BITS*DELAY-1:0] delay_slot_reg;
  reg [POSITION_BITS*DELAY-1:0] delay_group_reg;

  wire scan_first_of_group = (scan_quad_reg == 2'd0) && (scan_block_reg[1:0] == 2'd0);
  wire [COEF_ADDR_BITS-1:0] scan_address = coef_base_reg[scan_slot_reg] +
      ({{(COEF_ADDR_BITS - ENTRY_BITS) {1'b0}}, scan_block_reg} << quad_shift_reg) +
      {{(COEF_ADDR_BITS - 2) {1'b0}}, scan_quad_reg};
  wire [POSITION_BITS-1:0] scan_group = scan_block_reg[ENTRY_BITS-1:2];

  always @(posedge clk) begin
    if (clear_pipeline) begin
      cr_en_reg <= 1'b0;
      delay_valid_reg <= {DELAY{1'b0}};
    end else begin
      cr_en_reg <= scan_issue || (issue && !issue_dummy);
      delay_valid_reg <= {delay_valid_reg[DELAY-2:0], scan_issue || issue};
    end
  end

  always @(posedge clk) begin
    cr_addr_reg <= scan_issue ? scan_address : issue_address;
    delay_scan_reg <= {delay_scan_reg[DELAY-2:0], scan_issue};
    delay_last_reg <= {delay_last_reg[DELAY-2:0], scan_issue ? scan_last_of_group : issue_last};
    delay_read_reg <= {delay_read_reg[DELAY-2:0], scan_issue || !issue_dummy};
    delay_element_reg <= {delay_element_reg[2*DELAY-3:0], scan_issue ? scan_quad_reg : issue_element};
    delay_first_reg <= {delay_first_reg[DELAY-2:0], scan_first_of_group};
    delay_slot_reg <= {delay_slot_reg[SLOT_BITS*(DELAY-1)-1:0], scan_slot_reg};
    delay_group_reg <= {delay_group_reg[POSITION_BITS*(DELAY-1)-1:0], scan_group};
  end

  assign cr_en   = cr_en_reg;
  assign cr_addr = cr_addr_reg;

  always @(posedge clk) begin
    if (clear_pipeline) begin
      rec_issue_ptr_reg <= {RECORD_BITS{1'b0}};
      issued_reg <= 4'd0;
      unissued_count_reg <= {(RECORD_BITS + 1) {1'b0}};
    end else begin
      if (issue && issue_last) begin
        rec_issue_ptr_reg <= rec_issue_ptr_reg + 1'b1;
        issued_reg <= 4'd0;
      end else if (issue) begin
        issued_reg <= issued_reg | (4'd1 << issue_element);
      end
      if (s2_valid_reg && !(issue && issue_last)) unissued_count_reg <= unissued_count_reg + 1'b1;
      else if (!s2_valid_reg && issue && issue_last) unissued_count_reg <= unissued_count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (clear_pipeline) credit_count_reg <= {QUEUE_COUNT_BITS{1'b0}};
    else
      credit_count_reg <= credit_count_reg + {{(QUEUE_COUNT_BITS - 1) {1'b0}}, issue && issue_makes_element} -
          {{(QUEUE_COUNT_BITS - 1) {1'b0}}, dec_load};
  end

  // arrival
  wire arrive = delay_valid_reg[DELAY-1];
  wire arrive_scan = arrive && delay_scan_reg[DELAY-1];
  wire arrive_run = arrive && !delay_scan_reg[DELAY-1];
  wire arrive_last = delay_last_reg[DELAY-1];
  wire arrive_read = delay_read_reg[DELAY-1];
  wire [1:0] arrive_element = delay_element_reg[2*DELAY-1-:2];
  wire arrive_first = delay_first_reg[DELAY-1];
  wire [SLOT_BITS-1:0] arrive_slot = delay_slot_reg[SLOT_BITS*DELAY-1-:SLOT_BITS];
  wire [POSITION_BITS-1:0] arrive_group = delay_group_reg[POSITION_BITS*DELAY-1-:POSITION_BITS];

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

  // prescan: gd and gg of each band, gathered over the blocks of a group
  wire [14:0] root_bitlen;
  integer b;
  reg [14:0] scan_gd_reg;
  reg [14:0] scan_gg_reg;
  reg [14:0] scan_gd_next;
  reg [14:0] scan_gg_next;
  always @(*) begin
    scan_gd_next = arrive_first ? 15'd0 : scan_gd_reg;
    scan_gg_next = arrive_first ? 15'd0 : scan_gg_reg;
    for (b = 1; b < 4; b = b + 1) begin
      if (arrive_element == 2'd0) begin
        if (root_bitlen[5*(b-1)+:5] > scan_gd_next[5*(b-1)+:5]) scan_gd_next[5*(b-1)+:5] = root_bitlen[5*(b-1)+:5];
      end else if (arrive_element == b[1:0]) begin
        if (cr_dmax > scan_gd_next[5*(b-1)+:5]) scan_gd_next[5*(b-1)+:5] = cr_dmax;
        if (cr_dmax > scan_gg_next[5*(b-1)+:5]) scan_gg_next[5*(b-1)+:5] = cr_dmax;
      end
    end
  end

  always @(posedge clk) begin
    if (arrive_scan) begin
      scan_gd_reg <= scan_gd_next;
      scan_gg_reg <= scan_gg_next;
    end
  end

  // visit of the arriving element against the oldest record
  wire [RECORD_BITS-1:0] head = rec_retire_ptr_reg;
  wire head_sort = rec_sort_reg[head];
  wire [2:0] head_phase = rec_phase_reg[head];
  wire [GROUP_WORD_BITS-1:0] head_data = rec_data_reg[head];
  wire [3:0] head_exists = rec_exists_reg[head];
  wire [11:0] head_bands = rec_bands_reg[head];
  wire [23:0] head_tests = rec_tests_reg[head];
  wire head_grandchildren = rec_grandchildren_reg[head];
  wire [GROUP_WORD_BITS-1:0] visit_data;
  wire [23:0] visit_tests;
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
      .plane(plane_reg),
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

  // records: push at S2, patch at arrival, retire with the last element
  wire record_push = s2_valid_reg;
  wire record_retire = arrive_run && arrive_last;
  always @(posedge clk) begin
    if (clear_pipeline) begin
      rec_write_ptr_reg <= {RECORD_BITS{1'b0}};
      rec_retire_ptr_reg <= {RECORD_BITS{1'b0}};
      rec_count_reg <= {(RECORD_BITS + 1) {1'b0}};
    end else begin
      if (record_push) rec_write_ptr_reg <= rec_write_ptr_reg + 1'b1;
      if (record_retire) rec_retire_ptr_reg <= rec_retire_ptr_reg + 1'b1;
      if (record_push && !record_retire) rec_count_reg <= rec_count_reg + 1'b1;
      else if (record_retire && !record_push) rec_count_reg <= rec_count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (arrive_run) begin
      rec_data_reg[head]  <= visit_data;
      rec_tests_reg[head] <= visit_tests;
    end
    if (record_push) begin
      rec_sort_reg[rec_write_ptr_reg] <= s2_sort_reg;
      rec_phase_reg[rec_write_ptr_reg] <= s2_phase_reg;
      rec_position_reg[rec_write_ptr_reg] <= s2_position_reg;
      rec_child_reg[rec_write_ptr_reg] <= s2_child_reg;
      rec_grandchildren_reg[rec_write_ptr_reg] <= s2_grandchildren_reg;
      rec_data_reg[rec_write_ptr_reg] <= s2_data;
      rec_elements_reg[rec_write_ptr_reg] <= s2_elements;
      rec_exists_reg[rec_write_ptr_reg] <= s2_exists;
      rec_base_reg[rec_write_ptr_reg] <= s2_base;
      rec_bands_reg[rec_write_ptr_reg] <= s2_bands;
      rec_tests_reg[rec_write_ptr_reg] <= 24'd0;
    end
  end

  // write-back and search-map updates
  wire [GROUP_WORD_BITS-1:0] scan_word = {
    scan_gg_next, scan_gd_next, {3{SET_TYPE_A}}, 16'd0
  };
  wire [POSITION_BITS-1:0] split_child = rec_child_reg[head] + {{(POSITION_BITS - 2) {1'b0}}, arrive_element};
  wire [POSITION_BITS-1:0] band_child = rec_position_reg[head] << (word_shift_reg + 3'd2);

  always @(posedge clk) begin
    if (clear_pipeline) begin
      wb_valid_reg <= 1'b0;
      wb_group_write_reg <= 1'b0;
      wb_state_write_reg <= 1'b0;
    end else begin
      wb_valid_reg <= record_retire;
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

  always @(posedge clk) begin
    if (arrive_scan) begin
      wb_slot_reg <= arrive_slot;
      wb_position_reg <= arrive_group;
      wb_data_reg <= scan_word;
      wb_bits_reg <= 3'b110;
    end else begin
      wb_slot_reg <= slot_reg;
      wb_position_reg <= rec_position_reg[head];
      wb_data_reg <= visit_data;
      wb_bits_reg <= visit_word_bits;
    end
  end

  // decisions, bit packing and the lane buffer
  wire queue_push = arrive_run && visit_element;
  wire dec_busy;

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
      .visit_slots(visit_slots),
      .visit_bits(visit_bits),
      .visit_pairs(visit_pairs),
      .visit_signs(visit_signs),
      .dec_load(dec_load),
      .dec_busy(dec_busy),
      .part_end(part_end),
      .part_room(part_room),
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
      !wb_valid_reg && !wb_group_write_reg && (delay_valid_reg == {DELAY{1'b0}}) &&
      (credit_count_reg == {QUEUE_COUNT_BITS{1'b0}}) && !dec_busy;


endmodule
