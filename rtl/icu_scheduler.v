`include "icu_defs.vh"

module icu_scheduler #(
    parameter LANES = 4,
    parameter SAMPLES_PER_CLOCK = 2,
    parameter SAMPLE_BITS = 16,
    parameter SLOT_BITS = 3
) (
    input wire clk,
    input wire rst_n,

    // jobs from the queue
    input  wire                       job_valid,
    output wire                       job_ready,
    input  wire                       job_decode,
    input  wire                       job_filter,
    input  wire [                2:0] job_levels,
    input  wire                       job_bits16,
    input  wire                       job_decode_back,
    input  wire                       job_complete,
    input  wire [               15:0] job_tag,
    input  wire [`ICU_WIDTH_BITS-1:0] job_width,
    input  wire [               15:0] job_band,
    input  wire [               31:0] job_src_addr,
    input  wire [               31:0] job_src_stride,
    input  wire [               31:0] job_budget,
    input  wire [`ICU_PLANE_BITS-1:0] job_final_plane,
    input  wire [               31:0] job_strm_addr,
    input  wire [               31:0] job_strm_bytes,
    input  wire [               31:0] job_dst_addr,
    input  wire [               31:0] job_dst_stride,

    // results to the queue, in job order
    output wire                       ret_valid,
    input  wire                       ret_ready,
    output wire [               15:0] ret_tag,
    output wire [                7:0] ret_status,
    output wire                       ret_cut,
    output wire                       ret_lossless,
    output wire                       ret_decode_back_ran,
    output wire [               31:0] ret_offset,
    output wire [               31:0] ret_length,
    output wire [`ICU_PLANE_BITS-1:0] ret_n_top,
    output wire [`ICU_PLANE_BITS-1:0] ret_last_plane,
    output wire [                2:0] ret_cut_sub,
    output wire [               31:0] ret_crc,
    output wire [               16:0] ret_max_error,
    output wire [               47:0] ret_sse,
    output wire [               15:0] ret_corrected,

    // abort
    input  wire flush,
    input  wire abort_rollback,
    output wire busy,

    // output ring
    input wire [31:0] out_base,

    // ecc events
    input  wire [LANES-1:0] x_corr,
    input  wire [LANES-1:0] x_uncorr,
    input  wire [LANES-1:0] y_decode_corr,
    input  wire             y_decode_uncorr,
    input  wire             y_read_corr,
    input  wire             y_read_uncorr,
    output reg  [      3:0] event_ecc_corr,
    output reg  [      3:0] event_ecc_uncorr,

    // s1 ingest: source read, forward transform, tree writer
    output reg                        src_cmd_valid,
    input  wire                       src_cmd_ready,
    output wire [               31:0] src_cmd_addr,
    output wire [                5:0] src_cmd_rows,
    output wire [               31:0] src_cmd_stride,
    output wire [               15:0] src_cmd_bytes,
    output wire [                1:0] src_cmd_mode,
    output wire [`ICU_WIDTH_BITS-1:0] src_cmd_width,
    input  wire                       src_err,
    output wire                       src_flush,
    output reg                        s1_start,
    output wire                       s1_flush,
    output wire [`ICU_WIDTH_BITS-1:0] s1_width,
    output wire [                2:0] s1_levels,
    output wire                       s1_filter,
    output wire                       s1_bits16,
    output wire                       s1_buf,
    input  wire                       fwd_done,
    input  wire                       tw_done,
    input  wire [`ICU_PLANE_BITS-1:0] tw_n_top,

    // s2 encode: lanes, assembler, stream writes
    output reg                        s2_start,
    output wire                       s2_flush,
    output wire [`ICU_WIDTH_BITS-1:0] s2_width,
    output wire [                2:0] s2_levels,
    output wire                       s2_filter,
    output wire                       s2_bits16,
    output wire [               15:0] s2_band,
    output wire [               15:0] s2_tag,
    output wire [`ICU_PLANE_BITS-1:0] s2_n_top,
    output wire [`ICU_PLANE_BITS-1:0] s2_final_plane,
    output wire [               31:0] s2_budget,
    output wire                       s2_buf,
    input  wire                       asm_done,
    input  wire [               31:0] asm_bytes,
    input  wire [               31:0] asm_crc,
    input  wire [`ICU_PLANE_BITS-1:0] asm_last_plane,
    input  wire                       asm_cut,
    input  wire [                2:0] asm_cut_sub,
    input  wire                       strm_begin,
    input  wire                       strm_done,
    input  wire                       strm_err,
    input  wire [               31:0] strm_offset,
    output wire                       strm_rollback,

    // s3 decode: stream read, decoder front end and lanes into y
    output reg                        s3_start,
    output wire                       s3_flush,
    output wire                       s3_decode,
    output wire [               31:0] s3_addr,
    output wire [               31:0] s3_bytes,
    output wire                       s3_complete,
    output wire                       s3_ring,
    output wire [               31:0] s3_dst_stride,
    output wire                       s3_buf,
    input  wire                       dec_done,
    input  wire [                7:0] dec_status,
    input  wire [`ICU_WIDTH_BITS-1:0] dec_width,
    input  wire [                2:0] dec_levels,
    input  wire                       dec_filter,
    input  wire                       dec_bits16,
    input  wire [`ICU_PLANE_BITS-1:0] dec_n_top,
    input  wire [`ICU_PLANE_BITS-1:0] dec_last_plane,
    input  wire                       dec_cut,
    input  wire [               31:0] dec_bytes,
    input  wire [               31:0] dec_crc,

    // s4 check or sample store: inverse transform, second read, quality, packer
    output reg                        s4_start,
    output wire                       s4_flush,
    output wire                       s4_decode,
    output wire [`ICU_WIDTH_BITS-1:0] s4_width,
    output wire [                2:0] s4_levels,
    output wire                       s4_filter,
    output wire                       s4_bits16,
    output wire                       s4_buf,
    input  wire                       inv_done,
    input  wire                       inv_ecc_error,
    output reg                        chk_cmd_valid,
    input  wire                       chk_cmd_ready,
    output wire [               31:0] chk_cmd_addr,
    output wire [                5:0] chk_cmd_rows,
    output wire [               31:0] chk_cmd_stride,
    output wire [               15:0] chk_cmd_bytes,
    output wire [                1:0] chk_cmd_mode,
    output wire [`ICU_WIDTH_BITS-1:0] chk_cmd_width,
    input  wire                       chk_err,
    output wire                       chk_flush,
    input  wire                       quality_done,
    input  wire [               16:0] quality_max_error,
    input  wire [               47:0] quality_sse,
    output reg                        smp_cmd_valid,
    input  wire                       smp_cmd_ready,
    output wire [               31:0] smp_cmd_addr,
    output wire [               31:0] smp_cmd_stride,
    output wire [               15:0] smp_cmd_bytes,
    output wire [                5:0] smp_cmd_rows,
    input  wire                       smp_done,
    input  wire                       smp_err,
    output wire                       smp_stop,

    // s4 sample routing
    input  wire                                     inv_out_valid,
    output wire                                     inv_out_ready,
    input  wire [SAMPLES_PER_CLOCK*SAMPLE_BITS-1:0] inv_out_data,
    output wire                                     quality_in_valid,
    input  wire                                     quality_in_ready,
    output wire [SAMPLES_PER_CLOCK*SAMPLE_BITS-1:0] quality_in_data,
    output wire                                     pack_in_valid,
    input  wire                                     pack_in_ready,
    output wire [SAMPLES_PER_CLOCK*SAMPLE_BITS-1:0] pack_in_data
);

  localparam SLOTS = 1 << SLOT_BITS;
  localparam PTR_BITS = SLOT_BITS + 1;
  localparam [5:0] SEG_ROWS = `ICU_SEG_ROWS;
  localparam [15:0] CORR_MAX = 16'hFFFF;

  // Slot table: descriptor. Words 2 to 5 are kept as they came, which are the source address, source
  // stride, budget and final plane of an encode job, and the stream address, stream bytes, destination
  // and destination stride of a decode job.
  reg                           decode_reg                                [0:SLOTS-1];
  reg                           filter_reg                                [0:SLOTS-1];
  reg     [                2:0] levels_reg                                [0:SLOTS-1];
  reg                           bits16_reg                                [0:SLOTS-1];
  reg                           decode_back_reg                           [0:SLOTS-1];
  reg                           complete_reg                              [0:SLOTS-1];
  reg     [               15:0] tag_reg                                   [0:SLOTS-1];
  reg     [`ICU_WIDTH_BITS-1:0] width_reg                                 [0:SLOTS-1];
  reg     [               15:0] band_reg                                  [0:SLOTS-1];
  reg     [               31:0] desc_word2_reg                            [0:SLOTS-1];
  reg     [               31:0] desc_word3_reg                            [0:SLOTS-1];
  reg     [               31:0] desc_word4_reg                            [0:SLOTS-1];
  reg     [               31:0] desc_word5_reg                            [0:SLOTS-1];

  // slot table: progress and results
  reg     [                3:0] done_reg                                  [0:SLOTS-1];
  reg                           stop_reg                                  [0:SLOTS-1];
  reg                           ran3_reg                                  [0:SLOTS-1];
  reg                           xbuf_reg                                  [0:SLOTS-1];
  reg                           ybuf_reg                                  [0:SLOTS-1];
  reg     [                7:0] status_reg                                [0:SLOTS-1];
  reg     [`ICU_PLANE_BITS-1:0] n_top_reg                                 [0:SLOTS-1];
  reg     [`ICU_PLANE_BITS-1:0] last_plane_reg                            [0:SLOTS-1];
  reg                           cut_reg                                   [0:SLOTS-1];
  reg     [                2:0] cut_sub_reg                               [0:SLOTS-1];
  reg     [               31:0] offset_reg                                [0:SLOTS-1];
  reg     [               31:0] length_reg                                [0:SLOTS-1];
  reg     [               31:0] crc_reg                                   [0:SLOTS-1];
  reg     [               16:0] max_error_reg                             [0:SLOTS-1];
  reg     [               47:0] sse_reg                                   [0:SLOTS-1];
  reg     [               15:0] corrected_reg                             [0:SLOTS-1];

  // pointers: allocate, stages 1 to 4, retire
  reg     [       PTR_BITS-1:0] alloc_ptr_reg;
  reg     [       PTR_BITS-1:0] s1_ptr_reg;
  reg     [       PTR_BITS-1:0] s2_ptr_reg;
  reg     [       PTR_BITS-1:0] s3_ptr_reg;
  reg     [       PTR_BITS-1:0] s4_ptr_reg;
  reg     [       PTR_BITS-1:0] retire_ptr_reg;

  wire    [      SLOT_BITS-1:0] alloc_slot = alloc_ptr_reg[SLOT_BITS-1:0];
  wire    [      SLOT_BITS-1:0] p1 = s1_ptr_reg[SLOT_BITS-1:0];
  wire    [      SLOT_BITS-1:0] p2 = s2_ptr_reg[SLOT_BITS-1:0];
  wire    [      SLOT_BITS-1:0] p3 = s3_ptr_reg[SLOT_BITS-1:0];
  wire    [      SLOT_BITS-1:0] p4 = s4_ptr_reg[SLOT_BITS-1:0];
  wire    [      SLOT_BITS-1:0] pr = retire_ptr_reg[SLOT_BITS-1:0];

  // stage state
  reg                           s1_busy_reg;
  reg                           s2_busy_reg;
  reg                           s3_busy_reg;
  reg                           s4_busy_reg;
  reg     [      SLOT_BITS-1:0] s1_slot_reg;
  reg     [      SLOT_BITS-1:0] s2_slot_reg;
  reg     [      SLOT_BITS-1:0] s3_slot_reg;
  reg     [      SLOT_BITS-1:0] s4_slot_reg;
  reg     [                1:0] x_busy_reg;
  reg     [                1:0] y_busy_reg;
  reg                           x_next_reg;
  reg                           y_next_reg;

  // done seen flags
  reg                           fwd_seen_reg;
  reg                           tw_seen_reg;
  reg                           src_error_reg;
  reg                           asm_seen_reg;
  reg                           strm_seen_reg;
  reg                           strm_error_reg;
  reg                           x_error_reg;
  reg                           y_decode_error_reg;
  reg                           inv_seen_reg;
  reg                           second_seen_reg;
  reg                           check_read_error_reg;
  reg                           y_read_error_reg;
  reg                           smp_error_reg;
  reg     [               15:0] s2_corr_reg;
  reg     [               15:0] s3_corr_reg;
  reg     [               15:0] s4_corr_reg;
  reg                           rollback_reg;
  reg                           rollback_pending_reg;
  reg                           stream_open_reg;
  reg     [      SLOT_BITS-1:0] rollback_slot_reg;
  reg     [               31:0] s3_addr_reg;

  integer                       i;

  // ecc event counts
  function automatic [3:0] ones;
    input [LANES-1:0] bits;
    integer k;
    begin
      ones = 4'd0;
      for (k = 0; k < LANES; k = k + 1) ones = ones + {3'd0, bits[k]};
    end
  endfunction

  // The decoder lanes hold their error flags until their next start, which is s3_start, so a flag
  // is taken only inside the stage and not in its first cycle.
  wire y_decode_fault = y_decode_uncorr && s3_busy_reg && !s3_start;

  // Buffer reads in flight at a flush still end and report, so a stage takes error flags only while
  // it runs. An aborted stage counts nothing after its flush clock.
  wire [LANES-1:0] x_corr_live = s2_busy_reg ? x_corr : {LANES{1'b0}};
  wire [LANES-1:0] x_uncorr_live = s2_busy_reg ? x_uncorr : {LANES{1'b0}};
  wire [LANES-1:0] y_decode_corr_live = s3_busy_reg ? y_decode_corr : {LANES{1'b0}};
  wire y_read_corr_live = y_read_corr && s4_busy_reg;
  wire y_read_uncorr_live = y_read_uncorr && s4_busy_reg;

  // A stage counts its first uncorrectable error and nothing from that cycle on. The decoder lanes
  // delay their corrections by a cycle to line up with their held flags.
  wire x_stopped = x_error_reg || (x_uncorr_live != {LANES{1'b0}});
  wire y_decode_stopped = y_decode_error_reg || y_decode_fault;
  wire [3:0] x_corr_count = x_stopped ? 4'd0 : ones(x_corr_live);
  wire [3:0] y_decode_corr_count = y_decode_stopped ? 4'd0 : ones(y_decode_corr_live);
  wire y_read_corr_count = y_read_corr_live && !y_read_error_reg;
  wire x_uncorr_first = (x_uncorr_live != {LANES{1'b0}}) && !x_error_reg;
  wire y_decode_uncorr_first = y_decode_fault && !y_decode_error_reg;
  wire y_read_uncorr_first = y_read_uncorr_live && !y_read_error_reg;

  function automatic [15:0] add_saturate;
    input [15:0] count;
    input [15:0] increment;
    reg [16:0] sum;
    begin
      sum = {1'b0, count} + {1'b0, increment};
      add_saturate = sum[16] ? CORR_MAX : sum[15:0];
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      event_ecc_corr   <= 4'd0;
      event_ecc_uncorr <= 4'd0;
    end else begin
      event_ecc_corr <= x_corr_count + y_decode_corr_count + {3'd0, y_read_corr_count};
      event_ecc_uncorr <= {3'd0, x_uncorr_first} + {3'd0, y_decode_uncorr_first} + {3'd0, y_read_uncorr_first};
    end
  end

  // allocation
  wire slots_full = (alloc_ptr_reg[SLOT_BITS-1:0] == retire_ptr_reg[SLOT_BITS-1:0]) &&
      (alloc_ptr_reg[SLOT_BITS] != retire_ptr_reg[SLOT_BITS]);
  wire allocate = job_valid && !slots_full && !flush;
  assign job_ready = !slots_full && !flush;

  // stage 1: encode jobs only
  wire s1_pending = (s1_ptr_reg != alloc_ptr_reg);
  wire s1_skip = s1_pending && decode_reg[p1];
  wire s1_go = s1_pending && !decode_reg[p1] && !s1_busy_reg && !x_busy_reg[x_next_reg];
  wire s1_finish = s1_busy_reg && fwd_seen_reg && tw_seen_reg && !src_cmd_valid;
  wire s1_failed = src_error_reg;

  // stage 2: encode jobs that passed stage 1
  wire s2_pending = (s2_ptr_reg != s1_ptr_reg) && done_reg[p2][0];
  wire s2_skip = s2_pending && (decode_reg[p2] || stop_reg[p2]);
  wire s2_go = s2_pending && !decode_reg[p2] && !stop_reg[p2] && !s2_busy_reg && !rollback_pending_reg &&
      !stream_open_reg;
  wire s2_finish = s2_busy_reg && asm_seen_reg && strm_seen_reg;
  wire s2_write_failed = strm_error_reg;
  wire s2_ecc_failed = x_error_reg;

  // stage 3: decode jobs, and encode jobs with decode-back whose stream is complete
  wire s3_pending = (s3_ptr_reg != s2_ptr_reg) && done_reg[p3][1];
  wire s3_needed = decode_reg[p3] || (decode_back_reg[p3] && !stop_reg[p3]);
  wire s3_skip = s3_pending && !s3_needed;
  wire s3_go = s3_pending && s3_needed && !s3_busy_reg && !y_busy_reg[y_next_reg];
  wire s3_finish = s3_busy_reg && dec_done;
  wire dec_ok = (dec_status == `ICU_ST_OK) || (dec_status == `ICU_ST_TRUNCATED && decode_reg[s3_slot_reg]);
  wire s3_failed = !dec_ok || y_decode_error_reg || y_decode_fault;

  // stage 4: everything that decoded without error
  wire s4_pending = (s4_ptr_reg != s3_ptr_reg) && done_reg[p4][2];
  wire s4_needed = ran3_reg[p4] && !stop_reg[p4];
  wire s4_skip = s4_pending && !s4_needed;
  wire s4_go = s4_pending && s4_needed && !s4_busy_reg;
  wire s4_encode = !decode_reg[s4_slot_reg];
  wire s4_finish = s4_busy_reg && inv_seen_reg && second_seen_reg && !chk_cmd_valid && !smp_cmd_valid;

  // retire
  assign ret_valid = (retire_ptr_reg != s4_ptr_reg) && done_reg[pr][3];
  wire retire = ret_valid && ret_ready && !flush;

  // stage 2 status
  reg [7:0] s2_status;
  always @(*) begin
    if (s2_write_failed) s2_status = `ICU_ST_WRITE_ERROR;
    else if (s2_ecc_failed) s2_status = `ICU_ST_ECC_ERROR;
    else s2_status = `ICU_ST_OK;
  end

  // stage 3 status
  wire       s3_encode = !decode_reg[s3_slot_reg];
  wire       s3_y_error = y_decode_error_reg || y_decode_fault;
  reg  [7:0] s3_status;
  always @(*) begin
    if (s3_encode) begin
      if (dec_status == `ICU_ST_READ_ERROR) s3_status = `ICU_ST_CHECK_READ_ERROR;
      else if (dec_status != `ICU_ST_OK) s3_status = `ICU_ST_CHECK_STREAM_ERROR;
      else if (s3_y_error) s3_status = `ICU_ST_CHECK_ECC_ERROR;
      else s3_status = `ICU_ST_OK;
    end else begin
      if (!dec_ok) s3_status = dec_status;
      else if (s3_y_error) s3_status = `ICU_ST_ECC_ERROR;
      else s3_status = dec_status;
    end
  end

  // 5/3 coded down to plane 0 with no budget cut
  function automatic lossless_coding;
    input filter;
    input [`ICU_PLANE_BITS-1:0] final_plane;
    input cut;
    begin
      lossless_coding = !filter && (final_plane == {`ICU_PLANE_BITS{1'b0}}) && !cut;
    end
  endfunction

  // stage 4 status
  wire s4_y_error = y_read_error_reg || y_read_uncorr;
  wire s4_lossless = lossless_coding(
      filter_reg[s4_slot_reg],
      desc_word5_reg[s4_slot_reg][`ICU_PLANE_BITS-1:0],
      cut_reg[s4_slot_reg]
  );
  reg [7:0] s4_status;
  always @(*) begin
    s4_status = status_reg[s4_slot_reg];
    if (s4_encode) begin
      if (s4_y_error) s4_status = `ICU_ST_CHECK_ECC_ERROR;
      else if (check_read_error_reg) s4_status = `ICU_ST_CHECK_READ_ERROR;
      else if (s4_lossless && (max_error_reg[s4_slot_reg] != 17'd0))
        s4_status = `ICU_ST_LOSSLESS_FAULT;
    end else begin
      if (s4_y_error) s4_status = `ICU_ST_ECC_ERROR;
      else if (smp_error_reg) s4_status = `ICU_ST_WRITE_ERROR;
    end
  end

  // pointers, stage ownership and buffers
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      alloc_ptr_reg <= {PTR_BITS{1'b0}};
      s1_ptr_reg <= {PTR_BITS{1'b0}};
      s2_ptr_reg <= {PTR_BITS{1'b0}};
      s3_ptr_reg <= {PTR_BITS{1'b0}};
      s4_ptr_reg <= {PTR_BITS{1'b0}};
      retire_ptr_reg <= {PTR_BITS{1'b0}};
      s1_busy_reg <= 1'b0;
      s2_busy_reg <= 1'b0;
      s3_busy_reg <= 1'b0;
      s4_busy_reg <= 1'b0;
      x_busy_reg <= 2'b00;
      y_busy_reg <= 2'b00;
      x_next_reg <= 1'b0;
      y_next_reg <= 1'b0;
      s1_slot_reg <= {SLOT_BITS{1'b0}};
      s2_slot_reg <= {SLOT_BITS{1'b0}};
      s3_slot_reg <= {SLOT_BITS{1'b0}};
      s4_slot_reg <= {SLOT_BITS{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        done_reg[i]   <= 4'd0;
        stop_reg[i]   <= 1'b0;
        ran3_reg[i]   <= 1'b0;
        decode_reg[i] <= 1'b0;
        xbuf_reg[i]   <= 1'b0;
        ybuf_reg[i]   <= 1'b0;
      end
    end else begin
      if (allocate) begin
        alloc_ptr_reg <= alloc_ptr_reg + 1'b1;
        decode_reg[alloc_slot] <= job_decode;
        done_reg[alloc_slot] <= 4'd0;
        stop_reg[alloc_slot] <= 1'b0;
        ran3_reg[alloc_slot] <= 1'b0;
      end

      // stage 1
      if (s1_skip) begin
        s1_ptr_reg <= s1_ptr_reg + 1'b1;
        done_reg[p1][0] <= 1'b1;
      end else if (s1_go) begin
        s1_ptr_reg <= s1_ptr_reg + 1'b1;
        s1_busy_reg <= 1'b1;
        s1_slot_reg <= p1;
        xbuf_reg[p1] <= x_next_reg;
        x_busy_reg[x_next_reg] <= 1'b1;
        x_next_reg <= !x_next_reg;
      end
      if (s1_finish) begin
        s1_busy_reg <= 1'b0;
        done_reg[s1_slot_reg][0] <= 1'b1;
        if (s1_failed) stop_reg[s1_slot_reg] <= 1'b1;
      end

      // stage 2
      if (s2_skip) begin
        s2_ptr_reg <= s2_ptr_reg + 1'b1;
        done_reg[p2][1] <= 1'b1;
        if (!decode_reg[p2]) x_busy_reg[xbuf_reg[p2]] <= 1'b0;
      end else if (s2_go) begin
        s2_ptr_reg  <= s2_ptr_reg + 1'b1;
        s2_busy_reg <= 1'b1;
        s2_slot_reg <= p2;
      end
      if (s2_finish) begin
        s2_busy_reg <= 1'b0;
        done_reg[s2_slot_reg][1] <= 1'b1;
        x_busy_reg[xbuf_reg[s2_slot_reg]] <= 1'b0;
        if (s2_status != `ICU_ST_OK) stop_reg[s2_slot_reg] <= 1'b1;
      end

      // stage 3
      if (s3_skip) begin
        s3_ptr_reg <= s3_ptr_reg + 1'b1;
        done_reg[p3][2] <= 1'b1;
      end else if (s3_go) begin
        s3_ptr_reg <= s3_ptr_reg + 1'b1;
        s3_busy_reg <= 1'b1;
        s3_slot_reg <= p3;
        ran3_reg[p3] <= 1'b1;
        ybuf_reg[p3] <= y_next_reg;
        y_busy_reg[y_next_reg] <= 1'b1;
        y_next_reg <= !y_next_reg;
      end
      if (s3_finish) begin
        s3_busy_reg <= 1'b0;
        done_reg[s3_slot_reg][2] <= 1'b1;
        if (s3_failed) stop_reg[s3_slot_reg] <= 1'b1;
      end

      // stage 4
      if (s4_skip) begin
        s4_ptr_reg <= s4_ptr_reg + 1'b1;
        done_reg[p4][3] <= 1'b1;
        if (ran3_reg[p4]) y_busy_reg[ybuf_reg[p4]] <= 1'b0;
      end else if (s4_go) begin
        s4_ptr_reg  <= s4_ptr_reg + 1'b1;
        s4_busy_reg <= 1'b1;
        s4_slot_reg <= p4;
      end
      if (s4_finish) begin
        s4_busy_reg <= 1'b0;
        done_reg[s4_slot_reg][3] <= 1'b1;
        y_busy_reg[ybuf_reg[s4_slot_reg]] <= 1'b0;
      end

      if (retire) retire_ptr_reg <= retire_ptr_reg + 1'b1;
    end
  end

  // slot contents
  always @(posedge clk) begin
    if (allocate) begin
      filter_reg[alloc_slot] <= job_filter;
      levels_reg[alloc_slot] <= job_levels;
      bits16_reg[alloc_slot] <= job_bits16;
      decode_back_reg[alloc_slot] <= job_decode_back;
      complete_reg[alloc_slot] <= job_complete;
      tag_reg[alloc_slot] <= job_tag;
      width_reg[alloc_slot] <= job_width;
      band_reg[alloc_slot] <= job_band;
      desc_word2_reg[alloc_slot] <= job_decode ? job_strm_addr : job_src_addr;
      desc_word3_reg[alloc_slot] <= job_decode ? job_strm_bytes : job_src_stride;
      desc_word4_reg[alloc_slot] <= job_decode ? job_dst_addr : job_budget;
      desc_word5_reg[alloc_slot] <= job_decode ? job_dst_stride : {27'd0, job_final_plane};
      status_reg[alloc_slot] <= `ICU_ST_OK;
      n_top_reg[alloc_slot] <= {`ICU_PLANE_BITS{1'b0}};
      last_plane_reg[alloc_slot] <= {`ICU_PLANE_BITS{1'b0}};
      cut_reg[alloc_slot] <= 1'b0;
      cut_sub_reg[alloc_slot] <= `ICU_CUT_NONE;
      offset_reg[alloc_slot] <= 32'd0;
      length_reg[alloc_slot] <= 32'd0;
      crc_reg[alloc_slot] <= 32'd0;
      max_error_reg[alloc_slot] <= 17'd0;
      sse_reg[alloc_slot] <= 48'd0;
      corrected_reg[alloc_slot] <= 16'd0;
    end

    // unit results are valid only in their done cycle
    if (s1_busy_reg && tw_done) n_top_reg[s1_slot_reg] <= tw_n_top;
    if (s1_finish && s1_failed) status_reg[s1_slot_reg] <= `ICU_ST_READ_ERROR;

    if (s2_busy_reg && asm_done) begin
      length_reg[s2_slot_reg] <= asm_bytes;
      crc_reg[s2_slot_reg] <= asm_crc;
      last_plane_reg[s2_slot_reg] <= asm_last_plane;
      cut_reg[s2_slot_reg] <= asm_cut;
      cut_sub_reg[s2_slot_reg] <= asm_cut_sub;
    end
    if (s2_busy_reg && strm_done) offset_reg[s2_slot_reg] <= strm_offset;
    if (s2_finish) begin
      status_reg[s2_slot_reg] <= s2_status;
      corrected_reg[s2_slot_reg] <= add_saturate(corrected_reg[s2_slot_reg], s2_corr_reg);
    end

    // a decode job takes its geometry and results from the stream header
    if (s3_finish) begin
      status_reg[s3_slot_reg] <= s3_status;
      corrected_reg[s3_slot_reg] <= add_saturate(corrected_reg[s3_slot_reg], s3_corr_reg);
      if (!s3_encode) begin
        width_reg[s3_slot_reg] <= dec_width;
        levels_reg[s3_slot_reg] <= dec_levels;
        filter_reg[s3_slot_reg] <= dec_filter;
        bits16_reg[s3_slot_reg] <= dec_bits16;
        n_top_reg[s3_slot_reg] <= dec_n_top;
        last_plane_reg[s3_slot_reg] <= dec_last_plane;
        cut_reg[s3_slot_reg] <= dec_cut;
        cut_sub_reg[s3_slot_reg] <= `ICU_CUT_NONE;
        length_reg[s3_slot_reg] <= dec_bytes;
        crc_reg[s3_slot_reg] <= (dec_status == `ICU_ST_TRUNCATED) ? 32'd0 : dec_crc;
      end
    end

    if (s4_busy_reg && s4_encode && quality_done) begin
      max_error_reg[s4_slot_reg] <= quality_max_error;
      sse_reg[s4_slot_reg] <= quality_sse;
    end
    if (s4_finish) begin
      status_reg[s4_slot_reg] <= s4_status;
      corrected_reg[s4_slot_reg] <= add_saturate(corrected_reg[s4_slot_reg], s4_corr_reg);

      // a second source read with an error response measured nothing
      if (s4_status == `ICU_ST_CHECK_READ_ERROR) begin
        max_error_reg[s4_slot_reg] <= 17'd0;
        sse_reg[s4_slot_reg] <= 48'd0;
      end
    end
  end

  // stage 1 control
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_start <= 1'b0;
      src_cmd_valid <= 1'b0;
      fwd_seen_reg <= 1'b0;
      tw_seen_reg <= 1'b0;
      src_error_reg <= 1'b0;
    end else begin
      s1_start <= s1_go;
      if (s1_go) begin
        src_cmd_valid <= 1'b1;
        fwd_seen_reg  <= 1'b0;
        tw_seen_reg   <= 1'b0;
        src_error_reg <= 1'b0;
      end else begin
        if (src_cmd_ready) src_cmd_valid <= 1'b0;
        if (fwd_done) fwd_seen_reg <= 1'b1;
        if (tw_done) tw_seen_reg <= 1'b1;
        if (src_err) src_error_reg <= 1'b1;
      end
    end
  end

  // stage 2 control
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s2_start <= 1'b0;
      asm_seen_reg <= 1'b0;
      strm_seen_reg <= 1'b0;
      strm_error_reg <= 1'b0;
      x_error_reg <= 1'b0;
      s2_corr_reg <= 16'd0;
      rollback_reg <= 1'b0;
      rollback_pending_reg <= 1'b0;
      rollback_slot_reg <= {SLOT_BITS{1'b0}};
    end else begin
      s2_start <= s2_go;

      // the write dma rolls back to the committed pointer, so a failed stream is dropped only once
      // every older stream is committed, and no newer stream starts before that
      if (s2_finish && (s2_status != `ICU_ST_OK)) begin
        rollback_pending_reg <= 1'b1;
        rollback_slot_reg <= s2_slot_reg;
      end else if (retire && rollback_pending_reg && (pr == rollback_slot_reg)) begin
        rollback_pending_reg <= 1'b0;
      end
      rollback_reg <= retire && rollback_pending_reg && (pr == rollback_slot_reg);

      if (s2_go) begin
        asm_seen_reg <= 1'b0;
        strm_seen_reg <= 1'b0;
        strm_error_reg <= 1'b0;
        x_error_reg <= 1'b0;
        s2_corr_reg <= 16'd0;
      end else begin
        if (asm_done) asm_seen_reg <= 1'b1;
        if (strm_done) strm_seen_reg <= 1'b1;
        if (strm_done && strm_err) strm_error_reg <= 1'b1;
        if (|x_uncorr_live) x_error_reg <= 1'b1;
        s2_corr_reg <= add_saturate(s2_corr_reg, {12'd0, x_corr_count});
      end
    end
  end

  // A stream cut by a flush still ends with strm_done once the write dma has drained it. No new
  // stream starts before that, so this flag is kept through the flush.
  always @(posedge clk) begin
    if (!rst_n) stream_open_reg <= 1'b0;
    else if (strm_begin) stream_open_reg <= 1'b1;
    else if (strm_done) stream_open_reg <= 1'b0;
  end

  // stage 3 control
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s3_start <= 1'b0;
      y_decode_error_reg <= 1'b0;
      s3_corr_reg <= 16'd0;
    end else begin
      s3_start <= s3_go;
      if (s3_go) begin
        y_decode_error_reg <= 1'b0;
        s3_corr_reg <= 16'd0;
      end else begin
        if (y_decode_fault) y_decode_error_reg <= 1'b1;
        s3_corr_reg <= add_saturate(s3_corr_reg, {12'd0, y_decode_corr_count});
      end
    end
  end

  always @(posedge clk) begin
    if (s3_go) s3_addr_reg <= decode_reg[p3] ? desc_word2_reg[p3] : out_base + offset_reg[p3];
  end

  // stage 4 control
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s4_start <= 1'b0;
      chk_cmd_valid <= 1'b0;
      smp_cmd_valid <= 1'b0;
      inv_seen_reg <= 1'b0;
      second_seen_reg <= 1'b0;
      check_read_error_reg <= 1'b0;
      y_read_error_reg <= 1'b0;
      smp_error_reg <= 1'b0;
      s4_corr_reg <= 16'd0;
    end else begin
      s4_start <= s4_go;
      if (s4_go) begin
        chk_cmd_valid <= !decode_reg[p4];
        smp_cmd_valid <= decode_reg[p4];
        inv_seen_reg <= 1'b0;
        second_seen_reg <= 1'b0;
        check_read_error_reg <= 1'b0;
        y_read_error_reg <= 1'b0;
        smp_error_reg <= 1'b0;
        s4_corr_reg <= 16'd0;
      end else begin
        if (chk_cmd_ready) chk_cmd_valid <= 1'b0;
        if (smp_cmd_ready) smp_cmd_valid <= 1'b0;
        if (inv_done) inv_seen_reg <= 1'b1;
        if (s4_encode ? quality_done : smp_done) second_seen_reg <= 1'b1;
        if (chk_err) check_read_error_reg <= 1'b1;
        if (smp_done && smp_err) smp_error_reg <= 1'b1;
        // the inverse transform holds its error flag until its next start, so the flag is taken
        // only with its done and cannot leak into the following segment
        if (y_read_uncorr_live || (inv_done && inv_ecc_error)) y_read_error_reg <= 1'b1;
        s4_corr_reg <= add_saturate(s4_corr_reg, {15'd0, y_read_corr_count});
      end
    end
  end

  // row bytes of a segment: 2W at 16 bits, 3W/2 packed at 12 bits
  function [15:0] row_bytes;
    input [`ICU_WIDTH_BITS-1:0] width;
    input bits16;
    begin
      row_bytes = bits16 ? {3'd0, width, 1'b0} : {4'd0, width} + {5'd0, width[`ICU_WIDTH_BITS-1:1]};
    end
  endfunction

  // stage 1 outputs
  assign s1_width = width_reg[s1_slot_reg];
  assign s1_levels = levels_reg[s1_slot_reg];
  assign s1_filter = filter_reg[s1_slot_reg];
  assign s1_bits16 = bits16_reg[s1_slot_reg];
  assign s1_buf = xbuf_reg[s1_slot_reg];
  assign s1_flush = flush;
  assign src_flush = flush;
  assign src_cmd_addr = desc_word2_reg[s1_slot_reg];
  assign src_cmd_rows = SEG_ROWS;
  assign src_cmd_stride = desc_word3_reg[s1_slot_reg];
  assign src_cmd_bytes = row_bytes(width_reg[s1_slot_reg], bits16_reg[s1_slot_reg]);
  assign src_cmd_mode = bits16_reg[s1_slot_reg] ? `ICU_RD_MODE_16 : `ICU_RD_MODE_12;
  assign src_cmd_width = width_reg[s1_slot_reg];

  // stage 2 outputs
  assign s2_width = width_reg[s2_slot_reg];
  assign s2_levels = levels_reg[s2_slot_reg];
  assign s2_filter = filter_reg[s2_slot_reg];
  assign s2_bits16 = bits16_reg[s2_slot_reg];
  assign s2_band = band_reg[s2_slot_reg];
  assign s2_tag = tag_reg[s2_slot_reg];
  assign s2_n_top = n_top_reg[s2_slot_reg];
  assign s2_final_plane = desc_word5_reg[s2_slot_reg][`ICU_PLANE_BITS-1:0];
  assign s2_budget = desc_word4_reg[s2_slot_reg];
  assign s2_buf = xbuf_reg[s2_slot_reg];
  assign s2_flush = flush;
  assign strm_rollback = rollback_reg || abort_rollback || flush;

  // stage 3 outputs
  assign s3_decode = decode_reg[s3_slot_reg];
  assign s3_addr = s3_addr_reg;
  assign s3_bytes = decode_reg[s3_slot_reg] ? desc_word3_reg[s3_slot_reg] : length_reg[s3_slot_reg];
  assign s3_complete = decode_reg[s3_slot_reg] ? complete_reg[s3_slot_reg] : 1'b1;
  assign s3_ring = !decode_reg[s3_slot_reg];
  assign s3_dst_stride = decode_reg[s3_slot_reg] ? desc_word5_reg[s3_slot_reg] : 32'd0;
  // an idle decode stage points the write port away from the buffer the inverse transform reads
  assign s3_buf = s3_busy_reg ? ybuf_reg[s3_slot_reg] : !ybuf_reg[s4_slot_reg];
  assign s3_flush = flush;

  // stage 4 outputs
  wire [15:0] s4_row_bytes = row_bytes(width_reg[s4_slot_reg], bits16_reg[s4_slot_reg]);

  assign s4_decode = decode_reg[s4_slot_reg];
  assign s4_width = width_reg[s4_slot_reg];
  assign s4_levels = levels_reg[s4_slot_reg];
  assign s4_filter = filter_reg[s4_slot_reg];
  assign s4_bits16 = bits16_reg[s4_slot_reg];
  assign s4_buf = ybuf_reg[s4_slot_reg];
  assign s4_flush = flush;
  assign chk_flush = flush;
  assign chk_cmd_addr = desc_word2_reg[s4_slot_reg];
  assign chk_cmd_rows = SEG_ROWS;
  assign chk_cmd_stride = desc_word3_reg[s4_slot_reg];
  assign chk_cmd_bytes = s4_row_bytes;
  assign chk_cmd_mode = bits16_reg[s4_slot_reg] ? `ICU_RD_MODE_16 : `ICU_RD_MODE_12;
  assign chk_cmd_width = width_reg[s4_slot_reg];
  assign smp_cmd_addr = desc_word4_reg[s4_slot_reg];
  assign smp_cmd_stride = desc_word5_reg[s4_slot_reg];
  assign smp_cmd_bytes = s4_row_bytes;
  assign smp_cmd_rows = SEG_ROWS;

  // The samples of a decode job stop at its first uncorrectable reconstruction word. The word is
  // still many clocks from the packer, so nothing computed from it is written, and the inverse
  // transform runs on into a sink so that it ends and counts every word it reads.
  assign smp_stop = s4_busy_reg && !s4_encode && y_read_error_reg;

  // s4 sample routing: encode jobs to the quality monitor, decode jobs to the packer
  assign quality_in_valid = inv_out_valid && s4_encode;
  assign quality_in_data = inv_out_data;
  assign pack_in_valid = inv_out_valid && !s4_encode && !smp_stop;
  assign pack_in_data = inv_out_data;
  assign inv_out_ready = s4_encode ? quality_in_ready : (pack_in_ready || smp_stop);

  // results
  wire retire_lossless = lossless_coding(
      filter_reg[pr], desc_word5_reg[pr][`ICU_PLANE_BITS-1:0], cut_reg[pr]
  );

  assign ret_tag = tag_reg[pr];
  assign ret_status = status_reg[pr];
  assign ret_cut = cut_reg[pr];
  assign ret_lossless = !decode_reg[pr] && retire_lossless && (status_reg[pr] != `ICU_ST_READ_ERROR);
  assign ret_decode_back_ran = !decode_reg[pr] && ran3_reg[pr];
  assign ret_offset = offset_reg[pr];
  assign ret_length = length_reg[pr];
  assign ret_n_top = n_top_reg[pr];
  assign ret_last_plane = last_plane_reg[pr];
  assign ret_cut_sub = cut_sub_reg[pr];
  assign ret_crc = crc_reg[pr];
  assign ret_max_error = max_error_reg[pr];
  assign ret_sse = sse_reg[pr];
  assign ret_corrected = corrected_reg[pr];

  assign busy = (alloc_ptr_reg != retire_ptr_reg) || s1_busy_reg || s2_busy_reg || s3_busy_reg || s4_busy_reg ||
      stream_open_reg;

endmodule
