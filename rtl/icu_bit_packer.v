module icu_bit_packer #(
    parameter LENGTH_BITS = 16,
    parameter WORD_COUNT_BITS = 11
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       clear,
    input  wire                       in_valid,
    input  wire                       in_pair,
    input  wire [                1:0] in_bits,
    input  wire                       part_end,
    output wire                       word_valid,
    output wire [               63:0] word_data,
    output wire                       length_valid,
    output wire [    LENGTH_BITS-1:0] length_bits,
    output wire [WORD_COUNT_BITS-1:0] part_words
);

  localparam WORD_BITS = 64;

  // bits enter at the low end, so the first bit of a word ends up in bit 63
  reg [WORD_BITS-1:0] fill_reg;
  reg [6:0] count_reg;
  reg [LENGTH_BITS-1:0] length_reg;
  reg [WORD_COUNT_BITS-1:0] part_words_reg;

  wire [6:0] add_count = in_pair ? 7'd2 : 7'd1;
  wire [6:0] sum_count = count_reg + add_count;
  wire [WORD_BITS-1:0] shift_one = {fill_reg[WORD_BITS-2:0], in_bits[1]};
  wire [WORD_BITS-1:0] shift_two = {fill_reg[WORD_BITS-3:0], in_bits[1], in_bits[0]};

  wire input_full = in_valid && (sum_count >= 7'd64);
  wire [WORD_BITS-1:0] input_word = (in_pair && (count_reg == 7'd63)) ? shift_one : (in_pair ? shift_two : shift_one);
  wire flush_word = part_end && (count_reg != 7'd0);
  wire [WORD_BITS-1:0] flush_data = fill_reg << (7'd64 - count_reg);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      fill_reg <= {WORD_BITS{1'b0}};
      count_reg <= 7'd0;
      length_reg <= {LENGTH_BITS{1'b0}};
      part_words_reg <= {WORD_COUNT_BITS{1'b0}};
    end else if (part_end) begin
      fill_reg <= {WORD_BITS{1'b0}};
      count_reg <= 7'd0;
      length_reg <= {LENGTH_BITS{1'b0}};
      part_words_reg <= {WORD_COUNT_BITS{1'b0}};
    end else if (in_valid) begin
      fill_reg   <= in_pair ? shift_two : shift_one;
      count_reg  <= input_full ? (sum_count - 7'd64) : sum_count;
      length_reg <= length_reg + {{(LENGTH_BITS - 7) {1'b0}}, add_count};
      if (input_full) part_words_reg <= part_words_reg + 1'b1;
    end
  end

  assign word_valid = input_full || flush_word;
  assign word_data = flush_word ? flush_data : input_word;
  assign length_valid = part_end;
  assign length_bits = length_reg;
  assign part_words = part_words_reg;

endmodule
