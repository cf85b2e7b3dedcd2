`include "icu_defs.vh"

module icu_inv_dwt_chk #(
    parameter COEF_ADDR_BITS = 12,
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
    input logic [1:0] yr_bank,
    input logic [COEF_ADDR_BITS-1:0] yr_addr,
    input logic [`ICU_WIDTH_BITS-1:0] width_reg,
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

  // no buffer read after a flush until the next start, because the scheduler moves the buffer select at the flush
  logic flushed;

  always_ff @(posedge clk) flushed <= !rst_n || flush || (flushed && !start);

  no_read_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flushed |-> !yr_en);

  // every reconstruction word of the segment is read exactly once
  logic [(4<<COEF_ADDR_BITS)-1:0] word_read;
  int unsigned words_read;
  logic word_read_twice;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      word_read <= '0;
      words_read <= 0;
      word_read_twice <= 1'b0;
    end else if (yr_en) begin
      if (word_read[{yr_bank, yr_addr}]) word_read_twice <= 1'b1;
      word_read[{yr_bank, yr_addr}] <= 1'b1;
      words_read <= words_read + 1;
    end
  end

  word_read_once :
  assert property (@(posedge clk) disable iff (!rst_n) !word_read_twice);
  every_word_read :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> words_read == 8 * int'(width_reg));

endmodule

bind icu_inv_dwt icu_inv_dwt_chk #(
    .COEF_ADDR_BITS(COEF_ADDR_BITS),
    .SAMPLES_PER_CLOCK(SAMPLES_PER_CLOCK),
    .SAMPLE_BITS(SAMPLE_BITS),
    .SHARED(SHARED),
    .OUT_DEPTH(OUT_DEPTH)
) u_chk (.*);
