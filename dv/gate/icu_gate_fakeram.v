module icu_gate_fakeram #(
    parameter DEPTH = 64,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     ce_in,
    input  wire                     we_in,
    input  wire [$clog2(DEPTH)-1:0] addr_in,
    input  wire [        WIDTH-1:0] wd_in,
    output wire [        WIDTH-1:0] rd_out
);

  localparam NOISE_WORDS = (WIDTH + 31) / 32;

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rd_out_reg;

  // the output is known only in the cycle after a read, as in the behavioural
  // RAM of the RTL (random in Verilator, X elsewhere)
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
    if (ce_in && we_in) mem_reg[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out_reg <= mem_reg[addr_in];
    else rd_out_reg <= unknown_word(1'b0);
  end

  assign rd_out = rd_out_reg;

endmodule
