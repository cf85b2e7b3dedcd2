`include "icu_defs.vh"

module icu_fwd_col #(
    parameter FIRST_LEVEL = 1,
    parameter LAST_LEVEL  = 1,
    parameter MAX_COLUMNS = 2048,
    parameter NODE_BITS   = 29,
    parameter COEF_BITS   = 22,
    parameter WORD_BITS   = 11,
    parameter SERIAL      = 0,
    parameter PAIR_BITS   = 2 * NODE_BITS
) (
    input wire clk,
    input wire rst_n,

    input wire                       start,
    input wire                       flush,
    input wire                       mode53,
    input wire [`ICU_WIDTH_BITS-1:0] cfg_width,

    input  wire                 in_valid,
    output wire                 in_take,
    input  wire [          2:0] in_level,
    input  wire [NODE_BITS-1:0] in_low,
    input  wire [NODE_BITS-1:0] in_high,

    input  wire       tail_go,
    input  wire [2:0] tail_level,
    output wire       tail_done,

    input  wire                 hold,
    output wire                 out_valid,
    output wire                 out_odd,
    output wire [          2:0] out_level,
    output wire [          4:0] out_row,
    output wire [WORD_BITS-1:0] out_word,
    output wire                 out_last,
    output wire [COEF_BITS-1:0] out_low,
    output wire [COEF_BITS-1:0] out_high,
    output wire [NODE_BITS-1:0] out_low_node,

    output wire busy
);

  localparam END_STAGE = 21;
  localparam ROW_BITS = 6;
  localparam ADDR_BITS = $clog2(MAX_COLUMNS >> FIRST_LEVEL);
  localparam [ROW_BITS-1:0] ROWS_BEHIND = 2;
  localparam [ROW_BITS-1:0] FINAL_AFTER = 2;

  localparam KIND_EVEN_IN = 0;
  localparam KIND_ODD = 1;
  localparam KIND_PREDICT = 2;
  localparam KIND_EMIT_LOW = 3;
  localparam KIND_REAL = 4;
  localparam KIND_FINAL = 5;
  localparam KIND_FIRST_PAIR = 6;
  localparam KIND_FIRST_HIGH = 7;
  localparam KIND_EMIT_HIGH = 8;
  localparam KIND_LAST = 9;
  localparam KIND_BITS = 10;
  localparam INFO_BITS = 1 + 3 + KIND_BITS + 5 + WORD_BITS;
  localparam COLUMNS = SERIAL ? 1 : 2;
  localparam BEAT_BITS = COLUMNS * NODE_BITS;

  wire advance = !hold;
  wire clear = start || flush;

  // words per row of each level, fixed for the segment
  reg [WORD_BITS-1:0] last_word_reg[FIRST_LEVEL:LAST_LEVEL];

  genvar level;
  generate
    for (level = FIRST_LEVEL; level <= LAST_LEVEL; level = level + 1) begin : g_words
      wire [`ICU_WIDTH_BITS-1:0] words = cfg_width >> level;

      always @(posedge clk) begin
        if (start) last_word_reg[level] <= words[WORD_BITS-1:0] - 1'b1;
      end

      wire unused_words = &{1'b0, words};
    end
  endgenerate

  // issue: a word of an input row, or a word of a tail pass. A serial
  // engine issues the low column of an even pass's word and then its high
  // column, which waits in a register so that the row stage is not held. An
  // odd pass lifts nothing, so its words go whole.
  wire [2:0] issue_level;
  wire issue;
  wire issue_column;
  wire issue_tail;
  wire word_done;
  wire pending;
  wire offer;
  wire [PAIR_BITS-1:0] issue_data;

  reg [ROW_BITS-1:0] pass_reg[FIRST_LEVEL:LAST_LEVEL];
  reg [WORD_BITS-1:0] word_reg[FIRST_LEVEL:LAST_LEVEL];
  wire [ROW_BITS-1:0] pass = pass_reg[issue_level];
  wire [WORD_BITS-1:0] word = word_reg[issue_level];
  wire last_word = (word == last_word_reg[issue_level]);
  wire [ROW_BITS-1:0] rows = 6'd32 >> (issue_level - 3'd1);

  generate
    if (SERIAL) begin : g_serial_issue
      reg second_reg;
      reg second_tail_reg;
      reg [2:0] second_level_reg;
      reg [NODE_BITS-1:0] second_data_reg;

      // A row word that arrives while a high column goes out waits in a
      // spare register, because holding it would stall the row stage and its
      // input at every row end.
      reg spare_reg;
      reg [2:0] spare_level_reg;
      reg [PAIR_BITS-1:0] spare_data_reg;
      wire take_direct = advance && !second_reg && !spare_reg && !tail_go && in_valid;
      wire take_spare = advance && !tail_go && in_valid && (second_reg ? !spare_reg : spare_reg);
      wire [PAIR_BITS-1:0] first_data = spare_reg ? spare_data_reg : {in_high, in_low};

      always @(posedge clk) begin
        if (!rst_n || clear) second_reg <= 1'b0;
        else if (issue) second_reg <= !second_reg && !pass[0];
      end

      always @(posedge clk) begin
        if (!rst_n || clear) spare_reg <= 1'b0;
        else if (take_spare) spare_reg <= 1'b1;
        else if (issue && !second_reg) spare_reg <= 1'b0;
      end

      always @(posedge clk) begin
        if (take_spare) begin
          spare_level_reg <= in_level;
          spare_data_reg  <= {in_high, in_low};
        end
      end

      always @(posedge clk) begin
        if (issue && !second_reg) begin
          second_tail_reg  <= tail_go && !spare_reg;
          second_level_reg <= issue_level;
          second_data_reg  <= first_data[NODE_BITS+:NODE_BITS];
        end
      end

      assign issue_level = second_reg ? second_level_reg : spare_reg ? spare_level_reg :
          tail_go ? tail_level : in_level;
      assign issue = advance && (second_reg || spare_reg || tail_go || in_valid);
      assign issue_column = second_reg;
      assign issue_tail = second_reg ? second_tail_reg : (tail_go && !spare_reg);
      assign word_done = issue && (second_reg || pass[0]);
      assign issue_data = second_reg ? {second_data_reg, second_data_reg} : first_data;
      assign in_take = take_direct || take_spare;
      assign pending = second_reg || spare_reg;
      assign offer = second_reg || spare_reg || tail_go || in_valid;
    end else begin : g_pair_issue
      assign issue_level = tail_go ? tail_level : in_level;
      assign issue = advance && (tail_go || in_valid);
      assign issue_column = 1'b0;
      assign issue_tail = tail_go;
      assign word_done = issue;
      assign issue_data = {in_high, in_low};
      assign in_take = advance && !tail_go && in_valid;
      assign pending = 1'b0;
      assign offer = tail_go || in_valid;
    end
  endgenerate

  assign tail_done = word_done && issue_tail && last_word;

  integer slot;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      for (slot = FIRST_LEVEL; slot <= LAST_LEVEL; slot = slot + 1) begin
        pass_reg[slot] <= {ROW_BITS{1'b0}};
        word_reg[slot] <= {WORD_BITS{1'b0}};
      end
    end else if (word_done) begin
      if (last_word) begin
        word_reg[issue_level] <= {WORD_BITS{1'b0}};
        pass_reg[issue_level] <= pass + 1'b1;
      end else begin
        word_reg[issue_level] <= word + 1'b1;
      end
    end
  end

  // kind of the issued word
  wire pass_zero = (pass == {ROW_BITS{1'b0}});
  wire pass_odd = pass[0];
  wire [ROW_BITS-1:0] pass_half = pass >> 1;
  wire [KIND_BITS-1:0] issue_kind;
  assign issue_kind[KIND_EVEN_IN] = pass_zero;
  assign issue_kind[KIND_ODD] = pass_odd;
  assign issue_kind[KIND_PREDICT] = !pass_odd && !pass_zero;
  assign issue_kind[KIND_EMIT_LOW] = pass_odd && (pass_half >= 2);
  assign issue_kind[KIND_REAL] = (pass < rows);
  assign issue_kind[KIND_FINAL] = (pass == rows + FINAL_AFTER);
  assign issue_kind[KIND_FIRST_PAIR] = (pass_half == 1);
  assign issue_kind[KIND_FIRST_HIGH] = (pass_half == 2) && !pass_odd;
  assign issue_kind[KIND_EMIT_HIGH] = !pass_odd && (pass_half >= 2);
  assign issue_kind[KIND_LAST] = last_word;
  wire [ROW_BITS-1:0] issue_row = pass_half - ROWS_BEHIND;

  // beat fields down the pipeline
  reg [END_STAGE:1] valid_reg;
  reg [INFO_BITS-1:0] info_reg[1:END_STAGE];
  reg [PAIR_BITS-1:0] in_1_reg;
  reg [PAIR_BITS-1:0] in_2_reg;
  integer stage;

  always @(posedge clk) begin
    if (!rst_n || clear) valid_reg <= {END_STAGE{1'b0}};
    else if (advance) valid_reg <= {valid_reg[END_STAGE-1:1], issue};
  end

  always @(posedge clk) begin
    if (advance) begin
      info_reg[1] <= {issue_column, issue_level, issue_kind, issue_row[4:0], word};
      for (stage = 2; stage <= END_STAGE; stage = stage + 1) info_reg[stage] <= info_reg[stage-1];
      in_1_reg <= issue_data;
      in_2_reg <= in_1_reg;
    end
  end

  wire [KIND_BITS-1:0] kind[1:END_STAGE];
  wire [2:0] level_at[1:END_STAGE];
  wire [ADDR_BITS-1:0] addr_at[1:END_STAGE];
  wire [END_STAGE:1] high_at;

  genvar index;
  generate
    for (index = 1; index <= END_STAGE; index = index + 1) begin : g_info
      assign high_at[index] = info_reg[index][INFO_BITS-1];
      assign level_at[index] = info_reg[index][INFO_BITS-2-:3];
      assign kind[index] = info_reg[index][INFO_BITS-5-:KIND_BITS];
      assign addr_at[index] = info_reg[index][ADDR_BITS-1:0];
    end
  endgenerate

  // line buffers: even and odd input rows, high1, low1 and high2 rows of
  // the pair above, and the low output row until the next pass emits it.
  // Every level has its own, so a pass of any level can follow any other.
  // A word holds both columns; a serial engine reads it for each column and
  // writes it with the high column, whose beat follows the low one.
  wire [PAIR_BITS-1:0] even_2;
  wire [PAIR_BITS-1:0] odd_2;
  wire [PAIR_BITS-1:0] high1_above_6;
  wire [PAIR_BITS-1:0] low1_above_10;
  wire [PAIR_BITS-1:0] high2_above_14;
  wire [PAIR_BITS-1:0] low_row_20;
  wire [BEAT_BITS-1:0] high1_6;
  wire [BEAT_BITS-1:0] low1_10;
  wire [BEAT_BITS-1:0] high2_14;
  wire [BEAT_BITS-1:0] high2_20;
  wire [BEAT_BITS-1:0] low2_20;
  wire [ADDR_BITS-1:0] issue_addr = word[ADDR_BITS-1:0];

  localparam MADE = 5;
  wire [MADE*BEAT_BITS-1:0] made = {low2_20, high2_14, low1_10, high1_6, in_2_reg[BEAT_BITS-1:0]};
  wire [MADE*PAIR_BITS-1:0] made_pair;

  generate
    if (SERIAL) begin : g_serial_words
      reg [MADE*BEAT_BITS-1:0] made_low_reg;
      genvar item;

      always @(posedge clk) begin
        if (advance) made_low_reg <= made;
      end

      assign made_pair[0+:PAIR_BITS] = kind[2][KIND_ODD] ? in_2_reg : {
        made[0+:BEAT_BITS], made_low_reg[0+:BEAT_BITS]
      };

      for (item = 1; item < MADE; item = item + 1) begin : g_item
        assign made_pair[item*PAIR_BITS+:PAIR_BITS] = {
          made[item*BEAT_BITS+:BEAT_BITS], made_low_reg[item*BEAT_BITS+:BEAT_BITS]
        };
      end
    end else begin : g_pair_words
      assign made_pair = made;
    end
  endgenerate

  icu_fwd_linebuf #(
      .FIRST_LEVEL(FIRST_LEVEL),
      .LAST_LEVEL (LAST_LEVEL),
      .MAX_COLUMNS(MAX_COLUMNS),
      .WIDTH      (PAIR_BITS)
  ) u_even (
      .clk(clk),
      .advance(advance),
      .read_valid(offer),
      .read_level(issue_level),
      .read_addr(issue_addr),
      .write_valid(valid_reg[2] && (!SERIAL || high_at[2] || kind[2][KIND_ODD]) && kind[2][KIND_REAL] &&
                   (kind[2][KIND_EVEN_IN] || kind[2][KIND_PREDICT])),
      .write_level(level_at[2]),
      .write_addr(addr_at[2]),
      .write_data(made_pair[0*PAIR_BITS+:PAIR_BITS]),
      .data(even_2)
  );

  icu_fwd_linebuf #(
      .FIRST_LEVEL(FIRST_LEVEL),
      .LAST_LEVEL (LAST_LEVEL),
      .MAX_COLUMNS(MAX_COLUMNS),
      .WIDTH      (PAIR_BITS)
  ) u_odd (
      .clk(clk),
      .advance(advance),
      .read_valid(offer),
      .read_level(issue_level),
      .read_addr(issue_addr),
      .write_valid(valid_reg[2] && (!SERIAL || high_at[2] || kind[2][KIND_ODD]) && kind[2][KIND_REAL] && kind[2][KIND_ODD]),
      .write_level(level_at[2]),
      .write_addr(addr_at[2]),
      .write_data(made_pair[0*PAIR_BITS+:PAIR_BITS]),
      .data(odd_2)
  );

  icu_fwd_linebuf #(
      .FIRST_LEVEL(FIRST_LEVEL),
      .LAST_LEVEL (LAST_LEVEL),
      .MAX_COLUMNS(MAX_COLUMNS),
      .WIDTH      (PAIR_BITS)
  ) u_high1 (
      .clk(clk),
      .advance(advance),
      .read_valid(valid_reg[4] && kind[4][KIND_PREDICT]),
      .read_level(level_at[4]),
      .read_addr(addr_at[4]),
      .write_valid(valid_reg[6] && (!SERIAL || high_at[6]) && kind[6][KIND_PREDICT] && !kind[6][KIND_FINAL]),
      .write_level(level_at[6]),
      .write_addr(addr_at[6]),
      .write_data(made_pair[1*PAIR_BITS+:PAIR_BITS]),
      .data(high1_above_6)
  );

  icu_fwd_linebuf #(
      .FIRST_LEVEL(FIRST_LEVEL),
      .LAST_LEVEL (LAST_LEVEL),
      .MAX_COLUMNS(MAX_COLUMNS),
      .WIDTH      (PAIR_BITS)
  ) u_low1 (
      .clk(clk),
      .advance(advance),
      .read_valid(valid_reg[8] && kind[8][KIND_PREDICT]),
      .read_level(level_at[8]),
      .read_addr(addr_at[8]),
      .write_valid(valid_reg[10] && (!SERIAL || high_at[10]) && kind[10][KIND_PREDICT] && !kind[10][KIND_FINAL]),
      .write_level(level_at[10]),
      .write_addr(addr_at[10]),
      .write_data(made_pair[2*PAIR_BITS+:PAIR_BITS]),
      .data(low1_above_10)
  );

  icu_fwd_linebuf #(
      .FIRST_LEVEL(FIRST_LEVEL),
      .LAST_LEVEL (LAST_LEVEL),
      .MAX_COLUMNS(MAX_COLUMNS),
      .WIDTH      (PAIR_BITS)
  ) u_high2 (
      .clk(clk),
      .advance(advance),
      .read_valid(valid_reg[12] && kind[12][KIND_PREDICT]),
      .read_level(level_at[12]),
      .read_addr(addr_at[12]),
      .write_valid(valid_reg[14] && (!SERIAL || high_at[14]) && kind[14][KIND_PREDICT] && kind[14][KIND_EMIT_HIGH]),
      .write_level(level_at[14]),
      .write_addr(addr_at[14]),
      .write_data(made_pair[3*PAIR_BITS+:PAIR_BITS]),
      .data(high2_above_14)
  );

  icu_fwd_linebuf #(
      .FIRST_LEVEL(FIRST_LEVEL),
      .LAST_LEVEL (LAST_LEVEL),
      .MAX_COLUMNS(MAX_COLUMNS),
      .WIDTH      (PAIR_BITS)
  ) u_low_row (
      .clk(clk),
      .advance(advance),
      .read_valid(valid_reg[18] && kind[18][KIND_EMIT_LOW]),
      .read_level(level_at[18]),
      .read_addr(addr_at[18]),
      .write_valid(valid_reg[20] && (!SERIAL || high_at[20]) && kind[20][KIND_PREDICT] && kind[20][KIND_EMIT_HIGH]),
      .write_level(level_at[20]),
      .write_addr(addr_at[20]),
      .write_data(made_pair[4*PAIR_BITS+:PAIR_BITS]),
      .data(low_row_20)
  );

  // the column of each beat in a word read from a line buffer
  function [BEAT_BITS-1:0] column_of;
    input [PAIR_BITS-1:0] pair;
    input high;
    begin
      column_of = high ? pair[PAIR_BITS-1-:BEAT_BITS] : pair[BEAT_BITS-1:0];
    end
  endfunction

  wire [BEAT_BITS-1:0] even_beat = column_of(even_2, high_at[2]);
  wire [BEAT_BITS-1:0] odd_beat = column_of(odd_2, high_at[2]);
  wire [BEAT_BITS-1:0] high1_above_beat = column_of(high1_above_6, high_at[6]);
  wire [BEAT_BITS-1:0] low1_above_beat = column_of(low1_above_10, high_at[10]);
  wire [BEAT_BITS-1:0] high2_above_beat = column_of(high2_above_14, high_at[14]);

  // lifting per column (0 = low column, 1 = high column)
  genvar column;
  generate
    for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
      wire [NODE_BITS-1:0] even = even_beat[column*NODE_BITS+:NODE_BITS];
      wire [NODE_BITS-1:0] in_word = in_2_reg[column*NODE_BITS+:NODE_BITS];

      icu_fwd_lane #(
          .NODE_BITS  (NODE_BITS),
          .HIGH_COLUMN(column),
          .SERIAL     (SERIAL)
      ) u_lane (
          .clk           (clk),
          .advance       (advance),
          .mode53        (mode53),
          .high_column_18(high_at[18]),
          .high_column_20(high_at[20]),
          .even_2        (even),
          .even_next_2   (kind[2][KIND_REAL] ? in_word : even),
          .odd_2         (odd_beat[column*NODE_BITS+:NODE_BITS]),
          .first_pair_6  (kind[6][KIND_FIRST_PAIR]),
          .high1_above_6 (high1_above_beat[column*NODE_BITS+:NODE_BITS]),
          .final_10      (kind[10][KIND_FINAL]),
          .low1_above_10 (low1_above_beat[column*NODE_BITS+:NODE_BITS]),
          .first_high_14 (kind[14][KIND_FIRST_HIGH]),
          .high2_above_14(high2_above_beat[column*NODE_BITS+:NODE_BITS]),
          .high1_6       (high1_6[column*NODE_BITS+:NODE_BITS]),
          .low1_10       (low1_10[column*NODE_BITS+:NODE_BITS]),
          .high2_14      (high2_14[column*NODE_BITS+:NODE_BITS]),
          .high2_20      (high2_20[column*NODE_BITS+:NODE_BITS]),
          .low2_20       (low2_20[column*NODE_BITS+:NODE_BITS])
      );
    end
  endgenerate

  // coefficient rounding: 9/7 detail bands by 9 - level bits, the low band by
  // 8 - level; 5/3 coefficients are the nodes
  function [NODE_BITS-1:0] round_shift;
    input [NODE_BITS-1:0] value;
    input [3:0] shift;
    reg [NODE_BITS-1:0] half;
    begin
      half = (shift == 4'd0) ? {NODE_BITS{1'b0}} : ({{(NODE_BITS - 1) {1'b0}}, 1'b1} << (shift - 4'd1));
      round_shift = $signed(value + half) >>> shift;
    end
  endfunction

  wire emit_low = kind[20][KIND_EMIT_LOW];
  wire [3:0] detail_shift = mode53 ? 4'd0 : 4'd9 - {1'b0, level_at[20]};
  wire [3:0] low_shift = mode53 ? 4'd0 : 4'd8 - {1'b0, level_at[20]};

  reg [COEF_BITS-1:0] end_low_reg;
  reg [COEF_BITS-1:0] end_high_reg;
  reg [NODE_BITS-1:0] end_low_node_reg;

  generate
    if (SERIAL) begin : g_serial_end
      // an odd pass emits a whole word from the line buffer, an even pass
      // one column at a time from the lane
      wire [NODE_BITS-1:0] first_node = emit_low ? low_row_20[0+:NODE_BITS] : high2_20;
      wire [NODE_BITS-1:0] first_rounded = round_shift(
          first_node, emit_low ? low_shift : detail_shift
      );
      wire [NODE_BITS-1:0] second_rounded = round_shift(
          low_row_20[NODE_BITS+:NODE_BITS], detail_shift
      );

      always @(posedge clk) begin
        if (advance) begin
          if (kind[20][KIND_ODD]) begin
            end_low_reg <= first_rounded[COEF_BITS-1:0];
            end_high_reg <= second_rounded[COEF_BITS-1:0];
            end_low_node_reg <= first_node;
          end else if (high_at[20]) begin
            end_high_reg <= first_rounded[COEF_BITS-1:0];
          end else begin
            end_low_reg <= first_rounded[COEF_BITS-1:0];
            end_low_node_reg <= first_node;
          end
        end
      end

      wire unused_rounded = &{
        1'b0, first_rounded[NODE_BITS-1:COEF_BITS], second_rounded[NODE_BITS-1:COEF_BITS]
      };
    end else begin : g_pair_end
      wire [BEAT_BITS-1:0] emit_node = emit_low ? low_row_20 : high2_20;
      wire [NODE_BITS-1:0] emit_low_node = emit_node[0+:NODE_BITS];
      wire [NODE_BITS-1:0] emit_high_node = emit_node[NODE_BITS+:NODE_BITS];
      wire [NODE_BITS-1:0] low_rounded = round_shift(
          emit_low_node, emit_low ? low_shift : detail_shift
      );
      wire [NODE_BITS-1:0] high_rounded = round_shift(emit_high_node, detail_shift);

      always @(posedge clk) begin
        if (advance) begin
          end_low_reg <= low_rounded[COEF_BITS-1:0];
          end_high_reg <= high_rounded[COEF_BITS-1:0];
          end_low_node_reg <= emit_low_node;
        end
      end

      wire unused_rounded = &{
        1'b0, low_rounded[NODE_BITS-1:COEF_BITS], high_rounded[NODE_BITS-1:COEF_BITS]
      };
    end
  endgenerate

  // emit as the word leaves, in a serial even pass with the high column
  wire [KIND_BITS-1:0] end_kind = kind[END_STAGE];
  wire leave = advance && valid_reg[END_STAGE] && (!SERIAL || high_at[END_STAGE] || end_kind[KIND_ODD]);

  assign out_valid = leave && (end_kind[KIND_EMIT_HIGH] || end_kind[KIND_EMIT_LOW]);
  assign out_odd = end_kind[KIND_EMIT_LOW];
  assign out_level = level_at[END_STAGE];
  assign out_row = info_reg[END_STAGE][WORD_BITS+:5];
  assign out_word = info_reg[END_STAGE][WORD_BITS-1:0];
  assign out_last = end_kind[KIND_LAST];
  assign out_low = end_low_reg;
  assign out_high = end_high_reg;
  assign out_low_node = end_low_node_reg;

  assign busy = (|valid_reg) || pending;

  wire unused = &{
    1'b0, issue_row[ROW_BITS-1:5], high_at[1], high_at[3], high_at[5], high_at[7], high_at[9], high_at[11],
    high_at[13], high_at[END_STAGE-4:15], high_at[END_STAGE-2]
  };

endmodule
