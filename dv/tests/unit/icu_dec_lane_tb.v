`include "icu_defs.vh"

// decoder lanes fed with their parts directly, over the reconstruction store
module icu_dec_lane_tb #(
    parameter LANES = 4,
    parameter SAMPLE_BITS = 16,
    parameter MAX_COLUMNS = 2048,
    parameter BUFFER_WORDS = 512
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input  wire             start,
    input  wire [      2:0] cfg_levels,
    input  wire [     12:0] cfg_stride,
    input  wire [ 4*13-1:0] cfg_blocks,
    output wire [LANES-1:0] done,
    output wire [LANES-1:0] ecc_error,
    output wire [LANES-1:0] ecc_corr,

    input  wire [    LANES-1:0] part_valid,
    output wire [    LANES-1:0] part_ready,
    input  wire [    LANES-1:0] part_end,
    input  wire [  2*LANES-1:0] part_sub,
    input  wire [  5*LANES-1:0] part_plane,
    input  wire [  7*LANES-1:0] part_offset,
    input  wire [ 16*LANES-1:0] part_length,
    input  wire [    LANES-1:0] word_valid,
    output wire [    LANES-1:0] word_ready,
    input  wire [128*LANES-1:0] word_data,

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

  wire [LANES-1:0] yl_rd_en;
  wire [LANES*ADDR_BITS-1:0] yl_rd_addr;
  wire [LANES*QUAD_BITS-1:0] yl_rd_quad;
  wire [LANES-1:0] yl_rd_written;
  wire [LANES-1:0] yl_rd_corr;
  wire [LANES-1:0] yl_rd_uncorr;
  wire [LANES-1:0] yl_wr_en;
  wire [LANES*ADDR_BITS-1:0] yl_wr_addr;
  wire [LANES*QUAD_BITS-1:0] yl_wr_quad;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      icu_dec_lane #(
          .LANES       (LANES),
          .SAMPLE_BITS (SAMPLE_BITS),
          .MAX_COLUMNS (MAX_COLUMNS),
          .BUFFER_WORDS(BUFFER_WORDS)
      ) u_lane (
          .clk          (clk),
          .rst_n        (rst_n),
          .flush        (flush),
          .start        (start),
          .cfg_levels   (cfg_levels),
          .cfg_stride   (cfg_stride),
          .cfg_blocks   (cfg_blocks),
          .done         (done[lane]),
          .ecc_error    (ecc_error[lane]),
          .ecc_corr     (ecc_corr[lane]),
          .part_valid   (part_valid[lane]),
          .part_ready   (part_ready[lane]),
          .part_end     (part_end[lane]),
          .part_sub     (part_sub[2*lane+:2]),
          .part_plane   (part_plane[5*lane+:5]),
          .part_offset  (part_offset[7*lane+:7]),
          .part_length  (part_length[16*lane+:16]),
          .word_valid   (word_valid[lane]),
          .word_ready   (word_ready[lane]),
          .word_data    (word_data[128*lane+:128]),
          .yl_rd_en     (yl_rd_en[lane]),
          .yl_rd_addr   (yl_rd_addr[lane*ADDR_BITS+:ADDR_BITS]),
          .yl_rd_quad   (yl_rd_quad[lane*QUAD_BITS+:QUAD_BITS]),
          .yl_rd_written(yl_rd_written[lane]),
          .yl_rd_corr   (yl_rd_corr[lane]),
          .yl_rd_uncorr (yl_rd_uncorr[lane]),
          .yl_wr_en     (yl_wr_en[lane]),
          .yl_wr_addr   (yl_wr_addr[lane*ADDR_BITS+:ADDR_BITS]),
          .yl_wr_quad   (yl_wr_quad[lane*QUAD_BITS+:QUAD_BITS])
      );
    end
  endgenerate

  icu_recon_store #(
      .LANES      (LANES),
      .SAMPLE_BITS(SAMPLE_BITS),
      .MAX_COLUMNS(MAX_COLUMNS)
  ) u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_buf       (wr_buf),
      .clear        (start),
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
