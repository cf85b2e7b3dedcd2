`include "icu_defs.vh"

module icu_read_dma #(
    parameter SAMPLES_PER_CLOCK = 2,
    parameter SAMPLE_BITS = 16
) (
    input wire clk,
    input wire rst_n,

    // axi read address
    output wire [  `ICU_AXI_ID_BITS-1:0] m_axi_arid,
    output wire [`ICU_AXI_ADDR_BITS-1:0] m_axi_araddr,
    output wire [                   7:0] m_axi_arlen,
    output wire [                   2:0] m_axi_arsize,
    output wire [                   1:0] m_axi_arburst,
    output wire                          m_axi_arlock,
    output wire [                   3:0] m_axi_arcache,
    output wire [                   2:0] m_axi_arprot,
    output wire                          m_axi_arvalid,
    input  wire                          m_axi_arready,

    // axi read data
    input  wire [  `ICU_AXI_ID_BITS-1:0] m_axi_rid,
    input  wire [`ICU_AXI_DATA_BITS-1:0] m_axi_rdata,
    input  wire [                   1:0] m_axi_rresp,
    input  wire                          m_axi_rlast,
    input  wire                          m_axi_rvalid,
    output wire                          m_axi_rready,

    // descriptor fetch
    input  wire                          desc_cmd_valid,
    output wire                          desc_cmd_ready,
    input  wire [`ICU_AXI_ADDR_BITS-1:0] desc_cmd_addr,
    input  wire [                   5:0] desc_cmd_rows,
    input  wire [`ICU_AXI_ADDR_BITS-1:0] desc_cmd_stride,
    input  wire [                  15:0] desc_cmd_bytes,
    input  wire [                   1:0] desc_cmd_mode,
    input  wire [   `ICU_WIDTH_BITS-1:0] desc_cmd_width,
    output wire                          desc_data_valid,
    input  wire                          desc_data_ready,
    output wire [`ICU_AXI_DATA_BITS-1:0] desc_data,
    output wire                          desc_data_last,
    output wire                          desc_err,
    input  wire                          desc_flush,

    // source read for the forward transform
    input  wire                                     src_cmd_valid,
    output wire                                     src_cmd_ready,
    input  wire [           `ICU_AXI_ADDR_BITS-1:0] src_cmd_addr,
    input  wire [                              5:0] src_cmd_rows,
    input  wire [           `ICU_AXI_ADDR_BITS-1:0] src_cmd_stride,
    input  wire [                             15:0] src_cmd_bytes,
    input  wire [                              1:0] src_cmd_mode,
    input  wire [              `ICU_WIDTH_BITS-1:0] src_cmd_width,
    output wire                                     src_smp_valid,
    input  wire                                     src_smp_ready,
    output wire [SAMPLES_PER_CLOCK*SAMPLE_BITS-1:0] src_smp_data,
    output wire                                     src_smp_last,
    output wire                                     src_err,
    input  wire                                     src_flush,

    // stream read for the decoder
    input  wire                          strm_cmd_valid,
    output wire                          strm_cmd_ready,
    input  wire [`ICU_AXI_ADDR_BITS-1:0] strm_cmd_addr,
    input  wire [                   5:0] strm_cmd_rows,
    input  wire [`ICU_AXI_ADDR_BITS-1:0] strm_cmd_stride,
    input  wire [                  15:0] strm_cmd_bytes,
    input  wire [                   1:0] strm_cmd_mode,
    input  wire [   `ICU_WIDTH_BITS-1:0] strm_cmd_width,
    output wire                          strm_data_valid,
    input  wire                          strm_data_ready,
    output wire [`ICU_AXI_DATA_BITS-1:0] strm_data,
    output wire                          strm_data_last,
    output wire                          strm_err,
    input  wire                          strm_flush,

    // second source read for the quality monitor
    input  wire                                     chk_cmd_valid,
    output wire                                     chk_cmd_ready,
    input  wire [           `ICU_AXI_ADDR_BITS-1:0] chk_cmd_addr,
    input  wire [                              5:0] chk_cmd_rows,
    input  wire [           `ICU_AXI_ADDR_BITS-1:0] chk_cmd_stride,
    input  wire [                             15:0] chk_cmd_bytes,
    input  wire [                              1:0] chk_cmd_mode,
    input  wire [              `ICU_WIDTH_BITS-1:0] chk_cmd_width,
    output wire                                     chk_smp_valid,
    input  wire                                     chk_smp_ready,
    output wire [SAMPLES_PER_CLOCK*SAMPLE_BITS-1:0] chk_smp_data,
    output wire                                     chk_smp_last,
    output wire                                     chk_err,
    input  wire                                     chk_flush,

    // read burst that ended with a non-OKAY beat
    output wire burst_err,

    // no burst on the bus
    output wire idle
);

  localparam REQUESTERS = 4;
  localparam ROW_BEAT_BITS = 13;
  localparam LEN_BITS = 5;
  localparam BURST_COUNT_BITS = 5;
  localparam [BURST_COUNT_BITS-1:0] MAX_BURSTS = 16;
  localparam ID_DESC = 0;
  localparam ID_SRC = 1;
  localparam ID_STRM = 2;
  localparam ID_CHK = 3;

  // beat buffer depth per requester
  localparam DESC_DEPTH = 4;
  localparam SRC_DEPTH = 64;
  // Four stream bursts in flight let the decoder front end reach a later lane's part in time at a
  // 100-cycle read latency, which two did not.
  localparam STRM_DEPTH = 64;
  localparam CHK_DEPTH = 64;

  // command fields by requester
  wire [REQUESTERS-1:0] cmd_valid = {chk_cmd_valid, strm_cmd_valid, src_cmd_valid, desc_cmd_valid};
  wire [REQUESTERS-1:0] flush = {chk_flush, strm_flush, src_flush, desc_flush};
  wire [REQUESTERS*`ICU_AXI_ADDR_BITS-1:0] cmd_addr = {
    chk_cmd_addr, strm_cmd_addr, src_cmd_addr, desc_cmd_addr
  };
  wire [REQUESTERS*6-1:0] cmd_rows = {chk_cmd_rows, strm_cmd_rows, src_cmd_rows, desc_cmd_rows};
  wire [REQUESTERS*`ICU_AXI_ADDR_BITS-1:0] cmd_stride = {
    chk_cmd_stride, strm_cmd_stride, src_cmd_stride, desc_cmd_stride
  };
  wire [REQUESTERS*16-1:0] cmd_bytes = {
    chk_cmd_bytes, strm_cmd_bytes, src_cmd_bytes, desc_cmd_bytes
  };

  wire [REQUESTERS-1:0] cmd_ready;
  wire [REQUESTERS-1:0] start;
  wire [REQUESTERS-1:0] port_idle;
  wire [REQUESTERS-1:0] sink_idle;
  wire [REQUESTERS-1:0] req_valid;
  wire [REQUESTERS*`ICU_AXI_ADDR_BITS-1:0] req_addr;
  wire [REQUESTERS*LEN_BITS-1:0] req_len;
  wire [REQUESTERS-1:0] grant;
  wire [REQUESTERS-1:0] beat_valid;
  wire [REQUESTERS-1:0] buf_valid;
  wire [REQUESTERS-1:0] buf_ready;
  wire [REQUESTERS*`ICU_AXI_DATA_BITS-1:0] buf_data;
  wire [REQUESTERS-1:0] buf_err;
  wire [REQUESTERS*ROW_BEAT_BITS-1:0] row_beats;

  assign desc_cmd_ready = cmd_ready[ID_DESC];
  assign src_cmd_ready  = cmd_ready[ID_SRC];
  assign strm_cmd_ready = cmd_ready[ID_STRM];
  assign chk_cmd_ready  = cmd_ready[ID_CHK];

  // mode and width are fixed by the requester kind
  wire unused_fields = ^{desc_cmd_mode, desc_cmd_width, strm_cmd_mode, strm_cmd_width};

  // read data register
  reg r_valid_reg;
  reg [`ICU_AXI_ID_BITS-1:0] r_id_reg;
  reg [`ICU_AXI_DATA_BITS-1:0] r_data_reg;
  reg r_err_reg;
  reg r_last_reg;
  reg [REQUESTERS-1:0] burst_err_reg;
  reg rready_reg;

  // address register and burst count
  reg ar_valid_reg;
  reg [`ICU_AXI_ID_BITS-1:0] ar_id_reg;
  reg [`ICU_AXI_ADDR_BITS-1:0] ar_addr_reg;
  reg [LEN_BITS-1:0] ar_len_reg;
  reg [BURST_COUNT_BITS-1:0] bursts_reg;
  reg [1:0] rr_reg;

  wire r_transfer = m_axi_rvalid && m_axi_rready;
  wire r_done = r_transfer && m_axi_rlast;
  wire ar_free = !ar_valid_reg || m_axi_arready;
  wire issue_ok = ar_free && (bursts_reg != MAX_BURSTS);

  // per-requester ports
  genvar r;
  generate
    for (r = 0; r < REQUESTERS; r = r + 1) begin : g_port
      localparam DEPTH = (r == ID_DESC) ? DESC_DEPTH :
                         (r == ID_SRC) ? SRC_DEPTH :
                         (r == ID_STRM) ? STRM_DEPTH : CHK_DEPTH;
      localparam MAX_BEATS = (DEPTH < `ICU_AXI_MAX_BEATS) ? DEPTH : `ICU_AXI_MAX_BEATS;
      wire [15:0] bytes = cmd_bytes[r*16+:16];

      // beats per row, the last one partly used
      assign row_beats[r*ROW_BEAT_BITS+:ROW_BEAT_BITS] = {1'b0, bytes[15:4]} +
          {{(ROW_BEAT_BITS - 1) {1'b0}}, (bytes[3:0] != 4'd0)};

      assign cmd_ready[r] = rready_reg && port_idle[r] && sink_idle[r] && !flush[r];
      assign start[r] = cmd_valid[r] && cmd_ready[r];
      assign beat_valid[r] = r_valid_reg && (r_id_reg == r);

      icu_read_port #(
          .DEPTH        (DEPTH),
          .MAX_BEATS    (MAX_BEATS),
          .ROW_BEAT_BITS(ROW_BEAT_BITS),
          .LEN_BITS     (LEN_BITS)
      ) u_port (
          .clk          (clk),
          .rst_n        (rst_n),
          .flush        (flush[r]),
          .start        (start[r]),
          .cfg_addr     (cmd_addr[r*`ICU_AXI_ADDR_BITS+:`ICU_AXI_ADDR_BITS]),
          .cfg_rows     (cmd_rows[r*6+:6]),
          .cfg_stride   (cmd_stride[r*`ICU_AXI_ADDR_BITS+:`ICU_AXI_ADDR_BITS]),
          .cfg_row_beats(row_beats[r*ROW_BEAT_BITS+:ROW_BEAT_BITS]),
          .idle         (port_idle[r]),
          .req_valid    (req_valid[r]),
          .req_addr     (req_addr[r*`ICU_AXI_ADDR_BITS+:`ICU_AXI_ADDR_BITS]),
          .req_len      (req_len[r*LEN_BITS+:LEN_BITS]),
          .req_grant    (grant[r]),
          .in_valid     (beat_valid[r]),
          .in_data      (r_data_reg),
          .in_err       (r_err_reg),
          .out_valid    (buf_valid[r]),
          .out_ready    (buf_ready[r]),
          .out_data     (buf_data[r*`ICU_AXI_DATA_BITS+:`ICU_AXI_DATA_BITS]),
          .out_err      (buf_err[r])
      );
    end
  endgenerate

  // raw sinks
  icu_read_raw #(
      .ROW_BEAT_BITS(ROW_BEAT_BITS)
  ) u_desc_sink (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (desc_flush),
      .start        (start[ID_DESC]),
      .cfg_rows     (desc_cmd_rows),
      .cfg_row_beats(row_beats[ID_DESC*ROW_BEAT_BITS+:ROW_BEAT_BITS]),
      .idle         (sink_idle[ID_DESC]),
      .in_valid     (buf_valid[ID_DESC]),
      .in_ready     (buf_ready[ID_DESC]),
      .in_data      (buf_data[ID_DESC*`ICU_AXI_DATA_BITS+:`ICU_AXI_DATA_BITS]),
      .in_err       (buf_err[ID_DESC]),
      .data_valid   (desc_data_valid),
      .data_ready   (desc_data_ready),
      .data         (desc_data),
      .data_last    (desc_data_last),
      .err          (desc_err)
  );

  icu_read_raw #(
      .ROW_BEAT_BITS(ROW_BEAT_BITS)
  ) u_strm_sink (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (strm_flush),
      .start        (start[ID_STRM]),
      .cfg_rows     (strm_cmd_rows),
      .cfg_row_beats(row_beats[ID_STRM*ROW_BEAT_BITS+:ROW_BEAT_BITS]),
      .idle         (sink_idle[ID_STRM]),
      .in_valid     (buf_valid[ID_STRM]),
      .in_ready     (buf_ready[ID_STRM]),
      .in_data      (buf_data[ID_STRM*`ICU_AXI_DATA_BITS+:`ICU_AXI_DATA_BITS]),
      .in_err       (buf_err[ID_STRM]),
      .data_valid   (strm_data_valid),
      .data_ready   (strm_data_ready),
      .data         (strm_data),
      .data_last    (strm_data_last),
      .err          (strm_err)
  );

  // sample sinks
  icu_read_unpack #(
      .SAMPLES_PER_CLOCK(SAMPLES_PER_CLOCK),
      .SAMPLE_BITS      (SAMPLE_BITS),
      .ROW_BEAT_BITS    (ROW_BEAT_BITS)
  ) u_src_sink (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (src_flush),
      .start        (start[ID_SRC]),
      .cfg_mode     (src_cmd_mode),
      .cfg_width    (src_cmd_width),
      .cfg_rows     (src_cmd_rows),
      .cfg_row_beats(row_beats[ID_SRC*ROW_BEAT_BITS+:ROW_BEAT_BITS]),
      .idle         (sink_idle[ID_SRC]),
      .in_valid     (buf_valid[ID_SRC]),
      .in_ready     (buf_ready[ID_SRC]),
      .in_data      (buf_data[ID_SRC*`ICU_AXI_DATA_BITS+:`ICU_AXI_DATA_BITS]),
      .in_err       (buf_err[ID_SRC]),
      .smp_valid    (src_smp_valid),
      .smp_ready    (src_smp_ready),
      .smp_data     (src_smp_data),
      .smp_last     (src_smp_last),
      .err          (src_err)
  );

  icu_read_unpack #(
      .SAMPLES_PER_CLOCK(SAMPLES_PER_CLOCK),
      .SAMPLE_BITS      (SAMPLE_BITS),
      .ROW_BEAT_BITS    (ROW_BEAT_BITS)
  ) u_chk_sink (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (chk_flush),
      .start        (start[ID_CHK]),
      .cfg_mode     (chk_cmd_mode),
      .cfg_width    (chk_cmd_width),
      .cfg_rows     (chk_cmd_rows),
      .cfg_row_beats(row_beats[ID_CHK*ROW_BEAT_BITS+:ROW_BEAT_BITS]),
      .idle         (sink_idle[ID_CHK]),
      .in_valid     (buf_valid[ID_CHK]),
      .in_ready     (buf_ready[ID_CHK]),
      .in_data      (buf_data[ID_CHK*`ICU_AXI_DATA_BITS+:`ICU_AXI_DATA_BITS]),
      .in_err       (buf_err[ID_CHK]),
      .smp_valid    (chk_smp_valid),
      .smp_ready    (chk_smp_ready),
      .smp_data     (chk_smp_data),
      .smp_last     (chk_smp_last),
      .err          (chk_err)
  );

  // round-robin burst arbitration, starting after the last winner
  `include "icu_round_robin.vh"

  wire [1:0] pick_id = round_robin(req_valid, rr_reg, REQUESTERS);
  wire [REQUESTERS-1:0] pick = {{(REQUESTERS - 1) {1'b0}}, 1'b1} << pick_id;

  wire ar_load = issue_ok && (req_valid != {REQUESTERS{1'b0}});
  assign grant = ar_load ? pick : {REQUESTERS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg <= 1'b0;
      bursts_reg   <= {BURST_COUNT_BITS{1'b0}};
      rr_reg       <= 2'd0;
    end else begin
      if (ar_load) begin
        ar_valid_reg <= 1'b1;
        rr_reg       <= pick_id;
      end else if (m_axi_arready) begin
        ar_valid_reg <= 1'b0;
      end
      if (ar_load && !r_done) bursts_reg <= bursts_reg + 1'b1;
      else if (r_done && !ar_load) bursts_reg <= bursts_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (ar_load) begin
      ar_id_reg   <= {{(`ICU_AXI_ID_BITS - 2) {1'b0}}, pick_id};
      ar_addr_reg <= req_addr[pick_id*`ICU_AXI_ADDR_BITS+:`ICU_AXI_ADDR_BITS];
      ar_len_reg  <= req_len[pick_id*LEN_BITS+:LEN_BITS] - 1'b1;
    end
  end

  assign m_axi_arid    = ar_id_reg;
  assign m_axi_araddr  = ar_addr_reg;
  assign m_axi_arlen   = {{(8 - LEN_BITS) {1'b0}}, ar_len_reg};
  assign m_axi_arsize  = 3'd4;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_arvalid = ar_valid_reg;

  // read data: every beat has reserved room, so RREADY stays high out of reset, and
  // commands are taken only out of reset
  always @(posedge clk) begin
    if (!rst_n) begin
      rready_reg  <= 1'b0;
      r_valid_reg <= 1'b0;
    end else begin
      rready_reg  <= 1'b1;
      r_valid_reg <= r_transfer;
    end
  end

  always @(posedge clk) begin
    if (r_transfer) begin
      r_id_reg   <= m_axi_rid;
      r_data_reg <= m_axi_rdata;
      r_err_reg  <= (m_axi_rresp != 2'b00);
      r_last_reg <= m_axi_rlast;
    end
  end

  // error beats of each id's current burst
  wire [1:0] r_source = r_id_reg[1:0];
  wire r_burst_err = r_err_reg || burst_err_reg[r_source];

  always @(posedge clk) begin
    if (!rst_n) begin
      burst_err_reg <= {REQUESTERS{1'b0}};
    end else if (r_valid_reg) begin
      burst_err_reg[r_source] <= r_burst_err && !r_last_reg;
    end
  end

  assign burst_err = r_valid_reg && r_last_reg && r_burst_err;

  assign m_axi_rready = rready_reg;
  assign idle = (bursts_reg == {BURST_COUNT_BITS{1'b0}});

endmodule
