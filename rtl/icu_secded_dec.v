`include "icu_defs.vh"

module icu_secded_dec #(
    parameter DATA_BITS = 88
) (
    input  wire [       DATA_BITS-1:0] data,
    input  wire [`ICU_SECDED_BITS-1:0] check,
    output wire [       DATA_BITS-1:0] data_out,
    output wire                        corrected,
    output wire                        uncorrectable
);

  localparam HAMMING_BITS = `ICU_SECDED_BITS - 1;

  `include "icu_secded_position.vh"

  // syndrome
  wire [`ICU_SECDED_BITS-1:0] expected;
  wire [HAMMING_BITS-1:0] syndrome;
  wire parity_error;

  icu_secded_enc #(
      .DATA_BITS(DATA_BITS)
  ) u_enc (
      .data (data),
      .check(expected)
  );

  assign syndrome = expected[HAMMING_BITS-1:0] ^ check[HAMMING_BITS-1:0];
  // received word parity, from the re-encoded parity bit and the syndrome
  assign parity_error = expected[HAMMING_BITS] ^ check[HAMMING_BITS] ^ (^syndrome);

  // single-bit correction
  genvar d;
  generate
    for (d = 0; d < DATA_BITS; d = d + 1) begin : g_fix
      localparam integer POSITION = data_position(d);
      assign data_out[d] = data[d] ^ (parity_error && (syndrome == POSITION[HAMMING_BITS-1:0]));
    end
  endgenerate

  // a syndrome past the last used position cannot come from one flipped bit
  localparam integer LAST_POSITION = data_position(DATA_BITS - 1);
  wire syndrome_valid;

  generate
    if (LAST_POSITION == (1 << HAMMING_BITS) - 1) begin : g_full
      assign syndrome_valid = 1'b1;
    end else begin : g_short
      assign syndrome_valid = (syndrome <= LAST_POSITION[HAMMING_BITS-1:0]);
    end
  endgenerate

  assign corrected = parity_error && syndrome_valid;
  assign uncorrectable = (!parity_error && (syndrome != {HAMMING_BITS{1'b0}})) ||
                         (parity_error && !syndrome_valid);

endmodule
