`include "icu_defs.vh"

module icu_top #(
    parameter LANES = 4,
    parameter SAMPLES_PER_CLOCK = 2,
    parameter MAX_COLUMNS = 2048,
    parameter SAMPLE_BITS = 16
) (
    input wire clk,
    input wire rst_n,

    // apb slave
    input  wire                          s_apb_psel,
    input  wire                          s_apb_penable,
    input  wire                          s_apb_pwrite,
    input  wire [`ICU_APB_ADDR_BITS-1:0] s_apb_paddr,
    input  wire [                  31:0] s_apb_pwdata,
    input  wire [                   3:0] s_apb_pstrb,
    input  wire [                   2:0] s_apb_pprot,
    output wire [                  31:0] s_apb_prdata,
    output wire                          s_apb_pready,
    output wire                          s_apb_pslverr,

    // axi read
    output wire [  `ICU_AXI_ID_BITS-1:0] m_axi_arid,
    output wire [`ICU_AXI_ADDR_BITS-1:0] m_axi_araddr,
    output wire [                   7:0] m_axi_arlen,
    output wire [                   2:0] m_axi_arsize,
    output wire [                   1:0] m_axi_arburst,
    output wire                          m_axi_arlock,
    output wire [                   3:0] m_axi_arcache,
    output wire [                   2:0] m_axi_arprot,
    output wire                          m_axi_arvalid,
    input  wire                          m_axi_arready,
    input  wire [  `ICU_AXI_ID_BITS-1:0] m_axi_rid,
    input  wire [`ICU_AXI_DATA_BITS-1:0] m_axi_rdata,
    input  wire [                   1:0] m_axi_rresp,
    input  wire                          m_axi_rlast,
    input  wire                          m_axi_rvalid,
    output wire                          m_axi_rready,

    // axi write
    output wire [  `ICU_AXI_ID_BITS-1:0] m_axi_awid,
    output wire [`ICU_AXI_ADDR_BITS-1:0] m_axi_awaddr,
    output wire [                   7:0] m_axi_awlen,
    output wire [                   2:0] m_axi_awsize,
    output wire [                   1:0] m_axi_awburst,
    output wire                          m_axi_awlock,
    output wire [                   3:0] m_axi_awcache,
    output wire [                   2:0] m_axi_awprot,
    output wire                          m_axi_awvalid,
    input  wire                          m_axi_awready,
    output wire [`ICU_AXI_DATA_BITS-1:0] m_axi_wdata,
    output wire [`ICU_AXI_STRB_BITS-1:0] m_axi_wstrb,
    output wire                          m_axi_wlast,
    output wire                          m_axi_wvalid,
    input  wire                          m_axi_wready,
    input  wire [  `ICU_AXI_ID_BITS-1:0] m_axi_bid,
    input  wire [                   1:0] m_axi_bresp,
    input  wire                          m_axi_bvalid,
    output wire                          m_axi_bready,

    output wire irq
);

  localparam MAG_BITS = SAMPLE_BITS + 5;
  localparam COEF_BITS = MAG_BITS + 1;
  localparam QUAD_BITS = 4 * COEF_BITS;
  localparam COEF_ADDR_BITS = $clog2(8 * MAX_COLUMNS / LANES);
  localparam SAMPLE_BUS_BITS = SAMPLES_PER_CLOCK * SAMPLE_BITS;
  localparam WIDTH_BITS = `ICU_WIDTH_BITS;
  localparam PLANE_BITS = `ICU_PLANE_BITS;
  localparam ADDR_BITS = `ICU_AXI_ADDR_BITS;
  localparam DATA_BITS = `ICU_AXI_DATA_BITS;

  `include "icu_part_bound.vh"

  localparam LANE_BUFFER_WORDS = 1 << $clog2(lane_part_words(LANES, MAX_COLUMNS));
  localparam LANE_BUFFER_ADDR_BITS = $clog2(LANE_BUFFER_WORDS);
  localparam LANE_LENGTH_BITS = $clog2(MAX_COLUMNS * 19);

  // registers and queue
  wire                                       ctrl_enable;
  wire                                       enable_rise;
  wire                                       abort_request;
  wire                                       halted;
  wire                                       halt_set;
  wire [                                3:0] halt_code;
  wire                                       enable_clear;
  wire                                       queue_busy;
  wire                                       aborting;
  wire [                               31:0] dq_base;
  wire [                               15:0] dq_size;
  wire [                               15:0] dq_tail;
  wire                                       dq_size_write;
  wire [                               15:0] dq_head;
  wire [                               31:0] cq_base;
  wire [                               15:0] cq_size;
  wire [                               15:0] cq_tail;
  wire                                       cq_size_write;
  wire [                               15:0] cq_head;
  wire [                               31:0] out_base;
  wire [                               31:0] out_size;
  wire [                               31:0] out_rptr;
  wire                                       out_size_write;
  wire [                               31:0] out_wptr;
  wire [                               31:0] queue_wptr;
  wire [                  `ICU_INT_BITS-1:0] queue_int_set;
  wire [                  `ICU_INT_BITS-1:0] int_set;
  wire                                       event_done;
  wire                                       event_failed;
  wire                                       event_lossless;
  wire [                                3:0] event_ecc_corr;
  wire [                                3:0] event_ecc_uncorr;
  wire [                                2:0] event_read_error;
  wire [                                2:0] event_write_error;

  // descriptor and record requesters
  wire                                       desc_cmd_valid;
  wire                                       desc_cmd_ready;
  wire [                      ADDR_BITS-1:0] desc_cmd_addr;
  wire [                                5:0] desc_cmd_rows;
  wire [                      ADDR_BITS-1:0] desc_cmd_stride;
  wire [                               15:0] desc_cmd_bytes;
  wire [                                1:0] desc_cmd_mode;
  wire [                     WIDTH_BITS-1:0] desc_cmd_width;
  wire                                       desc_data_valid;
  wire                                       desc_data_ready;
  wire [                      DATA_BITS-1:0] desc_data;
  wire                                       desc_data_last;
  wire                                       desc_err;
  wire                                       desc_flush;
  wire                                       rec_valid;
  wire                                       rec_ready;
  wire [                      ADDR_BITS-1:0] rec_addr;
  wire [                    2*DATA_BITS-1:0] rec_data;
  wire                                       rec_done;
  wire                                       rec_err;
  wire                                       out_commit;
  wire [                      ADDR_BITS-1:0] out_commit_ptr;

  // queue to scheduler
  wire                                       job_valid;
  wire                                       job_ready;
  wire                                       job_decode;
  wire                                       job_filter;
  wire [                                2:0] job_levels;
  wire                                       job_bits16;
  wire                                       job_decode_back;
  wire                                       job_complete;
  wire [                               15:0] job_tag;
  wire [                     WIDTH_BITS-1:0] job_width;
  wire [                               15:0] job_band;
  wire [                               31:0] job_src_addr;
  wire [                               31:0] job_src_stride;
  wire [                               31:0] job_budget;
  wire [                     PLANE_BITS-1:0] job_final_plane;
  wire [                               31:0] job_strm_addr;
  wire [                               31:0] job_strm_bytes;
  wire [                               31:0] job_dst_addr;
  wire [                               31:0] job_dst_stride;
  wire                                       ret_valid;
  wire                                       ret_ready;
  wire [                               15:0] ret_tag;
  wire [                                7:0] ret_status;
  wire                                       ret_cut;
  wire                                       ret_lossless;
  wire                                       ret_decode_back_ran;
  wire [                               31:0] ret_offset;
  wire [                               31:0] ret_length;
  wire [                     PLANE_BITS-1:0] ret_n_top;
  wire [                     PLANE_BITS-1:0] ret_last_plane;
  wire [                                2:0] ret_cut_sub;
  wire [                               31:0] ret_crc;
  wire [                               16:0] ret_max_error;
  wire [                               47:0] ret_sse;
  wire [                               15:0] ret_corrected;
  wire                                       sched_flush;
  wire                                       abort_rollback;
  wire                                       sched_busy;
  wire                                       read_idle;
  wire                                       write_idle;
  wire                                       read_burst_err;
  wire                                       write_burst_err;

  // s1
  wire                                       src_cmd_valid;
  wire                                       src_cmd_ready;
  wire [                      ADDR_BITS-1:0] src_cmd_addr;
  wire [                                5:0] src_cmd_rows;
  wire [                      ADDR_BITS-1:0] src_cmd_stride;
  wire [                               15:0] src_cmd_bytes;
  wire [                                1:0] src_cmd_mode;
  wire [                     WIDTH_BITS-1:0] src_cmd_width;
  wire                                       src_smp_valid;
  wire                                       src_smp_ready;
  wire [                SAMPLE_BUS_BITS-1:0] src_smp_data;
  wire                                       src_smp_last;
  wire                                       src_err;
  wire                                       src_flush;
  wire                                       s1_start;
  wire                                       s1_flush;
  wire [                     WIDTH_BITS-1:0] s1_width;
  wire [                                2:0] s1_levels;
  wire                                       s1_filter;
  wire                                       s1_bits16;
  wire                                       s1_buf;
  wire                                       fwd_done;
  wire                                       tw_done;
  wire [                     PLANE_BITS-1:0] tw_n_top;
  wire [                           4*13-1:0] tw_block_count;
  wire                                       coef_valid;
  wire                                       coef_ready;
  wire [                                2:0] coef_level;
  wire [                                1:0] coef_band;
  wire [                                4:0] coef_row;
  wire [                               10:0] coef_col;
  wire [              SAMPLES_PER_CLOCK-1:0] coef_mask;
  wire [    SAMPLES_PER_CLOCK*COEF_BITS-1:0] coef_data;
  wire [                                1:0] xw_en;
  wire                                       xw_buf;
  wire [                                3:0] xw_bank;
  wire [               2*COEF_ADDR_BITS-1:0] xw_addr;
  wire [                    2*QUAD_BITS-1:0] xw_quad;
  wire [                               19:0] xw_maxplane;

  // s2
  wire                                       s2_start;
  wire                                       s2_flush;
  wire [                     WIDTH_BITS-1:0] s2_width;
  wire [                                2:0] s2_levels;
  wire                                       s2_filter;
  wire                                       s2_bits16;
  wire [                               15:0] s2_band;
  wire [                               15:0] s2_tag;
  wire [                     PLANE_BITS-1:0] s2_n_top;
  wire [                     PLANE_BITS-1:0] s2_final_plane;
  wire [                               31:0] s2_budget;
  wire                                       s2_buf;
  wire [                          LANES-1:0] cr_en;
  wire [           LANES*COEF_ADDR_BITS-1:0] cr_addr;
  wire [                LANES*QUAD_BITS-1:0] cr_quad;
  wire [                        LANES*5-1:0] cr_dmax;
  wire [                        LANES*5-1:0] cr_gmax;
  wire [                          LANES-1:0] cr_corr;
  wire [                          LANES-1:0] cr_uncorr;
  wire [                          LANES-1:0] x_corr;
  wire [                          LANES-1:0] x_uncorr;
  wire [                          LANES-1:0] lane_busy;
  wire [                          LANES-1:0] lane_done;
  wire                                       lane_stop;
  wire [                          LANES-1:0] lane_part_valid;
  wire [                          LANES-1:0] lane_part_ready;
  wire [         LANES*LANE_LENGTH_BITS-1:0] lane_part_bits;
  wire [LANES*(LANE_BUFFER_ADDR_BITS+1)-1:0] lane_part_progress;
  wire [                          LANES-1:0] lane_read_enable;
  wire [    LANES*LANE_BUFFER_ADDR_BITS-1:0] lane_read_address;
  wire [                       LANES*64-1:0] lane_read_data;
  wire [LANES*(LANE_BUFFER_ADDR_BITS+1)-1:0] lane_release;
  wire                                       asm_busy;
  wire                                       asm_done;
  wire [                               31:0] asm_bytes;
  wire [                               31:0] asm_crc;
  wire [                     PLANE_BITS-1:0] asm_last_plane;
  wire                                       asm_cut;
  wire [                                2:0] asm_cut_sub;
  wire [                     PLANE_BITS-1:0] asm_n_top;
  wire                                       strm_begin;
  wire                                       strm_valid;
  wire                                       strm_ready;
  wire [                      DATA_BITS-1:0] strm_data;
  wire                                       strm_last;
  wire                                       strm_done;
  wire                                       strm_err;
  wire [                      ADDR_BITS-1:0] strm_offset;
  wire                                       strm_rollback;

  // s3
  wire                                       s3_start;
  wire                                       s3_flush;
  wire                                       s3_decode;
  wire [                               31:0] s3_addr;
  wire [                               31:0] s3_bytes;
  wire                                       s3_complete;
  wire                                       s3_ring;
  wire [                               31:0] s3_dst_stride;
  wire                                       s3_buf;
  wire                                       dec_done;
  wire [                                7:0] dec_status;
  wire [                     WIDTH_BITS-1:0] dec_width;
  wire [                                2:0] dec_levels;
  wire                                       dec_filter;
  wire                                       dec_bits16;
  wire [                               15:0] dec_band;
  wire [                               15:0] dec_tag;
  wire [                     PLANE_BITS-1:0] dec_n_top;
  wire [                     PLANE_BITS-1:0] dec_final;
  wire [                               31:0] dec_budget;
  wire [                               31:0] dec_bytes;
  wire [                     PLANE_BITS-1:0] dec_last_plane;
  wire                                       dec_cut;
  wire [                                2:0] dec_cut_sub;
  wire [                               31:0] dec_crc;
  wire [                          LANES-1:0] y_decode_corr;
  wire                                       y_decode_uncorr;
  wire                                       strm_cmd_valid;
  wire                                       strm_cmd_ready;
  wire [                      ADDR_BITS-1:0] strm_cmd_addr;
  wire [                                5:0] strm_cmd_rows;
  wire [                      ADDR_BITS-1:0] strm_cmd_stride;
  wire [                               15:0] strm_cmd_bytes;
  wire [                                1:0] strm_cmd_mode;
  wire [                     WIDTH_BITS-1:0] strm_cmd_width;
  wire                                       strm_data_valid;
  wire                                       strm_data_ready;
  wire [                      DATA_BITS-1:0] strm_rd_data;
  wire                                       strm_data_last;
  wire                                       strm_rd_err;
  wire                                       strm_rd_flush;
  wire                                       y_clear;
  wire [                          LANES-1:0] yl_rd_en;
  wire [           LANES*COEF_ADDR_BITS-1:0] yl_rd_addr;
  wire [                LANES*QUAD_BITS-1:0] yl_rd_quad;
  wire [                          LANES-1:0] yl_rd_written;
  wire [                          LANES-1:0] yl_rd_corr;
  wire [                          LANES-1:0] yl_rd_uncorr;
  wire [                          LANES-1:0] yl_wr_en;
  wire [           LANES*COEF_ADDR_BITS-1:0] yl_wr_addr;
  wire [                LANES*QUAD_BITS-1:0] yl_wr_quad;

  // s4
  wire                                       s4_start;
  wire                                       s4_flush;
  wire                                       s4_decode;
  wire [                     WIDTH_BITS-1:0] s4_width;
  wire [                                2:0] s4_levels;
  wire                                       s4_filter;
  wire                                       s4_bits16;
  wire                                       s4_buf;
  wire                                       inv_done;
  wire                                       inv_ecc_error;
  wire                                       yr_en;
  wire [                                1:0] yr_bank;
  wire [                 COEF_ADDR_BITS-1:0] yr_addr;
  wire [                      QUAD_BITS-1:0] yr_quad;
  wire                                       yr_corr;
  wire                                       yr_uncorr;
  wire                                       inv_out_valid;
  wire                                       inv_out_ready;
  wire [                SAMPLE_BUS_BITS-1:0] inv_out_data;
  wire                                       inv_out_last;
  wire                                       chk_cmd_valid;
  wire                                       chk_cmd_ready;
  wire [                      ADDR_BITS-1:0] chk_cmd_addr;
  wire [                                5:0] chk_cmd_rows;
  wire [                      ADDR_BITS-1:0] chk_cmd_stride;
  wire [                               15:0] chk_cmd_bytes;
  wire [                                1:0] chk_cmd_mode;
  wire [                     WIDTH_BITS-1:0] chk_cmd_width;
  wire                                       chk_smp_valid;
  wire                                       chk_smp_ready;
  wire [                SAMPLE_BUS_BITS-1:0] chk_smp_data;
  wire                                       chk_smp_last;
  wire                                       chk_err;
  wire                                       chk_flush;
  wire                                       quality_in_valid;
  wire                                       quality_in_ready;
  wire [                SAMPLE_BUS_BITS-1:0] quality_in_data;
  wire                                       quality_start;
  wire                                       pack_start;
  wire                                       quality_done;
  wire [                               16:0] quality_max_error;
  wire [                               47:0] quality_sse;
  wire                                       pack_in_valid;
  wire                                       pack_in_ready;
  wire [                SAMPLE_BUS_BITS-1:0] pack_in_data;
  wire                                       smp_cmd_valid;
  wire                                       smp_cmd_ready;
  wire [                      ADDR_BITS-1:0] smp_cmd_addr;
  wire [                      ADDR_BITS-1:0] smp_cmd_stride;
  wire [                               15:0] smp_cmd_bytes;
  wire [                                5:0] smp_cmd_rows;
  wire                                       smp_valid;
  wire                                       smp_ready;
  wire [                      DATA_BITS-1:0] smp_data;
  wire [             `ICU_AXI_STRB_BITS-1:0] smp_strb;
  wire                                       smp_done;
  wire                                       smp_err;
  wire                                       smp_stop;
  wire                                       pack_flush;

  // interrupt and counter events
  assign int_set[`ICU_INT_ECC_CORR] = queue_int_set[`ICU_INT_ECC_CORR] || (event_ecc_corr != 4'd0);
  assign int_set[`ICU_INT_ECC_UNCORR] = queue_int_set[`ICU_INT_ECC_UNCORR] || (event_ecc_uncorr != 4'd0);
  assign int_set[`ICU_INT_LOSSLESS:0] = queue_int_set[`ICU_INT_LOSSLESS:0];
  assign event_read_error = {2'd0, read_burst_err};
  assign event_write_error = {2'd0, write_burst_err};

  // registers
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
      .busy(queue_busy),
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
      .int_set(int_set),
      .event_ecc_corr(event_ecc_corr),
      .event_ecc_uncorr(event_ecc_uncorr),
      .event_read_error(event_read_error),
      .event_write_error(event_write_error),
      .event_lossless(event_lossless),
      .event_done(event_done),
      .event_failed(event_failed),
      .irq(irq)
  );

  // descriptor queue and completion records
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
      .busy(queue_busy),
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
      .out_wptr(queue_wptr),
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
      .job_filter(job_filter),
      .job_levels(job_levels),
      .job_bits16(job_bits16),
      .job_decode_back(job_decode_back),
      .job_complete(job_complete),
      .job_tag(job_tag),
      .job_width(job_width),
      .job_band(job_band),
      .job_src_addr(job_src_addr),
      .job_src_stride(job_src_stride),
      .job_budget(job_budget),
      .job_final_plane(job_final_plane),
      .job_strm_addr(job_strm_addr),
      .job_strm_bytes(job_strm_bytes),
      .job_dst_addr(job_dst_addr),
      .job_dst_stride(job_dst_stride),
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

  // segment scheduler
  icu_scheduler #(
      .LANES(LANES),
      .SAMPLES_PER_CLOCK(SAMPLES_PER_CLOCK),
      .SAMPLE_BITS(SAMPLE_BITS)
  ) u_scheduler (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job_decode(job_decode),
      .job_filter(job_filter),
      .job_levels(job_levels),
      .job_bits16(job_bits16),
      .job_decode_back(job_decode_back),
      .job_complete(job_complete),
      .job_tag(job_tag),
      .job_width(job_width),
      .job_band(job_band),
      .job_src_addr(job_src_addr),
      .job_src_stride(job_src_stride),
      .job_budget(job_budget),
      .job_final_plane(job_final_plane),
      .job_strm_addr(job_strm_addr),
      .job_strm_bytes(job_strm_bytes),
      .job_dst_addr(job_dst_addr),
      .job_dst_stride(job_dst_stride),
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
      .flush(sched_flush),
      .abort_rollback(abort_rollback),
      .busy(sched_busy),
      .out_base(out_base),
      .x_corr(x_corr),
      .x_uncorr(x_uncorr),
      .y_decode_corr(y_decode_corr),
      .y_decode_uncorr(y_decode_uncorr),
      .y_read_corr(yr_corr),
      .y_read_uncorr(yr_uncorr),
      .event_ecc_corr(event_ecc_corr),
      .event_ecc_uncorr(event_ecc_uncorr),
      .src_cmd_valid(src_cmd_valid),
      .src_cmd_ready(src_cmd_ready),
      .src_cmd_addr(src_cmd_addr),
      .src_cmd_rows(src_cmd_rows),
      .src_cmd_stride(src_cmd_stride),
      .src_cmd_bytes(src_cmd_bytes),
      .src_cmd_mode(src_cmd_mode),
      .src_cmd_width(src_cmd_width),
      .src_err(src_err),
      .src_flush(src_flush),
      .s1_start(s1_start),
      .s1_flush(s1_flush),
      .s1_width(s1_width),
      .s1_levels(s1_levels),
      .s1_filter(s1_filter),
      .s1_bits16(s1_bits16),
      .s1_buf(s1_buf),
      .fwd_done(fwd_done),
      .tw_done(tw_done),
      .tw_n_top(tw_n_top),
      .s2_start(s2_start),
      .s2_flush(s2_flush),
      .s2_width(s2_width),
      .s2_levels(s2_levels),
      .s2_filter(s2_filter),
      .s2_bits16(s2_bits16),
      .s2_band(s2_band),
      .s2_tag(s2_tag),
      .s2_n_top(s2_n_top),
      .s2_final_plane(s2_final_plane),
      .s2_budget(s2_budget),
      .s2_buf(s2_buf),
      .asm_done(asm_done),
      .asm_bytes(asm_bytes),
      .asm_crc(asm_crc),
      .asm_last_plane(asm_last_plane),
      .asm_cut(asm_cut),
      .asm_cut_sub(asm_cut_sub),
      .strm_begin(strm_begin),
      .strm_done(strm_done),
      .strm_err(strm_err),
      .strm_offset(strm_offset),
      .strm_rollback(strm_rollback),
      .s3_start(s3_start),
      .s3_flush(s3_flush),
      .s3_decode(s3_decode),
      .s3_addr(s3_addr),
      .s3_bytes(s3_bytes),
      .s3_complete(s3_complete),
      .s3_ring(s3_ring),
      .s3_dst_stride(s3_dst_stride),
      .s3_buf(s3_buf),
      .dec_done(dec_done),
      .dec_status(dec_status),
      .dec_width(dec_width),
      .dec_levels(dec_levels),
      .dec_filter(dec_filter),
      .dec_bits16(dec_bits16),
      .dec_n_top(dec_n_top),
      .dec_last_plane(dec_last_plane),
      .dec_cut(dec_cut),
      .dec_bytes(dec_bytes),
      .dec_crc(dec_crc),
      .s4_start(s4_start),
      .s4_flush(s4_flush),
      .s4_decode(s4_decode),
      .s4_width(s4_width),
      .s4_levels(s4_levels),
      .s4_filter(s4_filter),
      .s4_bits16(s4_bits16),
      .s4_buf(s4_buf),
      .inv_done(inv_done),
      .inv_ecc_error(inv_ecc_error),
      .chk_cmd_valid(chk_cmd_valid),
      .chk_cmd_ready(chk_cmd_ready),
      .chk_cmd_addr(chk_cmd_addr),
      .chk_cmd_rows(chk_cmd_rows),
      .chk_cmd_stride(chk_cmd_stride),
      .chk_cmd_bytes(chk_cmd_bytes),
      .chk_cmd_mode(chk_cmd_mode),
      .chk_cmd_width(chk_cmd_width),
      .chk_err(chk_err),
      .chk_flush(chk_flush),
      .quality_done(quality_done),
      .quality_max_error(quality_max_error),
      .quality_sse(quality_sse),
      .smp_cmd_valid(smp_cmd_valid),
      .smp_cmd_ready(smp_cmd_ready),
      .smp_cmd_addr(smp_cmd_addr),
      .smp_cmd_stride(smp_cmd_stride),
      .smp_cmd_bytes(smp_cmd_bytes),
      .smp_cmd_rows(smp_cmd_rows),
      .smp_done(smp_done),
      .smp_err(smp_err),
      .smp_stop(smp_stop),
      .inv_out_valid(inv_out_valid),
      .inv_out_ready(inv_out_ready),
      .inv_out_data(inv_out_data),
      .quality_in_valid(quality_in_valid),
      .quality_in_ready(quality_in_ready),
      .quality_in_data(quality_in_data),
      .pack_in_valid(pack_in_valid),
      .pack_in_ready(pack_in_ready),
      .pack_in_data(pack_in_data)
  );

  // axi read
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
      .src_cmd_valid(src_cmd_valid),
      .src_cmd_ready(src_cmd_ready),
      .src_cmd_addr(src_cmd_addr),
      .src_cmd_rows(src_cmd_rows),
      .src_cmd_stride(src_cmd_stride),
      .src_cmd_bytes(src_cmd_bytes),
      .src_cmd_mode(src_cmd_mode),
      .src_cmd_width(src_cmd_width),
      .src_smp_valid(src_smp_valid),
      .src_smp_ready(src_smp_ready),
      .src_smp_data(src_smp_data),
      .src_smp_last(src_smp_last),
      .src_err(src_err),
      .src_flush(src_flush),
      .strm_cmd_valid(strm_cmd_valid),
      .strm_cmd_ready(strm_cmd_ready),
      .strm_cmd_addr(strm_cmd_addr),
      .strm_cmd_rows(strm_cmd_rows),
      .strm_cmd_stride(strm_cmd_stride),
      .strm_cmd_bytes(strm_cmd_bytes),
      .strm_cmd_mode(strm_cmd_mode),
      .strm_cmd_width(strm_cmd_width),
      .strm_data_valid(strm_data_valid),
      .strm_data_ready(strm_data_ready),
      .strm_data(strm_rd_data),
      .strm_data_last(strm_data_last),
      .strm_err(strm_rd_err),
      .strm_flush(strm_rd_flush),
      .chk_cmd_valid(chk_cmd_valid),
      .chk_cmd_ready(chk_cmd_ready),
      .chk_cmd_addr(chk_cmd_addr),
      .chk_cmd_rows(chk_cmd_rows),
      .chk_cmd_stride(chk_cmd_stride),
      .chk_cmd_bytes(chk_cmd_bytes),
      .chk_cmd_mode(chk_cmd_mode),
      .chk_cmd_width(chk_cmd_width),
      .chk_smp_valid(chk_smp_valid),
      .chk_smp_ready(chk_smp_ready),
      .chk_smp_data(chk_smp_data),
      .chk_smp_last(chk_smp_last),
      .chk_err(chk_err),
      .chk_flush(chk_flush),
      .burst_err(read_burst_err),
      .idle(read_idle)
  );

  // axi write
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
      .strm_begin(strm_begin),
      .strm_valid(strm_valid),
      .strm_ready(strm_ready),
      .strm_data(strm_data),
      .strm_last(strm_last),
      .strm_done(strm_done),
      .strm_err(strm_err),
      .strm_offset(strm_offset),
      .strm_rollback(strm_rollback),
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
      .smp_flush(s4_flush),
      .smp_stop(smp_stop),
      .burst_err(write_burst_err),
      .idle(write_idle)
  );

  // s1: forward transform and tree writer
  icu_fwd_dwt #(
      .SAMPLES_PER_CLOCK(SAMPLES_PER_CLOCK),
      .MAX_COLUMNS(MAX_COLUMNS),
      .SAMPLE_BITS(SAMPLE_BITS),
      .COEF_BITS(COEF_BITS)
  ) u_fwd_dwt (
      .clk(clk),
      .rst_n(rst_n),
      .start(s1_start),
      .flush(s1_flush),
      .cfg_width(s1_width),
      .cfg_levels(s1_levels),
      .cfg_filter(s1_filter),
      .cfg_bits16(s1_bits16),
      .done(fwd_done),
      .in_valid(src_smp_valid),
      .in_ready(src_smp_ready),
      .in_data(src_smp_data),
      .out_valid(coef_valid),
      .out_ready(coef_ready),
      .out_level(coef_level),
      .out_band(coef_band),
      .out_row(coef_row),
      .out_col(coef_col),
      .out_mask(coef_mask),
      .out_data(coef_data)
  );

  icu_tree_writer #(
      .LANES(LANES),
      .SAMPLES_PER_CLOCK(SAMPLES_PER_CLOCK),
      .MAX_COLUMNS(MAX_COLUMNS),
      .SAMPLE_BITS(SAMPLE_BITS),
      .COEF_BITS(COEF_BITS)
  ) u_tree_writer (
      .clk(clk),
      .rst_n(rst_n),
      .start(s1_start),
      .flush(s1_flush),
      .cfg_width(s1_width),
      .cfg_levels(s1_levels),
      .cfg_buf(s1_buf),
      .done(tw_done),
      .n_top(tw_n_top),
      .block_count(tw_block_count),
      .in_valid(coef_valid),
      .in_ready(coef_ready),
      .in_level(coef_level),
      .in_band(coef_band),
      .in_row(coef_row),
      .in_col(coef_col),
      .in_mask(coef_mask),
      .in_data(coef_data),
      .wr_en(xw_en),
      .wr_buf(xw_buf),
      .wr_bank(xw_bank),
      .wr_addr(xw_addr),
      .wr_quad(xw_quad),
      .wr_maxplane(xw_maxplane)
  );

  // coefficient buffers x0 and x1
  icu_coef_store #(
      .LANES(LANES),
      .SAMPLE_BITS(SAMPLE_BITS),
      .MAX_COLUMNS(MAX_COLUMNS),
      .COEF_BITS(COEF_BITS)
  ) u_coef_store (
      .clk(clk),
      .rst_n(rst_n),
      .clear(s2_start),
      .wr_en(xw_en),
      .wr_buf(xw_buf),
      .wr_bank(xw_bank),
      .wr_addr(xw_addr),
      .wr_quad(xw_quad),
      .wr_maxplane(xw_maxplane),
      .cr_en(cr_en),
      .cr_buf(s2_buf),
      .cr_addr(cr_addr),
      .cr_quad(cr_quad),
      .cr_dmax(cr_dmax),
      .cr_gmax(cr_gmax),
      .cr_corr(cr_corr),
      .cr_uncorr(cr_uncorr)
  );

  // s2: encoder lanes and stream assembler
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_enc_lane
      icu_enc_lane #(
          .LANES(LANES),
          .LANE(lane),
          .MAX_COLUMNS(MAX_COLUMNS),
          .SAMPLE_BITS(SAMPLE_BITS),
          .BUFFER_WORDS(LANE_BUFFER_WORDS)
      ) u_enc_lane (
          .clk(clk),
          .rst_n(rst_n),
          .start(s2_start),
          .flush(s2_flush),
          .stop(lane_stop),
          .cfg_width(s2_width),
          .cfg_levels(s2_levels),
          .cfg_n_top(s2_n_top),
          .cfg_final(s2_final_plane),
          .busy(lane_busy[lane]),
          .done(lane_done[lane]),
          .cr_en(cr_en[lane]),
          .cr_addr(cr_addr[lane*COEF_ADDR_BITS+:COEF_ADDR_BITS]),
          .cr_quad(cr_quad[lane*QUAD_BITS+:QUAD_BITS]),
          .cr_dmax(cr_dmax[lane*5+:5]),
          .cr_gmax(cr_gmax[lane*5+:5]),
          .cr_corr(cr_corr[lane]),
          .cr_uncorr(cr_uncorr[lane]),
          .ecc_corrected(x_corr[lane]),
          .ecc_uncorrectable(x_uncorr[lane]),
          .part_valid(lane_part_valid[lane]),
          .part_ready(lane_part_ready[lane]),
          .part_bits(lane_part_bits[lane*LANE_LENGTH_BITS+:LANE_LENGTH_BITS]),
          .part_progress(lane_part_progress[lane*(LANE_BUFFER_ADDR_BITS+1)+:LANE_BUFFER_ADDR_BITS+1]),
          .buffer_read_enable(lane_read_enable[lane]),
          .buffer_read_address(lane_read_address[lane*LANE_BUFFER_ADDR_BITS+:LANE_BUFFER_ADDR_BITS]),
          .buffer_read_data(lane_read_data[lane*64+:64]),
          .buffer_release(lane_release[lane*(LANE_BUFFER_ADDR_BITS+1)+:LANE_BUFFER_ADDR_BITS+1])
      );
    end
  endgenerate

  icu_assembler #(
      .LANES(LANES),
      .MAX_COLUMNS(MAX_COLUMNS),
      .BUFFER_WORDS(LANE_BUFFER_WORDS)
  ) u_assembler (
      .clk(clk),
      .rst_n(rst_n),
      .start(s2_start),
      .flush(s2_flush),
      .cfg_width(s2_width),
      .cfg_levels(s2_levels),
      .cfg_filter(s2_filter),
      .cfg_bits16(s2_bits16),
      .cfg_band(s2_band),
      .cfg_tag(s2_tag),
      .cfg_n_top(s2_n_top),
      .cfg_final(s2_final_plane),
      .cfg_budget(s2_budget),
      .busy(asm_busy),
      .done(asm_done),
      .result_bytes(asm_bytes),
      .result_crc(asm_crc),
      .result_last_plane(asm_last_plane),
      .result_cut(asm_cut),
      .result_cut_sub(asm_cut_sub),
      .result_n_top(asm_n_top),
      .lane_stop(lane_stop),
      .lane_part_valid(lane_part_valid),
      .lane_part_ready(lane_part_ready),
      .lane_part_bits(lane_part_bits),
      .lane_part_progress(lane_part_progress),
      .lane_read_enable(lane_read_enable),
      .lane_read_address(lane_read_address),
      .lane_read_data(lane_read_data),
      .lane_release(lane_release),
      .strm_begin(strm_begin),
      .strm_valid(strm_valid),
      .strm_ready(strm_ready),
      .strm_data(strm_data),
      .strm_last(strm_last)
  );

  // s3: decoder front end with its lanes
  icu_dec_front #(
      .LANES(LANES),
      .SAMPLE_BITS(SAMPLE_BITS),
      .MAX_COLUMNS(MAX_COLUMNS),
      .COEF_BITS(COEF_BITS)
  ) u_dec_front (
      .clk(clk),
      .rst_n(rst_n),
      .flush(s3_flush),
      .start(s3_start),
      .cfg_addr(s3_addr),
      .cfg_length(s3_bytes),
      .cfg_complete(s3_complete),
      .cfg_wrap(s3_ring),
      .cfg_ring_base(out_base),
      .cfg_ring_size(out_size),
      .cfg_check_stride(s3_decode),
      .cfg_dest_stride(s3_dst_stride),
      .done(dec_done),
      .status(dec_status),
      .hdr_width(dec_width),
      .hdr_levels(dec_levels),
      .hdr_filter(dec_filter),
      .hdr_bits16(dec_bits16),
      .hdr_band(dec_band),
      .hdr_tag(dec_tag),
      .hdr_n_top(dec_n_top),
      .hdr_final(dec_final),
      .hdr_budget(dec_budget),
      .bytes_consumed(dec_bytes),
      .last_plane(dec_last_plane),
      .cut(dec_cut),
      .cut_sub(dec_cut_sub),
      .crc(dec_crc),
      .ecc_error(y_decode_uncorr),
      .ecc_corr(y_decode_corr),
      .strm_cmd_valid(strm_cmd_valid),
      .strm_cmd_ready(strm_cmd_ready),
      .strm_cmd_addr(strm_cmd_addr),
      .strm_cmd_rows(strm_cmd_rows),
      .strm_cmd_stride(strm_cmd_stride),
      .strm_cmd_bytes(strm_cmd_bytes),
      .strm_cmd_mode(strm_cmd_mode),
      .strm_cmd_width(strm_cmd_width),
      .strm_data_valid(strm_data_valid),
      .strm_data_ready(strm_data_ready),
      .strm_data(strm_rd_data),
      .strm_data_last(strm_data_last),
      .strm_err(strm_rd_err),
      .strm_flush(strm_rd_flush),
      .y_clear(y_clear),
      .yl_rd_en(yl_rd_en),
      .yl_rd_addr(yl_rd_addr),
      .yl_rd_quad(yl_rd_quad),
      .yl_rd_written(yl_rd_written),
      .yl_rd_corr(yl_rd_corr),
      .yl_rd_uncorr(yl_rd_uncorr),
      .yl_wr_en(yl_wr_en),
      .yl_wr_addr(yl_wr_addr),
      .yl_wr_quad(yl_wr_quad)
  );

  // reconstruction buffers y0 and y1
  icu_recon_store #(
      .LANES(LANES),
      .SAMPLE_BITS(SAMPLE_BITS),
      .MAX_COLUMNS(MAX_COLUMNS),
      .COEF_BITS(COEF_BITS)
  ) u_recon_store (
      .clk(clk),
      .rst_n(rst_n),
      .wr_buf(s3_buf),
      .clear(y_clear),
      .ln_rd_en(yl_rd_en),
      .ln_rd_addr(yl_rd_addr),
      .ln_rd_quad(yl_rd_quad),
      .ln_rd_written(yl_rd_written),
      .ln_rd_corr(yl_rd_corr),
      .ln_rd_uncorr(yl_rd_uncorr),
      .ln_wr_en(yl_wr_en),
      .ln_wr_addr(yl_wr_addr),
      .ln_wr_quad(yl_wr_quad),
      .yr_buf(s4_buf),
      .yr_en(yr_en),
      .yr_bank(yr_bank),
      .yr_addr(yr_addr),
      .yr_quad(yr_quad),
      .yr_corr(yr_corr),
      .yr_uncorr(yr_uncorr)
  );

  // s4: inverse transform, quality monitor, sample packer
  assign quality_start = s4_start && !s4_decode;
  assign pack_start = s4_start && s4_decode;
  assign pack_flush = s4_flush || smp_stop;

  icu_inv_dwt #(
      .LANES(LANES),
      .SAMPLES_PER_CLOCK(SAMPLES_PER_CLOCK),
      .MAX_COLUMNS(MAX_COLUMNS),
      .SAMPLE_BITS(SAMPLE_BITS),
      .COEF_BITS(COEF_BITS)
  ) u_inv_dwt (
      .clk(clk),
      .rst_n(rst_n),
      .start(s4_start),
      .flush(s4_flush),
      .cfg_width(s4_width),
      .cfg_levels(s4_levels),
      .cfg_filter(s4_filter),
      .cfg_bits16(s4_bits16),
      .done(inv_done),
      .ecc_error(inv_ecc_error),
      .yr_en(yr_en),
      .yr_bank(yr_bank),
      .yr_addr(yr_addr),
      .yr_quad(yr_quad),
      .yr_uncorr(yr_uncorr),
      .out_valid(inv_out_valid),
      .out_ready(inv_out_ready),
      .out_data(inv_out_data),
      .out_last(inv_out_last)
  );

  icu_quality #(
      .SAMPLES_PER_CLOCK(SAMPLES_PER_CLOCK),
      .SAMPLE_BITS(SAMPLE_BITS)
  ) u_quality (
      .clk(clk),
      .rst_n(rst_n),
      .flush(s4_flush),
      .start(quality_start),
      .cfg_width(s4_width),
      .done(quality_done),
      .max_error(quality_max_error),
      .sse(quality_sse),
      .dec_valid(quality_in_valid),
      .dec_ready(quality_in_ready),
      .dec_data(quality_in_data),
      .chk_valid(chk_smp_valid),
      .chk_ready(chk_smp_ready),
      .chk_data(chk_smp_data)
  );

  icu_sample_pack #(
      .SAMPLES_PER_CLOCK(SAMPLES_PER_CLOCK),
      .SAMPLE_BITS(SAMPLE_BITS)
  ) u_sample_pack (
      .clk(clk),
      .rst_n(rst_n),
      .start(pack_start),
      .flush(pack_flush),
      .cfg_width(s4_width),
      .cfg_bits16(s4_bits16),
      .in_valid(pack_in_valid),
      .in_ready(pack_in_ready),
      .in_data(pack_in_data),
      .out_valid(smp_valid),
      .out_ready(smp_ready),
      .out_data(smp_data),
      .out_strb(smp_strb)
  );

  // outputs left open on purpose: status and header echoes not used by the record, the queue's copy
  // of the output ring pointer, the tree writer's block counts, lane handshakes the assembler already
  // tracks, the read requesters' own last flags, and the scheduler's busy flag
  wire unused_top = &{1'b0, halted, queue_wptr, tw_block_count, lane_busy, lane_done, asm_busy, asm_n_top,
                      dec_band, dec_tag, dec_final, dec_budget, src_smp_last, chk_smp_last, inv_out_last,
                      dec_cut_sub, sched_busy};

endmodule
