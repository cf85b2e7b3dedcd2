module icu_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    input  wire                       in_valid,
    output wire                       in_ready,
    input  wire [WIDTH-1:0]           in_data,
    output wire                       out_valid,
    input  wire                       out_ready,
    output wire [WIDTH-1:0]           out_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam PTR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam COUNT_BITS = $clog2(DEPTH + 1);

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [PTR_BITS-1:0] wr_ptr_reg;
  reg [PTR_BITS-1:0] rd_ptr_reg;
  reg [COUNT_BITS-1:0] count_reg;

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  assign in_ready  = (count_reg != DEPTH[COUNT_BITS-1:0]);
  assign out_valid = (count_reg != {COUNT_BITS{1'b0}});
  assign out_data  = mem_reg[rd_ptr_reg];
  assign count     = count_reg;

  function [PTR_BITS-1:0] next_ptr;
    input [PTR_BITS-1:0] ptr;
    begin
      if (ptr == DEPTH[PTR_BITS-1:0] - 1'b1) next_ptr = {PTR_BITS{1'b0}};
      else next_ptr = ptr + 1'b1;
    end
  endfunction

  // pointers and count
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_ptr_reg <= {PTR_BITS{1'b0}};
      rd_ptr_reg <= {PTR_BITS{1'b0}};
      count_reg  <= {COUNT_BITS{1'b0}};
    end else begin
      if (push) wr_ptr_reg <= next_ptr(wr_ptr_reg);
      if (pop) rd_ptr_reg <= next_ptr(rd_ptr_reg);
      if (push && !pop) count_reg <= count_reg + 1'b1;
      else if (pop && !push) count_reg <= count_reg - 1'b1;
    end
  end

  // storage
  always @(posedge clk) begin
    if (push) mem_reg[wr_ptr_reg] <= in_data;
  end

endmodule
