`include "icu_defs.vh"

module icu_read_port #(
    parameter DEPTH = 64,
    parameter MAX_BEATS = 16,
    parameter ROW_BEAT_BITS = 13,
    parameter LEN_BITS = 5
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // command, one pulse per accepted command
    input  wire                          start,
    input  wire [`ICU_AXI_ADDR_BITS-1:0] cfg_addr,
    input  wire [                   5:0] cfg_rows,
    input  wire [`ICU_AXI_ADDR_BITS-1:0] cfg_stride,
    input  wire [     ROW_BEAT_BITS-1:0] cfg_row_beats,
    output wire                          idle,

    // burst request to the arbiter
    output wire                          req_valid,
    output wire [`ICU_AXI_ADDR_BITS-1:0] req_addr,
    output wire [          LEN_BITS-1:0] req_len,
    input  wire                          req_grant,

    // read beats of this requester
    input wire                          in_valid,
    input wire [`ICU_AXI_DATA_BITS-1:0] in_data,
    input wire                          in_err,

    // beat buffer output
    output wire                          out_valid,
    input  wire                          out_ready,
    output wire [`ICU_AXI_DATA_BITS-1:0] out_data,
    output wire                          out_err
);

  localparam COUNT_BITS = $clog2(DEPTH + 1);
  localparam CALC_BITS = ((COUNT_BITS > LEN_BITS) ? COUNT_BITS : LEN_BITS) + 1;
  localparam ENTRY_BITS = `ICU_AXI_DATA_BITS + 1;
  localparam BEAT_BYTES_LOG2 = 4;
  localparam [LEN_BITS-1:0] MAX_LEN = MAX_BEATS;

  // generator state: the burst after the candidate
  reg                           active_reg;
  reg  [`ICU_AXI_ADDR_BITS-1:0] addr_reg;
  reg  [`ICU_AXI_ADDR_BITS-1:0] row_next_reg;
  reg  [`ICU_AXI_ADDR_BITS-1:0] stride_reg;
  reg  [     ROW_BEAT_BITS-1:0] row_beats_reg;
  reg  [     ROW_BEAT_BITS-1:0] beats_left_reg;
  reg  [                   5:0] rows_left_reg;

  // candidate burst
  reg                           cand_valid_reg;
  reg  [`ICU_AXI_ADDR_BITS-1:0] cand_addr_reg;
  reg  [          LEN_BITS-1:0] cand_len_reg;

  // beats issued and not yet received, and stale beats to drop
  reg  [        COUNT_BITS-1:0] inflight_reg;
  reg  [        COUNT_BITS-1:0] drop_reg;

  wire [        COUNT_BITS-1:0] buffer_count;
  // reserved room keeps the buffer from filling, which the bound checker asserts
  /* verilator lint_off UNUSEDSIGNAL */
  wire                          buffer_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // next burst length: row end, 4 KB page end, burst limit
  wire [          LEN_BITS-1:0] page_len;
  wire [          LEN_BITS-1:0] row_len;
  wire [          LEN_BITS-1:0] next_len;
  wire                          row_done;
  wire                          load_cand;

  assign page_len = (addr_reg[11:8] == 4'hf) ? (5'd16 - {1'b0, addr_reg[7:4]}) : 5'd16;
  assign row_len = (beats_left_reg < {{(ROW_BEAT_BITS - LEN_BITS) {1'b0}}, MAX_LEN}) ?
      beats_left_reg[LEN_BITS-1:0] : MAX_LEN;
  assign next_len = (page_len < row_len) ? page_len : row_len;
  assign row_done = (beats_left_reg == {{(ROW_BEAT_BITS - LEN_BITS) {1'b0}}, next_len});
  assign load_cand = active_reg && (!cand_valid_reg || req_grant);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      active_reg     <= 1'b0;
      cand_valid_reg <= 1'b0;
    end else begin
      if (start) begin
        active_reg <= 1'b1;
      end else if (load_cand && row_done && rows_left_reg == 6'd1) begin
        active_reg <= 1'b0;
      end

      if (load_cand) begin
        cand_valid_reg <= 1'b1;
      end else if (req_grant) begin
        cand_valid_reg <= 1'b0;
      end
    end
  end

  // address walk
  always @(posedge clk) begin
    if (start) begin
      addr_reg       <= cfg_addr;
      row_next_reg   <= cfg_addr + cfg_stride;
      stride_reg     <= cfg_stride;
      row_beats_reg  <= cfg_row_beats;
      beats_left_reg <= cfg_row_beats;
      rows_left_reg  <= cfg_rows;
    end else if (load_cand) begin
      cand_addr_reg <= addr_reg;
      cand_len_reg  <= next_len;
      if (row_done) begin
        addr_reg       <= row_next_reg;
        row_next_reg   <= row_next_reg + stride_reg;
        beats_left_reg <= row_beats_reg;
        rows_left_reg  <= rows_left_reg - 6'd1;
      end else begin
        addr_reg       <= addr_reg + {{(`ICU_AXI_ADDR_BITS - LEN_BITS - BEAT_BYTES_LOG2) {1'b0}}, next_len,
                                      {BEAT_BYTES_LOG2{1'b0}}};
        beats_left_reg <= beats_left_reg - {{(ROW_BEAT_BITS - LEN_BITS) {1'b0}}, next_len};
      end
    end
  end

  // room for every beat is reserved before the burst is offered
  wire [CALC_BITS-1:0] inflight_wide = {{(CALC_BITS - COUNT_BITS) {1'b0}}, inflight_reg};
  wire [CALC_BITS-1:0] count_wide = {{(CALC_BITS - COUNT_BITS) {1'b0}}, buffer_count};
  wire [CALC_BITS-1:0] len_wide = {{(CALC_BITS - LEN_BITS) {1'b0}}, cand_len_reg};
  wire [CALC_BITS-1:0] reserved = inflight_wide + count_wide + len_wide;
  wire room = (reserved <= DEPTH[CALC_BITS-1:0]);

  assign req_valid = cand_valid_reg && room && !flush;
  assign req_addr = cand_addr_reg;
  assign req_len = cand_len_reg;
  assign idle = !active_reg && !cand_valid_reg;

  // beat accounting
  wire drop_beat = in_valid && (flush || drop_reg != {COUNT_BITS{1'b0}});
  wire push_beat = in_valid && !drop_beat;
  // the sum never exceeds DEPTH, so its top bit is always zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CALC_BITS-1:0] inflight_sum = inflight_wide + (req_grant ? len_wide : {CALC_BITS{1'b0}}) -
      {{(CALC_BITS - 1) {1'b0}}, in_valid};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [COUNT_BITS-1:0] inflight_after = inflight_sum[COUNT_BITS-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      inflight_reg <= {COUNT_BITS{1'b0}};
      drop_reg     <= {COUNT_BITS{1'b0}};
    end else begin
      inflight_reg <= inflight_after;
      if (flush) begin
        drop_reg <= inflight_after;
      end else if (drop_beat) begin
        drop_reg <= drop_reg - 1'b1;
      end
    end
  end

  // beat buffer
  wire [ENTRY_BITS-1:0] buffer_out;

  generate
    if (DEPTH * ENTRY_BITS > 4096) begin : g_ram
      icu_fifo_ram #(
          .WIDTH(ENTRY_BITS),
          .DEPTH(DEPTH)
      ) u_buffer (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (flush),
          .in_valid (push_beat),
          .in_ready (buffer_in_ready),
          .in_data  ({in_err, in_data}),
          .out_valid(out_valid),
          .out_ready(out_ready),
          .out_data (buffer_out),
          .count    (buffer_count)
      );
    end else begin : g_flop
      icu_fifo #(
          .WIDTH(ENTRY_BITS),
          .DEPTH(DEPTH)
      ) u_buffer (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (flush),
          .in_valid (push_beat),
          .in_ready (buffer_in_ready),
          .in_data  ({in_err, in_data}),
          .out_valid(out_valid),
          .out_ready(out_ready),
          .out_data (buffer_out),
          .count    (buffer_count)
      );
    end
  endgenerate

  assign out_data = buffer_out[`ICU_AXI_DATA_BITS-1:0];
  assign out_err  = buffer_out[`ICU_AXI_DATA_BITS];

endmodule
