`include "icu_defs.vh"

module icu_inv_dwt #(
    parameter LANES = 4,
    parameter SAMPLES_PER_CLOCK = 2,
    parameter MAX_COLUMNS = 2048,
    parameter SAMPLE_BITS = 16,
    parameter COEF_BITS = SAMPLE_BITS + 6,
    parameter COEF_ADDR_BITS = $clog2(8 * MAX_COLUMNS / LANES)
) (
    input wire clk,
    input wire rst_n,

    input  wire                       start,
    input  wire                       flush,
    input  wire [`ICU_WIDTH_BITS-1:0] cfg_width,
    input  wire [                2:0] cfg_levels,
    input  wire                       cfg_filter,
    input  wire                       cfg_bits16,
    output wire                       done,
    output wire                       ecc_error,

    output wire                      yr_en,
    output wire [               1:0] yr_bank,
    output wire [COEF_ADDR_BITS-1:0] yr_addr,
    input  wire [   4*COEF_BITS-1:0] yr_quad,
    input  wire                      yr_uncorr,

    output wire                                     out_valid,
    input  wire                                     out_ready,
    output wire [SAMPLES_PER_CLOCK*SAMPLE_BITS-1:0] out_data,
    output wire                                     out_last
);

  localparam LEVELS = `ICU_MAX_LEVELS;
  localparam OUT_LANES = SAMPLES_PER_CLOCK;
  // grant (1), tree address (2) and buffer read (4)
  localparam RETURN_LATENCY = 7;
  localparam BEAT_BITS = `ICU_WIDTH_BITS + 5;
  localparam NODE_BITS = SAMPLE_BITS + 15;
  localparam LL_BITS = SAMPLE_BITS + 9;
  localparam SHARED = LEVELS - 1;
  localparam COUNT_BITS = `ICU_WIDTH_BITS + 2;
  // the output fifo holds every pair in flight, so the engine never stalls
  localparam OUT_DEPTH = 64;
  localparam [COEF_BITS:0] OFFSET_12 = 1 << 11;
  localparam [COEF_BITS:0] OFFSET_16 = 1 << 15;
  localparam [COEF_BITS:0] MAXIMUM_12 = (1 << 12) - 1;
  localparam [COEF_BITS:0] MAXIMUM_16 = (1 << 16) - 1;
  localparam [NODE_BITS-1:0] SAMPLE_HALF = 1 << 7;

  // segment control
  reg running_reg;
  reg done_reg;
  reg ecc_error_reg;
  reg mode53_reg;
  reg bits16_reg;
  reg [2:0] levels_reg;
  reg [`ICU_WIDTH_BITS-1:0] width_reg;
  reg [LEVELS*COUNT_BITS-1:0] words_reg;
  reg [BEAT_BITS-1:0] last_beat_reg;

  integer index;
  integer region_index;

  always @(posedge clk) begin
    if (start) begin
      mode53_reg <= !cfg_filter;
      bits16_reg <= cfg_bits16;
      levels_reg <= cfg_levels;
      width_reg <= cfg_width;
      // beats of the segment: 32 * W / SAMPLES_PER_CLOCK
      last_beat_reg <= ({cfg_width, 5'd0} >> (OUT_LANES - 1)) - 1'b1;
      for (index = 0; index < LEVELS; index = index + 1)
      words_reg[index*COUNT_BITS+:COUNT_BITS] <= {2'd0, cfg_width >> (index + 1)};
    end
  end

  // coefficient fetch per level
  wire [LEVELS-1:0] req_valid;
  reg [LEVELS-1:0] req_grant;
  wire [LEVELS*2-1:0] req_band;
  wire [LEVELS*5-1:0] req_qrow;
  wire [LEVELS*11-1:0] req_qcol;
  wire [LEVELS-1:0] ret_valid;
  wire [LEVELS-1:0] word_valid;
  wire [LEVELS-1:0] word_take;
  wire [LEVELS*4*COEF_BITS-1:0] word_data;

  genvar level;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_fetch
      localparam FETCH_DEPTH = ((MAX_COLUMNS >> (level + 1)) < 8) ? 8 : (MAX_COLUMNS >> (level + 1));
      // level 1 reads an even band row right after the cached odd row, so its
      // word fifo holds three quarters of a row rather than half
      icu_inv_fetch #(
          .LEVEL      (level),
          .MAX_COLUMNS(MAX_COLUMNS),
          .SAMPLE_BITS(SAMPLE_BITS),
          .COEF_BITS  (COEF_BITS),
          .DEPTH      ((level == 1) ? 3 * MAX_COLUMNS / 8 : FETCH_DEPTH)
      ) u_fetch (
          .clk       (clk),
          .rst_n     (rst_n),
          .start     (start && (cfg_levels >= level)),
          .flush     (flush),
          .cfg_width (width_reg),
          .cfg_top   (levels_reg == level),
          .cfg_filter(!mode53_reg),
          .cfg_bits16(bits16_reg),
          .req_valid (req_valid[level-1]),
          .req_grant (req_grant[level-1]),
          .req_band  (req_band[(level-1)*2+:2]),
          .req_qrow  (req_qrow[(level-1)*5+:5]),
          .req_qcol  (req_qcol[(level-1)*11+:11]),
          .ret_valid (ret_valid[level-1]),
          .ret_quad  (yr_quad),
          .word_valid(word_valid[level-1]),
          .word_take (word_take[level-1]),
          .word_data (word_data[(level-1)*4*COEF_BITS+:4*COEF_BITS])
      );
    end
  endgenerate

  // LL regions handed from level j + 1 to level j, three rows each
  wire [SHARED-1:0] region_valid;
  wire [SHARED-1:0] region_take;
  wire [SHARED*LL_BITS-1:0] region_data;
  wire [SHARED*COUNT_BITS-1:0] region_count;
  wire [SHARED-1:0] region_ready;
  reg [SHARED-1:0] region_push;
  reg [LL_BITS-1:0] region_node;
  reg [SHARED*COUNT_BITS-1:0] reserved_reg;

  genvar region;
  generate
    for (region = 1; region <= SHARED; region = region + 1) begin : g_region
      localparam DEPTH = 3 * (MAX_COLUMNS >> region);
      wire [$clog2(DEPTH+1)-1:0] count;

      icu_fifo_ram #(
          .WIDTH(LL_BITS),
          .DEPTH(DEPTH)
      ) u_rows (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (flush || start),
          .in_valid (region_push[region-1]),
          .in_ready (region_ready[region-1]),
          .in_data  (region_node),
          .out_valid(region_valid[region-1]),
          .out_ready(region_take[region-1]),
          .out_data (region_data[(region-1)*LL_BITS+:LL_BITS]),
          .count    (count)
      );

      assign region_count[(region-1)*COUNT_BITS+:COUNT_BITS] = {
        {(COUNT_BITS - $clog2(DEPTH + 1)) {1'b0}}, count
      };
    end
  endgenerate

  // level 1 engine
  wire engine_take_word;
  wire engine_take_low;
  wire engine_valid;
  wire engine_last;
  wire [2*NODE_BITS-1:0] engine_data;
  wire engine_emit;
  wire engine_credit;
  wire unused_engine_context;
  wire [1:0] unused_engine_rows;
  wire unused_engine_room;
  wire unused_engine_start;
  wire unused_engine_pair_context;
  wire unused_engine_emits;

  icu_inv_engine #(
      .MAX_COLUMNS   (MAX_COLUMNS),
      .SAMPLE_BITS   (SAMPLE_BITS),
      .COEF_BITS     (COEF_BITS),
      .NODE_BITS     (NODE_BITS),
      .LL_BITS       (LL_BITS),
      .FIRST_LEVEL   (1),
      .CONTEXTS      (1),
      .CONTEXT_BITS  (1),
      .ISSUE_INTERVAL(3 - OUT_LANES),
      .BYPASS        (0)
  ) u_level_1 (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .flush       (flush),
      .cfg_width   (cfg_width),
      .cfg_levels  (cfg_levels),
      .cfg_filter  (cfg_filter),
      .word_valid  (word_valid[0]),
      .word_take   (engine_take_word),
      .word_data   (word_data[0+:4*COEF_BITS]),
      .low_valid   (region_valid[0]),
      .low_take    (engine_take_low),
      .low_data    (region_data[0+:LL_BITS]),
      .pair_ok     (1'b1),
      .need_rows   (unused_engine_rows),
      .need_room   (unused_engine_room),
      .pair_start  (unused_engine_start),
      .pair_context(unused_engine_pair_context),
      .pair_emits  (unused_engine_emits),
      .emit_credit (engine_credit),
      .emit_issue  (engine_emit),
      .out_valid   (engine_valid),
      .out_last    (engine_last),
      .out_context (unused_engine_context),
      .out_data    (engine_data)
  );

  // shared engine of levels 2 to 4
  wire [SHARED-1:0] shared_take;
  wire [SHARED-1:0] shared_low_valid = {1'b0, region_valid[SHARED-1:1]};
  wire [SHARED-1:0] shared_low_take;
  wire [SHARED*LL_BITS-1:0] shared_low_data = {
    {LL_BITS{1'b0}}, region_data[LL_BITS+:(SHARED-1)*LL_BITS]
  };
  wire [SHARED-1:0] pair_ok;
  wire [2*SHARED-1:0] need_rows;
  wire [SHARED-1:0] need_room;
  wire pair_start;
  wire [1:0] pair_context;
  wire pair_emits;
  wire shared_valid;
  wire shared_last;
  wire [1:0] shared_context;
  wire [2*NODE_BITS-1:0] shared_data;
  wire unused_shared_emit;

  assign region_take = {shared_low_take[SHARED-2:0], engine_take_low};

  icu_inv_engine #(
      .MAX_COLUMNS   (MAX_COLUMNS),
      .SAMPLE_BITS   (SAMPLE_BITS),
      .COEF_BITS     (COEF_BITS),
      .NODE_BITS     (NODE_BITS),
      .LL_BITS       (LL_BITS),
      .FIRST_LEVEL   (2),
      .CONTEXTS      (SHARED),
      .CONTEXT_BITS  (2),
      .ISSUE_INTERVAL(2),
      .BYPASS        (1)
  ) u_shared (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .flush       (flush),
      .cfg_width   (cfg_width),
      .cfg_levels  (cfg_levels),
      .cfg_filter  (cfg_filter),
      .word_valid  (word_valid[LEVELS-1:1]),
      .word_take   (shared_take),
      .word_data   (word_data[4*COEF_BITS+:SHARED*4*COEF_BITS]),
      .low_valid   (shared_low_valid),
      .low_take    (shared_low_take),
      .low_data    (shared_low_data),
      .pair_ok     (pair_ok),
      .need_rows   (need_rows),
      .need_room   (need_room),
      .pair_start  (pair_start),
      .pair_context(pair_context),
      .pair_emits  (pair_emits),
      .emit_credit (1'b1),
      .emit_issue  (unused_shared_emit),
      .out_valid   (shared_valid),
      .out_last    (shared_last),
      .out_context (shared_context),
      .out_data    (shared_data)
  );

  assign word_take = {shared_take, engine_take_word};

  // a level starts a row pair only with its input rows present and room
  // for its two output rows, so the shared engine never waits on itself
  genvar slot;
  generate
    for (slot = 0; slot < SHARED; slot = slot + 1) begin : g_pair
      wire [COUNT_BITS-1:0] row_words = words_reg[(slot+1)*COUNT_BITS+:COUNT_BITS];
      wire [COUNT_BITS-1:0] out_words = words_reg[slot*COUNT_BITS+:COUNT_BITS];
      wire [1:0] rows = need_rows[2*slot+:2];
      wire [COUNT_BITS-1:0] needed = (rows == 2'd2) ? {row_words[COUNT_BITS-2:0], 1'b0} :
          (rows == 2'd1) ? row_words : {COUNT_BITS{1'b0}};
      localparam CAPACITY_NODES = 3 * (MAX_COLUMNS >> (slot + 1));
      localparam [COUNT_BITS-1:0] CAPACITY = CAPACITY_NODES[COUNT_BITS-1:0];
      wire [COUNT_BITS-1:0] used = region_count[slot*COUNT_BITS+:COUNT_BITS] +
          reserved_reg[slot*COUNT_BITS+:COUNT_BITS];
      wire room_ok = !need_room[slot] || (used + {out_words[COUNT_BITS-2:0], 1'b0} <= CAPACITY);
      wire input_ok;
      if (slot < SHARED - 1) begin : g_input
        assign input_ok = (levels_reg == slot + 2) ||
            (region_count[(slot+1)*COUNT_BITS+:COUNT_BITS] >= needed);
      end else begin : g_top
        assign input_ok = 1'b1;
        wire unused_needed = &{1'b0, needed};
      end
      assign pair_ok[slot] = input_ok && room_ok;
      wire unused_words = &{1'b0, row_words[COUNT_BITS-1], out_words[COUNT_BITS-1]};
    end
  endgenerate

  // shared engine output: LL region saturation, then one node a cycle
  wire [2*LL_BITS-1:0] region_pair;
  genvar column;
  generate
    for (column = 0; column < 2; column = column + 1) begin : g_region_sat
      wire [NODE_BITS-1:0] limited;

      icu_dwt_sat #(
          .VALUE_BITS(NODE_BITS)
      ) u_sat (
          .magnitude_bits(mode53_reg ? (bits16_reg ? 5'd17 : 5'd13) : (bits16_reg ? 5'd24 : 5'd20)),
          .in_value(shared_data[column*NODE_BITS+:NODE_BITS]),
          .out_value(limited)
      );

      assign region_pair[column*LL_BITS+:LL_BITS] = limited[LL_BITS-1:0];
      wire unused_limited = &{1'b0, limited[NODE_BITS-1:LL_BITS]};
    end
  endgenerate

  reg sat_valid_reg;
  reg [1:0] sat_context_reg;
  reg [2*LL_BITS-1:0] sat_pair_reg;

  always @(posedge clk) begin
    if (!rst_n || flush || start) sat_valid_reg <= 1'b0;
    else sat_valid_reg <= shared_valid;
  end

  always @(posedge clk) begin
    sat_context_reg <= shared_context;
    sat_pair_reg <= region_pair;
  end

  wire pairs_valid;
  wire pairs_pop;
  wire [2+2*LL_BITS-1:0] pairs_data;
  wire pairs_ready;
  wire [3:0] unused_pairs_count;
  reg second_reg;

  icu_fifo #(
      .WIDTH(2 + 2 * LL_BITS),
      .DEPTH(8)
  ) u_pairs (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush || start),
      .in_valid (sat_valid_reg),
      .in_ready (pairs_ready),
      .in_data  ({sat_context_reg, sat_pair_reg}),
      .out_valid(pairs_valid),
      .out_ready(pairs_pop),
      .out_data (pairs_data),
      .count    (unused_pairs_count)
  );

  assign pairs_pop = pairs_valid && second_reg;

  always @(posedge clk) begin
    if (!rst_n || flush || start) second_reg <= 1'b0;
    else if (pairs_valid) second_reg <= !second_reg;
  end

  always @(*) begin
    region_push = {SHARED{1'b0}};
    region_push[pairs_data[2*LL_BITS+:2]] = pairs_valid;
    region_node = second_reg ? pairs_data[LL_BITS+:LL_BITS] : pairs_data[0+:LL_BITS];
  end

  // room claimed by started row pairs, returned node by node
  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      reserved_reg <= {(SHARED * COUNT_BITS) {1'b0}};
    end else begin
      for (region_index = 0; region_index < SHARED; region_index = region_index + 1) begin
        reserved_reg[region_index*COUNT_BITS+:COUNT_BITS] <= reserved_reg[region_index*COUNT_BITS+:COUNT_BITS] +
            ((pair_start && pair_emits && pair_context == region_index[1:0]) ?
            {words_reg[(region_index+1)*COUNT_BITS+:COUNT_BITS-2], 2'b00} : {COUNT_BITS{1'b0}}) -
            {{(COUNT_BITS - 1) {1'b0}}, region_push[region_index]};
      end
    end
  end

  // buffer read arbiter. Coarser levels go first until the level-1 engine
  // starts, so that the LL regions fill early, and level 1 goes first after
  // that, because its even band rows need 1.5 reads a word.
  reg level1_started_reg;
  reg [2:0] grant_level;
  reg [1:0] grant_band;
  reg [4:0] grant_qrow;
  reg [10:0] grant_qcol;
  integer candidate;
  integer order;

  always @(posedge clk) begin
    if (!rst_n || flush || start) level1_started_reg <= 1'b0;
    else if (engine_take_word) level1_started_reg <= 1'b1;
  end

  always @(*) begin
    req_grant   = {LEVELS{1'b0}};
    grant_level = 3'd1;
    grant_band  = req_band[0+:2];
    grant_qrow  = req_qrow[0+:5];
    grant_qcol  = req_qcol[0+:11];
    for (order = 0; order < LEVELS; order = order + 1) begin
      candidate = level1_started_reg ? order : LEVELS - 1 - order;
      if (req_valid[candidate] && req_grant == {LEVELS{1'b0}}) begin
        req_grant   = {{(LEVELS - 1) {1'b0}}, 1'b1} << candidate;
        grant_level = candidate[2:0] + 3'd1;
        grant_band  = req_band[candidate*2+:2];
        grant_qrow  = req_qrow[candidate*5+:5];
        grant_qcol  = req_qcol[candidate*11+:11];
      end
    end
  end

  reg grant_valid_reg;
  reg [2:0] grant_level_reg;
  reg [1:0] grant_band_reg;
  reg [4:0] grant_qrow_reg;
  reg [10:0] grant_qcol_reg;

  always @(posedge clk) begin
    if (!rst_n || flush || start) grant_valid_reg <= 1'b0;
    else grant_valid_reg <= |req_grant;
  end

  always @(posedge clk) begin
    grant_level_reg <= grant_level;
    grant_band_reg  <= grant_band;
    grant_qrow_reg  <= grant_qrow;
    grant_qcol_reg  <= grant_qcol;
  end

  wire        addr_valid;
  wire [ 1:0] addr_v;
  wire [13:0] addr_block;
  wire [11:0] addr_local;
  wire [ 5:0] addr_quad;

  icu_tree_addr #(
      .LANES         (LANES),
      .MAX_COLUMNS   (MAX_COLUMNS),
      .COEF_ADDR_BITS(COEF_ADDR_BITS)
  ) u_tree_addr (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg_width (width_reg),
      .cfg_levels(levels_reg),
      .in_valid  (grant_valid_reg),
      .in_level  (grant_level_reg),
      .in_band   (grant_band_reg),
      .in_qrow   (grant_qrow_reg),
      .in_qcol   (grant_qcol_reg),
      .out_valid (addr_valid),
      .out_bank  (yr_bank),
      .out_addr  (yr_addr),
      .out_v     (addr_v),
      .out_block (addr_block),
      .out_local (addr_local),
      .out_quad  (addr_quad)
  );

  // The address stages have no flush, and the scheduler moves the buffer select at a flush, so the
  // reads still in those stages would land in the other buffer. A flushed copy of their valid bits
  // issues the reads instead.
  reg addr_live_1_reg;
  reg addr_live_2_reg;

  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      addr_live_1_reg <= 1'b0;
      addr_live_2_reg <= 1'b0;
    end else begin
      addr_live_1_reg <= grant_valid_reg;
      addr_live_2_reg <= addr_live_1_reg;
    end
  end

  assign yr_en = addr_live_2_reg;

  // requesting level rides along with the read
  reg [LEVELS-1:0] tag_reg[0:RETURN_LATENCY-1];
  integer stage;

  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      for (stage = 0; stage < RETURN_LATENCY; stage = stage + 1) tag_reg[stage] <= {LEVELS{1'b0}};
    end else begin
      tag_reg[0] <= req_grant;
      for (stage = 1; stage < RETURN_LATENCY; stage = stage + 1) tag_reg[stage] <= tag_reg[stage-1];
    end
  end

  assign ret_valid = tag_reg[RETURN_LATENCY-1];

  // level 1 samples: round the 9/7 nodes, shift back, clamp
  reg round_valid_reg;
  reg [2*COEF_BITS-1:0] round_reg;
  reg clamp_valid_reg;
  reg [2*SAMPLE_BITS-1:0] clamp_reg;
  wire [2*SAMPLE_BITS-1:0] clamped;

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      wire [NODE_BITS-1:0] node = engine_data[lane*NODE_BITS+:NODE_BITS];
      wire [NODE_BITS-1:0] rounded = node + SAMPLE_HALF;
      wire [COEF_BITS-1:0] coefficient = mode53_reg ? node[COEF_BITS-1:0] : rounded[8+:COEF_BITS];
      wire unused_round = &{1'b0, rounded[7:0], rounded[NODE_BITS-1:8+COEF_BITS], node[NODE_BITS-1:COEF_BITS]};

      always @(posedge clk) round_reg[lane*COEF_BITS+:COEF_BITS] <= coefficient;

      wire [COEF_BITS-1:0] value = round_reg[lane*COEF_BITS+:COEF_BITS];
      wire [COEF_BITS:0] offset = bits16_reg ? OFFSET_16 : OFFSET_12;
      wire [COEF_BITS:0] maximum = bits16_reg ? MAXIMUM_16 : MAXIMUM_12;
      wire [COEF_BITS:0] shifted = {value[COEF_BITS-1], value} + offset;
      wire below = shifted[COEF_BITS];
      wire above = !below && (shifted > maximum);
      wire [COEF_BITS:0] sample = below ? {(COEF_BITS + 1) {1'b0}} : above ? maximum : shifted;
      assign clamped[lane*SAMPLE_BITS+:SAMPLE_BITS] = sample[SAMPLE_BITS-1:0];
      wire unused_sample = &{1'b0, sample[COEF_BITS:SAMPLE_BITS]};
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      round_valid_reg <= 1'b0;
      clamp_valid_reg <= 1'b0;
    end else begin
      round_valid_reg <= engine_valid;
      clamp_valid_reg <= round_valid_reg;
    end
  end

  always @(posedge clk) clamp_reg <= clamped;

  // sample pairs in flight from issue to the fifo
  wire samples_valid;
  wire samples_pop;
  wire [2*SAMPLE_BITS-1:0] samples_data;
  wire [$clog2(OUT_DEPTH+1)-1:0] samples_count;
  wire samples_ready;
  reg [$clog2(OUT_DEPTH+1)-1:0] flight_reg;

  icu_fifo_ram #(
      .WIDTH(2 * SAMPLE_BITS),
      .DEPTH(OUT_DEPTH)
  ) u_samples (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush || start),
      .in_valid (clamp_valid_reg),
      .in_ready (samples_ready),
      .in_data  (clamp_reg),
      .out_valid(samples_valid),
      .out_ready(samples_pop),
      .out_data (samples_data),
      .count    (samples_count)
  );

  always @(posedge clk) begin
    if (!rst_n || flush || start) flight_reg <= {($clog2(OUT_DEPTH + 1)) {1'b0}};
    else
      flight_reg <= flight_reg + {{($clog2(
          OUT_DEPTH + 1
      ) - 1) {1'b0}}, engine_emit} - {{($clog2(
          OUT_DEPTH + 1
      ) - 1) {1'b0}}, clamp_valid_reg};
  end

  assign engine_credit = ({1'b0, flight_reg} + {1'b0, samples_count} < OUT_DEPTH);

  // output register and skid, one or two samples a beat
  // out_ready reaches only the output register and the skid flag, because it arrives late from the
  // sample packer. The queue is popped while the skid is empty, and a beat taken in a stall waits there.
  reg out_valid_reg;
  reg out_last_reg;
  reg [OUT_LANES*SAMPLE_BITS-1:0] out_data_reg;
  reg skid_valid_reg;
  reg skid_last_reg;
  reg [OUT_LANES*SAMPLE_BITS-1:0] skid_data_reg;
  reg [BEAT_BITS-1:0] beat_reg;
  reg half_reg;
  wire load = !out_valid_reg || out_ready;
  wire take = samples_valid && !skid_valid_reg && running_reg;
  wire [OUT_LANES*SAMPLE_BITS-1:0] beat_data;

  generate
    if (OUT_LANES == 2) begin : g_pair_out
      assign beat_data   = samples_data;
      assign samples_pop = take;
      wire unused_half = &{1'b0, half_reg};
    end else begin : g_single_out
      assign beat_data   = half_reg ? samples_data[SAMPLE_BITS+:SAMPLE_BITS] : samples_data[0+:SAMPLE_BITS];
      assign samples_pop = take && half_reg;
    end
  endgenerate

  wire beat_last = (beat_reg == last_beat_reg);

  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      out_valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
      beat_reg <= {BEAT_BITS{1'b0}};
      half_reg <= 1'b0;
    end else begin
      if (load) begin
        out_valid_reg <= skid_valid_reg || take;
        skid_valid_reg <= 1'b0;
      end else if (take) begin
        skid_valid_reg <= 1'b1;
      end
      if (take) begin
        beat_reg <= beat_reg + 1'b1;
        half_reg <= !half_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      skid_data_reg <= beat_data;
      skid_last_reg <= beat_last;
    end
    if (load && skid_valid_reg) begin
      out_data_reg <= skid_data_reg;
      out_last_reg <= skid_last_reg;
    end else if (load && take) begin
      out_data_reg <= beat_data;
      out_last_reg <= beat_last;
    end
  end

  assign out_valid = out_valid_reg;
  assign out_data  = out_data_reg;
  assign out_last  = out_last_reg;

  // done after the last beat leaves
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      running_reg <= 1'b0;
      done_reg <= 1'b0;
      ecc_error_reg <= 1'b0;
    end else begin
      done_reg <= running_reg && out_valid_reg && out_ready && out_last_reg;
      if (start) running_reg <= 1'b1;
      else if (done_reg) running_reg <= 1'b0;
      if (start) ecc_error_reg <= 1'b0;
      else if (yr_uncorr && (ret_valid != {LEVELS{1'b0}})) ecc_error_reg <= 1'b1;
    end
  end

  assign done = done_reg;
  assign ecc_error = ecc_error_reg;

  wire unused = &{1'b0, addr_valid, addr_v, addr_block, addr_local, addr_quad, engine_last, shared_last,
      unused_engine_context, unused_engine_rows, unused_engine_room, unused_engine_start,
      unused_engine_pair_context, unused_engine_emits, unused_shared_emit, pairs_ready, unused_pairs_count,
      samples_ready, region_ready, region_valid[SHARED-1], shared_low_take[SHARED-1]};

endmodule
