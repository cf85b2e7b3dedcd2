module icu_ram_1r1w #(
    parameter DEPTH = 1024,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     re,
    input  wire [$clog2(DEPTH)-1:0] raddr,
    output wire [WIDTH-1:0]         rdata,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [WIDTH-1:0]         wdata
);

  // behavioural model of a 1R1W register-file macro; a read of the address
  // written in the same cycle returns the old word
  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  always @(posedge clk) begin
    if (re) rdata_reg <= mem_reg[raddr];
    if (we) mem_reg[waddr] <= wdata;
  end

  assign rdata = rdata_reg;

endmodule
