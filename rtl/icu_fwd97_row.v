// horizontal 9/7 analysis of one region row at a time; emits one word
// {high, low} per node pair
module icu_fwd97_row #(
    parameter IN_LANES  = 1,
    parameter NODE_BITS = 29,
    parameter WORD_BITS = 11,
    parameter ROW_BITS  = 6
) (
    input wire clk,
    input wire rst_n,

    input wire                 start,
    input wire                 flush,
    input wire [WORD_BITS-1:0] cfg_words,
    input wire [ ROW_BITS-1:0] cfg_rows,

    input  wire                          in_valid,
    output wire                          in_ready,
    input  wire [IN_LANES*NODE_BITS-1:0] in_data,

    output wire                 out_valid,
    input  wire                 out_take,
    output wire [NODE_BITS-1:0] out_low,
    output wire [NODE_BITS-1:0] out_high
);

  localparam signed [17:0] ALPHA = -18'sd103948;
  localparam signed [17:0] BETA = -18'sd111111;
  localparam signed [17:0] GAMMA = 18'sd115723;
  localparam signed [17:0] DELTA = 18'sd116264;

  wire                 advance = !out_valid || out_take;
  wire                 clear = flush || start;

  // input counters
  reg                  active_reg;
  reg  [WORD_BITS-1:0] word_reg;
  reg  [ ROW_BITS-1:0] row_reg;
  reg                  half_valid_reg;
  reg  [NODE_BITS-1:0] half_reg;

  assign in_ready = active_reg && advance;
  wire                 in_fire = in_valid && in_ready;

  wire                 pair_valid;
  wire [NODE_BITS-1:0] pair_even;
  wire [NODE_BITS-1:0] pair_odd;

  generate
    if (IN_LANES == 2) begin : g_pair_in
      assign pair_valid = in_fire;
      assign pair_even  = in_data[0+:NODE_BITS];
      assign pair_odd   = in_data[NODE_BITS+:NODE_BITS];
      wire unused_half = &{1'b0, half_reg, half_valid_reg};
    end else begin : g_single_in
      assign pair_valid = in_fire && half_valid_reg;
      assign pair_even  = half_reg;
      assign pair_odd   = in_data[0+:NODE_BITS];
    end
  endgenerate

  wire last_word = (word_reg == cfg_words - 1'b1);
  wire last_row = (row_reg == cfg_rows - 1'b1);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      active_reg <= 1'b0;
      word_reg <= {WORD_BITS{1'b0}};
      row_reg <= {ROW_BITS{1'b0}};
      half_valid_reg <= 1'b0;
    end else if (start) begin
      active_reg <= 1'b1;
      word_reg <= {WORD_BITS{1'b0}};
      row_reg <= {ROW_BITS{1'b0}};
      half_valid_reg <= 1'b0;
    end else begin
      if (in_fire && IN_LANES == 1) half_valid_reg <= !half_valid_reg;
      if (pair_valid) begin
        if (last_word) begin
          word_reg <= {WORD_BITS{1'b0}};
          row_reg  <= row_reg + 1'b1;
          if (last_row) active_reg <= 1'b0;
        end else begin
          word_reg <= word_reg + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (in_fire) half_reg <= in_data[0+:NODE_BITS];
  end

  // lifting steps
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

  icu_lift97_ahead #(
      .NODE_BITS(NODE_BITS),
      .CONSTANT(ALPHA),
      .FRAC(16)
  ) u_step1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .advance  (advance),
      .in_valid (pair_valid),
      .in_first (word_reg == {WORD_BITS{1'b0}}),
      .in_last  (last_word),
      .in_even  (pair_even),
      .in_odd   (pair_odd),
      .out_valid(step1_valid),
      .out_first(step1_first),
      .out_last (step1_last),
      .out_even (step1_even),
      .out_odd  (step1_odd)
  );

  icu_lift97_back #(
      .NODE_BITS(NODE_BITS),
      .CONSTANT(BETA),
      .FRAC(21)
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

  icu_lift97_ahead #(
      .NODE_BITS(NODE_BITS),
      .CONSTANT(GAMMA),
      .FRAC(17)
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

  icu_lift97_back #(
      .NODE_BITS(NODE_BITS),
      .CONSTANT(DELTA),
      .FRAC(18)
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
      .out_even (out_low),
      .out_odd  (out_high)
  );

  wire unused_flags = &{1'b0, step4_first, step4_last};

endmodule
