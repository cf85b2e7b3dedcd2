`include "icu_defs.vh"

module icu_enc_stage_tb #(
    parameter LANES = 4,
    parameter MAX_COLUMNS = 2048,
    parameter SAMPLE_BITS = 16,
    parameter BUFFER_WORDS = 1 << $clog2(
        (4 / LANES) * ((MAX_COLUMNS / 32 * 590 + (MAX_COLUMNS / 32 + 3) / 4 * 6 + 63) / 64) + 2
    )
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       start,
    input  wire                       flush,
    input  wire [`ICU_WIDTH_BITS-1:0] cfg_width,
    input  wire [                2:0] cfg_levels,
    input  wire                       cfg_filter,
    input  wire                       cfg_bits16,
    input  wire [               15:0] cfg_band,
    input  wire [               15:0] cfg_tag,
    input  wire [`ICU_PLANE_BITS-1:0] cfg_n_top,
    input  wire [`ICU_PLANE_BITS-1:0] cfg_final,
    input  wire [               31:0] cfg_budget,
    input  wire [                7:0] coef_generation,
    output wire                       busy,
    output wire                       done,
    output wire [               31:0] result_bytes,
    output wire [               31:0] result_crc,
    output wire [`ICU_PLANE_BITS-1:0] result_last_plane,
    output wire                       result_cut,
    output wire [                2:0] result_cut_sub,
    output wire [`ICU_PLANE_BITS-1:0] result_n_top,
    output wire [          LANES-1:0] lanes_busy,
    output wire [          LANES-1:0] lanes_room,
    output reg  [               31:0] bad_reads,
    output wire                       strm_begin,
    output wire                       strm_valid,
    input  wire                       strm_ready,
    output wire [              127:0] strm_data,
    output wire                       strm_last
);

  localparam MAG_BITS = SAMPLE_BITS + 5;
  localparam COEF_BITS = MAG_BITS + 1;
  localparam QUAD_BITS = 4 * COEF_BITS;
  localparam COEF_ADDR_BITS = $clog2(8 * MAX_COLUMNS / LANES);
  localparam BUFFER_ADDR_BITS = $clog2(BUFFER_WORDS);
  localparam LENGTH_BITS = $clog2(MAX_COLUMNS * 19);
  localparam POINTER_BITS = BUFFER_ADDR_BITS + 1;
  localparam CR_LATENCY = 3;

  wire lane_stop;
  wire [LANES-1:0] part_valid;
  wire [LANES-1:0] part_ready;
  wire [LANES*LENGTH_BITS-1:0] part_bits;
  wire [LANES*POINTER_BITS-1:0] part_progress;
  wire [LANES-1:0] read_enable;
  wire [LANES*BUFFER_ADDR_BITS-1:0] read_address;
  wire [LANES*64-1:0] read_data;
  wire [LANES*POINTER_BITS-1:0] release_pointer;
  wire [LANES-1:0] lanes_done;
  wire [LANES-1:0] ecc_corrected;
  wire [LANES-1:0] ecc_uncorrectable;
  wire [LANES*32-1:0] lane_bad_reads;

  // idle read data is noise, so nothing relies on held store outputs
  reg [31:0] noise_reg;
  always @(posedge clk) begin
    if (!rst_n) noise_reg <= 32'h1234_5678;
    else noise_reg <= noise_reg ^ (noise_reg << 13) ^ (noise_reg >> 17) ^ (noise_reg << 5);
  end

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      wire cr_en;
      wire [COEF_ADDR_BITS-1:0] cr_addr;
      reg [QUAD_BITS-1:0] cr_quad;
      reg [`ICU_PLANE_BITS-1:0] cr_dmax;
      reg [`ICU_PLANE_BITS-1:0] cr_gmax;

      // coefficient store of this lane's bank, written by the testbench
      reg [QUAD_BITS-1:0] coef_quad_mem[0:(1<<COEF_ADDR_BITS)-1];
      reg [9:0] coef_planes_mem[0:(1<<COEF_ADDR_BITS)-1];
      reg [7:0] coef_tag_mem[0:(1<<COEF_ADDR_BITS)-1];
      reg [CR_LATENCY-1:0] read_valid_reg;
      reg [COEF_ADDR_BITS*CR_LATENCY-1:0] read_address_reg;
      reg [31:0] bad_reads_reg;
      wire [COEF_ADDR_BITS-1:0] return_address = read_address_reg[COEF_ADDR_BITS*CR_LATENCY-1-:COEF_ADDR_BITS];

      always @(posedge clk) begin
        if (!rst_n) read_valid_reg <= {CR_LATENCY{1'b0}};
        else read_valid_reg <= {read_valid_reg[CR_LATENCY-2:0], cr_en};
        read_address_reg <= {read_address_reg[COEF_ADDR_BITS*(CR_LATENCY-1)-1:0], cr_addr};
        if (!rst_n || start) bad_reads_reg <= 32'd0;
        else if (cr_en && (coef_tag_mem[cr_addr] != coef_generation)) bad_reads_reg <= bad_reads_reg + 32'd1;
      end

      integer k;
      always @(*) begin
        if (read_valid_reg[CR_LATENCY-1]) begin
          cr_quad = coef_quad_mem[return_address];
          {cr_dmax, cr_gmax} = coef_planes_mem[return_address];
        end else begin
          for (k = 0; k < QUAD_BITS; k = k + 1) cr_quad[k] = noise_reg[(k+g)%32] ^ noise_reg[(k+7)%32];
          {cr_dmax, cr_gmax} = noise_reg[9:0];
        end
      end

      assign lane_bad_reads[g*32+:32] = bad_reads_reg;
      assign lanes_room[g] = u_lane.u_emit.buffer_room;

      icu_enc_lane #(
          .LANES(LANES),
          .LANE(g),
          .MAX_COLUMNS(MAX_COLUMNS),
          .SAMPLE_BITS(SAMPLE_BITS),
          .BUFFER_WORDS(BUFFER_WORDS)
      ) u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .start(start),
          .flush(flush),
          .stop(lane_stop),
          .cfg_width(cfg_width),
          .cfg_levels(cfg_levels),
          .cfg_n_top(cfg_n_top),
          .cfg_final(cfg_final),
          .busy(lanes_busy[g]),
          .done(lanes_done[g]),
          .cr_en(cr_en),
          .cr_addr(cr_addr),
          .cr_quad(cr_quad),
          .cr_dmax(cr_dmax),
          .cr_gmax(cr_gmax),
          .cr_corr(1'b0),
          .cr_uncorr(1'b0),
          .ecc_corrected(ecc_corrected[g]),
          .ecc_uncorrectable(ecc_uncorrectable[g]),
          .part_valid(part_valid[g]),
          .part_ready(part_ready[g]),
          .part_bits(part_bits[g*LENGTH_BITS+:LENGTH_BITS]),
          .part_progress(part_progress[g*POINTER_BITS+:POINTER_BITS]),
          .buffer_read_enable(read_enable[g]),
          .buffer_read_address(read_address[g*BUFFER_ADDR_BITS+:BUFFER_ADDR_BITS]),
          .buffer_read_data(read_data[g*64+:64]),
          .buffer_release(release_pointer[g*POINTER_BITS+:POINTER_BITS])
      );
    end
  endgenerate

  integer lane;
  always @(*) begin
    bad_reads = 32'd0;
    for (lane = 0; lane < LANES; lane = lane + 1) bad_reads = bad_reads + lane_bad_reads[lane*32+:32];
  end

  icu_assembler #(
      .LANES(LANES),
      .MAX_COLUMNS(MAX_COLUMNS),
      .BUFFER_WORDS(BUFFER_WORDS)
  ) u_assembler (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .flush(flush),
      .cfg_width(cfg_width),
      .cfg_levels(cfg_levels),
      .cfg_filter(cfg_filter),
      .cfg_bits16(cfg_bits16),
      .cfg_band(cfg_band),
      .cfg_tag(cfg_tag),
      .cfg_n_top(cfg_n_top),
      .cfg_final(cfg_final),
      .cfg_budget(cfg_budget),
      .busy(busy),
      .done(done),
      .result_bytes(result_bytes),
      .result_crc(result_crc),
      .result_last_plane(result_last_plane),
      .result_cut(result_cut),
      .result_cut_sub(result_cut_sub),
      .result_n_top(result_n_top),
      .lane_stop(lane_stop),
      .lane_part_valid(part_valid),
      .lane_part_ready(part_ready),
      .lane_part_bits(part_bits),
      .lane_part_progress(part_progress),
      .lane_read_enable(read_enable),
      .lane_read_address(read_address),
      .lane_read_data(read_data),
      .lane_release(release_pointer),
      .strm_begin(strm_begin),
      .strm_valid(strm_valid),
      .strm_ready(strm_ready),
      .strm_data(strm_data),
      .strm_last(strm_last)
  );

endmodule
