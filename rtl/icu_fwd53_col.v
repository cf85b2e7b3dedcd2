// vertical 5/3 analysis over the rows of one region, line based; each word
// carries the low and high horizontal coefficient of one column pair
module icu_fwd53_col #(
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

    input  wire                 in_valid,
    output wire                 in_take,
    input  wire [COEF_BITS-1:0] in_low,
    input  wire [COEF_BITS-1:0] in_high,

    input  wire                 hold,
    output wire                 out_valid,
    output wire                 out_odd,
    output wire [          4:0] out_row,
    output wire [WORD_BITS-1:0] out_word,
    output wire                 out_last,
    output wire [COEF_BITS-1:0] out_low,
    output wire [COEF_BITS-1:0] out_high,

    output wire busy,

    output wire                   buffer_re,
    output wire [  ADDR_BITS-1:0] buffer_raddr,
    input  wire [3*PAIR_BITS-1:0] buffer_rdata,
    output wire [            2:0] buffer_we,
    output wire [  ADDR_BITS-1:0] buffer_waddr,
    output wire [3*PAIR_BITS-1:0] buffer_wdata
);

  localparam SUM_BITS = COEF_BITS + 1;
  localparam UPDATE_BITS = COEF_BITS + 2;
  localparam [UPDATE_BITS-1:0] ROUND = 2;

  wire advance = !hold;

  // pass sequencer: rows 0..R-1 come in, passes R and R+1 finish the
  // bottom edge without input
  reg active_reg;
  reg [ROW_BITS-1:0] pass_reg;
  reg [WORD_BITS-1:0] word_reg;

  reg v1_valid_reg;
  reg v2_valid_reg;
  reg v3_valid_reg;
  reg v4_valid_reg;
  reg v5_valid_reg;
  wire pipe_busy = v1_valid_reg || v2_valid_reg || v3_valid_reg || v4_valid_reg || v5_valid_reg;

  wire pass_real = (pass_reg < cfg_rows);
  wire pass_edge = (pass_reg == cfg_rows);
  wire pass_odd = pass_reg[0];
  wire pass_first_pair = (pass_reg == {{(ROW_BITS - 2) {1'b0}}, 2'd2});
  wire last_word = (word_reg == cfg_words - 1'b1);
  // a word is read again by the next pass cfg_words issues later, so the
  // beat that writes it back must have left before then
  reg [WORD_BITS-1:0] inflight_reg;
  wire retire = advance && v5_valid_reg;
  wire reuse_wait = (inflight_reg >= cfg_words);
  wire issue = advance && active_reg && !reuse_wait && (!pass_real || in_valid);

  always @(posedge clk) begin
    if (!rst_n || flush || start) inflight_reg <= {WORD_BITS{1'b0}};
    else
      inflight_reg <= inflight_reg + {{(WORD_BITS - 1) {1'b0}}, issue} - {{(WORD_BITS - 1) {1'b0}}, retire};
  end

  assign in_take = issue && pass_real;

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
        if (pass_reg == cfg_rows + 1'b1) active_reg <= 1'b0;
      end else begin
        word_reg <= word_reg + 1'b1;
      end
    end
  end

  // line buffers: even input row, odd input row then low row, high row
  wire [PAIR_BITS-1:0] even_rdata;
  wire [PAIR_BITS-1:0] odd_rdata;
  wire [PAIR_BITS-1:0] high_rdata;
  reg                  even_we;
  reg                  odd_we;
  reg                  high_we;
  reg  [PAIR_BITS-1:0] odd_wdata;
  reg  [ADDR_BITS-1:0] v5_addr_reg;
  reg  [PAIR_BITS-1:0] v5_in_reg;
  reg  [PAIR_BITS-1:0] v5_low_reg;
  reg  [PAIR_BITS-1:0] v5_high_reg;
  reg  [PAIR_BITS-1:0] v5_odd_reg;

  assign buffer_re = issue;
  assign buffer_raddr = word_reg[ADDR_BITS-1:0];
  assign {high_rdata, odd_rdata, even_rdata} = buffer_rdata;
  assign buffer_we = {high_we, odd_we, even_we};
  assign buffer_waddr = v5_addr_reg;
  assign buffer_wdata = {v5_high_reg, odd_wdata, v5_in_reg};

  // beat fields carried down the pipeline
  localparam KIND_EVEN_IN = 0;
  localparam KIND_ODD_IN = 1;
  localparam KIND_PREDICT = 2;
  localparam KIND_EMIT_LOW = 3;
  localparam KIND_REAL = 4;
  localparam KIND_EDGE = 5;
  localparam KIND_FIRST = 6;
  localparam KIND_LAST = 7;
  localparam KIND_BITS = 8;

  wire [KIND_BITS-1:0] issue_kind;
  assign issue_kind[KIND_EVEN_IN] = (pass_reg == {ROW_BITS{1'b0}});
  assign issue_kind[KIND_ODD_IN] = (pass_reg == {{(ROW_BITS - 1) {1'b0}}, 1'b1});
  assign issue_kind[KIND_PREDICT] = !pass_odd && (pass_reg != {ROW_BITS{1'b0}});
  assign issue_kind[KIND_EMIT_LOW] = pass_odd && (pass_reg != {{(ROW_BITS - 1) {1'b0}}, 1'b1});
  assign issue_kind[KIND_REAL] = pass_real;
  assign issue_kind[KIND_EDGE] = pass_edge;
  assign issue_kind[KIND_FIRST] = pass_first_pair;
  assign issue_kind[KIND_LAST] = last_word;
  wire [4:0] issue_row = pass_reg[5:1] - 5'd1;

  reg [KIND_BITS-1:0] v1_kind_reg;
  reg [KIND_BITS-1:0] v2_kind_reg;
  reg [KIND_BITS-1:0] v3_kind_reg;
  reg [KIND_BITS-1:0] v4_kind_reg;
  reg [KIND_BITS-1:0] v5_kind_reg;
  reg [4:0] v1_row_reg;
  reg [4:0] v2_row_reg;
  reg [4:0] v3_row_reg;
  reg [4:0] v4_row_reg;
  reg [4:0] v5_row_reg;
  reg [WORD_BITS-1:0] v1_word_reg;
  reg [WORD_BITS-1:0] v2_word_reg;
  reg [WORD_BITS-1:0] v3_word_reg;
  reg [WORD_BITS-1:0] v4_word_reg;
  reg [WORD_BITS-1:0] v5_word_reg;
  reg [PAIR_BITS-1:0] v1_in_reg;
  reg [PAIR_BITS-1:0] v2_in_reg;
  reg [PAIR_BITS-1:0] v3_in_reg;
  reg [PAIR_BITS-1:0] v4_in_reg;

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
      v1_row_reg  <= issue_row;
      v1_word_reg <= word_reg;
      v1_in_reg   <= {in_high, in_low};
      v2_kind_reg <= v1_kind_reg;
      v2_row_reg  <= v1_row_reg;
      v2_word_reg <= v1_word_reg;
      v2_in_reg   <= v1_in_reg;
      v3_kind_reg <= v2_kind_reg;
      v3_row_reg  <= v2_row_reg;
      v3_word_reg <= v2_word_reg;
      v3_in_reg   <= v2_in_reg;
      v4_kind_reg <= v3_kind_reg;
      v4_row_reg  <= v3_row_reg;
      v4_word_reg <= v3_word_reg;
      v4_in_reg   <= v3_in_reg;
      v5_kind_reg <= v4_kind_reg;
      v5_row_reg  <= v4_row_reg;
      v5_word_reg <= v4_word_reg;
      v5_in_reg   <= v4_in_reg;
      v5_addr_reg <= v4_word_reg[ADDR_BITS-1:0];
    end
  end

  // lifting per column of the pair (0 = low column, 1 = high column)
  genvar column;
  generate
    for (column = 0; column < 2; column = column + 1) begin : g_column
      wire [COEF_BITS-1:0] x_even = even_rdata[column*COEF_BITS+:COEF_BITS];
      wire [COEF_BITS-1:0] x_odd = odd_rdata[column*COEF_BITS+:COEF_BITS];
      wire [COEF_BITS-1:0] high_above = high_rdata[column*COEF_BITS+:COEF_BITS];
      wire [COEF_BITS-1:0] x_in = v1_in_reg[column*COEF_BITS+:COEF_BITS];
      wire [COEF_BITS-1:0] x_below = v1_kind_reg[KIND_EDGE] ? x_even : x_in;

      // stage 2: neighbour sum
      reg [COEF_BITS-1:0] v2_even_reg;
      reg [COEF_BITS-1:0] v2_odd_reg;
      reg [COEF_BITS-1:0] v2_above_reg;
      reg [SUM_BITS-1:0] v2_sum_reg;

      // stage 3: predict
      reg [COEF_BITS-1:0] v3_even_reg;
      reg [COEF_BITS-1:0] v3_odd_reg;
      reg [COEF_BITS-1:0] v3_above_reg;
      reg [COEF_BITS-1:0] v3_high_reg;

      // stage 4: update sum
      reg [COEF_BITS-1:0] v4_even_reg;
      reg [COEF_BITS-1:0] v4_odd_reg;
      reg [COEF_BITS-1:0] v4_high_reg;
      reg [UPDATE_BITS-1:0] v4_update_reg;

      wire [SUM_BITS-1:0] sum = {x_even[COEF_BITS-1], x_even} + {x_below[COEF_BITS-1], x_below};
      wire [COEF_BITS-1:0] predict = v2_odd_reg - v2_sum_reg[SUM_BITS-1:1];
      wire [COEF_BITS-1:0] neighbour = v3_kind_reg[KIND_FIRST] ? v3_high_reg : v3_above_reg;
      wire [UPDATE_BITS-1:0] update_sum = {{2{neighbour[COEF_BITS-1]}}, neighbour} +
          {{2{v3_high_reg[COEF_BITS-1]}}, v3_high_reg} + ROUND;
      wire [COEF_BITS-1:0] update = v4_even_reg + v4_update_reg[UPDATE_BITS-1:2];

      always @(posedge clk) begin
        if (advance) begin
          v2_even_reg <= x_even;
          v2_odd_reg <= x_odd;
          v2_above_reg <= high_above;
          v2_sum_reg <= sum;

          v3_even_reg <= v2_even_reg;
          v3_odd_reg <= v2_odd_reg;
          v3_above_reg <= v2_above_reg;
          v3_high_reg <= predict;

          v4_even_reg <= v3_even_reg;
          v4_odd_reg <= v3_odd_reg;
          v4_high_reg <= v3_high_reg;
          v4_update_reg <= update_sum;

          v5_low_reg[column*COEF_BITS+:COEF_BITS] <= update;
          v5_high_reg[column*COEF_BITS+:COEF_BITS] <= v4_high_reg;
          v5_odd_reg[column*COEF_BITS+:COEF_BITS] <= v4_odd_reg;
        end
      end

      // the floors drop these bits
      wire unused_floor = &{1'b0, v2_sum_reg[0], v4_update_reg[1:0]};
    end
  endgenerate

  // write back as the beat leaves
  wire leave = advance && v5_valid_reg;

  always @(*) begin
    even_we = leave && v5_kind_reg[KIND_REAL] && (v5_kind_reg[KIND_EVEN_IN] || v5_kind_reg[KIND_PREDICT]);
    odd_we = leave && (v5_kind_reg[KIND_PREDICT] ||
                       (v5_kind_reg[KIND_REAL] && (v5_kind_reg[KIND_ODD_IN] || v5_kind_reg[KIND_EMIT_LOW])));
    high_we = leave && v5_kind_reg[KIND_PREDICT];
    odd_wdata = v5_kind_reg[KIND_PREDICT] ? v5_low_reg : v5_in_reg;
  end

  // low rows leave one pass after they are made
  assign out_valid = leave && (v5_kind_reg[KIND_PREDICT] || v5_kind_reg[KIND_EMIT_LOW]);
  assign out_odd = v5_kind_reg[KIND_EMIT_LOW];
  assign out_row = v5_row_reg;
  assign out_word = v5_word_reg;
  assign out_last = v5_kind_reg[KIND_LAST];
  assign out_low = out_odd ? v5_odd_reg[0+:COEF_BITS] : v5_high_reg[0+:COEF_BITS];
  assign out_high = out_odd ? v5_odd_reg[COEF_BITS+:COEF_BITS] : v5_high_reg[COEF_BITS+:COEF_BITS];

  assign busy = active_reg || pipe_busy;

endmodule
