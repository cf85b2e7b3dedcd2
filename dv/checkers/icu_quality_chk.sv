module icu_quality_chk #(
    parameter SAMPLES_PER_CLOCK = 2,
    parameter SAMPLE_BITS = 16
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      flush,
    input wire                      start,
    input wire                      done,
    input wire [              47:0] sse,
    input wire [              16:0] max_error,
    input wire                      dec_valid,
    input wire                      dec_ready,
    input wire                      chk_valid,
    input wire                      chk_ready,
    input wire                      busy_reg,
    input wire                      take,
    input wire                      carry_reg,
    input wire [2*SAMPLE_BITS-24:0] pending_high_reg
);

  // both streams move together, one transfer each
  assert property (@(posedge clk) disable iff (!rst_n) (dec_valid && dec_ready) == take);
  assert property (@(posedge clk) disable iff (!rst_n) (chk_valid && chk_ready) == take);
  assert property (@(posedge clk) disable iff (!rst_n) take |-> busy_reg);

  // one segment at a time, and the figures only grow inside it
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy_reg);
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy_reg);
  // the split accumulator plus what it still owes its high half
  wire [47:0] total = sse + (48'(pending_high_reg) << 24) + (48'(carry_reg) << 24);
  reg watch_reg;
  reg [47:0] last_sse_reg;
  reg [16:0] last_max_reg;
  always @(posedge clk) begin
    watch_reg <= rst_n && busy_reg && !start && !flush;
    last_sse_reg <= total;
    last_max_reg <= max_error;
  end
  assert property (@(posedge clk) disable iff (!rst_n)
                   watch_reg |-> total >= last_sse_reg && max_error >= last_max_reg);
  assert property (@(posedge clk) disable iff (!rst_n) max_error < (17'd1 << SAMPLE_BITS));

endmodule

bind icu_quality icu_quality_chk #(
    .SAMPLES_PER_CLOCK(SAMPLES_PER_CLOCK),
    .SAMPLE_BITS      (SAMPLE_BITS)
) u_quality_chk (.*);
