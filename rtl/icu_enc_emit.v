module icu_enc_emit #(
    parameter SLOTS = 18,
    parameter QUEUE_DEPTH = 8,
    parameter SUBS = 1,
    parameter LENGTH_BITS = 16,
    parameter BUFFER_WORDS = 1024,
    parameter BUFFER_ADDR_BITS = $clog2(BUFFER_WORDS)
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        clear,
    input  wire                        flush,
    input  wire                        start,
    input  wire                        queue_push,
    input  wire                        queue_marker,
    input  wire [           SLOTS-1:0] visit_slots,
    input  wire [           SLOTS-1:0] visit_bits,
    input  wire [           SLOTS-1:0] visit_pairs,
    input  wire [           SLOTS-1:0] visit_signs,
    output wire                        dec_load,
    output wire                        dec_busy,
    output wire                        part_wait,
    output wire                        part_valid,
    input  wire                        part_ready,
    output wire [     LENGTH_BITS-1:0] part_bits,
    output wire [  BUFFER_ADDR_BITS:0] part_progress,
    input  wire                        buffer_read_enable,
    input  wire [BUFFER_ADDR_BITS-1:0] buffer_read_address,
    output wire [                63:0] buffer_read_data,
    input  wire [  BUFFER_ADDR_BITS:0] buffer_release
);

  localparam ELEMENT_BITS = 4 * SLOTS + 1;
  localparam QUEUE_COUNT_BITS = $clog2(QUEUE_DEPTH + 1);
  localparam PART_QUEUE_DEPTH = 8 * SUBS;

  wire emit;
  wire stall;
  wire queue_pop;
  wire queue_bypass;
  wire buffer_room;
  wire part_queue_ready;

  // decision queue, sized by the credits so the fixed-latency reads always land
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire queue_out_valid;
  wire [ELEMENT_BITS-1:0] queue_out_data;
  wire [QUEUE_COUNT_BITS-1:0] unused_queue_count;

  icu_fifo #(
      .WIDTH(ELEMENT_BITS),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(clear),
      .in_valid(queue_push && !queue_bypass),
      .in_ready(queue_in_ready),
      .in_data({queue_marker, visit_signs, visit_pairs, visit_bits, visit_slots}),
      .out_valid(queue_out_valid),
      .out_ready(queue_pop),
      .out_data(queue_out_data),
      .count(unused_queue_count)
  );

  // decision stage
  reg dec_valid_reg;
  reg [SLOTS-1:0] dec_slots_reg;
  reg [SLOTS-1:0] dec_bit_reg;
  reg [SLOTS-1:0] dec_pair_reg;
  reg [SLOTS-1:0] dec_sign_reg;
  reg dec_marker_reg;

  // A marker in place of a decision ends the part, once the buffer and the length queue have room.
  wire part_room;
  wire part_end = dec_valid_reg && dec_marker_reg && part_room;

  wire [SLOTS-1:0] emit_slot = dec_slots_reg & (~dec_slots_reg + 1'b1);
  wire [SLOTS-1:0] remaining_slots = dec_slots_reg & ~emit_slot;
  assign emit = dec_valid_reg && !dec_marker_reg && !stall && (dec_slots_reg != {SLOTS{1'b0}});
  wire retire = dec_marker_reg ? part_end : (dec_valid_reg && !stall && (remaining_slots == {SLOTS{1'b0}}));
  assign queue_pop = queue_out_valid && (!dec_valid_reg || retire);

  // an element that finds the queue empty goes straight to the decision stage
  assign queue_bypass = queue_push && !queue_out_valid && (!dec_valid_reg || retire);
  assign dec_load = queue_pop || queue_bypass;

  always @(posedge clk) begin
    if (!rst_n || clear) dec_valid_reg <= 1'b0;
    else if (dec_load) dec_valid_reg <= 1'b1;
    else if (retire) dec_valid_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (queue_pop) begin
      {dec_marker_reg, dec_sign_reg, dec_pair_reg, dec_bit_reg, dec_slots_reg} <= queue_out_data;
    end else if (queue_bypass) begin
      {dec_marker_reg, dec_sign_reg, dec_pair_reg, dec_bit_reg, dec_slots_reg} <= {
        queue_marker, visit_signs, visit_pairs, visit_bits, visit_slots
      };
    end else if (emit) begin
      dec_slots_reg <= remaining_slots;
    end
  end

  // bit packing
  wire emit_bit = |(emit_slot & dec_bit_reg);
  wire emit_pair = |(emit_slot & dec_pair_reg);
  wire emit_sign = |(emit_slot & dec_sign_reg);
  wire packer_word_valid;
  wire [63:0] packer_word;
  wire length_valid;
  wire [LENGTH_BITS-1:0] length_bits;
  wire [BUFFER_ADDR_BITS:0] packer_words;
  // read by the bound checker against the release pointer
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BUFFER_ADDR_BITS:0] buffer_write_pointer;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [$clog2(PART_QUEUE_DEPTH+1)-1:0] unused_part_count;

  assign stall = !buffer_room;
  assign part_room = buffer_room && part_queue_ready;

  icu_bit_packer #(
      .LENGTH_BITS(LENGTH_BITS),
      .WORD_COUNT_BITS(BUFFER_ADDR_BITS + 1)
  ) u_packer (
      .clk(clk),
      .rst_n(rst_n),
      .clear(flush || start),
      .in_valid(emit),
      .in_pair(emit_pair),
      .in_bits({emit_bit, emit_sign}),
      .part_end(part_end),
      .word_valid(packer_word_valid),
      .word_data(packer_word),
      .length_valid(length_valid),
      .length_bits(length_bits),
      .part_words(packer_words)
  );

  icu_lane_buffer #(
      .WORDS(BUFFER_WORDS)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .clear(flush || start),
      .write_valid(packer_word_valid),
      .write_data(packer_word),
      .has_room(buffer_room),
      .write_pointer(buffer_write_pointer),
      .read_enable(buffer_read_enable),
      .read_address(buffer_read_address),
      .read_data(buffer_read_data),
      .release_pointer(buffer_release)
  );

  // lengths of eight passes, so the queue does not hold the lane back before its buffer fills
  icu_fifo #(
      .WIDTH(LENGTH_BITS),
      .DEPTH(PART_QUEUE_DEPTH)
  ) u_part_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush || start),
      .in_valid(length_valid),
      .in_ready(part_queue_ready),
      .in_data(length_bits),
      .out_valid(part_valid),
      .out_ready(part_ready),
      .out_data(part_bits),
      .count(unused_part_count)
  );

  assign part_progress = packer_words;


  assign dec_busy = dec_valid_reg;
  assign part_wait = dec_valid_reg && dec_marker_reg && !part_room;

endmodule
