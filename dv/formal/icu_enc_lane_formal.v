`include "icu_defs.vh"

module icu_enc_lane_formal #(
    parameter LANES = 4,
    parameter LANE = 0,
    parameter MAX_COLUMNS = 64,
    parameter SAMPLE_BITS = 12,
    parameter QUAD_BITS = 4 * (SAMPLE_BITS + 6),
    parameter BUFFER_WORDS = 1 << $clog2(MAX_COLUMNS * 19 / 64 * (4 / LANES) + 64),
    parameter BUFFER_ADDR_BITS = $clog2(BUFFER_WORDS),
    parameter COEF_ADDR_BITS = $clog2(8 * MAX_COLUMNS / LANES),
    parameter LENGTH_BITS = $clog2(MAX_COLUMNS * 19)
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

  reg reset_done = 1'b0;
  always @(posedge clk) reset_done <= 1'b1;

  // segment geometry, free at the start and then held
  reg [`ICU_WIDTH_BITS-1:0] cfg_width;
  reg [2:0] cfg_levels;
  always @(posedge clk) begin
    cfg_width  <= cfg_width;
    cfg_levels <= cfg_levels;
  end

  always @(*) begin
    assume (cfg_width[3:0] == 4'd0 && cfg_width >= 12'd16 && cfg_width <= MAX_COLUMNS);
    assume (cfg_levels >= 3'd1 && cfg_levels <= 3'd4);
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

  icu_enc_lane #(
      .LANES(LANES),
      .LANE(LANE),
      .MAX_COLUMNS(MAX_COLUMNS),
      .SAMPLE_BITS(SAMPLE_BITS)
  ) u_lane (
      .clk(clk),
      .rst_n(reset_done),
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

endmodule
