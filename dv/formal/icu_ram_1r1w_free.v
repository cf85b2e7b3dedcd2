module icu_ram_1r1w #(
    parameter DEPTH = 1024,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     re,
    input  wire [$clog2(DEPTH)-1:0] raddr,
    output wire [        WIDTH-1:0] rdata,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [        WIDTH-1:0] wdata
);

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  // left undriven, so the proof flow makes it a free value in every clock
  wire [WIDTH-1:0] noise;

  wire read_collides = we && (waddr == raddr);

  always @(posedge clk) begin
    if (re && !read_collides) rdata_reg <= mem_reg[raddr];
    else rdata_reg <= noise;
    if (we) mem_reg[waddr] <= wdata;
  end

  assign rdata = rdata_reg;

endmodule
