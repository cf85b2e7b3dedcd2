// horizontal 5/3 synthesis of one region row at a time; takes words
// {high, low} in column order and emits sample pairs {odd, even}
module icu_inv53_row #(
    parameter COEF_BITS = 22
) (
    input wire clk,
    input wire rst_n,

    input wire start,
    input wire flush,

    output wire                   in_ready,
    input  wire                   in_valid,
    input  wire                   in_first,
    input  wire                   in_last,
    input  wire [2*COEF_BITS-1:0] in_data,

    output wire                   out_valid,
    input  wire                   out_take,
    output wire [2*COEF_BITS-1:0] out_data,

    output wire busy
);

  localparam SUM_BITS = COEF_BITS + 1;
  localparam UPDATE_BITS = COEF_BITS + 2;
  localparam [UPDATE_BITS-1:0] ROUND = 2;

  wire advance = !out_valid || out_take;
  assign in_ready = advance;

  wire [COEF_BITS-1:0] in_low = in_data[0+:COEF_BITS];
  wire [COEF_BITS-1:0] in_high = in_data[COEF_BITS+:COEF_BITS];

  // stage 1: update sum
  reg u1_valid_reg;
  reg u1_last_reg;
  reg [COEF_BITS-1:0] u1_low_reg;
  reg [COEF_BITS-1:0] u1_high_reg;
  reg [UPDATE_BITS-1:0] u1_update_reg;
  reg [COEF_BITS-1:0] high_last_reg;

  // stage 2: even sample
  reg u2_valid_reg;
  reg u2_last_reg;
  reg [COEF_BITS-1:0] u2_even_reg;
  reg [COEF_BITS-1:0] u2_high_reg;

  wire [COEF_BITS-1:0] neighbour = in_first ? in_high : high_last_reg;
  wire [UPDATE_BITS-1:0] update_sum = {{2{neighbour[COEF_BITS-1]}}, neighbour} +
      {{2{in_high[COEF_BITS-1]}}, in_high} + ROUND;
  wire [COEF_BITS-1:0] even = u1_low_reg - u1_update_reg[UPDATE_BITS-1:2];

  // pending even sample waits for the next one
  reg pend_valid_reg;
  reg pend_last_reg;
  reg [COEF_BITS-1:0] pend_even_reg;
  reg [COEF_BITS-1:0] pend_high_reg;

  wire fire = advance && pend_valid_reg && (pend_last_reg || u2_valid_reg);
  wire [COEF_BITS-1:0] next_even = pend_last_reg ? pend_even_reg : u2_even_reg;
  // a new even sample enters the pending slot only when the slot is freed
  wire u2_take = advance && u2_valid_reg && (!pend_valid_reg || fire);

  // stage 3: neighbour sum
  reg p3_valid_reg;
  reg [COEF_BITS-1:0] p3_even_reg;
  reg [COEF_BITS-1:0] p3_high_reg;
  reg [SUM_BITS-1:0] p3_sum_reg;

  // stage 4: odd sample
  reg p4_valid_reg;
  reg [COEF_BITS-1:0] p4_even_reg;
  reg [COEF_BITS-1:0] p4_odd_reg;

  wire [SUM_BITS-1:0] pair_sum = {pend_even_reg[COEF_BITS-1], pend_even_reg} +
      {next_even[COEF_BITS-1], next_even};
  wire [COEF_BITS-1:0] odd = p3_high_reg + p3_sum_reg[SUM_BITS-1:1];

  wire u_advance = advance && (!u2_valid_reg || u2_take);

  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      u1_valid_reg   <= 1'b0;
      u2_valid_reg   <= 1'b0;
      pend_valid_reg <= 1'b0;
      p3_valid_reg   <= 1'b0;
      p4_valid_reg   <= 1'b0;
    end else if (advance) begin
      if (u_advance) begin
        u1_valid_reg <= in_valid;
        u2_valid_reg <= u1_valid_reg;
      end
      if (u2_take) pend_valid_reg <= 1'b1;
      else if (fire) pend_valid_reg <= 1'b0;
      p3_valid_reg <= fire;
      p4_valid_reg <= p3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (u_advance) begin
      u1_last_reg <= in_last;
      u1_low_reg <= in_low;
      u1_high_reg <= in_high;
      u1_update_reg <= update_sum;
      if (in_valid) high_last_reg <= in_high;
      u2_last_reg <= u1_last_reg;
      u2_even_reg <= even;
      u2_high_reg <= u1_high_reg;
    end
    if (u2_take) begin
      pend_last_reg <= u2_last_reg;
      pend_even_reg <= u2_even_reg;
      pend_high_reg <= u2_high_reg;
    end
    if (advance) begin
      p3_even_reg <= pend_even_reg;
      p3_high_reg <= pend_high_reg;
      p3_sum_reg  <= pair_sum;
      p4_even_reg <= p3_even_reg;
      p4_odd_reg  <= odd;
    end
  end

  // the floors drop these bits
  wire unused_floor = &{1'b0, u1_update_reg[1:0], p3_sum_reg[0]};

  assign out_valid = p4_valid_reg;
  assign out_data = {p4_odd_reg, p4_even_reg};

  assign busy = u1_valid_reg || u2_valid_reg || pend_valid_reg || p3_valid_reg || p4_valid_reg;

endmodule
