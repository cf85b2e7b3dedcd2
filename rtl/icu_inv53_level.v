`include "icu_defs.vh"

// one level of the inverse 5/3 transform
module icu_inv53_level #(
    parameter LEVEL = 1,
    parameter OUT_LANES = 1,
    parameter MAX_COLUMNS = 2048,
    parameter SAMPLE_BITS = 16,
    parameter COEF_BITS = SAMPLE_BITS + 6,
    parameter BUFFER_ADDR_BITS = $clog2(MAX_COLUMNS >> LEVEL),
    parameter PAIR_BITS = 2 * COEF_BITS
) (
    input wire clk,
    input wire rst_n,

    input wire                       start,
    input wire                       flush,
    input wire [`ICU_WIDTH_BITS-1:0] cfg_width,
    input wire                       cfg_top,
    input wire                       cfg_bits16,

    input  wire                   word_valid,
    output wire                   word_take,
    input  wire [4*COEF_BITS-1:0] word_data,

    input  wire                 low_valid,
    output wire                 low_ready,
    input  wire [COEF_BITS-1:0] low_data,

    output wire                           out_valid,
    input  wire                           out_ready,
    output wire [OUT_LANES*COEF_BITS-1:0] out_data,

    output wire busy,

    output wire                        buffer_re,
    output wire [BUFFER_ADDR_BITS-1:0] buffer_raddr,
    input  wire [     2*PAIR_BITS-1:0] buffer_rdata,
    output wire [                 1:0] buffer_we,
    output wire [BUFFER_ADDR_BITS-1:0] buffer_waddr,
    output wire [     2*PAIR_BITS-1:0] buffer_wdata
);

  localparam WORD_BITS = 11;
  localparam ROW_BITS = 6;
  localparam [ROW_BITS-1:0] ROWS = `ICU_SEG_ROWS >> (LEVEL - 1);
  localparam PAIR_DEPTH = 4;

  wire [`ICU_WIDTH_BITS-1:0] words_wide = cfg_width >> LEVEL;
  wire [      WORD_BITS-1:0] words = words_wide[WORD_BITS-1:0];
  wire                       unused_width = &{1'b0, words_wide};

  // low band below the top level streams in from the coarser level
  wire [      COEF_BITS-1:0] low_low = cfg_top ? word_data[0+:COEF_BITS] : low_data;
  wire [    2*COEF_BITS-1:0] low_row = {word_data[COEF_BITS+:COEF_BITS], low_low};
  wire [    2*COEF_BITS-1:0] high_row = word_data[2*COEF_BITS+:2*COEF_BITS];
  wire                       col_in_valid = word_valid && (cfg_top || low_valid);
  wire                       col_take;

  assign word_take = col_take;
  assign low_ready = col_take && !cfg_top;

  wire                   hold;
  wire                   col_valid;
  wire                   col_first;
  wire                   col_last;
  wire [2*COEF_BITS-1:0] col_data;
  wire                   col_busy;

  icu_inv53_col #(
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
      .in_valid    (col_in_valid),
      .in_take     (col_take),
      .in_low_row  (low_row),
      .in_high_row (high_row),
      .hold        (hold),
      .out_valid   (col_valid),
      .out_first   (col_first),
      .out_last    (col_last),
      .out_data    (col_data),
      .busy        (col_busy),
      .buffer_re   (buffer_re),
      .buffer_raddr(buffer_raddr),
      .buffer_rdata(buffer_rdata),
      .buffer_we   (buffer_we),
      .buffer_waddr(buffer_waddr),
      .buffer_wdata(buffer_wdata)
  );

  wire                   row_ready;
  wire                   row_valid;
  wire                   row_take;
  wire [2*COEF_BITS-1:0] row_data;
  wire                   row_busy;

  assign hold = !row_ready;

  icu_inv53_row #(
      .COEF_BITS(COEF_BITS)
  ) u_row (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .flush    (flush),
      .in_ready (row_ready),
      .in_valid (col_valid),
      .in_first (col_first),
      .in_last  (col_last),
      .in_data  (col_data),
      .out_valid(row_valid),
      .out_take (row_take),
      .out_data (row_data),
      .busy     (row_busy)
  );

  // sample pairs out, one or two samples a beat
  wire                            pair_ready;
  wire                            pair_valid;
  wire                            pair_pop;
  wire [         2*COEF_BITS-1:0] pair_data;
  wire [$clog2(PAIR_DEPTH+1)-1:0] pair_count;

  assign row_take = row_valid && pair_ready;

  // a coarser level's region saturates to B + 1 magnitude bits
  wire [2*COEF_BITS-1:0] row_limited;
  genvar column;
  generate
    for (column = 0; column < 2; column = column + 1) begin : g_limit
      if (LEVEL > 1) begin : g_region
        icu_dwt_sat #(
            .VALUE_BITS(COEF_BITS)
        ) u_sat (
            .magnitude_bits(cfg_bits16 ? 5'd17 : 5'd13),
            .in_value      (row_data[column*COEF_BITS+:COEF_BITS]),
            .out_value     (row_limited[column*COEF_BITS+:COEF_BITS])
        );
      end else begin : g_samples
        assign row_limited[column*COEF_BITS+:COEF_BITS] = row_data[column*COEF_BITS+:COEF_BITS];
      end
    end
  endgenerate

  icu_fifo #(
      .WIDTH(2 * COEF_BITS),
      .DEPTH(PAIR_DEPTH)
  ) u_pairs (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush || start),
      .in_valid (row_take),
      .in_ready (pair_ready),
      .in_data  (row_limited),
      .out_valid(pair_valid),
      .out_ready(pair_pop),
      .out_data (pair_data),
      .count    (pair_count)
  );

  generate
    if (OUT_LANES == 2) begin : g_pair_out
      assign out_valid = pair_valid;
      assign out_data  = pair_data;
      assign pair_pop  = out_valid && out_ready;
    end else begin : g_single_out
      reg odd_phase_reg;

      always @(posedge clk) begin
        if (!rst_n || flush || start) odd_phase_reg <= 1'b0;
        else if (out_valid && out_ready) odd_phase_reg <= !odd_phase_reg;
      end

      assign out_valid = pair_valid;
      assign out_data  = odd_phase_reg ? pair_data[COEF_BITS+:COEF_BITS] : pair_data[0+:COEF_BITS];
      assign pair_pop  = out_valid && out_ready && odd_phase_reg;
    end
  endgenerate

  assign busy = col_busy || row_busy || pair_valid;

  wire unused_count = &{1'b0, pair_count, cfg_bits16};

endmodule
