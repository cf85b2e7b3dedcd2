module icu_fifo_chk #(
    parameter WIDTH = 32,
    parameter DEPTH = 4
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       flush,
    input wire                       in_valid,
    input wire                       in_ready,
    input wire                       out_valid,
    input wire                       out_ready,
    input wire [          WIDTH-1:0] out_data,
    input wire [$clog2(DEPTH+1)-1:0] count
);

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  // occupancy
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (count != DEPTH));
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != 0));
  assert property (@(posedge clk) disable iff (!rst_n) !flush |=> count == $past(count) + $past(push) - $past(pop));
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> count == 0);

  // output handshake
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && !out_ready && !flush |=> out_valid && out_data == $past(out_data));

endmodule

bind icu_fifo icu_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (.*);
