module icu_coef_store_chk #(
    parameter LANES = 4,
    parameter ADDR_BITS = 12
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [LANES*ADDR_BITS-1:0] cr_addr,
    input logic [1:0] wr_en,
    input logic wr_buf,
    input logic [3:0] wr_bank,
    input logic [LANES-1:0] cr_en,
    input logic cr_buf,
    input logic [LANES-1:0] cr_corr,
    input logic [LANES-1:0] cr_uncorr
);

  // a RAM is either written or read in one cycle
  logic [LANES-1:0] collision;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      collision[lane] = cr_en[lane] && (cr_buf == wr_buf) &&
          ((wr_en[0] && wr_bank[1:0] == lane[1:0]) || (wr_en[1] && wr_bank[3:2] == lane[1:0]));
    end
  end

  no_read_write_collision: assert property (@(posedge clk) disable iff (!rst_n) collision == '0);
  write_banks_differ: assert property (@(posedge clk) disable iff (!rst_n)
      wr_en == 2'b11 |-> wr_bank[1:0] != wr_bank[3:2]);
  write_bank_exists_0: assert property (@(posedge clk) disable iff (!rst_n)
      wr_en[0] |-> int'(wr_bank[1:0]) < LANES);
  write_bank_exists_1: assert property (@(posedge clk) disable iff (!rst_n)
      wr_en[1] |-> int'(wr_bank[3:2]) < LANES);

  // error flags only answer reads
  corr_after_read: assert property (@(posedge clk) disable iff (!rst_n)
      ##3 (cr_corr | cr_uncorr) != '0 |-> ($past(cr_en, 3) & (cr_corr | cr_uncorr)) == (cr_corr | cr_uncorr));
  flags_exclusive: assert property (@(posedge clk) disable iff (!rst_n) (cr_corr & cr_uncorr) == '0);

  // between clears a bank reports a corrected word once, and at most four words
  localparam COUNTED_WORDS = 4;
  logic [LANES*ADDR_BITS-1:0] read_addr_1;
  logic [LANES*ADDR_BITS-1:0] read_addr_2;
  logic [LANES*ADDR_BITS-1:0] read_addr_3;
  logic [ADDR_BITS-1:0] reported[LANES][COUNTED_WORDS];
  int unsigned reported_count[LANES];
  logic [LANES-1:0] repeated_report;
  logic [LANES-1:0] extra_report;

  always_ff @(posedge clk) begin
    read_addr_1 <= cr_addr;
    read_addr_2 <= read_addr_1;
    read_addr_3 <= read_addr_2;
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      repeated_report[lane] = 1'b0;
      extra_report[lane] = cr_corr[lane] && (reported_count[lane] >= COUNTED_WORDS);
      for (int entry = 0; entry < COUNTED_WORDS; entry++) begin
        if (cr_corr[lane] && (entry < reported_count[lane]) &&
            (reported[lane][entry] == read_addr_3[lane*ADDR_BITS+:ADDR_BITS]))
          repeated_report[lane] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (!rst_n || clear) begin
        reported_count[lane] <= 0;
      end else if (cr_corr[lane] && reported_count[lane] < COUNTED_WORDS) begin
        reported[lane][reported_count[lane]] <= read_addr_3[lane*ADDR_BITS+:ADDR_BITS];
        reported_count[lane] <= reported_count[lane] + 1;
      end
    end
  end

  corrected_word_once: assert property (@(posedge clk) disable iff (!rst_n) repeated_report == '0);
  corrected_words_bounded: assert property (@(posedge clk) disable iff (!rst_n) extra_report == '0);

endmodule

bind icu_coef_store icu_coef_store_chk #(
    .LANES(LANES),
    .ADDR_BITS(ADDR_BITS)
) u_coef_store_chk (.*);
