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
  localparam BEAT_BITS = 2 + 5 + 11 + LANES + LANES * COEF_BITS;
  localparam NODE_BITS = SAMPLE_BITS + 13;
  localparam NODE_FRAC = 8;

  // level shift
  wire [LANES*COEF_BITS-1:0] shifted;
  wire [LANES*NODE_BITS-1:0] shifted_nodes;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_shift
      wire [SAMPLE_BITS-1:0] sample = in_data[lane*SAMPLE_BITS+:SAMPLE_BITS];
      wire [15:0] sample_wide = {{(16 - SAMPLE_BITS) {1'b0}}, sample};
      wire [15:0] centred = cfg_bits16 ? {~sample_wide[15], sample_wide[14:0]} :
          {{5{~sample_wide[11]}}, sample_wide[10:0]};
      assign shifted[lane*COEF_BITS+:COEF_BITS] = {{(COEF_BITS - 16) {centred[15]}}, centred};
      assign shifted_nodes[lane*NODE_BITS+:NODE_BITS] = {
        {(NODE_BITS - 16 - NODE_FRAC) {centred[15]}}, centred, {NODE_FRAC{1'b0}}
      };
    end
  endgenerate

  // segment control
  reg running_reg;
  reg done_reg;

  wire [LEVELS-1:0] level_busy;
  wire [LEVELS-1:0] beat_valid;
  wire [LEVELS-1:0] beat_ready;
  wire [LEVELS*BEAT_BITS-1:0] beat_fields;
  wire [LEVELS-1:0] low_valid;
  wire [LEVELS-1:0] low_ready;
  wire [LEVELS*COEF_BITS-1:0] low_data;
  wire [LEVELS-1:0] node_valid;
  wire [LEVELS-1:0] node_ready;
  wire [LEVELS*NODE_BITS-1:0] node_data;
  wire in_ready_53;
  wire in_ready_97;

  assign in_ready = (cfg_filter ? in_ready_97 : in_ready_53) && running_reg;

  genvar level;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam IN_LANES = (level == 1) ? LANES : 1;
      wire level_start = start && (cfg_levels >= level);
      wire in_valid_53;
      wire level_ready_53;
      wire [IN_LANES*COEF_BITS-1:0] in_data_53;
      wire in_valid_97;
      wire level_ready_97;
      wire [IN_LANES*NODE_BITS-1:0] in_data_97;
      wire busy_53;
      wire busy_97;
      wire beat_valid_53;
      wire beat_valid_97;
      wire [BEAT_BITS-1:0] beat_53;
      wire [BEAT_BITS-1:0] beat_97;

      // one set of line buffers per level, used by the filter of the segment
      localparam DEPTH = MAX_COLUMNS >> level;
      localparam ADDR_BITS = $clog2(DEPTH);
      localparam PAIR_53 = 2 * COEF_BITS;
      localparam PAIR_97 = 2 * NODE_BITS;
      wire                 buffer_re_53;
      wire [ADDR_BITS-1:0] buffer_raddr_53;
      wire [3*PAIR_53-1:0] buffer_rdata_53;
      wire [          2:0] buffer_we_53;
      wire [ADDR_BITS-1:0] buffer_waddr_53;
      wire [3*PAIR_53-1:0] buffer_wdata_53;
      wire                 buffer_re_97;
      wire [ADDR_BITS-1:0] buffer_raddr_97;
      wire [5*PAIR_97-1:0] buffer_rdata;
      wire [          4:0] buffer_we_97;
      wire [ADDR_BITS-1:0] buffer_waddr_97;
      wire [5*PAIR_97-1:0] buffer_wdata_97;
      wire [5*PAIR_97-1:0] buffer_wdata_53_wide;

      genvar ram;
      for (ram = 0; ram < 3; ram = ram + 1) begin : g_ram_53
        assign buffer_rdata_53[ram*PAIR_53+:PAIR_53] = buffer_rdata[ram*PAIR_97+:PAIR_53];
        assign buffer_wdata_53_wide[ram*PAIR_97+:PAIR_97] = {
          {(PAIR_97 - PAIR_53) {1'b0}}, buffer_wdata_53[ram*PAIR_53+:PAIR_53]
        };
      end
      assign buffer_wdata_53_wide[3*PAIR_97+:2*PAIR_97] = {(2 * PAIR_97) {1'b0}};

      icu_dwt_linebuf #(
          .DEPTH(DEPTH),
          .WIDTH(PAIR_97),
          .COUNT(5)
      ) u_buffer (
          .clk  (clk),
          .re   (cfg_filter ? buffer_re_97 : buffer_re_53),
          .raddr(cfg_filter ? buffer_raddr_97 : buffer_raddr_53),
          .rdata(buffer_rdata),
          .we   (cfg_filter ? buffer_we_97 : {2'b00, buffer_we_53}),
          .waddr(cfg_filter ? buffer_waddr_97 : buffer_waddr_53),
          .wdata(cfg_filter ? buffer_wdata_97 : buffer_wdata_53_wide)
      );

      if (level == 1) begin : g_samples
        assign in_valid_53 = in_valid && running_reg && !cfg_filter;
        assign in_data_53  = shifted;
        assign in_ready_53 = level_ready_53;
        assign in_valid_97 = in_valid && running_reg && cfg_filter;
        assign in_data_97  = shifted_nodes;
        assign in_ready_97 = level_ready_97;
      end else begin : g_low
        assign in_valid_53 = low_valid[level-2];
        assign in_data_53 = low_data[(level-2)*COEF_BITS+:COEF_BITS];
        assign low_ready[level-2] = level_ready_53;
        assign in_valid_97 = node_valid[level-2];
        assign in_data_97 = node_data[(level-2)*NODE_BITS+:NODE_BITS];
        assign node_ready[level-2] = level_ready_97;
      end

      icu_fwd53_level #(
          .LEVEL      (level),
          .IN_LANES   (IN_LANES),
          .LANES      (LANES),
          .MAX_COLUMNS(MAX_COLUMNS),
          .COEF_BITS  (COEF_BITS)
      ) u_level_53 (
          .clk           (clk),
          .rst_n         (rst_n),
          .start         (level_start && !cfg_filter),
          .flush         (flush),
          .cfg_width     (cfg_width),
          .cfg_last_level(cfg_levels == level),
          .in_valid      (in_valid_53),
          .in_ready      (level_ready_53),
          .in_data       (in_data_53),
          .beat_valid    (beat_valid_53),
          .beat_ready    (beat_ready[level-1] && !cfg_filter),
          .beat_band     (beat_53[BEAT_BITS-1-:2]),
          .beat_row      (beat_53[BEAT_BITS-3-:5]),
          .beat_col      (beat_53[BEAT_BITS-8-:11]),
          .beat_mask     (beat_53[LANES*COEF_BITS+:LANES]),
          .beat_data     (beat_53[0+:LANES*COEF_BITS]),
          .low_valid     (low_valid[level-1]),
          .low_ready     (low_ready[level-1]),
          .low_data      (low_data[(level-1)*COEF_BITS+:COEF_BITS]),
          .busy          (busy_53),
          .buffer_re     (buffer_re_53),
          .buffer_raddr  (buffer_raddr_53),
          .buffer_rdata  (buffer_rdata_53),
          .buffer_we     (buffer_we_53),
          .buffer_waddr  (buffer_waddr_53),
          .buffer_wdata  (buffer_wdata_53)
      );

      icu_fwd97_level #(
          .LEVEL      (level),
          .IN_LANES   (IN_LANES),
          .LANES      (LANES),
          .MAX_COLUMNS(MAX_COLUMNS),
          .COEF_BITS  (COEF_BITS),
          .NODE_BITS  (NODE_BITS)
      ) u_level_97 (
          .clk           (clk),
          .rst_n         (rst_n),
          .start         (level_start && cfg_filter),
          .flush         (flush),
          .cfg_width     (cfg_width),
          .cfg_last_level(cfg_levels == level),
          .in_valid      (in_valid_97),
          .in_ready      (level_ready_97),
          .in_data       (in_data_97),
          .beat_valid    (beat_valid_97),
          .beat_ready    (beat_ready[level-1] && cfg_filter),
          .beat_band     (beat_97[BEAT_BITS-1-:2]),
          .beat_row      (beat_97[BEAT_BITS-3-:5]),
          .beat_col      (beat_97[BEAT_BITS-8-:11]),
          .beat_mask     (beat_97[LANES*COEF_BITS+:LANES]),
          .beat_data     (beat_97[0+:LANES*COEF_BITS]),
          .low_valid     (node_valid[level-1]),
          .low_ready     (node_ready[level-1]),
          .low_data      (node_data[(level-1)*NODE_BITS+:NODE_BITS]),
          .busy          (busy_97),
          .buffer_re     (buffer_re_97),
          .buffer_raddr  (buffer_raddr_97),
          .buffer_rdata  (buffer_rdata),
          .buffer_we     (buffer_we_97),
          .buffer_waddr  (buffer_waddr_97),
          .buffer_wdata  (buffer_wdata_97)
      );

      assign beat_valid[level-1] = cfg_filter ? beat_valid_97 : beat_valid_53;
      assign beat_fields[(level-1)*BEAT_BITS+:BEAT_BITS] = cfg_filter ? beat_97 : beat_53;
      assign level_busy[level-1] = busy_53 || busy_97;
    end
  endgenerate

  // the last level hands no low band on
  assign low_ready[LEVELS-1]  = 1'b1;
  assign node_ready[LEVELS-1] = 1'b1;
  wire unused_low = &{1'b0, low_valid[LEVELS-1], low_data[(LEVELS-1)*COEF_BITS+:COEF_BITS], node_valid[LEVELS-1],
                      node_data[(LEVELS-1)*NODE_BITS+:NODE_BITS]};

  // output register; finer levels first, so every child quad reaches the tree
  // writer before the beat that completes its parent
  reg out_valid_reg;
  reg [2:0] out_level_reg;
  reg [BEAT_BITS-1:0] out_fields_reg;
  wire load = !out_valid_reg || out_ready;

  reg [LEVELS-1:0] grant;
  reg [2:0] grant_level;
  reg [BEAT_BITS-1:0] grant_fields;
  integer index;

  always @(*) begin
    grant = {LEVELS{1'b0}};
    grant_level = 3'd0;
    grant_fields = beat_fields[0+:BEAT_BITS];
    for (index = 0; index < LEVELS; index = index + 1) begin
      if (beat_valid[index] && grant == {LEVELS{1'b0}}) begin
        grant = {{(LEVELS - 1) {1'b0}}, 1'b1} << index;
        grant_level = index[2:0] + 3'd1;
        grant_fields = beat_fields[index*BEAT_BITS+:BEAT_BITS];
      end
    end
  end

  assign beat_ready = load ? grant : {LEVELS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || flush) out_valid_reg <= 1'b0;
    else if (load) out_valid_reg <= |beat_valid;
  end

  always @(posedge clk) begin
    if (load) begin
      out_level_reg  <= grant_level;
      out_fields_reg <= grant_fields;
    end
  end

  assign out_valid = out_valid_reg;
  assign out_level = out_level_reg;
  assign {out_band, out_row, out_col, out_mask, out_data} = out_fields_reg;

  // done once every level and the output register are empty
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      running_reg <= 1'b0;
      done_reg <= 1'b0;
    end else begin
      done_reg <= running_reg && !done_reg && !start && (level_busy == {LEVELS{1'b0}}) && !out_valid_reg;
      if (start) running_reg <= 1'b1;
      else if (done_reg) running_reg <= 1'b0;
    end
  end

  assign done = done_reg;

endmodule
