// horizontal 5/3 analysis of one region row at a time; emits one word
// {high, low} per sample pair, low = s[k], high = d[k]
module icu_fwd53_row #(
    parameter IN_LANES  = 1,
    parameter COEF_BITS = 22,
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
    input  wire [IN_LANES*COEF_BITS-1:0] in_data,

    output wire                 out_valid,
    input  wire                 out_take,
    output wire [COEF_BITS-1:0] out_low,
    output wire [COEF_BITS-1:0] out_high
);

  localparam SUM_BITS = COEF_BITS + 1;
  localparam UPDATE_BITS = COEF_BITS + 2;
  localparam [UPDATE_BITS-1:0] ROUND = 2;

  wire                 advance = !out_valid || out_take;

  // input counters
  reg                  active_reg;
  reg  [WORD_BITS-1:0] word_reg;
  reg  [ ROW_BITS-1:0] row_reg;
  reg                  half_valid_reg;
  reg  [COEF_BITS-1:0] half_reg;

  assign in_ready = active_reg && advance;
  wire                 in_fire = in_valid && in_ready;

  wire                 pair_valid;
  wire [COEF_BITS-1:0] pair_even;
  wire [COEF_BITS-1:0] pair_odd;

  generate
    if (IN_LANES == 2) begin : g_pair_in
      assign pair_valid = in_fire;
      assign pair_even  = in_data[0+:COEF_BITS];
      assign pair_odd   = in_data[COEF_BITS+:COEF_BITS];
      wire unused_half = &{1'b0, half_reg, half_valid_reg};
    end else begin : g_single_in
      assign pair_valid = in_fire && half_valid_reg;
      assign pair_even  = half_reg;
      assign pair_odd   = in_data[0+:COEF_BITS];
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
    if (in_fire) half_reg <= in_data[0+:COEF_BITS];
  end

  // pending pair waits for the next even sample
  reg                  pend_valid_reg;
  reg                  pend_first_reg;
  reg                  pend_last_reg;
  reg  [COEF_BITS-1:0] pend_even_reg;
  reg  [COEF_BITS-1:0] pend_odd_reg;

  wire                 fire = advance && pend_valid_reg && (pend_last_reg || pair_valid);
  wire [COEF_BITS-1:0] next_even = pend_last_reg ? pend_even_reg : pair_even;

  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      pend_valid_reg <= 1'b0;
    end else if (pair_valid) begin
      pend_valid_reg <= 1'b1;
    end else if (fire) begin
      pend_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pair_valid) begin
      pend_first_reg <= (word_reg == {WORD_BITS{1'b0}});
      pend_last_reg  <= last_word;
      pend_even_reg  <= pair_even;
      pend_odd_reg   <= pair_odd;
    end
  end

  // stage 1: neighbour sum
  reg                   s1_valid_reg;
  reg                   s1_first_reg;
  reg [  COEF_BITS-1:0] s1_even_reg;
  reg [  COEF_BITS-1:0] s1_odd_reg;
  reg [   SUM_BITS-1:0] s1_sum_reg;

  // stage 2: predict
  reg                   s2_valid_reg;
  reg                   s2_first_reg;
  reg [  COEF_BITS-1:0] s2_even_reg;
  reg [  COEF_BITS-1:0] s2_high_reg;

  // stage 3: update sum
  reg                   s3_valid_reg;
  reg [  COEF_BITS-1:0] s3_even_reg;
  reg [  COEF_BITS-1:0] s3_high_reg;
  reg [UPDATE_BITS-1:0] s3_update_reg;
  reg [  COEF_BITS-1:0] high_last_reg;

  // stage 4: update
  reg                   s4_valid_reg;
  reg [  COEF_BITS-1:0] s4_low_reg;
  reg [  COEF_BITS-1:0] s4_high_reg;

  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
    end else if (advance) begin
      s1_valid_reg <= fire;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg;
    end
  end

  wire [SUM_BITS-1:0] pair_sum = {pend_even_reg[COEF_BITS-1], pend_even_reg} +
      {next_even[COEF_BITS-1], next_even};
  wire [COEF_BITS-1:0] predict = s1_odd_reg - s1_sum_reg[SUM_BITS-1:1];
  wire [COEF_BITS-1:0] neighbour = s2_first_reg ? s2_high_reg : high_last_reg;
  wire [UPDATE_BITS-1:0] update_sum = {{2{neighbour[COEF_BITS-1]}}, neighbour} +
      {{2{s2_high_reg[COEF_BITS-1]}}, s2_high_reg} + ROUND;
  wire [COEF_BITS-1:0] update = s3_even_reg + s3_update_reg[UPDATE_BITS-1:2];

  always @(posedge clk) begin
    if (advance) begin
      s1_first_reg <= pend_first_reg;
      s1_even_reg <= pend_even_reg;
      s1_odd_reg <= pend_odd_reg;
      s1_sum_reg <= pair_sum;

      s2_first_reg <= s1_first_reg;
      s2_even_reg <= s1_even_reg;
      s2_high_reg <= predict;

      s3_even_reg <= s2_even_reg;
      s3_high_reg <= s2_high_reg;
      s3_update_reg <= update_sum;
      if (s2_valid_reg) high_last_reg <= s2_high_reg;

      s4_low_reg  <= update;
      s4_high_reg <= s3_high_reg;
    end
  end

  // the floors drop these bits
  wire unused_floor = &{1'b0, s1_sum_reg[0], s3_update_reg[1:0]};

  assign out_valid = s4_valid_reg;
  assign out_low   = s4_low_reg;
  assign out_high  = s4_high_reg;

endmodule
