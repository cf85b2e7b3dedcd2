module icu_fwd_lane #(
    parameter NODE_BITS   = 29,
    parameter HIGH_COLUMN = 0,
    parameter SERIAL      = 0
) (
    input wire clk,
    input wire advance,
    input wire mode53,

    input wire high_column_18,
    input wire high_column_20,

    input wire [NODE_BITS-1:0] even_2,
    input wire [NODE_BITS-1:0] even_next_2,
    input wire [NODE_BITS-1:0] odd_2,
    input wire                 first_pair_6,
    input wire [NODE_BITS-1:0] high1_above_6,
    input wire                 final_10,
    input wire [NODE_BITS-1:0] low1_above_10,
    input wire                 first_high_14,
    input wire [NODE_BITS-1:0] high2_above_14,

    output wire [NODE_BITS-1:0] high1_6,
    output wire [NODE_BITS-1:0] low1_10,
    output wire [NODE_BITS-1:0] high2_14,
    output wire [NODE_BITS-1:0] high2_20,
    output wire [NODE_BITS-1:0] low2_20
);

  localparam signed [17:0] ALPHA = -18'sd103948;
  localparam signed [17:0] BETA = -18'sd111111;
  localparam signed [17:0] GAMMA = 18'sd115723;
  localparam signed [17:0] DELTA = 18'sd116264;
  localparam signed [17:0] SCALE_LOW = 18'sd86634;
  localparam signed [17:0] SCALE_HIGH = 18'sd99152;
  localparam N = NODE_BITS;
  localparam [N-1:0] TWO = 2;

  // A row from the line buffers enters at the stage that first needs it and a
  // new row leaves at the stage that makes it, so the passes of a narrow
  // region follow each other without a wait.

  // step 1: high1 = odd + R16(alpha * (even + even_next)), 5/3 odd - floor(sum / 2)
  reg  [N-1:0] sum1_reg;
  reg  [N-1:0] high1_reg;
  wire [N-1:0] product1_97;
  wire [N-1:0] product1_53;
  wire [N-1:0] odd_5;
  wire [N-1:0] even_9;

  always @(posedge clk) begin
    if (advance) sum1_reg <= even_2 + even_next_2;
  end

  icu_lift97_mul #(
      .NODE_BITS(N),
      .CONSTANT (ALPHA),
      .FRAC     (16)
  ) u_mul_1 (
      .clk      (clk),
      .advance  (advance),
      .select   (1'b0),
      .in_value (sum1_reg),
      .out_value(product1_97)
  );

  wire [N-1:0] half1 = $signed(sum1_reg) >>> 1;

  icu_dwt_delay #(
      .WIDTH(N),
      .DEPTH(2)
  ) u_shift_1 (
      .clk     (clk),
      .advance (advance),
      .in_data (~half1 + 1'b1),
      .out_data(product1_53)
  );

  icu_dwt_delay #(
      .WIDTH(N),
      .DEPTH(3)
  ) u_odd (
      .clk     (clk),
      .advance (advance),
      .in_data (odd_2),
      .out_data(odd_5)
  );

  icu_dwt_delay #(
      .WIDTH(N),
      .DEPTH(7)
  ) u_even (
      .clk     (clk),
      .advance (advance),
      .in_data (even_2),
      .out_data(even_9)
  );

  always @(posedge clk) begin
    if (advance) high1_reg <= odd_5 + (mode53 ? product1_53 : product1_97);
  end

  // step 2: low1 = even + R21(beta * (high1_above + high1)), 5/3 even + floor((sum + 2) / 4)
  reg  [N-1:0] sum2_reg;
  reg  [N-1:0] low1_reg;
  wire [N-1:0] product2_97;
  wire [N-1:0] product2_53;

  always @(posedge clk) begin
    if (advance) sum2_reg <= (first_pair_6 ? high1_reg : high1_above_6) + high1_reg;
  end

  icu_lift97_mul #(
      .NODE_BITS(N),
      .CONSTANT (BETA),
      .FRAC     (21)
  ) u_mul_2 (
      .clk      (clk),
      .advance  (advance),
      .select   (1'b0),
      .in_value (sum2_reg),
      .out_value(product2_97)
  );

  wire [N-1:0] round2 = sum2_reg + TWO;

  icu_dwt_delay #(
      .WIDTH(N),
      .DEPTH(2)
  ) u_shift_2 (
      .clk     (clk),
      .advance (advance),
      .in_data ($signed(round2) >>> 2),
      .out_data(product2_53)
  );

  always @(posedge clk) begin
    if (advance) low1_reg <= even_9 + (mode53 ? product2_53 : product2_97);
  end

  // step 3: high2 = high1_above + R17(gamma * (low1 + low1_below)); the final
  // pass has no row below and mirrors low1_above
  reg  [N-1:0] sum3_reg;
  reg  [N-1:0] high2_reg;
  wire [N-1:0] product3;
  wire [N-1:0] high1_above_13;
  wire [N-1:0] low1_above_17;

  always @(posedge clk) begin
    if (advance) sum3_reg <= low1_above_10 + (final_10 ? low1_above_10 : low1_reg);
  end

  icu_lift97_mul #(
      .NODE_BITS(N),
      .CONSTANT (GAMMA),
      .FRAC     (17)
  ) u_mul_3 (
      .clk      (clk),
      .advance  (advance),
      .select   (1'b0),
      .in_value (sum3_reg),
      .out_value(product3)
  );

  icu_dwt_delay #(
      .WIDTH(N),
      .DEPTH(7)
  ) u_high1_above (
      .clk     (clk),
      .advance (advance),
      .in_data (high1_above_6),
      .out_data(high1_above_13)
  );

  always @(posedge clk) begin
    if (advance) high2_reg <= high1_above_13 + (mode53 ? {N{1'b0}} : product3);
  end

  // step 4: low2 = low1_above + R18(delta * (high2_above + high2))
  reg  [N-1:0] sum4_reg;
  reg  [N-1:0] low2_reg;
  wire [N-1:0] product4;

  always @(posedge clk) begin
    if (advance) sum4_reg <= (first_high_14 ? high2_reg : high2_above_14) + high2_reg;
  end

  icu_lift97_mul #(
      .NODE_BITS(N),
      .CONSTANT (DELTA),
      .FRAC     (18)
  ) u_mul_4 (
      .clk      (clk),
      .advance  (advance),
      .select   (1'b0),
      .in_value (sum4_reg),
      .out_value(product4)
  );

  icu_dwt_delay #(
      .WIDTH(N),
      .DEPTH(7)
  ) u_low1_above (
      .clk     (clk),
      .advance (advance),
      .in_data (low1_above_10),
      .out_data(low1_above_17)
  );

  always @(posedge clk) begin
    if (advance) low2_reg <= low1_above_17 + (mode53 ? {N{1'b0}} : product4);
  end

  // band scale: the low column scales its low row (LL), the high column its
  // high row (HH); a serial lane takes the column of each beat
  wire [N-1:0] high2_18;
  wire [N-1:0] scaled;
  wire [N-1:0] low2_kept;
  wire [N-1:0] high2_kept;
  wire scale_high_18 = SERIAL ? high_column_18 : (HIGH_COLUMN != 0);
  wire scale_high_20 = SERIAL ? high_column_20 : (HIGH_COLUMN != 0);

  icu_dwt_delay #(
      .WIDTH(N),
      .DEPTH(4)
  ) u_high2 (
      .clk     (clk),
      .advance (advance),
      .in_data (high2_reg),
      .out_data(high2_18)
  );

  icu_lift97_mul #(
      .NODE_BITS(N),
      .CONSTANT (SERIAL ? SCALE_LOW : HIGH_COLUMN ? SCALE_HIGH : SCALE_LOW),
      .ALTERNATE(SERIAL ? SCALE_HIGH : HIGH_COLUMN ? SCALE_HIGH : SCALE_LOW),
      .FRAC     (17)
  ) u_scale (
      .clk      (clk),
      .advance  (advance),
      .select   (SERIAL ? high_column_18 : 1'b0),
      .in_value (scale_high_18 ? high2_18 : low2_reg),
      .out_value(scaled)
  );

  icu_dwt_delay #(
      .WIDTH(2 * N),
      .DEPTH(2)
  ) u_kept (
      .clk     (clk),
      .advance (advance),
      .in_data ({high2_18, low2_reg}),
      .out_data({high2_kept, low2_kept})
  );

  assign high1_6  = high1_reg;
  assign low1_10  = low1_reg;
  assign high2_14 = high2_reg;
  assign high2_20 = (scale_high_20 && !mode53) ? scaled : high2_kept;
  assign low2_20  = (!scale_high_20 && !mode53) ? scaled : low2_kept;

  wire unused_round = &{1'b0, round2[1:0], half1[N-1]};

endmodule
