module icu_assembler_chk #(
    parameter LANES = 4,
    parameter ROOM_BITS = 36,
    parameter COUNT_BITS = 9,
    parameter WIDTH_CODE_BITS = 5
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  start,
    input wire                  flush,
    input wire                  busy,
    input wire                  done,
    input wire [31:0]           cfg_budget,
    input wire [31:0]           result_bytes,
    input wire                  result_cut,
    input wire [LANES-1:0]      lane_part_valid,
    input wire [LANES-1:0]      lane_part_ready,
    input wire [LANES-1:0]      lane_read_enable,
    input wire                  strm_begin,
    input wire                  strm_valid,
    input wire                  strm_ready,
    input wire [127:0]          strm_data,
    input wire                  strm_last,
    input wire [COUNT_BITS-1:0] count_reg,
    input wire                  read_pending_reg,
    input wire                  limited_reg,
    input wire [ROOM_BITS-1:0]  room_left_reg,
    input wire [4:0]            state_reg,
    input wire                  lane_stop,
    input wire [2:0]            field_index_reg,
    input wire [WIDTH_CODE_BITS-1:0] code_reg,
    input wire [WIDTH_CODE_BITS-1:0] width_bound_reg,
    input wire [WIDTH_CODE_BITS-1:0] cut_width_reg,
    input wire                  cut_reg,
    input wire                  crc_beat,
    input wire                  crc_byte
);

  localparam [4:0] ST_FIELDS = 5'd10;
  localparam [4:0] ST_CRC_APPEND = 5'd16;

  // stream port handshake
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   strm_valid && !strm_ready |=> strm_valid && strm_data == $past(strm_data) &&
                   strm_last == $past(strm_last));
  // a flush in the start clock drops the stream before it begins
  assert property (@(posedge clk) disable iff (!rst_n) start && !busy && !flush |=> strm_begin);
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> !strm_begin);
  assert property (@(posedge clk) disable iff (!rst_n) strm_begin |-> !strm_valid);
  assert property (@(posedge clk) disable iff (!rst_n) strm_last |-> strm_valid);

  // lane ports
  assert property (@(posedge clk) disable iff (!rst_n) (lane_part_ready & ~lane_part_valid) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) $countones(lane_read_enable) <= 1);

  // accumulator room and budget
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= 9'd256);
  assert property (@(posedge clk) disable iff (!rst_n) read_pending_reg |-> count_reg <= 9'd192);
  assert property (@(posedge clk) disable iff (!rst_n || start)
                   busy && limited_reg && $past(busy) |-> room_left_reg <= $past(room_left_reg));
  assert property (@(posedge clk) disable iff (!rst_n) done && cfg_budget != 0 |-> result_bytes <= cfg_budget);
  assert property (@(posedge clk) disable iff (!rst_n) done && result_cut |-> result_bytes == cfg_budget);

  // width codes and cuts
  assert property (@(posedge clk) disable iff (!rst_n) state_reg == ST_FIELDS |-> code_reg <= width_bound_reg);
  assert property (@(posedge clk) disable iff (!rst_n)
                   state_reg == ST_FIELDS && cut_reg |-> code_reg == cut_width_reg);
  assert property (@(posedge clk) disable iff (!rst_n) state_reg == ST_FIELDS |-> field_index_reg <= 3'd4);
  assert property (@(posedge clk) disable iff (!rst_n) lane_stop |-> limited_reg);
  assert property (@(posedge clk) disable iff (!rst_n) done && !limited_reg |-> !result_cut);

  // an input reaches the checksum two clocks later, so none may come in the clock before it is read
  assert property (@(posedge clk) disable iff (!rst_n)
                   state_reg == ST_CRC_APPEND |-> !crc_beat && !crc_byte && !$past(crc_beat) && !$past(crc_byte));

endmodule

bind icu_assembler icu_assembler_chk #(
    .LANES(LANES),
    .ROOM_BITS(ROOM_BITS),
    .COUNT_BITS(COUNT_BITS),
    .WIDTH_CODE_BITS(WIDTH_CODE_BITS)
) u_assembler_chk (.*);
