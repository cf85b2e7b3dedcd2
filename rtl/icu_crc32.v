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

  // every step written as and/xor, so that synthesis sees one xor network per bit
  function [31:0] crc_byte;
    input [31:0] state;
    input [7:0] data;
    integer i;
    reg [31:0] next;
    begin
      next = state ^ {24'd0, data};
      for (i = 0; i < 8; i = i + 1) begin
        next = (next >> 1) ^ (POLYNOMIAL & {32{next[0]}});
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

  reg  [31:0] state_reg;

  // the update is linear, so the state and data terms are formed apart and the
  // wide data term does not sit behind the state
  wire [31:0] beat_state_term = crc_beat(state_reg, 128'd0);
  wire [31:0] beat_data_term = crc_beat(32'd0, beat_data);
  wire [31:0] byte_state_term = crc_byte(state_reg, 8'd0);
  wire [31:0] byte_data_term = crc_byte(32'd0, byte_data);

  always @(posedge clk) begin
    if (!rst_n || clear) state_reg <= 32'hFFFF_FFFF;
    else if (beat_valid) state_reg <= beat_state_term ^ beat_data_term;
    else if (byte_valid) state_reg <= byte_state_term ^ byte_data_term;
  end

  assign crc = ~state_reg;

endmodule
