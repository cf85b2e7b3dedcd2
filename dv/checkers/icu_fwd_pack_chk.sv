module icu_fwd_pack_chk #(
    parameter LANES = 2,
    parameter COEF_BITS = 22
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic start,
    input logic hold,
    input logic in_valid,
    input logic entry_push,
    input logic entry_ready,
    input logic push_low,
    input logic low_in_ready,
    input logic beat_valid,
    input logic beat_ready,
    input logic [1:0] beat_band,
    input logic [4:0] beat_row,
    input logic [10:0] beat_col,
    input logic [LANES-1:0] beat_mask,
    input logic [LANES*COEF_BITS-1:0] beat_data
);

  // the column pipeline only moves when both queues have room
  no_word_on_hold :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> !in_valid);
  entry_room :
  assert property (@(posedge clk) disable iff (!rst_n) entry_push |-> entry_ready);
  low_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_low |-> low_in_ready);

  // beat handshake
  beat_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush || start)
      beat_valid && !beat_ready |=> beat_valid);
  beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush || start)
      beat_valid && !beat_ready |=> $stable(
      {beat_band, beat_row, beat_col, beat_mask, beat_data}
  ));

endmodule

bind icu_fwd_pack icu_fwd_pack_chk #(
    .LANES(LANES),
    .COEF_BITS(COEF_BITS)
) u_chk (.*);
