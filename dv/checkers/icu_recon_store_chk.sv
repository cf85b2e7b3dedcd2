module icu_recon_store_chk #(
    parameter LANES = 4,
    parameter QUAD_BITS = 88,
    parameter ADDR_BITS = 12
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       wr_buf,
    input wire                       clear,
    input wire [          LANES-1:0] ln_rd_en,
    input wire [LANES*ADDR_BITS-1:0] ln_rd_addr,
    input wire [          LANES-1:0] ln_wr_en,
    input wire [LANES*ADDR_BITS-1:0] ln_wr_addr,
    input wire                       yr_buf,
    input wire                       yr_en
);

  // the inverse transform never reads the buffer the lanes own
  assert property (@(posedge clk) disable iff (!rst_n) yr_en |-> yr_buf != wr_buf);

  // the lanes' buffer does not change while they use it
  assert property (@(posedge clk) disable iff (!rst_n) (|ln_wr_en) |=> wr_buf == $past(
      wr_buf
  ));

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [ADDR_BITS-1:0] rd_addr = ln_rd_addr[lane*ADDR_BITS+:ADDR_BITS];
      wire [ADDR_BITS-1:0] wr_addr = ln_wr_addr[lane*ADDR_BITS+:ADDR_BITS];

      // a write becomes visible two cycles later: no lane read of it before then
      assert property (@(posedge clk) disable iff (!rst_n)
                       ln_rd_en[lane] && ln_wr_en[lane] |-> rd_addr != wr_addr);
      reg last_wr_en;
      reg [ADDR_BITS-1:0] last_wr_addr;
      always @(posedge clk) begin
        last_wr_en   <= rst_n && ln_wr_en[lane];
        last_wr_addr <= wr_addr;
      end
      assert property (@(posedge clk) disable iff (!rst_n)
                       last_wr_en && ln_rd_en[lane] |-> rd_addr != last_wr_addr);
    end
  endgenerate

endmodule

bind icu_recon_store icu_recon_store_chk #(
    .LANES    (LANES),
    .QUAD_BITS(QUAD_BITS),
    .ADDR_BITS(ADDR_BITS)
) u_recon_store_chk (.*);
