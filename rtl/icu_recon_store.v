`include "icu_defs.vh"

module icu_recon_store #(
    parameter LANES = 4,
    parameter SAMPLE_BITS = 16,
    parameter MAX_COLUMNS = 2048,
    parameter COEF_BITS = SAMPLE_BITS + 6,
    parameter QUAD_BITS = 4 * COEF_BITS,
    parameter BANK_QUADS = 8 * MAX_COLUMNS / LANES,
    parameter ADDR_BITS = $clog2(BANK_QUADS)
) (
    input wire clk,
    input wire rst_n,

    input wire wr_buf,
    input wire clear,

    input  wire [          LANES-1:0] ln_rd_en,
    input  wire [LANES*ADDR_BITS-1:0] ln_rd_addr,
    output wire [LANES*QUAD_BITS-1:0] ln_rd_quad,
    output wire [          LANES-1:0] ln_rd_written,
    output wire [          LANES-1:0] ln_rd_corr,
    output wire [          LANES-1:0] ln_rd_uncorr,

    input wire [          LANES-1:0] ln_wr_en,
    input wire [LANES*ADDR_BITS-1:0] ln_wr_addr,
    input wire [LANES*QUAD_BITS-1:0] ln_wr_quad,

    input  wire                 yr_buf,
    input  wire                 yr_en,
    input  wire [          1:0] yr_bank,
    input  wire [ADDR_BITS-1:0] yr_addr,
    output wire [QUAD_BITS-1:0] yr_quad,
    output wire                 yr_corr,
    output wire                 yr_uncorr
);

  localparam CHECK_BITS = `ICU_SECDED_BITS;
  localparam WORD_BITS = QUAD_BITS + CHECK_BITS;
  localparam MAG_BITS = COEF_BITS - 1;
  localparam BANK_SELECT_BITS = (LANES > 1) ? $clog2(LANES) : 1;
  localparam FLAG_BITS = 64;
  localparam FLAG_WORDS = BANK_QUADS / FLAG_BITS;
  localparam FLAG_INDEX_BITS = $clog2(FLAG_BITS);
  localparam FLAG_ADDR_BITS = $clog2(FLAG_WORDS);

  // inverse transform request, spread to the banks
  wire [BANK_SELECT_BITS-1:0] yr_bank_index;
  generate
    if (LANES > 1) begin : g_bank_index
      assign yr_bank_index = yr_bank[BANK_SELECT_BITS-1:0];
    end else begin : g_one_bank
      // the one-lane build has a single bank
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_bank = ^yr_bank;
      /* verilator lint_on UNUSEDSIGNAL */
      assign yr_bank_index = 1'b0;
    end
  endgenerate

  // inverse transform read: request, RAM word, word register, result
  reg yr_valid_0_reg;
  reg yr_buf_0_reg;
  reg [BANK_SELECT_BITS-1:0] yr_bank_0_reg;
  reg yr_valid_1_reg;
  reg yr_buf_1_reg;
  reg [BANK_SELECT_BITS-1:0] yr_bank_1_reg;
  reg yr_valid_2_reg;
  reg [BANK_SELECT_BITS-1:0] yr_bank_2_reg;
  reg [LANES*WORD_BITS-1:0] yr_word_2_reg;
  reg yr_buf_2_reg;

  // per-bank read results, the data after the RAM output register and the
  // written flags one cycle later
  wire [LANES*WORD_BITS-1:0] bank_rdata_buf0;
  wire [LANES*WORD_BITS-1:0] bank_rdata_buf1;
  wire [LANES-1:0] bank_written_buf0;
  wire [LANES-1:0] bank_written_buf1;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_bank
      wire [ADDR_BITS-1:0] lane_rd_addr = ln_rd_addr[lane*ADDR_BITS+:ADDR_BITS];
      wire [ADDR_BITS-1:0] lane_wr_addr = ln_wr_addr[lane*ADDR_BITS+:ADDR_BITS];
      wire [QUAD_BITS-1:0] lane_wr_quad = ln_wr_quad[lane*QUAD_BITS+:QUAD_BITS];
      wire yr_hit = yr_en && (yr_bank_index == lane[BANK_SELECT_BITS-1:0]);
      wire [CHECK_BITS-1:0] wr_check;

      icu_secded_enc #(
          .DATA_BITS(QUAD_BITS)
      ) u_enc (
          .data (lane_wr_quad),
          .check(wr_check)
      );

      // Written flags are kept in flag words of FLAG_BITS quads. Each buffer
      // has a lookup copy and an update copy, so that a lane read and the
      // read-modify-write of a lane write can both read in one cycle. A clear
      // only sets the buffer's cleared bits, which read a word as zero until
      // its next merge.
      wire [FLAG_BITS-1:0] update_rdata[0:1];
      wire [1:0] merge_cleared;

      // clear, one cycle late like the requests
      reg clear_reg;
      reg clear_buf_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          clear_reg <= 1'b0;
        end else begin
          clear_reg <= clear;
        end
      end

      always @(posedge clk) begin
        clear_buf_reg <= wr_buf;
      end

      // write taken, update copy read, merge
      reg take_valid_reg;
      reg take_buf_reg;
      reg [ADDR_BITS-1:0] take_addr_reg;
      reg update_valid_reg;
      reg update_buf_reg;
      reg [ADDR_BITS-1:0] update_addr_reg;
      reg flag_valid_reg;
      reg flag_buf_reg;
      reg [ADDR_BITS-1:0] flag_addr_reg;
      reg [FLAG_BITS-1:0] update_word_reg;

      // a write whose merge would land after the clear of its buffer is dropped, as the clear wins
      always @(posedge clk) begin
        if (!rst_n) begin
          take_valid_reg   <= 1'b0;
          update_valid_reg <= 1'b0;
          flag_valid_reg   <= 1'b0;
        end else begin
          take_valid_reg   <= ln_wr_en[lane];
          update_valid_reg <= take_valid_reg;
          flag_valid_reg   <= update_valid_reg && !clear_reg;
        end
      end

      // loaded in every cycle, so that the late write enable drives few loads
      always @(posedge clk) begin
        take_buf_reg  <= wr_buf;
        take_addr_reg <= lane_wr_addr;
        if (take_valid_reg) begin
          update_buf_reg  <= take_buf_reg;
          update_addr_reg <= take_addr_reg;
        end
        if (update_valid_reg) begin
          flag_buf_reg <= update_buf_reg;
          flag_addr_reg <= update_addr_reg;
          update_word_reg <= update_buf_reg ? update_rdata[1] : update_rdata[0];
        end
      end

      wire [FLAG_ADDR_BITS-1:0] flag_waddr = flag_addr_reg[ADDR_BITS-1:FLAG_INDEX_BITS];
      wire [FLAG_INDEX_BITS-1:0] flag_index = flag_addr_reg[FLAG_INDEX_BITS-1:0];

      // The update copy was read two cycles before the merge, so the words
      // merged in the last two cycles are forwarded. They also stand in for a
      // lookup that collided with a merge or read just before one.
      reg last_valid_reg;
      reg last_buf_reg;
      reg [FLAG_ADDR_BITS-1:0] last_waddr_reg;
      reg [FLAG_BITS-1:0] last_word_reg;
      reg prev_valid_reg;
      reg prev_buf_reg;
      reg [FLAG_ADDR_BITS-1:0] prev_waddr_reg;
      reg [FLAG_BITS-1:0] prev_word_reg;

      wire last_hit = last_valid_reg && (last_buf_reg == flag_buf_reg) &&
          (last_waddr_reg == flag_waddr);
      wire prev_hit = prev_valid_reg && (prev_buf_reg == flag_buf_reg) &&
          (prev_waddr_reg == flag_waddr);
      reg [FLAG_BITS-1:0] flag_base;
      wire [FLAG_BITS-1:0] flag_wdata;

      always @(*) begin
        if (merge_cleared[flag_buf_reg]) begin
          flag_base = {FLAG_BITS{1'b0}};
        end else if (last_hit) begin
          flag_base = last_word_reg;
        end else if (prev_hit) begin
          flag_base = prev_word_reg;
        end else begin
          flag_base = update_word_reg;
        end
      end

      assign flag_wdata = flag_base | ({{(FLAG_BITS - 1) {1'b0}}, 1'b1} << flag_index);

      always @(posedge clk) begin
        if (!rst_n) begin
          last_valid_reg <= 1'b0;
          prev_valid_reg <= 1'b0;
        end else begin
          last_valid_reg <= flag_valid_reg;
          prev_valid_reg <= last_valid_reg;
        end
      end

      always @(posedge clk) begin
        if (flag_valid_reg) begin
          last_buf_reg   <= flag_buf_reg;
          last_waddr_reg <= flag_waddr;
          last_word_reg  <= flag_wdata;
        end
        if (last_valid_reg) begin
          prev_buf_reg   <= last_buf_reg;
          prev_waddr_reg <= last_waddr_reg;
          prev_word_reg  <= last_word_reg;
        end
      end

      // two buffers of this bank
      genvar buffer;
      for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_buf
        wire is_write_buf = (wr_buf == buffer[0]);
        wire is_read_buf = (yr_buf == buffer[0]);

        // Each buffer registers its own copy of every request before the
        // macros, because a port wired through the select and the RAM decode
        // to the far macros misses setup. The write copies load only while
        // their buffer takes lane writes, so synthesis keeps both copies.
        reg rd_en_reg;
        reg [ADDR_BITS-1:0] rd_addr_reg;
        reg wr_en_reg;
        reg [ADDR_BITS-1:0] wr_addr_reg;
        reg [WORD_BITS-1:0] wr_word_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            rd_en_reg <= 1'b0;
            wr_en_reg <= 1'b0;
          end else begin
            rd_en_reg <= is_write_buf ? ln_rd_en[lane] : (yr_hit && is_read_buf);
            wr_en_reg <= ln_wr_en[lane] && is_write_buf;
          end
        end

        always @(posedge clk) begin
          rd_addr_reg <= is_write_buf ? lane_rd_addr : yr_addr;
          if (is_write_buf) begin
            wr_addr_reg <= lane_wr_addr;
            wr_word_reg <= {wr_check, lane_wr_quad};
          end
        end

        wire [WORD_BITS-1:0] ram_rdata;

        icu_ram_1r1w #(
            .DEPTH(BANK_QUADS),
            .WIDTH(WORD_BITS)
        ) u_ram (
            .clk  (clk),
            .re   (rd_en_reg),
            .raddr(rd_addr_reg),
            .rdata(ram_rdata),
            .we   (wr_en_reg),
            .waddr(wr_addr_reg),
            .wdata(wr_word_reg)
        );

        // cleared bits, one per flag word
        wire flag_here = flag_valid_reg && (flag_buf_reg == buffer[0]);
        wire [FLAG_ADDR_BITS-1:0] look_raddr = rd_addr_reg[ADDR_BITS-1:FLAG_INDEX_BITS];
        reg [FLAG_WORDS-1:0] cleared_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            cleared_reg <= {FLAG_WORDS{1'b1}};
          end else if (clear_reg && (clear_buf_reg == buffer[0])) begin
            cleared_reg <= {FLAG_WORDS{1'b1}};
          end else if (flag_here) begin
            cleared_reg[flag_waddr] <= 1'b0;
          end
        end

        assign merge_cleared[buffer] = cleared_reg[flag_waddr];

        // flag word copies
        wire [FLAG_BITS-1:0] look_rdata;

        icu_ram_1r1w #(
            .DEPTH(FLAG_WORDS),
            .WIDTH(FLAG_BITS)
        ) u_look_ram (
            .clk  (clk),
            .re   (rd_en_reg),
            .raddr(look_raddr),
            .rdata(look_rdata),
            .we   (flag_here),
            .waddr(flag_waddr),
            .wdata(flag_wdata)
        );

        icu_ram_1r1w #(
            .DEPTH(FLAG_WORDS),
            .WIDTH(FLAG_BITS)
        ) u_update_ram (
            .clk  (clk),
            .re   (wr_en_reg),
            .raddr(wr_addr_reg[ADDR_BITS-1:FLAG_INDEX_BITS]),
            .rdata(update_rdata[buffer]),
            .we   (flag_here),
            .waddr(flag_waddr),
            .wdata(flag_wdata)
        );

        // flag lookup, one cycle behind the data
        reg look_valid_1_reg;
        reg look_hit_1_reg;
        reg look_cleared_1_reg;
        reg [FLAG_ADDR_BITS-1:0] look_waddr_1_reg;
        reg [FLAG_INDEX_BITS-1:0] look_index_1_reg;
        reg look_hit_2_reg;
        reg look_late_2_reg;
        reg look_cleared_2_reg;
        reg [FLAG_INDEX_BITS-1:0] look_index_2_reg;
        reg [FLAG_BITS-1:0] look_word_2_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            look_valid_1_reg <= 1'b0;
          end else begin
            look_valid_1_reg <= rd_en_reg;
          end
        end

        // A lookup of the word merged in the same cycle takes that merge's
        // word, which is prev_word_reg two cycles later. One whose word is
        // merged in the next cycle takes last_word_reg, so a read sees the
        // write taken in the cycle before it.
        always @(posedge clk) begin
          if (rd_en_reg) begin
            look_hit_1_reg <= flag_here && (flag_waddr == look_raddr);
            look_cleared_1_reg <= cleared_reg[look_raddr];
            look_waddr_1_reg <= look_raddr;
            look_index_1_reg <= rd_addr_reg[FLAG_INDEX_BITS-1:0];
          end
          if (look_valid_1_reg) begin
            look_hit_2_reg <= look_hit_1_reg;
            look_late_2_reg <= flag_here && (flag_waddr == look_waddr_1_reg);
            look_cleared_2_reg <= look_cleared_1_reg;
            look_index_2_reg <= look_index_1_reg;
            look_word_2_reg <= look_rdata;
          end
        end

        wire look_written = look_late_2_reg ? last_word_reg[look_index_2_reg] :
            look_hit_2_reg ? prev_word_reg[look_index_2_reg] :
            (!look_cleared_2_reg && look_word_2_reg[look_index_2_reg]);

        if (buffer == 0) begin : g_out0
          assign bank_rdata_buf0[lane*WORD_BITS+:WORD_BITS] = ram_rdata;
          assign bank_written_buf0[lane] = look_written;
        end else begin : g_out1
          assign bank_rdata_buf1[lane*WORD_BITS+:WORD_BITS] = ram_rdata;
          assign bank_written_buf1[lane] = look_written;
        end
      end

      // Lane read: request, register the RAM word, check, register the result.
      // A quad not written since the last clear of its buffer reads as zero
      // without a check, so nothing is left from an earlier segment.
      reg ln_valid_0_reg;
      reg ln_buf_0_reg;
      reg ln_valid_1_reg;
      reg ln_buf_1_reg;
      reg ln_valid_2_reg;
      reg [WORD_BITS-1:0] ln_word_2_reg;
      reg ln_buf_2_reg;
      reg [QUAD_BITS-1:0] ln_quad_3_reg;
      reg ln_corr_3_reg;
      reg ln_written_3_reg;
      reg ln_uncorr_3_reg;
      wire [QUAD_BITS-1:0] ln_fixed;
      wire ln_fixed_corr;
      wire ln_fixed_uncorr;
      wire ln_written_2 = ln_buf_2_reg ? bank_written_buf1[lane] : bank_written_buf0[lane];

      always @(posedge clk) begin
        if (!rst_n) begin
          ln_valid_0_reg <= 1'b0;
          ln_valid_1_reg <= 1'b0;
          ln_valid_2_reg <= 1'b0;
        end else begin
          ln_valid_0_reg <= ln_rd_en[lane];
          ln_valid_1_reg <= ln_valid_0_reg;
          ln_valid_2_reg <= ln_valid_1_reg;
        end
      end

      always @(posedge clk) begin
        ln_buf_0_reg <= wr_buf;
        if (ln_valid_0_reg) begin
          ln_buf_1_reg <= ln_buf_0_reg;
        end
        if (ln_valid_1_reg) begin
          ln_word_2_reg <= ln_buf_1_reg ? bank_rdata_buf1[lane*WORD_BITS+:WORD_BITS] :
              bank_rdata_buf0[lane*WORD_BITS+:WORD_BITS];
          ln_buf_2_reg <= ln_buf_1_reg;
        end
        if (ln_valid_2_reg) begin
          ln_quad_3_reg <= ln_written_2 ? ln_fixed : {QUAD_BITS{1'b0}};
          ln_written_3_reg <= ln_written_2;
          ln_corr_3_reg <= ln_written_2 && ln_fixed_corr;
          ln_uncorr_3_reg <= ln_written_2 && ln_fixed_uncorr;
        end
      end

      icu_secded_dec #(
          .DATA_BITS(QUAD_BITS)
      ) u_ln_dec (
          .data         (ln_word_2_reg[QUAD_BITS-1:0]),
          .check        (ln_word_2_reg[WORD_BITS-1:QUAD_BITS]),
          .data_out     (ln_fixed),
          .corrected    (ln_fixed_corr),
          .uncorrectable(ln_fixed_uncorr)
      );

      reg ln_valid_3_reg;
      always @(posedge clk) begin
        if (!rst_n) begin
          ln_valid_3_reg <= 1'b0;
        end else begin
          ln_valid_3_reg <= ln_valid_2_reg;
        end
      end

      assign ln_rd_quad[lane*QUAD_BITS+:QUAD_BITS] = ln_quad_3_reg;
      assign ln_rd_written[lane] = ln_written_3_reg;
      assign ln_rd_corr[lane] = ln_valid_3_reg && ln_corr_3_reg;
      assign ln_rd_uncorr[lane] = ln_valid_3_reg && ln_uncorr_3_reg;
    end
  endgenerate

  // inverse transform read pipeline
  always @(posedge clk) begin
    if (!rst_n) begin
      yr_valid_0_reg <= 1'b0;
      yr_valid_1_reg <= 1'b0;
      yr_valid_2_reg <= 1'b0;
    end else begin
      yr_valid_0_reg <= yr_en;
      yr_valid_1_reg <= yr_valid_0_reg;
      yr_valid_2_reg <= yr_valid_1_reg;
    end
  end

  // A read ends in the buffer it was issued to, because an abort moves yr_buf while reads are in
  // flight.
  always @(posedge clk) begin
    yr_buf_0_reg  <= yr_buf;
    yr_bank_0_reg <= yr_bank_index;
    if (yr_valid_0_reg) begin
      yr_buf_1_reg  <= yr_buf_0_reg;
      yr_bank_1_reg <= yr_bank_0_reg;
    end
    if (yr_valid_1_reg) begin
      yr_bank_2_reg <= yr_bank_1_reg;
      yr_word_2_reg <= yr_buf_1_reg ? bank_rdata_buf1 : bank_rdata_buf0;
      yr_buf_2_reg  <= yr_buf_1_reg;
    end
  end

  wire [WORD_BITS-1:0] yr_word = yr_word_2_reg[yr_bank_2_reg*WORD_BITS+:WORD_BITS];
  wire [LANES-1:0] yr_written_2 = yr_buf_2_reg ? bank_written_buf1 : bank_written_buf0;
  wire yr_written = yr_written_2[yr_bank_2_reg];
  wire [QUAD_BITS-1:0] yr_fixed;
  wire yr_fixed_corr;
  wire yr_fixed_uncorr;

  icu_secded_dec #(
      .DATA_BITS(QUAD_BITS)
  ) u_yr_dec (
      .data         (yr_word[QUAD_BITS-1:0]),
      .check        (yr_word[WORD_BITS-1:QUAD_BITS]),
      .data_out     (yr_fixed),
      .corrected    (yr_fixed_corr),
      .uncorrectable(yr_fixed_uncorr)
  );

  // sign-magnitude to two's complement
  reg [QUAD_BITS-1:0] yr_signed;
  integer node;
  always @(*) begin
    for (node = 0; node < 4; node = node + 1) begin
      if (yr_fixed[node*COEF_BITS+MAG_BITS]) begin
        yr_signed[node*COEF_BITS+:COEF_BITS] = {1'b0, {MAG_BITS{1'b0}}} -
            {1'b0, yr_fixed[node*COEF_BITS+:MAG_BITS]};
      end else begin
        yr_signed[node*COEF_BITS+:COEF_BITS] = {1'b0, yr_fixed[node*COEF_BITS+:MAG_BITS]};
      end
    end
  end

  reg yr_valid_3_reg;
  reg [QUAD_BITS-1:0] yr_quad_3_reg;
  reg yr_corr_3_reg;
  reg yr_uncorr_3_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      yr_valid_3_reg <= 1'b0;
    end else begin
      yr_valid_3_reg <= yr_valid_2_reg;
    end
  end

  always @(posedge clk) begin
    if (yr_valid_2_reg) begin
      yr_quad_3_reg   <= yr_written ? yr_signed : {QUAD_BITS{1'b0}};
      yr_corr_3_reg   <= yr_written && yr_fixed_corr;
      yr_uncorr_3_reg <= yr_written && yr_fixed_uncorr;
    end
  end

  assign yr_quad   = yr_quad_3_reg;
  assign yr_corr   = yr_valid_3_reg && yr_corr_3_reg;
  assign yr_uncorr = yr_valid_3_reg && yr_uncorr_3_reg;

endmodule
