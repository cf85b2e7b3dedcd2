// vertical 9/7 analysis over the rows of one region, line based; each word
// carries the low and high horizontal node of one column pair
module icu_fwd97_col #(
    parameter LEVEL = 1,
    parameter MAX_COLUMNS = 2048,
    parameter NODE_BITS = 29,
    parameter COEF_BITS = 22,
    parameter WORD_BITS = 11,
    parameter ROW_BITS = 6,
    parameter ADDR_BITS = $clog2(MAX_COLUMNS >> LEVEL),
    parameter PAIR_BITS = 2 * NODE_BITS
) (
    input wire clk,
    input wire rst_n,

    input wire                 start,
    input wire                 flush,
    input wire [WORD_BITS-1:0] cfg_words,
    input wire [ ROW_BITS-1:0] cfg_rows,

    input  wire                 in_valid,
    output wire                 in_take,
    input  wire [NODE_BITS-1:0] in_low,
    input  wire [NODE_BITS-1:0] in_high,

    input  wire                 hold,
    output wire                 out_valid,
    output wire                 out_odd,
    output wire [          4:0] out_row,
    output wire [WORD_BITS-1:0] out_word,
    output wire                 out_last,
    output wire [COEF_BITS-1:0] out_low,
    output wire [COEF_BITS-1:0] out_high,
    output wire [NODE_BITS-1:0] out_low_node,

    output wire busy,

    output wire                   buffer_re,
    output wire [  ADDR_BITS-1:0] buffer_raddr,
    input  wire [5*PAIR_BITS-1:0] buffer_rdata,
    output wire [            4:0] buffer_we,
    output wire [  ADDR_BITS-1:0] buffer_waddr,
    output wire [5*PAIR_BITS-1:0] buffer_wdata
);

  localparam LANE_LATENCY = 18;
  localparam DETAIL_SHIFT = 9 - LEVEL;
  localparam [ROW_BITS-1:0] PASSES_AFTER = 3;
  localparam [ROW_BITS-1:0] FINAL_AFTER = 2;
  localparam [ROW_BITS-1:0] ROWS_BEHIND = 2;
  localparam LOW_SHIFT = 8 - LEVEL;
  localparam [NODE_BITS-1:0] DETAIL_HALF = 1 << (DETAIL_SHIFT - 1);
  localparam [NODE_BITS-1:0] LOW_HALF = 1 << (LOW_SHIFT - 1);

  wire                    advance = !hold;

  // pass sequencer: rows 0..R-1 come in, passes R..R+3 finish the bottom
  // edge without input
  reg                     active_reg;
  reg  [    ROW_BITS-1:0] pass_reg;
  reg  [   WORD_BITS-1:0] word_reg;
  reg  [LANE_LATENCY+1:0] valid_reg;

  wire                    pipe_busy = |valid_reg;
  wire                    pass_zero = (pass_reg == {ROW_BITS{1'b0}});
  wire                    pass_real = (pass_reg < cfg_rows);
  wire                    pass_odd = pass_reg[0];
  wire                    last_word = (word_reg == cfg_words - 1'b1);
  // a word is read again by the next pass cfg_words issues later, so the
  // beat that writes it back must have left before then
  reg  [   WORD_BITS-1:0] inflight_reg;
  wire                    retire = advance && valid_reg[LANE_LATENCY+1];
  wire                    reuse_wait = (inflight_reg >= cfg_words);
  wire                    issue = advance && active_reg && !reuse_wait && (!pass_real || in_valid);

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
        if (pass_reg == cfg_rows + PASSES_AFTER) active_reg <= 1'b0;
      end else begin
        word_reg <= word_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush || start) valid_reg <= {(LANE_LATENCY + 2) {1'b0}};
    else if (advance) valid_reg <= {valid_reg[LANE_LATENCY:0], issue};
  end

  // beat fields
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

  wire [ ROW_BITS-1:0] pass_half = pass_reg >> 1;
  wire [KIND_BITS-1:0] issue_kind;
  assign issue_kind[KIND_EVEN_IN] = pass_zero;
  assign issue_kind[KIND_ODD] = pass_odd;
  assign issue_kind[KIND_PREDICT] = !pass_odd && !pass_zero;
  assign issue_kind[KIND_EMIT_LOW] = pass_odd && (pass_half >= 2);
  assign issue_kind[KIND_REAL] = pass_real;
  assign issue_kind[KIND_FINAL] = (pass_reg == cfg_rows + FINAL_AFTER);
  assign issue_kind[KIND_FIRST_PAIR] = (pass_half == 1);
  assign issue_kind[KIND_FIRST_HIGH] = (pass_half == 2) && !pass_odd;
  assign issue_kind[KIND_EMIT_HIGH] = !pass_odd && (pass_half >= 2);
  assign issue_kind[KIND_LAST] = last_word;
  wire [ROW_BITS-1:0] issue_row = pass_half - ROWS_BEHIND;

  reg [KIND_BITS-1:0] v1_kind_reg;
  reg [4:0] v1_row_reg;
  reg [WORD_BITS-1:0] v1_word_reg;
  reg [PAIR_BITS-1:0] v1_in_reg;

  always @(posedge clk) begin
    if (advance) begin
      v1_kind_reg <= issue_kind;
      v1_row_reg  <= issue_row[4:0];
      v1_word_reg <= word_reg;
      v1_in_reg   <= {in_high, in_low};
    end
  end

  // line buffers: even input row, odd input row then low output row, and
  // the high1, low1 and high2 rows of the pair above
  wire [PAIR_BITS-1:0] even_rdata;
  wire [PAIR_BITS-1:0] odd_rdata;
  wire [PAIR_BITS-1:0] high1_rdata;
  wire [PAIR_BITS-1:0] low1_rdata;
  wire [PAIR_BITS-1:0] high2_rdata;
  wire even_we;
  wire odd_we;
  wire high_we;
  wire high2_we;
  reg [ADDR_BITS-1:0] end_addr_reg;
  reg [PAIR_BITS-1:0] end_in_reg;
  reg [PAIR_BITS-1:0] end_odd_write_reg;
  reg [PAIR_BITS-1:0] end_high1_reg;
  reg [PAIR_BITS-1:0] end_low1_reg;
  reg [PAIR_BITS-1:0] end_high2_reg;
  wire [ADDR_BITS-1:0] read_addr = word_reg[ADDR_BITS-1:0];

  assign buffer_re = issue;
  assign buffer_raddr = read_addr;
  assign {high2_rdata, low1_rdata, high1_rdata, odd_rdata, even_rdata} = buffer_rdata;
  assign buffer_we = {high2_we, high_we, high_we, odd_we, even_we};
  assign buffer_waddr = end_addr_reg;
  assign buffer_wdata = {end_high2_reg, end_low1_reg, end_high1_reg, end_odd_write_reg, end_in_reg};

  // beat fields and input word ride alongside the lanes
  wire [KIND_BITS-1:0] lane_kind;
  wire [4:0] lane_row;
  wire [WORD_BITS-1:0] lane_word;
  wire [PAIR_BITS-1:0] lane_in;
  wire [PAIR_BITS-1:0] lane_odd;

  icu_dwt_delay #(
      .WIDTH(KIND_BITS + 5 + WORD_BITS + 2 * PAIR_BITS),
      .DEPTH(LANE_LATENCY)
  ) u_fields (
      .clk     (clk),
      .advance (advance),
      .in_data ({v1_kind_reg, v1_row_reg, v1_word_reg, v1_in_reg, odd_rdata}),
      .out_data({lane_kind, lane_row, lane_word, lane_in, lane_odd})
  );

  wire [PAIR_BITS-1:0] lane_high1;
  wire [PAIR_BITS-1:0] lane_low1;
  wire [PAIR_BITS-1:0] lane_high2;
  wire [PAIR_BITS-1:0] lane_high2_out;
  wire [PAIR_BITS-1:0] lane_low2_out;

  genvar column;
  generate
    for (column = 0; column < 2; column = column + 1) begin : g_column
      wire [NODE_BITS-1:0] x_even = even_rdata[column*NODE_BITS+:NODE_BITS];
      wire [NODE_BITS-1:0] x_in = v1_in_reg[column*NODE_BITS+:NODE_BITS];

      icu_fwd97_lane #(
          .NODE_BITS  (NODE_BITS),
          .HIGH_COLUMN(column)
      ) u_lane (
          .clk        (clk),
          .advance    (advance),
          .first_pair (v1_kind_reg[KIND_FIRST_PAIR]),
          .first_high (v1_kind_reg[KIND_FIRST_HIGH]),
          .final_pass (v1_kind_reg[KIND_FINAL]),
          .even       (x_even),
          .odd        (odd_rdata[column*NODE_BITS+:NODE_BITS]),
          .even_next  (v1_kind_reg[KIND_REAL] ? x_in : x_even),
          .high1_above(high1_rdata[column*NODE_BITS+:NODE_BITS]),
          .low1_above (low1_rdata[column*NODE_BITS+:NODE_BITS]),
          .high2_above(high2_rdata[column*NODE_BITS+:NODE_BITS]),
          .high1      (lane_high1[column*NODE_BITS+:NODE_BITS]),
          .low1       (lane_low1[column*NODE_BITS+:NODE_BITS]),
          .high2      (lane_high2[column*NODE_BITS+:NODE_BITS]),
          .high2_out  (lane_high2_out[column*NODE_BITS+:NODE_BITS]),
          .low2_out   (lane_low2_out[column*NODE_BITS+:NODE_BITS])
      );
    end
  endgenerate

  // coefficient rounding: detail bands by 9 - level bits, the low band by 8 - level
  wire [NODE_BITS-1:0] emit_low_node = lane_kind[KIND_EMIT_LOW] ? lane_odd[0+:NODE_BITS] :
      lane_high2_out[0+:NODE_BITS];
  wire [NODE_BITS-1:0] emit_high_node = lane_kind[KIND_EMIT_LOW] ? lane_odd[NODE_BITS+:NODE_BITS] :
      lane_high2_out[NODE_BITS+:NODE_BITS];
  wire [NODE_BITS-1:0] low_round = lane_kind[KIND_EMIT_LOW] ? LOW_HALF : DETAIL_HALF;
  wire [NODE_BITS-1:0] low_rounded = emit_low_node + low_round;
  wire [NODE_BITS-1:0] high_rounded = emit_high_node + DETAIL_HALF;
  wire [NODE_BITS-1:0] low_shifted = lane_kind[KIND_EMIT_LOW] ? ($signed(
      low_rounded
  ) >>> LOW_SHIFT) : ($signed(
      low_rounded
  ) >>> DETAIL_SHIFT);
  wire [NODE_BITS-1:0] high_shifted = $signed(high_rounded) >>> DETAIL_SHIFT;

  reg [KIND_BITS-1:0] end_kind_reg;
  reg [4:0] end_row_reg;
  reg [WORD_BITS-1:0] end_word_reg;
  reg [COEF_BITS-1:0] end_low_reg;
  reg [COEF_BITS-1:0] end_high_reg;
  reg [NODE_BITS-1:0] end_low_node_reg;

  always @(posedge clk) begin
    if (advance) begin
      end_kind_reg <= lane_kind;
      end_row_reg <= lane_row;
      end_word_reg <= lane_word;
      end_addr_reg <= lane_word[ADDR_BITS-1:0];
      end_in_reg <= lane_in;
      end_odd_write_reg <= lane_kind[KIND_PREDICT] ? lane_low2_out : lane_in;
      end_high1_reg <= lane_high1;
      end_low1_reg <= lane_low1;
      end_high2_reg <= lane_high2;
      end_low_reg <= low_shifted[COEF_BITS-1:0];
      end_high_reg <= high_shifted[COEF_BITS-1:0];
      end_low_node_reg <= emit_low_node;
    end
  end

  // write back as the beat leaves
  wire leave = advance && valid_reg[LANE_LATENCY+1];
  wire predict = end_kind_reg[KIND_PREDICT];
  wire real_row = end_kind_reg[KIND_REAL];

  assign even_we = leave && real_row && (end_kind_reg[KIND_EVEN_IN] || predict);
  assign odd_we = leave && ((predict && end_kind_reg[KIND_EMIT_HIGH]) || (real_row && end_kind_reg[KIND_ODD]));
  assign high_we = leave && predict && !end_kind_reg[KIND_FINAL];
  assign high2_we = leave && predict && end_kind_reg[KIND_EMIT_HIGH];

  assign out_valid = leave && (end_kind_reg[KIND_EMIT_HIGH] || end_kind_reg[KIND_EMIT_LOW]);
  assign out_odd = end_kind_reg[KIND_EMIT_LOW];
  assign out_row = end_row_reg;
  assign out_word = end_word_reg;
  assign out_last = end_kind_reg[KIND_LAST];
  assign out_low = end_low_reg;
  assign out_high = end_high_reg;
  assign out_low_node = end_low_node_reg;

  assign busy = active_reg || pipe_busy;

  wire unused = &{1'b0, issue_row[ROW_BITS-1:5], low_shifted[NODE_BITS-1:COEF_BITS],
                  high_shifted[NODE_BITS-1:COEF_BITS]};

endmodule
