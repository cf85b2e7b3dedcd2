`include "icu_defs.vh"

module icu_dec_lane_formal #(
    parameter LANES = 4,
    parameter SAMPLE_BITS = 12,
    parameter MAX_COLUMNS = 64,
    parameter BUFFER_WORDS = 16,
    parameter COEF_BITS = SAMPLE_BITS + 6,
    parameter QUAD_BITS = 4 * COEF_BITS,
    parameter BANK_QUADS = 8 * MAX_COLUMNS / LANES,
    parameter ADDR_BITS = $clog2(BANK_QUADS),
    parameter BLOCK_BITS = ADDR_BITS + 1,
    parameter LENGTH_BITS = 16
) (
    input wire clk,

    // free inputs
    input wire flush,
    input wire start,
    input wire part_valid,
    input wire part_end,
    input wire [1:0] part_sub,
    input wire [4:0] part_plane,
    input wire [6:0] part_offset,
    input wire [LENGTH_BITS-1:0] part_length,
    input wire word_valid,
    input wire [127:0] word_data,
    input wire [QUAD_BITS-1:0] yl_rd_quad,
    input wire yl_rd_corr,
    input wire yl_rd_uncorr
);

  reg reset_done = 1'b0;
  always @(posedge clk) reset_done <= 1'b1;
  wire rst_n = reset_done;

  // segment geometry, free at the start and then held
  reg [`ICU_WIDTH_BITS-1:0] cfg_width;
  reg [2:0] cfg_levels;
  always @(posedge clk) begin
    cfg_width  <= cfg_width;
    cfg_levels <= cfg_levels;
  end

  always @(*) begin
    assume (cfg_width[3:0] == 4'd0 && cfg_width >= 12'd16 && cfg_width <= MAX_COLUMNS);
    assume (cfg_levels >= 3'd1 && cfg_levels <= 3'd4);
  end

  // blocks of each sub-stream and the stride, from the block numbering
  wire [17:0] nblocks = {1'b0, cfg_width, 5'd0} >> {cfg_levels, 1'b0};
  wire [15:0] full_groups = nblocks[17:2];
  wire [15:0] stride = full_groups + {15'd0, nblocks[1:0] != 2'd0};
  wire [BLOCK_BITS-1:0] cfg_stride = stride[BLOCK_BITS-1:0];
  reg [1:0] group_digits;
  integer d;
  always @(*) begin
    group_digits = 2'd0;
    for (d = 0; d < 8; d = d + 1) group_digits = group_digits + full_groups[2*d+:2];
  end
  reg [4*BLOCK_BITS-1:0] cfg_blocks;
  integer v;
  always @(*) begin
    for (v = 0; v < 4; v = v + 1) begin
      cfg_blocks[v*BLOCK_BITS+:BLOCK_BITS] = full_groups[BLOCK_BITS-1:0] +
          {{(BLOCK_BITS - 1) {1'b0}}, ({1'b0, v[1:0] - group_digits} < {1'b0, nblocks[1:0]})};
    end
  end

  // written flags of the reconstruction buffer, as the store reports them four clocks after a read
  wire yl_rd_en;
  wire [ADDR_BITS-1:0] yl_rd_addr;
  wire yl_wr_en;
  wire [ADDR_BITS-1:0] yl_wr_addr;
  wire [QUAD_BITS-1:0] yl_wr_quad;
  reg [BANK_QUADS-1:0] written_reg;
  reg [3:0] written_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      written_reg <= {BANK_QUADS{1'b0}};
    end else begin
      if (start) written_reg <= {BANK_QUADS{1'b0}};
      else if (yl_wr_en) written_reg[yl_wr_addr] <= 1'b1;
    end
    if (yl_rd_en) written_pipe_reg[0] <= written_reg[yl_rd_addr];
    written_pipe_reg[3:1] <= written_pipe_reg[2:0];
  end

  wire yl_rd_written = written_pipe_reg[3];

  wire done;
  wire ecc_error;
  wire ecc_corr;
  wire part_ready;
  wire word_ready;

  icu_dec_lane #(
      .LANES(LANES),
      .SAMPLE_BITS(SAMPLE_BITS),
      .MAX_COLUMNS(MAX_COLUMNS),
      .BUFFER_WORDS(BUFFER_WORDS),
      .BLOCK_BITS(BLOCK_BITS),
      .LENGTH_BITS(LENGTH_BITS)
  ) u_lane (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .start(start),
      .cfg_levels(cfg_levels),
      .cfg_stride(cfg_stride),
      .cfg_blocks(cfg_blocks),
      .done(done),
      .ecc_error(ecc_error),
      .ecc_corr(ecc_corr),
      .part_valid(part_valid),
      .part_ready(part_ready),
      .part_end(part_end),
      .part_sub(part_sub),
      .part_plane(part_plane),
      .part_offset(part_offset),
      .part_length(part_length),
      .word_valid(word_valid),
      .word_ready(word_ready),
      .word_data(word_data),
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

endmodule
