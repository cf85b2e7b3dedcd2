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

  // Stage 1 sums the fraction bits of every term down to their carry, and
  // stage 2 adds the kept bits of every term to that carry. The terms are
  // formed again in stage 2 from the registered value, which is narrower than
  // a carry-save pair.
  wire [NODE_BITS-1:0] offset_value = {~in_value[NODE_BITS-1], in_value[NODE_BITS-2:0]};
  reg [NODE_BITS-1:0] offset_reg;
  reg select_reg;
  wire [SUM_BITS-1:0] term[0:TERMS-1];
  wire [SUM_BITS-1:0] kept_term[0:TERMS-1];

  genvar slot;
  generate
    for (slot = 0; slot < TERMS; slot = slot + 1) begin : g_slot
      localparam integer POSITION = slot_position(VALUE, slot);
      localparam integer SIGN = slot_sign(VALUE, slot);
      localparam integer POSITION_ALTERNATE = slot_position(VALUE_ALTERNATE, slot);
      localparam integer SIGN_ALTERNATE = slot_sign(VALUE_ALTERNATE, slot);
      wire [NODE_BITS-1:0] stage_value[0:1];
      wire [SUM_BITS-1:0] main[0:1];
      wire [SUM_BITS-1:0] other[0:1];
      wire stage_select[0:1];
      genvar part;

      assign stage_value[0]  = offset_value;
      assign stage_value[1]  = offset_reg;
      assign stage_select[0] = select;
      assign stage_select[1] = select_reg;

      // a constant slot takes no value
      wire unused_value = &{1'b0, stage_value[0], stage_value[1]};

      for (part = 0; part < 2; part = part + 1) begin : g_part
        if (SIGN > 0) begin : g_add
          assign main[part] = {{FRAC{1'b0}}, stage_value[part]} << POSITION;
        end else if (SIGN < 0) begin : g_subtract
          assign main[part] = {{FRAC{1'b0}}, ~stage_value[part]} << POSITION;
        end else if (slot == TERM_COUNT) begin : g_round
          assign main[part] = CORRECTION[SUM_BITS-1:0];
        end else begin : g_zero
          assign main[part] = {SUM_BITS{1'b0}};
        end

        if (SIGN_ALTERNATE > 0) begin : g_add_alternate
          assign other[part] = {{FRAC{1'b0}}, stage_value[part]} << POSITION_ALTERNATE;
        end else if (SIGN_ALTERNATE < 0) begin : g_subtract_alternate
          assign other[part] = {{FRAC{1'b0}}, ~stage_value[part]} << POSITION_ALTERNATE;
        end else if (slot == TERM_COUNT_ALTERNATE) begin : g_round_alternate
          assign other[part] = CORRECTION_ALTERNATE[SUM_BITS-1:0];
        end else begin : g_zero_alternate
          assign other[part] = {SUM_BITS{1'b0}};
        end
      end

      if (ALTERNATE == CONSTANT) begin : g_fixed
        assign term[slot] = main[0];
        assign kept_term[slot] = main[1];
        wire unused_other = &{1'b0, other[0], other[1], stage_select[0], stage_select[1]};
      end else begin : g_chosen
        assign term[slot] = stage_select[0] ? other[0] : main[0];
        assign kept_term[slot] = stage_select[1] ? other[1] : main[1];
      end
    end
  endgenerate

  // stage 1: fraction carry
  localparam CARRY_BITS = 4;
  wire [FRAC+CARRY_BITS-1:0] fraction_total =
      {{CARRY_BITS{1'b0}}, term[0][FRAC-1:0]} + {{CARRY_BITS{1'b0}}, term[1][FRAC-1:0]} +
      {{CARRY_BITS{1'b0}}, term[2][FRAC-1:0]} + {{CARRY_BITS{1'b0}}, term[3][FRAC-1:0]} +
      {{CARRY_BITS{1'b0}}, term[4][FRAC-1:0]} + {{CARRY_BITS{1'b0}}, term[5][FRAC-1:0]} +
      {{CARRY_BITS{1'b0}}, term[6][FRAC-1:0]} + {{CARRY_BITS{1'b0}}, term[7][FRAC-1:0]} +
      {{CARRY_BITS{1'b0}}, term[8][FRAC-1:0]} + {{CARRY_BITS{1'b0}}, term[9][FRAC-1:0]} +
      {{CARRY_BITS{1'b0}}, term[10][FRAC-1:0]} + {{CARRY_BITS{1'b0}}, term[11][FRAC-1:0]};
  reg [CARRY_BITS-1:0] carry_reg;

  always @(posedge clk) begin
    if (advance) begin
      offset_reg <= offset_value;
      select_reg <= select;
      carry_reg  <= fraction_total[FRAC+:CARRY_BITS];
    end
  end

  // stage 2: kept bits
  wire [NODE_BITS-1:0] kept_total =
      kept_term[0][FRAC+:NODE_BITS] + kept_term[1][FRAC+:NODE_BITS] + kept_term[2][FRAC+:NODE_BITS] +
      kept_term[3][FRAC+:NODE_BITS] + kept_term[4][FRAC+:NODE_BITS] + kept_term[5][FRAC+:NODE_BITS] +
      kept_term[6][FRAC+:NODE_BITS] + kept_term[7][FRAC+:NODE_BITS] + kept_term[8][FRAC+:NODE_BITS] +
      kept_term[9][FRAC+:NODE_BITS] + kept_term[10][FRAC+:NODE_BITS] + kept_term[11][FRAC+:NODE_BITS] +
      {{(NODE_BITS - CARRY_BITS) {1'b0}}, carry_reg};
  reg [NODE_BITS-1:0] out_reg;

  always @(posedge clk) begin
    if (advance) out_reg <= kept_total;
  end

  assign out_value = out_reg;

  wire unused_terms = &{1'b0, fraction_total[FRAC-1:0]};

endmodule
