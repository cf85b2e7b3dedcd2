`timescale 1ns / 1ps
`include "icu_defs.vh"

module icu_gate_reset_tb;

  localparam HALF_PERIOD = 1.04;
  localparam RESET_CYCLES = 16;
  localparam IDLE_CYCLES = 400;
  localparam LATER_CYCLES = 200;
  localparam ID_OFFSET = 12'h000;
  localparam INT_ENABLE_OFFSET = 12'h01c;
  localparam UNMAPPED_OFFSET = 12'h800;
  localparam ID_VALUE = 32'h49435531;
  localparam INT_ALL = 32'h0000003f;

  reg clk;
  reg rst_n;

  reg s_apb_psel;
  reg s_apb_penable;
  reg s_apb_pwrite;
  reg [`ICU_APB_ADDR_BITS-1:0] s_apb_paddr;
  reg [31:0] s_apb_pwdata;
  reg [3:0] s_apb_pstrb;
  wire [31:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;

  wire [`ICU_AXI_ID_BITS-1:0] m_axi_arid;
  wire [`ICU_AXI_ADDR_BITS-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arlock;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire [`ICU_AXI_ID_BITS-1:0] m_axi_awid;
  wire [`ICU_AXI_ADDR_BITS-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awlock;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_awvalid;
  wire [`ICU_AXI_DATA_BITS-1:0] m_axi_wdata;
  wire [`ICU_AXI_STRB_BITS-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire irq;

  icu_top u_top (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (3'd0),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b1),
      .m_axi_rid    ({`ICU_AXI_ID_BITS{1'b0}}),
      .m_axi_rdata  ({`ICU_AXI_DATA_BITS{1'b0}}),
      .m_axi_rresp  (2'd0),
      .m_axi_rlast  (1'b0),
      .m_axi_rvalid (1'b0),
      .m_axi_rready (m_axi_rready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b1),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (1'b1),
      .m_axi_bid    ({`ICU_AXI_ID_BITS{1'b0}}),
      .m_axi_bresp  (2'd0),
      .m_axi_bvalid (1'b0),
      .m_axi_bready (m_axi_bready),
      .irq          (irq)
  );

  // control outputs
  wire [7:0] control = {
    m_axi_arvalid, m_axi_rready, m_axi_awvalid, m_axi_wvalid, m_axi_bready, s_apb_pready, s_apb_pslverr, irq
  };

  integer checked_cycles;
  integer failures;
  integer reset_cycle;
  integer last_unknown_reset_cycle;
  reg checking;

  // Outputs are sampled at the falling edge. The cell models update in the active region at the rising edge,
  // so a sample there would race with them.
  // the last cycle in reset with an unknown control output, which shows that the netlist started from X
  always @(negedge clk) begin
    if (!rst_n) begin
      reset_cycle = reset_cycle + 1;
      if (^control === 1'bx) last_unknown_reset_cycle = reset_cycle;
    end
  end

  always @(negedge clk) begin
    if (checking) begin
      checked_cycles = checked_cycles + 1;
      if (^control === 1'bx) begin
        failures = failures + 1;
        if (failures <= 20)
          $display("cycle %0d after reset: arvalid %b rready %b awvalid %b wvalid %b bready %b pready %b pslverr %b irq %b",
                   checked_cycles, m_axi_arvalid, m_axi_rready, m_axi_awvalid, m_axi_wvalid, m_axi_bready,
                   s_apb_pready, s_apb_pslverr, irq);
      end
    end
  end

  always #(HALF_PERIOD) clk = ~clk;

  // one APB transfer, driven just after a rising edge
  task apb_access;
    input write;
    input [`ICU_APB_ADDR_BITS-1:0] offset;
    input [31:0] wdata;
    output [31:0] rdata;
    output error;
    integer waited;
    begin
      @(posedge clk);
      #0.1;
      s_apb_psel = 1'b1;
      s_apb_pwrite = write;
      s_apb_paddr = offset;
      s_apb_pwdata = wdata;
      s_apb_pstrb = write ? 4'hf : 4'h0;
      @(posedge clk);
      #0.1;
      s_apb_penable = 1'b1;
      waited = 0;
      @(negedge clk);
      while (s_apb_pready !== 1'b1 && waited < 16) begin
        waited = waited + 1;
        @(negedge clk);
      end
      if (s_apb_pready !== 1'b1) begin
        failures = failures + 1;
        $display("APB access to 0x%03x: PREADY %b after %0d wait cycles", offset, s_apb_pready, waited);
      end
      rdata = s_apb_prdata;
      error = s_apb_pslverr;
      @(posedge clk);
      #0.1;
      s_apb_psel = 1'b0;
      s_apb_penable = 1'b0;
      s_apb_pwrite = 1'b0;
      s_apb_paddr = 0;
      s_apb_pwdata = 0;
      s_apb_pstrb = 4'h0;
    end
  endtask

  task expect_read;
    input [`ICU_APB_ADDR_BITS-1:0] offset;
    input [31:0] value;
    input error_expected;
    reg [31:0] rdata;
    reg error;
    begin
      apb_access(1'b0, offset, 32'd0, rdata, error);
      if (rdata !== value || error !== error_expected) begin
        failures = failures + 1;
        $display("APB read of 0x%03x: data %h PSLVERR %b, expected %h and %b", offset, rdata, error, value,
                 error_expected);
      end
    end
  endtask

  reg [31:0] unused_rdata;
  reg write_error;

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = 0;
    s_apb_pwdata = 0;
    s_apb_pstrb = 4'h0;
    checked_cycles = 0;
    failures = 0;
    reset_cycle = 0;
    last_unknown_reset_cycle = 0;
    checking = 1'b0;

    repeat (RESET_CYCLES) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    checking = 1'b1;
    if (last_unknown_reset_cycle == 0) begin
      failures = failures + 1;
      $display("no control output was unknown in reset, so the netlist did not start from X");
    end

    // idle, then a short register access, then idle again
    repeat (IDLE_CYCLES) @(posedge clk);
    expect_read(ID_OFFSET, ID_VALUE, 1'b0);
    apb_access(1'b1, INT_ENABLE_OFFSET, INT_ALL, unused_rdata, write_error);
    if (write_error !== 1'b0) begin
      failures = failures + 1;
      $display("APB write of INT_ENABLE: PSLVERR %b", write_error);
    end
    expect_read(INT_ENABLE_OFFSET, INT_ALL, 1'b0);
    expect_read(UNMAPPED_OFFSET, 32'd0, 1'b1);
    repeat (LATER_CYCLES) @(posedge clk);
    @(negedge clk);

    if (failures == 0)
      $display("reset check: PASS (%0d cycles after reset, control outputs known from reset cycle %0d of %0d)",
               checked_cycles, last_unknown_reset_cycle + 1, RESET_CYCLES);
    else $display("reset check: FAIL (%0d failures in %0d cycles after reset)", failures, checked_cycles);
    $finish;
  end

endmodule
