module icu_inv53_level_chk #(
    parameter OUT_LANES = 1,
    parameter COEF_BITS = 22
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic start,
    input logic cfg_top,
    input logic low_valid,
    input logic low_ready,
    input logic [COEF_BITS-1:0] low_data,
    input logic col_valid,
    input logic row_ready,
    input logic out_valid,
    input logic out_ready,
    input logic [OUT_LANES*COEF_BITS-1:0] out_data
);

  // low band from the coarser level
  low_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush || start)
      low_valid && !low_ready |=> low_valid);
  low_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush || start)
      low_valid && !low_ready |=> $stable(
      low_data
  ));
  low_unused_at_top :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_top |-> !low_ready);

  // column words leave only into a row stage that takes them
  col_into_row :
  assert property (@(posedge clk) disable iff (!rst_n) col_valid |-> row_ready);

  // samples out
  out_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush || start)
      out_valid && !out_ready |=> out_valid);
  out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush || start)
      out_valid && !out_ready |=> $stable(
      out_data
  ));

endmodule

bind icu_inv53_level icu_inv53_level_chk #(
    .OUT_LANES(OUT_LANES),
    .COEF_BITS(COEF_BITS)
) u_chk (.*);
