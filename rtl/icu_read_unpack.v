`include "icu_defs.vh"

module icu_read_unpack #(
    parameter SAMPLES_PER_CLOCK = 2,
    parameter SAMPLE_BITS = 16,
    parameter ROW_BEAT_BITS = 13
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input  wire                       start,
    input  wire [                1:0] cfg_mode,
    input  wire [`ICU_WIDTH_BITS-1:0] cfg_width,
    input  wire [                5:0] cfg_rows,
    input  wire [  ROW_BEAT_BITS-1:0] cfg_row_beats,
    output wire                       idle,

    input  wire                          in_valid,
    output wire                          in_ready,
    input  wire [`ICU_AXI_DATA_BITS-1:0] in_data,
    input  wire                          in_err,

    output wire                                     smp_valid,
    input  wire                                     smp_ready,
    output wire [SAMPLES_PER_CLOCK*SAMPLE_BITS-1:0] smp_data,
    output wire                                     smp_last,
    output wire                                     err
);

  localparam SPC = SAMPLES_PER_CLOCK;
  localparam SPC_LOG2 = $clog2(SPC);
  localparam BEAT_BITS = `ICU_AXI_DATA_BITS;
  localparam ACC_BITS = 2 * BEAT_BITS;
  localparam FILL_BITS = $clog2(ACC_BITS + 1);
  localparam PACKED_BITS = 12;
  localparam WORD_BITS = 16;
  localparam [FILL_BITS-1:0] TAKE_PACKED = SPC * PACKED_BITS;
  localparam [FILL_BITS-1:0] TAKE_WORD = SPC * WORD_BITS;
  localparam [FILL_BITS-1:0] LOAD_LIMIT = BEAT_BITS;
  localparam OUT_BITS = SPC * SAMPLE_BITS + 2;
  localparam GROUP_BITS = `ICU_WIDTH_BITS;

  reg busy_reg;
  reg words_reg;
  reg err_seen_reg;
  reg [ACC_BITS-1:0] acc_reg;
  reg [FILL_BITS-1:0] fill_reg;
  reg [GROUP_BITS-1:0] row_groups_reg;
  reg [GROUP_BITS-1:0] groups_left_reg;
  reg [ROW_BEAT_BITS-1:0] row_beats_reg;
  reg [ROW_BEAT_BITS-1:0] beats_left_reg;
  reg [5:0] rows_left_reg;

  wire out_in_ready;
  wire [OUT_BITS-1:0] out_entry;

  // emit one group of samples
  wire [FILL_BITS-1:0] take = words_reg ? TAKE_WORD : TAKE_PACKED;
  wire emit = busy_reg && (fill_reg >= take) && out_in_ready;
  wire row_end = emit && (groups_left_reg == {{(GROUP_BITS - 1) {1'b0}}, 1'b1});
  wire command_end = row_end && (rows_left_reg == 6'd1);

  wire [ACC_BITS-1:0] acc_shifted = words_reg ? (acc_reg >> TAKE_WORD) : (acc_reg >> TAKE_PACKED);
  wire [ACC_BITS-1:0] acc_kept = row_end ? {ACC_BITS{1'b0}} : (emit ? acc_shifted : acc_reg);
  wire [  FILL_BITS-1:0] fill_kept = row_end ? {FILL_BITS{1'b0}} : (emit ? fill_reg - take : fill_reg);

  // load one beat while the row still has beats; the row tail past the last sample is dropped at row end
  wire [ROW_BEAT_BITS-1:0] beats_left_now = row_end ? row_beats_reg : beats_left_reg;
  wire load = busy_reg && in_valid && !command_end && (beats_left_now != {ROW_BEAT_BITS{1'b0}}) &&
      (fill_kept <= LOAD_LIMIT);
  wire [ACC_BITS-1:0] acc_loaded = {{BEAT_BITS{1'b0}}, in_data} << {fill_kept[FILL_BITS-1:2], 2'b00};

  assign in_ready = load;
  assign idle = !busy_reg;

  // control
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      busy_reg     <= 1'b0;
      err_seen_reg <= 1'b0;
      fill_reg     <= {FILL_BITS{1'b0}};
    end else if (start) begin
      busy_reg     <= 1'b1;
      err_seen_reg <= 1'b0;
      fill_reg     <= {FILL_BITS{1'b0}};
    end else begin
      if (command_end) busy_reg <= 1'b0;
      if (load) err_seen_reg <= err_seen_reg || in_err;
      fill_reg <= fill_kept + (load ? LOAD_LIMIT : {FILL_BITS{1'b0}});
    end
  end

  // accumulator and counters
  always @(posedge clk) begin
    if (start) begin
      words_reg       <= (cfg_mode == `ICU_RD_MODE_16);
      acc_reg         <= {ACC_BITS{1'b0}};
      row_groups_reg  <= cfg_width >> SPC_LOG2;
      groups_left_reg <= cfg_width >> SPC_LOG2;
      row_beats_reg   <= cfg_row_beats;
      beats_left_reg  <= cfg_row_beats;
      rows_left_reg   <= cfg_rows;
    end else begin
      acc_reg <= acc_kept | (load ? acc_loaded : {ACC_BITS{1'b0}});
      if (row_end) begin
        groups_left_reg <= row_groups_reg;
        rows_left_reg   <= rows_left_reg - 6'd1;
      end else if (emit) begin
        groups_left_reg <= groups_left_reg - 1'b1;
      end
      beats_left_reg <= beats_left_now - (load ? {{(ROW_BEAT_BITS - 1) {1'b0}}, 1'b1} :
          {ROW_BEAT_BITS{1'b0}});
    end
  end

  // sample fields
  wire [SPC*SAMPLE_BITS-1:0] samples;

  genvar k;
  generate
    for (k = 0; k < SPC; k = k + 1) begin : g_sample
      wire [PACKED_BITS-1:0] packed_sample = acc_reg[k*PACKED_BITS+:PACKED_BITS];
      if (SAMPLE_BITS == WORD_BITS) begin : g_word
        wire [WORD_BITS-1:0] word_sample = acc_reg[k*WORD_BITS+:WORD_BITS];
        assign samples[k*SAMPLE_BITS+:SAMPLE_BITS] = words_reg ? word_sample :
            {{(WORD_BITS - PACKED_BITS) {1'b0}}, packed_sample};
      end else begin : g_packed
        // the build has no 16-bit samples, so only the packed layout is decoded
        assign samples[k*SAMPLE_BITS+:SAMPLE_BITS] = packed_sample;
      end
    end
  endgenerate

  // output stage
  icu_fifo #(
      .WIDTH(OUT_BITS),
      .DEPTH(2)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (emit),
      .in_ready (out_in_ready),
      .in_data  ({command_end, err_seen_reg, samples}),
      .out_valid(smp_valid),
      .out_ready(smp_ready),
      .out_data (out_entry),
      /* verilator lint_off PINCONNECTEMPTY */
      // occupancy is not needed, the stage is gated by in_ready
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign smp_data = out_entry[SPC*SAMPLE_BITS-1:0];
  assign smp_last = out_entry[OUT_BITS-1];
  assign err = smp_valid && smp_ready && smp_last && out_entry[OUT_BITS-2];

endmodule
