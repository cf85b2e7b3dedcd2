`include "icu_defs.vh"

// decoder front end and lanes with the reconstruction store; the stream
// requester and the inverse-transform read port are left at the ports
module icu_dec_tb #(
    parameter LANES = 4,
    parameter SAMPLE_BITS = 16,
    parameter MAX_COLUMNS = 2048,
    parameter BUFFER_WORDS = 512
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input  wire        start,
    input  wire [31:0] cfg_addr,
    input  wire [31:0] cfg_length,
    input  wire        cfg_complete,
    input  wire        cfg_wrap,
    input  wire [31:0] cfg_ring_base,
    input  wire [31:0] cfg_ring_size,
    input  wire        cfg_check_stride,
    input  wire [31:0] cfg_dest_stride,
    output wire        done,
    output wire [ 7:0] status,
    output wire [11:0] hdr_width,
    output wire [ 2:0] hdr_levels,
    output wire        hdr_filter,
    output wire        hdr_bits16,
    output wire [15:0] hdr_band,
    output wire [15:0] hdr_tag,
    output wire [ 4:0] hdr_n_top,
    output wire [ 4:0] hdr_final,
    output wire [31:0] hdr_budget,
    output wire [31:0] bytes_consumed,
    output wire [ 4:0] last_plane,
    output wire        cut,
    output wire [ 2:0] cut_sub,
    output wire [31:0] crc,
    output wire        ecc_error,
    output wire [LANES-1:0] ecc_corr,

    output wire         strm_cmd_valid,
    input  wire         strm_cmd_ready,
    output wire [ 31:0] strm_cmd_addr,
    output wire [  5:0] strm_cmd_rows,
    output wire [ 31:0] strm_cmd_stride,
    output wire [ 15:0] strm_cmd_bytes,
    output wire [  1:0] strm_cmd_mode,
    output wire [ 11:0] strm_cmd_width,
    input  wire         strm_data_valid,
    output wire         strm_data_ready,
    input  wire [127:0] strm_data,
    input  wire         strm_data_last,
    input  wire         strm_err,
    output wire         strm_flush,

    input  wire                                   wr_buf,
    input  wire                                   yr_buf,
    input  wire                                   yr_en,
    input  wire [                            1:0] yr_bank,
    input  wire [$clog2(8*MAX_COLUMNS/LANES)-1:0] yr_addr,
    output wire [          4*(SAMPLE_BITS+6)-1:0] yr_quad,
    output wire                                   yr_corr,
    output wire                                   yr_uncorr
);

  localparam COEF_BITS = SAMPLE_BITS + 6;
  localparam QUAD_BITS = 4 * COEF_BITS;
  localparam BANK_QUADS = 8 * MAX_COLUMNS / LANES;
  localparam ADDR_BITS = $clog2(BANK_QUADS);

  // the design sees reset until the testbench has driven one, so bound
  // checkers stay quiet on the random power-up state
  reg reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;
  wire design_rst_n = rst_n && reset_seen;

  wire y_clear;
  wire [LANES-1:0] yl_rd_en;
  wire [LANES*ADDR_BITS-1:0] yl_rd_addr;
  wire [LANES*QUAD_BITS-1:0] yl_rd_quad;
  wire [LANES-1:0] yl_rd_written;
  wire [LANES-1:0] yl_rd_corr;
  wire [LANES-1:0] yl_rd_uncorr;
  wire [LANES-1:0] yl_wr_en;
  wire [LANES*ADDR_BITS-1:0] yl_wr_addr;
  wire [LANES*QUAD_BITS-1:0] yl_wr_quad;

  icu_dec_front #(
      .LANES       (LANES),
      .SAMPLE_BITS (SAMPLE_BITS),
      .MAX_COLUMNS (MAX_COLUMNS),
      .BUFFER_WORDS(BUFFER_WORDS)
  ) u_front (
      .clk             (clk),
      .rst_n           (design_rst_n),
      .flush           (flush),
      .start           (start),
      .cfg_addr        (cfg_addr),
      .cfg_length      (cfg_length),
      .cfg_complete    (cfg_complete),
      .cfg_wrap        (cfg_wrap),
      .cfg_ring_base   (cfg_ring_base),
      .cfg_ring_size   (cfg_ring_size),
      .cfg_check_stride(cfg_check_stride),
      .cfg_dest_stride (cfg_dest_stride),
      .done            (done),
      .status          (status),
      .hdr_width       (hdr_width),
      .hdr_levels      (hdr_levels),
      .hdr_filter      (hdr_filter),
      .hdr_bits16      (hdr_bits16),
      .hdr_band        (hdr_band),
      .hdr_tag         (hdr_tag),
      .hdr_n_top       (hdr_n_top),
      .hdr_final       (hdr_final),
      .hdr_budget      (hdr_budget),
      .bytes_consumed  (bytes_consumed),
      .last_plane      (last_plane),
      .cut             (cut),
      .cut_sub         (cut_sub),
      .crc             (crc),
      .ecc_error       (ecc_error),
      .ecc_corr        (ecc_corr),
      .strm_cmd_valid  (strm_cmd_valid),
      .strm_cmd_ready  (strm_cmd_ready),
      .strm_cmd_addr   (strm_cmd_addr),
      .strm_cmd_rows   (strm_cmd_rows),
      .strm_cmd_stride (strm_cmd_stride),
      .strm_cmd_bytes  (strm_cmd_bytes),
      .strm_cmd_mode   (strm_cmd_mode),
      .strm_cmd_width  (strm_cmd_width),
      .strm_data_valid (strm_data_valid),
      .strm_data_ready (strm_data_ready),
      .strm_data       (strm_data),
      .strm_data_last  (strm_data_last),
      .strm_err        (strm_err),
      .strm_flush      (strm_flush),
      .y_clear         (y_clear),
      .yl_rd_en        (yl_rd_en),
      .yl_rd_addr      (yl_rd_addr),
      .yl_rd_quad      (yl_rd_quad),
      .yl_rd_written   (yl_rd_written),
      .yl_rd_corr      (yl_rd_corr),
      .yl_rd_uncorr    (yl_rd_uncorr),
      .yl_wr_en        (yl_wr_en),
      .yl_wr_addr      (yl_wr_addr),
      .yl_wr_quad      (yl_wr_quad)
  );

  icu_recon_store #(
      .LANES      (LANES),
      .SAMPLE_BITS(SAMPLE_BITS),
      .MAX_COLUMNS(MAX_COLUMNS)
  ) u_store (
      .clk          (clk),
      .rst_n        (design_rst_n),
      .wr_buf       (wr_buf),
      .clear        (y_clear),
      .ln_rd_en     (yl_rd_en),
      .ln_rd_addr   (yl_rd_addr),
      .ln_rd_quad   (yl_rd_quad),
      .ln_rd_written(yl_rd_written),
      .ln_rd_corr   (yl_rd_corr),
      .ln_rd_uncorr (yl_rd_uncorr),
      .ln_wr_en     (yl_wr_en),
      .ln_wr_addr   (yl_wr_addr),
      .ln_wr_quad   (yl_wr_quad),
      .yr_buf       (yr_buf),
      .yr_en        (yr_en),
      .yr_bank      (yr_bank),
      .yr_addr      (yr_addr),
      .yr_quad      (yr_quad),
      .yr_corr      (yr_corr),
      .yr_uncorr    (yr_uncorr)
  );

endmodule
