`include "icu_defs.vh"

// tree writer feeding the coefficient store, lanes read back through the store
module icu_tree_writer_tb #(
    parameter LANES = 4,
    parameter SAMPLES_PER_CLOCK = 2,
    parameter MAX_COLUMNS = 2048,
    parameter SAMPLE_BITS = 16,
    parameter COEF_BITS = SAMPLE_BITS + 6,
    parameter QUAD_BITS = 4 * COEF_BITS,
    parameter ADDR_BITS = $clog2(8 * MAX_COLUMNS / LANES)
) (
    input wire clk,
    input wire rst_n,

    input  wire                       start,
    input  wire                       flush,
    input  wire [`ICU_WIDTH_BITS-1:0] cfg_width,
    input  wire [                2:0] cfg_levels,
    input  wire                       cfg_buf,
    output wire                       done,
    output wire [`ICU_PLANE_BITS-1:0] n_top,
    output wire [               51:0] block_count,

    input  wire                                   in_valid,
    output wire                                   in_ready,
    input  wire [                            2:0] in_level,
    input  wire [                            1:0] in_band,
    input  wire [                            4:0] in_row,
    input  wire [                           10:0] in_col,
    input  wire [          SAMPLES_PER_CLOCK-1:0] in_mask,
    input  wire [SAMPLES_PER_CLOCK*COEF_BITS-1:0] in_data,

    input  wire                       cr_clear,
    input  wire [          LANES-1:0] cr_en,
    input  wire                       cr_buf,
    input  wire [LANES*ADDR_BITS-1:0] cr_addr,
    output wire [LANES*QUAD_BITS-1:0] cr_quad,
    output wire [        LANES*5-1:0] cr_dmax,
    output wire [        LANES*5-1:0] cr_gmax,
    output wire [          LANES-1:0] cr_corr,
    output wire [          LANES-1:0] cr_uncorr
);

  wire [            1:0] wr_en;
  wire                   wr_buf;
  wire [            3:0] wr_bank;
  wire [2*ADDR_BITS-1:0] wr_addr;
  wire [2*QUAD_BITS-1:0] wr_quad;
  wire [           19:0] wr_maxplane;

  icu_tree_writer #(
      .LANES            (LANES),
      .SAMPLES_PER_CLOCK(SAMPLES_PER_CLOCK),
      .MAX_COLUMNS      (MAX_COLUMNS),
      .SAMPLE_BITS      (SAMPLE_BITS),
      .COEF_BITS        (COEF_BITS),
      .QUAD_BITS        (QUAD_BITS),
      .ADDR_BITS        (ADDR_BITS)
  ) u_writer (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .flush      (flush),
      .cfg_width  (cfg_width),
      .cfg_levels (cfg_levels),
      .cfg_buf    (cfg_buf),
      .done       (done),
      .n_top      (n_top),
      .block_count(block_count),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_level   (in_level),
      .in_band    (in_band),
      .in_row     (in_row),
      .in_col     (in_col),
      .in_mask    (in_mask),
      .in_data    (in_data),
      .wr_en      (wr_en),
      .wr_buf     (wr_buf),
      .wr_bank    (wr_bank),
      .wr_addr    (wr_addr),
      .wr_quad    (wr_quad),
      .wr_maxplane(wr_maxplane)
  );

  icu_coef_store #(
      .LANES      (LANES),
      .SAMPLE_BITS(SAMPLE_BITS),
      .MAX_COLUMNS(MAX_COLUMNS),
      .COEF_BITS  (COEF_BITS),
      .QUAD_BITS  (QUAD_BITS),
      .ADDR_BITS  (ADDR_BITS)
  ) u_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (cr_clear),
      .wr_en      (wr_en),
      .wr_buf     (wr_buf),
      .wr_bank    (wr_bank),
      .wr_addr    (wr_addr),
      .wr_quad    (wr_quad),
      .wr_maxplane(wr_maxplane),
      .cr_en      (cr_en),
      .cr_buf     (cr_buf),
      .cr_addr    (cr_addr),
      .cr_quad    (cr_quad),
      .cr_dmax    (cr_dmax),
      .cr_gmax    (cr_gmax),
      .cr_corr    (cr_corr),
      .cr_uncorr  (cr_uncorr)
  );

endmodule
