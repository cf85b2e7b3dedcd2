module icu_tree_writer_chk #(
    parameter SAMPLES_PER_CLOCK = 2,
    parameter COEF_BITS = 22
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic flush,
    input logic running_reg,
    input logic done,
    input logic [15:0] written_reg,
    input logic [15:0] total_quads,
    input logic in_valid,
    input logic in_ready,
    input logic [2:0] in_level,
    input logic [1:0] in_band,
    input logic [4:0] in_row,
    input logic [10:0] in_col,
    input logic [SAMPLES_PER_CLOCK-1:0] in_mask,
    input logic [SAMPLES_PER_CLOCK*COEF_BITS-1:0] in_data,
    input logic accept,
    input logic stalled,
    input logic both_lanes,
    input logic hold_only,
    input logic [10:0] lane_col,
    input logic [3:0] hold_index,
    input logic push_a,
    input logic push_b,
    input logic fifo_a_ready,
    input logic fifo_b_ready,
    input logic [1:0] wr_en,
    input logic [3:0] wr_bank
);

  // input handshake, driven by the transform
  in_held: assert property (@(posedge clk) disable iff (!rst_n || flush)
      in_valid && !in_ready |=> in_valid);
  in_stable: assert property (@(posedge clk) disable iff (!rst_n || flush)
      in_valid && !in_ready |=> $stable({in_level, in_band, in_row, in_col, in_mask, in_data}));
  in_mask_set: assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> in_mask != '0);
  in_pair_aligned: assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && both_lanes |-> !in_col[0]);
  // a parent waits only for children already in the pipeline
  stall_bounded: assert property (@(posedge clk) disable iff (!rst_n || flush)
      stalled [*7] |=> !stalled);
  ready_only_running: assert property (@(posedge clk) disable iff (!rst_n)
      in_ready |-> running_reg);

  // a held even column is paired before the next one of its band arrives
  logic [15:0] held_pending;
  wire pairs_held = accept && !both_lanes && lane_col[0];

  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) held_pending <= '0;
    else if (accept && hold_only) held_pending[hold_index] <= 1'b1;
    else if (pairs_held) held_pending[hold_index] <= 1'b0;
  end

  held_not_lost: assert property (@(posedge clk) disable iff (!rst_n || start || flush)
      accept && hold_only |-> !held_pending[hold_index]);
  held_present: assert property (@(posedge clk) disable iff (!rst_n || start || flush)
      pairs_held |-> held_pending[hold_index]);

  // write FIFOs
  fifo_a_room: assert property (@(posedge clk) disable iff (!rst_n) push_a |-> fifo_a_ready);
  fifo_b_room: assert property (@(posedge clk) disable iff (!rst_n) push_b |-> fifo_b_ready);

  // store write port
  banks_differ: assert property (@(posedge clk) disable iff (!rst_n)
      wr_en == 2'b11 |-> wr_bank[1:0] != wr_bank[3:2]);
  written_bounded: assert property (@(posedge clk) disable iff (!rst_n || flush)
      running_reg |-> written_reg <= total_quads);

  wire unused_columns = &{1'b0, lane_col[10:1]};

  // stage protocol
  done_pulse: assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);
  no_start_while_running: assert property (@(posedge clk) disable iff (!rst_n || flush)
      running_reg |-> !start);

endmodule

bind icu_tree_writer icu_tree_writer_chk #(
    .SAMPLES_PER_CLOCK(SAMPLES_PER_CLOCK),
    .COEF_BITS(COEF_BITS)
) u_tree_writer_chk (.*);
