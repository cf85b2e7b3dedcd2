`include "icu_defs.vh"

module icu_enc_table_formal #(
    parameter LANES = 4,
    parameter LANE = 0,
    parameter MAX_COLUMNS = 64,
    parameter SAMPLE_BITS = 12,
    parameter QUAD_BITS = 4 * (SAMPLE_BITS + 6),
    parameter BUFFER_WORDS = 1 << $clog2(MAX_COLUMNS * 19 / 64 * (4 / LANES) + 64),
    parameter BUFFER_ADDR_BITS = $clog2(BUFFER_WORDS),
    parameter COEF_ADDR_BITS = $clog2(8 * MAX_COLUMNS / LANES),
    parameter LENGTH_BITS = $clog2(MAX_COLUMNS * 19),
    parameter SHORT_SEGMENT = 0
) (
    input wire clk,

    // everything else is free
    input wire start,
    input wire flush,
    input wire stop,
    input wire [`ICU_PLANE_BITS-1:0] cfg_n_top,
    input wire [`ICU_PLANE_BITS-1:0] cfg_final,
    input wire [QUAD_BITS-1:0] cr_quad,
    input wire [`ICU_PLANE_BITS-1:0] cr_dmax,
    input wire [`ICU_PLANE_BITS-1:0] cr_gmax,
    input wire cr_corr,
    input wire cr_uncorr,
    input wire part_ready,
    input wire buffer_read_enable,
    input wire [BUFFER_ADDR_BITS-1:0] buffer_read_address,
    input wire [BUFFER_ADDR_BITS:0] buffer_release
);

  localparam SUBS = 4 / LANES;
  localparam ENTRY_BITS = $clog2(2 * MAX_COLUMNS);
  localparam POSITION_BITS = ENTRY_BITS - 2;
  localparam TABLE_BITS = POSITION_BITS + ((SUBS > 1) ? $clog2(SUBS) : 0);
  localparam WORDS = 1 << TABLE_BITS;
  localparam CHUNK_BITS = (POSITION_BITS < 6) ? POSITION_BITS : 6;
  localparam CHUNK = 1 << CHUNK_BITS;
  localparam RECORDS = 8;
  localparam DELAY = 4;
  localparam GROUP_WORD_BITS = 52;
  localparam STATE_WORD_BITS = 24;
  localparam [2:0] PH_ROOT = 3'd0;
  localparam [2:0] PH_GROUP = 3'd1;
  localparam [2:0] PH_LEVEL1 = 3'd2;
  localparam [2:0] ST_RUN = 3'd4;
  localparam [2:0] ST_DRAIN = 3'd5;

  reg reset_done = 1'b0;
  always @(posedge clk) reset_done <= 1'b1;
  wire rst_n = reset_done;

  // segment geometry, free at the start and then held
  reg [`ICU_WIDTH_BITS-1:0] cfg_width;
  reg [2:0] cfg_levels;
  always @(posedge clk) begin
    cfg_width  <= cfg_width;
    cfg_levels <= cfg_levels;
  end

  wire busy;
  wire done;
  wire cr_en;
  wire [COEF_ADDR_BITS-1:0] cr_addr;
  wire ecc_corrected;
  wire ecc_uncorrectable;
  wire part_valid;
  wire [LENGTH_BITS-1:0] part_bits;
  wire [BUFFER_ADDR_BITS:0] part_progress;
  wire [63:0] buffer_read_data;

  always @(*) begin
    assume (cfg_width[3:0] == 4'd0 && cfg_width >= 12'd16 && cfg_width <= MAX_COLUMNS);
    assume (cfg_levels >= 3'd1 && cfg_levels <= 3'd4);
    if (start) assume (!busy);
  end

  // the cover task codes one short segment without stalls, to reach a re-read in few clocks
  always @(*) begin
    if (SHORT_SEGMENT != 0) begin
      assume (cfg_width == 12'd16 && cfg_levels == 3'd4 && cfg_n_top == 5'd3 && cfg_final == 5'd0);
      assume (!flush && !stop && part_ready && !cr_corr && !cr_uncorr);
    end
  end

  icu_enc_lane #(
      .LANES(LANES),
      .LANE(LANE),
      .MAX_COLUMNS(MAX_COLUMNS),
      .SAMPLE_BITS(SAMPLE_BITS)
  ) u_lane (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .flush(flush),
      .stop(stop),
      .cfg_width(cfg_width),
      .cfg_levels(cfg_levels),
      .cfg_n_top(cfg_n_top),
      .cfg_final(cfg_final),
      .busy(busy),
      .done(done),
      .cr_en(cr_en),
      .cr_addr(cr_addr),
      .cr_quad(cr_quad),
      .cr_dmax(cr_dmax),
      .cr_gmax(cr_gmax),
      .cr_corr(cr_corr),
      .cr_uncorr(cr_uncorr),
      .ecc_corrected(ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable),
      .part_valid(part_valid),
      .part_ready(part_ready),
      .part_bits(part_bits),
      .part_progress(part_progress),
      .buffer_read_enable(buffer_read_enable),
      .buffer_read_address(buffer_read_address),
      .buffer_read_data(buffer_read_data),
      .buffer_release(buffer_release)
  );

  // tracked word of both tables: last word written to it in this segment
  reg [TABLE_BITS-1:0] tracked_reg;
  always @(posedge clk) tracked_reg <= tracked_reg;

  wire group_write = u_lane.wb_group_write_reg && (u_lane.group_write_address == tracked_reg);
  wire state_write = u_lane.wb_state_write_reg && (u_lane.group_write_address == tracked_reg);
  reg group_written_reg;
  reg state_written_reg;
  reg [GROUP_WORD_BITS-1:0] group_shadow_reg;
  reg [STATE_WORD_BITS-1:0] state_shadow_reg;

  // a segment starts where the control takes the start, since a flush or stop in the same clock wins
  wire segment_start = start && !flush && !stop;
  always @(posedge clk) begin
    if (!rst_n || segment_start) begin
      group_written_reg <= 1'b0;
      state_written_reg <= 1'b0;
    end else begin
      if (group_write) group_written_reg <= 1'b1;
      if (state_write) state_written_reg <= 1'b1;
    end
    if (group_write) group_shadow_reg <= u_lane.wb_data_reg;
    if (state_write) state_shadow_reg <= u_lane.wb_data_reg[STATE_WORD_BITS-1:0];
  end

  // the word each read of the tracked word must return
  reg group_expect_valid_reg;
  reg state_expect_valid_reg;
  reg group_expect_written_reg;
  reg state_expect_written_reg;
  reg [GROUP_WORD_BITS-1:0] group_expect_reg;
  reg [STATE_WORD_BITS-1:0] state_expect_reg;
  always @(posedge clk) begin
    group_expect_valid_reg <= u_lane.group_read && (u_lane.s1_group_address_reg == tracked_reg) &&
        !u_lane.clear_pipeline;
    state_expect_valid_reg <= u_lane.state_read && (u_lane.s1_state_address_reg == tracked_reg) &&
        !u_lane.clear_pipeline;
    group_expect_written_reg <= group_written_reg;
    state_expect_written_reg <= state_written_reg;
    group_expect_reg <= group_shadow_reg;
    state_expect_reg <= state_shadow_reg;
  end

  wire running = rst_n && !flush && !stop && !start;

  // table coherence
  always @(*) begin
    if (running && u_lane.s2_valid_reg && group_expect_valid_reg && group_expect_written_reg)
      assert (u_lane.group_read_word == group_expect_reg);
    if (running && u_lane.s2_valid_reg && state_expect_valid_reg) begin
      assert (u_lane.s2_word_valid_reg == state_expect_written_reg);
      if (state_expect_written_reg) assert (u_lane.state_read_word == state_expect_reg);
    end
  end

  // re-read of a written group word
  always @(*) begin
    if (running) cover (u_lane.s2_valid_reg && group_expect_valid_reg && group_expect_written_reg);
  end

  // strengthening: the tracked word in each RAM and in the written map of the state search
  always @(*) begin
    if (rst_n) begin
      if (group_written_reg) assert (u_lane.u_group_ram.mem_reg[tracked_reg] == group_shadow_reg);
      if (state_written_reg) assert (u_lane.u_state_ram.mem_reg[tracked_reg] == state_shadow_reg);
      if (u_lane.wb_state_write_reg) assert (u_lane.wb_bits_reg[2]);
      if (u_lane.clear_maps_reg)
        assert (!state_written_reg);
        else assert (u_lane.u_search.written_reg[tracked_reg] == state_written_reg);
    end
  end

  // strengthening: records, the delay line and the write-back stage
  reg wb_scan_reg;
  always @(posedge clk) wb_scan_reg <= u_lane.arrive_scan;

  wire [2:0] control_state = u_lane.state_reg;
  wire coding = (control_state == ST_RUN) || (control_state == ST_DRAIN);
  wire [3:0] count = u_lane.u_records.rec_count_reg;
  wire [3:0] unissued = u_lane.u_records.unissued_count_reg;
  wire [2:0] retire_pointer = u_lane.u_records.rec_retire_ptr_reg;
  wire [DELAY-1:0] delay_valid = u_lane.u_records.delay_valid_reg;
  wire [DELAY-1:0] delay_scan = u_lane.u_records.delay_scan_reg;
  wire [DELAY-1:0] delay_last = u_lane.u_records.delay_last_reg;
  wire [DELAY-1:0] run_lasts = delay_valid & ~delay_scan & delay_last;
  wire [3:0] pending_lasts = {3'd0, run_lasts[0]} + {3'd0, run_lasts[1]} + {3'd0, run_lasts[2]} +
      {3'd0, run_lasts[3]};

  integer delay_index;
  always @(*) begin
    if (rst_n) begin
      assert (count <= RECORDS);
      assert (unissued <= count);
      assert (u_lane.u_records.rec_write_ptr_reg == retire_pointer + count[2:0]);
      assert (u_lane.u_records.rec_issue_ptr_reg == retire_pointer + count[2:0] - unissued[2:0]);
      if (coding) begin
        assert ((delay_valid & delay_scan) == {DELAY{1'b0}});
        assert (!(u_lane.wb_group_write_reg && wb_scan_reg));
        assert (pending_lasts == count - unissued);
        if ((delay_valid & ~delay_scan) != {DELAY{1'b0}}) assert (count != 4'd0);
        for (delay_index = 0; delay_index < DELAY; delay_index = delay_index + 1) begin
          if (delay_valid[delay_index] && !delay_scan[delay_index] && !delay_last[delay_index])
            assert (unissued != 4'd0 || (run_lasts & ~({DELAY{1'b1}} << delay_index)) != {DELAY{1'b0}});
        end
      end else begin
        assert (count == 4'd0 && !u_lane.s1_valid_reg && !u_lane.s2_valid_reg);
        assert ((delay_valid & ~delay_scan) == {DELAY{1'b0}});
        assert (!u_lane.wb_state_write_reg && !(u_lane.wb_group_write_reg && !wb_scan_reg));
      end
    end
  end

  // strengthening: level masks are disjoint, and a sorting word still to be written back lies behind the
  // search in its own part, or in the part before while the search has not passed its phase
  wire [3*CHUNK-1:0] masks = u_lane.level_masks_reg;
  wire configured = (control_state >= 3'd2 && control_state <= ST_DRAIN) ||
      (control_state == 3'd1 && u_lane.u_control.setup_count_reg == 3'd4);
  wire [2:0] levels = u_lane.levels_reg;
  wire [2:0] last_phase = (levels >= 3'd2) ? levels : (u_lane.sort_reg ? PH_GROUP : PH_ROOT);
  integer bit_index;
  always @(*) begin
    if (rst_n && configured) begin
      for (bit_index = 0; bit_index < CHUNK; bit_index = bit_index + 1) begin
        assert ({1'b0, masks[bit_index]} + {1'b0, masks[CHUNK+bit_index]} + {1'b0, masks[2*CHUNK+bit_index]} <= 2'd1);
      end
      assert (levels >= 3'd1 && levels <= 3'd4);
    end
    if (rst_n) assert (u_lane.phase_reg <= 3'd4);
    if (rst_n && !(control_state == ST_RUN))
      assert (u_lane.phase_reg == PH_ROOT && !u_lane.sort_reg);
    if (rst_n && coding)
      assert (u_lane.phase_reg <= last_phase && (u_lane.phase_reg != PH_GROUP || u_lane.sort_reg));
  end

  function automatic item_ok;
    input sort;
    input [2:0] phase;
    input [POSITION_BITS-1:0] position;
    input part;
    reg [POSITION_BITS:0] here;
    reg [2:0] phase_now;
    begin
      here = u_lane.position_reg;
      phase_now = u_lane.phase_reg;
      item_ok = 1'b1;
      if (sort) begin
        if (phase > 3'd4) item_ok = 1'b0;
        if (phase > ((levels >= 3'd2) ? levels : PH_GROUP)) item_ok = 1'b0;
        if (phase >= PH_LEVEL1 && !masks[(phase-3'd2)*CHUNK+position[CHUNK_BITS-1:0]])
          item_ok = 1'b0;
        if (part == u_lane.part_reg) begin
          if (!u_lane.sort_reg) item_ok = 1'b0;
          if (phase > phase_now) item_ok = 1'b0;
          if (phase == phase_now && {1'b0, position} >= here) item_ok = 1'b0;
        end else begin
          if (u_lane.sort_reg) item_ok = 1'b0;
          if (phase <= PH_GROUP && phase_now != PH_ROOT) item_ok = 1'b0;
          if (phase >= PH_LEVEL1 && phase_now > phase) item_ok = 1'b0;
        end
      end
    end
  endfunction

  genvar record;
  generate
    for (record = 0; record < RECORDS; record = record + 1) begin : g_record
      wire [2:0] age = record[2:0] - retire_pointer;
      wire held = ({1'b0, age} < count);
      always @(*) begin
        if (rst_n && held) assert (u_lane.u_records.rec_slot_reg[record] < SUBS);
        if (rst_n && coding && held)
          assert (item_ok(
              u_lane.u_records.rec_sort_reg[record],
              u_lane.u_records.rec_phase_reg[record],
              u_lane.u_records.rec_position_reg[record],
              u_lane.u_records.rec_part_reg[record]
          ));
      end
    end
  endgenerate

  always @(*) begin
    if (rst_n) begin
      assert (u_lane.slot_reg < SUBS);
      if (u_lane.s1_valid_reg) assert (u_lane.s1_slot_reg < SUBS);
      if (u_lane.s2_valid_reg) assert (u_lane.s2_slot_reg < SUBS);
      if (u_lane.wb_state_write_reg || (u_lane.wb_group_write_reg && !wb_scan_reg))
        assert (u_lane.wb_slot_reg < SUBS);
    end
    if (rst_n && coding) begin
      if (u_lane.s1_valid_reg)
        assert (item_ok(
            u_lane.s1_sort_reg, u_lane.s1_phase_reg, u_lane.s1_position_reg, u_lane.s1_part_reg
        ));
      if (u_lane.s2_valid_reg)
        assert (item_ok(
            u_lane.s2_sort_reg, u_lane.s2_phase_reg, u_lane.s2_position_reg, u_lane.s2_part_reg
        ));
      if (u_lane.wb_group_write_reg || u_lane.wb_state_write_reg)
        assert (item_ok(1'b1, u_lane.wb_phase_reg, u_lane.wb_position_reg, u_lane.wb_part_reg));
    end
  end

  // activation of the tracked word by the split of its parent entry
  wire [TABLE_BITS-1:0] set_address = (SUBS > 1) ? {u_lane.head_slot, u_lane.set_position} : u_lane.set_position;
  reg activated_reg;
  always @(posedge clk) begin
    if (!rst_n || segment_start) activated_reg <= 1'b0;
    else if (u_lane.set_valid && u_lane.head_phase >= PH_LEVEL1 && set_address == tracked_reg)
      activated_reg <= 1'b1;
  end

  reg state_expect_activated_reg;
  always @(posedge clk) state_expect_activated_reg <= activated_reg;

  // a word below level 1 is taken as its initial word only after its parent split
  always @(*) begin
    if (running && u_lane.s2_valid_reg && state_expect_valid_reg && u_lane.s2_phase_reg > PH_LEVEL1 &&
        !u_lane.s2_word_valid_reg)
      assert (state_expect_activated_reg);
  end

  // strengthening: the level masks follow the word shift, and the search bits of a word below level 1
  // that was not written come from a split
  wire [2:0] word_shift = u_lane.word_shift_reg;
  wire [POSITION_BITS-1:0] word_offset = tracked_reg[POSITION_BITS-1:0] & ~({POSITION_BITS{1'b1}} << word_shift);
  wire below_level1 = (word_offset != 0);
  integer mask_index;
  integer copy;
  integer entry;
  integer unready;
  reg fetched_reg;
  always @(posedge clk) fetched_reg <= u_lane.u_search.fetch_issue;
  integer target;

  // The tracked word's search bits as the search holds them: in both copies of its map word once the word
  // has been written in the segment, in the last word written, in the merge stage, in the sets written back
  // and held, and in the queued chunks. The harness sizes give one chunk, so every chunk names the word.
  localparam QUEUE = 6;
  wire [CHUNK_BITS-1:0] tracked_bit = tracked_reg[CHUNK_BITS-1:0];
  wire map_stored = u_lane.u_search.state_stored_reg[0];
  wire [2*CHUNK-1:0] map_words[0:1];
  assign map_words[0] = u_lane.u_search.u_state_fetch_ram.mem_reg[0];
  assign map_words[1] = u_lane.u_search.u_state_merge_ram.mem_reg[0];
  wire map_last = u_lane.u_search.state_last_valid_reg;
  wire map_merge = u_lane.u_search.state_merge_valid_reg;
  reg wb_set_hit;
  reg held_set_hit;
  reg [POSITION_BITS-1:0] wb_target;
  reg [POSITION_BITS-1:0] held_target;
  always @(*) begin
    wb_set_hit   = 1'b0;
    held_set_hit = 1'b0;
    for (target = 0; target < 4; target = target + 1) begin
      // the search takes a target's bit within its chunk, so the sums wrap as there
      wb_target = u_lane.wb_set_position_reg + (target[POSITION_BITS-1:0] << u_lane.wb_set_shift_reg);
      held_target = u_lane.head_child + target[POSITION_BITS-1:0];
      if (u_lane.wb_set_valid_reg && u_lane.wb_set_mask_reg[target] && wb_target == tracked_reg[POSITION_BITS-1:0])
        wb_set_hit = 1'b1;
      if (u_lane.held_splits_reg[target] && held_target == tracked_reg[POSITION_BITS-1:0]) held_set_hit = 1'b1;
    end
  end

  always @(*) begin
    if (rst_n && configured) begin
      assert (word_shift <= 3'd4);
      for (mask_index = 0; mask_index < CHUNK; mask_index = mask_index + 1) begin
        assert (masks[mask_index] == ((mask_index & ((1 << word_shift) - 1)) == 0));
      end
    end
    assert (SUBS == 1 && POSITION_BITS == CHUNK_BITS);
    if (rst_n && !u_lane.clear_maps_reg && !state_written_reg) begin
      for (copy = 0; copy < 2; copy = copy + 1) begin
        if (map_stored) begin
          assert (!map_words[copy][tracked_bit]);
          if (below_level1 && map_words[copy][CHUNK+tracked_bit]) assert (activated_reg);
        end
      end
      if (map_last) begin
        assert (!u_lane.u_search.state_last_word_reg[tracked_bit]);
        if (below_level1 && u_lane.u_search.state_last_word_reg[CHUNK+tracked_bit]) assert (activated_reg);
      end
      if (map_merge) begin
        assert (!(u_lane.u_search.state_merge_write_reg && u_lane.u_search.state_merge_bit_reg == tracked_bit));
        if (below_level1 && u_lane.u_search.state_merge_sets_reg[tracked_bit]) assert (activated_reg);
      end
      if (below_level1 && wb_set_hit) assert (activated_reg);
      if (below_level1 && held_set_hit) assert (activated_reg);
      for (entry = 0; entry < QUEUE; entry = entry + 1) begin
        if (u_lane.u_search.entry_valid_reg[entry] && u_lane.u_search.entry_phase_reg[entry] >= PH_LEVEL1 &&
            u_lane.u_search.entry_bits_reg[entry][tracked_bit]) begin
          if (!u_lane.u_search.entry_sort_reg[entry]) assert (1'b0);
          else if (below_level1) assert (activated_reg);
        end
      end
    end
    if (rst_n && u_lane.clear_maps_reg) begin
      assert (!activated_reg && control_state == 3'd1);
      assert (!u_lane.wb_set_valid_reg && !u_lane.wb_state_write_reg && u_lane.held_splits_reg == 4'd0);
      assert (!u_lane.u_search.state_merge_valid_reg && !u_lane.u_search.state_last_valid_reg);
    end

    // a queued chunk not yet captured was read in the clock before, as the capture stage names it
    unready = 0;
    for (entry = 0; entry < QUEUE; entry = entry + 1) begin
      if (rst_n && u_lane.u_search.entry_valid_reg[entry] && !u_lane.u_search.entry_ready_reg[entry]) begin
        unready = unready + 1;
        assert (fetched_reg);
        assert (u_lane.u_search.capture_group_reg == (u_lane.u_search.entry_phase_reg[entry] <= PH_GROUP));
        if (u_lane.u_search.entry_phase_reg[entry] >= PH_LEVEL1) begin
          assert (u_lane.u_search.capture_kind_reg[0] == u_lane.u_search.entry_sort_reg[entry]);
          assert (u_lane.u_search.capture_level_reg == u_lane.u_search.entry_phase_reg[entry][1:0] - 2'd2);
        end
      end
    end
    if (rst_n) assert (unready <= 1);

    // splits held for the write-back belong to the oldest record, a sorting record of a level phase
    if (rst_n && u_lane.held_splits_reg != 4'd0)
      assert (count != 4'd0 && u_lane.head_sort && u_lane.head_phase >= PH_LEVEL1 && coding);

    // queued level chunks hold only words of their entry group, and the queue is empty while a segment is set up
    if (rst_n && control_state == 3'd1) assert (u_lane.u_search.entry_valid_reg == {QUEUE{1'b0}});
    if (rst_n && control_state == 3'd1)
      assert (u_lane.u_search.fetch_phase_reg == PH_ROOT && !u_lane.u_search.fetch_sort_reg &&
              !u_lane.u_search.fetch_ahead_reg);
    if (rst_n && configured) begin
      assert (u_lane.u_search.fetch_phase_reg <= ((levels >= 3'd2) ? levels :
              (u_lane.u_search.fetch_sort_reg ? PH_GROUP : PH_ROOT)));
      assert (u_lane.u_search.fetch_phase_reg != PH_GROUP || u_lane.u_search.fetch_sort_reg);
      for (entry = 0; entry < QUEUE; entry = entry + 1) begin
        if (u_lane.u_search.entry_valid_reg[entry]) begin
          assert (u_lane.u_search.entry_index_reg[entry] == 1'b0);
          assert (u_lane.u_search.entry_phase_reg[entry] <= ((levels >= 3'd2) ? levels :
                  (u_lane.u_search.entry_sort_reg[entry] ? PH_GROUP : PH_ROOT)));
          assert (u_lane.u_search.entry_phase_reg[entry] != PH_GROUP || u_lane.u_search.entry_sort_reg[entry]);
        end
      end
    end
    if (rst_n) begin
      assert (u_lane.u_search.count_reg <= QUEUE);
      assert (u_lane.u_search.entry_valid_reg == ~({QUEUE{1'b1}} << u_lane.u_search.count_reg));
    end
    for (entry = 0; entry < QUEUE; entry = entry + 1) begin
      if (rst_n && configured && u_lane.u_search.entry_valid_reg[entry] &&
          u_lane.u_search.entry_phase_reg[entry] >= PH_LEVEL1)
        assert ((u_lane.u_search.entry_bits_reg[entry] &
                 ~masks[(u_lane.u_search.entry_phase_reg[entry]-3'd2)*CHUNK+:CHUNK]) == {CHUNK{1'b0}});
    end
    if (rst_n && control_state == 3'd1 && !u_lane.clear_maps_reg) assert (!activated_reg && !map_stored);
    if (rst_n && coding && u_lane.s1_valid_reg && u_lane.state_read && u_lane.s1_state_address_reg == tracked_reg &&
        u_lane.s1_phase_reg > PH_LEVEL1 && !state_written_reg)
      assert (activated_reg);
  end

endmodule
