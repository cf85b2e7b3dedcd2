module icu_enc_emit_chk #(
    parameter LENGTH_BITS = 16,
    parameter BUFFER_WORDS = 1024,
    parameter BUFFER_ADDR_BITS = 10
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      clear,
    input wire                      flush,
    input wire                      start,
    input wire                      queue_push,
    input wire                      queue_bypass,
    input wire                      queue_in_ready,
    input wire                      part_valid,
    input wire                      part_ready,
    input wire [   LENGTH_BITS-1:0] part_bits,
    input wire                      packer_word_valid,
    input wire                      buffer_room,
    input wire [BUFFER_ADDR_BITS:0] buffer_write_pointer,
    input wire [BUFFER_ADDR_BITS:0] buffer_release,
    input wire                      buffer_read_enable,
    input wire [BUFFER_ADDR_BITS-1:0] buffer_read_address,
    input wire                      emit,
    input wire                      dec_valid_reg
);

  wire [BUFFER_ADDR_BITS:0] buffer_used = buffer_write_pointer - buffer_release;

  // part length handshake
  assert property (@(posedge clk) disable iff (!rst_n || flush || start)
                   part_valid && !part_ready |=> part_valid && part_bits == $past(part_bits));

  // an element always finds room
  assert property (@(posedge clk) disable iff (!rst_n || clear) queue_push && !queue_bypass |-> queue_in_ready);

  // lane buffer never overruns the reader
  assert property (@(posedge clk) disable iff (!rst_n) packer_word_valid |-> buffer_room);
  assert property (@(posedge clk) disable iff (!rst_n || start || flush) buffer_used <= BUFFER_WORDS);

  // room is taken from the release pointer of the clock before, which may only under-report it
  assert property (@(posedge clk) disable iff (!rst_n || start || flush)
                   buffer_room |-> buffer_used <= BUFFER_WORDS - 2);

  // the lane buffer reads at its own copy of the reader's pointer, so the reader takes written words in order
  reg [BUFFER_ADDR_BITS:0] reads_reg;

  always @(posedge clk) begin
    if (!rst_n || start || flush) reads_reg <= {(BUFFER_ADDR_BITS + 1) {1'b0}};
    else if (buffer_read_enable) reads_reg <= reads_reg + 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n || start || flush)
                   buffer_read_enable |-> buffer_read_address == reads_reg[BUFFER_ADDR_BITS-1:0]);
  assert property (@(posedge clk) disable iff (!rst_n || start || flush)
                   buffer_read_enable |-> reads_reg != buffer_write_pointer);

  // decisions only from a loaded element
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> dec_valid_reg);

endmodule

bind icu_enc_emit icu_enc_emit_chk #(
    .LENGTH_BITS(LENGTH_BITS),
    .BUFFER_WORDS(BUFFER_WORDS),
    .BUFFER_ADDR_BITS(BUFFER_ADDR_BITS)
) u_enc_emit_chk (.*);
