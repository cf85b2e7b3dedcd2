`include "icu_defs.vh"

module icu_fwd_engine #(
    parameter FIRST_LEVEL = 1,
    parameter LAST_LEVEL = 1,
    parameter IN_LANES = 1,
    parameter LANES = 2,
    parameter MAX_COLUMNS = 2048,
    parameter NODE_BITS = 29,
    parameter COEF_BITS = 22,
    parameter QUEUE_DEPTH = 8,
    parameter LOW_DEPTH = 4
) (
    input wire clk,
    input wire rst_n,

    input wire                       start,
    input wire                       flush,
    input wire                       mode53,
    input wire [`ICU_WIDTH_BITS-1:0] cfg_width,
    input wire [                2:0] cfg_levels,

    input  wire                          in_valid,
    output wire                          in_ready,
    input  wire [IN_LANES*NODE_BITS-1:0] in_data,

    output wire                       beat_valid,
    input  wire                       beat_ready,
    output wire [                2:0] beat_level,
    output wire [                1:0] beat_band,
    output wire [                4:0] beat_row,
    output wire [               10:0] beat_col,
    output wire [          LANES-1:0] beat_mask,
    output wire [LANES*COEF_BITS-1:0] beat_data,

    output wire                 low_valid,
    input  wire                 low_ready,
    output wire [NODE_BITS-1:0] low_data,

    output wire busy
);

  localparam ROW_BITS = 6;
  localparam BEAT_BITS = 11;
  localparam WORD_BITS = 11;
  localparam [ROW_BITS-1:0] TAIL_PASSES = 4;

  wire clear = start || flush;

  // segment configuration
  reg [2:0] levels_reg;
  reg [BEAT_BITS-1:0] last_beat_reg[FIRST_LEVEL:LAST_LEVEL];

  // no levels after a reset or a flush, so that no pass is chosen until the
  // next start; a flush wins over a start in the same cycle, whose segment
  // does not run
  always @(posedge clk) begin
    if (!rst_n || flush) levels_reg <= 3'd0;
    else if (start) levels_reg <= cfg_levels;
  end

  genvar level;
  generate
    for (level = FIRST_LEVEL; level <= LAST_LEVEL; level = level + 1) begin : g_beats
      wire [`ICU_WIDTH_BITS-1:0] beats = cfg_width >> (level - 1 + IN_LANES - 1);

      always @(posedge clk) begin
        if (start) last_beat_reg[level] <= beats[BEAT_BITS-1:0] - 1'b1;
      end

      wire unused_beats = &{1'b0, beats};
    end
  endgenerate

  // row sources: the input port, then one low-low FIFO per coarser level
  wire [LAST_LEVEL:FIRST_LEVEL] source_valid;
  wire [LAST_LEVEL:FIRST_LEVEL] source_ready;
  wire [IN_LANES*NODE_BITS-1:0] source_data[FIRST_LEVEL:LAST_LEVEL];
  wire pack_low_valid;
  wire pack_low_ready;
  wire [2:0] pack_low_level;
  wire [NODE_BITS-1:0] pack_low_data;
  wire [LAST_LEVEL:FIRST_LEVEL] fifo_busy;
  wire [LAST_LEVEL:FIRST_LEVEL] fifo_ready;
  wire [LAST_LEVEL:FIRST_LEVEL] fifo_row;

  assign source_valid[FIRST_LEVEL] = in_valid;
  assign source_data[FIRST_LEVEL] = in_data;
  assign in_ready = source_ready[FIRST_LEVEL];
  assign fifo_busy[FIRST_LEVEL] = 1'b0;
  assign fifo_ready[FIRST_LEVEL] = 1'b0;
  assign fifo_row[FIRST_LEVEL] = 1'b0;

  generate
    for (level = FIRST_LEVEL + 1; level <= LAST_LEVEL; level = level + 1) begin : g_fifo
      localparam DEPTH = MAX_COLUMNS >> (level - 1);
      localparam integer SOURCE = level - 1;
      localparam [2:0] SOURCE_LEVEL = SOURCE[2:0];
      wire push = pack_low_valid && (pack_low_level == SOURCE_LEVEL);
      wire [$clog2(DEPTH+1)-1:0] count;

      icu_fifo_ram #(
          .WIDTH(NODE_BITS),
          .DEPTH(DEPTH)
      ) u_low_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (clear),
          .in_valid (push),
          .in_ready (fifo_ready[level]),
          .in_data  (pack_low_data),
          .out_valid(source_valid[level]),
          .out_ready(source_ready[level]),
          .out_data (source_data[level]),
          .count    (count)
      );

      // a row is taken only once it is whole, so the front never waits on
      // the pass that is still writing it
      assign fifo_busy[level] = (count != 0);
      assign fifo_row[level] = ({{BEAT_BITS{1'b0}}, count} > {{$clog2(
          DEPTH + 1
      ) {1'b0}}, last_beat_reg[level]});
    end
  endgenerate

  // the last level of this engine hands its low-low rows out
  assign low_valid = pack_low_valid && (pack_low_level == LAST_LEVEL);
  assign low_data = pack_low_data;
  assign pack_low_ready = (pack_low_level == LAST_LEVEL) ? low_ready : fifo_ready[pack_low_level+3'd1];

  // front: one pass at a time, an input row or a tail pass, and per level
  // whether a low-low row waits in its FIFO
  reg [ROW_BITS-1:0] next_pass_reg[FIRST_LEVEL:LAST_LEVEL];
  reg [LAST_LEVEL+1:FIRST_LEVEL] waiting_reg;
  reg unit_busy_reg;
  reg unit_tail_reg;
  reg unit_first_reg;
  reg [2:0] unit_level_reg;
  reg [BEAT_BITS-1:0] unit_beat_reg;

  wire row_busy;
  wire row_ready;
  wire tail_done;
  wire row_fire = unit_busy_reg && !unit_tail_reg && source_valid[unit_level_reg] && row_ready;
  wire row_end = row_fire && (unit_beat_reg == last_beat_reg[unit_level_reg]);
  wire unit_free = !unit_busy_reg || row_end || (unit_tail_reg && tail_done);

  reg [LAST_LEVEL:FIRST_LEVEL] candidate;
  reg [LAST_LEVEL:FIRST_LEVEL] active;
  reg [LAST_LEVEL:FIRST_LEVEL] real_pass;
  reg [LAST_LEVEL:FIRST_LEVEL] emits;
  reg choose;
  reg [2:0] chosen;
  integer index;
  integer slot;

  always @(*) begin
    candidate = {(LAST_LEVEL - FIRST_LEVEL + 1) {1'b0}};
    for (index = FIRST_LEVEL; index <= LAST_LEVEL; index = index + 1) begin
      active[index] = (index <= levels_reg) &&
          (next_pass_reg[index] < (6'd32 >> (index - 1)) + TAIL_PASSES);
      real_pass[index] = next_pass_reg[index] < (6'd32 >> (index - 1));
      emits[index] = next_pass_reg[index][0] && (next_pass_reg[index] >= 6'd5) && (index < levels_reg) &&
          (index < LAST_LEVEL);
      candidate[index] = active[index] && !(emits[index] && index < LAST_LEVEL && waiting_reg[index+1]) &&
          (real_pass[index] ? ((index == FIRST_LEVEL) ? (FIRST_LEVEL == 1 || in_valid) :
               (waiting_reg[index] && fifo_row[index])) :
           !row_busy);
    end
    choose = 1'b0;
    chosen = FIRST_LEVEL[2:0];
    for (index = LAST_LEVEL; index >= FIRST_LEVEL; index = index - 1) begin
      if (candidate[index]) begin
        choose = 1'b1;
        chosen = index[2:0];
      end
    end
    choose = choose && unit_free;
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      unit_busy_reg  <= 1'b0;
      unit_tail_reg  <= 1'b0;
      unit_first_reg <= 1'b0;
      unit_level_reg <= FIRST_LEVEL[2:0];
      unit_beat_reg  <= {BEAT_BITS{1'b0}};
      waiting_reg    <= {(LAST_LEVEL - FIRST_LEVEL + 2) {1'b0}};
      for (slot = FIRST_LEVEL; slot <= LAST_LEVEL; slot = slot + 1) begin
        next_pass_reg[slot] <= {ROW_BITS{1'b0}};
      end
    end else begin
      if (row_fire) begin
        unit_first_reg <= 1'b0;
        unit_beat_reg  <= unit_beat_reg + 1'b1;
      end
      if (unit_free) unit_busy_reg <= 1'b0;
      if (choose) begin
        unit_busy_reg <= 1'b1;
        unit_tail_reg <= !real_pass[chosen];
        unit_first_reg <= 1'b1;
        unit_level_reg <= chosen;
        unit_beat_reg <= {BEAT_BITS{1'b0}};
        next_pass_reg[chosen] <= next_pass_reg[chosen] + 1'b1;
        if (chosen > FIRST_LEVEL && real_pass[chosen]) waiting_reg[chosen] <= 1'b0;
        if (emits[chosen]) waiting_reg[chosen+1] <= 1'b1;
      end
    end
  end

  generate
    for (level = FIRST_LEVEL; level <= LAST_LEVEL; level = level + 1) begin : g_ready
      assign source_ready[level] = unit_busy_reg && !unit_tail_reg && (unit_level_reg == level) && row_ready;
    end
  endgenerate

  // row and column stages
  wire                 row_valid;
  wire                 row_take;
  wire [          2:0] row_level;
  wire [NODE_BITS-1:0] row_low;
  wire [NODE_BITS-1:0] row_high;

  icu_fwd_row #(
      .IN_LANES (IN_LANES),
      .NODE_BITS(NODE_BITS)
  ) u_row (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .mode53   (mode53),
      .in_valid (unit_busy_reg && !unit_tail_reg && source_valid[unit_level_reg]),
      .in_ready (row_ready),
      .in_level (unit_level_reg),
      .in_first (unit_first_reg),
      .in_last  (row_end),
      .in_data  (source_data[unit_level_reg]),
      .out_valid(row_valid),
      .out_take (row_take),
      .out_level(row_level),
      .out_low  (row_low),
      .out_high (row_high),
      .busy     (row_busy)
  );

  wire                 hold;
  wire                 col_valid;
  wire                 col_odd;
  wire [          2:0] col_level;
  wire [          4:0] col_row;
  wire [WORD_BITS-1:0] col_word;
  wire                 col_last;
  wire [COEF_BITS-1:0] col_low;
  wire [COEF_BITS-1:0] col_high;
  wire [NODE_BITS-1:0] col_low_node;
  wire                 col_busy;
  wire                 pack_busy;

  // One lane lifts both columns where the input and the output port both
  // carry a sample per clock. With a two-sample port the shared engine keeps
  // two lanes, because its tail passes would otherwise set the segment time.
  icu_fwd_col #(
      .FIRST_LEVEL(FIRST_LEVEL),
      .LAST_LEVEL (LAST_LEVEL),
      .MAX_COLUMNS(MAX_COLUMNS),
      .NODE_BITS  (NODE_BITS),
      .COEF_BITS  (COEF_BITS),
      .WORD_BITS  (WORD_BITS),
      .SERIAL     (IN_LANES == 1 && LANES == 1)
  ) u_col (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .flush       (flush),
      .mode53      (mode53),
      .cfg_width   (cfg_width),
      .in_valid    (row_valid),
      .in_take     (row_take),
      .in_level    (row_level),
      .in_low      (row_low),
      .in_high     (row_high),
      .tail_go     (unit_busy_reg && unit_tail_reg),
      .tail_level  (unit_level_reg),
      .tail_done   (tail_done),
      .hold        (hold),
      .out_valid   (col_valid),
      .out_odd     (col_odd),
      .out_level   (col_level),
      .out_row     (col_row),
      .out_word    (col_word),
      .out_last    (col_last),
      .out_low     (col_low),
      .out_high    (col_high),
      .out_low_node(col_low_node),
      .busy        (col_busy)
  );

  icu_fwd_pack #(
      .LANES      (LANES),
      .COEF_BITS  (COEF_BITS),
      .LOW_BITS   (NODE_BITS),
      .WORD_BITS  (WORD_BITS),
      .ENTRY_DEPTH(QUEUE_DEPTH),
      .LOW_DEPTH  (LOW_DEPTH)
  ) u_pack (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .flush      (flush),
      .cfg_levels (levels_reg),
      .hold       (hold),
      .in_valid   (col_valid),
      .in_odd     (col_odd),
      .in_level   (col_level),
      .in_row     (col_row),
      .in_word    (col_word),
      .in_last    (col_last),
      .in_low     (col_low),
      .in_high    (col_high),
      .in_low_node(col_low_node),
      .beat_valid (beat_valid),
      .beat_ready (beat_ready),
      .beat_level (beat_level),
      .beat_band  (beat_band),
      .beat_row   (beat_row),
      .beat_col   (beat_col),
      .beat_mask  (beat_mask),
      .beat_data  (beat_data),
      .low_valid  (pack_low_valid),
      .low_ready  (pack_low_ready),
      .low_level  (pack_low_level),
      .low_data   (pack_low_data),
      .busy       (pack_busy)
  );

  assign busy = (|active) || unit_busy_reg || row_busy || col_busy || pack_busy || (|fifo_busy);

endmodule
