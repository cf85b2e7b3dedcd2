module icu_fwd53_level_chk #(
    parameter IN_LANES  = 1,
    parameter COEF_BITS = 22
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic start,
    input logic in_valid,
    input logic in_ready,
    input logic [IN_LANES*COEF_BITS-1:0] in_data,
    input logic low_valid,
    input logic low_ready,
    input logic [COEF_BITS-1:0] low_data,
    input logic row_valid,
    input logic row_take
);

  // samples or low band from the finer level
  in_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush || start)
      in_valid && !in_ready |=> in_valid);
  in_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush || start)
      in_valid && !in_ready |=> $stable(
      in_data
  ));

  // low band to the coarser level
  low_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush || start)
      low_valid && !low_ready |=> low_valid);
  low_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush || start)
      low_valid && !low_ready |=> $stable(
      low_data
  ));

  // row words wait in the last row stage until the column stage takes them
  row_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush || start)
      row_valid && !row_take |=> row_valid);

endmodule

bind icu_fwd53_level icu_fwd53_level_chk #(
    .IN_LANES (IN_LANES),
    .COEF_BITS(COEF_BITS)
) u_chk (.*);
