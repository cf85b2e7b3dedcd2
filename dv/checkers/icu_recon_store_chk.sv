module icu_recon_store_chk #(
    parameter LANES = 4,
    parameter QUAD_BITS = 88,
    parameter BANK_QUADS = 4096,
    parameter ADDR_BITS = 12
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       wr_buf,
    input wire                       clear,
    input wire [          LANES-1:0] ln_rd_en,
    input wire [LANES*ADDR_BITS-1:0] ln_rd_addr,
    input wire [LANES*QUAD_BITS-1:0] ln_rd_quad,
    input wire [          LANES-1:0] ln_rd_written,
    input wire [          LANES-1:0] ln_rd_corr,
    input wire [          LANES-1:0] ln_rd_uncorr,
    input wire [          LANES-1:0] ln_wr_en,
    input wire [LANES*ADDR_BITS-1:0] ln_wr_addr,
    input wire                       yr_buf,
    input wire                       yr_en,
    input wire [                1:0] yr_bank,
    input wire [      ADDR_BITS-1:0] yr_addr,
    input wire [      QUAD_BITS-1:0] yr_quad,
    input wire                       yr_corr,
    input wire                       yr_uncorr
);

  // the inverse transform never reads the buffer the lanes own
  assert property (@(posedge clk) disable iff (!rst_n) yr_en |-> yr_buf != wr_buf);

  // the lanes' buffer does not change while they use it
  assert property (@(posedge clk) disable iff (!rst_n) (|ln_wr_en) |=> wr_buf == $past(
      wr_buf
  ));

  // nor under a lane read
  assert property (@(posedge clk) disable iff (!rst_n) (|ln_rd_en) |=> wr_buf == $past(wr_buf));

  // A lane write lands after it is taken. One taken with a clear would land after it and leave a
  // written flag of the old segment in the new one.
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !(|ln_wr_en));

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [ADDR_BITS-1:0] rd_addr = ln_rd_addr[lane*ADDR_BITS+:ADDR_BITS];
      wire [ADDR_BITS-1:0] wr_addr = ln_wr_addr[lane*ADDR_BITS+:ADDR_BITS];

      // a write becomes visible to the reads of the next cycle on: no lane read of it before then
      assert property (@(posedge clk) disable iff (!rst_n)
                       ln_rd_en[lane] && ln_wr_en[lane] |-> rd_addr != wr_addr);

      // A segment starts on a buffer whose written flags are all clear, with no write of the last
      // segment left in the store's pipeline to set one afterwards. The store takes the clear a
      // cycle late, like the requests.
      wire [1:0] all_cleared = {
        &icu_recon_store.g_bank[lane].g_buf[1].cleared_reg, &icu_recon_store.g_bank[lane].g_buf[0].cleared_reg
      };
      flags_clear_at_start: assert property (@(posedge clk) disable iff (!rst_n)
          $past(clear, 2) |-> all_cleared[$past(wr_buf, 2)] &&
          !icu_recon_store.g_bank[lane].update_valid_reg && !icu_recon_store.g_bank[lane].flag_valid_reg);

      // reference written flags, one per quad
      logic [BANK_QUADS-1:0] written[2];

      always_ff @(posedge clk) begin
        for (int buffer = 0; buffer < 2; buffer++) begin
          if (!rst_n || (clear && wr_buf == buffer[0])) begin
            written[buffer] <= '0;
          end else if (ln_wr_en[lane] && wr_buf == buffer[0]) begin
            written[buffer][wr_addr] <= 1'b1;
          end
        end
      end

      // lane reads four cycles on
      logic [3:0] read_pending;
      logic [3:0] read_expected;

      // a reset drops the reads in flight, as the store does
      always_ff @(posedge clk) begin
        read_pending  <= rst_n ? {read_pending[2:0], ln_rd_en[lane]} : '0;
        read_expected <= {read_expected[2:0], written[wr_buf][rd_addr]};
      end

      written_flag: assert property (@(posedge clk) disable iff (!rst_n)
          read_pending[3] |-> ln_rd_written[lane] == read_expected[3]);
      unwritten_reads_zero: assert property (@(posedge clk) disable iff (!rst_n)
          read_pending[3] && !read_expected[3] |->
          ln_rd_quad[lane*QUAD_BITS+:QUAD_BITS] == '0 && !ln_rd_corr[lane] && !ln_rd_uncorr[lane]);

      // inverse transform reads of this bank
      logic [3:0] yr_pending;
      logic [3:0] yr_expected;

      always_ff @(posedge clk) begin
        yr_pending  <= rst_n ? {yr_pending[2:0], yr_en && (LANES == 1 || int'(yr_bank) == lane)} : '0;
        yr_expected <= {yr_expected[2:0], written[yr_buf][yr_addr]};
      end

      yr_unwritten_reads_zero: assert property (@(posedge clk) disable iff (!rst_n)
          yr_pending[3] && !yr_expected[3] |-> yr_quad == '0 && !yr_corr && !yr_uncorr);
    end
  endgenerate

endmodule

bind icu_recon_store icu_recon_store_chk #(
    .LANES     (LANES),
    .QUAD_BITS (QUAD_BITS),
    .BANK_QUADS(BANK_QUADS),
    .ADDR_BITS (ADDR_BITS)
) u_recon_store_chk (.*);
