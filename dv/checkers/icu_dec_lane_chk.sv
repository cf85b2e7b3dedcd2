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
    input wire                   fetch_empty,
    input wire                   write_busy,
    input wire                   visit_done,
    input wire                   dec_write_en,
    input wire                   dec_group,
    input wire [  WORD_BITS-1:0] dec_addr,
    input wire [            2:0] dec_phase,
    input wire [           23:0] dec_final,
    input wire                   f1_valid,
    input wire [            2:0] f1_phase,
    input wire [  WORD_BITS-1:0] f1_addr,
    input wire [  WORD_BITS-1:0] f1_group,
    input wire                   f1_state_written,
    input wire                   f1_group_written,
    input wire                   wait_valid,
    input wire [  WORD_BITS-1:0] wait_addr,
    input wire                   wait_written,
    input wire [            2:0] fetch_phase,
    input wire [            4:0] fetch_in_flight,
    input wire [  WORD_BITS-1:0] state_base_reg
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

  // last word decided into each table word in this segment
  localparam logic [2:0] PHASE_GROUP = 3'd1;
  localparam logic [2:0] PHASE_LEVEL1 = 3'd2;
  localparam logic [23:0] GROUP_INIT = {2'b01, 4'd0, 2'b01, 4'd0, 2'b01, 4'd0, 2'b00, 4'd0};
  localparam logic [23:0] STATE_ACTIVE = {2'b01, 4'd0, 2'b01, 4'd0, 2'b01, 4'd0, 2'b01, 4'd0};

  logic [WORDS-1:0] state_written_reg;
  logic [WORDS-1:0] group_written_reg;
  logic [23:0] state_shadow_reg[WORDS];
  logic [23:0] group_shadow_reg[WORDS];
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      state_written_reg <= '0;
      group_written_reg <= '0;
    end else if (dec_write_en) begin
      if (dec_group) group_written_reg[dec_addr] <= 1'b1;
      else state_written_reg[dec_addr] <= 1'b1;
    end
    if (dec_write_en && dec_group) group_shadow_reg[dec_addr] <= dec_final;
    if (dec_write_en && !dec_group) state_shadow_reg[dec_addr] <= dec_final;
  end

  // a load sees the write of its own clock
  wire state_write_now = dec_write_en && !dec_group && (dec_addr == next_addr);
  wire group_write_now = dec_write_en && dec_group && (dec_addr == next_addr);
  wire [23:0] state_expected = state_write_now ? dec_final :
      (state_written_reg[next_addr] ? state_shadow_reg[next_addr] : STATE_ACTIVE);
  wire [23:0] group_expected = group_write_now ? dec_final :
      (group_written_reg[next_addr] ? group_shadow_reg[next_addr] : GROUP_INIT);
  wire [23:0] level1_stored = state_write_now ? dec_final :
      (state_written_reg[next_addr] ? state_shadow_reg[next_addr] : 24'd0);

  load_group_coherent: assert property (@(posedge clk) disable iff (!rst_n || flush)
      load && next_is_group |-> load_word == group_expected);
  load_state_coherent: assert property (@(posedge clk) disable iff (!rst_n || flush)
      load && !next_is_group && next_phase > PHASE_LEVEL1 |-> load_word == state_expected);
  generate
    for (genvar entry = 0; entry < 4; entry++) begin : g_level1
      load_level1_coherent: assert property (@(posedge clk) disable iff (!rst_n || flush)
          load && !next_is_group && next_phase == PHASE_LEVEL1 |->
          load_word[6*entry+:4] == level1_stored[6*entry+:4] &&
          (level1_stored[6*entry+4+:2] == SET_IDLE || load_word[6*entry+4+:2] == level1_stored[6*entry+4+:2]));
    end
  endgenerate

  // rules the table coherence proof takes on the visit and decide units
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   f1_valid && f1_phase >= PHASE_LEVEL1 && f1_phase != 3'd7 |->
                   f1_state_written == state_written_reg[f1_addr]);
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   f1_valid && f1_phase <= PHASE_LEVEL1 |-> f1_group_written == group_written_reg[f1_group]);
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   wait_valid |-> wait_written == state_written_reg[wait_addr]);
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   wait_valid |-> fetch_phase >= PHASE_LEVEL1 && fetch_phase <= 3'd6);
  assert property (@(posedge clk) disable iff (!rst_n) fetch_in_flight <= 4);
  assert property (@(posedge clk) disable iff (!rst_n) start |-> fetch_empty && !write_busy && !dec_active);
  assert property (@(posedge clk) disable iff (!rst_n) dec_write_en |-> dec_active && visit_done);
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   dec_active && !visit_done |=> dec_active && $stable({dec_group, dec_addr}));
  assert property (@(posedge clk) disable iff (!rst_n) child_en || members_en |-> dec_active);
  assert property (@(posedge clk) disable iff (!rst_n)
                   dec_active |-> dec_group == (dec_phase < PHASE_LEVEL1));
  assert property (@(posedge clk) disable iff (!rst_n)
                   child_en |-> !dec_group && child_addr != dec_addr && dec_phase >= PHASE_LEVEL1 &&
                   dec_phase <= 3'd5);
  assert property (@(posedge clk) disable iff (!rst_n) members_en |-> dec_group && dec_phase == PHASE_GROUP);

  // every access to a state word names the phase of its level in the block
  function automatic logic [2:0] word_phase(input logic [WORD_BITS-1:0] addr);
    logic [WORD_BITS-1:0] offset;
    offset = (addr - state_base_reg) & ~({WORD_BITS{1'b1}} << block_shift);
    return (offset == 0) ? 3'd2 : (offset < 4) ? 3'd3 : 3'd4;
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   f1_valid && f1_phase >= PHASE_LEVEL1 && f1_phase != 3'd7 |-> f1_phase == word_phase(f1_addr));
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   wait_valid |-> fetch_phase == word_phase(wait_addr));
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   dec_write_en && !dec_group |-> dec_phase == word_phase(dec_addr));
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   child_en |-> dec_phase + 3'd1 == word_phase(child_addr));

  // a word below level 1 is read only once activated or written, and written with a set only once activated
  wire [23:0] dec_sets = {dec_final[23:22], 4'd0, dec_final[17:16], 4'd0, dec_final[11:10], 4'd0, dec_final[5:4], 4'd0};
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   f1_valid && f1_phase > PHASE_LEVEL1 && f1_phase != 3'd7 |->
                   activated_reg[f1_addr] || state_written_reg[f1_addr]);
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   dec_write_en && !dec_group && dec_phase > PHASE_LEVEL1 && dec_sets != 24'd0 |->
                   activated_reg[dec_addr]);

  // a split is written back at the end of its visit
  logic split_pending_reg;
  always_ff @(posedge clk) begin
    if (!rst_n || flush) split_pending_reg <= 1'b0;
    else split_pending_reg <= dec_active && !visit_done && (split_pending_reg || child_en || members_en);
  end
  assert property (@(posedge clk) disable iff (!rst_n || flush)
                   dec_active && visit_done && (split_pending_reg || child_en || members_en) |-> dec_write_en);

  // a lane finishes with every write settled and nothing in flight
  assert property (@(posedge clk) disable iff (!rst_n)
                   done |-> !update_busy && !dec_active && fetch_empty);
  assert property (@(posedge clk) disable iff (!rst_n) start |-> lane_state_reg == 3'd0);

endmodule

bind icu_dec_lane icu_dec_lane_chk #(
    .LENGTH_BITS(LENGTH_BITS),
    .WORDS      (WORDS),
    .WORD_BITS(WORD_BITS)
) u_dec_lane_chk (
    .*,
    .fetch_in_flight(u_fetch.in_flight)
);
