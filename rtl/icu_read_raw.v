`include "icu_defs.vh"

module icu_read_raw #(
    parameter ROW_BEAT_BITS = 13
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input  wire                     start,
    input  wire [              5:0] cfg_rows,
    input  wire [ROW_BEAT_BITS-1:0] cfg_row_beats,
    output wire                     idle,

    input  wire                          in_valid,
    output wire                          in_ready,
    input  wire [`ICU_AXI_DATA_BITS-1:0] in_data,
    input  wire                          in_err,

    output wire                          data_valid,
    input  wire                          data_ready,
    output wire [`ICU_AXI_DATA_BITS-1:0] data,
    output wire                          data_last,
    output wire                          err
);

  reg busy_reg;
  reg err_seen_reg;
  reg [ROW_BEAT_BITS-1:0] row_beats_reg;
  reg [ROW_BEAT_BITS-1:0] beats_left_reg;
  reg [5:0] rows_left_reg;

  wire row_last = (beats_left_reg == {{(ROW_BEAT_BITS - 1) {1'b0}}, 1'b1});
  wire transfer = data_valid && data_ready;

  assign data_valid = busy_reg && in_valid;
  assign in_ready = busy_reg && data_ready;
  assign data = in_data;
  assign data_last = row_last && (rows_left_reg == 6'd1);
  assign err = transfer && data_last && (err_seen_reg || in_err);
  assign idle = !busy_reg;

  // command progress
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      busy_reg     <= 1'b0;
      err_seen_reg <= 1'b0;
    end else if (start) begin
      busy_reg     <= 1'b1;
      err_seen_reg <= 1'b0;
    end else if (transfer) begin
      err_seen_reg <= err_seen_reg || in_err;
      if (data_last) busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      row_beats_reg  <= cfg_row_beats;
      beats_left_reg <= cfg_row_beats;
      rows_left_reg  <= cfg_rows;
    end else if (transfer) begin
      if (row_last) begin
        beats_left_reg <= row_beats_reg;
        rows_left_reg  <= rows_left_reg - 6'd1;
      end else begin
        beats_left_reg <= beats_left_reg - 1'b1;
      end
    end
  end

endmodule
