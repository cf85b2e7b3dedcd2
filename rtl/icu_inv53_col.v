// vertical 5/3 synthesis over the rows of one region, line based; each
// input word carries one low-band row word (s) and one high-band row word (d)
module icu_inv53_col #(
    parameter LEVEL = 1,
    parameter MAX_COLUMNS = 2048,
    parameter COEF_BITS = 22,
    parameter WORD_BITS = 11,
    parameter ROW_BITS = 6,
    parameter ADDR_BITS = $clog2(MAX_COLUMNS >> LEVEL),
    parameter PAIR_BITS = 2 * COEF_BITS
) (
    input wire clk,
    input wire rst_n,

    input wire                 start,
    input wire                 flush,
    input wire [WORD_BITS-1:0] cfg_words,
    input wire [ ROW_BITS-1:0] cfg_rows,

    input  wire                   in_valid,
    output wire                   in_take,
    input  wire [2*COEF_BITS-1:0] in_low_row,
    input  wire [2*COEF_BITS-1:0] in_high_row,

    input  wire                   hold,
    output wire                   out_valid,
    output wire                   out_first,
    output wire                   out_last,
    output wire [2*COEF_BITS-1:0] out_data,

    output wire busy,

    output wire                   buffer_re,
    output wire [  ADDR_BITS-1:0] buffer_raddr,
    input  wire [2*PAIR_BITS-1:0] buffer_rdata,
    output wire [            1:0] buffer_we,
    output wire [  ADDR_BITS-1:0] buffer_waddr,
    output wire [2*PAIR_BITS-1:0] buffer_wdata
);

  localparam SUM_BITS = COEF_BITS + 1;
  localparam UPDATE_BITS = COEF_BITS + 2;
  localparam [UPDATE_BITS-1:0] ROUND = 2;

  wire advance = !hold;

  // pass sequencer: pass 0 and the odd passes but the last take one band
  // row each; every pass emits one region row
  reg active_reg;
  reg [ROW_BITS-1:0] pass_reg;
  reg [WORD_BITS-1:0] word_reg;

  reg v1_valid_reg;
  reg v2_valid_reg;
  reg v3_valid_reg;
  reg v4_valid_reg;
  reg v5_valid_reg;
  wire pipe_busy = v1_valid_reg || v2_valid_reg || v3_valid_reg || v4_valid_reg || v5_valid_reg;

  wire pass_zero = (pass_reg == {ROW_BITS{1'b0}});
  wire pass_last = (pass_reg == cfg_rows - 1'b1);
  wire pass_odd = pass_reg[0];
  wire pass_consume = pass_zero || (pass_odd && !pass_last);
  wire last_word = (word_reg == cfg_words - 1'b1);
  // a word is read again by the next pass cfg_words issues later, so the
  // beat that writes it back must have left before then
  reg [WORD_BITS-1:0] inflight_reg;
  wire retire = advance && v5_valid_reg;
  wire reuse_wait = (inflight_reg >= cfg_words);
  wire issue = advance && active_reg && !reuse_wait && (!pass_consume || in_valid);

  always @(posedge clk) begin
    if (!rst_n || flush || start) inflight_reg <= {WORD_BITS{1'b0}};
    else
      inflight_reg <= inflight_reg + {{(WORD_BITS - 1) {1'b0}}, issue} - {{(WORD_BITS - 1) {1'b0}}, retire};
  end

  assign in_take = issue && pass_consume;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      active_reg <= 1'b0;
      pass_reg   <= {ROW_BITS{1'b0}};
      word_reg   <= {WORD_BITS{1'b0}};
    end else if (start) begin
      active_reg <= 1'b1;
      pass_reg   <= {ROW_BITS{1'b0}};
      word_reg   <= {WORD_BITS{1'b0}};
    end else if (issue) begin
      if (last_word) begin
        word_reg <= {WORD_BITS{1'b0}};
        pass_reg <= pass_reg + 1'b1;
        if (pass_last) active_reg <= 1'b0;
      end else begin
        word_reg <= word_reg + 1'b1;
      end
    end
  end

  // line buffers: next even output row, last high-band row
  wire [PAIR_BITS-1:0] even_rdata;
  wire [PAIR_BITS-1:0] high_rdata;
  wire                 write_back;
  reg  [ADDR_BITS-1:0] v5_addr_reg;
  reg  [PAIR_BITS-1:0] v5_even_reg;
  reg  [PAIR_BITS-1:0] v5_high_reg;

  assign buffer_re = issue;
  assign buffer_raddr = word_reg[ADDR_BITS-1:0];
  assign {high_rdata, even_rdata} = buffer_rdata;
  assign buffer_we = {2{write_back}};
  assign buffer_waddr = v5_addr_reg;
  assign buffer_wdata = {v5_high_reg, v5_even_reg};

  // beat fields carried down the pipeline
  localparam KIND_ZERO = 0;
  localparam KIND_CONSUME = 1;
  localparam KIND_ODD = 2;
  localparam KIND_LAST_PASS = 3;
  localparam KIND_FIRST_WORD = 4;
  localparam KIND_LAST_WORD = 5;
  localparam KIND_BITS = 6;

  wire [KIND_BITS-1:0] issue_kind;
  assign issue_kind[KIND_ZERO] = pass_zero;
  assign issue_kind[KIND_CONSUME] = pass_consume;
  assign issue_kind[KIND_ODD] = pass_odd;
  assign issue_kind[KIND_LAST_PASS] = pass_last;
  assign issue_kind[KIND_FIRST_WORD] = (word_reg == {WORD_BITS{1'b0}});
  assign issue_kind[KIND_LAST_WORD] = last_word;

  reg [KIND_BITS-1:0] v1_kind_reg;
  reg [KIND_BITS-1:0] v2_kind_reg;
  reg [KIND_BITS-1:0] v3_kind_reg;
  reg [KIND_BITS-1:0] v4_kind_reg;
  reg [KIND_BITS-1:0] v5_kind_reg;
  reg [ADDR_BITS-1:0] v1_word_reg;
  reg [ADDR_BITS-1:0] v2_word_reg;
  reg [ADDR_BITS-1:0] v3_word_reg;
  reg [ADDR_BITS-1:0] v4_word_reg;
  reg [PAIR_BITS-1:0] v1_low_reg;
  reg [PAIR_BITS-1:0] v1_high_reg;
  reg [PAIR_BITS-1:0] v5_out_reg;

  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      v1_valid_reg <= 1'b0;
      v2_valid_reg <= 1'b0;
      v3_valid_reg <= 1'b0;
      v4_valid_reg <= 1'b0;
      v5_valid_reg <= 1'b0;
    end else if (advance) begin
      v1_valid_reg <= issue;
      v2_valid_reg <= v1_valid_reg;
      v3_valid_reg <= v2_valid_reg;
      v4_valid_reg <= v3_valid_reg;
      v5_valid_reg <= v4_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      v1_kind_reg <= issue_kind;
      v1_word_reg <= word_reg[ADDR_BITS-1:0];
      v1_low_reg  <= in_low_row;
      v1_high_reg <= in_high_row;
      v2_kind_reg <= v1_kind_reg;
      v2_word_reg <= v1_word_reg;
      v3_kind_reg <= v2_kind_reg;
      v3_word_reg <= v2_word_reg;
      v4_kind_reg <= v3_kind_reg;
      v4_word_reg <= v3_word_reg;
      v5_kind_reg <= v4_kind_reg;
      v5_addr_reg <= v4_word_reg;
    end
  end

  // lifting per column of the word (0 = low column, 1 = high column)
  genvar column;
  generate
    for (column = 0; column < 2; column = column + 1) begin : g_column
      wire [COEF_BITS-1:0] low_in = v1_low_reg[column*COEF_BITS+:COEF_BITS];
      wire [COEF_BITS-1:0] high_in = v1_high_reg[column*COEF_BITS+:COEF_BITS];
      wire [COEF_BITS-1:0] even_above = even_rdata[column*COEF_BITS+:COEF_BITS];
      wire [COEF_BITS-1:0] high_above = high_rdata[column*COEF_BITS+:COEF_BITS];
      wire [COEF_BITS-1:0] neighbour = v1_kind_reg[KIND_ZERO] ? high_in : high_above;

      // stage 2: update sum
      reg [COEF_BITS-1:0] v2_low_reg;
      reg [COEF_BITS-1:0] v2_high_reg;
      reg [COEF_BITS-1:0] v2_even_reg;
      reg [COEF_BITS-1:0] v2_above_reg;
      reg [UPDATE_BITS-1:0] v2_update_reg;

      // stage 3: even row below
      reg [COEF_BITS-1:0] v3_high_reg;
      reg [COEF_BITS-1:0] v3_even_reg;
      reg [COEF_BITS-1:0] v3_above_reg;
      reg [COEF_BITS-1:0] v3_below_reg;

      // stage 4: neighbour sum
      reg [COEF_BITS-1:0] v4_high_reg;
      reg [COEF_BITS-1:0] v4_even_reg;
      reg [COEF_BITS-1:0] v4_above_reg;
      reg [COEF_BITS-1:0] v4_below_reg;
      reg [SUM_BITS-1:0] v4_sum_reg;

      wire [UPDATE_BITS-1:0] update_sum = {{2{neighbour[COEF_BITS-1]}}, neighbour} +
          {{2{high_in[COEF_BITS-1]}}, high_in} + ROUND;
      wire [COEF_BITS-1:0] below = v2_low_reg - v2_update_reg[UPDATE_BITS-1:2];
      wire [COEF_BITS-1:0] below_value = v2_kind_reg[KIND_LAST_PASS] ? v2_even_reg : below;
      wire [SUM_BITS-1:0] sum = {v3_even_reg[COEF_BITS-1], v3_even_reg} +
          {v3_below_reg[COEF_BITS-1], v3_below_reg};
      wire [COEF_BITS-1:0] odd = v4_above_reg + v4_sum_reg[SUM_BITS-1:1];
      wire [COEF_BITS-1:0] emitted = v4_kind_reg[KIND_ZERO] ? v4_below_reg :
          v4_kind_reg[KIND_ODD] ? odd : v4_even_reg;

      always @(posedge clk) begin
        if (advance) begin
          v2_low_reg <= low_in;
          v2_high_reg <= high_in;
          v2_even_reg <= even_above;
          v2_above_reg <= high_above;
          v2_update_reg <= update_sum;

          v3_high_reg <= v2_high_reg;
          v3_even_reg <= v2_even_reg;
          v3_above_reg <= v2_above_reg;
          v3_below_reg <= below_value;

          v4_high_reg <= v3_high_reg;
          v4_even_reg <= v3_even_reg;
          v4_above_reg <= v3_above_reg;
          v4_below_reg <= v3_below_reg;
          v4_sum_reg <= sum;

          v5_out_reg[column*COEF_BITS+:COEF_BITS] <= emitted;
          v5_even_reg[column*COEF_BITS+:COEF_BITS] <= v4_below_reg;
          v5_high_reg[column*COEF_BITS+:COEF_BITS] <= v4_high_reg;
        end
      end

      // the floors drop these bits
      wire unused_floor = &{1'b0, v2_update_reg[1:0], v4_sum_reg[0]};
    end
  endgenerate

  wire leave = advance && v5_valid_reg;
  assign write_back = leave && v5_kind_reg[KIND_CONSUME];

  assign out_valid = leave;
  assign out_first = v5_kind_reg[KIND_FIRST_WORD];
  assign out_last = v5_kind_reg[KIND_LAST_WORD];
  assign out_data = v5_out_reg;

  assign busy = active_reg || pipe_busy;

endmodule
