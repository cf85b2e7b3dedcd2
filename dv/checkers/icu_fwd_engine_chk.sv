module icu_fwd_engine_chk #(
    parameter FIRST_LEVEL = 1,
    parameter LAST_LEVEL = 1,
    parameter IN_LANES = 1,
    parameter NODE_BITS = 29
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic start,
    input logic in_valid,
    input logic in_ready,
    input logic [IN_LANES*NODE_BITS-1:0] in_data,
    input logic low_valid,
    input logic low_ready,
    input logic [NODE_BITS-1:0] low_data,
    input logic pack_low_valid,
    input logic pack_low_ready,
    input logic [2:0] pack_low_level,
    input logic unit_busy_reg,
    input logic unit_tail_reg,
    input logic row_busy,
    input logic row_valid,
    input logic row_take,
    input logic busy
);

  // samples or low-low rows from the finer engine
  in_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush || start)
      in_valid && !in_ready |=> in_valid);
  in_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush || start)
      in_valid && !in_ready |=> $stable(
      in_data
  ));

  // low-low rows to the coarser engine
  low_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush || start)
      low_valid && !low_ready |=> low_valid);
  low_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush || start)
      low_valid && !low_ready |=> $stable(
      low_data
  ));

  // a low-low FIFO of this engine always has room, because an emitting pass
  // starts only after the row before it has been read out
  fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush || start)
      pack_low_valid && pack_low_level < LAST_LEVEL |-> pack_low_ready);

  // a tail pass runs with nothing in the row stages, so passes stay in order
  tail_alone :
  assert property (@(posedge clk) disable iff (!rst_n || flush || start)
      unit_busy_reg && unit_tail_reg |-> !row_busy && !row_valid);

  // a flush leaves the engine idle until the next start
  flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !busy);
  idle_until_start :
  assert property (@(posedge clk) disable iff (!rst_n) !busy && !start |=> !busy);

  // row words wait in the last row stage until the column stage takes them
  row_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush || start)
      row_valid && !row_take |=> row_valid);

endmodule

bind icu_fwd_engine icu_fwd_engine_chk #(
    .FIRST_LEVEL(FIRST_LEVEL),
    .LAST_LEVEL (LAST_LEVEL),
    .IN_LANES   (IN_LANES),
    .NODE_BITS  (NODE_BITS)
) u_chk (.*);
