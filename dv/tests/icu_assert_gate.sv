module icu_assert_gate (
    input logic clk,
    input logic rst_n
);

  int reset_edges = 0;
  bit asserts_on = 1'b0;

  // flops hold random values until the first clock edge in reset, and a bound
  // copy of the clock can show a spurious edge at time 0, so assertions start
  // disabled and are enabled after the second edge with rst_n low
  initial $assertoff;

  always @(posedge clk) if (!rst_n && reset_edges < 2) reset_edges <= reset_edges + 1;

  always @(negedge clk) begin
    if (reset_edges == 2 && !asserts_on) begin
      asserts_on = 1'b1;
      $asserton;
    end
  end

endmodule
