`include "icu_defs.vh"

module icu_inv_engine #(
    parameter MAX_COLUMNS = 2048,
    parameter SAMPLE_BITS = 16,
    parameter COEF_BITS = SAMPLE_BITS + 6,
    parameter NODE_BITS = SAMPLE_BITS + 15,
    parameter LL_BITS = SAMPLE_BITS + 9,
    parameter FIRST_LEVEL = 1,
    parameter CONTEXTS = 1,
    parameter CONTEXT_BITS = 2,
    parameter ISSUE_INTERVAL = 1,
    parameter BYPASS = 1
) (
    input wire clk,
    input wire rst_n,

    input wire                       start,
    input wire                       flush,
    input wire [`ICU_WIDTH_BITS-1:0] cfg_width,
    input wire [                2:0] cfg_levels,
    input wire                       cfg_filter,

    input  wire [            CONTEXTS-1:0] word_valid,
    output wire [            CONTEXTS-1:0] word_take,
    input  wire [CONTEXTS*4*COEF_BITS-1:0] word_data,

    input  wire [        CONTEXTS-1:0] low_valid,
    output wire [        CONTEXTS-1:0] low_take,
    input  wire [CONTEXTS*LL_BITS-1:0] low_data,

    input  wire [  CONTEXTS-1:0] pair_ok,
    output wire [2*CONTEXTS-1:0] need_rows,
    output wire [  CONTEXTS-1:0] need_room,

    output wire                    pair_start,
    output wire [CONTEXT_BITS-1:0] pair_context,
    output wire                    pair_emits,

    input  wire emit_credit,
    output wire emit_issue,

    output wire                    out_valid,
    output wire                    out_last,
    output wire [CONTEXT_BITS-1:0] out_context,
    output wire [ 2*NODE_BITS-1:0] out_data
);

  `include "icu_inv_kind.vh"

  localparam N = NODE_BITS;
  localparam KIND_BITS = 11;
  localparam PASS_BITS = 6;
  localparam WORD_BITS = `ICU_WIDTH_BITS - FIRST_LEVEL;
  localparam ADDR_BITS = $clog2(MAX_COLUMNS >> FIRST_LEVEL);
  localparam [PASS_BITS-1:0] TWO = 2;

  wire clear = flush || start;

  // segment configuration
  reg mode53_reg;
  reg [2:0] levels_reg;
  reg [CONTEXTS*WORD_BITS-1:0] words_reg;

  integer index;
  integer candidate;
  integer band;
  integer level_index;

  always @(posedge clk) begin
    if (start) begin
      mode53_reg <= !cfg_filter;
      levels_reg <= cfg_levels;
      for (index = 0; index < CONTEXTS; index = index + 1)
      words_reg[index*WORD_BITS+:WORD_BITS] <= cfg_width[`ICU_WIDTH_BITS-1:FIRST_LEVEL] >> index;
    end
  end

  // level contexts
  reg [CONTEXTS*PASS_BITS-1:0] pass_reg;
  reg [CONTEXTS-1:0] active_reg;
  wire [CONTEXTS-1:0] top;

  genvar slot;
  generate
    for (slot = 0; slot < CONTEXTS; slot = slot + 1) begin : g_context
      localparam [PASS_BITS-1:0] ROWS = `ICU_SEG_ROWS >> (FIRST_LEVEL + slot - 1);
      wire [PASS_BITS-1:0] pass = pass_reg[slot*PASS_BITS+:PASS_BITS];
      assign top[slot] = (levels_reg == FIRST_LEVEL + slot);
      assign need_rows[2*slot+:2] = (pass == {PASS_BITS{1'b0}}) ? 2'd2 : (pass + TWO < ROWS) ? 2'd1 : 2'd0;
      assign need_room[slot] = (pass >= 2);
    end
  endgenerate

  // pair and word sequencer
  reg running_reg;
  reg [CONTEXT_BITS-1:0] current_reg;
  reg [WORD_BITS-1:0] word_reg;
  reg wait_reg;

  wire [PASS_BITS-1:0] pass = pass_reg[current_reg*PASS_BITS+:PASS_BITS];
  wire [WORD_BITS-1:0] words = words_reg[current_reg*WORD_BITS+:WORD_BITS];
  wire [PASS_BITS-1:0] rows = `ICU_SEG_ROWS >> (FIRST_LEVEL + current_reg - 1);
  wire current_top = top[current_reg];

  wire pass_zero = (pass == {PASS_BITS{1'b0}});
  wire pass_one = (pass == {{(PASS_BITS - 1) {1'b0}}, 1'b1});
  wire pass_odd = pass[0];
  wire pass_late = (pass >= 2);
  wire pass_compute = pass_one || (!pass_odd && pass_late && (pass < rows));
  wire consume = pass_zero || pass_one || (!pass_odd && pass_late && (pass + TWO < rows));
  wire emit = pass_late;
  wire last_word = (word_reg == words - 1'b1);
  wire last_pass = (pass == rows + 1'b1);

  wire inputs_ready = !consume || (word_valid[current_reg] && (current_top || low_valid[current_reg]));
  wire issue = running_reg && !wait_reg && inputs_ready && (!emit || emit_credit);

  // next pair, finest level first
  reg [CONTEXT_BITS-1:0] pick;
  reg pick_valid;

  always @(*) begin
    pick = {CONTEXT_BITS{1'b0}};
    pick_valid = 1'b0;
    for (candidate = CONTEXTS - 1; candidate >= 0; candidate = candidate - 1) begin
      if (active_reg[candidate] && pair_ok[candidate]) begin
        pick = candidate[CONTEXT_BITS-1:0];
        pick_valid = 1'b1;
      end
    end
  end

  wire begin_pair = !running_reg && pick_valid;
  // a single level runs its passes back to back
  wire pair_end = issue && last_word && (pass_odd || last_pass) && (CONTEXTS > 1 || last_pass);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      running_reg <= 1'b0;
      current_reg <= {CONTEXT_BITS{1'b0}};
      word_reg <= {WORD_BITS{1'b0}};
      wait_reg <= 1'b0;
      pass_reg <= {(CONTEXTS * PASS_BITS) {1'b0}};
      active_reg <= {CONTEXTS{1'b0}};
    end else if (start) begin
      running_reg <= 1'b0;
      word_reg <= {WORD_BITS{1'b0}};
      wait_reg <= 1'b0;
      pass_reg <= {(CONTEXTS * PASS_BITS) {1'b0}};
      for (level_index = 0; level_index < CONTEXTS; level_index = level_index + 1)
      active_reg[level_index] <= ({1'b0, cfg_levels} >= FIRST_LEVEL[3:0] + level_index[3:0]);
    end else begin
      if (begin_pair) begin
        running_reg <= 1'b1;
        current_reg <= pick;
        word_reg <= {WORD_BITS{1'b0}};
      end else if (pair_end) begin
        running_reg <= 1'b0;
      end
      if (ISSUE_INTERVAL > 1) wait_reg <= issue;
      if (issue) begin
        if (last_word) begin
          word_reg <= {WORD_BITS{1'b0}};
          pass_reg[current_reg*PASS_BITS+:PASS_BITS] <= pass + 1'b1;
          if (last_pass) active_reg[current_reg] <= 1'b0;
        end else begin
          word_reg <= word_reg + 1'b1;
        end
      end
    end
  end

  assign pair_start = begin_pair;
  assign pair_context = pick;
  assign pair_emits = need_room[pick];

  assign word_take = (issue && consume) ? ({{(CONTEXTS - 1) {1'b0}}, 1'b1} << current_reg) : {CONTEXTS{1'b0}};
  assign low_take = (issue && consume && !current_top) ? ({{(CONTEXTS - 1) {1'b0}}, 1'b1} << current_reg) :
      {CONTEXTS{1'b0}};
  assign emit_issue = issue && emit;

  // beat kind
  wire [KIND_BITS-1:0] kind;
  assign kind[KIND_ONLY_LOW] = pass_zero;
  assign kind[KIND_FIRST_EVEN] = pass_one;
  assign kind[KIND_EDGE] = (pass + TWO == rows);
  assign kind[KIND_FINAL] = (pass == rows);
  assign kind[KIND_WRITE_LOW] = pass_zero || pass_compute;
  assign kind[KIND_WRITE_PAIR] = pass_compute;
  assign kind[KIND_WRITE_ODD] = !pass_odd && pass_late;
  assign kind[KIND_EMIT_EVEN] = !pass_odd && pass_late;
  assign kind[KIND_EMIT_ODD] = pass_odd && pass_late;
  assign kind[KIND_FIRST_WORD] = (word_reg == {WORD_BITS{1'b0}});
  assign kind[KIND_LAST_WORD] = last_word;

  // coefficients to nodes: 9/7 details by 9 - level bits, the top LL by 8 - L
  wire [4*COEF_BITS-1:0] word = word_data[current_reg*4*COEF_BITS+:4*COEF_BITS];
  wire [LL_BITS-1:0] low_region = low_data[current_reg*LL_BITS+:LL_BITS];
  wire [3:0] level = FIRST_LEVEL[3:0] + {{(4 - CONTEXT_BITS) {1'b0}}, current_reg};
  wire [3:0] detail_shift = mode53_reg ? 4'd0 : 4'd9 - level;
  wire [3:0] top_shift = mode53_reg ? 4'd0 : 4'd8 - {1'b0, levels_reg};
  reg [4*N-1:0] nodes;

  always @(*) begin
    for (band = 0; band < 4; band = band + 1)
    nodes[band*N+:N] = {{(N - COEF_BITS) {word[(band+1)*COEF_BITS-1]}}, word[band*COEF_BITS+:COEF_BITS]} <<
          ((band == 0) ? top_shift : detail_shift);
  end

  wire [N-1:0] node_ll = current_top ? nodes[0+:N] : {{(N - LL_BITS) {low_region[LL_BITS-1]}}, low_region};
  wire [N-1:0] node_hl = nodes[N+:N];
  wire [N-1:0] node_lh = nodes[2*N+:N];
  wire [N-1:0] node_hh = nodes[3*N+:N];

  // vertical then horizontal
  wire col_valid;
  wire [CONTEXT_BITS-1:0] col_context;
  wire col_first;
  wire col_last;
  wire [2*N-1:0] col_data;

  icu_inv_col #(
      .NODE_BITS   (N),
      .MAX_COLUMNS (MAX_COLUMNS),
      .FIRST_LEVEL (FIRST_LEVEL),
      .CONTEXTS    (CONTEXTS),
      .CONTEXT_BITS(CONTEXT_BITS),
      .ADDR_BITS   (ADDR_BITS),
      .KIND_BITS   (KIND_BITS),
      .BYPASS      (BYPASS),
      .SERIAL      (ISSUE_INTERVAL > 1)
  ) u_col (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .mode53       (mode53_reg),
      .issue_valid  (issue),
      .issue_context(current_reg),
      .issue_addr   (word_reg[ADDR_BITS-1:0]),
      .issue_kind   (kind),
      .issue_low    ({node_hl, node_ll}),
      .issue_high   ({node_hh, node_lh}),
      .out_valid    (col_valid),
      .out_context  (col_context),
      .out_first    (col_first),
      .out_last     (col_last),
      .out_data     (col_data)
  );

  icu_inv_row #(
      .NODE_BITS(N),
      .TAG_BITS (CONTEXT_BITS)
  ) u_row (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .mode53   (mode53_reg),
      .in_valid (col_valid),
      .in_first (col_first),
      .in_last  (col_last),
      .in_tag   (col_context),
      .in_data  (col_data),
      .out_valid(out_valid),
      .out_last (out_last),
      .out_tag  (out_context),
      .out_data (out_data)
  );

  wire unused_width = &{1'b0, cfg_width[FIRST_LEVEL-1:0]};

endmodule
