module icu_dec_front_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        flush,
    input wire        start,
    input wire        done,
    input wire [ 7:0] status,
    input wire [31:0] cfg_length,
    input wire        strm_cmd_valid,
    input wire        strm_cmd_ready,
    input wire [31:0] strm_cmd_addr,
    input wire [15:0] strm_cmd_bytes,
    input wire        strm_data_valid,
    input wire        strm_data_ready,
    input wire [ 4:0] state_reg,
    input wire        head_pop,
    input wire        head_valid,
    input wire        advance,
    input wire        word_push,
    input wire        part_push,
    input wire [15:0] cut_length,
    input wire [15:0] sub_part_max,
    input wire [18:0] word_index_reg,
    input wire [ 4:0] code_reg,
    input wire [ 4:0] geo_field_bits,
    input wire        crc_word_en,
    input wire        crc_byte_en,
    input wire        read_error_reg
);

  localparam [4:0] FR_FIELD = 5'd4;
  localparam [4:0] FR_CRC_READ = 5'd10;

  // read command handshake
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   strm_cmd_valid && !strm_cmd_ready |=> strm_cmd_valid && $stable(
      {strm_cmd_addr, strm_cmd_bytes}
  ));
  assert property (@(posedge clk) disable iff (!rst_n) strm_cmd_valid |-> strm_cmd_bytes != 16'd0);

  // words are taken only when present, and never past the available length
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> head_valid);
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> {word_index_reg, 4'd0} + 24'd16 < {1'b0, cfg_length[22:0]} ||
                   cfg_length > 32'h007F_FFFF);
  assert property (@(posedge clk) disable iff (!rst_n) part_push |-> cut_length <= sub_part_max);

  // fields are read only at a width the bound allows
  assert property (@(posedge clk) disable iff (!rst_n) state_reg == FR_FIELD |-> code_reg <= geo_field_bits);

  // an input reaches the checksum two clocks later, so none may come in the clock before the comparison
  assert property (@(posedge clk) disable iff (!rst_n)
                   state_reg == FR_CRC_READ |-> !crc_word_en && !crc_byte_en && !$past(crc_word_en) &&
                   !$past(crc_byte_en));

  // a job starts idle and ends with one of the decoder's status codes
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state_reg == 5'd0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   done |-> status == 8'h00 || status == 8'h01 || status == 8'h11 || status == 8'h13 || status == 8'h14);

  // an error response on the stream read outranks every other outcome
  assert property (@(posedge clk) disable iff (!rst_n) done && read_error_reg |-> status == 8'h11);

endmodule

bind icu_dec_front icu_dec_front_chk u_dec_front_chk (.*);
