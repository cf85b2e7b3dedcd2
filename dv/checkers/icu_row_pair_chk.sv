module icu_row_pair_chk #(
    parameter MAX_COLUMNS = 2048
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic flush,
    input logic top_complete,
    input logic bank_read_own,
    input logic [1:0] ev_band,
    input logic [3:0] bank_we,
    input logic [$clog2(MAX_COLUMNS)-2:0] bank_addr
);

  // every held pair is read exactly once, and never overwritten before that
  logic [MAX_COLUMNS/2-1:0] pending[0:3];
  logic [3:0] consume;

  always_comb begin
    for (int band = 0; band < 4; band++) begin
      consume[band] = (bank_read_own && ev_band == band[1:0]) || (top_complete && ev_band != band[1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) begin
      for (int band = 0; band < 4; band++) pending[band] <= '0;
    end else begin
      for (int band = 0; band < 4; band++) begin
        if (bank_we[band]) pending[band][bank_addr] <= 1'b1;
        else if (consume[band]) pending[band][bank_addr] <= 1'b0;
      end
    end
  end

  logic overwrite;
  logic missing;

  always_comb begin
    overwrite = 1'b0;
    missing = 1'b0;
    for (int band = 0; band < 4; band++) begin
      if (bank_we[band] && pending[band][bank_addr]) overwrite = 1'b1;
      if (consume[band] && !pending[band][bank_addr]) missing = 1'b1;
    end
  end

  // a band more than two rows ahead at the top, or rows out of order below it
  pair_not_overwritten: assert property (@(posedge clk) disable iff (!rst_n || start || flush) !overwrite);
  pair_present: assert property (@(posedge clk) disable iff (!rst_n || start || flush) !missing);

endmodule

bind icu_row_pair icu_row_pair_chk #(.MAX_COLUMNS(MAX_COLUMNS)) u_row_pair_chk (.*);
