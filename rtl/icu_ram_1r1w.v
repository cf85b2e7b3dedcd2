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

  localparam NOISE_WORDS = (WIDTH + 31) / 32;

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_reg;

  wire read_collides = we && (waddr == raddr);

  // the output is unknown (random in Verilator, X elsewhere) after a cycle
  // without a read, and after a read of the word written in the same cycle,
  // because the fakeregfile macro returns neither the old nor the new word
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
    if (re && !read_collides) rdata_reg <= mem_reg[raddr];
    else rdata_reg <= unknown_word(1'b0);
    if (we) mem_reg[waddr] <= wdata;
  end

  assign rdata = rdata_reg;

endmodule
