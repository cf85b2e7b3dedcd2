module icu_ram_sp #(
    parameter DEPTH = 1024,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam NOISE_WORDS = (WIDTH + 31) / 32;

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  // the macro promises its output only in the cycle after a read, so any
  // other cycle leaves an unknown word (random in Verilator, X elsewhere)
  function [WIDTH-1:0] unknown_word;
    input unused;
    integer word;
    reg [32*NOISE_WORDS-1:0] bits;
    begin
      bits = {32 * NOISE_WORDS{1'bx}};
`ifdef VERILATOR
      for (word = 0; word < NOISE_WORDS; word = word + 1) bits[32*word+:32] = $urandom;
`endif
      unknown_word = bits[WIDTH-1:0];
    end
  endfunction

  always @(posedge clk) begin
    if (en && we) mem_reg[addr] <= wdata;
    if (en && !we) rdata_reg <= mem_reg[addr];
    else rdata_reg <= unknown_word(1'b0);
  end

  assign rdata = rdata_reg;

endmodule
