`include "icu_defs.vh"

// one level of the forward 5/3 transform
module icu_fwd53_level #(
    parameter LEVEL = 1,
    parameter IN_LANES = 1,
    parameter LANES = 2,
    parameter MAX_COLUMNS = 2048,
    parameter COEF_BITS = 22,
    parameter BUFFER_ADDR_BITS = $clog2(MAX_COLUMNS >> LEVEL),
    parameter PAIR_BITS = 2 * COEF_BITS
) (
    input wire clk,
    input wire rst_n,

    input wire                       start,
    input wire                       flush,
    input wire [`ICU_WIDTH_BITS-1:0] cfg_width,
    input wire                       cfg_last_level,

    input  wire                          in_valid,
    output wire                          in_ready,
    input  wire [IN_LANES*COEF_BITS-1:0] in_data,

    output wire                       beat_valid,
    input  wire                       beat_ready,
    output wire [                1:0] beat_band,
    output wire [                4:0] beat_row,
    output wire [               10:0] beat_col,
    output wire [          LANES-1:0] beat_mask,
    output wire [LANES*COEF_BITS-1:0] beat_data,

    output wire                 low_valid,
    input  wire                 low_ready,
    output wire [COEF_BITS-1:0] low_data,

    output wire busy,

    output wire                        buffer_re,
    output wire [BUFFER_ADDR_BITS-1:0] buffer_raddr,
    input  wire [     3*PAIR_BITS-1:0] buffer_rdata,
    output wire [                 2:0] buffer_we,
    output wire [BUFFER_ADDR_BITS-1:0] buffer_waddr,
    output wire [     3*PAIR_BITS-1:0] buffer_wdata
);

  localparam WORD_BITS = 11;
  localparam ROW_BITS = 6;
  localparam [ROW_BITS-1:0] ROWS = `ICU_SEG_ROWS >> (LEVEL - 1);

  wire [`ICU_WIDTH_BITS-1:0] words_wide = cfg_width >> LEVEL;
  wire [      WORD_BITS-1:0] words = words_wide[WORD_BITS-1:0];
  wire                       unused_width = &{1'b0, words_wide};

  wire                       row_valid;
  wire                       row_take;
  wire [      COEF_BITS-1:0] row_low;
  wire [      COEF_BITS-1:0] row_high;

  icu_fwd53_row #(
      .IN_LANES (IN_LANES),
      .COEF_BITS(COEF_BITS),
      .WORD_BITS(WORD_BITS),
      .ROW_BITS (ROW_BITS)
  ) u_row (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .flush    (flush),
      .cfg_words(words),
      .cfg_rows (ROWS),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(row_valid),
      .out_take (row_take),
      .out_low  (row_low),
      .out_high (row_high)
  );

  wire                 hold;
  wire                 col_valid;
  wire                 col_odd;
  wire [          4:0] col_row;
  wire [WORD_BITS-1:0] col_word;
  wire                 col_last;
  wire [COEF_BITS-1:0] col_low;
  wire [COEF_BITS-1:0] col_high;
  wire                 col_busy;
  wire                 pack_busy;

  icu_fwd53_col #(
      .LEVEL      (LEVEL),
      .MAX_COLUMNS(MAX_COLUMNS),
      .COEF_BITS  (COEF_BITS),
      .WORD_BITS  (WORD_BITS),
      .ROW_BITS   (ROW_BITS)
  ) u_col (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .flush       (flush),
      .cfg_words   (words),
      .cfg_rows    (ROWS),
      .in_valid    (row_valid),
      .in_take     (row_take),
      .in_low      (row_low),
      .in_high     (row_high),
      .hold        (hold),
      .out_valid   (col_valid),
      .out_odd     (col_odd),
      .out_row     (col_row),
      .out_word    (col_word),
      .out_last    (col_last),
      .out_low     (col_low),
      .out_high    (col_high),
      .busy        (col_busy),
      .buffer_re   (buffer_re),
      .buffer_raddr(buffer_raddr),
      .buffer_rdata(buffer_rdata),
      .buffer_we   (buffer_we),
      .buffer_waddr(buffer_waddr),
      .buffer_wdata(buffer_wdata)
  );

  icu_fwd53_pack #(
      .LANES    (LANES),
      .COEF_BITS(COEF_BITS),
      .WORD_BITS(WORD_BITS)
  ) u_pack (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .flush         (flush),
      .cfg_last_level(cfg_last_level),
      .hold          (hold),
      .in_valid      (col_valid),
      .in_odd        (col_odd),
      .in_row        (col_row),
      .in_word       (col_word),
      .in_last       (col_last),
      .in_low        (col_low),
      .in_high       (col_high),
      .in_low_node   (col_low),
      .beat_valid    (beat_valid),
      .beat_ready    (beat_ready),
      .beat_band     (beat_band),
      .beat_row      (beat_row),
      .beat_col      (beat_col),
      .beat_mask     (beat_mask),
      .beat_data     (beat_data),
      .low_valid     (low_valid),
      .low_ready     (low_ready),
      .low_data      (low_data),
      .busy          (pack_busy)
  );

  assign busy = col_busy || pack_busy;

endmodule
