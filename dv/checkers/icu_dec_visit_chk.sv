module icu_dec_visit_chk #(
    parameter BANK_QUADS = 4096,
    parameter ADDR_BITS  = 12,
    parameter BLOCK_BITS = 13
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  abort,
    input wire                  step_start,
    input wire [           2:0] cfg_levels,
    input wire                  issue_valid,
    input wire                  issue_ready,
    input wire [ ADDR_BITS-1:0] issue_addr,
    input wire [           5:0] issue_quad,
    input wire [ ADDR_BITS-1:0] step_base_reg,
    input wire [BLOCK_BITS-1:0] blocks_reg,
    input wire                  sort_reg,
    input wire [           1:0] group_reg,
    input wire [           2:0] state_reg
);

  // checks start with the first reset, not with the random power-up state
  reg reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  wire [ADDR_BITS+BLOCK_BITS:0] step_end = {{(BLOCK_BITS + 1) {1'b0}}, step_base_reg} +
      ({{(ADDR_BITS + 1) {1'b0}}, blocks_reg} << {cfg_levels - 3'd1, 1'b0});
  wire [5:0] quads_mask = 6'((7'd1 << {cfg_levels - 3'd1, 1'b0}) - 7'd1);
  wire issued = issue_valid && issue_ready;

  // every entry issued lies inside the sub-stream and inside the current group
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   issued |-> issue_addr >= step_base_reg && {{(BLOCK_BITS + 1) {1'b0}}, issue_addr} < step_end);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   issued |-> (issue_addr & {{(ADDR_BITS - 6) {1'b0}}, quads_mask}) == (issue_quad & quads_mask));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   issued && cfg_levels >= 3'd3 && group_reg == 2'd0 |-> issue_quad < 6'd4);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   issued && cfg_levels >= 3'd3 && group_reg != 2'd0 |->
                   issue_quad >= (6'd1 << {group_reg, 1'b0}) && {1'b0, issue_quad} < (7'd1 << {group_reg + 2'd1, 1'b0}));

  // entries leave in increasing address order inside one group
  reg last_valid_reg;
  reg [ADDR_BITS-1:0] last_addr_reg;
  reg [1:0] last_group_reg;
  always @(posedge clk) begin
    if (!rst_n || abort || step_start) begin
      last_valid_reg <= 1'b0;
    end else if (issued) begin
      last_valid_reg <= 1'b1;
      last_addr_reg  <= issue_addr;
      last_group_reg <= group_reg;
    end
  end
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   issued && last_valid_reg && last_group_reg == group_reg |->
                   issue_addr > last_addr_reg);

endmodule

bind icu_dec_visit icu_dec_visit_chk #(
    .BANK_QUADS(BANK_QUADS),
    .ADDR_BITS (ADDR_BITS),
    .BLOCK_BITS(BLOCK_BITS)
) u_dec_visit_chk (.*);
