// vertical 9/7 synthesis over the rows of one region, line based; each
// input word carries one low-band row word and one high-band row word
module icu_inv97_col #(
    parameter LEVEL = 1,
    parameter MAX_COLUMNS = 2048,
    parameter NODE_BITS = 31,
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

    input  wire                   in_valid,
    output wire                   in_take,
    input  wire [2*NODE_BITS-1:0] in_low_row,
    input  wire [2*NODE_BITS-1:0] in_high_row,

    input  wire                   hold,
    output wire                   out_valid,
    output wire                   out_first,
    output wire                   out_last,
    output wire [2*NODE_BITS-1:0] out_data,

    output wire busy,

    output wire                   buffer_re,
    output wire [  ADDR_BITS-1:0] buffer_raddr,
    input  wire [5*PAIR_BITS-1:0] buffer_rdata,
    output wire [            4:0] buffer_we,
    output wire [  ADDR_BITS-1:0] buffer_waddr,
    output wire [5*PAIR_BITS-1:0] buffer_wdata
);

  localparam LANE_LATENCY = 18;
  localparam [ROW_BITS-1:0] TWO = 2;

  wire advance = !hold;

  // pass sequencer: passes 0 and 1 take the first two band rows, then each
  // even pass makes an even and an odd row (taking one more band row until
  // the last two) and emits the even row, and each odd pass emits the odd row
  reg active_reg;
  reg [ROW_BITS-1:0] pass_reg;
  reg [WORD_BITS-1:0] word_reg;
  reg [LANE_LATENCY+1:0] valid_reg;

  wire pipe_busy = |valid_reg;
  wire pass_zero = (pass_reg == {ROW_BITS{1'b0}});
  wire pass_one = (pass_reg == {{(ROW_BITS - 1) {1'b0}}, 1'b1});
  wire pass_odd = pass_reg[0];
  wire pass_late = (pass_reg >= {{(ROW_BITS - 2) {1'b0}}, 2'd2});
  wire pass_consume = pass_zero || pass_one || (!pass_odd && pass_late && (pass_reg + TWO < cfg_rows));
  wire last_word = (word_reg == cfg_words - 1'b1);
  // a word is read again by the next pass cfg_words issues later, so the
  // beat that writes it back must have left before then
  reg [WORD_BITS-1:0] inflight_reg;
  wire retire = advance && valid_reg[LANE_LATENCY+1];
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
        if (pass_reg == cfg_rows + 1'b1) active_reg <= 1'b0;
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
  localparam KIND_ONLY_LOW = 0;
  localparam KIND_FIRST_EVEN = 1;
  localparam KIND_EDGE = 2;
  localparam KIND_FINAL = 3;
  localparam KIND_COMPUTE = 4;
  localparam KIND_EMIT_EVEN = 5;
  localparam KIND_EMIT_ODD = 6;
  localparam KIND_FIRST_WORD = 7;
  localparam KIND_LAST_WORD = 8;
  localparam KIND_BITS = 9;

  wire [KIND_BITS-1:0] issue_kind;
  assign issue_kind[KIND_ONLY_LOW] = pass_zero;
  assign issue_kind[KIND_FIRST_EVEN] = pass_one;
  assign issue_kind[KIND_EDGE] = (pass_reg + TWO == cfg_rows);
  assign issue_kind[KIND_FINAL] = (pass_reg == cfg_rows);
  assign issue_kind[KIND_COMPUTE] = pass_one || (!pass_odd && pass_late && (pass_reg < cfg_rows));
  assign issue_kind[KIND_EMIT_EVEN] = !pass_odd && pass_late;
  assign issue_kind[KIND_EMIT_ODD] = pass_odd && pass_late;
  assign issue_kind[KIND_FIRST_WORD] = (word_reg == {WORD_BITS{1'b0}});
  assign issue_kind[KIND_LAST_WORD] = last_word;

  reg [KIND_BITS-1:0] v1_kind_reg;
  reg [ADDR_BITS-1:0] v1_addr_reg;
  reg [PAIR_BITS-1:0] v1_low_reg;
  reg [PAIR_BITS-1:0] v1_high_reg;

  always @(posedge clk) begin
    if (advance) begin
      v1_kind_reg <= issue_kind;
      v1_addr_reg <= word_reg[ADDR_BITS-1:0];
      v1_low_reg  <= in_low_row;
      v1_high_reg <= in_high_row;
    end
  end

  // line buffers: low1 and high2 of the band row above, high1 and even of
  // the row pair above, and the odd row waiting for its pass
  wire [PAIR_BITS-1:0] low1_rdata;
  wire [PAIR_BITS-1:0] high2_rdata;
  wire [PAIR_BITS-1:0] high1_rdata;
  wire [PAIR_BITS-1:0] even_rdata;
  wire [PAIR_BITS-1:0] odd_rdata;
  wire low_we;
  wire pair_we;
  wire odd_we;
  reg [ADDR_BITS-1:0] end_addr_reg;
  reg [PAIR_BITS-1:0] end_low1_reg;
  reg [PAIR_BITS-1:0] end_high2_reg;
  reg [PAIR_BITS-1:0] end_high1_reg;
  reg [PAIR_BITS-1:0] end_even_reg;
  reg [PAIR_BITS-1:0] end_odd_reg;
  wire [ADDR_BITS-1:0] read_addr = word_reg[ADDR_BITS-1:0];

  assign buffer_re = issue;
  assign buffer_raddr = read_addr;
  assign {odd_rdata, even_rdata, high1_rdata, high2_rdata, low1_rdata} = buffer_rdata;
  assign buffer_we = {odd_we, pair_we, pair_we, low_we, low_we};
  assign buffer_waddr = end_addr_reg;
  assign buffer_wdata = {end_odd_reg, end_even_reg, end_high1_reg, end_high2_reg, end_low1_reg};

  // beat fields and the rows to emit ride alongside the lanes
  wire [KIND_BITS-1:0] lane_kind;
  wire [ADDR_BITS-1:0] lane_addr;
  wire [PAIR_BITS-1:0] lane_even_above;
  wire [PAIR_BITS-1:0] lane_odd_above;

  icu_dwt_delay #(
      .WIDTH(KIND_BITS + ADDR_BITS + 2 * PAIR_BITS),
      .DEPTH(LANE_LATENCY)
  ) u_fields (
      .clk     (clk),
      .advance (advance),
      .in_data ({v1_kind_reg, v1_addr_reg, even_rdata, odd_rdata}),
      .out_data({lane_kind, lane_addr, lane_even_above, lane_odd_above})
  );

  wire [PAIR_BITS-1:0] lane_low1;
  wire [PAIR_BITS-1:0] lane_high2;
  wire [PAIR_BITS-1:0] lane_high1;
  wire [PAIR_BITS-1:0] lane_even;
  wire [PAIR_BITS-1:0] lane_odd;

  genvar column;
  generate
    for (column = 0; column < 2; column = column + 1) begin : g_column
      icu_inv97_lane #(
          .NODE_BITS  (NODE_BITS),
          .HIGH_COLUMN(column)
      ) u_lane (
          .clk        (clk),
          .advance    (advance),
          .only_low   (v1_kind_reg[KIND_ONLY_LOW]),
          .first_even (v1_kind_reg[KIND_FIRST_EVEN]),
          .edge_pass  (v1_kind_reg[KIND_EDGE]),
          .final_pass (v1_kind_reg[KIND_FINAL]),
          .low_in     (v1_low_reg[column*NODE_BITS+:NODE_BITS]),
          .high_in    (v1_high_reg[column*NODE_BITS+:NODE_BITS]),
          .low1_above (low1_rdata[column*NODE_BITS+:NODE_BITS]),
          .high2_above(high2_rdata[column*NODE_BITS+:NODE_BITS]),
          .high1_above(high1_rdata[column*NODE_BITS+:NODE_BITS]),
          .even_above (even_rdata[column*NODE_BITS+:NODE_BITS]),
          .low1       (lane_low1[column*NODE_BITS+:NODE_BITS]),
          .high2      (lane_high2[column*NODE_BITS+:NODE_BITS]),
          .high1      (lane_high1[column*NODE_BITS+:NODE_BITS]),
          .even       (lane_even[column*NODE_BITS+:NODE_BITS]),
          .odd        (lane_odd[column*NODE_BITS+:NODE_BITS])
      );
    end
  endgenerate

  reg [KIND_BITS-1:0] end_kind_reg;
  reg [PAIR_BITS-1:0] end_out_reg;

  always @(posedge clk) begin
    if (advance) begin
      end_kind_reg  <= lane_kind;
      end_addr_reg  <= lane_addr;
      end_low1_reg  <= lane_low1;
      end_high2_reg <= lane_high2;
      end_high1_reg <= lane_high1;
      end_even_reg  <= lane_even;
      end_odd_reg   <= lane_odd;
      end_out_reg   <= lane_kind[KIND_EMIT_ODD] ? lane_odd_above : lane_even_above;
    end
  end

  // write back as the beat leaves
  wire leave = advance && valid_reg[LANE_LATENCY+1];

  assign low_we = leave && (end_kind_reg[KIND_ONLY_LOW] || end_kind_reg[KIND_COMPUTE]);
  assign pair_we = leave && end_kind_reg[KIND_COMPUTE];
  assign odd_we = leave && end_kind_reg[KIND_EMIT_EVEN];

  assign out_valid = leave && (end_kind_reg[KIND_EMIT_EVEN] || end_kind_reg[KIND_EMIT_ODD]);
  assign out_first = end_kind_reg[KIND_FIRST_WORD];
  assign out_last = end_kind_reg[KIND_LAST_WORD];
  assign out_data = end_out_reg;

  assign busy = active_reg || pipe_busy;

endmodule
