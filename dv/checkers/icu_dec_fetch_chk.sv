module icu_dec_fetch_chk #(
    parameter QUEUE_DEPTH = 4,
    parameter COUNT_BITS  = 3
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  abort,
    input wire [COUNT_BITS-1:0] queue_count_reg,
    input wire                  push,
    input wire                  pop,
    input wire                  load,
    input wire                  next_valid,
    input wire                  next_is_group,
    input wire                  next_step,
    input wire [           2:0] next_phase,
    input wire [          23:0] load_word,
    input wire [          23:0] next_group_data
);

  localparam logic [1:0] SET_IDLE = 2'd0;
  localparam logic [1:0] SET_DONE = 2'd3;

  // the look-ahead queue never overflows and a word is loaded only when one is there
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_reg <= QUEUE_DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n) push && !pop |-> queue_count_reg < QUEUE_DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n) load |-> next_valid);

  // entry beta of a sorting level-1 word is active exactly when its band's group set split; refinement
  // words skip the pick stage and read no group word, because refinement ignores set states
  wire level1_word = !next_is_group && next_step && (next_phase == 3'd2);
  generate
    for (genvar band = 1; band < 4; band++) begin : g_band
      activated_by_band: assert property (@(posedge clk) disable iff (!rst_n || abort)
          load && level1_word |->
          ((load_word[6*band+4+:2] != SET_IDLE) == (next_group_data[6*band+4+:2] == SET_DONE)));
    end
  endgenerate

endmodule

bind icu_dec_fetch icu_dec_fetch_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .COUNT_BITS (COUNT_BITS)
) u_dec_fetch_chk (.*);
