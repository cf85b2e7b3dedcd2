// one 9/7 lifting step that looks back along the line:
// even[n] +-= R(c * (odd[n-1] + odd[n])), odd[-1] = odd[0]
module icu_lift97_back #(
    parameter NODE_BITS = 29,
    parameter signed [17:0] CONSTANT = 18'sd0,
    parameter FRAC = 16,
    parameter SUBTRACT = 0
) (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire advance,

    input wire                 in_valid,
    input wire                 in_first,
    input wire                 in_last,
    input wire [NODE_BITS-1:0] in_even,
    input wire [NODE_BITS-1:0] in_odd,

    output wire                 out_valid,
    output wire                 out_first,
    output wire                 out_last,
    output wire [NODE_BITS-1:0] out_even,
    output wire [NODE_BITS-1:0] out_odd
);

  reg  [NODE_BITS-1:0] odd_last_reg;
  wire [NODE_BITS-1:0] neighbour = in_first ? in_odd : odd_last_reg;

  always @(posedge clk) begin
    if (advance && in_valid) odd_last_reg <= in_odd;
  end

  // stages: sum, two multiply stages, update
  reg [3:0] valid_reg;
  reg [NODE_BITS-1:0] sum_reg;
  reg [1:0] flags_reg[0:2];
  reg [NODE_BITS-1:0] even_reg[0:2];
  reg [NODE_BITS-1:0] odd_reg[0:2];
  reg [1:0] out_flags_reg;
  reg [NODE_BITS-1:0] out_even_reg;
  reg [NODE_BITS-1:0] out_odd_reg;
  wire [NODE_BITS-1:0] product;
  integer stage;

  always @(posedge clk) begin
    if (!rst_n || clear) valid_reg <= 4'd0;
    else if (advance) valid_reg <= {valid_reg[2:0], in_valid};
  end

  always @(posedge clk) begin
    if (advance) begin
      sum_reg <= neighbour + in_odd;
      flags_reg[0] <= {in_first, in_last};
      even_reg[0] <= in_even;
      odd_reg[0] <= in_odd;
      for (stage = 1; stage < 3; stage = stage + 1) begin
        flags_reg[stage] <= flags_reg[stage-1];
        even_reg[stage]  <= even_reg[stage-1];
        odd_reg[stage]   <= odd_reg[stage-1];
      end
      out_flags_reg <= flags_reg[2];
      out_even_reg  <= SUBTRACT ? even_reg[2] - product : even_reg[2] + product;
      out_odd_reg   <= odd_reg[2];
    end
  end

  icu_lift97_mul #(
      .NODE_BITS(NODE_BITS),
      .CONSTANT (CONSTANT),
      .FRAC     (FRAC)
  ) u_mul (
      .clk      (clk),
      .advance  (advance),
      .in_value (sum_reg),
      .out_value(product)
  );

  assign out_valid = valid_reg[3];
  assign out_first = out_flags_reg[1];
  assign out_last  = out_flags_reg[0];
  assign out_even  = out_even_reg;
  assign out_odd   = out_odd_reg;

endmodule
