`include "icu_defs.vh"

// registers, job queue and both dma engines on an axi memory, with the scheduler and the sample source left at
// the ports
module icu_ctrl_axi_tb #(
    parameter LANES = 4,
    parameter SAMPLES_PER_CLOCK = 2,
    parameter MAX_COLUMNS = 2048,
    parameter SAMPLE_BITS = 16
) (
    input wire clk,
    input wire rst_n,

    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    output wire        irq,

    output wire [  3:0] m_axi_arid,
    output wire [ 31:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire         m_axi_arlock,
    output wire [  3:0] m_axi_arcache,
    output wire [  2:0] m_axi_arprot,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    input  wire [  3:0] m_axi_rid,
    input  wire [127:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,
    output wire [  3:0] m_axi_awid,
    output wire [ 31:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_awlock,
    output wire [  3:0] m_axi_awcache,
    output wire [  2:0] m_axi_awprot,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [127:0] m_axi_wdata,
    output wire [ 15:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    input  wire [  3:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,

    output wire        out_commit,
    output wire [31:0] out_commit_ptr,
    output wire [31:0] ring_wptr,

    input  wire         smp_cmd_valid,
    output wire         smp_cmd_ready,
    input  wire [ 31:0] smp_cmd_addr,
    input  wire [ 31:0] smp_cmd_stride,
    input  wire [ 15:0] smp_cmd_bytes,
    input  wire [  5:0] smp_cmd_rows,
    input  wire         smp_valid,
    output wire         smp_ready,
    input  wire [127:0] smp_data,
    input  wire [ 15:0] smp_strb,
    output wire         smp_done,
    output wire         smp_err,

    output wire        job_valid,
    input  wire        job_ready,
    output wire        job_decode,
    output wire [15:0] job_tag,
    output wire [11:0] job_width,
    output wire [31:0] job_src_addr,

    input  wire        ret_valid,
    output wire        ret_ready,
    input  wire [15:0] ret_tag,
    input  wire [ 7:0] ret_status,
    input  wire        ret_cut,
    input  wire        ret_lossless,
    input  wire        ret_decode_back_ran,
    input  wire [31:0] ret_offset,
    input  wire [31:0] ret_length,
    input  wire [ 4:0] ret_n_top,
    input  wire [ 4:0] ret_last_plane,
    input  wire [ 2:0] ret_cut_sub,
    input  wire [31:0] ret_crc,
    input  wire [16:0] ret_max_error,
    input  wire [47:0] ret_sse,
    input  wire [15:0] ret_corrected,

    output wire sched_flush,
    output wire abort_rollback
);

  wire                     desc_cmd_valid;
  wire                     desc_cmd_ready;
  wire [             31:0] desc_cmd_addr;
  wire [              5:0] desc_cmd_rows;
  wire [             31:0] desc_cmd_stride;
  wire [             15:0] desc_cmd_bytes;
  wire [              1:0] desc_cmd_mode;
  wire [             11:0] desc_cmd_width;
  wire                     desc_data_valid;
  wire                     desc_data_ready;
  wire [            127:0] desc_data;
  wire                     desc_data_last;
  wire                     desc_err;
  wire                     desc_flush;
  wire                     rec_valid;
  wire                     rec_ready;
  wire [             31:0] rec_addr;
  wire [            255:0] rec_data;
  wire                     rec_done;
  wire                     rec_err;
  wire                     read_idle;
  wire                     write_idle;
  wire [              3:0] event_ecc_corr = 4'd0;
  wire [              3:0] event_ecc_uncorr = 4'd0;
  wire [              2:0] event_read_error = {2'd0, desc_err};
  wire [              2:0] event_write_error;

  wire                     ctrl_enable;
  wire                     enable_rise;
  wire                     abort_request;
  wire                     halted;
  wire                     halt_set;
  wire [              3:0] halt_code;
  wire                     enable_clear;
  wire                     busy;
  wire                     aborting;
  wire [             31:0] dq_base;
  wire [             15:0] dq_size;
  wire [             15:0] dq_tail;
  wire                     dq_size_write;
  wire [             15:0] dq_head;
  wire [             31:0] cq_base;
  wire [             15:0] cq_size;
  wire [             15:0] cq_tail;
  wire                     cq_size_write;
  wire [             15:0] cq_head;
  wire [             31:0] out_base;
  wire [             31:0] out_size;
  wire [             31:0] out_rptr;
  wire                     out_size_write;
  wire [             31:0] out_wptr;
  wire [`ICU_INT_BITS-1:0] queue_int_set;
  wire                     event_done;
  wire                     event_failed;
  wire                     event_lossless;

  icu_regs #(
      .LANES(LANES),
      .SAMPLES_PER_CLOCK(SAMPLES_PER_CLOCK),
      .MAX_COLUMNS(MAX_COLUMNS),
      .SAMPLE_BITS(SAMPLE_BITS)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .ctrl_enable(ctrl_enable),
      .enable_rise(enable_rise),
      .abort_request(abort_request),
      .halted(halted),
      .halt_set(halt_set),
      .halt_code(halt_code),
      .enable_clear(enable_clear),
      .busy(busy),
      .aborting(aborting),
      .dq_base(dq_base),
      .dq_size(dq_size),
      .dq_tail(dq_tail),
      .dq_size_write(dq_size_write),
      .dq_head(dq_head),
      .cq_base(cq_base),
      .cq_size(cq_size),
      .cq_tail(cq_tail),
      .cq_size_write(cq_size_write),
      .cq_head(cq_head),
      .out_base(out_base),
      .out_size(out_size),
      .out_rptr(out_rptr),
      .out_size_write(out_size_write),
      .out_wptr(out_wptr),
      .int_set(queue_int_set | {(|event_ecc_corr), (|event_ecc_uncorr), 4'd0}),
      .event_ecc_corr(event_ecc_corr),
      .event_ecc_uncorr(event_ecc_uncorr),
      .event_read_error(event_read_error),
      .event_write_error(event_write_error),
      .event_lossless(event_lossless),
      .event_done(event_done),
      .event_failed(event_failed),
      .irq(irq)
  );

  assign event_write_error = {2'd0, rec_done && rec_err} + {2'd0, smp_done && smp_err};

  wire [31:0] unused_job_fields;

  icu_job_queue #(
      .MAX_COLUMNS(MAX_COLUMNS),
      .SAMPLE_BITS(SAMPLE_BITS)
  ) u_job_queue (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_enable(ctrl_enable),
      .enable_rise(enable_rise),
      .abort_request(abort_request),
      .halt_set(halt_set),
      .halt_code(halt_code),
      .enable_clear(enable_clear),
      .busy(busy),
      .aborting(aborting),
      .int_set(queue_int_set),
      .event_done(event_done),
      .event_failed(event_failed),
      .event_lossless(event_lossless),
      .dq_base(dq_base),
      .dq_size(dq_size),
      .dq_tail(dq_tail),
      .dq_size_write(dq_size_write),
      .dq_head(dq_head),
      .cq_base(cq_base),
      .cq_size(cq_size),
      .cq_tail(cq_tail),
      .cq_size_write(cq_size_write),
      .cq_head(cq_head),
      .out_size(out_size),
      .out_size_write(out_size_write),
      .out_wptr(ring_wptr),
      .desc_cmd_valid(desc_cmd_valid),
      .desc_cmd_ready(desc_cmd_ready),
      .desc_cmd_addr(desc_cmd_addr),
      .desc_cmd_rows(desc_cmd_rows),
      .desc_cmd_stride(desc_cmd_stride),
      .desc_cmd_bytes(desc_cmd_bytes),
      .desc_cmd_mode(desc_cmd_mode),
      .desc_cmd_width(desc_cmd_width),
      .desc_data_valid(desc_data_valid),
      .desc_data_ready(desc_data_ready),
      .desc_data(desc_data),
      .desc_data_last(desc_data_last),
      .desc_err(desc_err),
      .desc_flush(desc_flush),
      .dma_idle(read_idle && write_idle),
      .rec_valid(rec_valid),
      .rec_ready(rec_ready),
      .rec_addr(rec_addr),
      .rec_data(rec_data),
      .rec_done(rec_done),
      .rec_err(rec_err),
      .out_commit(out_commit),
      .out_commit_ptr(out_commit_ptr),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job_decode(job_decode),
      .job_filter(),
      .job_levels(),
      .job_bits16(),
      .job_decode_back(),
      .job_complete(),
      .job_tag(job_tag),
      .job_width(job_width),
      .job_band(),
      .job_src_addr(job_src_addr),
      .job_src_stride(),
      .job_budget(),
      .job_final_plane(),
      .job_strm_addr(),
      .job_strm_bytes(),
      .job_dst_addr(),
      .job_dst_stride(),
      .ret_valid(ret_valid),
      .ret_ready(ret_ready),
      .ret_tag(ret_tag),
      .ret_status(ret_status),
      .ret_cut(ret_cut),
      .ret_lossless(ret_lossless),
      .ret_decode_back_ran(ret_decode_back_ran),
      .ret_offset(ret_offset),
      .ret_length(ret_length),
      .ret_n_top(ret_n_top),
      .ret_last_plane(ret_last_plane),
      .ret_cut_sub(ret_cut_sub),
      .ret_crc(ret_crc),
      .ret_max_error(ret_max_error),
      .ret_sse(ret_sse),
      .ret_corrected(ret_corrected),
      .sched_flush(sched_flush),
      .abort_rollback(abort_rollback)
  );


  wire [SAMPLES_PER_CLOCK*SAMPLE_BITS-1:0] unused_samples;

  icu_read_dma #(
      .SAMPLES_PER_CLOCK(SAMPLES_PER_CLOCK),
      .SAMPLE_BITS(SAMPLE_BITS)
  ) u_read_dma (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .desc_cmd_valid(desc_cmd_valid),
      .desc_cmd_ready(desc_cmd_ready),
      .desc_cmd_addr(desc_cmd_addr),
      .desc_cmd_rows(desc_cmd_rows),
      .desc_cmd_stride(desc_cmd_stride),
      .desc_cmd_bytes(desc_cmd_bytes),
      .desc_cmd_mode(desc_cmd_mode),
      .desc_cmd_width(desc_cmd_width),
      .desc_data_valid(desc_data_valid),
      .desc_data_ready(desc_data_ready),
      .desc_data(desc_data),
      .desc_data_last(desc_data_last),
      .desc_err(desc_err),
      .desc_flush(desc_flush),
      .src_cmd_valid(1'b0),
      .src_cmd_ready(),
      .src_cmd_addr(32'd0),
      .src_cmd_rows(6'd0),
      .src_cmd_stride(32'd0),
      .src_cmd_bytes(16'd0),
      .src_cmd_mode(2'd0),
      .src_cmd_width(12'd0),
      .src_smp_valid(),
      .src_smp_ready(1'b1),
      .src_smp_data(unused_samples),
      .src_smp_last(),
      .src_err(),
      .src_flush(1'b0),
      .strm_cmd_valid(1'b0),
      .strm_cmd_ready(),
      .strm_cmd_addr(32'd0),
      .strm_cmd_rows(6'd0),
      .strm_cmd_stride(32'd0),
      .strm_cmd_bytes(16'd0),
      .strm_cmd_mode(2'd0),
      .strm_cmd_width(12'd0),
      .strm_data_valid(),
      .strm_data_ready(1'b1),
      .strm_data(),
      .strm_data_last(),
      .strm_err(),
      .strm_flush(1'b0),
      .chk_cmd_valid(1'b0),
      .chk_cmd_ready(),
      .chk_cmd_addr(32'd0),
      .chk_cmd_rows(6'd0),
      .chk_cmd_stride(32'd0),
      .chk_cmd_bytes(16'd0),
      .chk_cmd_mode(2'd0),
      .chk_cmd_width(12'd0),
      .chk_smp_valid(),
      .chk_smp_ready(1'b1),
      .chk_smp_data(),
      .chk_smp_last(),
      .chk_err(),
      .chk_flush(1'b0),
      .idle(read_idle)
  );

  icu_write_dma u_write_dma (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .out_base(out_base),
      .out_size(out_size),
      .out_rptr(out_rptr),
      .out_clear(out_size_write),
      .out_commit(out_commit),
      .out_commit_ptr(out_commit_ptr),
      .out_wptr(out_wptr),
      .strm_begin(1'b0),
      .strm_valid(1'b0),
      .strm_ready(),
      .strm_data(128'd0),
      .strm_last(1'b0),
      .strm_done(),
      .strm_err(),
      .strm_offset(),
      .strm_rollback(abort_rollback),
      .rec_valid(rec_valid),
      .rec_ready(rec_ready),
      .rec_addr(rec_addr),
      .rec_data(rec_data),
      .rec_done(rec_done),
      .rec_err(rec_err),
      .smp_cmd_valid(smp_cmd_valid),
      .smp_cmd_ready(smp_cmd_ready),
      .smp_cmd_addr(smp_cmd_addr),
      .smp_cmd_stride(smp_cmd_stride),
      .smp_cmd_bytes(smp_cmd_bytes),
      .smp_cmd_rows(smp_cmd_rows),
      .smp_valid(smp_valid),
      .smp_ready(smp_ready),
      .smp_data(smp_data),
      .smp_strb(smp_strb),
      .smp_done(smp_done),
      .smp_err(smp_err),
      .smp_flush(sched_flush),
      .smp_stop(1'b0),
      .idle(write_idle)
  );

endmodule
