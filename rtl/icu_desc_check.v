`include "icu_defs.vh"

module icu_desc_check #(
    parameter MAX_COLUMNS = 2048,
    parameter SAMPLE_BITS = 16
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         in_valid,
    input  wire [8*`ICU_DESC_BYTES-1:0] in_desc,
    input  wire [                 31:0] out_size,
    output wire                         out_valid,
    output wire                         out_bad
);

  localparam STAGES = 10;
  localparam WIDTH_BITS = `ICU_WIDTH_BITS;
  localparam SUM_BITS = 18;
  localparam PART_BITS = `ICU_PART_BITS;
  localparam FIELD_BITS = 19;
  localparam TOTAL_BITS = 24;
  localparam [WIDTH_BITS-1:0] MIN_WIDTH = 16;
  localparam [WIDTH_BITS:0] MAX_WIDTH = MAX_COLUMNS[WIDTH_BITS:0];
  localparam [31:0] MIN_BUDGET = `ICU_MIN_BUDGET;
  localparam [`ICU_PLANE_BITS-1:0] MAG_BITS_12 = 17;
  localparam [`ICU_PLANE_BITS-1:0] MAG_BITS_16 = 21;
  // header, crc and the round-up of the final 16-byte beat, plus the 16 bytes
  // the ring always keeps free
  localparam [TOTAL_BITS-1:0] FIT_OFFSET = `ICU_HDR_BYTES + `ICU_CRC_BYTES + 15 + 16;

  // descriptor words
  wire [31:0] word0 = in_desc[0+:32];
  wire [31:0] word1 = in_desc[32+:32];
  wire [31:0] word2 = in_desc[64+:32];
  wire [31:0] word3 = in_desc[96+:32];
  wire [31:0] word4 = in_desc[128+:32];
  wire [31:0] word5 = in_desc[160+:32];

  wire [1:0] job_type = word0[`ICU_DESC_TYPE];
  wire [2:0] levels = word0[`ICU_DESC_LEVELS];
  wire bits16 = word0[`ICU_DESC_BITS16];
  wire [WIDTH_BITS-1:0] width = word1[`ICU_DESC_WIDTH];
  wire [`ICU_PLANE_BITS-1:0] final_plane = word5[`ICU_DESC_FINAL_PLANE];

  // stage 1: field checks and per-level geometry
  wire width_ok = (width[3:0] == 4'd0) && (width >= MIN_WIDTH) && ({1'b0, width} <= MAX_WIDTH);
  wire levels_ok = (levels >= 3'd1) && (levels <= 3'd4);
  wire bits_ok = !bits16 || (SAMPLE_BITS == 16);
  wire encode_align_ok = (word2[3:0] == 4'd0) && (word3[3:0] == 4'd0);
  wire budget_ok = (word4 == 32'd0) || (word4 >= MIN_BUDGET);
  wire plane_ok = final_plane < (bits16 ? MAG_BITS_16 : MAG_BITS_12);
  wire decode_align_ok = (word2[3:0] == 4'd0) && (word4[3:0] == 4'd0) && (word5[3:0] == 4'd0);

  wire [WIDTH_BITS:0] row_bytes = bits16 ? {width, 1'b0} : {1'b0, width} + {2'b0, width[WIDTH_BITS-1:1]};

  // quads per sub-stream stride S = ceil(nblocks / 4)
  reg [WIDTH_BITS:0] blocks_per_substream;
  always @(*) begin
    case (levels)
      3'd1: blocks_per_substream = {width, 1'b0};
      3'd2: blocks_per_substream = {2'b0, width[WIDTH_BITS-1:1]};
      3'd3: blocks_per_substream = {4'b0, width[WIDTH_BITS-1:3]};
      default:
      blocks_per_substream = {6'b0, width[WIDTH_BITS-1:5]} + {{WIDTH_BITS{1'b0}}, (width[4:0] != 5'd0)};
    endcase
  end

  wire [SUM_BITS-1:0] width_ext = {{(SUM_BITS - WIDTH_BITS) {1'b0}}, width};
  wire [SUM_BITS-1:0] blocks = (width_ext << 5) >> {levels, 1'b0};

  reg valid_reg[0:STAGES-1];
  reg ok1_reg;
  reg decode1_reg;
  reg bits16_1_reg;
  reg [2:0] levels1_reg;
  reg [WIDTH_BITS:0] row_bytes1_reg;
  reg [WIDTH_BITS:0] substream1_reg;
  reg [SUM_BITS-1:0] blocks1_reg;
  reg [31:0] stride1_reg;
  reg [31:0] budget1_reg;

  always @(posedge clk) begin
    ok1_reg <= (job_type == `ICU_JOB_DECODE) ? decode_align_ok :
        (job_type == `ICU_JOB_ENCODE) && width_ok && levels_ok && bits_ok && encode_align_ok && budget_ok && plane_ok;
    decode1_reg <= (job_type == `ICU_JOB_DECODE);
    bits16_1_reg <= bits16;
    levels1_reg <= levels;
    row_bytes1_reg <= row_bytes;
    substream1_reg <= blocks_per_substream;
    blocks1_reg <= blocks;
    stride1_reg <= word3;
    budget1_reg <= word4;
  end

  // stage 2: terms of the largest part (n = S) and of all parts
  `include "icu_part_bound.vh"

  // sub-streams own q or q + 1 blocks, so their groups add up to 4 ceil(q / 4), plus r when q is a multiple of 4
  wire [SUM_BITS-1:0] s_ext = {{(SUM_BITS - WIDTH_BITS - 1) {1'b0}}, substream1_reg};
  wire [SUM_BITS-1:0] q_blocks = blocks1_reg >> 2;
  wire [SUM_BITS-1:0] q_groups = ((q_blocks + {{(SUM_BITS - 2) {1'b0}}, 2'd3}) >> 2) << 2;
  wire [SUM_BITS-1:0] all_groups = q_groups + ((q_blocks[1:0] == 2'd0) ? {{(SUM_BITS - 2) {1'b0}}, blocks1_reg[1:0]} :
      {SUM_BITS{1'b0}});

  wire [PART_BITS-1:0] s_wide = {{(PART_BITS - SUM_BITS) {1'b0}}, s_ext};
  wire [PART_BITS-1:0] blocks_wide = {{(PART_BITS - SUM_BITS) {1'b0}}, blocks1_reg};
  wire [PART_BITS-1:0] groups_wide = {{(PART_BITS - SUM_BITS) {1'b0}}, all_groups};

  // the terms stay below 2^SUM_BITS for every valid descriptor, so only their low bits are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3*PART_BITS-1:0] largest_terms = part_terms(s_wide, group_sets(s_wide), levels1_reg);
  wire [3*PART_BITS-1:0] sum_terms = part_terms(blocks_wide, groups_wide, levels1_reg);
  /* verilator lint_on UNUSEDSIGNAL */

  reg ok2_reg;
  reg decode2_reg;
  reg bits16_2_reg;
  reg [3*SUM_BITS-1:0] largest_terms2_reg;
  reg [3*SUM_BITS-1:0] sum_terms2_reg;
  reg [31:0] budget2_reg;

  always @(posedge clk) begin
    ok2_reg <= ok1_reg && (decode1_reg || (stride1_reg >= {{(31 - WIDTH_BITS) {1'b0}}, row_bytes1_reg}));
    decode2_reg <= decode1_reg;
    bits16_2_reg <= bits16_1_reg;
    largest_terms2_reg <= {
      largest_terms[2*PART_BITS+:SUM_BITS], largest_terms[PART_BITS+:SUM_BITS], largest_terms[0+:SUM_BITS]
    };
    sum_terms2_reg <= {sum_terms[2*PART_BITS+:SUM_BITS], sum_terms[PART_BITS+:SUM_BITS], sum_terms[0+:SUM_BITS]};
    budget2_reg <= budget1_reg;
  end

  // stage 3: largest part P and the sum of the four
  reg                ok3_reg;
  reg                decode3_reg;
  reg                bits16_3_reg;
  reg [SUM_BITS-1:0] largest_part3_reg;
  reg [SUM_BITS-1:0] part_sum3_reg;
  reg [        31:0] budget3_reg;

  always @(posedge clk) begin
    ok3_reg <= ok2_reg;
    decode3_reg <= decode2_reg;
    bits16_3_reg <= bits16_2_reg;
    largest_part3_reg <= largest_terms2_reg[3*SUM_BITS-1:2*SUM_BITS] + largest_terms2_reg[2*SUM_BITS-1:SUM_BITS] +
        largest_terms2_reg[SUM_BITS-1:0];
    part_sum3_reg <= sum_terms2_reg[3*SUM_BITS-1:2*SUM_BITS] + sum_terms2_reg[2*SUM_BITS-1:SUM_BITS] +
        sum_terms2_reg[SUM_BITS-1:0];
    budget3_reg <= budget2_reg;
  end

  // stage 4: field bound w = bitlen(P) and code size c = bitlen(w)
  reg [4:0] field_width;
  reg [2:0] code_width;
  integer bit_index;
  always @(*) begin
    field_width = 5'd0;
    for (bit_index = 0; bit_index < SUM_BITS; bit_index = bit_index + 1) begin
      if (largest_part3_reg[bit_index]) field_width = bit_index[4:0] + 5'd1;
    end
    code_width = 3'd0;
    for (bit_index = 0; bit_index < 5; bit_index = bit_index + 1) begin
      if (field_width[bit_index]) code_width = bit_index[2:0] + 3'd1;
    end
  end

  reg                ok4_reg;
  reg                decode4_reg;
  reg                bits16_4_reg;
  reg [SUM_BITS-1:0] part_sum4_reg;
  reg [         6:0] head_bits4_reg;
  reg [        31:0] budget4_reg;

  always @(posedge clk) begin
    ok4_reg <= ok3_reg;
    decode4_reg <= decode3_reg;
    bits16_4_reg <= bits16_3_reg;
    part_sum4_reg <= part_sum3_reg;
    head_bits4_reg <= {field_width, 2'b00} + {4'd0, code_width};
    budget4_reg <= budget3_reg;
  end

  // stage 5: bits of one pass, code and fields included
  reg                  ok5_reg;
  reg                  decode5_reg;
  reg                  bits16_5_reg;
  reg [FIELD_BITS-1:0] pass_bits5_reg;
  reg [          31:0] budget5_reg;

  always @(posedge clk) begin
    ok5_reg <= ok4_reg;
    decode5_reg <= decode4_reg;
    bits16_5_reg <= bits16_4_reg;
    pass_bits5_reg <= {{(FIELD_BITS - SUM_BITS) {1'b0}}, part_sum4_reg} + {{(FIELD_BITS - 7) {1'b0}}, head_bits4_reg};
    budget5_reg <= budget4_reg;
  end

  // stage 6 and 7: times mag_bits (17 = 16 + 1, 21 = 16 + 4 + 1)
  wire [TOTAL_BITS-1:0] pass_bits_ext = {{(TOTAL_BITS - FIELD_BITS) {1'b0}}, pass_bits5_reg};

  reg                   ok6_reg;
  reg                   decode6_reg;
  reg  [TOTAL_BITS-1:0] partial6_reg;
  reg  [TOTAL_BITS-1:0] extra6_reg;
  reg  [          31:0] budget6_reg;

  always @(posedge clk) begin
    ok6_reg <= ok5_reg;
    decode6_reg <= decode5_reg;
    partial6_reg <= (pass_bits_ext << 4) + pass_bits_ext;
    extra6_reg <= bits16_5_reg ? (pass_bits_ext << 2) : {TOTAL_BITS{1'b0}};
    budget6_reg <= budget5_reg;
  end

  reg                  ok7_reg;
  reg                  decode7_reg;
  reg [TOTAL_BITS-1:0] total_bits7_reg;
  reg [          31:0] budget7_reg;

  always @(posedge clk) begin
    ok7_reg <= ok6_reg;
    decode7_reg <= decode6_reg;
    total_bits7_reg <= partial6_reg + extra6_reg;
    budget7_reg <= budget6_reg;
  end

  // stage 8: bytes and the budget case, both rounded to 16 and plus the reserve
  reg                  ok8_reg;
  reg                  decode8_reg;
  reg [TOTAL_BITS-1:0] body_bytes8_reg;
  reg [          32:0] budget_need8_reg;
  reg                  budget_zero8_reg;

  always @(posedge clk) begin
    ok8_reg <= ok7_reg;
    decode8_reg <= decode7_reg;
    body_bytes8_reg <= (total_bits7_reg + 24'd7) >> 3;
    budget_need8_reg <= ({1'b0, budget7_reg} + 33'd31) & ~33'd15;
    budget_zero8_reg <= (budget7_reg == 32'd0);
  end

  // stage 9: need of an unbudgeted stream
  reg        ok9_reg;
  reg        decode9_reg;
  reg [32:0] need9_reg;

  always @(posedge clk) begin
    ok9_reg <= ok8_reg;
    decode9_reg <= decode8_reg;
    need9_reg <= budget_zero8_reg ? {9'd0, (body_bytes8_reg + FIT_OFFSET) & ~24'd15} : budget_need8_reg;
  end

  // stage 10: ring fit
  reg ok10_reg;

  always @(posedge clk) begin
    ok10_reg <= ok9_reg && (decode9_reg || (need9_reg <= {1'b0, out_size}));
  end

  // valid shift
  integer stage;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < STAGES; stage = stage + 1) valid_reg[stage] <= 1'b0;
    end else begin
      valid_reg[0] <= in_valid;
      for (stage = 1; stage < STAGES; stage = stage + 1) valid_reg[stage] <= valid_reg[stage-1];
    end
  end

  assign out_valid = valid_reg[STAGES-1];
  assign out_bad   = !ok10_reg;

  wire unused_desc = &{1'b0, word0, word1, word2, word3, word4, word5, in_desc};

endmodule
