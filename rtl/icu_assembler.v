`include "icu_defs.vh"

module icu_assembler #(
    parameter LANES = 4,
    parameter MAX_COLUMNS = 2048,
    parameter BUFFER_WORDS = 1 << $clog2(MAX_COLUMNS * 19 / 64 * (4 / LANES) + 64),
    parameter LENGTH_BITS = $clog2(MAX_COLUMNS * 19),
    parameter BUFFER_ADDR_BITS = $clog2(BUFFER_WORDS)
) (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  start,
    input  wire                                  flush,
    input  wire [           `ICU_WIDTH_BITS-1:0] cfg_width,
    input  wire [                           2:0] cfg_levels,
    input  wire                                  cfg_filter,
    input  wire                                  cfg_bits16,
    input  wire [                          15:0] cfg_band,
    input  wire [                          15:0] cfg_tag,
    input  wire [           `ICU_PLANE_BITS-1:0] cfg_n_top,
    input  wire [           `ICU_PLANE_BITS-1:0] cfg_final,
    input  wire [                          31:0] cfg_budget,
    output wire                                  busy,
    output wire                                  done,
    output wire [                          31:0] result_bytes,
    output wire [                          31:0] result_crc,
    output wire [           `ICU_PLANE_BITS-1:0] result_last_plane,
    output wire                                  result_cut,
    output wire [                           2:0] result_cut_sub,
    output wire [           `ICU_PLANE_BITS-1:0] result_n_top,
    output wire                                  lane_stop,
    input  wire [                     LANES-1:0] lane_part_valid,
    output wire [                     LANES-1:0] lane_part_ready,
    input  wire [         LANES*LENGTH_BITS-1:0] lane_part_bits,
    input  wire [LANES*(BUFFER_ADDR_BITS+1)-1:0] lane_part_progress,
    output wire [                     LANES-1:0] lane_read_enable,
    output wire [    LANES*BUFFER_ADDR_BITS-1:0] lane_read_address,
    input  wire [                  LANES*64-1:0] lane_read_data,
    output wire [LANES*(BUFFER_ADDR_BITS+1)-1:0] lane_release,
    output wire                                  strm_begin,
    output wire                                  strm_valid,
    input  wire                                  strm_ready,
    output wire [                         127:0] strm_data,
    output wire                                  strm_last
);

  localparam ACC_BITS = 256;
  localparam COUNT_BITS = 9;
  localparam ROOM_BITS = 36;
  localparam POINTER_BITS = BUFFER_ADDR_BITS + 1;
  localparam LANE_BITS = (LANES > 1) ? $clog2(LANES) : 1;
  localparam ENTRY_COUNT_BITS = $clog2(2 * MAX_COLUMNS) + 1;
  localparam PLANE_BITS = `ICU_PLANE_BITS;
  localparam WIDTH_CODE_BITS = 5;
  localparam MAX_FIELD_WIDTH = 16;
  localparam [3:0] SETUP_CYCLES = 4'd6;

  localparam STATE_BITS = 5;
  localparam [STATE_BITS-1:0] ST_IDLE = 5'd0;
  localparam [STATE_BITS-1:0] ST_SETUP = 5'd1;
  localparam [STATE_BITS-1:0] ST_PASS_START = 5'd2;
  localparam [STATE_BITS-1:0] ST_PASS_WIDTH = 5'd3;
  localparam [STATE_BITS-1:0] ST_PASS_ROOM = 5'd4;
  localparam [STATE_BITS-1:0] ST_COLLECT = 5'd5;
  localparam [STATE_BITS-1:0] ST_MEASURE = 5'd6;
  localparam [STATE_BITS-1:0] ST_NEED = 5'd7;
  localparam [STATE_BITS-1:0] ST_DECIDE = 5'd8;
  localparam [STATE_BITS-1:0] ST_CUT = 5'd9;
  localparam [STATE_BITS-1:0] ST_FIELDS = 5'd10;
  localparam [STATE_BITS-1:0] ST_PARTS = 5'd11;
  localparam [STATE_BITS-1:0] ST_FILL = 5'd12;
  localparam [STATE_BITS-1:0] ST_PAD = 5'd13;
  localparam [STATE_BITS-1:0] ST_DRAIN = 5'd14;
  localparam [STATE_BITS-1:0] ST_CRC_BYTES = 5'd15;
  localparam [STATE_BITS-1:0] ST_CRC_APPEND = 5'd16;
  localparam [STATE_BITS-1:0] ST_FLUSH = 5'd17;

  // geometry bound w
  wire [2:0] unused_quad_shift;
  wire [ENTRY_COUNT_BITS-1:0] unused_stride;
  wire [4*ENTRY_COUNT_BITS-1:0] unused_limit;
  wire [WIDTH_CODE_BITS-1:0] field_width;

  icu_enc_geometry #(
      .ENTRY_COUNT_BITS(ENTRY_COUNT_BITS),
      .FIELD_WIDTH_BITS(WIDTH_CODE_BITS)
  ) u_geometry (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_width(cfg_width),
      .cfg_levels(cfg_levels),
      .quad_shift(unused_quad_shift),
      .stride_entries(unused_stride),
      .entry_limit(unused_limit),
      .field_width(field_width)
  );

  reg [STATE_BITS-1:0] state_reg;
  reg [3:0] setup_count_reg;
  reg [PLANE_BITS-1:0] plane_reg;
  reg [1:0] sub_reg;
  reg [2:0] field_index_reg;
  reg limited_reg;
  reg [WIDTH_CODE_BITS-1:0] width_bound_reg;
  reg [2:0] code_bits_reg;
  reg [ROOM_BITS-1:0] room_left_reg;
  reg [ROOM_BITS-1:0] body_bits_reg;
  reg [ROOM_BITS:0] pass_room_reg;
  reg [WIDTH_CODE_BITS-1:0] cut_width_reg;
  reg [ROOM_BITS:0] part_room_reg;
  reg [ROOM_BITS:0] remaining_reg;
  reg [ROOM_BITS:0] cut_left_reg;
  reg [ROOM_BITS:0] length_sum_reg;
  reg [ROOM_BITS:0] whole_need_reg;
  reg [LENGTH_BITS-1:0] length_reg[0:3];
  reg [3:0] known_reg;
  reg [LENGTH_BITS-1:0] length_or_reg;
  reg [WIDTH_CODE_BITS-1:0] whole_width_reg;
  reg cut_known_reg;
  reg cut_found_reg;
  reg [WIDTH_CODE_BITS-1:0] code_reg;
  reg [LENGTH_BITS:0] left_reg;
  reg cut_reg;
  reg [2:0] cut_sub_reg;
  reg [PLANE_BITS-1:0] last_plane_reg;
  reg [PLANE_BITS-1:0] n_top_reg;
  reg [3:0] byte_index_reg;
  reg done_reg;
  reg begin_reg;
  reg stop_reg;
  reg read_pending_reg;
  reg [6:0] read_length_reg;
  reg [LANE_BITS-1:0] read_lane_reg;
  reg [POINTER_BITS-1:0] pointer_reg[0:LANES-1];
  reg [31:0] result_bytes_reg;
  reg [31:0] result_crc_reg;

  // bit accumulator, first stream bit in bit ACC_BITS-1
  reg [ACC_BITS-1:0] acc_reg;
  reg [COUNT_BITS-1:0] count_reg;

  wire [31:0] crc_value;
  wire final_flush = (state_reg == ST_FLUSH);
  // beats start the cycle after strm_begin
  wire beat_allowed = (state_reg != ST_IDLE) && !begin_reg;
  assign strm_valid = beat_allowed && (final_flush ? (count_reg != {COUNT_BITS{1'b0}}) : (count_reg >= 9'd128));
  assign strm_last = final_flush && (count_reg <= 9'd128);
  wire beat_taken = strm_valid && strm_ready;

  genvar byte_lane;
  generate
    for (byte_lane = 0; byte_lane < 16; byte_lane = byte_lane + 1) begin : g_beat
      assign strm_data[8*byte_lane+:8] = acc_reg[ACC_BITS-1-8*byte_lane-:8];
    end
  endgenerate

  // sub-stream to lane
  wire [LANE_BITS-1:0] sub_lane = sub_reg[LANE_BITS-1:0] & (LANES[LANE_BITS-1:0] - 1'b1);
  wire current_valid = lane_part_valid[sub_lane];
  wire [LENGTH_BITS-1:0] current_length = lane_part_bits[sub_lane*LENGTH_BITS+:LENGTH_BITS];
  wire [POINTER_BITS-1:0] current_progress = lane_part_progress[sub_lane*POINTER_BITS+:POINTER_BITS];
  wire [ROOM_BITS:0] current_length_wide = {{(ROOM_BITS + 1 - LENGTH_BITS) {1'b0}}, current_length};
  wire [ROOM_BITS:0] progress_bits = {
    {(ROOM_BITS + 1 - POINTER_BITS - 6) {1'b0}}, current_progress, 6'd0
  };

  // cut-pass width: w_c counts the widths k below w with room - c - 4k >= 2^k
  reg [WIDTH_CODE_BITS-1:0] cut_width;
  integer k;
  always @(*) begin
    cut_width = {WIDTH_CODE_BITS{1'b0}};
    for (k = 0; k < MAX_FIELD_WIDTH; k = k + 1) begin
      if (!pass_room_reg[ROOM_BITS] && (pass_room_reg >= (37'd1 << k) + 37'd4 * k) && (k < width_bound_reg))
        cut_width = k[WIDTH_CODE_BITS-1:0] + 1'b1;
    end
  end

  // whole-pass width: bit length of the longest part
  reg [WIDTH_CODE_BITS-1:0] whole_width;
  integer b;
  always @(*) begin
    whole_width = {WIDTH_CODE_BITS{1'b0}};
    for (b = 0; b < LENGTH_BITS; b = b + 1) begin
      if (length_or_reg[b]) whole_width = b[WIDTH_CODE_BITS-1:0] + 1'b1;
    end
  end

  reg [2:0] code_bits;
  integer c;
  always @(*) begin
    code_bits = 3'd0;
    for (c = 0; c < WIDTH_CODE_BITS; c = c + 1) begin
      if (width_bound_reg[c]) code_bits = c[2:0] + 1'b1;
    end
  end

  // cut-pass lengths in sub-stream order, where an unfinished part counts as longer than the room
  wire [LENGTH_BITS-1:0] cut_source = length_reg[sub_reg];
  wire [ROOM_BITS:0] cut_source_wide = {{(ROOM_BITS + 1 - LENGTH_BITS) {1'b0}}, cut_source};
  wire cut_keeps = known_reg[sub_reg] && (cut_source_wide <= cut_left_reg);
  wire [LENGTH_BITS-1:0] cut_length = cut_keeps ? cut_source : cut_left_reg[LENGTH_BITS-1:0];

  wire collect_take = (state_reg == ST_COLLECT) && current_valid;
  wire collect_cut_length = limited_reg && (current_length_wide > remaining_reg);
  wire collect_cut_progress = (state_reg == ST_COLLECT) && !current_valid && limited_reg &&
      (progress_bits > remaining_reg);

  // chunk to append
  reg append_valid;
  reg [63:0] append_data;
  reg [6:0] append_length;
  wire room_for_chunk = (count_reg <= 9'd192);
  wire [63:0] read_word = lane_read_data[read_lane_reg*64+:64];
  wire [63:0] read_mask = ~({64{1'b1}} >> read_length_reg);
  wire [LENGTH_BITS-1:0] field_length = length_reg[field_index_reg[1:0]-1'b1];
  wire [63:0] field_value = {{(64 - LENGTH_BITS) {1'b0}}, field_length};
  wire [63:0] code_value = {{(64 - WIDTH_CODE_BITS) {1'b0}}, code_reg};
  wire [6:0] field_shift = 7'd64 - {2'b00, code_reg};
  wire [6:0] code_shift = 7'd64 - {4'b0000, code_bits_reg};
  wire [2:0] pad_bits = 3'd0 - body_bits_reg[2:0];
  wire fill_last = (room_left_reg <= 36'd64);

  wire part_read = (state_reg == ST_PARTS) && !read_pending_reg && (count_reg <= 9'd128) &&
      (left_reg != {(LENGTH_BITS + 1) {1'b0}});
  wire part_read_last = (left_reg <= {{(LENGTH_BITS - 6) {1'b0}}, 7'd64});

  always @(*) begin
    append_valid  = 1'b0;
    append_data   = 64'd0;
    append_length = 7'd0;
    if (read_pending_reg) begin
      append_valid  = 1'b1;
      append_data   = read_word & read_mask;
      append_length = read_length_reg;
    end else if ((state_reg == ST_FIELDS) && room_for_chunk) begin
      append_valid = 1'b1;
      if (field_index_reg == 3'd0) begin
        append_data   = code_value << code_shift;
        append_length = {4'b0000, code_bits_reg};
      end else begin
        append_data   = field_value << field_shift;
        append_length = {2'b00, code_reg};
      end
    end else if ((state_reg == ST_FILL) && room_for_chunk) begin
      append_valid  = 1'b1;
      append_length = fill_last ? room_left_reg[6:0] : 7'd64;
    end else if ((state_reg == ST_PAD) && room_for_chunk) begin
      append_valid  = 1'b1;
      append_length = {4'd0, pad_bits};
    end else if ((state_reg == ST_CRC_APPEND) && room_for_chunk) begin
      append_valid  = 1'b1;
      append_data   = {crc_value[7:0], crc_value[15:8], crc_value[23:16], crc_value[31:24], 32'd0};
      append_length = 7'd32;
    end
  end

  // accumulator
  wire [ACC_BITS-1:0] placed = {append_data, {(ACC_BITS - 64) {1'b0}}} >> count_reg;
  wire [ACC_BITS-1:0] acc_merged = append_valid ? (acc_reg | placed) : acc_reg;
  wire [COUNT_BITS-1:0] count_merged = count_reg + (append_valid ? {2'b00, append_length} : {COUNT_BITS{1'b0}});
  wire [COUNT_BITS-1:0] count_popped = (count_merged >= 9'd128) ? (count_merged - 9'd128) : {COUNT_BITS{1'b0}};

  wire [127:0] header = {
    cfg_budget[31:24],
    cfg_budget[23:16],
    cfg_budget[15:8],
    cfg_budget[7:0],
    3'd0,
    cfg_final,
    3'd0,
    cfg_n_top,
    cfg_tag[15:8],
    cfg_tag[7:0],
    cfg_band[15:8],
    cfg_band[7:0],
    4'd0,
    cfg_width[11:8],
    cfg_width[7:0],
    3'd0,
    cfg_bits16,
    cfg_levels,
    cfg_filter,
    `ICU_HDR_VERSION,
    `ICU_HDR_SYNC
  };
  // header byte k sits at bits [8k+7:8k] above, the accumulator wants it at the top
  reg [127:0] header_stream;
  integer h;
  always @(*) begin
    for (h = 0; h < 16; h = h + 1) header_stream[127-8*h-:8] = header[8*h+:8];
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      acc_reg   <= {ACC_BITS{1'b0}};
      count_reg <= {COUNT_BITS{1'b0}};
    end else if ((state_reg == ST_IDLE) && start) begin
      acc_reg   <= {header_stream, {(ACC_BITS - 128) {1'b0}}};
      count_reg <= 9'd128;
    end else begin
      acc_reg   <= beat_taken ? (acc_merged << 128) : acc_merged;
      count_reg <= beat_taken ? count_popped : count_merged;
    end
  end

  // checksum over header and body, with the partial tail beat taken a byte per clock
  wire crc_beat = beat_taken && !final_flush;
  wire crc_byte = (state_reg == ST_CRC_BYTES) && (byte_index_reg != count_reg[6:3]);
  wire [7:0] crc_byte_data = acc_reg[ACC_BITS-1-8*byte_index_reg-:8];

  icu_crc32 u_crc (
      .clk(clk),
      .rst_n(rst_n),
      .clear(start),
      .beat_valid(crc_beat),
      .beat_data(strm_data),
      .byte_valid(crc_byte),
      .byte_data(crc_byte_data),
      .crc(crc_value)
  );

  // control
  wire [ROOM_BITS-1:0] budget_room = {1'b0, cfg_budget, 3'b000} - (`ICU_HDR_BYTES + `ICU_CRC_BYTES) * 8;
  wire pass_last = (plane_reg == cfg_final);
  wire [ROOM_BITS:0] cut_fields_bits = {
    {(ROOM_BITS + 1 - WIDTH_CODE_BITS - 2) {1'b0}}, cut_width_reg, 2'b00
  };
  integer l;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      state_reg <= ST_IDLE;
      setup_count_reg <= 4'd0;
      plane_reg <= {PLANE_BITS{1'b0}};
      sub_reg <= 2'd0;
      field_index_reg <= 3'd0;
      limited_reg <= 1'b0;
      width_bound_reg <= {WIDTH_CODE_BITS{1'b0}};
      code_bits_reg <= 3'd0;
      room_left_reg <= {ROOM_BITS{1'b0}};
      body_bits_reg <= {ROOM_BITS{1'b0}};
      pass_room_reg <= {(ROOM_BITS + 1) {1'b0}};
      cut_width_reg <= {WIDTH_CODE_BITS{1'b0}};
      remaining_reg <= {(ROOM_BITS + 1) {1'b0}};
      length_or_reg <= {LENGTH_BITS{1'b0}};
      code_reg <= {WIDTH_CODE_BITS{1'b0}};
      left_reg <= {(LENGTH_BITS + 1) {1'b0}};
      cut_reg <= 1'b0;
      cut_sub_reg <= `ICU_CUT_NONE;
      last_plane_reg <= {PLANE_BITS{1'b0}};
      n_top_reg <= {PLANE_BITS{1'b0}};
      byte_index_reg <= 4'd0;
      done_reg <= 1'b0;
      begin_reg <= 1'b0;
      stop_reg <= 1'b0;
      read_pending_reg <= 1'b0;
      read_length_reg <= 7'd0;
      read_lane_reg <= {LANE_BITS{1'b0}};
      result_bytes_reg <= 32'd0;
      result_crc_reg <= 32'd0;
      for (l = 0; l < LANES; l = l + 1) pointer_reg[l] <= {POINTER_BITS{1'b0}};
      for (l = 0; l < 4; l = l + 1) length_reg[l] <= {LENGTH_BITS{1'b0}};
    end else begin
      done_reg <= 1'b0;
      begin_reg <= 1'b0;
      stop_reg <= 1'b0;
      read_pending_reg <= part_read;
      if (append_valid && (state_reg != ST_CRC_APPEND)) begin
        body_bits_reg <= body_bits_reg + {{(ROOM_BITS - 7) {1'b0}}, append_length};
        room_left_reg <= room_left_reg - {{(ROOM_BITS - 7) {1'b0}}, append_length};
      end

      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg <= ST_SETUP;
            setup_count_reg <= 4'd0;
            begin_reg <= 1'b1;
            plane_reg <= cfg_n_top - 1'b1;
            limited_reg <= (cfg_budget != 32'd0);
            room_left_reg <= budget_room;
            body_bits_reg <= {ROOM_BITS{1'b0}};
            cut_reg <= 1'b0;
            cut_sub_reg <= `ICU_CUT_NONE;
            last_plane_reg <= cfg_n_top;
            n_top_reg <= cfg_n_top;
            for (l = 0; l < LANES; l = l + 1) pointer_reg[l] <= {POINTER_BITS{1'b0}};
          end
        end

        // field bound and width-code size, once per segment
        ST_SETUP: begin
          setup_count_reg <= setup_count_reg + 1'b1;
          width_bound_reg <= field_width;
          code_bits_reg   <= code_bits;
          if (setup_count_reg == SETUP_CYCLES)
            state_reg <= (cfg_n_top > cfg_final) ? ST_PASS_START : ST_PAD;
        end

        // room after the width code, then w_c and R
        ST_PASS_START: begin
          sub_reg <= 2'd0;
          known_reg <= 4'd0;
          length_or_reg <= {LENGTH_BITS{1'b0}};
          length_sum_reg <= {(ROOM_BITS + 1) {1'b0}};
          cut_known_reg <= 1'b0;
          pass_room_reg <= {1'b0, room_left_reg} - {{(ROOM_BITS - 2) {1'b0}}, code_bits_reg};
          state_reg <= ST_PASS_WIDTH;
        end

        ST_PASS_WIDTH: begin
          cut_width_reg <= cut_width;
          state_reg <= ST_PASS_ROOM;
        end

        // the pass cannot be whole once its parts pass the room less four field bits
        ST_PASS_ROOM: begin
          part_room_reg <= pass_room_reg - cut_fields_bits;
          remaining_reg <= (pass_room_reg[ROOM_BITS] || (pass_room_reg < 37'd4)) ? {(ROOM_BITS + 1) {1'b0}} :
              (pass_room_reg - 37'd4);
          state_reg <= ST_COLLECT;
        end

        // part lengths in sub-stream order until all are known or the pass is known to be cut
        ST_COLLECT: begin
          if (collect_take || collect_cut_progress) begin
            if (collect_take) length_reg[sub_reg] <= current_length;
            if (collect_take && !collect_cut_length) begin
              known_reg[sub_reg] <= 1'b1;
              length_or_reg <= length_or_reg | current_length;
              length_sum_reg <= length_sum_reg + current_length_wide;
              remaining_reg <= remaining_reg - current_length_wide;
              sub_reg <= sub_reg + 1'b1;
              if (sub_reg == 2'd3) state_reg <= ST_MEASURE;
            end else begin
              known_reg[sub_reg] <= collect_take;
              cut_known_reg <= 1'b1;
              stop_reg <= 1'b1;
              state_reg <= ST_DECIDE;
            end
          end
        end

        ST_MEASURE: begin
          whole_width_reg <= whole_width;
          state_reg <= ST_NEED;
        end

        ST_NEED: begin
          whole_need_reg <= length_sum_reg + {{(ROOM_BITS - WIDTH_CODE_BITS - 1) {1'b0}}, whole_width_reg, 2'b00};
          state_reg <= ST_DECIDE;
        end

        // whole when it fits with its own fields, else ignored when R < 0, else cut
        ST_DECIDE: begin
          sub_reg <= 2'd0;
          cut_left_reg <= part_room_reg;
          cut_found_reg <= 1'b0;
          field_index_reg <= 3'd0;
          if (!limited_reg || (!cut_known_reg && !pass_room_reg[ROOM_BITS] && (whole_need_reg <= pass_room_reg))) begin
            code_reg  <= whole_width_reg;
            state_reg <= ST_FIELDS;
          end else begin
            cut_reg  <= 1'b1;
            stop_reg <= 1'b1;
            code_reg <= cut_width_reg;
            if (part_room_reg[ROOM_BITS]) begin
              cut_sub_reg <= `ICU_CUT_IN_FIELDS;
              state_reg   <= ST_FILL;
            end else begin
              state_reg <= ST_CUT;
            end
          end
        end

        ST_CUT: begin
          length_reg[sub_reg] <= cut_length;
          cut_left_reg <= cut_left_reg - {{(ROOM_BITS + 1 - LENGTH_BITS) {1'b0}}, cut_length};
          sub_reg <= sub_reg + 1'b1;
          if (!cut_keeps && !cut_found_reg) begin
            cut_found_reg <= 1'b1;
            cut_sub_reg   <= {1'b0, sub_reg};
          end
          if (sub_reg == 2'd3) state_reg <= ST_FIELDS;
        end

        ST_FIELDS: begin
          if (room_for_chunk) begin
            field_index_reg <= field_index_reg + 1'b1;
            if (field_index_reg == 3'd4) begin
              sub_reg <= 2'd0;
              last_plane_reg <= plane_reg;
              left_reg <= {1'b0, length_reg[0]};
              state_reg <= ST_PARTS;
            end
          end
        end

        ST_PARTS: begin
          if (part_read) begin
            read_lane_reg <= sub_lane;
            read_length_reg <= part_read_last ? left_reg[6:0] : 7'd64;
            pointer_reg[sub_lane] <= pointer_reg[sub_lane] + 1'b1;
            left_reg <= part_read_last ? {(LENGTH_BITS + 1) {1'b0}} : (left_reg - {{(LENGTH_BITS - 6) {1'b0}}, 7'd64});
          end else if (!read_pending_reg && (left_reg == {(LENGTH_BITS + 1) {1'b0}})) begin
            if (sub_reg == 2'd3) begin
              sub_reg <= 2'd0;
              if (cut_reg || pass_last) begin
                state_reg <= ST_PAD;
              end else begin
                plane_reg <= plane_reg - 1'b1;
                state_reg <= ST_PASS_START;
              end
            end else begin
              sub_reg  <= sub_reg + 1'b1;
              left_reg <= {1'b0, length_reg[sub_reg+1'b1]};
            end
          end
        end

        // zero bits to the end of the room for a pass whose fields do not fit
        ST_FILL: begin
          if (room_for_chunk && fill_last) state_reg <= ST_PAD;
        end

        ST_PAD: begin
          if (room_for_chunk) state_reg <= ST_DRAIN;
        end

        ST_DRAIN: begin
          byte_index_reg <= 4'd0;
          if (count_reg < 9'd128) state_reg <= ST_CRC_BYTES;
        end

        // the checksum settles two clocks after its last input, so the clock without a byte is needed
        ST_CRC_BYTES: begin
          if (crc_byte) byte_index_reg <= byte_index_reg + 1'b1;
          else state_reg <= ST_CRC_APPEND;
        end

        ST_CRC_APPEND: begin
          if (room_for_chunk) begin
            result_crc_reg <= crc_value;
            result_bytes_reg <= body_bits_reg[34:3] + (`ICU_HDR_BYTES + `ICU_CRC_BYTES);
            state_reg <= ST_FLUSH;
          end
        end

        ST_FLUSH: begin
          if (beat_taken && strm_last) begin
            state_reg <= ST_IDLE;
            done_reg  <= 1'b1;
          end
        end

        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // lane ports
  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      assign lane_part_ready[g] = collect_take && !collect_cut_length && (sub_lane == g);
      assign lane_read_enable[g] = part_read && (sub_lane == g);
      assign lane_read_address[g*BUFFER_ADDR_BITS+:BUFFER_ADDR_BITS] = pointer_reg[g][BUFFER_ADDR_BITS-1:0];
      assign lane_release[g*POINTER_BITS+:POINTER_BITS] = pointer_reg[g];
    end
  endgenerate

  assign busy = (state_reg != ST_IDLE);
  assign done = done_reg;
  assign lane_stop = stop_reg;
  assign strm_begin = begin_reg;
  assign result_bytes = result_bytes_reg;
  assign result_crc = result_crc_reg;
  assign result_last_plane = last_plane_reg;
  assign result_cut = cut_reg;
  assign result_cut_sub = cut_sub_reg;
  assign result_n_top = n_top_reg;

endmodule
