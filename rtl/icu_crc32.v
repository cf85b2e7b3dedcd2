module icu_crc32 (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         clear,
    input  wire         beat_valid,
    input  wire [127:0] beat_data,
    input  wire         byte_valid,
    input  wire [  7:0] byte_data,
    output wire [ 31:0] crc
);

  localparam [31:0] POLYNOMIAL = 32'hEDB8_8320;

  function [31:0] crc_byte;
    input [31:0] state;
    input [7:0] data;
    integer i;
    reg [31:0] next;
    begin
      next = state ^ {24'd0, data};
      for (i = 0; i < 8; i = i + 1) begin
        next = next[0] ? ((next >> 1) ^ POLYNOMIAL) : (next >> 1);
      end
      crc_byte = next;
    end
  endfunction

  // byte k of a beat sits in bits [8k+7:8k] and is the k-th byte of the stream
  function [31:0] crc_beat;
    input [31:0] state;
    input [127:0] data;
    integer k;
    reg [31:0] next;
    begin
      next = state;
      for (k = 0; k < 16; k = k + 1) begin
        next = crc_byte(next, data[8*k+:8]);
      end
      crc_beat = next;
    end
  endfunction

  reg [31:0] state_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) state_reg <= 32'hFFFF_FFFF;
    else if (beat_valid) state_reg <= crc_beat(state_reg, beat_data);
    else if (byte_valid) state_reg <= crc_byte(state_reg, byte_data);
  end

  assign crc = ~state_reg;

endmodule
