`include "icu_defs.vh"

module icu_sample_pack #(
    parameter SAMPLES_PER_CLOCK = 2,
    parameter SAMPLE_BITS = 16
) (
    input wire clk,
    input wire rst_n,
    input wire start,
    input wire flush,

    input wire                       cfg_bits16,
    input wire [`ICU_WIDTH_BITS-1:0] cfg_width,

    input  wire                                     in_valid,
    output wire                                     in_ready,
    input  wire [SAMPLES_PER_CLOCK*SAMPLE_BITS-1:0] in_data,

    output wire                          out_valid,
    input  wire                          out_ready,
    output wire [`ICU_AXI_DATA_BITS-1:0] out_data,
    output wire [`ICU_AXI_STRB_BITS-1:0] out_strb
);

  localparam SPC = SAMPLES_PER_CLOCK;
  localparam SPC_LOG2 = $clog2(SPC);
  localparam BEAT_BITS = `ICU_AXI_DATA_BITS;
  localparam STRB_BITS = `ICU_AXI_STRB_BITS;
  localparam ACC_BITS = 2 * BEAT_BITS;
  localparam FILL_BITS = $clog2(ACC_BITS + 1);
  localparam PACKED_BITS = 12;
  localparam WORD_BITS = 16;
  localparam GROUP_BITS = SPC * WORD_BITS;
  localparam [FILL_BITS-1:0] TAKE_PACKED = SPC * PACKED_BITS;
  localparam [FILL_BITS-1:0] TAKE_WORD = SPC * WORD_BITS;
  localparam [FILL_BITS-1:0] BEAT_FILL = BEAT_BITS;
  localparam [FILL_BITS-1:0] ACC_FILL = ACC_BITS;
  localparam OUT_BITS = BEAT_BITS + STRB_BITS;

  reg                        words_reg;
  reg                        tail_reg;
  reg  [       ACC_BITS-1:0] acc_reg;
  reg  [      FILL_BITS-1:0] fill_reg;
  reg  [`ICU_WIDTH_BITS-1:0] row_groups_reg;
  reg  [`ICU_WIDTH_BITS-1:0] groups_left_reg;

  wire                       out_in_ready;

  // group of samples, packed or as 16-bit words
  wire [     GROUP_BITS-1:0] group_bits;

  genvar k;
  generate
    if (SAMPLE_BITS == WORD_BITS) begin : g_word
      wire [SPC*PACKED_BITS-1:0] packed_bits;
      for (k = 0; k < SPC; k = k + 1) begin : g_sample
        assign packed_bits[k*PACKED_BITS+:PACKED_BITS] = in_data[k*SAMPLE_BITS+:PACKED_BITS];
      end
      // the upper nibbles are dropped in 12-bit mode, where they are zero
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SPC*SAMPLE_BITS-1:0] word_bits = in_data;
      /* verilator lint_on UNUSEDSIGNAL */
      assign group_bits = words_reg ? word_bits : {{(GROUP_BITS - SPC * PACKED_BITS) {1'b0}}, packed_bits};
    end else begin : g_packed
      assign group_bits = {{(GROUP_BITS - SPC * SAMPLE_BITS) {1'b0}}, in_data};
    end
  endgenerate

  // full beats leave first; at a row end the partial tail beat leaves with its strobes
  wire [FILL_BITS-1:0] take = words_reg ? TAKE_WORD : TAKE_PACKED;
  wire full_beat = (fill_reg >= BEAT_FILL);
  wire tail_beat = tail_reg && !full_beat && (fill_reg != {FILL_BITS{1'b0}});
  wire emit = (full_beat || tail_beat) && out_in_ready;
  wire tail_done = tail_reg && !full_beat && (tail_beat ? out_in_ready : 1'b1);

  wire [ACC_BITS-1:0] acc_kept = tail_done ? {ACC_BITS{1'b0}} : (emit ? (acc_reg >> BEAT_BITS) : acc_reg);
  wire [FILL_BITS-1:0] fill_kept = tail_done ? {FILL_BITS{1'b0}} : (emit ? (fill_reg - BEAT_FILL) : fill_reg);

  wire accept = !tail_reg && (fill_kept <= ACC_FILL - take) && (row_groups_reg != {`ICU_WIDTH_BITS{1'b0}});
  wire load = in_valid && accept;
  wire row_end = load && (groups_left_reg == {{(`ICU_WIDTH_BITS - 1) {1'b0}}, 1'b1});
  wire [ACC_BITS-1:0] acc_loaded = {{(ACC_BITS - GROUP_BITS) {1'b0}}, group_bits} << fill_kept;

  assign in_ready = accept;

  // tail strobes: the row tail is a whole number of bytes
  wire [4:0] tail_bytes = fill_reg[7:3];
  wire [STRB_BITS-1:0] strb = full_beat ? {STRB_BITS{1'b1}} : ~({STRB_BITS{1'b1}} << tail_bytes);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      tail_reg       <= 1'b0;
      fill_reg       <= {FILL_BITS{1'b0}};
      row_groups_reg <= {`ICU_WIDTH_BITS{1'b0}};
    end else if (start) begin
      tail_reg       <= 1'b0;
      fill_reg       <= {FILL_BITS{1'b0}};
      row_groups_reg <= cfg_width >> SPC_LOG2;
    end else begin
      if (row_end) tail_reg <= 1'b1;
      else if (tail_done) tail_reg <= 1'b0;
      fill_reg <= fill_kept + (load ? take : {FILL_BITS{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (start) begin
      words_reg       <= cfg_bits16;
      acc_reg         <= {ACC_BITS{1'b0}};
      groups_left_reg <= cfg_width >> SPC_LOG2;
    end else begin
      acc_reg <= acc_kept | (load ? acc_loaded : {ACC_BITS{1'b0}});
      if (row_end) groups_left_reg <= row_groups_reg;
      else if (load) groups_left_reg <= groups_left_reg - 1'b1;
    end
  end

  // output stage
  wire [OUT_BITS-1:0] out_entry;

  icu_fifo #(
      .WIDTH(OUT_BITS),
      .DEPTH(2)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush || start),
      .in_valid (emit),
      .in_ready (out_in_ready),
      .in_data  ({strb, acc_reg[BEAT_BITS-1:0]}),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_entry),
      /* verilator lint_off PINCONNECTEMPTY */
      // occupancy is not needed, the stage is gated by in_ready
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign out_data = out_entry[BEAT_BITS-1:0];
  assign out_strb = out_entry[OUT_BITS-1:BEAT_BITS];

endmodule
