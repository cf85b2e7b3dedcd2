`include "icu_defs.vh"

module icu_read_dma_chk #(
    parameter SAMPLES_PER_CLOCK = 2,
    parameter SAMPLE_BITS = 16
) (
    input wire clk,
    input wire rst_n,

    input wire [ 3:0] m_axi_arid,
    input wire [31:0] m_axi_araddr,
    input wire [ 7:0] m_axi_arlen,
    input wire [ 2:0] m_axi_arsize,
    input wire [ 1:0] m_axi_arburst,
    input wire        m_axi_arvalid,
    input wire        m_axi_arready,
    input wire [ 3:0] m_axi_rid,
    input wire [ 1:0] m_axi_rresp,
    input wire        m_axi_rlast,
    input wire        m_axi_rvalid,
    input wire        m_axi_rready,

    input wire         desc_cmd_valid,
    input wire         desc_cmd_ready,
    input wire [ 31:0] desc_cmd_addr,
    input wire [  5:0] desc_cmd_rows,
    input wire [ 31:0] desc_cmd_stride,
    input wire [ 15:0] desc_cmd_bytes,
    input wire         desc_data_valid,
    input wire         desc_data_ready,
    input wire [127:0] desc_data,
    input wire         desc_data_last,
    input wire         desc_err,
    input wire         desc_flush,

    input wire                                     src_cmd_valid,
    input wire                                     src_cmd_ready,
    input wire [                             31:0] src_cmd_addr,
    input wire [                              5:0] src_cmd_rows,
    input wire [                             31:0] src_cmd_stride,
    input wire [                             15:0] src_cmd_bytes,
    input wire [                              1:0] src_cmd_mode,
    input wire [                             11:0] src_cmd_width,
    input wire                                     src_smp_valid,
    input wire                                     src_smp_ready,
    input wire [SAMPLES_PER_CLOCK*SAMPLE_BITS-1:0] src_smp_data,
    input wire                                     src_smp_last,
    input wire                                     src_err,
    input wire                                     src_flush,

    input wire         strm_cmd_valid,
    input wire         strm_cmd_ready,
    input wire [ 31:0] strm_cmd_addr,
    input wire [  5:0] strm_cmd_rows,
    input wire [ 31:0] strm_cmd_stride,
    input wire [ 15:0] strm_cmd_bytes,
    input wire         strm_data_valid,
    input wire         strm_data_ready,
    input wire [127:0] strm_data,
    input wire         strm_data_last,
    input wire         strm_err,
    input wire         strm_flush,

    input wire                                     chk_cmd_valid,
    input wire                                     chk_cmd_ready,
    input wire [                             31:0] chk_cmd_addr,
    input wire [                              5:0] chk_cmd_rows,
    input wire [                             31:0] chk_cmd_stride,
    input wire [                             15:0] chk_cmd_bytes,
    input wire [                              1:0] chk_cmd_mode,
    input wire [                             11:0] chk_cmd_width,
    input wire                                     chk_smp_valid,
    input wire                                     chk_smp_ready,
    input wire [SAMPLES_PER_CLOCK*SAMPLE_BITS-1:0] chk_smp_data,
    input wire                                     chk_smp_last,
    input wire                                     chk_err,
    input wire                                     chk_flush,

    input wire burst_err,
    input wire idle
);


  // outstanding bursts and error beats of each id's current burst, seen at the port
  reg [5:0] outstanding_reg;
  reg [3:0] error_seen_reg;
  wire ar_transfer = m_axi_arvalid && m_axi_arready;
  wire r_transfer = m_axi_rvalid && m_axi_rready;
  wire r_done = r_transfer && m_axi_rlast;
  wire r_error = m_axi_rresp != 2'b00 || error_seen_reg[m_axi_rid[1:0]];

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= 6'd0;
      error_seen_reg  <= 4'd0;
    end else begin
      outstanding_reg <= outstanding_reg + ar_transfer - r_done;
      if (r_transfer) error_seen_reg[m_axi_rid[1:0]] <= r_error && !m_axi_rlast;
    end
  end

  // address channel
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
                   $stable(m_axi_araddr) && $stable(m_axi_arlen) && $stable(m_axi_arid));
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arlen < 8'd16);
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid |-> {1'b0, m_axi_araddr[11:0]} + {1'b0, m_axi_arlen, 4'd0} < 13'h1000);
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid |-> m_axi_araddr[3:0] == 4'd0 && m_axi_arsize == 3'd4 && m_axi_arburst == 2'b01);
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_reg <= 6'd16);
  assert property (@(posedge clk) disable iff (!rst_n) idle == (outstanding_reg == 6'd0 && !m_axi_arvalid));

  // read data: never stalled while a burst is outstanding
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_reg != 6'd0 |-> m_axi_rready);
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> outstanding_reg != 6'd0);
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> m_axi_rid[3:2] == 2'd0);

  // one error event per burst with a non-OKAY beat, in the clock after its last beat
  assert property (@(posedge clk) disable iff (!rst_n) r_done && r_error |=> burst_err);
  assert property (@(posedge clk) disable iff (!rst_n) burst_err |-> $past(r_done && r_error));
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> !m_axi_arvalid && !m_axi_rready);
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |->
                   !desc_cmd_ready && !src_cmd_ready && !strm_cmd_ready && !chk_cmd_ready &&
                   !desc_data_valid && !src_smp_valid && !strm_data_valid && !chk_smp_valid);

  // commands: held until accepted unless flushed, and well formed
  `define ICU_CMD_CHECKS(name) \
  assert property (@(posedge clk) disable iff (!rst_n) \
                   name``_cmd_valid && !name``_cmd_ready && !name``_flush |=> name``_cmd_valid || name``_flush); \
  assert property (@(posedge clk) disable iff (!rst_n) \
                   name``_cmd_valid && !name``_cmd_ready && !name``_flush ##1 name``_cmd_valid |-> \
                   $stable(name``_cmd_addr) && $stable(name``_cmd_rows) && $stable(name``_cmd_stride) && \
                   $stable(name``_cmd_bytes)); \
  assert property (@(posedge clk) disable iff (!rst_n) \
                   name``_cmd_valid |-> name``_cmd_rows >= 6'd1 && name``_cmd_rows <= 6'd32 && \
                   name``_cmd_bytes != 16'd0 && name``_cmd_addr[3:0] == 4'd0 && name``_cmd_stride[3:0] == 4'd0);

  `ICU_CMD_CHECKS(desc)
  `ICU_CMD_CHECKS(src)
  `ICU_CMD_CHECKS(strm)
  `ICU_CMD_CHECKS(chk)

  // sample commands: row bytes follow width and packing
  assert property (@(posedge clk) disable iff (!rst_n)
                   src_cmd_valid |->
                   (src_cmd_mode == `ICU_RD_MODE_16 && src_cmd_bytes == {3'd0, src_cmd_width, 1'b0}) ||
                   (src_cmd_mode == `ICU_RD_MODE_12 &&
                    src_cmd_bytes == {4'd0, src_cmd_width} + {5'd0, src_cmd_width[11:1]}));
  assert property (@(posedge clk) disable iff (!rst_n)
                   chk_cmd_valid |->
                   (chk_cmd_mode == `ICU_RD_MODE_16 && chk_cmd_bytes == {3'd0, chk_cmd_width, 1'b0}) ||
                   (chk_cmd_mode == `ICU_RD_MODE_12 &&
                    chk_cmd_bytes == {4'd0, chk_cmd_width} + {5'd0, chk_cmd_width[11:1]}));
  assert property (@(posedge clk) disable iff (!rst_n)
                   src_cmd_valid |-> src_cmd_width[3:0] == 4'd0 && src_cmd_width != 12'd0);
  assert property (@(posedge clk) disable iff (!rst_n)
                   src_cmd_valid |-> SAMPLE_BITS == 16 || src_cmd_mode != `ICU_RD_MODE_16);
  assert property (@(posedge clk) disable iff (!rst_n)
                   chk_cmd_valid |-> SAMPLE_BITS == 16 || chk_cmd_mode != `ICU_RD_MODE_16);
  assert property (@(posedge clk) disable iff (!rst_n)
                   chk_cmd_valid |-> chk_cmd_width[3:0] == 4'd0 && chk_cmd_width != 12'd0);

  // outputs: held until taken unless flushed
  `define ICU_OUT_CHECKS(valid, ready, payload, last, err, flush) \
  assert property (@(posedge clk) disable iff (!rst_n) \
                   valid && !ready && !flush |=> valid && $stable(payload) && $stable(last)); \
  assert property (@(posedge clk) disable iff (!rst_n) err |-> valid && ready && last);

  `ICU_OUT_CHECKS(desc_data_valid, desc_data_ready, desc_data, desc_data_last, desc_err, desc_flush)
  `ICU_OUT_CHECKS(strm_data_valid, strm_data_ready, strm_data, strm_data_last, strm_err, strm_flush)
  `ICU_OUT_CHECKS(src_smp_valid, src_smp_ready, src_smp_data, src_smp_last, src_err, src_flush)
  `ICU_OUT_CHECKS(chk_smp_valid, chk_smp_ready, chk_smp_data, chk_smp_last, chk_err, chk_flush)

  `undef ICU_CMD_CHECKS
  `undef ICU_OUT_CHECKS

endmodule

bind icu_read_dma icu_read_dma_chk #(
    .SAMPLES_PER_CLOCK(SAMPLES_PER_CLOCK),
    .SAMPLE_BITS      (SAMPLE_BITS)
) u_read_dma_chk (.*);
