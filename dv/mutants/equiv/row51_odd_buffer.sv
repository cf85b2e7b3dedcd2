`include "icu_defs.vh"

module row51_odd_buffer #(
    parameter MAX_COLUMNS = 2048,
    parameter SAMPLE_BITS = 16,
    parameter FIRST_LEVEL = 1,
    parameter CONTEXTS = 1,
    parameter CONTEXT_BITS = 1,
    parameter ISSUE_INTERVAL = 1,
    parameter BYPASS = 0,
    parameter UNIT = 0,
    parameter COEF_BITS = SAMPLE_BITS + 6,
    parameter LL_BITS = SAMPLE_BITS + 9
) (
    input wire clk,
    input wire rst_n,

    input wire                       start,
    input wire                       flush,
    input wire [`ICU_WIDTH_BITS-1:0] cfg_width,
    input wire [                2:0] cfg_levels,
    input wire                       cfg_filter,

    input wire [            CONTEXTS-1:0] word_valid,
    input wire [CONTEXTS*4*COEF_BITS-1:0] word_data,
    input wire [            CONTEXTS-1:0] low_valid,
    input wire [     CONTEXTS*LL_BITS-1:0] low_data,
    input wire [            CONTEXTS-1:0] pair_ok,
    input wire                            emit_credit
);

  `include "icu_inv_kind.vh"

  localparam NODE_BITS = SAMPLE_BITS + 15;
  localparam N = NODE_BITS;
  localparam PAIR_BITS = 2 * N;
  localparam WORD_BITS = `ICU_WIDTH_BITS - FIRST_LEVEL;
  localparam ADDR_BITS = $clog2(MAX_COLUMNS >> FIRST_LEVEL);
  localparam PASS_BITS = 6;
  localparam KIND_BITS = 11;
  localparam LAST_STAGE = 19;
  localparam BUFFERS = 5;
  localparam ODD = 4;

  // gold and mutant on the same inputs
  wire [CONTEXTS-1:0] gold_word_take, gate_word_take;
  wire [CONTEXTS-1:0] gold_low_take, gate_low_take;
  wire [2*CONTEXTS-1:0] gold_need_rows, gate_need_rows;
  wire [CONTEXTS-1:0] gold_need_room, gate_need_room;
  wire gold_pair_start, gate_pair_start;
  wire [CONTEXT_BITS-1:0] gold_pair_context, gate_pair_context;
  wire gold_pair_emits, gate_pair_emits;
  wire gold_emit_issue, gate_emit_issue;
  wire gold_out_valid, gate_out_valid;
  wire gold_out_last, gate_out_last;
  wire [CONTEXT_BITS-1:0] gold_out_context, gate_out_context;
  wire [2*N-1:0] gold_out_data, gate_out_data;

  icu_inv_engine #(
      .MAX_COLUMNS   (MAX_COLUMNS),
      .SAMPLE_BITS   (SAMPLE_BITS),
      .COEF_BITS     (COEF_BITS),
      .NODE_BITS     (NODE_BITS),
      .LL_BITS       (LL_BITS),
      .FIRST_LEVEL   (FIRST_LEVEL),
      .CONTEXTS      (CONTEXTS),
      .CONTEXT_BITS  (CONTEXT_BITS),
      .ISSUE_INTERVAL(ISSUE_INTERVAL),
      .BYPASS        (BYPASS)
  ) u_gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .flush       (flush),
      .cfg_width   (cfg_width),
      .cfg_levels  (cfg_levels),
      .cfg_filter  (cfg_filter),
      .word_valid  (word_valid),
      .word_take   (gold_word_take),
      .word_data   (word_data),
      .low_valid   (low_valid),
      .low_take    (gold_low_take),
      .low_data    (low_data),
      .pair_ok     (pair_ok),
      .need_rows   (gold_need_rows),
      .need_room   (gold_need_room),
      .pair_start  (gold_pair_start),
      .pair_context(gold_pair_context),
      .pair_emits  (gold_pair_emits),
      .emit_credit (emit_credit),
      .emit_issue  (gold_emit_issue),
      .out_valid   (gold_out_valid),
      .out_last    (gold_out_last),
      .out_context (gold_out_context),
      .out_data    (gold_out_data)
  );

  icu_inv_engine_gate #(
      .MAX_COLUMNS   (MAX_COLUMNS),
      .SAMPLE_BITS   (SAMPLE_BITS),
      .COEF_BITS     (COEF_BITS),
      .NODE_BITS     (NODE_BITS),
      .LL_BITS       (LL_BITS),
      .FIRST_LEVEL   (FIRST_LEVEL),
      .CONTEXTS      (CONTEXTS),
      .CONTEXT_BITS  (CONTEXT_BITS),
      .ISSUE_INTERVAL(ISSUE_INTERVAL),
      .BYPASS        (BYPASS)
  ) u_gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .flush       (flush),
      .cfg_width   (cfg_width),
      .cfg_levels  (cfg_levels),
      .cfg_filter  (cfg_filter),
      .word_valid  (word_valid),
      .word_take   (gate_word_take),
      .word_data   (word_data),
      .low_valid   (low_valid),
      .low_take    (gate_low_take),
      .low_data    (low_data),
      .pair_ok     (pair_ok),
      .need_rows   (gate_need_rows),
      .need_room   (gate_need_room),
      .pair_start  (gate_pair_start),
      .pair_context(gate_pair_context),
      .pair_emits  (gate_pair_emits),
      .emit_credit (emit_credit),
      .emit_issue  (gate_emit_issue),
      .out_valid   (gate_out_valid),
      .out_last    (gate_out_last),
      .out_context (gate_out_context),
      .out_data    (gate_out_data)
  );

  // reset first, then segments of the specification's widths and levels
  reg first_reg = 1'b1;
  reg reset_reg = 1'b0;
  reg after_reset_reg = 1'b0;
  reg configured_reg = 1'b0;
  reg [`ICU_WIDTH_BITS-1:0] width_reg;

  always @(posedge clk) begin
    first_reg <= 1'b0;
    if (!rst_n) reset_reg <= 1'b1;
    after_reset_reg <= reset_reg;
    if (start) begin
      configured_reg <= 1'b1;
      width_reg <= cfg_width;
    end
  end

  wire width_legal = (cfg_width[3:0] == 4'd0) && (cfg_width != 0) && (cfg_width <= MAX_COLUMNS);
  wire levels_legal = (cfg_levels >= 3'd1) && (cfg_levels <= 3'd4);

  always @(*) begin
    if (first_reg) assume (!rst_n);
    if (start) assume (width_legal && levels_legal);
  end

  always @(posedge clk) begin
    assert (first_reg != reset_reg);
    assert (!after_reset_reg || reset_reg);
  end

  // the tracked place of the line buffers, free at the start and held
  reg [CONTEXT_BITS-1:0] place_context;
  reg [ADDR_BITS-1:0] place_addr;

  always @(posedge clk) begin
    place_context <= place_context;
    place_addr <= place_addr;
  end

  always @(*) begin
    assume (place_context < CONTEXTS);
    assume ({1'b0, place_addr} < ((MAX_COLUMNS >> FIRST_LEVEL) >> place_context));
  end

  // odd words of the tracked place, gold and mutant
  wire [CONTEXTS*PAIR_BITS-1:0] gold_slots;
  wire [CONTEXTS*PAIR_BITS-1:0] gate_slots;

  genvar slot;
  generate
    for (slot = 0; slot < CONTEXTS; slot = slot + 1) begin : g_slot
      localparam DEPTH = MAX_COLUMNS >> (FIRST_LEVEL + slot);
      localparam DEPTH_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;
      wire [DEPTH_BITS-1:0] index = place_addr[DEPTH_BITS-1:0];
      assign gold_slots[slot*PAIR_BITS+:PAIR_BITS] = u_gold.u_col.g_buffer[ODD].g_context[slot].u_ram.mem_reg[index];
      assign gate_slots[slot*PAIR_BITS+:PAIR_BITS] = u_gate.u_col.g_buffer[ODD].g_context[slot].u_ram.mem_reg[index];
    end
  endgenerate

  wire [PAIR_BITS-1:0] gold_word = gold_slots[place_context*PAIR_BITS+:PAIR_BITS];
  wire [PAIR_BITS-1:0] gate_word = gate_slots[place_context*PAIR_BITS+:PAIR_BITS];

  // ram ports of the other four buffers, whose reads the proof script gives the mutant from the gold's rams
  localparam PORT_BITS = 2 + 2 * ADDR_BITS + PAIR_BITS;
  wire [4*CONTEXTS*PORT_BITS-1:0] gold_ports;
  wire [4*CONTEXTS*PORT_BITS-1:0] gate_ports;

  genvar buffer;
  generate
    for (buffer = 0; buffer < 4; buffer = buffer + 1) begin : g_buffer
      for (slot = 0; slot < CONTEXTS; slot = slot + 1) begin : g_slot
        localparam AT = (buffer * CONTEXTS + slot) * PORT_BITS;
        wire gold_we = u_gold.u_col.g_buffer[buffer].g_context[slot].u_ram.we;
        wire gold_re = u_gold.u_col.g_buffer[buffer].g_context[slot].u_ram.re;
        wire gate_we = u_gate.u_col.g_buffer[buffer].g_context[slot].u_ram.we;
        wire gate_re = u_gate.u_col.g_buffer[buffer].g_context[slot].u_ram.re;
        wire [ADDR_BITS-1:0] gold_waddr = u_gold.u_col.g_buffer[buffer].g_context[slot].u_ram.waddr;
        wire [ADDR_BITS-1:0] gold_raddr = u_gold.u_col.g_buffer[buffer].g_context[slot].u_ram.raddr;
        wire [ADDR_BITS-1:0] gate_waddr = u_gate.u_col.g_buffer[buffer].g_context[slot].u_ram.waddr;
        wire [ADDR_BITS-1:0] gate_raddr = u_gate.u_col.g_buffer[buffer].g_context[slot].u_ram.raddr;
        wire [PAIR_BITS-1:0] gold_wdata = u_gold.u_col.g_buffer[buffer].g_context[slot].u_ram.wdata;
        wire [PAIR_BITS-1:0] gate_wdata = u_gate.u_col.g_buffer[buffer].g_context[slot].u_ram.wdata;
        // an address or data word counts only with its enable
        assign gold_ports[AT+:PORT_BITS] = {gold_we, gold_re, gold_we ? gold_waddr : {ADDR_BITS{1'b0}},
                                            gold_re ? gold_raddr : {ADDR_BITS{1'b0}},
                                            gold_we ? gold_wdata : {PAIR_BITS{1'b0}}};
        assign gate_ports[AT+:PORT_BITS] = {gate_we, gate_re, gate_we ? gate_waddr : {ADDR_BITS{1'b0}},
                                            gate_re ? gate_raddr : {ADDR_BITS{1'b0}},
                                            gate_we ? gate_wdata : {PAIR_BITS{1'b0}}};
      end
    end
  endgenerate

  wire odd_differs = (gold_word != gate_word);

  // beats in flight in the column unit, gold side
  wire [LAST_STAGE:1] valid_at = u_gold.u_col.valid_reg;
  wire [LAST_STAGE:1] place_at;
  wire [LAST_STAGE:1] gold_write_at;
  wire [LAST_STAGE:1] gate_write_at;
  wire [LAST_STAGE:1] same_beat_at;

  genvar stage;
  generate
    for (stage = 1; stage <= LAST_STAGE; stage = stage + 1) begin : g_stage
      wire [KIND_BITS-1:0] gold_kind = u_gold.u_col.kind_at[stage];
      wire [KIND_BITS-1:0] gate_kind = u_gate.u_col.kind_at[stage];
      assign place_at[stage] = (u_gold.u_col.context_at[stage] == place_context) &&
          (u_gold.u_col.addr_at[stage] == place_addr);
      assign gold_write_at[stage] = valid_at[stage] && place_at[stage] && gold_kind[KIND_WRITE_ODD];
      assign gate_write_at[stage] = valid_at[stage] && place_at[stage] && gate_kind[KIND_WRITE_ODD];
      // a beat in flight is the same on both sides but for its odd write kind
      assign same_beat_at[stage] = !valid_at[stage] || (
          (u_gold.u_col.context_at[stage] == u_gate.u_col.context_at[stage]) &&
          (u_gold.u_col.addr_at[stage] == u_gate.u_col.addr_at[stage]) &&
          ((gold_kind ^ gate_kind) & ~(1 << KIND_WRITE_ODD)) == 0 &&
          (gold_kind[KIND_WRITE_ODD] == gate_kind[KIND_WRITE_ODD] || gold_kind[KIND_ONLY_LOW]));
    end
  endgenerate

  // an odd row of the tracked place in flight reads a word that the gold writes first, or a word that no
  // write of the mutant alone has changed
  localparam LEAD = BYPASS ? 1 : 3;
  wire [LAST_STAGE:1] read_safe_at;

  generate
    for (stage = 1; stage <= LAST_STAGE; stage = stage + 1) begin : g_read
      wire [KIND_BITS-1:0] gold_kind = u_gold.u_col.kind_at[stage];
      wire [LAST_STAGE:1] ahead = ~((1 << stage) - 1) & {LAST_STAGE{1'b1}};
      wire [LAST_STAGE:1] written_ahead = ~((1 << (stage + LEAD - 1)) - 1) & {LAST_STAGE{1'b1}};
      assign read_safe_at[stage] = !(valid_at[stage] && place_at[stage] && gold_kind[KIND_EMIT_ODD]) ||
          (stage > 17) || (|(gold_write_at & written_ahead)) ||
          (!odd_differs && !(|(gate_write_at & ~gold_write_at & ahead)));
    end
  endgenerate

  // sequencer position of the tracked context against pass 2 at the tracked word
  wire [PASS_BITS-1:0] place_pass = u_gold.pass_reg[place_context*PASS_BITS+:PASS_BITS];
  wire place_running = u_gold.running_reg && (u_gold.current_reg == place_context);
  wire before_rewrite = (place_pass < 2) ||
      ((place_pass == 2) && (!place_running || (u_gold.word_reg[ADDR_BITS-1:0] <= place_addr)));
  wire [WORD_BITS-1:0] place_words = u_gold.words_reg[place_context*WORD_BITS+:WORD_BITS];
  wire beyond_width = configured_reg && ({1'b0, place_addr} >= place_words);

  // column output beat and its place
  wire [KIND_BITS-1:0] last_kind = u_gold.u_col.kind_at[LAST_STAGE];
  reg out_place_reg;
  reg out_odd_reg;
  reg differed_reg = 1'b0;

  always @(posedge clk) begin
    out_place_reg <= place_at[LAST_STAGE];
    out_odd_reg <= place_at[LAST_STAGE] && last_kind[KIND_EMIT_ODD];
    if (reset_reg && odd_differs) differed_reg <= 1'b1;
  end

  // sequencer rules that the position argument rests on
  wire [WORD_BITS-1:0] current_words = u_gold.words_reg[u_gold.current_reg*WORD_BITS+:WORD_BITS];
  wire [WORD_BITS-1:0] legal_words[0:CONTEXTS-1];

  generate
    for (slot = 0; slot < CONTEXTS; slot = slot + 1) begin : g_words
      assign legal_words[slot] = width_reg[`ICU_WIDTH_BITS-1:FIRST_LEVEL] >> slot;
    end
  endgenerate

  generate
    if (UNIT == 0) begin : g_column
      // the mutant leaves its first reset with the gold's words at the tracked place
      always @(*) begin
        if (reset_reg && !after_reset_reg) begin
          assume (gold_word == gate_word);
        end
      end

      integer check;

      always @(posedge clk) begin
        if (reset_reg) begin
          // both sequencers alike
          assert (u_gold.running_reg == u_gate.running_reg);
          assert (u_gold.current_reg == u_gate.current_reg);
          assert (u_gold.word_reg == u_gate.word_reg);
          assert (u_gold.wait_reg == u_gate.wait_reg);
          assert (u_gold.pass_reg == u_gate.pass_reg);
          assert (u_gold.active_reg == u_gate.active_reg);
          assert (u_gold.u_col.valid_reg == u_gate.u_col.valid_reg);
          assert (&same_beat_at);
          assert (u_gold.current_reg < CONTEXTS);
          assert (u_gold.running_reg || (u_gold.word_reg == 0));

          // outputs other than the data
          assert (gold_word_take == gate_word_take);
          assert (gold_low_take == gate_low_take);
          assert (gold_need_rows == gate_need_rows);
          assert (gold_need_room == gate_need_room);
          assert (gold_pair_start == gate_pair_start);
          assert (gold_pair_context == gate_pair_context);
          assert (gold_pair_emits == gate_pair_emits);
          assert (gold_emit_issue == gate_emit_issue);
          assert (u_gold.u_col.out_valid == u_gate.u_col.out_valid);

          // the four buffers that the mutant leaves alone see the same reads and writes
          assert (gold_ports == gate_ports);

          // lane inputs of every beat, whose rows the proof script gives the mutant from the gold's lanes
          if (valid_at[1]) begin
            assert (u_gold.u_col.low_reg == u_gate.u_col.low_reg);
            assert (u_gold.u_col.high_reg == u_gate.u_col.high_reg);
          end
          if (valid_at[3]) assert (u_gold.u_col.above[0+:PAIR_BITS] == u_gate.u_col.above[0+:PAIR_BITS]);
          if (valid_at[7]) assert (u_gold.u_col.above[PAIR_BITS+:PAIR_BITS] == u_gate.u_col.above[PAIR_BITS+:PAIR_BITS]);
          if (valid_at[11]) assert (u_gold.u_col.above[2*PAIR_BITS+:PAIR_BITS] ==
                                    u_gate.u_col.above[2*PAIR_BITS+:PAIR_BITS]);
          if (valid_at[15]) assert (u_gold.u_col.above[3*PAIR_BITS+:PAIR_BITS] ==
                                    u_gate.u_col.above[3*PAIR_BITS+:PAIR_BITS]);

          // an odd word that differs is written again by the gold before any read, or lies beyond the segment's
          // width, where an aborted wider segment can leave it
          assert (!odd_differs || before_rewrite || beyond_width || (|gold_write_at));
          assert (&read_safe_at);
        end

        if (reset_reg && configured_reg) begin
          assert (u_gold.mode53_reg == u_gate.mode53_reg);
          assert (u_gold.levels_reg == u_gate.levels_reg);
          assert (u_gold.words_reg == u_gate.words_reg);
          assert (width_reg[3:0] == 4'd0 && width_reg != 0 && width_reg <= MAX_COLUMNS);
          for (check = 0; check < CONTEXTS; check = check + 1)
          assert (u_gold.words_reg[check*WORD_BITS+:WORD_BITS] == legal_words[check]);
          assert (!u_gold.running_reg || (u_gold.word_reg < current_words));
        end

        // the mutant's own write, and an odd row of the same place emitted after it
        if (reset_reg) begin
          cover (odd_differs);
          cover (differed_reg && u_gold.u_col.out_valid && out_odd_reg);
        end

        // no beat before the first segment
        if (reset_reg && !configured_reg) begin
          assert (!u_gold.running_reg && (u_gold.active_reg == 0));
          assert (u_gold.u_col.valid_reg == 0);
          assert (!u_gold.u_col.out_valid);
        end

        // a column beat of the tracked place leaves with the same pair
        if (reset_reg && u_gold.u_col.out_valid) begin
          assert (u_gold.u_col.out_context == u_gate.u_col.out_context);
          assert (u_gold.u_col.out_first == u_gate.u_col.out_first);
          assert (u_gold.u_col.out_last == u_gate.u_col.out_last);
          if (out_place_reg) assert (u_gold.u_col.out_data == u_gate.u_col.out_data);
        end
      end
    end else begin : g_unit
      // column beats as the column tasks prove them: the proof script drives the mutant's row engine from these,
      // the gold's beat with its pair, and a free pair between beats
      wire [2*N-1:0] gate_free_data;
      wire [CONTEXT_BITS-1:0] gate_free_context;
      wire gate_free_first;
      wire gate_free_last;
      wire gold_col_valid = u_gold.u_col.out_valid;
      (* keep *) wire gate_col_valid = gold_col_valid;
      (* keep *) wire [CONTEXT_BITS-1:0] gate_col_context = gold_col_valid ? u_gold.u_col.out_context : gate_free_context;
      (* keep *) wire gate_col_first = gold_col_valid ? u_gold.u_col.out_first : gate_free_first;
      (* keep *) wire gate_col_last = gold_col_valid ? u_gold.u_col.out_last : gate_free_last;
      (* keep *) wire [2*N-1:0] gate_col_data = gold_col_valid ? u_gold.u_col.out_data : gate_free_data;

      always @(*) begin
        if (reset_reg && !configured_reg) assume (!gold_col_valid);
      end

      // the held nodes of the lifting steps leave the first reset alike
      always @(*) begin
        if (reset_reg && !after_reset_reg) begin
          assume (u_gold.u_row.g_step[0].u_step.g_back.odd_last_reg ==
                  u_gate.u_row.g_step[0].u_step.g_back.odd_last_reg);
          assume (u_gold.u_row.g_step[2].u_step.g_back.odd_last_reg ==
                  u_gate.u_row.g_step[2].u_step.g_back.odd_last_reg);
        end
      end

      // each lifting step passes the same beats
      wire [3:0] step_same;
      genvar step;
      for (step = 0; step < 4; step = step + 1) begin : g_step
        wire gold_valid = u_gold.u_row.g_step[step].u_step.out_valid;
        assign step_same[step] = (gold_valid == u_gate.u_row.g_step[step].u_step.out_valid) && (!gold_valid || (
            (u_gold.u_row.g_step[step].u_step.out_first == u_gate.u_row.g_step[step].u_step.out_first) &&
            (u_gold.u_row.g_step[step].u_step.out_last == u_gate.u_row.g_step[step].u_step.out_last) &&
            (u_gold.u_row.g_step[step].u_step.out_tag == u_gate.u_row.g_step[step].u_step.out_tag) &&
            (u_gold.u_row.g_step[step].u_step.out_even == u_gate.u_row.g_step[step].u_step.out_even) &&
            (u_gold.u_row.g_step[step].u_step.out_odd == u_gate.u_row.g_step[step].u_step.out_odd)));
      end

      always @(posedge clk) begin
        if (reset_reg) begin
          assert (u_gold.u_row.g_step[0].u_step.g_back.odd_last_reg ==
                  u_gate.u_row.g_step[0].u_step.g_back.odd_last_reg);
          assert (u_gold.u_row.g_step[2].u_step.g_back.odd_last_reg ==
                  u_gate.u_row.g_step[2].u_step.g_back.odd_last_reg);
          assert (u_gold.u_row.g_step[1].u_step.g_ahead.pend_valid_reg ==
                  u_gate.u_row.g_step[1].u_step.g_ahead.pend_valid_reg);
          assert (u_gold.u_row.g_step[3].u_step.g_ahead.pend_valid_reg ==
                  u_gate.u_row.g_step[3].u_step.g_ahead.pend_valid_reg);
          if (u_gold.u_row.g_step[1].u_step.g_ahead.pend_valid_reg) begin
            assert (u_gold.u_row.g_step[1].u_step.g_ahead.pend_first_reg ==
                    u_gate.u_row.g_step[1].u_step.g_ahead.pend_first_reg);
            assert (u_gold.u_row.g_step[1].u_step.g_ahead.pend_last_reg ==
                    u_gate.u_row.g_step[1].u_step.g_ahead.pend_last_reg);
            assert (u_gold.u_row.g_step[1].u_step.g_ahead.pend_tag_reg ==
                    u_gate.u_row.g_step[1].u_step.g_ahead.pend_tag_reg);
            assert (u_gold.u_row.g_step[1].u_step.g_ahead.pend_even_reg ==
                    u_gate.u_row.g_step[1].u_step.g_ahead.pend_even_reg);
            assert (u_gold.u_row.g_step[1].u_step.g_ahead.pend_odd_reg ==
                    u_gate.u_row.g_step[1].u_step.g_ahead.pend_odd_reg);
          end
          if (u_gold.u_row.g_step[3].u_step.g_ahead.pend_valid_reg) begin
            assert (u_gold.u_row.g_step[3].u_step.g_ahead.pend_first_reg ==
                    u_gate.u_row.g_step[3].u_step.g_ahead.pend_first_reg);
            assert (u_gold.u_row.g_step[3].u_step.g_ahead.pend_last_reg ==
                    u_gate.u_row.g_step[3].u_step.g_ahead.pend_last_reg);
            assert (u_gold.u_row.g_step[3].u_step.g_ahead.pend_tag_reg ==
                    u_gate.u_row.g_step[3].u_step.g_ahead.pend_tag_reg);
            assert (u_gold.u_row.g_step[3].u_step.g_ahead.pend_even_reg ==
                    u_gate.u_row.g_step[3].u_step.g_ahead.pend_even_reg);
            assert (u_gold.u_row.g_step[3].u_step.g_ahead.pend_odd_reg ==
                    u_gate.u_row.g_step[3].u_step.g_ahead.pend_odd_reg);
          end

          // the unit's outputs
          assert (gold_out_valid == gate_out_valid);
          assert (&step_same);
          if (gold_out_valid) begin
            assert (gold_out_last == gate_out_last);
            assert (gold_out_context == gate_out_context);
            assert (gold_out_data == gate_out_data);
          end
        end
        if (reset_reg && configured_reg) assert (u_gold.mode53_reg == u_gate.mode53_reg);

        // no row beat before the first segment
        if (reset_reg && !configured_reg) begin
          assert (u_gold.u_row.g_step[0].u_step.valid_reg == 0 && u_gate.u_row.g_step[0].u_step.valid_reg == 0);
          assert (u_gold.u_row.g_step[1].u_step.valid_reg == 0 && u_gate.u_row.g_step[1].u_step.valid_reg == 0);
          assert (u_gold.u_row.g_step[2].u_step.valid_reg == 0 && u_gate.u_row.g_step[2].u_step.valid_reg == 0);
          assert (u_gold.u_row.g_step[3].u_step.valid_reg == 0 && u_gate.u_row.g_step[3].u_step.valid_reg == 0);
          assert (!u_gold.u_row.g_step[1].u_step.g_ahead.pend_valid_reg);
          assert (!u_gate.u_row.g_step[1].u_step.g_ahead.pend_valid_reg);
          assert (!u_gold.u_row.g_step[3].u_step.g_ahead.pend_valid_reg);
          assert (!u_gate.u_row.g_step[3].u_step.g_ahead.pend_valid_reg);
        end
      end
    end
  endgenerate

endmodule
