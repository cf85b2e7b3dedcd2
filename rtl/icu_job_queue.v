`include "icu_defs.vh"

module icu_job_queue #(
    parameter MAX_COLUMNS = 2048,
    parameter SAMPLE_BITS = 16,
    parameter ORDER_DEPTH = 8,
    parameter JOB_DEPTH   = 2
) (
    input wire clk,
    input wire rst_n,

    // registers
    input  wire                     ctrl_enable,
    input  wire                     enable_rise,
    input  wire                     abort_request,
    output reg                      halt_set,
    output reg  [              3:0] halt_code,
    output reg                      enable_clear,
    output wire                     busy,
    output wire                     aborting,
    output reg  [`ICU_INT_BITS-1:0] int_set,
    output reg                      event_done,
    output reg                      event_failed,
    output reg                      event_lossless,

    input  wire [31:0] dq_base,
    input  wire [15:0] dq_size,
    input  wire [15:0] dq_tail,
    input  wire        dq_size_write,
    output wire [15:0] dq_head,
    input  wire [31:0] cq_base,
    input  wire [15:0] cq_size,
    input  wire [15:0] cq_tail,
    input  wire        cq_size_write,
    output wire [15:0] cq_head,
    input  wire [31:0] out_size,
    input  wire        out_size_write,
    output wire [31:0] out_wptr,

    // read dma descriptor requester
    output reg          desc_cmd_valid,
    input  wire         desc_cmd_ready,
    output reg  [ 31:0] desc_cmd_addr,
    output wire [  5:0] desc_cmd_rows,
    output wire [ 31:0] desc_cmd_stride,
    output wire [ 15:0] desc_cmd_bytes,
    output wire [  1:0] desc_cmd_mode,
    output wire [ 11:0] desc_cmd_width,
    input  wire         desc_data_valid,
    output wire         desc_data_ready,
    input  wire [127:0] desc_data,
    input  wire         desc_data_last,
    input  wire         desc_err,
    output wire         desc_flush,
    input  wire         dma_idle,

    // write dma record requester and ring commit
    output reg                         rec_valid,
    input  wire                        rec_ready,
    output wire [                31:0] rec_addr,
    output wire [8*`ICU_REC_BYTES-1:0] rec_data,
    input  wire                        rec_done,
    input  wire                        rec_err,
    output reg                         out_commit,
    output wire [                31:0] out_commit_ptr,

    // jobs to the scheduler
    output wire                       job_valid,
    input  wire                       job_ready,
    output wire                       job_decode,
    output wire                       job_filter,
    output wire [                2:0] job_levels,
    output wire                       job_bits16,
    output wire                       job_decode_back,
    output wire                       job_complete,
    output wire [               15:0] job_tag,
    output wire [`ICU_WIDTH_BITS-1:0] job_width,
    output wire [               15:0] job_band,
    output wire [               31:0] job_src_addr,
    output wire [               31:0] job_src_stride,
    output wire [               31:0] job_budget,
    output wire [`ICU_PLANE_BITS-1:0] job_final_plane,
    output wire [               31:0] job_strm_addr,
    output wire [               31:0] job_strm_bytes,
    output wire [               31:0] job_dst_addr,
    output wire [               31:0] job_dst_stride,

    // results from the scheduler, in job order
    input  wire                       ret_valid,
    output wire                       ret_ready,
    input  wire [               15:0] ret_tag,
    input  wire [                7:0] ret_status,
    input  wire                       ret_cut,
    input  wire                       ret_lossless,
    input  wire                       ret_decode_back_ran,
    input  wire [               31:0] ret_offset,
    input  wire [               31:0] ret_length,
    input  wire [`ICU_PLANE_BITS-1:0] ret_n_top,
    input  wire [`ICU_PLANE_BITS-1:0] ret_last_plane,
    input  wire [                2:0] ret_cut_sub,
    input  wire [               31:0] ret_crc,
    input  wire [               16:0] ret_max_error,
    input  wire [               47:0] ret_sse,
    input  wire [               15:0] ret_corrected,

    // scheduler control
    output reg sched_flush,
    output reg abort_rollback
);

  localparam DESC_BITS = 8 * `ICU_DESC_BYTES;
  localparam REC_BITS = 8 * `ICU_REC_BYTES;
  localparam ORDER_BITS = 19;
  localparam JOB_BITS = 10 + 16 + `ICU_WIDTH_BITS + 16 + 4 * 32;
  localparam JOB_COUNT_BITS = $clog2(JOB_DEPTH + 1);
  localparam ORDER_COUNT_BITS = $clog2(ORDER_DEPTH + 1);
  localparam [15:0] DESC_BYTES = `ICU_DESC_BYTES;

  localparam [1:0] FETCH_IDLE = 2'd0;
  localparam [1:0] FETCH_CMD = 2'd1;
  localparam [1:0] FETCH_DATA = 2'd2;
  localparam [1:0] FETCH_CHECK = 2'd3;

  localparam [2:0] REC_IDLE = 3'd0;
  localparam [2:0] REC_PREP = 3'd1;
  localparam [2:0] REC_ISSUE = 3'd2;
  localparam [2:0] REC_WAIT = 3'd3;
  localparam [2:0] REC_HOLD = 3'd4;

  localparam [1:0] ABORT_NONE = 2'd0;
  localparam [1:0] ABORT_FLUSH = 2'd1;
  localparam [1:0] ABORT_DRAIN = 2'd2;

  localparam [1:0] PREP_CYCLES = 2'd3;

  reg [1:0] fetch_state_reg;
  reg [2:0] record_state_reg;
  reg [1:0] abort_state_reg;
  reg abort_closing_reg;
  reg abort_failed_reg;
  reg aborted_backlog_reg;
  reg fetch_halt_reg;
  reg [15:0] dq_head_reg;
  reg [15:0] cq_head_reg;
  reg [31:0] out_wptr_reg;
  reg [31:0] fetch_addr_reg;
  reg beat_reg;
  reg fetch_error_reg;
  reg [DESC_BITS-1:0] desc_reg;

  wire abort_start = abort_request && (abort_state_reg == ABORT_NONE);
  wire abort_active = (abort_state_reg != ABORT_NONE) || abort_request;
  wire backlog_open;

  // fifo wires
  wire order_in_valid;
  wire order_in_ready;
  wire [ORDER_BITS-1:0] order_in_data;
  wire order_out_valid;
  wire order_out_ready;
  wire [ORDER_BITS-1:0] order_out_data;
  wire [ORDER_COUNT_BITS-1:0] order_count;
  wire job_in_valid;
  wire job_in_ready;
  wire [JOB_BITS-1:0] job_in_data;
  wire [JOB_BITS-1:0] job_out_data;
  wire [JOB_COUNT_BITS-1:0] job_count;
  wire check_valid;
  wire check_bad;

  // ring indices
  wire [15:0] dq_head_next = (dq_head_reg + 16'd1 == dq_size) ? 16'd0 : dq_head_reg + 16'd1;
  wire [15:0] cq_head_next = (cq_head_reg + 16'd1 == cq_size) ? 16'd0 : cq_head_reg + 16'd1;
  wire cq_full = (cq_size == 16'd0) || (cq_head_next == cq_tail);

  // descriptor fetch
  wire fetch_room = (order_count < ORDER_DEPTH[ORDER_COUNT_BITS-1:0]) &&
      (job_count < JOB_DEPTH[JOB_COUNT_BITS-1:0]);
  wire fetch_start = (fetch_state_reg == FETCH_IDLE) && ctrl_enable && !enable_clear && !fetch_halt_reg && !abort_active &&
      !backlog_open && (dq_head_reg != dq_tail) && (dq_tail < dq_size) && fetch_room;
  wire beat_accept = desc_data_valid && desc_data_ready;
  wire fetch_end = beat_accept && desc_data_last;
  wire fetch_failed = fetch_error_reg || desc_err;
  wire consume = fetch_end && !fetch_failed && !abort_active;

  always @(posedge clk) begin
    fetch_addr_reg <= dq_base + {11'd0, dq_head_reg, 5'd0};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_state_reg <= FETCH_IDLE;
      desc_cmd_valid <= 1'b0;
      beat_reg <= 1'b0;
      fetch_error_reg <= 1'b0;
      fetch_halt_reg <= 1'b0;
      dq_head_reg <= 16'd0;
    end else begin
      case (fetch_state_reg)
        FETCH_IDLE: begin
          if (fetch_start) begin
            fetch_state_reg <= FETCH_CMD;
            desc_cmd_valid  <= 1'b1;
          end
        end
        FETCH_CMD: begin
          if (desc_cmd_ready) begin
            fetch_state_reg <= FETCH_DATA;
            desc_cmd_valid <= 1'b0;
            beat_reg <= 1'b0;
            fetch_error_reg <= 1'b0;
          end
        end
        FETCH_DATA: begin
          if (beat_accept) beat_reg <= 1'b1;
          if (desc_err) fetch_error_reg <= 1'b1;
          if (fetch_end) begin
            if (consume) fetch_state_reg <= FETCH_CHECK;
            else fetch_state_reg <= FETCH_IDLE;
            if (fetch_failed && !abort_active) fetch_halt_reg <= 1'b1;
          end
        end
        default: begin
          if (check_valid) fetch_state_reg <= FETCH_IDLE;
        end
      endcase

      if (enable_rise) fetch_halt_reg <= 1'b0;

      if (dq_size_write) dq_head_reg <= 16'd0;
      else if (consume) dq_head_reg <= dq_head_next;
    end
  end

  always @(posedge clk) begin
    if (fetch_start) desc_cmd_addr <= fetch_addr_reg;
    if (beat_accept && !beat_reg) desc_reg[0+:128] <= desc_data;
    if (beat_accept && beat_reg) desc_reg[128+:128] <= desc_data;
  end

  // A fetch is busy from its start, because the read dma can hold its address for many cycles and
  // a fetch started just before ENABLE is cleared still goes out. A failed fetch stays busy until
  // HALTED rises, one cycle after halt_set.
  reg fetch_busy_reg;
  always @(posedge clk) begin
    if (!rst_n) fetch_busy_reg <= 1'b0;
    else if (fetch_start) fetch_busy_reg <= 1'b1;
    else if (fetch_end && !(fetch_failed && !abort_active)) fetch_busy_reg <= 1'b0;
    else if (halt_set && fetch_halt_reg) fetch_busy_reg <= 1'b0;
  end

  assign desc_cmd_rows = 6'd1;
  assign desc_cmd_stride = 32'd0;
  assign desc_cmd_bytes = DESC_BYTES;
  assign desc_cmd_mode = `ICU_RD_MODE_RAW;
  assign desc_cmd_width = 12'd0;
  assign desc_data_ready = (fetch_state_reg == FETCH_DATA);
  assign desc_flush = 1'b0;

  // descriptor checks
  reg check_start_reg;
  always @(posedge clk) begin
    if (!rst_n) check_start_reg <= 1'b0;
    else check_start_reg <= consume;
  end

  icu_desc_check #(
      .MAX_COLUMNS(MAX_COLUMNS),
      .SAMPLE_BITS(SAMPLE_BITS)
  ) u_desc_check (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(check_start_reg),
      .in_desc(desc_reg),
      .out_size(out_size),
      .out_valid(check_valid),
      .out_bad(check_bad)
  );

  // word 0 and 1 fields
  wire [31:0] desc_word0 = desc_reg[0+:32];
  wire [31:0] desc_word1 = desc_reg[32+:32];
  wire        desc_is_decode = (desc_word0[`ICU_DESC_TYPE] == `ICU_JOB_DECODE);

  // consumed descriptors in order, and the good ones for the scheduler
  assign order_in_valid = check_valid;
  assign order_in_data = {
    check_bad, desc_is_decode, desc_word0[`ICU_DESC_IRQ], desc_word0[`ICU_DESC_TAG]
  };
  assign job_in_valid = check_valid && !check_bad && !abort_active;
  assign job_in_data = {
    desc_word0[9:0],
    desc_word0[`ICU_DESC_TAG],
    desc_word1[`ICU_DESC_WIDTH],
    desc_word1[`ICU_DESC_BAND],
    desc_reg[64+:128]
  };

  icu_fifo #(
      .WIDTH(ORDER_BITS),
      .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(order_in_valid),
      .in_ready(order_in_ready),
      .in_data(order_in_data),
      .out_valid(order_out_valid),
      .out_ready(order_out_ready),
      .out_data(order_out_data),
      .count(order_count)
  );

  icu_fifo #(
      .WIDTH(JOB_BITS),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(abort_start),
      .in_valid(job_in_valid),
      .in_ready(job_in_ready),
      .in_data(job_in_data),
      .out_valid(job_valid),
      .out_ready(job_ready),
      .out_data(job_out_data),
      .count(job_count)
  );

  // job fields
  wire [9:0] job_word0 = job_out_data[JOB_BITS-1-:10];
  assign job_decode = (job_word0[`ICU_DESC_TYPE] == `ICU_JOB_DECODE);
  assign job_filter = job_word0[`ICU_DESC_FILTER];
  assign job_levels = job_word0[`ICU_DESC_LEVELS];
  assign job_bits16 = job_word0[`ICU_DESC_BITS16];
  assign job_decode_back = job_word0[`ICU_DESC_DECODE_BACK];
  assign job_complete = job_word0[`ICU_DESC_COMPLETE];
  assign job_tag = job_out_data[JOB_BITS-11-:16];
  assign job_width = job_out_data[JOB_BITS-27-:`ICU_WIDTH_BITS];
  assign job_band = job_out_data[4*32+:16];
  assign job_src_addr = job_out_data[0+:32];
  assign job_src_stride = job_out_data[32+:32];
  assign job_budget = job_out_data[64+:32];
  assign job_final_plane = job_out_data[96+:`ICU_PLANE_BITS];
  assign job_strm_addr = job_out_data[0+:32];
  assign job_strm_bytes = job_out_data[32+:32];
  assign job_dst_addr = job_out_data[64+:32];
  assign job_dst_stride = job_out_data[96+:32];

  // order entry
  wire order_bad = order_out_data[18];
  wire order_decode = order_out_data[17];
  wire order_irq = order_out_data[16];
  wire [15:0] order_tag = order_out_data[15:0];

  // record writer
  reg [REC_BITS-1:0] record_reg;
  reg record_irq_reg;
  reg record_commit_reg;
  reg [1:0] prep_count_reg;
  reg [31:0] commit_length_reg;
  reg [32:0] commit_sum_reg;
  reg [31:0] commit_ptr_reg;

  wire record_idle = (record_state_reg == REC_IDLE);
  wire record_held = (record_state_reg == REC_HOLD);
  wire drain_mode = (abort_state_reg == ABORT_DRAIN);
  wire aborted_mode = drain_mode || aborted_backlog_reg;
  assign backlog_open = aborted_backlog_reg && (order_out_valid || !record_idle);
  wire record_ready_to_start = record_idle && order_out_valid && !cq_full && (abort_state_reg != ABORT_FLUSH);

  // an ABORTED record waits until no burst of a flushed job is left on either port
  wire take_aborted = record_ready_to_start && aborted_mode && dma_idle;
  wire take_bad = record_ready_to_start && !aborted_mode && order_bad;
  wire take_result = record_ready_to_start && !aborted_mode && !order_bad && ret_valid;
  wire result_failed = (ret_status[7:4] == 4'h1);
  wire record_start = take_aborted || take_bad || take_result;
  wire record_ok = (record_state_reg == REC_WAIT) && rec_done && !rec_err;
  wire record_fail = (record_state_reg == REC_WAIT) && rec_done && rec_err;
  wire drain_start = (abort_state_reg == ABORT_FLUSH) && (fetch_state_reg == FETCH_IDLE) &&
      (record_idle || record_held) && dma_idle && !abort_failed_reg;
  wire fail_end = abort_failed_reg && (fetch_state_reg == FETCH_IDLE) && dma_idle;
  wire [7:0] record_status = record_reg[`ICU_REC_STATUS];

  assign ret_ready = take_result;
  assign order_out_ready = record_start;

  function [REC_BITS-1:0] short_record;
    input [15:0] tag;
    input [7:0] status;
    input decode;
    begin
      short_record = {REC_BITS{1'b0}};
      short_record[`ICU_REC_TAG] = tag;
      short_record[`ICU_REC_STATUS] = status;
      short_record[`ICU_REC_DECODE_JOB] = decode;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      record_state_reg <= REC_IDLE;
      rec_valid <= 1'b0;
      prep_count_reg <= 2'd0;
      cq_head_reg <= 16'd0;
    end else begin
      case (record_state_reg)
        REC_IDLE: begin
          if (record_start) begin
            record_state_reg <= REC_PREP;
            prep_count_reg   <= 2'd0;
          end
        end
        REC_PREP: begin
          prep_count_reg <= prep_count_reg + 2'd1;
          if (prep_count_reg == PREP_CYCLES - 2'd1) begin
            record_state_reg <= REC_ISSUE;
            rec_valid <= 1'b1;
          end
        end
        REC_ISSUE: begin
          if (rec_ready) begin
            record_state_reg <= REC_WAIT;
            rec_valid <= 1'b0;
          end
        end
        REC_WAIT: begin
          if (record_ok) record_state_reg <= REC_IDLE;
          if (record_fail) record_state_reg <= REC_HOLD;
        end
        default: begin
          // a held record is retried on re-enable, or replaced when the abort drain starts
          if ((enable_rise && !abort_active) || drain_start) begin
            record_state_reg <= REC_PREP;
            prep_count_reg   <= 2'd0;
          end
        end
      endcase

      if (cq_size_write) cq_head_reg <= 16'd0;
      else if (record_ok) cq_head_reg <= cq_head_next;
    end
  end

  // record contents
  always @(posedge clk) begin
    if (take_aborted) begin
      record_reg <= short_record(order_tag, `ICU_ST_ABORTED, order_decode);
      record_irq_reg <= order_irq;
      record_commit_reg <= 1'b0;
    end else if (take_bad) begin
      record_reg <= short_record(order_tag, `ICU_ST_DESC_ERROR, order_decode);
      record_irq_reg <= order_irq;
      record_commit_reg <= 1'b0;
    end else if (take_result && result_failed) begin
      record_reg <= short_record(order_tag, ret_status, order_decode);
      record_irq_reg <= order_irq;
      record_commit_reg <= 1'b0;
    end else if (take_result) begin
      record_reg <= {
        ret_corrected,
        ret_sse[47:32],
        ret_sse[31:0],
        {15'd0, ret_max_error},
        ret_crc,
        13'd0,
        ret_cut_sub,
        3'd0,
        ret_last_plane,
        3'd0,
        ret_n_top,
        ret_length,
        ret_offset,
        4'd0,
        ret_decode_back_ran,
        ret_lossless,
        ret_cut,
        order_decode,
        ret_status,
        order_tag
      };
      record_irq_reg <= order_irq;
      record_commit_reg <= !order_decode;
    end else if (record_held && (drain_start || fail_end)) begin
      record_reg <= short_record(
          record_reg[`ICU_REC_TAG], `ICU_ST_ABORTED, record_reg[`ICU_REC_DECODE_JOB]
      );
      record_commit_reg <= 1'b0;
    end
  end

  // commit pointer, ready before the record is issued
  always @(posedge clk) begin
    commit_length_reg <= (record_reg[64+:32] + 32'd15) & ~32'd15;
    commit_sum_reg <= {1'b0, record_reg[32+:32]} + {1'b0, commit_length_reg};
    commit_ptr_reg <= (commit_sum_reg >= {1'b0, out_size}) ? commit_sum_reg[31:0] - out_size : commit_sum_reg[31:0];
  end

  always @(posedge clk) begin
    if (!rst_n) out_wptr_reg <= 32'd0;
    else if (out_size_write) out_wptr_reg <= 32'd0;
    else if (record_ok && record_commit_reg) out_wptr_reg <= commit_ptr_reg;
  end

  assign rec_addr = cq_base + {11'd0, cq_head_reg, 5'd0};
  assign rec_data = record_reg;
  assign out_commit_ptr = out_wptr_reg;

  // abort, which also waits for the bursts of flushed stages still on the bus
  wire drain_end = drain_mode && record_idle && !order_out_valid && dma_idle;
  wire abort_end = drain_end || fail_end;

  always @(posedge clk) begin
    if (!rst_n) abort_state_reg <= ABORT_NONE;
    else if (abort_start) abort_state_reg <= ABORT_FLUSH;
    else if (drain_start) abort_state_reg <= ABORT_DRAIN;
    else if (abort_end) abort_state_reg <= ABORT_NONE;
  end

  // A record write that fails during an abort ends it with HALT_CODE 2 once the bus is idle. The held
  // record and the ABORTED records behind it are written after the next enable, before any fetch.
  always @(posedge clk) begin
    if (!rst_n) begin
      abort_failed_reg <= 1'b0;
      aborted_backlog_reg <= 1'b0;
    end else begin
      if (fail_end) abort_failed_reg <= 1'b0;
      else if (record_fail && (abort_state_reg != ABORT_NONE)) abort_failed_reg <= 1'b1;

      if (fail_end) aborted_backlog_reg <= 1'b1;
      else if (!backlog_open) aborted_backlog_reg <= 1'b0;
    end
  end

  // ABORTING is held one more cycle so that it clears together with the rise of HALTED
  always @(posedge clk) begin
    if (!rst_n) abort_closing_reg <= 1'b0;
    else abort_closing_reg <= abort_end;
  end

  // every halt also clears CTRL.ENABLE, so software restarts with a 0 to 1 write
  wire halt_event = abort_end || (record_fail && (abort_state_reg == ABORT_NONE)) ||
      (fetch_end && fetch_failed && !abort_active);

  always @(posedge clk) begin
    if (!rst_n) begin
      sched_flush <= 1'b0;
      abort_rollback <= 1'b0;
      enable_clear <= 1'b0;
      halt_set <= 1'b0;
      halt_code <= `ICU_HALT_NONE;
      int_set <= {`ICU_INT_BITS{1'b0}};
      event_done <= 1'b0;
      event_failed <= 1'b0;
      event_lossless <= 1'b0;
      out_commit <= 1'b0;
    end else begin
      sched_flush <= abort_start;
      abort_rollback <= abort_end;
      enable_clear <= halt_event;
      halt_set <= halt_event;
      if (drain_end) halt_code <= `ICU_HALT_ABORTED;
      else if (record_fail || fail_end) halt_code <= `ICU_HALT_RECORD_ERROR;
      else halt_code <= `ICU_HALT_FETCH_ERROR;

      int_set <= {`ICU_INT_BITS{1'b0}};
      int_set[`ICU_INT_DONE] <= record_ok && record_irq_reg;
      int_set[`ICU_INT_SEG_FAIL] <= record_ok && (record_status >= 8'h10);
      int_set[`ICU_INT_LOSSLESS] <= record_ok && (record_status == `ICU_ST_LOSSLESS_FAULT);
      int_set[`ICU_INT_HALT] <= halt_event;
      event_done <= record_ok && (record_status < 8'h10);
      event_failed <= record_ok && (record_status >= 8'h10);
      event_lossless <= record_ok && (record_status == `ICU_ST_LOSSLESS_FAULT);
      out_commit <= record_ok && record_commit_reg;
    end
  end

  assign dq_head = dq_head_reg;
  assign cq_head = cq_head_reg;
  assign out_wptr = out_wptr_reg;
  assign aborting = (abort_state_reg != ABORT_NONE) || abort_closing_reg;
  assign busy = fetch_busy_reg || (fetch_state_reg == FETCH_CHECK) || order_out_valid || !record_idle || aborting;

  wire unused_queue = &{1'b0, order_in_ready, job_in_ready, ret_tag, desc_word0[15:10], desc_word1[15:12], job_word0[8]};

endmodule
