module icu_dec_buffer #(
    parameter WIDTH = 128,
    parameter DEPTH = 512
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,

    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data
);

  localparam PTR_BITS = $clog2(DEPTH);
  localparam COUNT_BITS = $clog2(DEPTH + 1);
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_COUNT_BITS = $clog2(QUEUE_DEPTH + 1);

  reg [PTR_BITS-1:0] wr_ptr_reg;
  reg [PTR_BITS-1:0] rd_ptr_reg;
  reg [COUNT_BITS-1:0] stored_reg;
  reg read_pending_reg;

  wire [QUEUE_COUNT_BITS-1:0] queue_count;
  // reads are issued only with room in the queue, which the bound checker asserts
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  wire push = in_valid && in_ready;
  wire [COUNT_BITS-1:0] in_queue = {{(COUNT_BITS - QUEUE_COUNT_BITS) {1'b0}}, queue_count} +
      {{(COUNT_BITS - 1) {1'b0}}, read_pending_reg};
  wire ram_read = (stored_reg != {COUNT_BITS{1'b0}}) && (in_queue < QUEUE_DEPTH - 1);
  wire [WIDTH-1:0] ram_rdata;

  assign in_ready = (stored_reg + in_queue) < DEPTH;

  // pointers
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_ptr_reg <= {PTR_BITS{1'b0}};
      rd_ptr_reg <= {PTR_BITS{1'b0}};
      stored_reg <= {COUNT_BITS{1'b0}};
      read_pending_reg <= 1'b0;
    end else begin
      if (push)
        wr_ptr_reg <= (wr_ptr_reg == DEPTH[PTR_BITS-1:0] - 1'b1) ? {PTR_BITS{1'b0}} :
          wr_ptr_reg + 1'b1;
      if (ram_read)
        rd_ptr_reg <= (rd_ptr_reg == DEPTH[PTR_BITS-1:0] - 1'b1) ? {PTR_BITS{1'b0}} :
          rd_ptr_reg + 1'b1;
      if (push && !ram_read) stored_reg <= stored_reg + 1'b1;
      else if (ram_read && !push) stored_reg <= stored_reg - 1'b1;
      read_pending_reg <= ram_read;
    end
  end

  // storage
  icu_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .re   (ram_read),
      .raddr(rd_ptr_reg),
      .rdata(ram_rdata),
      .we   (push),
      .waddr(wr_ptr_reg),
      .wdata(in_data)
  );

  // flop queue that hides the read latency
  icu_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (read_pending_reg),
      .in_ready (queue_in_ready),
      .in_data  (ram_rdata),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (queue_count)
  );

endmodule
