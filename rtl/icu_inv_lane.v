module icu_inv_lane #(
    parameter NODE_BITS = 31,
    parameter COLUMN = 0,
    parameter SERIAL = 0
) (
    input wire clk,
    input wire mode53,

    // a serial lane takes the column of each beat
    input wire high_column_1,
    input wire high_column_3,

    // the suffix of a port is its stage, in cycles after issue
    input wire [NODE_BITS-1:0] low_1,
    input wire [NODE_BITS-1:0] high_1,

    input wire only_low_3,
    input wire edge_7,
    input wire first_even_11,
    input wire final_15,

    input wire [NODE_BITS-1:0] high2_above_3,
    input wire [NODE_BITS-1:0] low1_above_7,
    input wire [NODE_BITS-1:0] high1_above_11,
    input wire [NODE_BITS-1:0] even_above_15,

    output wire [NODE_BITS-1:0] high2_3,
    output wire [NODE_BITS-1:0] low1_7,
    output wire [NODE_BITS-1:0] high1_11,
    output wire [NODE_BITS-1:0] even_15,
    output wire [NODE_BITS-1:0] odd_19
);

  localparam signed [17:0] ALPHA = -18'sd103948;
  localparam signed [17:0] BETA = -18'sd111111;
  localparam signed [17:0] GAMMA = 18'sd115723;
  localparam signed [17:0] DELTA = 18'sd116264;
  localparam signed [17:0] UNSCALE_LOW = 18'sd99152;
  localparam signed [17:0] UNSCALE_HIGH = 18'sd86634;
  localparam N = NODE_BITS;
  localparam [N-1:0] TWO = 2;

  // band unscale: LL in the low column, HH in the high column
  wire [N-1:0] unscaled_3;
  wire [N-1:0] low_raw_3;
  wire [N-1:0] high_raw_3;
  wire unscale_high_1 = SERIAL ? high_column_1 : (COLUMN != 0);
  wire unscale_high_3 = SERIAL ? high_column_3 : (COLUMN != 0);

  icu_lift97_mul #(
      .NODE_BITS(N),
      .CONSTANT (SERIAL ? UNSCALE_LOW : COLUMN ? UNSCALE_HIGH : UNSCALE_LOW),
      .ALTERNATE(SERIAL ? UNSCALE_HIGH : COLUMN ? UNSCALE_HIGH : UNSCALE_LOW),
      .FRAC     (16)
  ) u_unscale (
      .clk      (clk),
      .advance  (1'b1),
      .select   (SERIAL ? high_column_1 : 1'b0),
      .in_value (unscale_high_1 ? high_1 : low_1),
      .out_value(unscaled_3)
  );

  icu_dwt_delay #(
      .WIDTH(2 * N),
      .DEPTH(2)
  ) u_raw (
      .clk     (clk),
      .advance (1'b1),
      .in_data ({low_1, high_1}),
      .out_data({low_raw_3, high_raw_3})
  );

  wire [N-1:0] low_3 = (!unscale_high_3 && !mode53) ? unscaled_3 : low_raw_3;
  wire [N-1:0] high_3 = (unscale_high_3 && !mode53) ? unscaled_3 : high_raw_3;

  assign high2_3 = high_3;

  // step A: low1 = low - R18(delta * (high2_above + high2))
  reg  [N-1:0] sum_a_reg;
  reg  [N-1:0] quarter_reg;
  reg  [N-1:0] low1_reg;
  wire [N-1:0] product_a;
  wire [N-1:0] quarter_6;
  wire [N-1:0] low_6;
  wire [N-1:0] quarter_sum = sum_a_reg + TWO;

  always @(posedge clk) begin
    sum_a_reg   <= (only_low_3 ? high_3 : high2_above_3) + high_3;
    quarter_reg <= {{2{quarter_sum[N-1]}}, quarter_sum[N-1:2]};
  end

  icu_lift97_mul #(
      .NODE_BITS(N),
      .CONSTANT (DELTA),
      .FRAC     (18)
  ) u_mul_a (
      .clk      (clk),
      .advance  (1'b1),
      .select   (1'b0),
      .in_value (sum_a_reg),
      .out_value(product_a)
  );

  icu_dwt_delay #(
      .WIDTH(N),
      .DEPTH(1)
  ) u_quarter (
      .clk     (clk),
      .advance (1'b1),
      .in_data (quarter_reg),
      .out_data(quarter_6)
  );

  icu_dwt_delay #(
      .WIDTH(N),
      .DEPTH(3)
  ) u_low (
      .clk     (clk),
      .advance (1'b1),
      .in_data (low_3),
      .out_data(low_6)
  );

  always @(posedge clk) begin
    low1_reg <= low_6 - (mode53 ? quarter_6 : product_a);
  end

  assign low1_7 = low1_reg;

  // step B: high1 = high2_above - R17(gamma * (low1_above + low1)); the
  // edge pass extends the low rows by repeating the row above
  reg  [N-1:0] sum_b_reg;
  reg  [N-1:0] half_reg;
  reg  [N-1:0] high1_reg;
  wire [N-1:0] product_b;
  wire [N-1:0] half_10;
  wire [N-1:0] high2_above_10;

  always @(posedge clk) begin
    sum_b_reg <= low1_above_7 + (edge_7 ? low1_above_7 : low1_reg);
    half_reg  <= {sum_b_reg[N-1], sum_b_reg[N-1:1]};
  end

  icu_lift97_mul #(
      .NODE_BITS(N),
      .CONSTANT (GAMMA),
      .FRAC     (17)
  ) u_mul_b (
      .clk      (clk),
      .advance  (1'b1),
      .select   (1'b0),
      .in_value (sum_b_reg),
      .out_value(product_b)
  );

  icu_dwt_delay #(
      .WIDTH(N),
      .DEPTH(1)
  ) u_half (
      .clk     (clk),
      .advance (1'b1),
      .in_data (half_reg),
      .out_data(half_10)
  );

  icu_dwt_delay #(
      .WIDTH(N),
      .DEPTH(7)
  ) u_high2_above (
      .clk     (clk),
      .advance (1'b1),
      .in_data (high2_above_3),
      .out_data(high2_above_10)
  );

  always @(posedge clk) begin
    high1_reg <= mode53 ? high2_above_10 + half_10 : high2_above_10 - product_b;
  end

  assign high1_11 = high1_reg;

  // step C: even = low1_above - R21(beta * (high1_above + high1))
  reg  [N-1:0] sum_c_reg;
  reg  [N-1:0] even_reg;
  wire [N-1:0] product_c;
  wire [N-1:0] low1_above_14;

  always @(posedge clk) begin
    sum_c_reg <= (first_even_11 ? high1_reg : high1_above_11) + high1_reg;
  end

  icu_lift97_mul #(
      .NODE_BITS(N),
      .CONSTANT (BETA),
      .FRAC     (21)
  ) u_mul_c (
      .clk      (clk),
      .advance  (1'b1),
      .select   (1'b0),
      .in_value (sum_c_reg),
      .out_value(product_c)
  );

  icu_dwt_delay #(
      .WIDTH(N),
      .DEPTH(7)
  ) u_low1_above (
      .clk     (clk),
      .advance (1'b1),
      .in_data (low1_above_7),
      .out_data(low1_above_14)
  );

  always @(posedge clk) begin
    even_reg <= mode53 ? low1_above_14 : low1_above_14 - product_c;
  end

  assign even_15 = even_reg;

  // step D: odd = high1_above - R16(alpha * (even_above + even)); the final
  // pass extends the even rows by repeating the row above
  reg  [N-1:0] sum_d_reg;
  reg  [N-1:0] odd_reg;
  wire [N-1:0] product_d;
  wire [N-1:0] high1_above_18;

  always @(posedge clk) begin
    sum_d_reg <= even_above_15 + (final_15 ? even_above_15 : even_reg);
  end

  icu_lift97_mul #(
      .NODE_BITS(N),
      .CONSTANT (ALPHA),
      .FRAC     (16)
  ) u_mul_d (
      .clk      (clk),
      .advance  (1'b1),
      .select   (1'b0),
      .in_value (sum_d_reg),
      .out_value(product_d)
  );

  icu_dwt_delay #(
      .WIDTH(N),
      .DEPTH(7)
  ) u_high1_above (
      .clk     (clk),
      .advance (1'b1),
      .in_data (high1_above_11),
      .out_data(high1_above_18)
  );

  always @(posedge clk) begin
    odd_reg <= mode53 ? high1_above_18 : high1_above_18 - product_d;
  end

  assign odd_19 = odd_reg;

endmodule
