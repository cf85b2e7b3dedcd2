module icu_gate_fakeregfile #(
    parameter DEPTH = 64,
    parameter WIDTH = 64
) (
    input  wire                     rclk,
    input  wire                     wclk,
    input  wire                     ren_in,
    input  wire [$clog2(DEPTH)-1:0] raddr_in,
    output wire [        WIDTH-1:0] rdata_out,
    input  wire                     wen_in,
    input  wire [$clog2(DEPTH)-1:0] waddr_in,
    input  wire [        WIDTH-1:0] wdata_in,
    input  wire [        WIDTH-1:0] wmask_in
);

  localparam NOISE_WORDS = (WIDTH + 31) / 32;

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_out_reg;

  wire read_collides = wen_in && (waddr_in == raddr_in);

  // unknown after a cycle without a read and after a read of the word written
  // in the same cycle, as in the behavioural 1R1W RAM of the RTL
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

  always @(posedge rclk) begin
    if (ren_in && !read_collides) rdata_out_reg <= mem_reg[raddr_in];
    else rdata_out_reg <= unknown_word(1'b0);
  end

  always @(posedge wclk) begin
    if (wen_in) mem_reg[waddr_in] <= (mem_reg[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  assign rdata_out = rdata_out_reg;

endmodule
