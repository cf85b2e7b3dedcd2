module icu_write_dma_chk (
    input wire clk,
    input wire rst_n,

    input wire [  3:0] m_axi_awid,
    input wire [ 31:0] m_axi_awaddr,
    input wire [  7:0] m_axi_awlen,
    input wire [  2:0] m_axi_awsize,
    input wire [  1:0] m_axi_awburst,
    input wire         m_axi_awvalid,
    input wire         m_axi_awready,
    input wire [127:0] m_axi_wdata,
    input wire [ 15:0] m_axi_wstrb,
    input wire         m_axi_wlast,
    input wire         m_axi_wvalid,
    input wire         m_axi_wready,
    input wire [  1:0] m_axi_bresp,
    input wire         m_axi_bvalid,
    input wire         m_axi_bready,

    input wire         strm_valid,
    input wire         strm_ready,
    input wire [127:0] strm_data,
    input wire         strm_last,
    input wire         strm_done,
    input wire         strm_err,
    input wire         rec_valid,
    input wire         rec_ready,
    input wire [ 31:0] rec_addr,
    input wire [255:0] rec_data,
    input wire         rec_done,
    input wire         rec_err,
    input wire         smp_cmd_valid,
    input wire         smp_cmd_ready,
    input wire [ 31:0] smp_cmd_addr,
    input wire [ 31:0] smp_cmd_stride,
    input wire [ 15:0] smp_cmd_bytes,
    input wire [  5:0] smp_cmd_rows,
    input wire         smp_valid,
    input wire         smp_ready,
    input wire [127:0] smp_data,
    input wire [ 15:0] smp_strb,
    input wire         smp_done,
    input wire         smp_err,
    input wire         smp_flush,
    input wire         smp_stop,

    input wire       aw_load,
    input wire [4:0] pick_len,
    input wire       queue_in_ready,
    input wire       skid_valid_reg,

    input wire burst_err,
    input wire idle
);

  // burst lengths in load order, for the address channel and to place WLAST
  reg [7:0] lengths_reg[0:31];
  reg [4:0] head_reg;
  reg [4:0] aw_head_reg;
  reg [4:0] tail_reg;
  reg [5:0] queued_reg;
  reg [7:0] beat_reg;
  reg [5:0] outstanding_reg;

  wire aw_transfer = m_axi_awvalid && m_axi_awready;
  wire w_transfer = m_axi_wvalid && m_axi_wready;
  wire w_end = w_transfer && m_axi_wlast;
  wire b_transfer = m_axi_bvalid && m_axi_bready;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg        <= 5'd0;
      aw_head_reg     <= 5'd0;
      tail_reg        <= 5'd0;
      queued_reg      <= 6'd0;
      beat_reg        <= 8'd0;
      outstanding_reg <= 6'd0;
    end else begin
      if (aw_load) begin
        lengths_reg[tail_reg] <= {3'd0, pick_len} - 8'd1;
        tail_reg <= tail_reg + 5'd1;
      end
      if (aw_transfer) aw_head_reg <= aw_head_reg + 5'd1;
      if (w_end) head_reg <= head_reg + 5'd1;
      queued_reg <= queued_reg + aw_load - w_end;
      if (w_transfer) beat_reg <= m_axi_wlast ? 8'd0 : beat_reg + 8'd1;
      outstanding_reg <= outstanding_reg + aw_transfer - b_transfer;
    end
  end

  // address channel, in load order
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
                   $stable(m_axi_awaddr) && $stable(m_axi_awlen) && $stable(m_axi_awid));
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awlen < 8'd16);
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid |-> {1'b0, m_axi_awaddr[11:0]} + {1'b0, m_axi_awlen, 4'd0} < 13'h1000);
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid |-> m_axi_awaddr[3:0] == 4'd0 && m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01);
  assert property (@(posedge clk) disable iff (!rst_n) aw_load |-> pick_len != 5'd0 && pick_len <= 5'd16);
  assert property (@(posedge clk) disable iff (!rst_n)
                   aw_transfer |-> aw_head_reg != tail_reg && m_axi_awlen == lengths_reg[aw_head_reg]);
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_reg <= 6'd16);
  assert property (@(posedge clk) disable iff (!rst_n) aw_load |-> queue_in_ready);
  assert property (@(posedge clk) disable iff (!rst_n) idle == (outstanding_reg == 6'd0 && !m_axi_awvalid));

  // data channel: loaded bursts in order, whatever AWREADY does, stable while stalled, last on the last beat
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
                   $stable(m_axi_wdata) && $stable(m_axi_wstrb) && $stable(m_axi_wlast));
  assert property (@(posedge clk) disable iff (!rst_n) w_transfer |-> queued_reg != 6'd0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   w_transfer |-> m_axi_wlast == (beat_reg == lengths_reg[head_reg]));

  // a beat waits in the skid register only behind a stalled beat
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_reg |-> m_axi_wvalid);
  assert property (@(posedge clk) disable iff (!rst_n)
                   skid_valid_reg |-> $past(m_axi_wvalid && !m_axi_wready));

  // responses
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_reg != 6'd0 |-> m_axi_bready);
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> outstanding_reg != 6'd0);
  assert property (@(posedge clk) disable iff (!rst_n) b_transfer && m_axi_bresp != 2'b00 |=> burst_err);
  assert property (@(posedge clk) disable iff (!rst_n) burst_err |-> $past(b_transfer && m_axi_bresp != 2'b00));
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready);

  // requester handshakes, none taken in reset
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |->
                   !strm_ready && !rec_ready && !smp_cmd_ready && !smp_ready);
  assert property (@(posedge clk) disable iff (!rst_n)
                   strm_valid && !strm_ready |=> strm_valid && $stable(strm_data) && $stable(strm_last));
  assert property (@(posedge clk) disable iff (!rst_n)
                   rec_valid && !rec_ready |=> rec_valid && $stable(rec_addr) && $stable(rec_data));
  assert property (@(posedge clk) disable iff (!rst_n)
                   smp_cmd_valid && !smp_cmd_ready && !smp_flush |=> smp_flush || (smp_cmd_valid &&
                   $stable(smp_cmd_addr) && $stable(smp_cmd_stride) && $stable(smp_cmd_bytes) &&
                   $stable(smp_cmd_rows)));
  assert property (@(posedge clk) disable iff (!rst_n)
                   smp_valid && !smp_ready && !smp_flush && !smp_stop |=>
                   smp_flush || smp_stop || (smp_valid && $stable(smp_data) && $stable(smp_strb)));
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> rec_addr[3:0] == 4'd0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   smp_cmd_valid |-> smp_cmd_addr[3:0] == 4'd0 && smp_cmd_stride[3:0] == 4'd0 &&
                   smp_cmd_rows != 6'd0 && smp_cmd_bytes != 16'd0);
  assert property (@(posedge clk) disable iff (!rst_n) strm_err |-> strm_done);
  assert property (@(posedge clk) disable iff (!rst_n) rec_err |-> rec_done);
  assert property (@(posedge clk) disable iff (!rst_n) smp_err |-> smp_done);

endmodule

bind icu_write_dma icu_write_dma_chk u_write_dma_chk (.*);
