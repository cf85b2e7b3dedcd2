`include "icu_defs.vh"

module icu_dec_front #(
    parameter LANES = 4,
    parameter SAMPLE_BITS = 16,
    parameter MAX_COLUMNS = 2048,
    parameter BUFFER_WORDS = 512,
    parameter COEF_BITS = SAMPLE_BITS + 6,
    parameter QUAD_BITS = 4 * COEF_BITS,
    parameter BANK_QUADS = 8 * MAX_COLUMNS / LANES,
    parameter ADDR_BITS = $clog2(BANK_QUADS)
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // job
    input  wire        start,
    input  wire [31:0] cfg_addr,
    input  wire [31:0] cfg_length,
    input  wire        cfg_complete,
    input  wire        cfg_wrap,
    input  wire [31:0] cfg_ring_base,
    input  wire [31:0] cfg_ring_size,
    input  wire        cfg_check_stride,
    input  wire [31:0] cfg_dest_stride,
    output wire        done,
    output wire [ 7:0] status,
    output wire [11:0] hdr_width,
    output wire [ 2:0] hdr_levels,
    output wire        hdr_filter,
    output wire        hdr_bits16,
    output wire [15:0] hdr_band,
    output wire [15:0] hdr_tag,
    output wire [ 4:0] hdr_n_top,
    output wire [ 4:0] hdr_final,
    output wire [31:0] hdr_budget,
    output wire [31:0] bytes_consumed,
    output wire [ 4:0] last_plane,
    output wire        cut,
    output wire [ 2:0] cut_sub,
    output wire [31:0] crc,
    output wire        ecc_error,
    output wire [LANES-1:0] ecc_corr,

    // read dma stream requester
    output wire         strm_cmd_valid,
    input  wire         strm_cmd_ready,
    output wire [ 31:0] strm_cmd_addr,
    output wire [  5:0] strm_cmd_rows,
    output wire [ 31:0] strm_cmd_stride,
    output wire [ 15:0] strm_cmd_bytes,
    output wire [  1:0] strm_cmd_mode,
    output wire [ 11:0] strm_cmd_width,
    input  wire         strm_data_valid,
    output wire         strm_data_ready,
    input  wire [127:0] strm_data,
    input  wire         strm_data_last,
    input  wire         strm_err,
    output wire         strm_flush,

    // reconstruction store, one port per lane
    output wire                       y_clear,
    output wire [          LANES-1:0] yl_rd_en,
    output wire [LANES*ADDR_BITS-1:0] yl_rd_addr,
    input  wire [LANES*QUAD_BITS-1:0] yl_rd_quad,
    input  wire [          LANES-1:0] yl_rd_written,
    input  wire [          LANES-1:0] yl_rd_corr,
    input  wire [          LANES-1:0] yl_rd_uncorr,
    output wire [          LANES-1:0] yl_wr_en,
    output wire [LANES*ADDR_BITS-1:0] yl_wr_addr,
    output wire [LANES*QUAD_BITS-1:0] yl_wr_quad
);

  localparam BLOCK_BITS = 13;
  localparam LENGTH_BITS = 16;
  localparam POS_BITS = 26;
  localparam WORD_INDEX_BITS = POS_BITS - 7;
  localparam CHUNK_BYTES = 32768;
  localparam LANE_BITS = (LANES > 1) ? $clog2(LANES) : 1;

  localparam STATE_BITS = 5;
  localparam [STATE_BITS-1:0] FR_IDLE = 5'd0;
  localparam [STATE_BITS-1:0] FR_HEADER = 5'd1;
  localparam [STATE_BITS-1:0] FR_CHECK = 5'd2;
  localparam [STATE_BITS-1:0] FR_PASS = 5'd3;
  localparam [STATE_BITS-1:0] FR_FIELD = 5'd4;
  localparam [STATE_BITS-1:0] FR_PART = 5'd5;
  localparam [STATE_BITS-1:0] FR_WORDS = 5'd6;
  localparam [STATE_BITS-1:0] FR_END = 5'd7;
  localparam [STATE_BITS-1:0] FR_CRC_WORDS = 5'd8;
  localparam [STATE_BITS-1:0] FR_CRC_BYTES = 5'd9;
  localparam [STATE_BITS-1:0] FR_CRC_READ = 5'd10;
  localparam [STATE_BITS-1:0] FR_LANE_END = 5'd11;
  localparam [STATE_BITS-1:0] FR_LANE_WAIT = 5'd12;
  localparam [STATE_BITS-1:0] FR_FINISH = 5'd13;
  localparam [STATE_BITS-1:0] FR_DONE = 5'd14;
  localparam [STATE_BITS-1:0] FR_DECIDE = 5'd15;
  localparam [STATE_BITS-1:0] FR_PASS_WIDTH = 5'd16;
  localparam [STATE_BITS-1:0] FR_PASS_ROOM = 5'd17;
  localparam [STATE_BITS-1:0] FR_CODE = 5'd18;

  reg [STATE_BITS-1:0] state_reg;
  reg [7:0] status_reg;
  reg read_error_reg;

  // read commands, split at the ring end and into chunks
  reg [31:0] cmd_addr_reg;
  reg [31:0] region_left_reg;
  reg [31:0] second_left_reg;
  reg [15:0] cmds_issued_reg;
  reg [15:0] cmds_ended_reg;

  // Apart from the short-stream test in the start clock, the job's settings are used from registers loaded at
  // the start. The stream is split at the ring end one clock later, so no sum lies on a path from an input port.
  reg split_reg;
  reg wrap_reg;
  reg [31:0] stream_length_reg;
  reg complete_reg;
  reg [31:0] ring_base_reg;
  reg [31:0] ring_size_reg;
  reg check_stride_reg;
  reg [31:0] dest_stride_reg;
  wire [32:0] ring_end = {1'b0, ring_base_reg} + {1'b0, ring_size_reg};
  wire [32:0] stream_end = {1'b0, cmd_addr_reg} + {1'b0, stream_length_reg};
  wire wraps = wrap_reg && (stream_end > ring_end);
  wire [31:0] first_bytes = wraps ? (ring_end[31:0] - cmd_addr_reg) : stream_length_reg;
  wire [31:0] past_end = stream_end[31:0] - ring_end[31:0];

  always @(posedge clk) begin
    if (!rst_n || flush) split_reg <= 1'b0;
    else split_reg <= start;
  end

  always @(posedge clk) begin
    if (start) begin
      wrap_reg <= cfg_wrap;
      stream_length_reg <= cfg_length;
      complete_reg <= cfg_complete;
      ring_base_reg <= cfg_ring_base;
      ring_size_reg <= cfg_ring_size;
      check_stride_reg <= cfg_check_stride;
      dest_stride_reg <= cfg_dest_stride;
    end
  end
  wire [15:0] chunk = (region_left_reg > CHUNK_BYTES) ? CHUNK_BYTES[15:0] : region_left_reg[15:0];
  wire cmd_fire = strm_cmd_valid && strm_cmd_ready;

  // no command is issued once the stream is parsed, but one already offered is held until taken
  reg cmd_held_reg;
  wire stop_issuing = (state_reg == FR_FINISH) && !cmd_held_reg;
  assign strm_cmd_valid = (region_left_reg != 32'd0) && (state_reg != FR_IDLE) && (state_reg != FR_DONE) &&
      !stop_issuing;

  always @(posedge clk) begin
    if (!rst_n || flush) cmd_held_reg <= 1'b0;
    else cmd_held_reg <= strm_cmd_valid && !strm_cmd_ready;
  end
  assign strm_cmd_addr = cmd_addr_reg;
  assign strm_cmd_rows = 6'd1;
  assign strm_cmd_stride = 32'd0;
  assign strm_cmd_bytes = chunk;
  assign strm_cmd_mode = `ICU_RD_MODE_RAW;
  assign strm_cmd_width = 12'd0;
  assign strm_flush = flush;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      region_left_reg <= 32'd0;
      second_left_reg <= 32'd0;
      cmds_issued_reg <= 16'd0;
    end else if (start) begin
      cmd_addr_reg <= cfg_addr;
      region_left_reg <= 32'd0;
      second_left_reg <= 32'd0;
      cmds_issued_reg <= 16'd0;
    end else if (split_reg) begin
      region_left_reg <= first_bytes;
      second_left_reg <= wraps ? past_end : 32'd0;
    end else if (cmd_fire) begin
      cmds_issued_reg <= cmds_issued_reg + 1'b1;
      if ((region_left_reg == {16'd0, chunk}) && (second_left_reg != 32'd0)) begin
        cmd_addr_reg <= ring_base_reg;
        region_left_reg <= second_left_reg;
        second_left_reg <= 32'd0;
      end else begin
        cmd_addr_reg <= cmd_addr_reg + {16'd0, chunk};
        region_left_reg <= region_left_reg - {16'd0, chunk};
      end
    end
  end

  // stream words
  wire word_in_ready;
  wire head_valid;
  reg head_pop;
  wire [127:0] head_data;

  icu_fifo #(
      .WIDTH(128),
      .DEPTH(4)
  ) u_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush || start),
      .in_valid (strm_data_valid),
      .in_ready (word_in_ready),
      .in_data  (strm_data),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head_data),
      // occupancy is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign strm_data_ready = word_in_ready;
  wire beat_end = strm_data_valid && strm_data_ready && strm_data_last;

  always @(posedge clk) begin
    if (!rst_n || flush || start) begin
      cmds_ended_reg <= 16'd0;
      read_error_reg <= 1'b0;
    end else begin
      if (beat_end) cmds_ended_reg <= cmds_ended_reg + 1'b1;
      if (strm_err) read_error_reg <= 1'b1;
    end
  end

  wire reads_finished = (cmds_ended_reg == cmds_issued_reg) && ((region_left_reg == 32'd0) || stop_issuing);

  // current word and bit position, with position 0 at the first body bit
  reg [127:0] word_reg;
  reg [WORD_INDEX_BITS-1:0] word_index_reg;
  reg [POS_BITS-1:0] pos_reg;
  wire [POS_BITS-1:0] stream_pos = pos_reg + 26'd128;
  wire [WORD_INDEX_BITS-1:0] pos_word = stream_pos[POS_BITS-1:7];
  wire [6:0] pos_offset = stream_pos[6:0];
  wire aligned = (word_index_reg == pos_word);

  function [127:0] swap_bytes;
    input [127:0] word;
    integer b;
    begin
      for (b = 0; b < 16; b = b + 1) swap_bytes[(15-b)*8+:8] = word[b*8+:8];
    end
  endfunction

  // header
  wire hdr_done;
  wire hdr_error;
  wire hdr_limit_error;
  wire [BLOCK_BITS-1:0] geo_stride;
  wire [4*BLOCK_BITS-1:0] geo_blocks;
  wire [4*LENGTH_BITS-1:0] geo_part_max;
  wire [4:0] geo_field_bits;
  wire [2:0] geo_code_bits;
  wire [POS_BITS-1:0] geo_room;
  wire [POS_BITS-1:0] geo_limit;
  wire geo_limit_is_budget;
  wire geo_budget_cut;

  icu_hdr_check #(
      .SAMPLE_BITS(SAMPLE_BITS),
      .MAX_COLUMNS(MAX_COLUMNS),
      .BLOCK_BITS (BLOCK_BITS),
      .LENGTH_BITS(LENGTH_BITS),
      .POS_BITS   (POS_BITS)
  ) u_header (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           ((state_reg == FR_HEADER) && head_valid),
      .header          (head_data),
      .cfg_length      (stream_length_reg),
      .cfg_complete    (complete_reg),
      .cfg_check_stride(check_stride_reg),
      .cfg_dest_stride (dest_stride_reg),
      .done            (hdr_done),
      .header_error    (hdr_error),
      .limit_error     (hdr_limit_error),
      .width           (hdr_width),
      .levels          (hdr_levels),
      .filter          (hdr_filter),
      .bits16          (hdr_bits16),
      .band            (hdr_band),
      .tag             (hdr_tag),
      .n_top           (hdr_n_top),
      .final_plane     (hdr_final),
      .budget          (hdr_budget),
      .stride          (geo_stride),
      .blocks          (geo_blocks),
      .part_max        (geo_part_max),
      .field_bits      (geo_field_bits),
      .code_bits       (geo_code_bits),
      .room_bits       (geo_room),
      .limit_bits      (geo_limit),
      .limit_is_budget (geo_limit_is_budget),
      .budget_cut      (geo_budget_cut)
  );

  // pass bookkeeping
  reg [4:0] plane_reg;
  reg [1:0] sub_reg;
  reg [LENGTH_BITS-1:0] length_reg[0:3];
  reg [LENGTH_BITS-1:0] part_length_reg;
  reg [LENGTH_BITS+7:0] part_left_reg;
  reg [4:0] last_plane_reg;
  reg final_end_reg;
  reg [POS_BITS-4:0] body_bytes_reg;
  reg [2:0] cut_sub_reg;
  reg [3:0] tail_bytes_reg;
  reg [3:0] byte_count_reg;

  reg budget_set_reg;
  reg [POS_BITS:0] pass_room_reg;
  reg [4:0] cut_width_reg;
  reg [4:0] code_reg;
  reg [POS_BITS-1:0] field_room_reg;

  wire [POS_BITS-1:0] room = geo_limit - pos_reg;
  wire code_fits = (room >= {{(POS_BITS - 3) {1'b0}}, geo_code_bits});

  // cut-pass width from the budget room, as the encoder chose it
  reg [4:0] cut_width;
  integer k;
  always @(*) begin
    cut_width = 5'd0;
    for (k = 0; k < LENGTH_BITS; k = k + 1) begin
      if (!pass_room_reg[POS_BITS] && ({{(32 - POS_BITS - 1) {1'b0}}, pass_room_reg} >= (32'd1 << k) + 32'd4 * k) && (k < geo_field_bits))
        cut_width = k[4:0] + 5'd1;
    end
  end
  wire [POS_BITS:0] cut_fields_bits = {{(POS_BITS - 6) {1'b0}}, cut_width_reg, 2'b00};
  wire pass_ignored = budget_set_reg && (pass_room_reg[POS_BITS] || (pass_room_reg < cut_fields_bits));

  // width code or length field at the position
  wire [4:0] read_width = (state_reg == FR_CODE) ? {2'b00, geo_code_bits} : code_reg;
  wire [255:0] window = {swap_bytes(word_reg), swap_bytes(head_data)};
  wire [7:0] field_top = 8'd255 - {1'b0, pos_offset};
  wire [15:0] field_raw = window[field_top-:16];
  wire [15:0] field_value = field_raw >> (5'd16 - read_width);
  wire field_spans = ({1'b0, pos_offset} + {3'd0, read_width}) > 8'd128;
  wire [LENGTH_BITS-1:0] sub_part_max = geo_part_max[sub_reg*LENGTH_BITS+:LENGTH_BITS];
  wire field_ok = (read_width == 5'd0) || (aligned && (!field_spans || head_valid));
  wire code_too_wide = (field_value > {11'd0, geo_field_bits});
  wire fields_fit = (field_room_reg >= {{(POS_BITS - 9) {1'b0}}, field_value[6:0], 2'b00});

  // part length cut at the body limit
  wire [LENGTH_BITS-1:0] sub_length = length_reg[sub_reg];
  wire part_cut = ({{(POS_BITS - LENGTH_BITS) {1'b0}}, sub_length} > room);
  wire [LENGTH_BITS-1:0] cut_length = part_cut ? room[LENGTH_BITS-1:0] : sub_length;

  // lanes
  wire [LANE_BITS-1:0] target_lane;
  generate
    if (LANES > 1) begin : g_target
      assign target_lane = sub_reg[LANE_BITS-1:0];
    end else begin : g_single
      assign target_lane = 1'b0;
    end
  endgenerate

  wire [LANES-1:0] lane_part_ready;
  wire [LANES-1:0] lane_word_ready;
  wire [LANES-1:0] lane_done;
  wire [LANES-1:0] lane_ecc_error;
  wire [LANES-1:0] lane_ecc_corr;
  reg [LANES-1:0] lane_done_reg;
  reg [LANES-1:0] lane_end_sent_reg;

  wire part_push = (state_reg == FR_PART) && aligned && (cut_length != {LENGTH_BITS{1'b0}}) &&
      lane_part_ready[target_lane];
  wire more_words = (part_left_reg > 24'd128);
  wire word_push = (state_reg == FR_WORDS) && lane_word_ready[target_lane] && (!more_words || head_valid);
  wire lane_flush = flush || ((state_reg == FR_FINISH) && (status_reg >= `ICU_ST_DESC_ERROR));

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire end_push = (state_reg == FR_LANE_END) && !lane_end_sent_reg[lane];
      wire this_part = part_push && (target_lane == lane[LANE_BITS-1:0]);

      icu_dec_lane #(
          .LANES       (LANES),
          .SAMPLE_BITS (SAMPLE_BITS),
          .MAX_COLUMNS (MAX_COLUMNS),
          .BUFFER_WORDS(BUFFER_WORDS),
          .COEF_BITS   (COEF_BITS),
          .QUAD_BITS   (QUAD_BITS),
          .BANK_QUADS  (BANK_QUADS),
          .ADDR_BITS   (ADDR_BITS),
          .BLOCK_BITS  (BLOCK_BITS),
          .LENGTH_BITS (LENGTH_BITS)
      ) u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .flush(lane_flush),
          .start(start),
          .cfg_levels(hdr_levels),
          .cfg_stride(geo_stride),
          .cfg_blocks(geo_blocks),
          .done(lane_done[lane]),
          .ecc_error(lane_ecc_error[lane]),
          .ecc_corr(lane_ecc_corr[lane]),
          .part_valid(this_part || end_push),
          .part_ready(lane_part_ready[lane]),
          .part_end(end_push),
          .part_sub(sub_reg),
          .part_plane(plane_reg),
          .part_offset(pos_offset),
          .part_length(cut_length),
          .word_valid   ((state_reg == FR_WORDS) && (target_lane == lane[LANE_BITS-1:0]) &&
              (!more_words || head_valid)),
          .word_ready(lane_word_ready[lane]),
          .word_data(word_reg),
          .yl_rd_en(yl_rd_en[lane]),
          .yl_rd_addr(yl_rd_addr[lane*ADDR_BITS+:ADDR_BITS]),
          .yl_rd_quad(yl_rd_quad[lane*QUAD_BITS+:QUAD_BITS]),
          .yl_rd_written(yl_rd_written[lane]),
          .yl_rd_corr(yl_rd_corr[lane]),
          .yl_rd_uncorr(yl_rd_uncorr[lane]),
          .yl_wr_en(yl_wr_en[lane]),
          .yl_wr_addr(yl_wr_addr[lane*ADDR_BITS+:ADDR_BITS]),
          .yl_wr_quad(yl_wr_quad[lane*QUAD_BITS+:QUAD_BITS])
      );
    end
  endgenerate

  assign y_clear   = start;
  assign ecc_error = |lane_ecc_error;
  assign ecc_corr  = lane_ecc_corr;

  // crc over header and body
  wire [POS_BITS-4:0] crc_end = body_bytes_reg + 23'd16;
  wire [WORD_INDEX_BITS-1:0] crc_end_word = crc_end[POS_BITS-4:4];
  wire [4:0] crc_first = {1'b0, crc_end[3:0]};
  reg crc_word_en;
  wire crc_byte_en = (state_reg == FR_CRC_BYTES) && (byte_count_reg != tail_bytes_reg);
  wire [31:0] crc_value;

  icu_crc32 u_crc (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (start),
      .beat_valid(crc_word_en),
      .beat_data (word_reg),
      .byte_valid(crc_byte_en),
      .byte_data (word_reg[byte_count_reg*8+:8]),
      .crc       (crc_value)
  );

  // received crc, possibly split over two words
  wire [255:0] crc_window = {head_data, word_reg};
  wire [31:0] crc_received = crc_window[crc_first*8+:32];
  wire crc_spans = (crc_first > 5'd12);

  // word advance, feeding the crc with the word left behind
  reg advance;
  always @(*) begin
    advance = 1'b0;
    case (state_reg)
      FR_CODE, FR_FIELD: advance = (read_width != 5'd0) && !aligned && head_valid;
      FR_PART: advance = !aligned && head_valid && (cut_length != {LENGTH_BITS{1'b0}});
      FR_WORDS: advance = word_push && more_words;
      FR_CRC_WORDS: advance = (word_index_reg != crc_end_word) && head_valid;
      default: advance = 1'b0;
    endcase
  end

  always @(*) begin
    head_pop = 1'b0;
    crc_word_en = 1'b0;
    case (state_reg)
      FR_HEADER: head_pop = head_valid;
      FR_CODE, FR_FIELD, FR_PART, FR_WORDS, FR_CRC_WORDS: begin
        head_pop = advance;
        crc_word_en = advance;
      end
      FR_FINISH: head_pop = head_valid;
      default:   head_pop = 1'b0;
    endcase
  end

  always @(posedge clk) begin
    if (head_pop && (state_reg != FR_FINISH)) word_reg <= head_data;
  end

  // body end in bytes and the crc decision
  wire [POS_BITS-4:0] final_bytes = pos_reg[POS_BITS-1:3] + {{(POS_BITS - 4) {1'b0}}, (pos_reg[2:0] != 3'd0)};
  wire [POS_BITS-4:0] limit_bytes = geo_limit[POS_BITS-1:3];
  wire [33:0] end_with_crc = {11'd0, crc_end} + 34'd4;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      state_reg  <= FR_IDLE;
      status_reg <= `ICU_ST_OK;
    end else begin
      case (state_reg)
        FR_IDLE: begin
          if (start) begin
            status_reg  <= `ICU_ST_OK;
            cut_sub_reg <= `ICU_CUT_NONE;
            if (cfg_length < 32'd16) begin
              status_reg <= `ICU_ST_HEADER_ERROR;
              state_reg  <= FR_FINISH;
            end else begin
              state_reg <= FR_HEADER;
            end
          end
        end
        FR_HEADER: if (head_valid) state_reg <= FR_CHECK;
        FR_CHECK: begin
          if (hdr_done) begin
            if (hdr_error) begin
              status_reg <= `ICU_ST_HEADER_ERROR;
              state_reg  <= FR_FINISH;
            end else if (hdr_limit_error) begin
              status_reg <= `ICU_ST_STREAM_ERROR;
              state_reg  <= FR_FINISH;
            end else if (hdr_final >= hdr_n_top) begin
              state_reg <= FR_END;
            end else begin
              state_reg <= FR_PASS;
            end
          end
        end
        // a pass is ignored when the budget leaves it less than its code and fields, or the body ends first
        FR_PASS: state_reg <= FR_PASS_WIDTH;
        FR_PASS_WIDTH: state_reg <= FR_PASS_ROOM;
        FR_PASS_ROOM: begin
          if (pass_ignored || !code_fits) begin
            state_reg   <= FR_END;
            cut_sub_reg <= `ICU_CUT_IN_FIELDS;
          end else begin
            state_reg <= FR_CODE;
          end
        end
        FR_CODE: begin
          if (field_ok) begin
            if (code_too_wide) begin
              status_reg <= `ICU_ST_STREAM_ERROR;
              state_reg  <= FR_FINISH;
            end else if (!fields_fit) begin
              state_reg   <= FR_END;
              cut_sub_reg <= `ICU_CUT_IN_FIELDS;
            end else begin
              state_reg <= FR_FIELD;
            end
          end
        end
        FR_FIELD: begin
          if (field_ok) begin
            if (field_value > sub_part_max) begin
              status_reg <= `ICU_ST_STREAM_ERROR;
              state_reg  <= FR_FINISH;
            end else if (sub_reg == 2'd3) begin
              state_reg <= FR_PART;
            end
          end
        end
        FR_PART: begin
          if (part_push) begin
            state_reg <= FR_WORDS;
          end else if (cut_length == {LENGTH_BITS{1'b0}}) begin
            if (part_cut) begin
              state_reg   <= FR_END;
              cut_sub_reg <= {1'b0, sub_reg};
            end else if (sub_reg == 2'd3) state_reg <= (plane_reg == hdr_final) ? FR_END : FR_PASS;
          end
        end
        FR_WORDS: begin
          if (word_push && !more_words) begin
            if (part_cut) begin
              state_reg   <= FR_END;
              cut_sub_reg <= {1'b0, sub_reg};
            end else if (sub_reg == 2'd3) state_reg <= (plane_reg == hdr_final) ? FR_END : FR_PASS;
            else state_reg <= FR_PART;
          end
        end
        FR_END: state_reg <= FR_DECIDE;
        FR_DECIDE: begin
          if (complete_reg) begin
            if (end_with_crc != {2'd0, stream_length_reg}) begin
              status_reg <= `ICU_ST_STREAM_ERROR;
              state_reg  <= FR_FINISH;
            end else begin
              state_reg <= FR_CRC_WORDS;
            end
          end else if ((final_end_reg || geo_limit_is_budget) && (end_with_crc <= {2'd0, stream_length_reg})) begin
            state_reg <= FR_CRC_WORDS;
          end else begin
            status_reg <= `ICU_ST_TRUNCATED;
            state_reg  <= FR_LANE_END;
          end
        end
        FR_CRC_WORDS: begin
          if ((word_index_reg == crc_end_word) && !advance) state_reg <= FR_CRC_BYTES;
        end
        // the checksum settles two clocks after its last input, so the clock without a byte is needed
        FR_CRC_BYTES: if (byte_count_reg == tail_bytes_reg) state_reg <= FR_CRC_READ;
        FR_CRC_READ: begin
          if (!crc_spans || head_valid) begin
            if (crc_received != crc_value) begin
              status_reg <= `ICU_ST_STREAM_ERROR;
              state_reg  <= FR_FINISH;
            end else begin
              state_reg <= FR_LANE_END;
            end
          end
        end
        FR_LANE_END: if (&(lane_end_sent_reg | lane_part_ready)) state_reg <= FR_LANE_WAIT;
        FR_LANE_WAIT: if (&lane_done_reg) state_reg <= FR_FINISH;
        FR_FINISH: if (reads_finished && !head_valid) state_reg <= FR_DONE;
        FR_DONE: state_reg <= FR_IDLE;
        default: state_reg <= FR_IDLE;
      endcase
      // A read error replaces the status in FR_FINISH as well, because a header or stream error can be
      // found before the error arrives with the last beat of its command.
      if (read_error_reg && (state_reg != FR_IDLE) && (state_reg != FR_DONE)) begin
        status_reg <= `ICU_ST_READ_ERROR;
        if (state_reg != FR_FINISH) state_reg <= FR_FINISH;
      end
    end
  end

  // position, fields and planes
  always @(posedge clk) begin
    if (advance) word_index_reg <= word_index_reg + 1'b1;
    case (state_reg)
      FR_IDLE: begin
        word_index_reg <= {WORD_INDEX_BITS{1'b0}};
        pos_reg <= {POS_BITS{1'b0}};
        sub_reg <= 2'd0;
        final_end_reg <= 1'b0;
        body_bytes_reg <= {(POS_BITS - 3) {1'b0}};
      end
      FR_CHECK: begin
        budget_set_reg <= (hdr_budget != 32'd0);
        plane_reg <= hdr_n_top - 5'd1;
        last_plane_reg <= hdr_n_top;
        final_end_reg <= (hdr_final >= hdr_n_top);
      end
      FR_PASS: begin
        pass_room_reg <= {1'b0, geo_room} - {1'b0, pos_reg} - {{(POS_BITS - 2) {1'b0}}, geo_code_bits};
      end
      FR_PASS_WIDTH: cut_width_reg <= cut_width;
      // room for the fields after the width code, registered to keep the code check short
      FR_PASS_ROOM:  field_room_reg <= room - {{(POS_BITS - 3) {1'b0}}, geo_code_bits};
      FR_CODE: begin
        if (field_ok) begin
          code_reg <= field_value[4:0];
          pos_reg  <= pos_reg + {{(POS_BITS - 3) {1'b0}}, geo_code_bits};
        end
      end
      FR_FIELD: begin
        if (field_ok) begin
          length_reg[sub_reg] <= field_value;
          pos_reg <= pos_reg + {{(POS_BITS - 5) {1'b0}}, code_reg};
          sub_reg <= sub_reg + 2'd1;
          if (sub_reg == 2'd3) last_plane_reg <= plane_reg;
        end
      end
      FR_PART: begin
        part_length_reg <= cut_length;
        part_left_reg   <= {8'd0, cut_length} + {17'd0, pos_offset};
        if ((cut_length == {LENGTH_BITS{1'b0}}) && !part_cut) begin
          sub_reg <= sub_reg + 2'd1;
          if ((sub_reg == 2'd3) && (plane_reg == hdr_final)) final_end_reg <= 1'b1;
          if (sub_reg == 2'd3) plane_reg <= plane_reg - 5'd1;
        end
      end
      FR_WORDS: begin
        if (word_push) begin
          if (more_words) begin
            part_left_reg <= part_left_reg - 24'd128;
          end else begin
            pos_reg <= pos_reg + {{(POS_BITS - LENGTH_BITS) {1'b0}}, part_length_reg};
            if (!part_cut) begin
              sub_reg <= sub_reg + 2'd1;
              if ((sub_reg == 2'd3) && (plane_reg == hdr_final)) final_end_reg <= 1'b1;
              if (sub_reg == 2'd3) plane_reg <= plane_reg - 5'd1;
            end
          end
        end
      end
      FR_END: begin
        body_bytes_reg <= final_end_reg ? final_bytes : limit_bytes;
      end
      FR_CRC_WORDS: begin
        tail_bytes_reg <= crc_first[3:0];
      end
      default: begin
      end
    endcase
  end

  // The byte count is reset as well as cleared in idle, because the netlist folds the clear of bit 0 into
  // q and not q, which stays X when the front end starts from X.
  always @(posedge clk) begin
    if (!rst_n || (state_reg == FR_IDLE) || (state_reg == FR_END)) begin
      byte_count_reg <= 4'd0;
    end else if (crc_byte_en) begin
      byte_count_reg <= byte_count_reg + 4'd1;
    end
  end

  // lane end markers and completion
  always @(posedge clk) begin
    if (!rst_n || start) begin
      lane_done_reg <= {LANES{1'b0}};
      lane_end_sent_reg <= {LANES{1'b0}};
    end else begin
      lane_done_reg <= lane_done_reg | lane_done;
      if (state_reg == FR_LANE_END) lane_end_sent_reg <= lane_end_sent_reg | lane_part_ready;
    end
  end

  assign done = (state_reg == FR_DONE);
  assign status = status_reg;
  assign last_plane = last_plane_reg;
  assign cut = !final_end_reg && geo_budget_cut && (status_reg < `ICU_ST_DESC_ERROR);
  assign cut_sub = cut ? cut_sub_reg : `ICU_CUT_NONE;
  assign crc = crc_value;
  assign bytes_consumed = (status_reg == `ICU_ST_OK) ? {9'd0, crc_end} + 32'd4 :
      (status_reg == `ICU_ST_TRUNCATED) ? {9'd0, crc_end} : 32'd0;

endmodule
