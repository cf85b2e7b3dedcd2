// horizontal 9/7 synthesis of one region row at a time; takes words
// {high, low} in column order and emits node pairs {odd, even}
module icu_inv97_row #(
    parameter NODE_BITS = 31
) (
    input wire clk,
    input wire rst_n,

    input wire start,
    input wire flush,

    output wire                   in_ready,
    input  wire                   in_valid,
    input  wire                   in_first,
    input  wire                   in_last,
    input  wire [2*NODE_BITS-1:0] in_data,

    output wire                   out_valid,
    input  wire                   out_take,
    output wire [2*NODE_BITS-1:0] out_data,

    output wire busy
);

  localparam signed [17:0] ALPHA = -18'sd103948;
  localparam signed [17:0] BETA = -18'sd111111;
  localparam signed [17:0] GAMMA = 18'sd115723;
  localparam signed [17:0] DELTA = 18'sd116264;

  wire advance = !out_valid || out_take;
  wire clear = flush || start;

  assign in_ready = advance;

  wire                 step1_valid;
  wire                 step1_first;
  wire                 step1_last;
  wire [NODE_BITS-1:0] step1_even;
  wire [NODE_BITS-1:0] step1_odd;
  wire                 step2_valid;
  wire                 step2_first;
  wire                 step2_last;
  wire [NODE_BITS-1:0] step2_even;
  wire [NODE_BITS-1:0] step2_odd;
  wire                 step3_valid;
  wire                 step3_first;
  wire                 step3_last;
  wire [NODE_BITS-1:0] step3_even;
  wire [NODE_BITS-1:0] step3_odd;
  wire                 step4_first;
  wire                 step4_last;

  icu_lift97_back #(
      .NODE_BITS(NODE_BITS),
      .CONSTANT(DELTA),
      .FRAC(18),
      .SUBTRACT(1)
  ) u_step1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .advance  (advance),
      .in_valid (in_valid),
      .in_first (in_first),
      .in_last  (in_last),
      .in_even  (in_data[0+:NODE_BITS]),
      .in_odd   (in_data[NODE_BITS+:NODE_BITS]),
      .out_valid(step1_valid),
      .out_first(step1_first),
      .out_last (step1_last),
      .out_even (step1_even),
      .out_odd  (step1_odd)
  );

  icu_lift97_ahead #(
      .NODE_BITS(NODE_BITS),
      .CONSTANT(GAMMA),
      .FRAC(17),
      .SUBTRACT(1)
  ) u_step2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .advance  (advance),
      .in_valid (step1_valid),
      .in_first (step1_first),
      .in_last  (step1_last),
      .in_even  (step1_even),
      .in_odd   (step1_odd),
      .out_valid(step2_valid),
      .out_first(step2_first),
      .out_last (step2_last),
      .out_even (step2_even),
      .out_odd  (step2_odd)
  );

  icu_lift97_back #(
      .NODE_BITS(NODE_BITS),
      .CONSTANT(BETA),
      .FRAC(21),
      .SUBTRACT(1)
  ) u_step3 (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .advance  (advance),
      .in_valid (step2_valid),
      .in_first (step2_first),
      .in_last  (step2_last),
      .in_even  (step2_even),
      .in_odd   (step2_odd),
      .out_valid(step3_valid),
      .out_first(step3_first),
      .out_last (step3_last),
      .out_even (step3_even),
      .out_odd  (step3_odd)
  );

  icu_lift97_ahead #(
      .NODE_BITS(NODE_BITS),
      .CONSTANT(ALPHA),
      .FRAC(16),
      .SUBTRACT(1)
  ) u_step4 (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .advance  (advance),
      .in_valid (step3_valid),
      .in_first (step3_first),
      .in_last  (step3_last),
      .in_even  (step3_even),
      .in_odd   (step3_odd),
      .out_valid(out_valid),
      .out_first(step4_first),
      .out_last (step4_last),
      .out_even (out_data[0+:NODE_BITS]),
      .out_odd  (out_data[NODE_BITS+:NODE_BITS])
  );

  // words still inside the steps
  reg [4:0] inside_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) inside_reg <= 5'd0;
    else inside_reg <= inside_reg + {4'd0, in_valid && advance} - {4'd0, out_valid && out_take};
  end

  assign busy = (inside_reg != 5'd0);

  wire unused_flags = &{1'b0, step4_first, step4_last};

endmodule
