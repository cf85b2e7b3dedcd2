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
  localparam CRC_BITS = 32;
  localparam BEAT_BITS = 128;
  localparam BYTE_BITS = 8;

  // register after a number of zero-input shifts
  function [CRC_BITS-1:0] shifted;
    input [CRC_BITS-1:0] state;
    input integer steps;
    integer i;
    reg [CRC_BITS-1:0] next;
    begin
      next = state;
      for (i = 0; i < steps; i = i + 1) begin
        next = (next >> 1) ^ (POLYNOMIAL & {CRC_BITS{next[0]}});
      end
      shifted = next;
    end
  endfunction

  // data bits that reach bit j after an input of data_bits bits, where byte k of the input sits in
  // bits [8k+7:8k] and is the k-th byte of the stream
  function [BEAT_BITS-1:0] data_mask;
    input integer data_bits;
    input [4:0] j;
    integer b;
    integer k;
    reg [CRC_BITS-1:0] column;
    begin
      data_mask = {BEAT_BITS{1'b0}};
      for (b = 0; b < 8; b = b + 1) begin
        column = 32'd1 << b;
        for (k = (data_bits >> 3) - 1; k >= 0; k = k - 1) begin
          column = shifted(column, 8);
          data_mask[8*k+b] = column[j];
        end
      end
    end
  endfunction

  // state bits that reach bit j after an input of data_bits bits
  function [CRC_BITS-1:0] state_mask;
    input integer data_bits;
    input [4:0] j;
    integer i;
    reg [CRC_BITS-1:0] column;
    begin
      for (i = 0; i < CRC_BITS; i = i + 1) begin
        column = shifted(32'd1 << i, data_bits);
        state_mask[i] = column[j];
      end
    end
  endfunction

  // every output bit is one parity tree, so the depth grows with the log of the input width
  wire [CRC_BITS-1:0] beat_term;
  wire [CRC_BITS-1:0] byte_term;
  wire [CRC_BITS-1:0] beat_fold;
  wire [CRC_BITS-1:0] byte_fold;
  reg  [CRC_BITS-1:0] state_reg;

  genvar j;
  generate
    for (j = 0; j < CRC_BITS; j = j + 1) begin : g_bit
      localparam [4:0] BIT = j;
      localparam [BEAT_BITS-1:0] BEAT_DATA_MASK = data_mask(BEAT_BITS, BIT);
      localparam [BEAT_BITS-1:0] BYTE_DATA_MASK = data_mask(BYTE_BITS, BIT);
      localparam [CRC_BITS-1:0] BYTE_STATE_MASK = state_mask(BYTE_BITS, BIT);

      assign beat_term[j] = ^(beat_data & BEAT_DATA_MASK);
      assign byte_term[j] = ^(byte_data & BYTE_DATA_MASK[BYTE_BITS-1:0]);
      // the state counts as the first four bytes of a beat
      assign beat_fold[j] = ^(state_reg & BEAT_DATA_MASK[CRC_BITS-1:0]);
      assign byte_fold[j] = ^(state_reg & BYTE_STATE_MASK);
    end
  endgenerate

  // data term stage
  reg [CRC_BITS-1:0] term_reg;
  reg beat_pending_reg;
  reg byte_pending_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      beat_pending_reg <= 1'b0;
      byte_pending_reg <= 1'b0;
    end else begin
      beat_pending_reg <= beat_valid;
      byte_pending_reg <= byte_valid && !beat_valid;
    end
  end

  always @(posedge clk) begin
    term_reg <= beat_valid ? beat_term : byte_term;
  end

  // fold stage, so an input shows in crc two clocks after it is given
  always @(posedge clk) begin
    if (!rst_n || clear) state_reg <= 32'hFFFF_FFFF;
    else if (beat_pending_reg) state_reg <= beat_fold ^ term_reg;
    else if (byte_pending_reg) state_reg <= byte_fold ^ term_reg;
  end

  assign crc = ~state_reg;

endmodule
