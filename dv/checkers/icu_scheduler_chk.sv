`include "icu_defs.vh"

module icu_scheduler_chk #(
    parameter SLOT_BITS = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
    input logic               ret_valid,
    input logic               ret_ready,
    input logic [       15:0] ret_tag,
    input logic [        7:0] ret_status,
    input logic               src_cmd_valid,
    input logic               src_cmd_ready,
    input logic [       31:0] src_cmd_addr,
    input logic               chk_cmd_valid,
    input logic               chk_cmd_ready,
    input logic [       31:0] chk_cmd_addr,
    input logic               smp_cmd_valid,
    input logic               smp_cmd_ready,
    input logic [       31:0] smp_cmd_addr,
    input logic               s1_start,
    input logic               s2_start,
    input logic               s3_start,
    input logic               s4_start,
    input logic               s1_busy_reg,
    input logic               s2_busy_reg,
    input logic               s3_busy_reg,
    input logic               s4_busy_reg,
    input logic               s1_buf,
    input logic               s2_buf,
    input logic               s3_buf,
    input logic               s4_buf,
    input logic [        1:0] x_busy_reg,
    input logic [        1:0] y_busy_reg,
    input logic               fwd_done,
    input logic               tw_done,
    input logic               asm_done,
    input logic               strm_done,
    input logic               stream_open_reg,
    input logic               dec_done,
    input logic               inv_done,
    input logic [SLOT_BITS:0] alloc_ptr_reg,
    input logic [SLOT_BITS:0] s1_ptr_reg,
    input logic [SLOT_BITS:0] s2_ptr_reg,
    input logic [SLOT_BITS:0] s3_ptr_reg,
    input logic [SLOT_BITS:0] s4_ptr_reg,
    input logic [SLOT_BITS:0] retire_ptr_reg
);

  localparam SLOTS = 1 << SLOT_BITS;

  // command handshakes
  src_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      src_cmd_valid && !src_cmd_ready |=> src_cmd_valid && $stable(
      src_cmd_addr
  ));
  chk_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      chk_cmd_valid && !chk_cmd_ready |=> chk_cmd_valid && $stable(
      chk_cmd_addr
  ));
  smp_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      smp_cmd_valid && !smp_cmd_ready |=> smp_cmd_valid && $stable(
      smp_cmd_addr
  ));
  ret_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      ret_valid && !ret_ready |=> ret_valid && $stable(
      ret_tag
  ) && $stable(
      ret_status
  ));

  // one segment per stage: a start only on an idle stage
  s1_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || flush) s1_start |-> s1_busy_reg && !$past(
      s1_busy_reg
  ));
  s2_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || flush) s2_start |-> s2_busy_reg && !$past(
      s2_busy_reg
  ));
  s3_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || flush) s3_start |-> s3_busy_reg && !$past(
      s3_busy_reg
  ));
  s4_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || flush) s4_start |-> s4_busy_reg && !$past(
      s4_busy_reg
  ));

  // exclusive buffer ownership
  x_owned_by_s1 :
  assert property (@(posedge clk) disable iff (!rst_n) s1_busy_reg |-> x_busy_reg[s1_buf]);
  x_owned_by_s2 :
  assert property (@(posedge clk) disable iff (!rst_n) s2_busy_reg |-> x_busy_reg[s2_buf]);
  x_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) s1_busy_reg && s2_busy_reg |-> s1_buf != s2_buf);
  y_owned_by_s3 :
  assert property (@(posedge clk) disable iff (!rst_n) s3_busy_reg |-> y_busy_reg[s3_buf]);
  y_owned_by_s4 :
  assert property (@(posedge clk) disable iff (!rst_n) s4_busy_reg |-> y_busy_reg[s4_buf]);
  y_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) s3_busy_reg && s4_busy_reg |-> s3_buf != s4_buf);

  // unit done pulses only while their stage runs
  fwd_done_in_s1 :
  assert property (@(posedge clk) disable iff (!rst_n || flush) fwd_done |-> s1_busy_reg);
  tw_done_in_s1 :
  assert property (@(posedge clk) disable iff (!rst_n || flush) tw_done |-> s1_busy_reg);
  asm_done_in_s2 :
  assert property (@(posedge clk) disable iff (!rst_n || flush) asm_done |-> s2_busy_reg);
  strm_done_for_open_stream :
  assert property (@(posedge clk) disable iff (!rst_n) strm_done |-> stream_open_reg);
  stream_closed_at_s2_start :
  assert property (@(posedge clk) disable iff (!rst_n || flush) s2_start |-> !$past(
      stream_open_reg
  ));
  dec_done_in_s3 :
  assert property (@(posedge clk) disable iff (!rst_n || flush) dec_done |-> s3_busy_reg);
  inv_done_in_s4 :
  assert property (@(posedge clk) disable iff (!rst_n || flush) inv_done |-> s4_busy_reg);

  // stages keep descriptor order: each pointer trails the one before it
  logic [SLOT_BITS:0] lag1, lag2, lag3, lag4, lag_retire;
  assign lag1 = alloc_ptr_reg - s1_ptr_reg;
  assign lag2 = alloc_ptr_reg - s2_ptr_reg;
  assign lag3 = alloc_ptr_reg - s3_ptr_reg;
  assign lag4 = alloc_ptr_reg - s4_ptr_reg;
  assign lag_retire = alloc_ptr_reg - retire_ptr_reg;

  stage_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      lag1 <= lag2 && lag2 <= lag3 && lag3 <= lag4 && lag4 <= lag_retire && lag_retire <= SLOTS);

endmodule

bind icu_scheduler icu_scheduler_chk #(.SLOT_BITS(SLOT_BITS)) u_chk (.*);
