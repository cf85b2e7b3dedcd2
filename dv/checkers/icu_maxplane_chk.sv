module icu_maxplane_chk #(
    parameter MAX_COLUMNS = 2048
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [3:1] child_re,
    input logic [3:1] child_we,
    input logic [$clog2(MAX_COLUMNS)-1:0] read_addr,
    input logic [$clog2(MAX_COLUMNS)-1:0] child_write_addr,
    input logic pairing_en,
    input logic pairing_we,
    input logic [$clog2(MAX_COLUMNS)-1:0] pairing_addr
);

  // child maxima: written once by the children, read once by the parent, in that order
  logic [MAX_COLUMNS-1:0] child_pending[1:3];
  logic [MAX_COLUMNS-1:0] pairing_pending;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int band = 1; band < 4; band++) child_pending[band] <= '0;
      pairing_pending <= '0;
    end else begin
      for (int band = 1; band < 4; band++) begin
        if (child_re[band]) child_pending[band][read_addr] <= 1'b0;
        if (child_we[band]) child_pending[band][child_write_addr] <= 1'b1;
      end
      if (pairing_en) pairing_pending[pairing_addr] <= pairing_we;
    end
  end

  logic child_overwrite;
  logic child_missing;

  always_comb begin
    child_overwrite = 1'b0;
    child_missing = 1'b0;
    for (int band = 1; band < 4; band++) begin
      if (child_we[band] && child_pending[band][child_write_addr]) child_overwrite = 1'b1;
      if (child_re[band] && !child_pending[band][read_addr]) child_missing = 1'b1;
    end
  end

  // a parent before its children, within seven cycles of them, or more than the ring's rows behind
  children_before_parent: assert property (@(posedge clk) disable iff (!rst_n || flush) !child_missing);
  child_not_overwritten: assert property (@(posedge clk) disable iff (!rst_n || flush) !child_overwrite);
  pairing_not_overwritten: assert property (@(posedge clk) disable iff (!rst_n || flush)
      pairing_en && pairing_we |-> !pairing_pending[pairing_addr]);
  pairing_present: assert property (@(posedge clk) disable iff (!rst_n || flush)
      pairing_en && !pairing_we |-> pairing_pending[pairing_addr]);

endmodule

bind icu_maxplane icu_maxplane_chk #(.MAX_COLUMNS(MAX_COLUMNS)) u_maxplane_chk (.*);
