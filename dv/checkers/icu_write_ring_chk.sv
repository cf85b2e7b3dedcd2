module icu_write_ring_chk #(
    parameter DEPTH = 32,
    parameter LEN_BITS = 5
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire [               31:0] out_size,
    input wire [               31:0] out_rptr,
    input wire                       out_clear,
    input wire [               31:0] fill_reg,
    input wire [               31:0] wptr_reg,
    input wire                       strm_begin,
    input wire                       strm_done,
    input wire                       strm_valid,
    input wire                       strm_ready,
    input wire                       active_reg,
    input wire                       req_valid,
    input wire                       req_grant,
    input wire [       LEN_BITS-1:0] req_len,
    input wire                       cand_wrap_reg,
    input wire                       push,
    input wire                       slice_valid_reg,
    input wire                       buffer_in_ready,
    input wire                       pop,
    input wire                       buffer_out_valid,
    input wire [                4:0] bursts_reg,
    input wire [$clog2(DEPTH+1)-1:0] claimed_reg,
    input wire [$clog2(DEPTH+1)-1:0] buffer_count
);

  wire unused_wptr = ^wptr_reg[31:4];

  // ring occupancy after a granted burst: (fill - rptr) mod size stays at most size - 16
  wire [32:0] burst_bytes = {24'd0, req_len, 4'd0};
  wire [32:0] fill_end = {1'b0, fill_reg} + burst_bytes;
  wire [32:0] used_after = (fill_end >= {1'b0, out_rptr}) ? fill_end - {1'b0, out_rptr} :
                           fill_end + {1'b0, out_size} - {1'b0, out_rptr};

  assert property (@(posedge clk) disable iff (!rst_n) req_grant |-> req_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_grant |-> used_after <= {1'b0, out_size} - 33'd16);
  assert property (@(posedge clk) disable iff (!rst_n) req_grant |-> fill_end <= {1'b0, out_size});
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_grant |-> cand_wrap_reg == (fill_end == {1'b0, out_size}));
  assert property (@(posedge clk) disable iff (!rst_n) req_grant |-> claimed_reg + req_len <= buffer_count);
  assert property (@(posedge clk) disable iff (!rst_n) fill_reg[3:0] == 4'd0 && wptr_reg[3:0] == 4'd0);

  // buffer use
  assert property (@(posedge clk) disable iff (!rst_n) push |-> buffer_in_ready);
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> buffer_out_valid && claimed_reg != 0);
  assert property (@(posedge clk) disable iff (!rst_n) claimed_reg <= buffer_count);
  assert property (@(posedge clk) disable iff (!rst_n) strm_done |-> !slice_valid_reg);

  // stream sequencing
  assert property (@(posedge clk) disable iff (!rst_n) strm_begin |-> !active_reg);
  assert property (@(posedge clk) disable iff (!rst_n) out_clear |-> !active_reg);
  assert property (@(posedge clk) disable iff (!rst_n) strm_done |-> bursts_reg == 5'd0);
  assert property (@(posedge clk) disable iff (!rst_n) strm_valid && strm_ready |-> active_reg);

  // bursts that end at the top of the output ring
  covergroup ring_cg @(posedge clk);
    output_wrap: coverpoint cand_wrap_reg iff (rst_n && req_grant) {bins no_wrap = {1'b0}; bins wrap = {1'b1};}
  endgroup

  ring_cg ring_cov = new();

endmodule

bind icu_write_ring icu_write_ring_chk #(
    .DEPTH   (DEPTH),
    .LEN_BITS(LEN_BITS)
) u_write_ring_chk (.*);
