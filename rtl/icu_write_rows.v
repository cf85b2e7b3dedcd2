`include "icu_defs.vh"

module icu_write_rows #(
    parameter DEPTH = 32,
    parameter LEN_BITS = 5,
    parameter ROW_BEAT_BITS = 13
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire stop,

    // command
    input  wire                          cmd_valid,
    output wire                          cmd_ready,
    input  wire [`ICU_AXI_ADDR_BITS-1:0] cmd_addr,
    input  wire [`ICU_AXI_ADDR_BITS-1:0] cmd_stride,
    input  wire [                  15:0] cmd_bytes,
    input  wire [                   5:0] cmd_rows,

    // row beats
    input  wire                          in_valid,
    output wire                          in_ready,
    input  wire [`ICU_AXI_DATA_BITS-1:0] in_data,
    input  wire [`ICU_AXI_STRB_BITS-1:0] in_strb,
    output wire                          done,
    output wire                          err,

    // burst request
    output wire                          req_valid,
    output wire [`ICU_AXI_ADDR_BITS-1:0] req_addr,
    output wire [          LEN_BITS-1:0] req_len,
    input  wire                          req_grant,

    // beats to the write channel
    input  wire                          pop,
    output wire [`ICU_AXI_DATA_BITS-1:0] pop_data,
    output wire [`ICU_AXI_STRB_BITS-1:0] pop_strb,

    // write responses of this requester
    input wire resp_valid,
    input wire resp_err
);

  localparam ADDR_BITS = `ICU_AXI_ADDR_BITS;
  localparam COUNT_BITS = $clog2(DEPTH + 1);
  localparam ENTRY_BITS = `ICU_AXI_DATA_BITS + `ICU_AXI_STRB_BITS;
  localparam BURST_COUNT_BITS = 5;
  localparam [LEN_BITS-1:0] MAX_LEN = `ICU_AXI_MAX_BEATS;

  reg busy_reg;
  reg walking_reg;
  reg err_reg;
  reg discard_reg;
  reg stopped_reg;
  reg done_reg;
  reg [ADDR_BITS-1:0] addr_reg;
  reg [ADDR_BITS-1:0] row_next_reg;
  reg [ADDR_BITS-1:0] stride_reg;
  reg [ROW_BEAT_BITS-1:0] row_beats_reg;
  reg [ROW_BEAT_BITS-1:0] beats_left_reg;
  reg [5:0] rows_left_reg;
  reg [COUNT_BITS-1:0] claimed_reg;
  reg [BURST_COUNT_BITS-1:0] bursts_reg;

  reg cand_valid_reg;
  reg [ADDR_BITS-1:0] cand_addr_reg;
  reg [LEN_BITS-1:0] cand_len_reg;

  wire [COUNT_BITS-1:0] buffer_count;
  wire buffer_in_ready;
  wire buffer_out_valid;
  wire [ENTRY_BITS-1:0] buffer_out;
  reg slice_valid_reg;
  reg [ENTRY_BITS-1:0] slice_data_reg;

  wire start = cmd_valid && cmd_ready;
  wire [ROW_BEAT_BITS-1:0] cmd_row_beats = {1'b0, cmd_bytes[15:4]} +
      {{(ROW_BEAT_BITS - 1) {1'b0}}, (cmd_bytes[3:0] != 4'd0)};

  // after a flush or a stop, queued beats outside issued bursts and late beats are dropped
  wire drop_head = discard_reg && buffer_out_valid && (claimed_reg == {COUNT_BITS{1'b0}});
  wire slice_free = !slice_valid_reg || buffer_in_ready;
  wire take = in_valid && busy_reg && !discard_reg && slice_free;
  wire push = slice_valid_reg && buffer_in_ready;

  assign cmd_ready = !busy_reg && !flush;
  assign in_ready  = busy_reg && (discard_reg || slice_free);

  // Every beat waits one clock in flip-flops before the buffer, because a port wired straight to the RAM's
  // data pins misses hold. A beat held at a flush or a stop goes on into the buffer and is dropped there.
  always @(posedge clk) begin
    if (!rst_n) begin
      slice_valid_reg <= 1'b0;
    end else if (take) begin
      slice_valid_reg <= 1'b1;
    end else if (push) begin
      slice_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (take) slice_data_reg <= {in_strb, in_data};
  end

  // row beats
  generate
    if (DEPTH * ENTRY_BITS > 4096) begin : g_ram
      icu_fifo_ram #(
          .WIDTH(ENTRY_BITS),
          .DEPTH(DEPTH)
      ) u_buffer (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (1'b0),
          .in_valid (push),
          .in_ready (buffer_in_ready),
          .in_data  (slice_data_reg),
          .out_valid(buffer_out_valid),
          .out_ready(pop || drop_head),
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
          .flush    (1'b0),
          .in_valid (push),
          .in_ready (buffer_in_ready),
          .in_data  (slice_data_reg),
          .out_valid(buffer_out_valid),
          .out_ready(pop || drop_head),
          .out_data (buffer_out),
          .count    (buffer_count)
      );
    end
  endgenerate

  assign pop_data = buffer_out[`ICU_AXI_DATA_BITS-1:0];
  assign pop_strb = buffer_out[ENTRY_BITS-1:`ICU_AXI_DATA_BITS];

  // next burst: row end, 4 KB page end, burst limit
  wire [LEN_BITS-1:0] page_len = (addr_reg[11:8] == 4'hf) ? (5'd16 - {1'b0, addr_reg[7:4]}) : 5'd16;
  wire [LEN_BITS-1:0] row_len = (beats_left_reg < {{(ROW_BEAT_BITS - LEN_BITS) {1'b0}}, MAX_LEN}) ?
      beats_left_reg[LEN_BITS-1:0] : MAX_LEN;
  wire [LEN_BITS-1:0] next_len = (page_len < row_len) ? page_len : row_len;
  wire row_done = (beats_left_reg == {{(ROW_BEAT_BITS - LEN_BITS) {1'b0}}, next_len});
  wire load_cand = walking_reg && (!cand_valid_reg || req_grant);

  always @(posedge clk) begin
    if (start) begin
      addr_reg       <= cmd_addr;
      row_next_reg   <= cmd_addr + cmd_stride;
      stride_reg     <= cmd_stride;
      row_beats_reg  <= cmd_row_beats;
      beats_left_reg <= cmd_row_beats;
      rows_left_reg  <= cmd_rows;
    end else if (load_cand) begin
      cand_addr_reg <= addr_reg;
      cand_len_reg  <= next_len;
      if (row_done) begin
        addr_reg       <= row_next_reg;
        row_next_reg   <= row_next_reg + stride_reg;
        beats_left_reg <= row_beats_reg;
        rows_left_reg  <= rows_left_reg - 6'd1;
      end else begin
        addr_reg       <= addr_reg + {{(ADDR_BITS - LEN_BITS - 4) {1'b0}}, next_len, 4'd0};
        beats_left_reg <= beats_left_reg - {{(ROW_BEAT_BITS - LEN_BITS) {1'b0}}, next_len};
      end
    end
  end

  // a burst is offered once all its beats are buffered
  wire [COUNT_BITS-1:0] unclaimed = buffer_count - claimed_reg;

  assign req_valid = cand_valid_reg && !flush && !stop &&
      (unclaimed >= {{(COUNT_BITS - LEN_BITS) {1'b0}}, cand_len_reg});
  assign req_addr = cand_addr_reg;
  assign req_len = cand_len_reg;

  // command progress
  wire [LEN_BITS-1:0] granted = req_grant ? cand_len_reg : {LEN_BITS{1'b0}};
  wire settled = (claimed_reg == {COUNT_BITS{1'b0}}) && (bursts_reg == {BURST_COUNT_BITS{1'b0}});
  wire finish = busy_reg && !flush && !discard_reg && !walking_reg && !cand_valid_reg && settled &&
      !done_reg;
  wire drained = discard_reg && settled && !slice_valid_reg && (buffer_count == {COUNT_BITS{1'b0}});

  // a stopped command still ends with done once its issued bursts have their responses
  wire stop_now = stop && busy_reg && !discard_reg && !flush && !finish;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg       <= 1'b0;
      walking_reg    <= 1'b0;
      cand_valid_reg <= 1'b0;
      err_reg        <= 1'b0;
      discard_reg    <= 1'b0;
      stopped_reg    <= 1'b0;
      done_reg       <= 1'b0;
      claimed_reg    <= {COUNT_BITS{1'b0}};
      bursts_reg     <= {BURST_COUNT_BITS{1'b0}};
    end else begin
      done_reg <= finish || (drained && stopped_reg && !flush);

      if (flush) begin
        walking_reg <= 1'b0;
        discard_reg <= busy_reg;
        stopped_reg <= 1'b0;
      end else if (start) begin
        busy_reg    <= 1'b1;
        walking_reg <= 1'b1;
        err_reg     <= 1'b0;
        stopped_reg <= 1'b0;
      end else begin
        if (finish || drained) busy_reg <= 1'b0;
        if (drained) begin
          discard_reg <= 1'b0;
          stopped_reg <= 1'b0;
        end
        if (stop_now) begin
          walking_reg <= 1'b0;
          discard_reg <= 1'b1;
          stopped_reg <= 1'b1;
        end else if (load_cand && row_done && rows_left_reg == 6'd1) begin
          walking_reg <= 1'b0;
        end
        if (resp_valid && resp_err) err_reg <= 1'b1;
      end

      if (flush || stop_now) cand_valid_reg <= 1'b0;
      else if (load_cand) cand_valid_reg <= 1'b1;
      else if (req_grant) cand_valid_reg <= 1'b0;

      claimed_reg <= claimed_reg + {{(COUNT_BITS - LEN_BITS) {1'b0}}, granted} -
          {{(COUNT_BITS - 1) {1'b0}}, pop};
      if (req_grant && !resp_valid) bursts_reg <= bursts_reg + 1'b1;
      else if (resp_valid && !req_grant) bursts_reg <= bursts_reg - 1'b1;
    end
  end

  assign done = done_reg;
  assign err  = done_reg && err_reg;

endmodule
