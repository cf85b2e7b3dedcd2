// constant multiply with rounding, two stages: (c * v + 2^(f-1)) >>> f
module icu_lift97_mul #(
    parameter NODE_BITS = 29,
    parameter signed [17:0] CONSTANT = 18'sd0,
    parameter FRAC = 16
) (
    input wire clk,
    input wire advance,

    input  wire [NODE_BITS-1:0] in_value,
    output wire [NODE_BITS-1:0] out_value
);

  localparam LOW_BITS = NODE_BITS / 2;
  localparam HIGH_BITS = NODE_BITS - LOW_BITS;
  localparam PRODUCT_BITS = NODE_BITS + 22;
  localparam [PRODUCT_BITS-1:0] HALF = {{(PRODUCT_BITS - 1) {1'b0}}, 1'b1} << (FRAC - 1);

  // stage 1: partial products of the two operand halves
  reg signed [LOW_BITS+18:0] low_product_reg;
  reg signed [HIGH_BITS+17:0] high_product_reg;

  wire signed [LOW_BITS:0] low_part = {1'b0, in_value[LOW_BITS-1:0]};
  wire signed [HIGH_BITS-1:0] high_part = in_value[NODE_BITS-1:LOW_BITS];

  always @(posedge clk) begin
    if (advance) begin
      low_product_reg  <= CONSTANT * low_part;
      high_product_reg <= CONSTANT * high_part;
    end
  end

  // stage 2: sum, round, shift
  reg [NODE_BITS-1:0] out_reg;

  wire [PRODUCT_BITS-1:0] low_wide = {
    {(PRODUCT_BITS - LOW_BITS - 19) {low_product_reg[LOW_BITS+18]}}, low_product_reg
  };
  wire [PRODUCT_BITS-1:0] high_wide = {
    {(PRODUCT_BITS - HIGH_BITS - 18 - LOW_BITS) {high_product_reg[HIGH_BITS+17]}},
    high_product_reg,
    {LOW_BITS{1'b0}}
  };
  wire [PRODUCT_BITS-1:0] product = high_wide + low_wide + HALF;

  always @(posedge clk) begin
    if (advance) out_reg <= product[FRAC+:NODE_BITS];
  end

  assign out_value = out_reg;

  wire unused_product = &{1'b0, product[FRAC-1:0], product[PRODUCT_BITS-1:FRAC+NODE_BITS]};

endmodule
