module icu_lift97_mul #(
    parameter NODE_BITS = 29,
    parameter signed [17:0] CONSTANT = 18'sd0,
    parameter signed [17:0] ALTERNATE = CONSTANT,
    parameter FRAC = 16
) (
    input wire clk,
    input wire advance,

    input  wire                 select,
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

  // position and sign of the nonzero digit in a slot, -1 and 0 past the last
  function integer slot_position;
    input integer value;
    input integer slot;
    integer index;
    begin
      slot_position = -1;
      for (index = 0; index < DIGITS; index = index + 1) begin
        if (csd_digit(value, index) != 0 && digits_below(value, index) == slot)
          slot_position = index;
      end
    end
  endfunction

  function integer slot_sign;
    input integer value;
    input integer slot;
    integer position;
    begin
      position  = slot_position(value, slot);
      slot_sign = (position < 0) ? 0 : csd_digit(value, position);
    end
  endfunction

  // The terms take the value with its sign bit inverted (v + 2^(n-1)), so
  // none needs sign extension, and one constant makes up the difference
  // together with the +1 of each negated term and the rounding half.
  function [63:0] correction;
    input integer value;
    input integer node_bits;
    input integer frac;
    integer position;
    integer digit;
    reg [63:0] total;
    begin
      total = 64'd1 << (frac - 1);
      for (position = 0; position < DIGITS; position = position + 1) begin
        digit = csd_digit(value, position);
        if (digit != 0) total = total - (64'd1 << (node_bits - 1 + position));
        if (digit < 0) total = total + (64'd1 << position);
      end
      correction = total;
    end
  endfunction

  localparam integer VALUE = {{14{CONSTANT[17]}}, CONSTANT};
  localparam integer VALUE_ALTERNATE = {{14{ALTERNATE[17]}}, ALTERNATE};
  localparam integer TERM_COUNT = digits_below(VALUE, DIGITS);
  localparam integer TERM_COUNT_ALTERNATE = digits_below(VALUE_ALTERNATE, DIGITS);
  localparam [63:0] CORRECTION = correction(VALUE, NODE_BITS, FRAC);
  localparam [63:0] CORRECTION_ALTERNATE = correction(VALUE_ALTERNATE, NODE_BITS, FRAC);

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

  // shifted terms, packed into the first slots, then the constant
  wire [NODE_BITS-1:0] offset_value = {~in_value[NODE_BITS-1], in_value[NODE_BITS-2:0]};
  wire [SUM_BITS-1:0] term[0:TERMS-1];

  genvar slot;
  generate
    for (slot = 0; slot < TERMS; slot = slot + 1) begin : g_slot
      localparam integer POSITION = slot_position(VALUE, slot);
      localparam integer SIGN = slot_sign(VALUE, slot);
      localparam integer POSITION_ALTERNATE = slot_position(VALUE_ALTERNATE, slot);
      localparam integer SIGN_ALTERNATE = slot_sign(VALUE_ALTERNATE, slot);
      wire [SUM_BITS-1:0] main;
      wire [SUM_BITS-1:0] other;

      if (SIGN > 0) begin : g_add
        assign main = {{FRAC{1'b0}}, offset_value} << POSITION;
      end else if (SIGN < 0) begin : g_subtract
        assign main = {{FRAC{1'b0}}, ~offset_value} << POSITION;
      end else if (slot == TERM_COUNT) begin : g_round
        assign main = CORRECTION[SUM_BITS-1:0];
      end else begin : g_zero
        assign main = {SUM_BITS{1'b0}};
      end

      if (SIGN_ALTERNATE > 0) begin : g_add_alternate
        assign other = {{FRAC{1'b0}}, offset_value} << POSITION_ALTERNATE;
      end else if (SIGN_ALTERNATE < 0) begin : g_subtract_alternate
        assign other = {{FRAC{1'b0}}, ~offset_value} << POSITION_ALTERNATE;
      end else if (slot == TERM_COUNT_ALTERNATE) begin : g_round_alternate
        assign other = CORRECTION_ALTERNATE[SUM_BITS-1:0];
      end else begin : g_zero_alternate
        assign other = {SUM_BITS{1'b0}};
      end

      if (ALTERNATE == CONSTANT) begin : g_fixed
        assign term[slot] = main;
        wire unused_other = &{1'b0, other};
      end else begin : g_chosen
        assign term[slot] = select ? other : main;
      end
    end
  endgenerate

  generate
    if (ALTERNATE == CONSTANT) begin : g_no_select
      wire unused_select = &{1'b0, select};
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

  // the fraction bits are resolved to their carry here, so that stage 2
  // adds only the kept bits
  wire [FRAC:0] fraction_total = {1'b0, s5[FRAC-1:0]} + {1'b0, c5[FRAC-1:0]};
  reg [NODE_BITS-1:0] sum_reg;
  reg [NODE_BITS-1:0] carry_reg;
  reg fraction_carry_reg;

  always @(posedge clk) begin
    if (advance) begin
      sum_reg <= s5[FRAC+:NODE_BITS];
      carry_reg <= c5[FRAC+:NODE_BITS];
      fraction_carry_reg <= fraction_total[FRAC];
    end
  end

  // stage 2: carry-propagate add, the fraction carry entering as the carry in
  wire [  NODE_BITS:0] total = {sum_reg, 1'b1} + {carry_reg, fraction_carry_reg};
  reg  [NODE_BITS-1:0] out_reg;

  always @(posedge clk) begin
    if (advance) out_reg <= total[NODE_BITS:1];
  end

  assign out_value = out_reg;

  wire unused_fraction = &{1'b0, fraction_total[FRAC-1:0], total[0]};

endmodule
