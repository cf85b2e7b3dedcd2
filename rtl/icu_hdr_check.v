`include "icu_defs.vh"

module icu_hdr_check #(
    parameter SAMPLE_BITS = 16,
    parameter MAX_COLUMNS = 2048,
    parameter BLOCK_BITS = 13,
    parameter LENGTH_BITS = 16,
    parameter POS_BITS = 26
) (
    input wire clk,
    input wire rst_n,

    input wire         start,
    input wire [127:0] header,
    input wire [ 31:0] cfg_length,
    input wire         cfg_complete,
    input wire         cfg_check_stride,
    input wire [ 31:0] cfg_dest_stride,

    output wire                     done,
    output wire                     header_error,
    output wire                     limit_error,
    output wire [             11:0] width,
    output wire [              2:0] levels,
    output wire                     filter,
    output wire                     bits16,
    output wire [             15:0] band,
    output wire [             15:0] tag,
    output wire [              4:0] n_top,
    output wire [              4:0] final_plane,
    output wire [             31:0] budget,
    output wire [   BLOCK_BITS-1:0] stride,
    output wire [ 4*BLOCK_BITS-1:0] blocks,
    output wire [4*LENGTH_BITS-1:0] part_max,
    output wire [              4:0] field_bits,
    output wire [              2:0] code_bits,
    output wire [     POS_BITS-1:0] room_bits,
    output wire [     POS_BITS-1:0] limit_bits,
    output wire                     limit_is_budget,
    output wire                     budget_cut
);

  localparam WIDE_BITS = `ICU_PART_BITS;

  localparam STAGES = 6;

  reg [STAGES-1:0] valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], start};
    end
  end

  // stage 1: fields and checks
  wire [15:0] sync = header[15:0];
  wire [7:0] version = header[23:16];
  wire [7:0] format = header[31:24];
  wire [15:0] hdr_width = header[47:32];
  wire [7:0] hdr_n_top = header[87:80];
  wire [7:0] hdr_final = header[95:88];
  wire [31:0] hdr_budget = header[127:96];
  wire [2:0] hdr_levels = format[`ICU_HDR_LEVELS];
  wire hdr_bits16 = format[`ICU_HDR_BITS16];
  wire [4:0] mag_bits = hdr_bits16 ? 5'd21 : 5'd17;
  wire [17:0] row_bytes = hdr_bits16 ? {1'b0, hdr_width, 1'b0} : ({2'b0, hdr_width} + {3'b0, hdr_width[15:1]});

  wire bad_sync = (sync != `ICU_HDR_SYNC) || (version != `ICU_HDR_VERSION) || (format[7:5] != 3'd0);
  localparam [15:0] MAX_WIDTH = MAX_COLUMNS[15:0];
  wire bad_width = (hdr_width[3:0] != 4'd0) || (hdr_width < 16'd16) || (hdr_width > MAX_WIDTH);
  wire bad_stride = cfg_check_stride && ({14'd0, row_bytes} > cfg_dest_stride);
  wire bad_levels = (hdr_levels == 3'd0) || (hdr_levels > 3'd4);
  wire bad_bits = hdr_bits16 && (SAMPLE_BITS != 16);
  wire bad_planes = (hdr_n_top > {3'd0, mag_bits}) || (hdr_final >= {3'd0, mag_bits});
  wire bad_budget = (hdr_budget != 32'd0) && (hdr_budget < `ICU_MIN_BUDGET);

  reg error_reg;
  reg [11:0] width_reg;
  reg [2:0] levels_reg;
  reg filter_reg;
  reg bits16_reg;
  reg [15:0] band_reg;
  reg [15:0] tag_reg;
  reg [4:0] n_top_reg;
  reg [4:0] final_reg;
  reg [31:0] budget_reg;

  always @(posedge clk) begin
    if (start) begin
      error_reg <= bad_sync || bad_width || bad_stride || bad_levels || bad_bits || bad_planes || bad_budget;
      width_reg <= hdr_width[11:0];
      levels_reg <= hdr_levels;
      filter_reg <= format[`ICU_HDR_FILTER];
      bits16_reg <= hdr_bits16;
      band_reg <= header[63:48];
      tag_reg <= header[79:64];
      n_top_reg <= hdr_n_top[4:0];
      final_reg <= hdr_final[4:0];
      budget_reg <= hdr_budget;
    end
  end

  // stage 2: block counts and body limit
  wire [16:0] width_rows = {width_reg, 5'd0};
  wire [16:0] block_count = width_rows >> {levels_reg, 1'b0};
  wire [14:0] groups = block_count[16:2];
  wire [1:0] remainder = block_count[1:0];
  reg [1:0] digit_sum;
  integer digit;
  always @(*) begin
    digit_sum = 2'd0;
    for (digit = 0; digit < 7; digit = digit + 1) digit_sum = digit_sum + groups[digit*2+:2];
  end

  wire [33:0] avail_bytes = {2'd0, cfg_length} - (cfg_complete ? 34'd20 : 34'd16);
  wire [33:0] budget_bytes = {2'd0, budget_reg} - 34'd20;
  wire budget_first = (budget_reg != 32'd0) && (budget_bytes <= avail_bytes);

  // with the flag clear, a body that ends at the available length as well is not cut
  wire budget_only = budget_first && (cfg_complete || (budget_bytes != avail_bytes));

  // the last partial group gives its blocks to sub-streams digit_sum onwards
  wire [1:0] distance[0:3];
  wire [3:0] extra_block;
  genvar sub;
  generate
    for (sub = 0; sub < 4; sub = sub + 1) begin : g_extra
      assign distance[sub] = sub[1:0] - digit_sum;
      assign extra_block[sub] = (distance[sub] < remainder);
    end
  endgenerate

  // body limit and budget room, clamped to the position counter
  localparam [33:0] LIMIT_MAX = (34'd1 << (POS_BITS - 3)) - 34'd1;
  wire [33:0] limit_bytes = budget_first ? budget_bytes : avail_bytes;
  wire [33:0] room_bytes = (budget_reg == 32'd0) ? LIMIT_MAX : budget_bytes;
  // the clamps leave the upper bits zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [33:0] limit_clamped = (limit_bytes > LIMIT_MAX) ? LIMIT_MAX : limit_bytes;
  wire [33:0] room_clamped = (room_bytes > LIMIT_MAX) ? LIMIT_MAX : room_bytes;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [BLOCK_BITS-1:0] stride_reg;
  reg [4*BLOCK_BITS-1:0] blocks_reg;
  reg limit_error_reg;
  reg [POS_BITS-1:0] limit_bits_reg;
  reg [POS_BITS-1:0] room_bits_reg;
  reg limit_is_budget_reg;
  reg budget_cut_reg;
  integer block_sub;

  always @(posedge clk) begin
    if (valid_reg[0]) begin
      stride_reg <= groups[BLOCK_BITS-1:0] + {{(BLOCK_BITS - 1) {1'b0}}, (remainder != 2'd0)};
      for (block_sub = 0; block_sub < 4; block_sub = block_sub + 1) begin
        blocks_reg[block_sub*BLOCK_BITS+:BLOCK_BITS] <= groups[BLOCK_BITS-1:0] +
            {{(BLOCK_BITS - 1) {1'b0}}, extra_block[block_sub]};
      end
      limit_error_reg <= avail_bytes[33];
      limit_is_budget_reg <= budget_first;
      budget_cut_reg <= budget_only;
      limit_bits_reg <= {limit_clamped[POS_BITS-4:0], 3'd0};
      room_bits_reg <= {room_clamped[POS_BITS-4:0], 3'd0};
    end
  end

  // largest part of each sub-stream and of S
  `include "icu_part_bound.vh"

  wire [WIDE_BITS-1:0] block_counts[0:4];
  genvar count_sub;
  generate
    for (count_sub = 0; count_sub < 4; count_sub = count_sub + 1) begin : g_count
      assign block_counts[count_sub] = {
        {(WIDE_BITS - BLOCK_BITS) {1'b0}}, blocks_reg[count_sub*BLOCK_BITS+:BLOCK_BITS]
      };
    end
  endgenerate
  assign block_counts[4] = {{(WIDE_BITS - BLOCK_BITS) {1'b0}}, stride_reg};

  reg [3*WIDE_BITS-1:0] terms_reg[0:4];
  integer term;

  always @(posedge clk) begin
    if (valid_reg[1]) begin
      for (term = 0; term < 5; term = term + 1) begin
        terms_reg[term] <= part_terms(block_counts[term], group_sets(block_counts[term]), levels_reg);
      end
    end
  end

  reg [4*LENGTH_BITS-1:0] part_max_reg;
  reg [WIDE_BITS-1:0] worst_part_reg;
  wire [WIDE_BITS-1:0] part_sum[0:4];
  genvar sum_index;
  generate
    for (sum_index = 0; sum_index < 5; sum_index = sum_index + 1) begin : g_sum
      assign part_sum[sum_index] = part_total(terms_reg[sum_index]);
    end
  endgenerate

  // every part fits LENGTH_BITS at the build's widest segment
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WIDE_BITS-1:0] part_sum_unused = part_sum[0] | part_sum[1] | part_sum[2] | part_sum[3];
  /* verilator lint_on UNUSEDSIGNAL */
  integer part_sub;

  always @(posedge clk) begin
    if (valid_reg[2]) begin
      for (part_sub = 0; part_sub < 4; part_sub = part_sub + 1) begin
        part_max_reg[part_sub*LENGTH_BITS+:LENGTH_BITS] <= part_sum[part_sub][LENGTH_BITS-1:0];
      end
      worst_part_reg <= part_sum[4];
    end
  end

  // field bound w and width-code size c = bitlen(w)
  reg [4:0] worst_bits;
  integer position;
  always @(*) begin
    worst_bits = 5'd0;
    for (position = 0; position < WIDE_BITS; position = position + 1) begin
      if (worst_part_reg[position]) worst_bits = position[4:0] + 5'd1;
    end
  end

  reg [4:0] field_bits_reg;
  reg [2:0] code_bits_reg;
  reg [2:0] code_size;
  integer code_position;
  always @(*) begin
    code_size = 3'd0;
    for (code_position = 0; code_position < 5; code_position = code_position + 1) begin
      if (field_bits_reg[code_position]) code_size = code_position[2:0] + 3'd1;
    end
  end

  always @(posedge clk) begin
    if (valid_reg[3]) field_bits_reg <= worst_bits;
    if (valid_reg[4]) code_bits_reg <= code_size;
  end

  assign done = valid_reg[STAGES-1];
  assign header_error = error_reg;
  assign limit_error = limit_error_reg;
  assign width = width_reg;
  assign levels = levels_reg;
  assign filter = filter_reg;
  assign bits16 = bits16_reg;
  assign band = band_reg;
  assign tag = tag_reg;
  assign n_top = n_top_reg;
  assign final_plane = final_reg;
  assign budget = budget_reg;
  assign stride = stride_reg;
  assign blocks = blocks_reg;
  assign part_max = part_max_reg;
  assign field_bits = field_bits_reg;
  assign code_bits = code_bits_reg;
  assign room_bits = room_bits_reg;
  assign limit_bits = limit_bits_reg;
  assign limit_is_budget = limit_is_budget_reg;
  assign budget_cut = budget_cut_reg;

endmodule
