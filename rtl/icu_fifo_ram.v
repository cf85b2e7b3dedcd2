module icu_fifo_ram #(
    parameter WIDTH = 32,
    parameter DEPTH = 64
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    input  wire                       in_valid,
    output wire                       in_ready,
    input  wire [          WIDTH-1:0] in_data,
    output wire                       out_valid,
    input  wire                       out_ready,
    output wire [          WIDTH-1:0] out_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam PTR_BITS = $clog2(DEPTH);
  localparam COUNT_BITS = $clog2(DEPTH + 1);
  localparam STAGE_DEPTH = 2;
  localparam STAGE_COUNT_BITS = $clog2(STAGE_DEPTH + 1);

  reg [PTR_BITS-1:0] wr_ptr_reg;
  reg [PTR_BITS-1:0] rd_ptr_reg;
  reg [COUNT_BITS-1:0] ram_count_reg;
  reg [COUNT_BITS-1:0] count_reg;
  reg read_pending_reg;

  wire [STAGE_COUNT_BITS-1:0] stage_count;
  // reads are issued only with stage room, which the bound checker asserts
  /* verilator lint_off UNUSEDSIGNAL */
  wire stage_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WIDTH-1:0] ram_rdata;

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  // a read is issued only when the output stage is sure to take its word
  wire [STAGE_COUNT_BITS:0] stage_used = {1'b0, stage_count} + {{STAGE_COUNT_BITS{1'b0}}, read_pending_reg};
  wire stage_room = (stage_used < STAGE_DEPTH) || (pop && stage_used == STAGE_DEPTH);
  wire read = (ram_count_reg != {COUNT_BITS{1'b0}}) && stage_room;

  assign in_ready = (count_reg != DEPTH[COUNT_BITS-1:0]);
  assign count = count_reg;

  function [PTR_BITS-1:0] next_ptr;
    input [PTR_BITS-1:0] ptr;
    begin
      if (ptr == DEPTH[PTR_BITS-1:0] - 1'b1) next_ptr = {PTR_BITS{1'b0}};
      else next_ptr = ptr + 1'b1;
    end
  endfunction

  // pointers and counts
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_ptr_reg       <= {PTR_BITS{1'b0}};
      rd_ptr_reg       <= {PTR_BITS{1'b0}};
      ram_count_reg    <= {COUNT_BITS{1'b0}};
      count_reg        <= {COUNT_BITS{1'b0}};
      read_pending_reg <= 1'b0;
    end else begin
      if (push) wr_ptr_reg <= next_ptr(wr_ptr_reg);
      if (read) rd_ptr_reg <= next_ptr(rd_ptr_reg);
      if (push && !read) ram_count_reg <= ram_count_reg + 1'b1;
      else if (read && !push) ram_count_reg <= ram_count_reg - 1'b1;
      if (push && !pop) count_reg <= count_reg + 1'b1;
      else if (pop && !push) count_reg <= count_reg - 1'b1;
      read_pending_reg <= read;
    end
  end

  // storage
  icu_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .re   (read),
      .raddr(rd_ptr_reg),
      .rdata(ram_rdata),
      .we   (push),
      .waddr(wr_ptr_reg),
      .wdata(in_data)
  );

  // output stage
  icu_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (read_pending_reg),
      .in_ready (stage_in_ready),
      .in_data  (ram_rdata),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (stage_count)
  );

endmodule
