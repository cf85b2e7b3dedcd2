`include "icu_defs.vh"

module icu_job_queue_chk #(
    parameter ORDER_DEPTH = 8
) (
    input logic         clk,
    input logic         rst_n,
    input logic         desc_cmd_valid,
    input logic         desc_cmd_ready,
    input logic [ 31:0] desc_cmd_addr,
    input logic         rec_valid,
    input logic         rec_ready,
    input logic [ 31:0] rec_addr,
    input logic [255:0] rec_data,
    input logic         job_valid,
    input logic         job_ready,
    input logic [ 15:0] job_tag,
    input logic         ret_valid,
    input logic         ret_ready,
    input logic [ 15:0] ret_tag,
    input logic         order_in_valid,
    input logic         order_in_ready,
    input logic         order_out_valid,
    input logic         order_out_ready,
    input logic [ 15:0] order_tag,
    input logic         job_in_valid,
    input logic         job_in_ready,
    input logic         consume,
    input logic [255:0] desc_reg,
    input logic         record_start,
    input logic         record_ok,
    input logic         sched_flush,
    input logic [ 15:0] dq_head,
    input logic [ 15:0] dq_size,
    input logic [ 15:0] cq_head,
    input logic [ 15:0] cq_size,
    input logic         busy,
    input logic         aborting,
    input logic         fetch_start,
    input logic         dma_idle,
    input logic         halt_set,
    input logic         take_aborted
);

  // requester handshakes
  desc_cmd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_cmd_valid && !desc_cmd_ready |=> desc_cmd_valid && $stable(
      desc_cmd_addr
  ));
  rec_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_valid && !rec_ready |=> rec_valid && $stable(
      rec_addr
  ) && $stable(
      rec_data
  ));
  job_held :
  assert property (@(posedge clk) disable iff (!rst_n || sched_flush)
      job_valid && !job_ready |=> job_valid && $stable(
      job_tag
  ));

  // fifos
  order_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) order_in_valid |-> order_in_ready);
  order_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) order_out_ready |-> order_out_valid);
  job_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) job_in_valid |-> job_in_ready);

  // results arrive in descriptor order
  result_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) ret_valid && ret_ready |-> ret_tag == order_tag);

  // indices stay inside their rings
  dq_head_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) dq_size != 0 |-> dq_head < dq_size);
  cq_head_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) cq_size != 0 |-> cq_head < cq_size);

  // every consumed descriptor starts exactly one record, in fetch order
  localparam SHADOW = 2 * ORDER_DEPTH;
  logic [15:0] shadow_tag[SHADOW];
  int unsigned shadow_write;
  int unsigned shadow_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_write <= 0;
      shadow_read  <= 0;
    end else begin
      if (consume) begin
        shadow_tag[shadow_write%SHADOW] <= desc_reg[`ICU_DESC_TAG];
        shadow_write <= shadow_write + 1;
      end
      if (record_start) begin
        shadow_read <= shadow_read + 1;
      end
    end
  end

  record_has_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n) record_start |-> shadow_read != shadow_write);
  record_tag_in_fetch_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_start |-> order_tag == shadow_tag[shadow_read % SHADOW]);
  consumed_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_write - shadow_read <= ORDER_DEPTH + 1);

  // an ABORTED record starts with every burst of the flushed jobs complete
  aborted_record_after_bursts :
  assert property (@(posedge clk) disable iff (!rst_n) take_aborted |-> dma_idle);

  // STATUS.BUSY: up from a fetch's start, while a consumed descriptor has no written record and while
  // aborting, and it falls only with a record, a halt or the end of an abort. A fall across a reset is
  // not one of these, because rst_n can be low for a single edge.
  int unsigned unrecorded;

  always_ff @(posedge clk) begin
    if (!rst_n) unrecorded <= 0;
    else unrecorded <= unrecorded + (consume ? 1 : 0) - (record_ok ? 1 : 0);
  end

  busy_clear_after_reset :
  assert property (@(posedge clk) !rst_n |=> !busy);
  busy_from_start :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_start |=> busy);
  busy_while_requested :
  assert property (@(posedge clk) disable iff (!rst_n) desc_cmd_valid |-> busy);
  busy_while_unrecorded :
  assert property (@(posedge clk) disable iff (!rst_n) unrecorded != 0 |-> busy);
  busy_while_aborting :
  assert property (@(posedge clk) disable iff (!rst_n) aborting |-> busy);
  abort_ends_with_bus_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      $fell(aborting) && $past(rst_n) |-> $past(dma_idle, 2));
  busy_falls_with_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      $fell(busy) && $past(rst_n) |-> $past(record_ok) || $past(halt_set) || $fell(aborting));

  // ring wraps
  covergroup ring_cg @(posedge clk);
    descriptor_wrap: coverpoint dq_head == dq_size - 16'd1
        iff (rst_n && consume) {bins no_wrap = {1'b0}; bins wrap = {1'b1};}
    completion_wrap: coverpoint cq_head == cq_size - 16'd1
        iff (rst_n && record_ok) {bins no_wrap = {1'b0}; bins wrap = {1'b1};}
  endgroup

  ring_cg ring_cov = new();

  // status of every record written
  covergroup record_cg @(posedge clk);
    status: coverpoint rec_data[`ICU_REC_STATUS] iff (rst_n && record_ok) {
      bins ok = {`ICU_ST_OK};
      bins truncated = {`ICU_ST_TRUNCATED};
      bins desc_error = {`ICU_ST_DESC_ERROR};
      bins read_error = {`ICU_ST_READ_ERROR};
      bins write_error = {`ICU_ST_WRITE_ERROR};
      bins header_error = {`ICU_ST_HEADER_ERROR};
      bins stream_error = {`ICU_ST_STREAM_ERROR};
      bins ecc_error = {`ICU_ST_ECC_ERROR};
      bins aborted = {`ICU_ST_ABORTED};
      bins lossless_fault = {`ICU_ST_LOSSLESS_FAULT};
      bins check_read_error = {`ICU_ST_CHECK_READ_ERROR};
      bins check_ecc_error = {`ICU_ST_CHECK_ECC_ERROR};
      bins check_stream_error = {`ICU_ST_CHECK_STREAM_ERROR};
    }
  endgroup

  record_cg record_cov = new();

endmodule

bind icu_job_queue icu_job_queue_chk #(.ORDER_DEPTH(ORDER_DEPTH)) u_chk (.*);
