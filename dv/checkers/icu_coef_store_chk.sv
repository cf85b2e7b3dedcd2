module icu_coef_store_chk #(
    parameter LANES = 4
) (
    input logic clk,
    input logic rst_n,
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

endmodule

bind icu_coef_store icu_coef_store_chk #(.LANES(LANES)) u_coef_store_chk (.*);
