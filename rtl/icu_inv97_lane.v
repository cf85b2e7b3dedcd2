// band unscale and the four inverse 9/7 lifting steps of one column against
// the rows held in the line buffers; results leave 18 advancing cycles
// after the inputs
module icu_inv97_lane #(
    parameter NODE_BITS   = 31,
    parameter HIGH_COLUMN = 0
) (
    input wire clk,
    input wire advance,

    input wire                 only_low,
    input wire                 first_even,
    input wire                 edge_pass,
    input wire                 final_pass,
    input wire [NODE_BITS-1:0] low_in,
    input wire [NODE_BITS-1:0] high_in,
    input wire [NODE_BITS-1:0] low1_above,
    input wire [NODE_BITS-1:0] high2_above,
    input wire [NODE_BITS-1:0] high1_above,
    input wire [NODE_BITS-1:0] even_above,

    output wire [NODE_BITS-1:0] low1,
    output wire [NODE_BITS-1:0] high2,
    output wire [NODE_BITS-1:0] high1,
    output wire [NODE_BITS-1:0] even,
    output wire [NODE_BITS-1:0] odd
);

  localparam signed [17:0] ALPHA = -18'sd103948;
  localparam signed [17:0] BETA = -18'sd111111;
  localparam signed [17:0] GAMMA = 18'sd115723;
  localparam signed [17:0] DELTA = 18'sd116264;
  localparam signed [17:0] UNSCALE_LOW = 18'sd99152;
  localparam signed [17:0] UNSCALE_HIGH = 18'sd86634;
  localparam N = NODE_BITS;

  // band unscale: the low column unscales its low row (LL), the high column its high row (HH)
  wire [N-1:0] unscaled;
  wire [  3:0] flags_b0;
  wire [N-1:0] kept_b0;
  wire [N-1:0] low1_above_b0;
  wire [N-1:0] high2_above_b0;
  wire [N-1:0] high1_above_b0;
  wire [N-1:0] even_above_b0;

  icu_lift97_mul #(
      .NODE_BITS(N),
      .CONSTANT (HIGH_COLUMN ? UNSCALE_HIGH : UNSCALE_LOW),
      .FRAC     (16)
  ) u_unscale (
      .clk      (clk),
      .advance  (advance),
      .in_value (HIGH_COLUMN ? high_in : low_in),
      .out_value(unscaled)
  );

  icu_dwt_delay #(
      .WIDTH(4 + 5 * N),
      .DEPTH(2)
  ) u_carry_0 (
      .clk(clk),
      .advance(advance),
      .in_data({
        only_low,
        first_even,
        edge_pass,
        final_pass,
        HIGH_COLUMN ? low_in : high_in,
        low1_above,
        high2_above,
        high1_above,
        even_above
      }),
      .out_data({flags_b0, kept_b0, low1_above_b0, high2_above_b0, high1_above_b0, even_above_b0})
  );

  wire [N-1:0] low2_b0 = HIGH_COLUMN ? kept_b0 : unscaled;
  wire [N-1:0] high2_b0 = HIGH_COLUMN ? unscaled : kept_b0;

  // step A: low1 = low2 - R18(delta * (high2_above + high2)); the edge pass
  // makes no new low row and reuses the row above
  reg [N-1:0] sum_a_reg;
  reg [N-1:0] low1_reg;
  wire [N-1:0] product_a;
  wire edge_a;
  wire [N-1:0] low2_a;
  wire [N-1:0] low1_above_a;
  wire [N-1:0] neighbour_a = flags_b0[3] ? high2_b0 : high2_above_b0;
  wire [3:0] flags_b1;
  wire [N-1:0] high2_b1;
  wire [N-1:0] low1_above_b1;
  wire [N-1:0] high1_above_b1;
  wire [N-1:0] even_above_b1;

  always @(posedge clk) begin
    if (advance) sum_a_reg <= neighbour_a + high2_b0;
  end

  icu_lift97_mul #(
      .NODE_BITS(N),
      .CONSTANT(DELTA),
      .FRAC(18)
  ) u_mul_a (
      .clk      (clk),
      .advance  (advance),
      .in_value (sum_a_reg),
      .out_value(product_a)
  );

  icu_dwt_delay #(
      .WIDTH(1 + 2 * N),
      .DEPTH(3)
  ) u_operand_a (
      .clk     (clk),
      .advance (advance),
      .in_data ({flags_b0[1], low2_b0, low1_above_b0}),
      .out_data({edge_a, low2_a, low1_above_a})
  );

  always @(posedge clk) begin
    if (advance) low1_reg <= edge_a ? low1_above_a : low2_a - product_a;
  end

  icu_dwt_delay #(
      .WIDTH(4 + 4 * N),
      .DEPTH(4)
  ) u_carry_1 (
      .clk     (clk),
      .advance (advance),
      .in_data ({flags_b0, high2_b0, low1_above_b0, high1_above_b0, even_above_b0}),
      .out_data({flags_b1, high2_b1, low1_above_b1, high1_above_b1, even_above_b1})
  );

  // step B: high1 = high2_above - R17(gamma * (low1_above + low1))
  reg  [N-1:0] sum_b_reg;
  reg  [N-1:0] high1_reg;
  wire [N-1:0] product_b;
  wire [N-1:0] high2_above_b;
  wire [N-1:0] high2_above_b1;
  wire [  3:0] flags_b2;
  wire [N-1:0] low1_b2;
  wire [N-1:0] high2_b2;
  wire [N-1:0] low1_above_b2;
  wire [N-1:0] high1_above_b2;
  wire [N-1:0] even_above_b2;

  icu_dwt_delay #(
      .WIDTH(N),
      .DEPTH(4)
  ) u_carry_above (
      .clk     (clk),
      .advance (advance),
      .in_data (high2_above_b0),
      .out_data(high2_above_b1)
  );

  always @(posedge clk) begin
    if (advance) sum_b_reg <= low1_above_b1 + low1_reg;
  end

  icu_lift97_mul #(
      .NODE_BITS(N),
      .CONSTANT(GAMMA),
      .FRAC(17)
  ) u_mul_b (
      .clk      (clk),
      .advance  (advance),
      .in_value (sum_b_reg),
      .out_value(product_b)
  );

  icu_dwt_delay #(
      .WIDTH(N),
      .DEPTH(3)
  ) u_operand_b (
      .clk     (clk),
      .advance (advance),
      .in_data (high2_above_b1),
      .out_data(high2_above_b)
  );

  always @(posedge clk) begin
    if (advance) high1_reg <= high2_above_b - product_b;
  end

  icu_dwt_delay #(
      .WIDTH(4 + 5 * N),
      .DEPTH(4)
  ) u_carry_2 (
      .clk     (clk),
      .advance (advance),
      .in_data ({flags_b1, low1_reg, high2_b1, low1_above_b1, high1_above_b1, even_above_b1}),
      .out_data({flags_b2, low1_b2, high2_b2, low1_above_b2, high1_above_b2, even_above_b2})
  );

  // step C: even = low1_above - R21(beta * (high1_above + high1)); the
  // final pass makes no new even row and reuses the row above
  reg [N-1:0] sum_c_reg;
  reg [N-1:0] even_reg;
  wire [N-1:0] product_c;
  wire final_c;
  wire [N-1:0] low1_above_c;
  wire [N-1:0] even_above_c;
  wire [N-1:0] neighbour_c = flags_b2[2] ? high1_reg : high1_above_b2;
  wire [N-1:0] low1_b3;
  wire [N-1:0] high2_b3;
  wire [N-1:0] high1_b3;
  wire [N-1:0] high1_above_b3;
  wire [N-1:0] even_above_b3;

  always @(posedge clk) begin
    if (advance) sum_c_reg <= neighbour_c + high1_reg;
  end

  icu_lift97_mul #(
      .NODE_BITS(N),
      .CONSTANT(BETA),
      .FRAC(21)
  ) u_mul_c (
      .clk      (clk),
      .advance  (advance),
      .in_value (sum_c_reg),
      .out_value(product_c)
  );

  icu_dwt_delay #(
      .WIDTH(1 + 2 * N),
      .DEPTH(3)
  ) u_operand_c (
      .clk     (clk),
      .advance (advance),
      .in_data ({flags_b2[0], low1_above_b2, even_above_b2}),
      .out_data({final_c, low1_above_c, even_above_c})
  );

  always @(posedge clk) begin
    if (advance) even_reg <= final_c ? even_above_c : low1_above_c - product_c;
  end

  icu_dwt_delay #(
      .WIDTH(5 * N),
      .DEPTH(4)
  ) u_carry_3 (
      .clk     (clk),
      .advance (advance),
      .in_data ({low1_b2, high2_b2, high1_reg, high1_above_b2, even_above_b2}),
      .out_data({low1_b3, high2_b3, high1_b3, high1_above_b3, even_above_b3})
  );

  // step D: odd = high1_above - R16(alpha * (even_above + even))
  reg  [N-1:0] sum_d_reg;
  reg  [N-1:0] odd_reg;
  wire [N-1:0] product_d;
  wire [N-1:0] high1_above_d;

  always @(posedge clk) begin
    if (advance) sum_d_reg <= even_above_b3 + even_reg;
  end

  icu_lift97_mul #(
      .NODE_BITS(N),
      .CONSTANT(ALPHA),
      .FRAC(16)
  ) u_mul_d (
      .clk      (clk),
      .advance  (advance),
      .in_value (sum_d_reg),
      .out_value(product_d)
  );

  icu_dwt_delay #(
      .WIDTH(N),
      .DEPTH(3)
  ) u_operand_d (
      .clk     (clk),
      .advance (advance),
      .in_data (high1_above_b3),
      .out_data(high1_above_d)
  );

  always @(posedge clk) begin
    if (advance) odd_reg <= high1_above_d - product_d;
  end

  icu_dwt_delay #(
      .WIDTH(4 * N),
      .DEPTH(4)
  ) u_carry_4 (
      .clk     (clk),
      .advance (advance),
      .in_data ({low1_b3, high2_b3, high1_b3, even_reg}),
      .out_data({low1, high2, high1, even})
  );

  assign odd = odd_reg;

  wire unused_flags = &{1'b0, flags_b1, flags_b2[3], flags_b2[1]};

endmodule
