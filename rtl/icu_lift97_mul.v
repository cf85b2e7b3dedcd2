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

  // (c * v + 2^(f-1)) >>> f over two stages
  // the sum is kept modulo 2^SUM_BITS, which is exact for every bit kept
  localparam SUM_BITS = FRAC + NODE_BITS;
  localparam DIGITS = 20;
  localparam TERMS = 12;

  // canonical signed digit of the constant at one position: 1, -1 or 0
  function integer csd_digit;
    input integer value;
    input integer position;
    integer rest;
    integer index;
    begin
      rest = value;
      csd_digit = 0;
      for (index = 0; index <= position; index = index + 1) begin
        if (rest % 2 != 0) csd_digit = ((rest % 4 + 4) % 4 == 1) ? 1 : -1;
        else csd_digit = 0;
        rest = (rest - csd_digit) / 2;
      end
    end
  endfunction

  // nonzero digits below a position
  function integer digits_below;
    input integer value;
    input integer position;
    integer index;
    begin
      digits_below = 0;
      for (index = 0; index < position; index = index + 1) begin
        if (csd_digit(value, index) != 0) digits_below = digits_below + 1;
      end
    end
  endfunction

  function integer negative_digits;
    input integer value;
    integer index;
    begin
      negative_digits = 0;
      for (index = 0; index < DIGITS; index = index + 1) begin
        if (csd_digit(value, index) < 0) negative_digits = negative_digits + 1;
      end
    end
  endfunction

  localparam integer VALUE = {{14{CONSTANT[17]}}, CONSTANT};
  localparam integer TERM_COUNT = digits_below(VALUE, DIGITS);
  localparam integer NEGATIVE = negative_digits(VALUE);

  // a negative digit adds ~(v << p), and its +1 joins the rounding term
  localparam [SUM_BITS-1:0] ROUND_TERM = ({{(SUM_BITS - 1) {1'b0}}, 1'b1} << (FRAC - 1)) +
      {{(SUM_BITS - 5) {1'b0}}, NEGATIVE[4:0]};

  function [SUM_BITS-1:0] csa_sum;
    input [SUM_BITS-1:0] a;
    input [SUM_BITS-1:0] b;
    input [SUM_BITS-1:0] c;
    begin
      csa_sum = a ^ b ^ c;
    end
  endfunction

  function [SUM_BITS-1:0] csa_carry;
    input [SUM_BITS-1:0] a;
    input [SUM_BITS-1:0] b;
    input [SUM_BITS-1:0] c;
    begin
      csa_carry = ((a & b) | (a & c) | (b & c)) << 1;
    end
  endfunction

  // shifted terms, packed into the first slots
  wire [SUM_BITS-1:0] value_wide = {{FRAC{in_value[NODE_BITS-1]}}, in_value};
  wire [SUM_BITS-1:0] term[0:TERMS-1];

  genvar position;
  genvar slot;
  generate
    for (position = 0; position < DIGITS; position = position + 1) begin : g_digit
      localparam integer DIGIT = csd_digit(VALUE, position);
      localparam integer SLOT = digits_below(VALUE, position);
      if (DIGIT > 0) begin : g_add
        assign term[SLOT] = value_wide << position;
      end else if (DIGIT < 0) begin : g_subtract
        assign term[SLOT] = ~(value_wide << position);
      end
    end
    for (slot = TERM_COUNT; slot < TERMS; slot = slot + 1) begin : g_spare
      if (slot == TERM_COUNT) begin : g_round
        assign term[slot] = ROUND_TERM;
      end else begin : g_zero
        assign term[slot] = {SUM_BITS{1'b0}};
      end
    end
  endgenerate

  // stage 1: carry-save tree, twelve terms to two
  wire [SUM_BITS-1:0] s1a = csa_sum(term[0], term[1], term[2]);
  wire [SUM_BITS-1:0] c1a = csa_carry(term[0], term[1], term[2]);
  wire [SUM_BITS-1:0] s1b = csa_sum(term[3], term[4], term[5]);
  wire [SUM_BITS-1:0] c1b = csa_carry(term[3], term[4], term[5]);
  wire [SUM_BITS-1:0] s1c = csa_sum(term[6], term[7], term[8]);
  wire [SUM_BITS-1:0] c1c = csa_carry(term[6], term[7], term[8]);
  wire [SUM_BITS-1:0] s1d = csa_sum(term[9], term[10], term[11]);
  wire [SUM_BITS-1:0] c1d = csa_carry(term[9], term[10], term[11]);

  wire [SUM_BITS-1:0] s2a = csa_sum(s1a, c1a, s1b);
  wire [SUM_BITS-1:0] c2a = csa_carry(s1a, c1a, s1b);
  wire [SUM_BITS-1:0] s2b = csa_sum(c1b, s1c, c1c);
  wire [SUM_BITS-1:0] c2b = csa_carry(c1b, s1c, c1c);

  wire [SUM_BITS-1:0] s3a = csa_sum(s2a, c2a, s2b);
  wire [SUM_BITS-1:0] c3a = csa_carry(s2a, c2a, s2b);
  wire [SUM_BITS-1:0] s3b = csa_sum(c2b, s1d, c1d);
  wire [SUM_BITS-1:0] c3b = csa_carry(c2b, s1d, c1d);

  wire [SUM_BITS-1:0] s4 = csa_sum(s3a, c3a, s3b);
  wire [SUM_BITS-1:0] c4 = csa_carry(s3a, c3a, s3b);

  wire [SUM_BITS-1:0] s5 = csa_sum(s4, c4, c3b);
  wire [SUM_BITS-1:0] c5 = csa_carry(s4, c4, c3b);

  reg  [SUM_BITS-1:0] sum_reg;
  reg  [SUM_BITS-1:0] carry_reg;

  always @(posedge clk) begin
    if (advance) begin
      sum_reg   <= s5;
      carry_reg <= c5;
    end
  end

  // stage 2: carry-propagate add, shift
  wire [ SUM_BITS-1:0] total = sum_reg + carry_reg;
  reg  [NODE_BITS-1:0] out_reg;

  always @(posedge clk) begin
    if (advance) out_reg <= total[FRAC+:NODE_BITS];
  end

  assign out_value = out_reg;

  wire unused_total = &{1'b0, total[FRAC-1:0]};

endmodule
