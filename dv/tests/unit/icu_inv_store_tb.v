`include "icu_defs.vh"

// inverse transform reading the reconstruction store, whose lane ports the testbench drives
module icu_inv_store_tb #(
    parameter LANES = 4,
    parameter SAMPLES_PER_CLOCK = 2,
    parameter MAX_COLUMNS = 2048,
    parameter SAMPLE_BITS = 16
) (
    input wire clk,
    input wire rst_n,

    input  wire                                     start,
    input  wire                                     flush,
    input  wire [              `ICU_WIDTH_BITS-1:0] cfg_width,
    input  wire [                              2:0] cfg_levels,
    input  wire                                     cfg_filter,
    input  wire                                     cfg_bits16,
    output wire                                     done,
    output wire                                     ecc_error,
    output wire                                     out_valid,
    input  wire                                     out_ready,
    output wire [SAMPLES_PER_CLOCK*SAMPLE_BITS-1:0] out_data,
    output wire                                     out_last,

    input  wire                                         wr_buf,
    input  wire                                         yr_buf,
    input  wire                                         clear,
    input  wire [                            LANES-1:0] ln_rd_en,
    input  wire [LANES*$clog2(8*MAX_COLUMNS/LANES)-1:0] ln_rd_addr,
    input  wire [                            LANES-1:0] ln_wr_en,
    input  wire [LANES*$clog2(8*MAX_COLUMNS/LANES)-1:0] ln_wr_addr,
    input  wire [          LANES*4*(SAMPLE_BITS+6)-1:0] ln_wr_quad,
    output wire                                         yr_en,
    output wire                                         yr_corr,
    output wire                                         yr_uncorr
);

  localparam COEF_BITS = SAMPLE_BITS + 6;
  localparam QUAD_BITS = 4 * COEF_BITS;
  localparam ADDR_BITS = $clog2(8 * MAX_COLUMNS / LANES);

  wire [                1:0] yr_bank;
  wire [      ADDR_BITS-1:0] yr_addr;
  wire [      QUAD_BITS-1:0] yr_quad;

  wire [LANES*QUAD_BITS-1:0] ln_rd_quad;
  wire [          LANES-1:0] ln_rd_written;
  wire [          LANES-1:0] ln_rd_corr;
  wire [          LANES-1:0] ln_rd_uncorr;

  icu_inv_dwt #(
      .LANES            (LANES),
      .SAMPLES_PER_CLOCK(SAMPLES_PER_CLOCK),
      .MAX_COLUMNS      (MAX_COLUMNS),
      .SAMPLE_BITS      (SAMPLE_BITS),
      .COEF_BITS        (COEF_BITS)
  ) u_inv_dwt (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .flush     (flush),
      .cfg_width (cfg_width),
      .cfg_levels(cfg_levels),
      .cfg_filter(cfg_filter),
      .cfg_bits16(cfg_bits16),
      .done      (done),
      .ecc_error (ecc_error),
      .yr_en     (yr_en),
      .yr_bank   (yr_bank),
      .yr_addr   (yr_addr),
      .yr_quad   (yr_quad),
      .yr_uncorr (yr_uncorr),
      .out_valid (out_valid),
      .out_ready (out_ready),
      .out_data  (out_data),
      .out_last  (out_last)
  );

  icu_recon_store #(
      .LANES      (LANES),
      .SAMPLE_BITS(SAMPLE_BITS),
      .MAX_COLUMNS(MAX_COLUMNS),
      .COEF_BITS  (COEF_BITS)
  ) u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_buf       (wr_buf),
      .clear        (clear),
      .ln_rd_en     (ln_rd_en),
      .ln_rd_addr   (ln_rd_addr),
      .ln_rd_quad   (ln_rd_quad),
      .ln_rd_written(ln_rd_written),
      .ln_rd_corr   (ln_rd_corr),
      .ln_rd_uncorr (ln_rd_uncorr),
      .ln_wr_en     (ln_wr_en),
      .ln_wr_addr   (ln_wr_addr),
      .ln_wr_quad   (ln_wr_quad),
      .yr_buf       (yr_buf),
      .yr_en        (yr_en),
      .yr_bank      (yr_bank),
      .yr_addr      (yr_addr),
      .yr_quad      (yr_quad),
      .yr_corr      (yr_corr),
      .yr_uncorr    (yr_uncorr)
  );

  wire unused = &{1'b0, ln_rd_quad, ln_rd_written, ln_rd_corr, ln_rd_uncorr};

endmodule
