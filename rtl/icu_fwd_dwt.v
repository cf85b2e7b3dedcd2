`include "icu_defs.vh"

module icu_fwd_dwt #(
    parameter SAMPLES_PER_CLOCK = 2,
    parameter MAX_COLUMNS = 2048,
    parameter SAMPLE_BITS = 16,
    parameter COEF_BITS = SAMPLE_BITS + 6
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

    input  wire                                     in_valid,
    output wire                                     in_ready,
    input  wire [SAMPLES_PER_CLOCK*SAMPLE_BITS-1:0] in_data,

    output wire                                   out_valid,
    input  wire                                   out_ready,
    output wire [                            2:0] out_level,
    output wire [                            1:0] out_band,
    output wire [                            4:0] out_row,
    output wire [                           10:0] out_col,
    output wire [          SAMPLES_PER_CLOCK-1:0] out_mask,
    output wire [SAMPLES_PER_CLOCK*COEF_BITS-1:0] out_data
);

  localparam LANES = SAMPLES_PER_CLOCK;
  localparam LEVELS = `ICU_MAX_LEVELS;
  localparam BEAT_BITS = 3 + 2 + 5 + 11 + LANES + LANES * COEF_BITS;
  localparam NODE_BITS = SAMPLE_BITS + 13;
  localparam NODE_FRAC = 8;

  // segment configuration
  reg mode53_reg;
  reg bits16_reg;

  always @(posedge clk) begin
    if (start) begin
      mode53_reg <= !cfg_filter;
      bits16_reg <= cfg_bits16;
    end
  end

  // level shift; 9/7 nodes carry eight fraction bits
  wire [LANES*NODE_BITS-1:0] shifted;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_shift
      wire [SAMPLE_BITS-1:0] sample = in_data[lane*SAMPLE_BITS+:SAMPLE_BITS];
      wire [15:0] sample_wide = {{(16 - SAMPLE_BITS) {1'b0}}, sample};
      wire [15:0] centred = bits16_reg ? {~sample_wide[15], sample_wide[14:0]} :
          {{5{~sample_wide[11]}}, sample_wide[10:0]};
      assign shifted[lane*NODE_BITS+:NODE_BITS] = mode53_reg ?
          {{(NODE_BITS - 16) {centred[15]}}, centred} :
          {{(NODE_BITS - 16 - NODE_FRAC) {centred[15]}}, centred, {NODE_FRAC{1'b0}}};
    end
  endgenerate

  // segment control
  reg                  running_reg;
  reg                  done_reg;

  // level 1 at the input rate, levels 2 to 4 on one engine at a sample per clock
  wire                 first_busy;
  wire                 shared_busy;
  wire                 first_ready;
  wire                 link_valid;
  wire                 link_ready;
  wire [NODE_BITS-1:0] link_data;
  wire [          1:0] beat_valid;
  wire [          1:0] beat_ready;
  wire [BEAT_BITS-1:0] beat_fields    [0:1];

  // hold the input while a coarse beat waits for the output port, because
  // level 1 would otherwise run more rows ahead of its parents than the tree
  // writer's child table holds; a sample already offered to the engine stays
  // offered until it is taken
  wire                 first_in_valid;
  reg                  offered_reg;

  always @(posedge clk) begin
    if (!rst_n || flush || start) offered_reg <= 1'b0;
    else offered_reg <= first_in_valid && !first_ready;
  end

  wire input_hold = beat_valid[1] && !offered_reg;
  assign first_in_valid = in_valid && running_reg && !input_hold;
  assign in_ready = first_ready && running_reg && !input_hold;

  icu_fwd_engine #(
      .FIRST_LEVEL(1),
      .LAST_LEVEL (1),
      .IN_LANES   (LANES),
      .LANES      (LANES),
      .MAX_COLUMNS(MAX_COLUMNS),
      .NODE_BITS  (NODE_BITS),
      .COEF_BITS  (COEF_BITS)
  ) u_first (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .flush     (flush),
      .mode53    (mode53_reg),
      .cfg_width (cfg_width),
      .cfg_levels(cfg_levels),
      .in_valid  (first_in_valid),
      .in_ready  (first_ready),
      .in_data   (shifted),
      .beat_valid(beat_valid[0]),
      .beat_ready(beat_ready[0]),
      .beat_level(beat_fields[0][BEAT_BITS-1-:3]),
      .beat_band (beat_fields[0][BEAT_BITS-4-:2]),
      .beat_row  (beat_fields[0][BEAT_BITS-6-:5]),
      .beat_col  (beat_fields[0][BEAT_BITS-11-:11]),
      .beat_mask (beat_fields[0][LANES*COEF_BITS+:LANES]),
      .beat_data (beat_fields[0][0+:LANES*COEF_BITS]),
      .low_valid (link_valid),
      .low_ready (link_ready),
      .low_data  (link_data),
      .busy      (first_busy)
  );

  wire                 shared_low_valid;
  wire [NODE_BITS-1:0] shared_low_data;

  icu_fwd_engine #(
      .FIRST_LEVEL(2),
      .LAST_LEVEL (LEVELS),
      .IN_LANES   (1),
      .LANES      (LANES),
      .MAX_COLUMNS(MAX_COLUMNS),
      .NODE_BITS  (NODE_BITS),
      .COEF_BITS  (COEF_BITS)
  ) u_shared (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .flush     (flush),
      .mode53    (mode53_reg),
      .cfg_width (cfg_width),
      .cfg_levels(cfg_levels),
      .in_valid  (link_valid),
      .in_ready  (link_ready),
      .in_data   (link_data),
      .beat_valid(beat_valid[1]),
      .beat_ready(beat_ready[1]),
      .beat_level(beat_fields[1][BEAT_BITS-1-:3]),
      .beat_band (beat_fields[1][BEAT_BITS-4-:2]),
      .beat_row  (beat_fields[1][BEAT_BITS-6-:5]),
      .beat_col  (beat_fields[1][BEAT_BITS-11-:11]),
      .beat_mask (beat_fields[1][LANES*COEF_BITS+:LANES]),
      .beat_data (beat_fields[1][0+:LANES*COEF_BITS]),
      .low_valid (shared_low_valid),
      .low_ready (1'b1),
      .low_data  (shared_low_data),
      .busy      (shared_busy)
  );

  // the last level hands no low band on
  wire unused_low = &{1'b0, shared_low_valid, shared_low_data};

  // output register; level 1 first, so every child quad reaches the tree
  // writer before the beat that completes its parent
  reg out_valid_reg;
  reg [BEAT_BITS-1:0] out_fields_reg;
  wire load = !out_valid_reg || out_ready;
  wire grant_first = beat_valid[0];

  assign beat_ready = load ? {!grant_first, grant_first} : 2'b00;

  always @(posedge clk) begin
    if (!rst_n || flush) out_valid_reg <= 1'b0;
    else if (load) out_valid_reg <= |beat_valid;
  end

  always @(posedge clk) begin
    if (load) out_fields_reg <= grant_first ? beat_fields[0] : beat_fields[1];
  end

  assign out_valid = out_valid_reg;
  assign {out_level, out_band, out_row, out_col, out_mask, out_data} = out_fields_reg;

  // done once both engines and the output register are empty
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      running_reg <= 1'b0;
      done_reg <= 1'b0;
    end else begin
      done_reg <= running_reg && !done_reg && !start && !first_busy && !shared_busy && !out_valid_reg;
      if (start) running_reg <= 1'b1;
      else if (done_reg) running_reg <= 1'b0;
    end
  end

  assign done = done_reg;

endmodule
