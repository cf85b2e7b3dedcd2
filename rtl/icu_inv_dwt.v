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
  // tree address (2) and buffer read (3)
  localparam RETURN_LATENCY = 5;
  localparam BEAT_BITS = `ICU_WIDTH_BITS + 5;
  localparam NODE_BITS = SAMPLE_BITS + 15;
  localparam [COEF_BITS:0] OFFSET_12 = 1 << 11;
  localparam [COEF_BITS:0] OFFSET_16 = 1 << 15;
  localparam [COEF_BITS:0] MAXIMUM_12 = (1 << 12) - 1;
  localparam [COEF_BITS:0] MAXIMUM_16 = (1 << 16) - 1;

  // segment control
  reg running_reg;
  reg done_reg;
  reg ecc_error_reg;

  // per level, both filters; the filter of the segment requests and streams
  wire [LEVELS-1:0] req_valid;
  reg [LEVELS-1:0] req_grant;
  wire [LEVELS*2-1:0] req_band;
  wire [LEVELS*5-1:0] req_qrow;
  wire [LEVELS*11-1:0] req_qcol;
  wire [LEVELS-1:0] ret_valid;
  wire [LEVELS-1:0] level_busy;
  wire [LEVELS:0] low_valid;
  wire [LEVELS:0] low_ready;
  wire [(LEVELS+1)*COEF_BITS-1:0] low_data;
  wire [LEVELS:0] node_valid;
  wire [LEVELS:0] node_ready;
  wire [(LEVELS+1)*NODE_BITS-1:0] node_data;
  wire level1_valid;
  wire level1_ready;
  wire [OUT_LANES*COEF_BITS-1:0] level1_data;

  assign low_valid[LEVELS] = 1'b0;
  assign low_data[LEVELS*COEF_BITS+:COEF_BITS] = {COEF_BITS{1'b0}};
  assign node_valid[LEVELS] = 1'b0;
  assign node_data[LEVELS*NODE_BITS+:NODE_BITS] = {NODE_BITS{1'b0}};

  genvar level;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam LEVEL_LANES = (level == 1) ? OUT_LANES : 1;
      localparam OUT_BITS_97 = (level == 1) ? COEF_BITS : NODE_BITS;
      localparam DEPTH = MAX_COLUMNS >> level;
      localparam ADDR_BITS = $clog2(DEPTH);
      localparam PAIR_53 = 2 * COEF_BITS;
      localparam PAIR_97 = 2 * NODE_BITS;
      wire                               level_start = start && (cfg_levels >= level);
      wire                               word_valid;
      wire                               word_take_53;
      wire                               word_take_97;
      wire [            4*COEF_BITS-1:0] word_data;
      wire                               fetch_busy;
      wire                               busy_53;
      wire                               busy_97;
      wire                               out_valid_53;
      wire                               out_ready_53;
      wire [  LEVEL_LANES*COEF_BITS-1:0] out_data_53;
      wire                               out_valid_97;
      wire                               out_ready_97;
      wire [LEVEL_LANES*OUT_BITS_97-1:0] out_data_97;

      // coefficients of this level from the reconstruction buffer
      icu_inv_fetch #(
          .LEVEL      (level),
          .MAX_COLUMNS(MAX_COLUMNS),
          .SAMPLE_BITS(SAMPLE_BITS),
          .COEF_BITS  (COEF_BITS)
      ) u_fetch (
          .clk       (clk),
          .rst_n     (rst_n),
          .start     (level_start),
          .flush     (flush),
          .cfg_width (cfg_width),
          .cfg_top   (cfg_levels == level),
          .cfg_filter(cfg_filter),
          .cfg_bits16(cfg_bits16),
          .req_valid (req_valid[level-1]),
          .req_grant (req_grant[level-1]),
          .req_band  (req_band[(level-1)*2+:2]),
          .req_qrow  (req_qrow[(level-1)*5+:5]),
          .req_qcol  (req_qcol[(level-1)*11+:11]),
          .ret_valid (ret_valid[level-1]),
          .ret_quad  (yr_quad),
          .word_valid(word_valid),
          .word_take (cfg_filter ? word_take_97 : word_take_53),
          .word_data (word_data),
          .busy      (fetch_busy)
      );

      // one set of line buffers per level, used by the filter of the segment
      wire                 buffer_re_53;
      wire [ADDR_BITS-1:0] buffer_raddr_53;
      wire [2*PAIR_53-1:0] buffer_rdata_53;
      wire [          1:0] buffer_we_53;
      wire [ADDR_BITS-1:0] buffer_waddr_53;
      wire [2*PAIR_53-1:0] buffer_wdata_53;
      wire                 buffer_re_97;
      wire [ADDR_BITS-1:0] buffer_raddr_97;
      wire [5*PAIR_97-1:0] buffer_rdata;
      wire [          4:0] buffer_we_97;
      wire [ADDR_BITS-1:0] buffer_waddr_97;
      wire [5*PAIR_97-1:0] buffer_wdata_97;
      wire [5*PAIR_97-1:0] buffer_wdata_53_wide;

      genvar ram;
      for (ram = 0; ram < 2; ram = ram + 1) begin : g_ram_53
        assign buffer_rdata_53[ram*PAIR_53+:PAIR_53] = buffer_rdata[ram*PAIR_97+:PAIR_53];
        assign buffer_wdata_53_wide[ram*PAIR_97+:PAIR_97] = {
          {(PAIR_97 - PAIR_53) {1'b0}}, buffer_wdata_53[ram*PAIR_53+:PAIR_53]
        };
      end
      assign buffer_wdata_53_wide[2*PAIR_97+:3*PAIR_97] = {(3 * PAIR_97) {1'b0}};

      icu_dwt_linebuf #(
          .DEPTH(DEPTH),
          .WIDTH(PAIR_97),
          .COUNT(5)
      ) u_buffer (
          .clk  (clk),
          .re   (cfg_filter ? buffer_re_97 : buffer_re_53),
          .raddr(cfg_filter ? buffer_raddr_97 : buffer_raddr_53),
          .rdata(buffer_rdata),
          .we   (cfg_filter ? buffer_we_97 : {3'b000, buffer_we_53}),
          .waddr(cfg_filter ? buffer_waddr_97 : buffer_waddr_53),
          .wdata(cfg_filter ? buffer_wdata_97 : buffer_wdata_53_wide)
      );

      icu_inv53_level #(
          .LEVEL      (level),
          .OUT_LANES  (LEVEL_LANES),
          .MAX_COLUMNS(MAX_COLUMNS),
          .SAMPLE_BITS(SAMPLE_BITS),
          .COEF_BITS  (COEF_BITS)
      ) u_level_53 (
          .clk         (clk),
          .rst_n       (rst_n),
          .start       (level_start && !cfg_filter),
          .flush       (flush),
          .cfg_width   (cfg_width),
          .cfg_top     (cfg_levels == level),
          .cfg_bits16  (cfg_bits16),
          .word_valid  (word_valid && !cfg_filter),
          .word_take   (word_take_53),
          .word_data   (word_data),
          .low_valid   (low_valid[level]),
          .low_ready   (low_ready[level]),
          .low_data    (low_data[level*COEF_BITS+:COEF_BITS]),
          .out_valid   (out_valid_53),
          .out_ready   (out_ready_53),
          .out_data    (out_data_53),
          .busy        (busy_53),
          .buffer_re   (buffer_re_53),
          .buffer_raddr(buffer_raddr_53),
          .buffer_rdata(buffer_rdata_53),
          .buffer_we   (buffer_we_53),
          .buffer_waddr(buffer_waddr_53),
          .buffer_wdata(buffer_wdata_53)
      );

      icu_inv97_level #(
          .LEVEL      (level),
          .OUT_LANES  (LEVEL_LANES),
          .MAX_COLUMNS(MAX_COLUMNS),
          .SAMPLE_BITS(SAMPLE_BITS),
          .COEF_BITS  (COEF_BITS),
          .NODE_BITS  (NODE_BITS)
      ) u_level_97 (
          .clk         (clk),
          .rst_n       (rst_n),
          .start       (level_start && cfg_filter),
          .flush       (flush),
          .cfg_width   (cfg_width),
          .cfg_top     (cfg_levels == level),
          .cfg_bits16  (cfg_bits16),
          .word_valid  (word_valid && cfg_filter),
          .word_take   (word_take_97),
          .word_data   (word_data),
          .low_valid   (node_valid[level]),
          .low_ready   (node_ready[level]),
          .low_data    (node_data[level*NODE_BITS+:NODE_BITS]),
          .out_valid   (out_valid_97),
          .out_ready   (out_ready_97),
          .out_data    (out_data_97),
          .busy        (busy_97),
          .buffer_re   (buffer_re_97),
          .buffer_raddr(buffer_raddr_97),
          .buffer_rdata(buffer_rdata),
          .buffer_we   (buffer_we_97),
          .buffer_waddr(buffer_waddr_97),
          .buffer_wdata(buffer_wdata_97)
      );

      assign level_busy[level-1] = fetch_busy || busy_53 || busy_97;

      if (level == 1) begin : g_samples
        assign level1_valid = cfg_filter ? out_valid_97 : out_valid_53;
        assign out_ready_53 = level1_ready && !cfg_filter;
        assign out_ready_97 = level1_ready && cfg_filter;
        assign level1_data = cfg_filter ? out_data_97 : out_data_53;
        assign low_valid[0] = 1'b0;
        assign low_ready[0] = 1'b0;
        assign low_data[0+:COEF_BITS] = {COEF_BITS{1'b0}};
        assign node_valid[0] = 1'b0;
        assign node_ready[0] = 1'b0;
        assign node_data[0+:NODE_BITS] = {NODE_BITS{1'b0}};
      end else begin : g_low
        assign low_valid[level-1] = out_valid_53;
        assign out_ready_53 = low_ready[level-1];
        assign low_data[(level-1)*COEF_BITS+:COEF_BITS] = out_data_53;
        assign node_valid[level-1] = out_valid_97;
        assign out_ready_97 = node_ready[level-1];
        assign node_data[(level-1)*NODE_BITS+:NODE_BITS] = out_data_97;
      end
    end
  endgenerate

  // buffer read arbiter, coarser levels first
  reg [2:0] grant_level;
  reg [1:0] grant_band;
  reg [4:0] grant_qrow;
  reg [10:0] grant_qcol;
  integer index;

  always @(*) begin
    req_grant   = {LEVELS{1'b0}};
    grant_level = 3'd1;
    grant_band  = req_band[0+:2];
    grant_qrow  = req_qrow[0+:5];
    grant_qcol  = req_qcol[0+:11];
    for (index = LEVELS - 1; index >= 0; index = index - 1) begin
      if (req_valid[index] && req_grant == {LEVELS{1'b0}}) begin
        req_grant   = {{(LEVELS - 1) {1'b0}}, 1'b1} << index;
        grant_level = index[2:0] + 3'd1;
        grant_band  = req_band[index*2+:2];
        grant_qrow  = req_qrow[index*5+:5];
        grant_qcol  = req_qcol[index*11+:11];
      end
    end
  end

  wire        any_grant = |req_grant;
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
      .cfg_width (cfg_width),
      .cfg_levels(cfg_levels),
      .in_valid  (any_grant),
      .in_level  (grant_level),
      .in_band   (grant_band),
      .in_qrow   (grant_qrow),
      .in_qcol   (grant_qcol),
      .out_valid (addr_valid),
      .out_bank  (yr_bank),
      .out_addr  (yr_addr),
      .out_v     (addr_v),
      .out_block (addr_block),
      .out_local (addr_local),
      .out_quad  (addr_quad)
  );

  assign yr_en = addr_valid;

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

  // level shift back, clamp, output register
  reg out_valid_reg;
  reg out_last_reg;
  reg [OUT_LANES*SAMPLE_BITS-1:0] out_data_reg;
  reg [BEAT_BITS-1:0] beat_reg;
  wire load = !out_valid_reg || out_ready;
  wire [OUT_LANES*SAMPLE_BITS-1:0] clamped;

  assign level1_ready = load && running_reg;

  genvar lane;
  generate
    for (lane = 0; lane < OUT_LANES; lane = lane + 1) begin : g_lane
      wire [COEF_BITS-1:0] value = level1_data[lane*COEF_BITS+:COEF_BITS];
      wire [COEF_BITS:0] offset = cfg_bits16 ? OFFSET_16 : OFFSET_12;
      wire [COEF_BITS:0] maximum = cfg_bits16 ? MAXIMUM_16 : MAXIMUM_12;
      wire [COEF_BITS:0] shifted = {value[COEF_BITS-1], value} + offset;
      wire below = shifted[COEF_BITS];
      wire above = !below && (shifted > maximum);
      wire [COEF_BITS:0] sample = below ? {(COEF_BITS + 1) {1'b0}} : above ? maximum : shifted;
      assign clamped[lane*SAMPLE_BITS+:SAMPLE_BITS] = sample[SAMPLE_BITS-1:0];
      wire unused_sample = &{1'b0, sample[COEF_BITS:SAMPLE_BITS]};
    end
  endgenerate

  // beats of the segment: 32 * W / SAMPLES_PER_CLOCK
  wire [BEAT_BITS-1:0] total_beats = {cfg_width, 5'd0} >> (OUT_LANES - 1);
  wire beat_last = (beat_reg == total_beats - 1'b1);
  wire take = level1_valid && level1_ready;

  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      out_valid_reg <= 1'b0;
      beat_reg <= {BEAT_BITS{1'b0}};
    end else begin
      if (load) out_valid_reg <= take;
      if (take) beat_reg <= beat_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      out_data_reg <= clamped;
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

  wire unused = &{1'b0, addr_v, addr_block, addr_local, addr_quad, level_busy, low_valid[0], low_ready[LEVELS],
      low_data[0+:COEF_BITS], node_valid[0], node_ready[LEVELS], node_data[0+:NODE_BITS]};

endmodule
