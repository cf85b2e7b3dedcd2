`include "icu_defs.vh"

module icu_secded_enc #(
    parameter DATA_BITS = 88
) (
    input wire [DATA_BITS-1:0] data,
    output wire [`ICU_SECDED_BITS-1:0] check
);

  localparam HAMMING_BITS = `ICU_SECDED_BITS - 1;

  `include "icu_secded_position.vh"

  function [DATA_BITS-1:0] parity_mask;
    input integer check_index;
    integer d;
    begin
      parity_mask = {DATA_BITS{1'b0}};
      for (d = 0; d < DATA_BITS; d = d + 1) begin
        parity_mask[d] = ((data_position(d) >> check_index) & 1) != 0;
      end
    end
  endfunction

  wire [HAMMING_BITS-1:0] hamming;

  genvar i;
  generate
    for (i = 0; i < HAMMING_BITS; i = i + 1) begin : g_hamming
      localparam [DATA_BITS-1:0] MASK = parity_mask(i);
      assign hamming[i] = ^(data & MASK);
    end
  endgenerate

  // overall parity over data and hamming bits
  assign check = {(^data) ^ (^hamming), hamming};

endmodule
