module icu_dec_lane_chk #(
    parameter LENGTH_BITS = 16,
    parameter WORDS = 1024,
    parameter WORD_BITS = 10
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   flush,
    input wire                   start,
    input wire                   done,
    input wire                   part_valid,
    input wire                   part_ready,
    input wire                   part_end,
    input wire [            1:0] part_sub,
    input wire [            4:0] part_plane,
    input wire [            6:0] part_offset,
    input wire [LENGTH_BITS-1:0] part_length,
    input wire                   word_valid,
    input wire                   word_ready,
    input wire [          127:0] word_data,
    input wire [            2:0] lane_state_reg,
    input wire                   load,
    input wire [            2:0] next_phase,
    input wire [  WORD_BITS-1:0] next_addr,
    input wire [           23:0] load_word,
    input wire                   next_is_group,
    input wire [            1:0] consume,
    input wire [LENGTH_BITS-1:0] bits_left,
    input wire                   reader_ready,
    input wire                   child_en,
    input wire [  WORD_BITS-1:0] child_addr,
    input wire                   members_en,
    input wire [  WORD_BITS-1:0] members_addr,
    input wire [            3:0] members_mask,
    input wire [            3:0] block_shift,
    input wire                   update_busy,
    input wire                   dec_active,
    input wire                   fetch_empty
);

  localparam logic [1:0] SET_IDLE = 2'd0;

  // part and word handshakes
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   part_valid && !part_ready |=> part_valid && $stable(
      {part_end, part_sub, part_plane, part_offset, part_length}
  ));
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   word_valid && !word_ready |=> word_valid && $stable(
      word_data
  ));

  // bits are taken only from the window and never past the part
  assert property (@(posedge clk) disable iff (!rst_n) consume != 2'd0 |-> reader_ready);
  assert property (@(posedge clk) disable iff (!rst_n) {{(LENGTH_BITS - 2) {1'b0}}, consume} <= bits_left);

  // a table word below level 1 leaves IDLE only after the L set above it split
  logic [WORDS-1:0] activated_reg;
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      activated_reg <= '0;
    end else begin
      if (child_en) activated_reg[child_addr] <= 1'b1;
      if (members_en) begin
        for (int m = 0; m < 4; m++) begin
          if (members_mask[m]) activated_reg[members_addr+(WORD_BITS'(m)<<block_shift)] <= 1'b1;
        end
      end
    end
  end

  wire level_word = !next_is_group && (next_phase > 3'd2);
  wire any_active = (load_word[23:22] != SET_IDLE) || (load_word[17:16] != SET_IDLE) ||
      (load_word[11:10] != SET_IDLE) || (load_word[5:4] != SET_IDLE);

  activated_below: assert property (@(posedge clk) disable iff (!rst_n || flush)
      load && level_word && any_active |-> activated_reg[next_addr] || (child_en && child_addr == next_addr));

  // a lane finishes with every write settled and nothing in flight
  assert property (@(posedge clk) disable iff (!rst_n)
                   done |-> !update_busy && !dec_active && fetch_empty);
  assert property (@(posedge clk) disable iff (!rst_n) start |-> lane_state_reg == 3'd0);

endmodule

bind icu_dec_lane icu_dec_lane_chk #(
    .LENGTH_BITS(LENGTH_BITS),
    .WORDS      (WORDS),
    .WORD_BITS(WORD_BITS)
) u_dec_lane_chk (.*);
