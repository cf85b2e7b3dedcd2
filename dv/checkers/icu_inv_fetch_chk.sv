module icu_inv_fetch_chk (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic start,
    input logic cfg_top,
    input logic push,
    input logic word_valid,
    input logic fifo_ready,
    input logic ret_valid,
    input logic cache_read,
    input logic cache_valid_reg,
    input logic second_valid_reg,
    input logic ret_last_band,
    input logic [3:0] outstanding_reg,
    input logic [10:0] col_reg
);

  // words are pushed only into room reserved at request time
  push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> fifo_ready);

  // every return answers a request of this level
  return_expected :
  assert property (@(posedge clk) disable iff (!rst_n || flush || start)
      ret_valid |-> outstanding_reg != 4'd0);

  // the cached row is read after the row above is back, one read every other cycle
  cache_after_returns :
  assert property (@(posedge clk) disable iff (!rst_n || flush || start)
      cache_read && col_reg == 11'd0 |-> outstanding_reg == 4'd0 && !ret_valid);
  cache_paced :
  assert property (@(posedge clk) disable iff (!rst_n || flush || start)
      cache_read |=> !cache_read);
  cache_only_below_top :
  assert property (@(posedge clk) disable iff (!rst_n) cache_read |-> !cfg_top);

  // one push a cycle: a buffer return never meets a cached or second word
  single_source :
  assert property (@(posedge clk) disable iff (!rst_n || flush || start) !cfg_top |-> $onehot0(
      {second_valid_reg, cache_valid_reg, ret_valid && ret_last_band}
  ));

  // idle from a flush or a reset to the next start, so no word from before
  // either reaches the fifo or the engine
  reg idle_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) idle_reg <= 1'b1;
    else if (start) idle_reg <= 1'b0;
  end

  idle_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) idle_reg |-> !push && !word_valid);

endmodule

bind icu_inv_fetch icu_inv_fetch_chk u_chk (.*);
