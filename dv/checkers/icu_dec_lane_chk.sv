module icu_dec_lane_chk #(
    parameter LENGTH_BITS = 16,
    parameter QUAD_BITS   = 88,
    parameter ADDR_BITS   = 12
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
    input wire [            3:0] outstanding_reg,
    input wire                   vis_active_reg,
    input wire                   load,
    input wire                   fire,
    input wire                   sort_reg,
    input wire [            1:0] vis_set_reg,
    input wire [            3:0] vis_sig_reg,
    input wire [            1:0] set_next,
    input wire [            3:0] sig_next,
    input wire [            1:0] consume,
    input wire [LENGTH_BITS-1:0] bits_left,
    input wire                   reader_ready,
    input wire [            2:0] issue_valid_pipe_reg,
    input wire                   record_in_ready,
    input wire                   stop,
    input wire                   yl_wr_en,
    input wire                   quiet
);

  // checks start with the first reset, not with the random power-up state
  reg reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  localparam OUTSTANDING_MAX = 6;

  // part and word handshakes
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || flush)
                   part_valid && !part_ready |=> part_valid && $stable(
      {part_end, part_sub, part_plane, part_offset, part_length}
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || flush)
                   word_valid && !word_ready |=> word_valid && $stable(
      word_data
  ));

  // entries in flight fit the record queue
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) outstanding_reg <= OUTSTANDING_MAX);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) issue_valid_pipe_reg[2] |-> record_in_ready);

  // bits are taken only from the window and never past the part
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fire |-> reader_ready);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) {14'd0, consume} <= bits_left);

  // a set state only moves forward and a significance bit is never cleared
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) vis_active_reg |-> set_next >= vis_set_reg);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) vis_active_reg |-> (sig_next & vis_sig_reg) == vis_sig_reg);

  // refinement neither changes a set nor finds new coefficients
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   vis_active_reg && !sort_reg |-> set_next == vis_set_reg && sig_next == vis_sig_reg);

  // a lane finishes only with every write settled
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) done |-> quiet && !vis_active_reg);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) start |-> lane_state_reg == 3'd0);

endmodule

bind icu_dec_lane icu_dec_lane_chk #(
    .LENGTH_BITS(LENGTH_BITS),
    .QUAD_BITS  (QUAD_BITS),
    .ADDR_BITS  (ADDR_BITS)
) u_dec_lane_chk (.*);
