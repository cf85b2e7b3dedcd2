module icu_lane_buffer #(
    parameter WORDS = 1024
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     clear,
    input  wire                     write_valid,
    input  wire [             63:0] write_data,
    output wire                     has_room,
    output wire [  $clog2(WORDS):0] write_pointer,
    input  wire                     read_enable,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [$clog2(WORDS)-1:0] read_address,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [             63:0] read_data,
    input  wire [  $clog2(WORDS):0] release_pointer
);

  localparam ADDRESS_BITS = $clog2(WORDS);

  reg  [ADDRESS_BITS:0] write_pointer_reg;
  reg  [ADDRESS_BITS:0] release_pointer_reg;
  reg  [ADDRESS_BITS:0] read_pointer_reg;

  // The reader's pointer arrives late in the cycle, so the room is taken from the copy of the clock before.
  // The pointer only advances between clears, so the copy can only under-report the room.
  wire [ADDRESS_BITS:0] used = write_pointer_reg - release_pointer_reg;

  // two words of margin cover the word written in the cycle the room is sampled
  assign has_room = (used <= WORDS[ADDRESS_BITS:0] - {{(ADDRESS_BITS - 1) {1'b0}}, 2'd2});
  assign write_pointer = write_pointer_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) write_pointer_reg <= {(ADDRESS_BITS + 1) {1'b0}};
    else if (write_valid) write_pointer_reg <= write_pointer_reg + 1'b1;
  end

  // the reader clears its pointer on the same start and flush
  always @(posedge clk) begin
    if (!rst_n || clear) release_pointer_reg <= {(ADDRESS_BITS + 1) {1'b0}};
    else release_pointer_reg <= release_pointer;
  end

  // The reader takes the words in order from the clear, so the RAM is read at a copy of its pointer kept
  // here whenever a word is waiting, and no read port reaches a macro pin. The address port is left to the
  // bound checker, which compares it with the reads counted since the clear.
  always @(posedge clk) begin
    if (!rst_n || clear) read_pointer_reg <= {(ADDRESS_BITS + 1) {1'b0}};
    else if (read_enable) read_pointer_reg <= read_pointer_reg + 1'b1;
  end

  icu_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(64)
  ) u_ram (
      .clk(clk),
      .re(read_pointer_reg != write_pointer_reg),
      .raddr(read_pointer_reg[ADDRESS_BITS-1:0]),
      .rdata(read_data),
      .we(write_valid),
      .waddr(write_pointer_reg[ADDRESS_BITS-1:0]),
      .wdata(write_data)
  );

endmodule
