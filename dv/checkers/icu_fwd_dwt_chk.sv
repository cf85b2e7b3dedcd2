module icu_fwd_dwt_chk #(
    parameter SAMPLES_PER_CLOCK = 2,
    parameter SAMPLE_BITS = 16,
    parameter COEF_BITS = SAMPLE_BITS + 6
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic flush,
    input logic [11:0] cfg_width,
    input logic [2:0] cfg_levels,
    input logic done,
    input logic in_valid,
    input logic in_ready,
    input logic [SAMPLES_PER_CLOCK*SAMPLE_BITS-1:0] in_data,
    input logic out_valid,
    input logic out_ready,
    input logic [2:0] out_level,
    input logic [1:0] out_band,
    input logic [4:0] out_row,
    input logic [10:0] out_col,
    input logic [SAMPLES_PER_CLOCK-1:0] out_mask,
    input logic [SAMPLES_PER_CLOCK*COEF_BITS-1:0] out_data
);

  // output handshake
  out_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      out_valid && !out_ready |=> out_valid);
  out_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush) out_valid && !out_ready |=> $stable(
      {out_level, out_band, out_row, out_col, out_mask, out_data}
  ));

  // input handshake, driven by the source
  in_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush) in_valid && !in_ready |=> in_valid);
  in_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush) in_valid && !in_ready |=> $stable(
      in_data
  ));

  // beat contents
  out_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_mask[0] && out_level >= 3'd1 && out_level <= cfg_levels &&
                    (out_band != 2'd0 || out_level == cfg_levels));
  out_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> ({out_row, 1'b0} < (6'd32 >> (out_level - 3'd1))) &&
                    ({1'b0, out_col} < (cfg_width >> out_level)));

  // stage protocol
  done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);
  done_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !out_valid);
  no_start_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !start);

endmodule

bind icu_fwd_dwt icu_fwd_dwt_chk #(
    .SAMPLES_PER_CLOCK(SAMPLES_PER_CLOCK),
    .SAMPLE_BITS(SAMPLE_BITS),
    .COEF_BITS(COEF_BITS)
) u_chk (.*);
