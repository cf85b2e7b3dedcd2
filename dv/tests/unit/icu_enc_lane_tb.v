`include "icu_defs.vh"

module icu_enc_lane_tb #(
    parameter LANES = 4,
    parameter LANE = 0,
    parameter MAX_COLUMNS = 2048,
    parameter SAMPLE_BITS = 16,
    parameter BUFFER_WORDS = 1 << $clog2(
        (4 / LANES) * ((MAX_COLUMNS / 32 * 590 + (MAX_COLUMNS / 32 + 3) / 4 * 6 + 63) / 64) + 2
    ),
    parameter CAPTURE_WORDS = 32768,
    parameter CAPTURE_PARTS = 256
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       start,
    input  wire                       flush,
    input  wire                       stop,
    input  wire [`ICU_WIDTH_BITS-1:0] cfg_width,
    input  wire [                2:0] cfg_levels,
    input  wire [`ICU_PLANE_BITS-1:0] cfg_n_top,
    input  wire [`ICU_PLANE_BITS-1:0] cfg_final,
    input  wire [                7:0] coef_generation,
    input  wire [                7:0] reader_slowness,
    output wire                       busy,
    output wire                       done
);

  localparam MAG_BITS = SAMPLE_BITS + 5;
  localparam COEF_BITS = MAG_BITS + 1;
  localparam QUAD_BITS = 4 * COEF_BITS;
  localparam COEF_ADDR_BITS = $clog2(8 * MAX_COLUMNS / LANES);
  localparam LENGTH_BITS = $clog2(MAX_COLUMNS * 19);
  localparam BUFFER_ADDR_BITS = $clog2(BUFFER_WORDS);
  localparam CR_LATENCY = 3;

  wire cr_en;
  wire [COEF_ADDR_BITS-1:0] cr_addr;
  reg [QUAD_BITS-1:0] cr_quad;
  reg [`ICU_PLANE_BITS-1:0] cr_dmax;
  reg [`ICU_PLANE_BITS-1:0] cr_gmax;
  wire part_valid;
  reg part_ready;
  wire [LENGTH_BITS-1:0] part_bits;
  wire [BUFFER_ADDR_BITS:0] part_progress;
  reg buffer_read_enable;
  reg [BUFFER_ADDR_BITS-1:0] buffer_read_address;
  wire [63:0] buffer_read_data;
  reg [BUFFER_ADDR_BITS:0] buffer_release;
  wire ecc_corrected;
  wire ecc_uncorrectable;

  icu_enc_lane #(
      .LANES(LANES),
      .LANE(LANE),
      .MAX_COLUMNS(MAX_COLUMNS),
      .SAMPLE_BITS(SAMPLE_BITS),
      .BUFFER_WORDS(BUFFER_WORDS)
  ) u_lane (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .flush(flush),
      .stop(stop),
      .cfg_width(cfg_width),
      .cfg_levels(cfg_levels),
      .cfg_n_top(cfg_n_top),
      .cfg_final(cfg_final),
      .busy(busy),
      .done(done),
      .cr_en(cr_en),
      .cr_addr(cr_addr),
      .cr_quad(cr_quad),
      .cr_dmax(cr_dmax),
      .cr_gmax(cr_gmax),
      .cr_corr(1'b0),
      .cr_uncorr(1'b0),
      .ecc_corrected(ecc_corrected),
      .ecc_uncorrectable(ecc_uncorrectable),
      .part_valid(part_valid),
      .part_ready(part_ready),
      .part_bits(part_bits),
      .part_progress(part_progress),
      .buffer_read_enable(buffer_read_enable),
      .buffer_read_address(buffer_read_address),
      .buffer_read_data(buffer_read_data),
      .buffer_release(buffer_release)
  );

  // pseudo-random source for idle read data and reader gaps
  reg [31:0] noise_reg;
  always @(posedge clk) begin
    if (!rst_n) noise_reg <= 32'h1234_5678;
    else noise_reg <= noise_reg ^ (noise_reg << 13) ^ (noise_reg >> 17) ^ (noise_reg << 5);
  end

  // coefficient store: quad, dmax and gmax per address, written by the testbench
  reg [QUAD_BITS-1:0] coef_quad_mem[0:(1<<COEF_ADDR_BITS)-1];
  reg [9:0] coef_planes_mem[0:(1<<COEF_ADDR_BITS)-1];
  reg [7:0] coef_tag_mem[0:(1<<COEF_ADDR_BITS)-1];
  reg [CR_LATENCY-1:0] read_valid_reg;
  reg [COEF_ADDR_BITS*CR_LATENCY-1:0] read_address_reg;
  reg [31:0] bad_reads;
  reg [31:0] coef_reads;

  wire [COEF_ADDR_BITS-1:0] return_address = read_address_reg[COEF_ADDR_BITS*CR_LATENCY-1-:COEF_ADDR_BITS];

  always @(posedge clk) begin
    if (!rst_n) read_valid_reg <= {CR_LATENCY{1'b0}};
    else read_valid_reg <= {read_valid_reg[CR_LATENCY-2:0], cr_en};
    read_address_reg <= {read_address_reg[COEF_ADDR_BITS*(CR_LATENCY-1)-1:0], cr_addr};
    if (!rst_n || start) begin
      bad_reads  <= 32'd0;
      coef_reads <= 32'd0;
    end else if (cr_en) begin
      coef_reads <= coef_reads + 32'd1;
      if (coef_tag_mem[cr_addr] != coef_generation) bad_reads <= bad_reads + 32'd1;
    end
  end

  integer k;
  always @(*) begin
    if (read_valid_reg[CR_LATENCY-1]) begin
      cr_quad = coef_quad_mem[return_address];
      {cr_dmax, cr_gmax} = coef_planes_mem[return_address];
    end else begin
      for (k = 0; k < QUAD_BITS; k = k + 1) cr_quad[k] = noise_reg[k%32] ^ noise_reg[(k+7)%32];
      {cr_dmax, cr_gmax} = noise_reg[9:0];
    end
  end

  // part reader in place of the assembler
  reg [1:0] reader_state_reg;
  reg [LENGTH_BITS-1:0] reader_left_reg;
  reg [BUFFER_ADDR_BITS:0] reader_pointer_reg;
  reg [63:0] capture_mem[0:CAPTURE_WORDS-1];
  reg [LENGTH_BITS-1:0] length_mem[0:CAPTURE_PARTS-1];
  reg [31:0] capture_words;
  reg [31:0] capture_parts;
  wire reader_go = (noise_reg[23:16] >= reader_slowness);

  always @(*) begin
    part_ready = (reader_state_reg == 2'd0) && part_valid && reader_go;
    buffer_read_enable = (reader_state_reg == 2'd1) && (reader_left_reg != 0) && reader_go;
    buffer_read_address = reader_pointer_reg[BUFFER_ADDR_BITS-1:0];
  end

  always @(posedge clk) begin
    if (!rst_n || start || flush) begin
      reader_state_reg <= 2'd0;
      reader_pointer_reg <= {(BUFFER_ADDR_BITS + 1) {1'b0}};
      buffer_release <= {(BUFFER_ADDR_BITS + 1) {1'b0}};
      capture_words <= 32'd0;
      capture_parts <= 32'd0;
      reader_left_reg <= {LENGTH_BITS{1'b0}};
    end else begin
      case (reader_state_reg)
        2'd0: begin
          if (part_ready) begin
            length_mem[capture_parts] <= part_bits;
            capture_parts <= capture_parts + 32'd1;
            reader_left_reg <= (part_bits + 6'd63) >> 6;
            reader_state_reg <= 2'd1;
          end
        end
        2'd1: begin
          if (reader_left_reg == 0) reader_state_reg <= 2'd0;
          else if (buffer_read_enable) reader_state_reg <= 2'd2;
        end
        default: begin
          capture_mem[capture_words] <= buffer_read_data;
          capture_words <= capture_words + 32'd1;
          reader_pointer_reg <= reader_pointer_reg + 1'b1;
          buffer_release <= reader_pointer_reg + 1'b1;
          reader_left_reg <= reader_left_reg - 1'b1;
          reader_state_reg <= 2'd1;
        end
      endcase
    end
  end

  // clocks of the coding passes, decisions, buffer-full stalls, clocks waiting for room to end a part and
  // prescan clocks of one segment
  reg  [31:0] pass_clocks;
  reg  [31:0] decision_count;
  reg  [31:0] stall_clocks;
  reg  [31:0] prescan_clocks;
  reg  [31:0] wait_clocks;
  wire [ 2:0] lane_state = u_lane.state_reg;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      pass_clocks <= 32'd0;
      decision_count <= 32'd0;
      stall_clocks <= 32'd0;
      prescan_clocks <= 32'd0;
      wait_clocks <= 32'd0;
    end else begin
      if (u_lane.u_emit.part_wait) wait_clocks <= wait_clocks + 32'd1;
      if (lane_state >= 3'd4) pass_clocks <= pass_clocks + 32'd1;
      if (lane_state == 3'd2 || lane_state == 3'd3) prescan_clocks <= prescan_clocks + 32'd1;
      if (u_lane.u_emit.emit) decision_count <= decision_count + 32'd1;
      else if (u_lane.u_emit.dec_valid_reg && u_lane.u_emit.stall)
        stall_clocks <= stall_clocks + 32'd1;
    end
  end

endmodule
