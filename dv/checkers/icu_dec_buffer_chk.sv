module icu_dec_buffer_chk #(
    parameter WIDTH = 128,
    parameter DEPTH = 512
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       flush,
    input wire                       in_valid,
    input wire                       in_ready,
    input wire                       out_valid,
    input wire                       out_ready,
    input wire [          WIDTH-1:0] out_data,
    input wire                       read_pending_reg,
    input wire                       queue_in_ready,
    input wire [$clog2(DEPTH+1)-1:0] stored_reg
);

  // a word read from the macro always finds room in the output queue
  assert property (@(posedge clk) disable iff (!rst_n) read_pending_reg && !flush |-> queue_in_ready);
  assert property (@(posedge clk) disable iff (!rst_n) stored_reg <= DEPTH);

  // output handshake
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && !out_ready && !flush |=> out_valid && out_data == $past(
      out_data
  ));

endmodule

bind icu_dec_buffer icu_dec_buffer_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_dec_buffer_chk (.*);
