module icu_inv_dwt_chk #(
    parameter SAMPLES_PER_CLOCK = 2,
    parameter SAMPLE_BITS = 16,
    parameter SHARED = 3,
    parameter OUT_DEPTH = 64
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
    input logic out_last,
    input logic sat_valid_reg,
    input logic pairs_ready,
    input logic [SHARED-1:0] region_push,
    input logic [SHARED-1:0] region_ready,
    input logic clamp_valid_reg,
    input logic samples_ready,
    input logic [$clog2(OUT_DEPTH+1)-1:0] flight_reg,
    input logic [$clog2(OUT_DEPTH+1)-1:0] samples_count
);

  // output handshake
  out_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      out_valid && !out_ready |=> out_valid);
  out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush) out_valid && !out_ready |=> $stable(
      {out_data, out_last}
  ));

  // the engines never stall, so every result must find room
  pairs_room :
  assert property (@(posedge clk) disable iff (!rst_n) sat_valid_reg |-> pairs_ready);
  region_room :
  assert property (@(posedge clk) disable iff (!rst_n) (region_push & ~region_ready) == '0);
  samples_room :
  assert property (@(posedge clk) disable iff (!rst_n) clamp_valid_reg |-> samples_ready);
  credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(flight_reg) + 32'(samples_count) <= OUT_DEPTH);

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
    .SAMPLE_BITS(SAMPLE_BITS),
    .SHARED(SHARED),
    .OUT_DEPTH(OUT_DEPTH)
) u_chk (.*);
