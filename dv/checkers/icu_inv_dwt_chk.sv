module icu_inv_dwt_chk #(
    parameter SAMPLES_PER_CLOCK = 2,
    parameter SAMPLE_BITS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic flush,
    input logic done,
    input logic yr_en,
    input logic out_valid,
    input logic out_ready,
    input logic [SAMPLES_PER_CLOCK*SAMPLE_BITS-1:0] out_data,
    input logic out_last
);

  // output handshake
  out_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      out_valid && !out_ready |=> out_valid);
  out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush) out_valid && !out_ready |=> $stable(
      {out_data, out_last}
  ));

  // stage protocol
  done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);
  done_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      out_valid && out_ready && out_last |=> done);
  done_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !out_valid && !yr_en);
  no_start_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !start);

endmodule

bind icu_inv_dwt icu_inv_dwt_chk #(
    .SAMPLES_PER_CLOCK(SAMPLES_PER_CLOCK),
    .SAMPLE_BITS(SAMPLE_BITS)
) u_chk (.*);
