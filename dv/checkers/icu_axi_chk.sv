module icu_axi_chk (
    input wire clk,
    input wire rst_n,

    input wire [ 3:0] m_axi_arid,
    input wire [31:0] m_axi_araddr,
    input wire [ 7:0] m_axi_arlen,
    input wire [ 2:0] m_axi_arsize,
    input wire [ 1:0] m_axi_arburst,
    input wire        m_axi_arlock,
    input wire [ 3:0] m_axi_arcache,
    input wire [ 2:0] m_axi_arprot,
    input wire        m_axi_arvalid,
    input wire        m_axi_arready,
    input wire [ 1:0] m_axi_rresp,
    input wire        m_axi_rlast,
    input wire        m_axi_rvalid,
    input wire        m_axi_rready,

    input wire [  3:0] m_axi_awid,
    input wire [ 31:0] m_axi_awaddr,
    input wire [  7:0] m_axi_awlen,
    input wire [  2:0] m_axi_awsize,
    input wire [  1:0] m_axi_awburst,
    input wire         m_axi_awlock,
    input wire [  3:0] m_axi_awcache,
    input wire [  2:0] m_axi_awprot,
    input wire         m_axi_awvalid,
    input wire         m_axi_awready,
    input wire [127:0] m_axi_wdata,
    input wire [ 15:0] m_axi_wstrb,
    input wire         m_axi_wlast,
    input wire         m_axi_wvalid,
    input wire         m_axi_wready,
    input wire [  1:0] m_axi_bresp,
    input wire         m_axi_bvalid,
    input wire         m_axi_bready
);

  // outstanding reads and writes, and write burst lengths in address order
  reg [5:0] reads_reg;
  reg [5:0] writes_reg;
  reg [7:0] lengths_reg[0:31];
  reg [4:0] head_reg;
  reg [4:0] tail_reg;
  reg signed [6:0] queued_reg;
  reg [7:0] beat_reg;

  wire ar_transfer = m_axi_arvalid && m_axi_arready;
  wire r_end = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  wire aw_transfer = m_axi_awvalid && m_axi_awready;
  wire w_transfer = m_axi_wvalid && m_axi_wready;
  wire w_end = w_transfer && m_axi_wlast;
  wire b_transfer = m_axi_bvalid && m_axi_bready;
  wire [56:0] ar_payload = {
    m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arlock, m_axi_arcache, m_axi_arprot
  };
  wire [56:0] aw_payload = {
    m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awlock, m_axi_awcache, m_axi_awprot
  };
  wire [144:0] w_payload = {m_axi_wdata, m_axi_wstrb, m_axi_wlast};

  always @(posedge clk) begin
    if (!rst_n) begin
      reads_reg  <= 6'd0;
      writes_reg <= 6'd0;
      head_reg   <= 5'd0;
      tail_reg   <= 5'd0;
      queued_reg <= 7'sd0;
      beat_reg   <= 8'd0;
    end else begin
      reads_reg  <= reads_reg + ar_transfer - r_end;
      writes_reg <= writes_reg + aw_transfer - b_transfer;
      if (aw_transfer) begin
        lengths_reg[tail_reg] <= m_axi_awlen;
        tail_reg <= tail_reg + 5'd1;
      end
      if (w_end) head_reg <= head_reg + 5'd1;
      queued_reg <= queued_reg + $signed({6'd0, aw_transfer}) - $signed({6'd0, w_end});
      if (w_transfer) beat_reg <= m_axi_wlast ? 8'd0 : beat_reg + 8'd1;
    end
  end

  // read address: held until accepted, at most 16 beats, inside one 4 KB page
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(ar_payload));
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arlen < 8'd16);
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid |-> {1'b0, m_axi_araddr[11:0]} + {1'b0, m_axi_arlen, 4'd0} < 13'h1000);
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid |-> m_axi_araddr[3:0] == 4'd0 && m_axi_arsize == 3'd4 && m_axi_arburst == 2'b01);

  // read data is never refused while a read is outstanding
  assert property (@(posedge clk) disable iff (!rst_n) reads_reg != 6'd0 |-> m_axi_rready);
  assert property (@(posedge clk) disable iff (!rst_n) reads_reg <= 6'd16);

  // write address
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(aw_payload));
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awlen < 8'd16);
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid |-> {1'b0, m_axi_awaddr[11:0]} + {1'b0, m_axi_awlen, 4'd0} < 13'h1000);
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid |-> m_axi_awaddr[3:0] == 4'd0 && m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01);
  assert property (@(posedge clk) disable iff (!rst_n) writes_reg <= 6'd16);

  // write data: held while stalled, never ahead of its address, WLAST on the last beat
  // A burst's data may end while its address still waits for AWREADY, so queued_reg can reach -1 and the
  // length is then taken from the address channel.
  wire [7:0] w_length = (queued_reg > 7'sd0) ? lengths_reg[head_reg] : m_axi_awlen;

  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(w_payload));
  assert property (@(posedge clk) disable iff (!rst_n)
                   w_transfer |-> queued_reg > 7'sd0 || (queued_reg == 7'sd0 && m_axi_awvalid));
  assert property (@(posedge clk) disable iff (!rst_n) w_transfer |-> m_axi_wlast == (beat_reg == w_length));

  // write responses only for issued bursts
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> writes_reg != 6'd0);
  assert property (@(posedge clk) disable iff (!rst_n) writes_reg != 6'd0 |-> m_axi_bready);

  // quiet in reset
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |->
                   !m_axi_arvalid && !m_axi_rready && !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready);

  // response kinds on both channels
  covergroup response_cg with function sample (bit is_write, logic [1:0] resp);
    channel: coverpoint is_write {bins read = {1'b0}; bins write = {1'b1};}
    response: coverpoint resp {bins okay = {2'b00}; bins slverr = {2'b10}; bins decerr = {2'b11};}
    channel_x_response: cross channel, response;
  endgroup

  response_cg response_cov = new();

  always @(posedge clk) begin
    if (rst_n && m_axi_rvalid && m_axi_rready && m_axi_rlast) response_cov.sample(1'b0, m_axi_rresp);
    if (rst_n && m_axi_bvalid && m_axi_bready) response_cov.sample(1'b1, m_axi_bresp);
  end

endmodule

bind icu_top icu_axi_chk u_axi_chk (.*);
