module icu_enc_lane_chk #(
    parameter LENGTH_BITS = 16,
    parameter BUFFER_WORDS = 1024,
    parameter BUFFER_ADDR_BITS = 10,
    parameter QUEUE_COUNT_BITS = 4,
    parameter QUEUE_DEPTH = 8,
    parameter STATE_WORD_BITS = 6
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         start,
    input wire                         flush,
    input wire                         stop,
    input wire                         part_valid,
    input wire                         part_ready,
    input wire [LENGTH_BITS-1:0]       part_bits,
    input wire                         queue_pop,
    input wire                         load_sort,
    input wire [1:0]                   load_state,
    input wire [3:0]                   load_sig,
    input wire [1:0]                   state_new,
    input wire [3:0]                   sig_new,
    input wire                         load_spec,
    input wire                         load_written,
    input wire                         update_valid_reg,
    input wire [STATE_WORD_BITS-1:0]   update_word_reg,
    input wire                         arrive,
    input wire                         queue_in_ready,
    input wire [QUEUE_COUNT_BITS-1:0]  credit_count_reg,
    input wire                         packer_word_valid,
    input wire                         buffer_room,
    input wire [BUFFER_ADDR_BITS:0]    buffer_write_pointer,
    input wire [BUFFER_ADDR_BITS:0]    buffer_release,
    input wire                         emit,
    input wire                         dec_valid_reg,
    input wire                         busy,
    input wire                         done
);

  wire [BUFFER_ADDR_BITS:0] buffer_used = buffer_write_pointer - buffer_release;

  // part length handshake
  assert property (@(posedge clk) disable iff (!rst_n || flush || start)
                   part_valid && !part_ready |=> part_valid && part_bits == $past(part_bits));

  // state tables: a set never moves back, sig is never cleared
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop && load_sort |-> state_new >= load_state);
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop && load_sort |-> (load_sig & ~sig_new) == 4'd0);
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop && load_spec |-> !load_written && load_sig == 4'd0);
  assert property (@(posedge clk) disable iff (!rst_n) update_valid_reg |-> update_word_reg[5:4] != 2'd0);

  // fixed-latency reads always find room in the entry queue
  assert property (@(posedge clk) disable iff (!rst_n) arrive |-> queue_in_ready);
  assert property (@(posedge clk) disable iff (!rst_n) credit_count_reg <= QUEUE_DEPTH);

  // lane buffer never overruns the reader
  assert property (@(posedge clk) disable iff (!rst_n) packer_word_valid |-> buffer_room);
  assert property (@(posedge clk) disable iff (!rst_n || start || flush) buffer_used <= BUFFER_WORDS);

  // decisions only from a loaded entry, and done only from a running lane
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> dec_valid_reg);
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy);
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

endmodule

bind icu_enc_lane icu_enc_lane_chk #(
    .LENGTH_BITS(LENGTH_BITS),
    .BUFFER_WORDS(BUFFER_WORDS),
    .BUFFER_ADDR_BITS(BUFFER_ADDR_BITS),
    .QUEUE_COUNT_BITS(QUEUE_COUNT_BITS),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .STATE_WORD_BITS(STATE_WORD_BITS)
) u_enc_lane_chk (.*);
