`include "icu_defs.vh"

module icu_scheduler_chk #(
    parameter LANES = 4,
    parameter SLOT_BITS = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
    input logic               job_valid,
    input logic               job_ready,
    input logic               job_decode,
    input logic               job_filter,
    input logic [        2:0] job_levels,
    input logic               ret_cut,
    input logic [  LANES-1:0] x_corr,
    input logic [  LANES-1:0] x_uncorr,
    input logic [  LANES-1:0] y_decode_corr,
    input logic               y_decode_uncorr,
    input logic               y_read_corr,
    input logic               y_read_uncorr,
    input logic [        3:0] event_ecc_corr,
    input logic [        3:0] event_ecc_uncorr,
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
    input logic               smp_stop,
    input logic               pack_in_valid,
    input logic               inv_out_ready,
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

  // SECDED counts come only from a running stage, so reads that end after a flush count nothing
  ecc_counts_in_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_ecc_corr != 4'd0 || event_ecc_uncorr != 4'd0 |-> $past(
      s2_busy_reg || s3_busy_reg || s4_busy_reg
  ));

  // a stopped sample path takes no more samples and stays stopped to the end of its stage
  smp_stop_in_s4 :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      smp_stop |-> s4_busy_reg && !pack_in_valid && inv_out_ready);
  smp_stop_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      smp_stop |=> smp_stop || !s4_busy_reg);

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

  // job kinds and encode settings per build
  wire large_build = LANES > 1;

  covergroup job_cg @(posedge clk);
    kind: coverpoint job_decode iff (rst_n && job_valid && job_ready) {
      bins encode = {1'b0}; bins decode = {1'b1};
    }
    filter: coverpoint job_filter iff (rst_n && job_valid && job_ready && !job_decode) {
      bins reversible_53 = {1'b0}; bins irreversible_97 = {1'b1};
    }
    levels: coverpoint job_levels iff (rst_n && job_valid && job_ready && !job_decode) {
      bins one = {3'd1}; bins two = {3'd2}; bins three = {3'd3}; bins four = {3'd4};
    }
    build: coverpoint large_build iff (rst_n && job_valid && job_ready && !job_decode) {
      bins small_build = {1'b0}; bins large_build = {1'b1};
    }
    filter_x_levels_x_build: cross filter, levels, build;
  endgroup

  job_cg job_cov = new();

  // budget cuts of streams that completed
  covergroup record_cg @(posedge clk);
    budget: coverpoint ret_cut iff (rst_n && ret_valid && ret_ready && ret_status == `ICU_ST_OK) {
      bins whole = {1'b0}; bins cut = {1'b1};
    }
  endgroup

  record_cg record_cov = new();

  // abort in each stage
  covergroup abort_cg @(posedge clk);
    stage1: coverpoint s1_busy_reg iff (rst_n && flush) {bins busy = {1'b1};}
    stage2: coverpoint s2_busy_reg iff (rst_n && flush) {bins busy = {1'b1};}
    stage3: coverpoint s3_busy_reg iff (rst_n && flush) {bins busy = {1'b1};}
    stage4: coverpoint s4_busy_reg iff (rst_n && flush) {bins busy = {1'b1};}
  endgroup

  abort_cg abort_cov = new();

  // SECDED results of each buffer read
  covergroup secded_cg @(posedge clk);
    coefficient: coverpoint {|x_uncorr, |x_corr} iff (rst_n && (|x_corr || |x_uncorr)) {
      bins corrected = {2'b01}; bins uncorrectable = {2'b10, 2'b11};
    }
    decode_back: coverpoint {y_decode_uncorr, |y_decode_corr} iff (rst_n && (|y_decode_corr || y_decode_uncorr)) {
      bins corrected = {2'b01}; bins uncorrectable = {2'b10, 2'b11};
    }
    sample_read: coverpoint {y_read_uncorr, y_read_corr} iff (rst_n && (y_read_corr || y_read_uncorr)) {
      bins corrected = {2'b01}; bins uncorrectable = {2'b10, 2'b11};
    }
  endgroup

  secded_cg secded_cov = new();

endmodule

bind icu_scheduler icu_scheduler_chk #(
    .LANES(LANES),
    .SLOT_BITS(SLOT_BITS)
) u_chk (.*);
