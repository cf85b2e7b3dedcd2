`include "icu_defs.vh"

module icu_inv_fetch #(
    parameter LEVEL = 1,
    parameter MAX_COLUMNS = 2048,
    parameter SAMPLE_BITS = 16,
    parameter COEF_BITS = SAMPLE_BITS + 6,
    // an even band row reads 1.5 quads a word; the words fetched while the
    // level emits a row without input cover that deficit
    parameter DEPTH = ((MAX_COLUMNS >> (LEVEL + 1)) < 8) ? 8 : (MAX_COLUMNS >> (LEVEL + 1))
) (
    input wire clk,
    input wire rst_n,

    input wire                       start,
    input wire                       flush,
    input wire [`ICU_WIDTH_BITS-1:0] cfg_width,
    input wire                       cfg_top,
    input wire                       cfg_filter,
    input wire                       cfg_bits16,

    output wire        req_valid,
    input  wire        req_grant,
    output wire [ 1:0] req_band,
    output wire [ 4:0] req_qrow,
    output wire [10:0] req_qcol,

    input wire                   ret_valid,
    input wire [4*COEF_BITS-1:0] ret_quad,

    output wire                   word_valid,
    input  wire                   word_take,
    output wire [4*COEF_BITS-1:0] word_data
);

  localparam COUNT_BITS = $clog2(DEPTH + 1);
  localparam [COUNT_BITS:0] DEPTH_LIMIT = DEPTH[COUNT_BITS:0];
  localparam [4:0] ROWS = 5'd16 >> (LEVEL - 1);
  localparam BAND_HL = 2'd1;
  localparam BAND_HH = 2'd3;
  localparam CACHE_DEPTH = MAX_COLUMNS >> (LEVEL + 1);
  localparam ADDR_BITS = (CACHE_DEPTH > 1) ? $clog2(CACHE_DEPTH) : 1;
  localparam CACHE_BITS = 6 * COEF_BITS;

  // quad columns per band row: one per word pair below the top level, one
  // per word at the top
  wire [`ICU_WIDTH_BITS-1:0] top_cols = cfg_width >> LEVEL;
  wire [`ICU_WIDTH_BITS-1:0] pair_cols = cfg_width >> (LEVEL + 1);
  wire [10:0] cols = cfg_top ? top_cols[10:0] : pair_cols[10:0];
  wire unused_cols = &{1'b0, top_cols[`ICU_WIDTH_BITS-1], pair_cols[`ICU_WIDTH_BITS-1]};

  // request sequencer; below the top level an even band row reads the
  // buffer and keeps the odd row of each quad for the next band row
  reg active_reg;
  reg [4:0] row_reg;
  reg [10:0] col_reg;
  reg [1:0] band_reg;
  reg [COUNT_BITS-1:0] reserved_reg;
  reg [3:0] outstanding_reg;
  reg cache_pace_reg;
  wire [COUNT_BITS-1:0] fifo_count;
  wire push;

  wire from_cache = !cfg_top && row_reg[0];
  wire [COUNT_BITS:0] committed = {1'b0, fifo_count} + {1'b0, reserved_reg};
  wire opens_words = cfg_top || from_cache || (band_reg == BAND_HL);
  wire [COUNT_BITS:0] need = cfg_top ? 1 : 2;
  wire credit = !opens_words || (committed + need <= DEPTH_LIMIT);
  // the cached row is read only once every quad of the row above is back,
  // at most every other cycle because each read gives two words
  wire cache_ok = !cache_pace_reg && ((col_reg != 11'd0) || (outstanding_reg == 4'd0));
  wire cache_read = active_reg && from_cache && credit && cache_ok;

  assign req_valid = active_reg && !from_cache && credit;
  assign req_band  = cfg_top ? `ICU_BAND_LL : band_reg;
  assign req_qrow  = cfg_top ? row_reg : {1'b0, row_reg[4:1]};
  assign req_qcol  = col_reg;

  wire granted = req_valid && req_grant;
  wire step = granted || cache_read;
  wire last_band = cfg_top || from_cache || (band_reg == BAND_HH);
  wire last_col = (col_reg == cols - 1'b1);
  wire last_row = (row_reg == ROWS - 1'b1);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      active_reg <= 1'b0;
      row_reg <= 5'd0;
      col_reg <= 11'd0;
      band_reg <= BAND_HL;
    end else if (start) begin
      active_reg <= 1'b1;
      row_reg <= 5'd0;
      col_reg <= 11'd0;
      band_reg <= BAND_HL;
    end else if (step) begin
      if (!last_band) begin
        band_reg <= band_reg + 1'b1;
      end else begin
        band_reg <= BAND_HL;
        if (!last_col) begin
          col_reg <= col_reg + 1'b1;
        end else begin
          col_reg <= 11'd0;
          row_reg <= row_reg + 1'b1;
          if (last_row) active_reg <= 1'b0;
        end
      end
    end
  end

  wire [COUNT_BITS-1:0] opened = ((granted || cache_read) && opens_words) ? need[COUNT_BITS-1:0] :
      {COUNT_BITS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      reserved_reg <= {COUNT_BITS{1'b0}};
      outstanding_reg <= 4'd0;
      cache_pace_reg <= 1'b0;
    end else begin
      reserved_reg <= reserved_reg + opened - {{(COUNT_BITS - 1) {1'b0}}, push};
      outstanding_reg <= outstanding_reg + {3'd0, granted} - {3'd0, ret_valid};
      cache_pace_reg <= cache_read;
    end
  end

  // collector: buffer returns come back in request order
  reg  [            1:0] ret_band_reg;
  reg                    second_valid_reg;
  reg  [2*COEF_BITS-1:0] first_part_reg;
  reg  [2*COEF_BITS-1:0] second_part_reg;
  reg  [3*COEF_BITS-1:0] second_word_reg;
  reg                    cache_valid_reg;
  reg  [  ADDR_BITS-1:0] write_col_reg;

  wire                   ret_last_band = (ret_band_reg == BAND_HH);

  // coefficient saturation, B + level magnitude bits for 9/7; for 5/3 B + 1
  // for the top LL and for HL1 and LH1, B + 2 elsewhere
  wire [            4:0] sample_bits = cfg_bits16 ? 5'd16 : 5'd12;
  wire [4*COEF_BITS-1:0] limited;
  genvar node;
  generate
    for (node = 0; node < 4; node = node + 1) begin : g_limit
      wire top_narrow = (node == 0) || (LEVEL == 1 && node != 3);
      wire detail_narrow = (LEVEL == 1) && !ret_last_band;
      wire narrow = cfg_top ? top_narrow : detail_narrow;
      wire [4:0] magnitude_bits = cfg_filter ? sample_bits + LEVEL[4:0] : sample_bits + (narrow ? 5'd1 : 5'd2);

      icu_dwt_sat #(
          .VALUE_BITS(COEF_BITS)
      ) u_sat (
          .magnitude_bits(magnitude_bits),
          .in_value      (ret_quad[node*COEF_BITS+:COEF_BITS]),
          .out_value     (limited[node*COEF_BITS+:COEF_BITS])
      );
    end
  endgenerate

  wire [ COEF_BITS-1:0] node_0 = limited[0+:COEF_BITS];
  wire [ COEF_BITS-1:0] node_1 = limited[COEF_BITS+:COEF_BITS];
  wire [ COEF_BITS-1:0] node_2 = limited[2*COEF_BITS+:COEF_BITS];
  wire [ COEF_BITS-1:0] node_3 = limited[3*COEF_BITS+:COEF_BITS];
  wire [CACHE_BITS-1:0] cache_rdata;

  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      ret_band_reg <= BAND_HL;
      second_valid_reg <= 1'b0;
      cache_valid_reg <= 1'b0;
      write_col_reg <= {ADDR_BITS{1'b0}};
    end else begin
      second_valid_reg <= (ret_valid && !cfg_top && ret_last_band) || cache_valid_reg;
      cache_valid_reg  <= cache_read;
      if (ret_valid && !cfg_top) begin
        ret_band_reg <= ret_last_band ? BAND_HL : ret_band_reg + 1'b1;
        if (ret_last_band)
          write_col_reg <= (write_col_reg == cols[ADDR_BITS-1:0] - 1'b1) ?
            {ADDR_BITS{1'b0}} : write_col_reg + 1'b1;
      end
    end
  end

  // the HL and LH parts wait for the HH quad of the same column pair
  always @(posedge clk) begin
    if (ret_valid) begin
      if (ret_band_reg == BAND_HL) begin
        first_part_reg[0+:COEF_BITS]  <= node_0;
        second_part_reg[0+:COEF_BITS] <= node_1;
      end
      if (ret_band_reg == 2'd2) begin
        first_part_reg[COEF_BITS+:COEF_BITS]  <= node_0;
        second_part_reg[COEF_BITS+:COEF_BITS] <= node_1;
      end
    end
    if (ret_valid && ret_last_band) second_word_reg <= {node_1, second_part_reg};
    else if (cache_valid_reg) second_word_reg <= cache_rdata[3*COEF_BITS+:3*COEF_BITS];
  end

  // odd band row of each quad: {HH, LH, HL} right column, then left column
  reg  [2*COEF_BITS-1:0] upper_first_reg;
  reg  [2*COEF_BITS-1:0] upper_second_reg;
  wire                   cache_we = ret_valid && !cfg_top && ret_last_band;
  wire [ CACHE_BITS-1:0] cache_wdata = {node_3, upper_second_reg, node_2, upper_first_reg};

  always @(posedge clk) begin
    if (ret_valid && ret_band_reg == BAND_HL) begin
      upper_first_reg[0+:COEF_BITS]  <= node_2;
      upper_second_reg[0+:COEF_BITS] <= node_3;
    end
    if (ret_valid && ret_band_reg == 2'd2) begin
      upper_first_reg[COEF_BITS+:COEF_BITS]  <= node_2;
      upper_second_reg[COEF_BITS+:COEF_BITS] <= node_3;
    end
  end

  icu_ram_1r1w #(
      .DEPTH(CACHE_DEPTH),
      .WIDTH(CACHE_BITS)
  ) u_cache (
      .clk  (clk),
      .re   (cache_read),
      .raddr(col_reg[ADDR_BITS-1:0]),
      .rdata(cache_rdata),
      .we   (cache_we),
      .waddr(write_col_reg),
      .wdata(cache_wdata)
  );

  // word: {HH, LH, HL, LL}; LL below the top level comes from the coarser level
  reg [4*COEF_BITS-1:0] word_in;

  always @(*) begin
    if (cfg_top) word_in = limited;
    else if (second_valid_reg) word_in = {second_word_reg, {COEF_BITS{1'b0}}};
    else if (cache_valid_reg) word_in = {cache_rdata[0+:3*COEF_BITS], {COEF_BITS{1'b0}}};
    else word_in = {node_0, first_part_reg, {COEF_BITS{1'b0}}};
  end

  assign push = cfg_top ? ret_valid : (second_valid_reg || cache_valid_reg || (ret_valid && ret_last_band));

  wire fifo_ready;

  generate
    if (DEPTH * 4 * COEF_BITS > 1024) begin : g_ram_words
      icu_fifo_ram #(
          .WIDTH(4 * COEF_BITS),
          .DEPTH(DEPTH)
      ) u_words (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (flush || start),
          .in_valid (push),
          .in_ready (fifo_ready),
          .in_data  (word_in),
          .out_valid(word_valid),
          .out_ready(word_take),
          .out_data (word_data),
          .count    (fifo_count)
      );
    end else begin : g_flop_words
      icu_fifo #(
          .WIDTH(4 * COEF_BITS),
          .DEPTH(DEPTH)
      ) u_words (
          .clk      (clk),
          .rst_n    (rst_n),
          .flush    (flush || start),
          .in_valid (push),
          .in_ready (fifo_ready),
          .in_data  (word_in),
          .out_valid(word_valid),
          .out_ready(word_take),
          .out_data (word_data),
          .count    (fifo_count)
      );
    end
  endgenerate

  wire unused_ready = &{1'b0, fifo_ready};

endmodule
