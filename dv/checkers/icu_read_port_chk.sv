module icu_read_port_chk #(
    parameter DEPTH = 64,
    parameter MAX_BEATS = 16,
    parameter LEN_BITS = 5
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       flush,
    input wire                       start,
    input wire                       idle,
    input wire                       req_valid,
    input wire [               31:0] req_addr,
    input wire [       LEN_BITS-1:0] req_len,
    input wire                       req_grant,
    input wire                       push_beat,
    input wire                       buffer_in_ready,
    input wire [$clog2(DEPTH+1)-1:0] inflight_reg,
    input wire [$clog2(DEPTH+1)-1:0] drop_reg,
    input wire [$clog2(DEPTH+1)-1:0] buffer_count
);

  wire unused_page = ^req_addr[31:12];

  // every arriving beat has reserved room
  assert property (@(posedge clk) disable iff (!rst_n) push_beat |-> buffer_in_ready);
  assert property (@(posedge clk) disable iff (!rst_n) inflight_reg + buffer_count <= DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n) drop_reg <= inflight_reg);

  // burst shape
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_valid |-> req_len >= 1 && req_len <= MAX_BEATS);
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_valid |-> {1'b0, req_addr[11:0]} + 13'(req_len) * 13'd16 <= 13'h1000);
  assert property (@(posedge clk) disable iff (!rst_n) req_grant |-> req_valid);
  assert property (@(posedge clk) disable iff (!rst_n) start |-> idle && !flush);

endmodule

bind icu_read_port icu_read_port_chk #(
    .DEPTH    (DEPTH),
    .MAX_BEATS(MAX_BEATS),
    .LEN_BITS (LEN_BITS)
) u_read_port_chk (.*);
