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
    input  wire [$clog2(WORDS)-1:0] read_address,
    output wire [             63:0] read_data,
    input  wire [  $clog2(WORDS):0] release_pointer
);

  localparam ADDRESS_BITS = $clog2(WORDS);

  reg  [ADDRESS_BITS:0] write_pointer_reg;
  reg  [ADDRESS_BITS:0] release_pointer_reg;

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

  icu_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(64)
  ) u_ram (
      .clk(clk),
      .re(read_enable),
      .raddr(read_address),
      .rdata(read_data),
      .we(write_valid),
      .waddr(write_pointer_reg[ADDRESS_BITS-1:0]),
      .wdata(write_data)
  );

endmodule
