module icu_dec_update_chk #(
    parameter ADDR_BITS = 12
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire yl_rd_en,
    input wire [ADDR_BITS-1:0] yl_rd_addr,
    input wire [ADDR_BITS-1:0] yl_wr_addr,
    input wire [4:0] valid_reg,
    input wire yl_wr_en,
    input wire busy,
    input wire op_valid
);

  // every update reads once and writes once, five clocks apart
  assert property (@(posedge clk) disable iff (!rst_n || flush) valid_reg[0] |-> ##5 yl_wr_en);
  assert property (@(posedge clk) disable iff (!rst_n || flush) yl_rd_en |-> valid_reg[0]);
  assert property (@(posedge clk) disable iff (!rst_n || flush) op_valid |=> busy);

  // nothing reaches the store in a flush clock, as its buffer select may move on at the next edge
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !yl_rd_en && !yl_wr_en);

  // every quad read from the buffer is written back, so an error found here is gone from the buffer
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      yl_rd_en |-> ##5 yl_wr_en && yl_wr_addr == $past(yl_rd_addr, 5));

endmodule

bind icu_dec_update icu_dec_update_chk #(
    .ADDR_BITS(ADDR_BITS)
) u_dec_update_chk (.*);
