// the four 9/7 lifting steps of one column against the rows held in the
// line buffers, then the band scale; every step takes four advancing
// cycles (sum, two multiply stages, update) and the scale two more
module icu_fwd97_lane #(
    parameter NODE_BITS   = 29,
    parameter HIGH_COLUMN = 0
) (
    input wire clk,
    input wire advance,

    input wire                 first_pair,
    input wire                 first_high,
    input wire                 final_pass,
    input wire [NODE_BITS-1:0] even,
    input wire [NODE_BITS-1:0] odd,
    input wire [NODE_BITS-1:0] even_next,
    input wire [NODE_BITS-1:0] high1_above,
    input wire [NODE_BITS-1:0] low1_above,
    input wire [NODE_BITS-1:0] high2_above,

    output wire [NODE_BITS-1:0] high1,
    output wire [NODE_BITS-1:0] low1,
    output wire [NODE_BITS-1:0] high2,
    output wire [NODE_BITS-1:0] high2_out,
    output wire [NODE_BITS-1:0] low2_out
);

  localparam signed [17:0] ALPHA = -18'sd103948;
  localparam signed [17:0] BETA = -18'sd111111;
  localparam signed [17:0] GAMMA = 18'sd115723;
  localparam signed [17:0] DELTA = 18'sd116264;
  localparam signed [17:0] SCALE_LOW = 18'sd86634;
  localparam signed [17:0] SCALE_HIGH = 18'sd99152;
  localparam N = NODE_BITS;

  // step 1: high1 = odd + R16(alpha * (even + even_next))
  reg  [N-1:0] sum1_reg;
  reg  [N-1:0] high1_reg;
  wire [N-1:0] product1;
  wire [N-1:0] odd_1;
  wire [  2:0] flags_b1;
  wire [N-1:0] even_b1;
  wire [N-1:0] high1_above_b1;
  wire [N-1:0] low1_above_b1;
  wire [N-1:0] high2_above_b1;

  always @(posedge clk) begin
    if (advance) sum1_reg <= even + even_next;
  end

  icu_lift97_mul #(
      .NODE_BITS(N),
      .CONSTANT(ALPHA),
      .FRAC(16)
  ) u_mul_1 (
      .clk      (clk),
      .advance  (advance),
      .in_value (sum1_reg),
      .out_value(product1)
  );

  icu_dwt_delay #(
      .WIDTH(N),
      .DEPTH(3)
  ) u_operand_1 (
      .clk     (clk),
      .advance (advance),
      .in_data (odd),
      .out_data(odd_1)
  );

  always @(posedge clk) begin
    if (advance) high1_reg <= odd_1 + product1;
  end

  icu_dwt_delay #(
      .WIDTH(3 + 4 * N),
      .DEPTH(4)
  ) u_carry_1 (
      .clk     (clk),
      .advance (advance),
      .in_data ({first_pair, first_high, final_pass, even, high1_above, low1_above, high2_above}),
      .out_data({flags_b1, even_b1, high1_above_b1, low1_above_b1, high2_above_b1})
  );

  // step 2: low1 = even + R21(beta * (high1_above + high1)); the last pass
  // makes no new low row and reuses the row above
  reg [N-1:0] sum2_reg;
  reg [N-1:0] low1_reg;
  wire [N-1:0] product2;
  wire final_2;
  wire [N-1:0] even_2;
  wire [N-1:0] low1_above_2;
  wire first_high_b2;
  wire [N-1:0] high1_b2;
  wire [N-1:0] high1_above_b2;
  wire [N-1:0] low1_above_b2;
  wire [N-1:0] high2_above_b2;
  wire [N-1:0] neighbour_2 = flags_b1[2] ? high1_reg : high1_above_b1;

  always @(posedge clk) begin
    if (advance) sum2_reg <= neighbour_2 + high1_reg;
  end

  icu_lift97_mul #(
      .NODE_BITS(N),
      .CONSTANT(BETA),
      .FRAC(21)
  ) u_mul_2 (
      .clk      (clk),
      .advance  (advance),
      .in_value (sum2_reg),
      .out_value(product2)
  );

  icu_dwt_delay #(
      .WIDTH(1 + 2 * N),
      .DEPTH(3)
  ) u_operand_2 (
      .clk     (clk),
      .advance (advance),
      .in_data ({flags_b1[0], even_b1, low1_above_b1}),
      .out_data({final_2, even_2, low1_above_2})
  );

  always @(posedge clk) begin
    if (advance) low1_reg <= final_2 ? low1_above_2 : even_2 + product2;
  end

  icu_dwt_delay #(
      .WIDTH(1 + 4 * N),
      .DEPTH(4)
  ) u_carry_2 (
      .clk     (clk),
      .advance (advance),
      .in_data ({flags_b1[1], high1_reg, high1_above_b1, low1_above_b1, high2_above_b1}),
      .out_data({first_high_b2, high1_b2, high1_above_b2, low1_above_b2, high2_above_b2})
  );

  // step 3: high2 = high1_above + R17(gamma * (low1_above + low1))
  reg [N-1:0] sum3_reg;
  reg [N-1:0] high2_reg;
  wire [N-1:0] product3;
  wire [N-1:0] high1_above_3;
  wire first_high_b3;
  wire [N-1:0] high1_b3;
  wire [N-1:0] low1_b3;
  wire [N-1:0] low1_above_b3;
  wire [N-1:0] high2_above_b3;

  always @(posedge clk) begin
    if (advance) sum3_reg <= low1_above_b2 + low1_reg;
  end

  icu_lift97_mul #(
      .NODE_BITS(N),
      .CONSTANT(GAMMA),
      .FRAC(17)
  ) u_mul_3 (
      .clk      (clk),
      .advance  (advance),
      .in_value (sum3_reg),
      .out_value(product3)
  );

  icu_dwt_delay #(
      .WIDTH(N),
      .DEPTH(3)
  ) u_operand_3 (
      .clk     (clk),
      .advance (advance),
      .in_data (high1_above_b2),
      .out_data(high1_above_3)
  );

  always @(posedge clk) begin
    if (advance) high2_reg <= high1_above_3 + product3;
  end

  icu_dwt_delay #(
      .WIDTH(1 + 4 * N),
      .DEPTH(4)
  ) u_carry_3 (
      .clk     (clk),
      .advance (advance),
      .in_data ({first_high_b2, high1_b2, low1_reg, low1_above_b2, high2_above_b2}),
      .out_data({first_high_b3, high1_b3, low1_b3, low1_above_b3, high2_above_b3})
  );

  // step 4: low2 = low1_above + R18(delta * (high2_above + high2))
  reg  [N-1:0] sum4_reg;
  reg  [N-1:0] low2_reg;
  wire [N-1:0] product4;
  wire [N-1:0] low1_above_4;
  wire [N-1:0] high1_b4;
  wire [N-1:0] low1_b4;
  wire [N-1:0] high2_b4;
  wire [N-1:0] neighbour_4 = first_high_b3 ? high2_reg : high2_above_b3;

  always @(posedge clk) begin
    if (advance) sum4_reg <= neighbour_4 + high2_reg;
  end

  icu_lift97_mul #(
      .NODE_BITS(N),
      .CONSTANT(DELTA),
      .FRAC(18)
  ) u_mul_4 (
      .clk      (clk),
      .advance  (advance),
      .in_value (sum4_reg),
      .out_value(product4)
  );

  icu_dwt_delay #(
      .WIDTH(N),
      .DEPTH(3)
  ) u_operand_4 (
      .clk     (clk),
      .advance (advance),
      .in_data (low1_above_b3),
      .out_data(low1_above_4)
  );

  always @(posedge clk) begin
    if (advance) low2_reg <= low1_above_4 + product4;
  end

  icu_dwt_delay #(
      .WIDTH(3 * N),
      .DEPTH(4)
  ) u_carry_4 (
      .clk     (clk),
      .advance (advance),
      .in_data ({high1_b3, low1_b3, high2_reg}),
      .out_data({high1_b4, low1_b4, high2_b4})
  );

  // band scale: the low column scales its low row (LL), the high column its high row (HH)
  wire [N-1:0] scaled;
  wire [N-1:0] low2_kept;
  wire [N-1:0] high2_kept;

  icu_lift97_mul #(
      .NODE_BITS(N),
      .CONSTANT (HIGH_COLUMN ? SCALE_HIGH : SCALE_LOW),
      .FRAC     (17)
  ) u_scale (
      .clk      (clk),
      .advance  (advance),
      .in_value (HIGH_COLUMN ? high2_b4 : low2_reg),
      .out_value(scaled)
  );

  icu_dwt_delay #(
      .WIDTH(4 * N),
      .DEPTH(2)
  ) u_carry_5 (
      .clk     (clk),
      .advance (advance),
      .in_data ({high1_b4, low1_b4, high2_b4, low2_reg}),
      .out_data({high1, low1, high2_kept, low2_kept})
  );

  assign high2 = high2_kept;
  assign high2_out = HIGH_COLUMN ? scaled : high2_kept;
  assign low2_out = HIGH_COLUMN ? low2_kept : scaled;

endmodule
