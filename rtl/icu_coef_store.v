`include "icu_defs.vh"

module icu_coef_store #(
    parameter LANES = 4,
    parameter SAMPLE_BITS = 16,
    parameter MAX_COLUMNS = 2048,
    parameter COEF_BITS = SAMPLE_BITS + 6,
    parameter QUAD_BITS = 4 * COEF_BITS,
    parameter ADDR_BITS = $clog2(8 * MAX_COLUMNS / LANES)
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    input wire [            1:0] wr_en,
    input wire                   wr_buf,
    input wire [            3:0] wr_bank,
    input wire [2*ADDR_BITS-1:0] wr_addr,
    input wire [2*QUAD_BITS-1:0] wr_quad,
    input wire [           19:0] wr_maxplane,

    input  wire [          LANES-1:0] cr_en,
    input  wire                       cr_buf,
    input  wire [LANES*ADDR_BITS-1:0] cr_addr,
    output wire [LANES*QUAD_BITS-1:0] cr_quad,
    output wire [        LANES*5-1:0] cr_dmax,
    output wire [        LANES*5-1:0] cr_gmax,
    output wire [          LANES-1:0] cr_corr,
    output wire [          LANES-1:0] cr_uncorr
);

  localparam CHECK_BITS = `ICU_SECDED_BITS;
  localparam WORD_BITS = QUAD_BITS + CHECK_BITS;
  localparam PLANE_BITS = `ICU_PLANE_BITS;
  localparam MAXPLANE_BITS = `ICU_MAXPLANE_BITS;
  localparam DEPTH = 1 << ADDR_BITS;
  localparam COUNTED_WORDS = 4;

  // write slots, check bits
  wire [WORD_BITS-1:0] slot_word[0:1];

  genvar slot;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot
      wire [ QUAD_BITS-1:0] quad = wr_quad[slot*QUAD_BITS+:QUAD_BITS];
      wire [CHECK_BITS-1:0] check;

      icu_secded_enc #(
          .DATA_BITS(QUAD_BITS)
      ) u_enc (
          .data (quad),
          .check(check)
      );

      assign slot_word[slot] = {check, quad};
    end
  endgenerate

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      // write slot steering
      wire slot0_hit = wr_en[0] && (wr_bank[1:0] == lane[1:0]);
      wire slot1_hit = wr_en[1] && (wr_bank[3:2] == lane[1:0]);
      wire write_hit = slot0_hit || slot1_hit;
      wire [ADDR_BITS-1:0] write_addr = slot1_hit ? wr_addr[ADDR_BITS+:ADDR_BITS] : wr_addr[0+:ADDR_BITS];
      wire [WORD_BITS-1:0] write_word = slot1_hit ? slot_word[1] : slot_word[0];
      wire [MAXPLANE_BITS-1:0] write_maxplane = slot1_hit ? wr_maxplane[MAXPLANE_BITS+:MAXPLANE_BITS] :
          wr_maxplane[0+:MAXPLANE_BITS];
      wire [ADDR_BITS-1:0] read_addr = cr_addr[lane*ADDR_BITS+:ADDR_BITS];

      wire [WORD_BITS-1:0] coef_rdata[0:1];
      wire [MAXPLANE_BITS-1:0] maxplane_rdata[0:1];

      // The tree writer fills one buffer while the lanes read the other, so
      // the single port of a buffer never sees a write and a read together.
      genvar buffer;
      for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_buffer
        wire write_here = write_hit && (wr_buf == buffer[0]);
        wire read_here = cr_en[lane] && (cr_buf == buffer[0]);
        wire [ADDR_BITS-1:0] addr = write_here ? write_addr : read_addr;

        icu_ram_sp #(
            .DEPTH(DEPTH),
            .WIDTH(WORD_BITS)
        ) u_coef_ram (
            .clk  (clk),
            .en   (write_here || read_here),
            .we   (write_here),
            .addr (addr),
            .wdata(write_word),
            .rdata(coef_rdata[buffer])
        );

        icu_ram_sp #(
            .DEPTH(DEPTH),
            .WIDTH(MAXPLANE_BITS)
        ) u_maxplane_ram (
            .clk  (clk),
            .en   (write_here || read_here),
            .we   (write_here),
            .addr (addr),
            .wdata(write_maxplane),
            .rdata(maxplane_rdata[buffer])
        );
      end

      // stage 1: RAM output
      reg valid_1_reg;
      reg buf_1_reg;
      reg [ADDR_BITS-1:0] addr_1_reg;
      reg valid_2_reg;
      reg [ADDR_BITS-1:0] addr_2_reg;
      reg [WORD_BITS-1:0] word_2_reg;
      reg [MAXPLANE_BITS-1:0] maxplane_2_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_1_reg <= 1'b0;
          valid_2_reg <= 1'b0;
        end else begin
          valid_1_reg <= cr_en[lane];
          valid_2_reg <= valid_1_reg;
        end
      end

      always @(posedge clk) begin
        buf_1_reg <= cr_buf;
        addr_1_reg <= read_addr;
        addr_2_reg <= addr_1_reg;
        word_2_reg <= buf_1_reg ? coef_rdata[1] : coef_rdata[0];
        maxplane_2_reg <= buf_1_reg ? maxplane_rdata[1] : maxplane_rdata[0];
      end

      // stage 2: check and correct
      wire [QUAD_BITS-1:0] fixed_quad;
      wire fix_corrected;
      wire fix_uncorrectable;

      icu_secded_dec #(
          .DATA_BITS(QUAD_BITS)
      ) u_dec (
          .data         (word_2_reg[QUAD_BITS-1:0]),
          .check        (word_2_reg[WORD_BITS-1:QUAD_BITS]),
          .data_out     (fixed_quad),
          .corrected    (fix_corrected),
          .uncorrectable(fix_uncorrectable)
      );

      // The lanes read a word many times in a segment, so a corrected word is reported at its first
      // read only, and only for the first COUNTED_WORDS words of the bank after a clear.
      reg [COUNTED_WORDS-1:0] counted_valid_reg;
      reg [COUNTED_WORDS*ADDR_BITS-1:0] counted_addr_reg;
      wire [COUNTED_WORDS-1:0] counted_hit;
      integer entry;

      genvar counted_index;
      for (counted_index = 0; counted_index < COUNTED_WORDS; counted_index = counted_index + 1) begin : g_counted
        assign counted_hit[counted_index] = counted_valid_reg[counted_index] &&
            (counted_addr_reg[counted_index*ADDR_BITS+:ADDR_BITS] == addr_2_reg);
      end

      wire count_first = valid_2_reg && fix_corrected && (counted_hit == {COUNTED_WORDS{1'b0}}) &&
          !counted_valid_reg[COUNTED_WORDS-1];

      // entries fill from 0 up, so the lowest free one is next
      wire [COUNTED_WORDS-1:0] counted_insert = count_first ?
          (~counted_valid_reg & (counted_valid_reg + 1'b1)) : {COUNTED_WORDS{1'b0}};

      always @(posedge clk) begin
        if (!rst_n || clear) counted_valid_reg <= {COUNTED_WORDS{1'b0}};
        else counted_valid_reg <= counted_valid_reg | counted_insert;
      end

      always @(posedge clk) begin
        for (entry = 0; entry < COUNTED_WORDS; entry = entry + 1) begin
          if (counted_insert[entry]) counted_addr_reg[entry*ADDR_BITS+:ADDR_BITS] <= addr_2_reg;
        end
      end

      reg [QUAD_BITS-1:0] quad_3_reg;
      reg [MAXPLANE_BITS-1:0] maxplane_3_reg;
      reg corr_3_reg;
      reg uncorr_3_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          corr_3_reg   <= 1'b0;
          uncorr_3_reg <= 1'b0;
        end else begin
          corr_3_reg   <= count_first && !clear;
          uncorr_3_reg <= valid_2_reg && fix_uncorrectable;
        end
      end

      always @(posedge clk) begin
        quad_3_reg <= fixed_quad;
        maxplane_3_reg <= maxplane_2_reg;
      end

      assign cr_quad[lane*QUAD_BITS+:QUAD_BITS] = quad_3_reg;
      assign cr_dmax[lane*PLANE_BITS+:PLANE_BITS] = maxplane_3_reg[MAXPLANE_BITS-1:PLANE_BITS];
      assign cr_gmax[lane*PLANE_BITS+:PLANE_BITS] = maxplane_3_reg[PLANE_BITS-1:0];
      assign cr_corr[lane] = corr_3_reg;
      assign cr_uncorr[lane] = uncorr_3_reg;
    end
  endgenerate

endmodule
