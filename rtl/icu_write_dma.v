`include "icu_defs.vh"

module icu_write_dma (
    input wire clk,
    input wire rst_n,

    // axi write address
    output wire [  `ICU_AXI_ID_BITS-1:0] m_axi_awid,
    output wire [`ICU_AXI_ADDR_BITS-1:0] m_axi_awaddr,
    output wire [                   7:0] m_axi_awlen,
    output wire [                   2:0] m_axi_awsize,
    output wire [                   1:0] m_axi_awburst,
    output wire                          m_axi_awlock,
    output wire [                   3:0] m_axi_awcache,
    output wire [                   2:0] m_axi_awprot,
    output wire                          m_axi_awvalid,
    input  wire                          m_axi_awready,

    // axi write data
    output wire [`ICU_AXI_DATA_BITS-1:0] m_axi_wdata,
    output wire [`ICU_AXI_STRB_BITS-1:0] m_axi_wstrb,
    output wire                          m_axi_wlast,
    output wire                          m_axi_wvalid,
    input  wire                          m_axi_wready,

    // axi write response
    input  wire [`ICU_AXI_ID_BITS-1:0] m_axi_bid,
    input  wire [                 1:0] m_axi_bresp,
    input  wire                        m_axi_bvalid,
    output wire                        m_axi_bready,

    // output ring
    input  wire [`ICU_AXI_ADDR_BITS-1:0] out_base,
    input  wire [`ICU_AXI_ADDR_BITS-1:0] out_size,
    input  wire [`ICU_AXI_ADDR_BITS-1:0] out_rptr,
    input  wire                          out_clear,
    input  wire                          out_commit,
    input  wire [`ICU_AXI_ADDR_BITS-1:0] out_commit_ptr,
    output wire [`ICU_AXI_ADDR_BITS-1:0] out_wptr,

    // stream into the ring
    input  wire                          strm_begin,
    input  wire                          strm_valid,
    output wire                          strm_ready,
    input  wire [`ICU_AXI_DATA_BITS-1:0] strm_data,
    input  wire                          strm_last,
    output wire                          strm_done,
    output wire                          strm_err,
    output wire [`ICU_AXI_ADDR_BITS-1:0] strm_offset,
    input  wire                          strm_rollback,

    // completion record
    input  wire                            rec_valid,
    output wire                            rec_ready,
    input  wire [  `ICU_AXI_ADDR_BITS-1:0] rec_addr,
    input  wire [2*`ICU_AXI_DATA_BITS-1:0] rec_data,
    output wire                            rec_done,
    output wire                            rec_err,

    // decoded samples
    input  wire                          smp_cmd_valid,
    output wire                          smp_cmd_ready,
    input  wire [`ICU_AXI_ADDR_BITS-1:0] smp_cmd_addr,
    input  wire [`ICU_AXI_ADDR_BITS-1:0] smp_cmd_stride,
    input  wire [                  15:0] smp_cmd_bytes,
    input  wire [                   5:0] smp_cmd_rows,
    input  wire                          smp_valid,
    output wire                          smp_ready,
    input  wire [`ICU_AXI_DATA_BITS-1:0] smp_data,
    input  wire [`ICU_AXI_STRB_BITS-1:0] smp_strb,
    output wire                          smp_done,
    output wire                          smp_err,
    input  wire                          smp_flush,
    input  wire                          smp_stop,

    // write burst answered with a non-OKAY response
    output wire burst_err,

    // no burst on the bus
    output wire idle
);

  localparam SOURCES = 3;
  localparam ID_STRM = 0;
  localparam ID_REC = 1;
  localparam ID_SMP = 2;
  localparam LEN_BITS = 5;
  localparam BURST_COUNT_BITS = 5;
  localparam [BURST_COUNT_BITS-1:0] MAX_BURSTS = 16;
  localparam STRM_DEPTH = 32;
  localparam SMP_DEPTH = 32;
  localparam QUEUE_BITS = 2 + LEN_BITS;
  localparam DATA_BITS = `ICU_AXI_DATA_BITS;
  localparam STRB_BITS = `ICU_AXI_STRB_BITS;
  localparam ADDR_BITS = `ICU_AXI_ADDR_BITS;

  wire [SOURCES-1:0] req_valid;
  wire [SOURCES*ADDR_BITS-1:0] req_addr;
  wire [SOURCES*LEN_BITS-1:0] req_len;
  wire [SOURCES-1:0] grant;
  wire [SOURCES-1:0] pop;
  wire [SOURCES-1:0] resp_valid;
  wire [DATA_BITS-1:0] strm_pop_data;
  wire [DATA_BITS-1:0] smp_pop_data;
  wire [STRB_BITS-1:0] smp_pop_strb;

  // response register
  reg b_valid_reg;
  reg [1:0] b_source_reg;
  reg b_err_reg;
  reg bready_reg;
  wire strm_ready_ring;
  wire smp_cmd_ready_rows;
  wire smp_ready_rows;

  always @(posedge clk) begin
    if (!rst_n) begin
      bready_reg  <= 1'b0;
      b_valid_reg <= 1'b0;
    end else begin
      bready_reg  <= 1'b1;
      b_valid_reg <= m_axi_bvalid && m_axi_bready;
    end
  end

  always @(posedge clk) begin
    if (m_axi_bvalid && m_axi_bready) begin
      b_source_reg <= m_axi_bid[1:0];
      b_err_reg    <= (m_axi_bresp != 2'b00);
    end
  end

  assign m_axi_bready = bready_reg;
  assign burst_err = b_valid_reg && b_err_reg;

  // no requester port takes a transfer in reset
  assign strm_ready = bready_reg && strm_ready_ring;
  assign smp_cmd_ready = bready_reg && smp_cmd_ready_rows;
  assign smp_ready = bready_reg && smp_ready_rows;

  // only the three requester ids are ever issued
  wire unused_bid = ^m_axi_bid[`ICU_AXI_ID_BITS-1:2];

  genvar i;
  generate
    for (i = 0; i < SOURCES; i = i + 1) begin : g_resp
      assign resp_valid[i] = b_valid_reg && (b_source_reg == i);
    end
  endgenerate

  // stream into the output ring
  icu_write_ring #(
      .DEPTH   (STRM_DEPTH),
      .LEN_BITS(LEN_BITS)
  ) u_ring (
      .clk           (clk),
      .rst_n         (rst_n),
      .out_base      (out_base),
      .out_size      (out_size),
      .out_rptr      (out_rptr),
      .out_clear     (out_clear),
      .out_commit    (out_commit),
      .out_commit_ptr(out_commit_ptr),
      .out_wptr      (out_wptr),
      .strm_begin    (strm_begin),
      .strm_valid    (strm_valid && bready_reg),
      .strm_ready    (strm_ready_ring),
      .strm_data     (strm_data),
      .strm_last     (strm_last),
      .strm_done     (strm_done),
      .strm_err      (strm_err),
      .strm_offset   (strm_offset),
      .strm_rollback (strm_rollback),
      .req_valid     (req_valid[ID_STRM]),
      .req_addr      (req_addr[ID_STRM*ADDR_BITS+:ADDR_BITS]),
      .req_len       (req_len[ID_STRM*LEN_BITS+:LEN_BITS]),
      .req_grant     (grant[ID_STRM]),
      .pop           (pop[ID_STRM]),
      .pop_data      (strm_pop_data),
      .resp_valid    (resp_valid[ID_STRM]),
      .resp_err      (b_err_reg)
  );

  // decoded sample rows
  icu_write_rows #(
      .DEPTH   (SMP_DEPTH),
      .LEN_BITS(LEN_BITS)
  ) u_rows (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (smp_flush),
      .stop      (smp_stop),
      .cmd_valid (smp_cmd_valid && bready_reg),
      .cmd_ready (smp_cmd_ready_rows),
      .cmd_addr  (smp_cmd_addr),
      .cmd_stride(smp_cmd_stride),
      .cmd_bytes (smp_cmd_bytes),
      .cmd_rows  (smp_cmd_rows),
      .in_valid  (smp_valid && bready_reg),
      .in_ready  (smp_ready_rows),
      .in_data   (smp_data),
      .in_strb   (smp_strb),
      .done      (smp_done),
      .err       (smp_err),
      .req_valid (req_valid[ID_SMP]),
      .req_addr  (req_addr[ID_SMP*ADDR_BITS+:ADDR_BITS]),
      .req_len   (req_len[ID_SMP*LEN_BITS+:LEN_BITS]),
      .req_grant (grant[ID_SMP]),
      .pop       (pop[ID_SMP]),
      .pop_data  (smp_pop_data),
      .pop_strb  (smp_pop_strb),
      .resp_valid(resp_valid[ID_SMP]),
      .resp_err  (b_err_reg)
  );

  // completion record: two beats, split in two bursts at a 4 KB page end
  reg rec_busy_reg;
  reg rec_split_reg;
  reg rec_issued_reg;
  reg rec_second_reg;
  reg rec_beat_reg;
  reg rec_err_reg;
  reg rec_done_reg;
  reg [1:0] rec_bursts_reg;
  reg [ADDR_BITS-1:0] rec_addr_reg;
  reg [2*DATA_BITS-1:0] rec_data_reg;

  wire rec_accept = rec_valid && rec_ready;
  wire rec_last_grant = grant[ID_REC] && (!rec_split_reg || rec_second_reg);
  wire rec_finish = rec_busy_reg && rec_issued_reg && (rec_bursts_reg == 2'd0) && !rec_done_reg;

  assign rec_ready = bready_reg && !rec_busy_reg;
  assign req_valid[ID_REC] = rec_busy_reg && !rec_issued_reg;
  assign req_addr[ID_REC*ADDR_BITS+:ADDR_BITS] = rec_second_reg ?
      {rec_addr_reg[ADDR_BITS-1:4] + 1'b1, 4'd0} : rec_addr_reg;
  assign req_len[ID_REC*LEN_BITS+:LEN_BITS] = rec_split_reg ? 5'd1 : 5'd2;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_busy_reg   <= 1'b0;
      rec_issued_reg <= 1'b0;
      rec_second_reg <= 1'b0;
      rec_beat_reg   <= 1'b0;
      rec_err_reg    <= 1'b0;
      rec_done_reg   <= 1'b0;
      rec_bursts_reg <= 2'd0;
    end else begin
      rec_done_reg <= rec_finish;
      if (rec_accept) begin
        rec_busy_reg   <= 1'b1;
        rec_issued_reg <= 1'b0;
        rec_second_reg <= 1'b0;
        rec_beat_reg   <= 1'b0;
        rec_err_reg    <= 1'b0;
      end else begin
        if (rec_finish) rec_busy_reg <= 1'b0;
        if (rec_last_grant) rec_issued_reg <= 1'b1;
        if (grant[ID_REC]) rec_second_reg <= 1'b1;
        if (pop[ID_REC]) rec_beat_reg <= 1'b1;
        if (resp_valid[ID_REC] && b_err_reg) rec_err_reg <= 1'b1;
      end
      if (grant[ID_REC] && !resp_valid[ID_REC]) rec_bursts_reg <= rec_bursts_reg + 2'd1;
      else if (resp_valid[ID_REC] && !grant[ID_REC]) rec_bursts_reg <= rec_bursts_reg - 2'd1;
    end
  end

  always @(posedge clk) begin
    if (rec_accept) begin
      rec_addr_reg  <= rec_addr;
      rec_data_reg  <= rec_data;
      rec_split_reg <= (rec_addr[11:4] == 8'hff);
    end
  end

  assign rec_done = rec_done_reg;
  assign rec_err  = rec_done_reg && rec_err_reg;

  // round-robin burst arbitration
  reg aw_valid_reg;
  reg [1:0] aw_id_reg;
  reg [ADDR_BITS-1:0] aw_addr_reg;
  reg [LEN_BITS-1:0] aw_len_reg;
  reg [BURST_COUNT_BITS-1:0] bursts_reg;
  reg [1:0] rr_reg;

  // the queue holds at most the bursts in flight, which the bound checker asserts
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire queue_out_valid;
  wire [QUEUE_BITS-1:0] queue_out;
  wire queue_take;

  `include "icu_round_robin.vh"

  wire [1:0] pick_id = round_robin({1'b0, req_valid}, rr_reg, SOURCES);
  wire [SOURCES-1:0] pick = {{(SOURCES - 1) {1'b0}}, 1'b1} << pick_id;

  wire aw_free = !aw_valid_reg || m_axi_awready;
  wire aw_load = aw_free && (bursts_reg != MAX_BURSTS) && (req_valid != {SOURCES{1'b0}});
  wire b_done = m_axi_bvalid && m_axi_bready;

  assign grant = aw_load ? pick : {SOURCES{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_reg <= 1'b0;
      bursts_reg   <= {BURST_COUNT_BITS{1'b0}};
      rr_reg       <= 2'd0;
    end else begin
      if (aw_load) begin
        aw_valid_reg <= 1'b1;
        rr_reg       <= pick_id;
      end else if (m_axi_awready) begin
        aw_valid_reg <= 1'b0;
      end
      if (aw_load && !b_done) bursts_reg <= bursts_reg + 1'b1;
      else if (b_done && !aw_load) bursts_reg <= bursts_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (aw_load) begin
      aw_id_reg   <= pick_id;
      aw_addr_reg <= req_addr[pick_id*ADDR_BITS+:ADDR_BITS];
      aw_len_reg  <= req_len[pick_id*LEN_BITS+:LEN_BITS];
    end
  end

  assign m_axi_awid    = {{(`ICU_AXI_ID_BITS - 2) {1'b0}}, aw_id_reg};
  assign m_axi_awaddr  = aw_addr_reg;
  assign m_axi_awlen   = {{(8 - LEN_BITS) {1'b0}}, aw_len_reg - 1'b1};
  assign m_axi_awsize  = 3'd4;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awvalid = aw_valid_reg;
  assign idle = (bursts_reg == {BURST_COUNT_BITS{1'b0}});

  // queued at address load, because a slave may hold AWREADY until it sees data
  wire [LEN_BITS-1:0] pick_len = req_len[pick_id*LEN_BITS+:LEN_BITS];

  // verilator lint_off PINCONNECTEMPTY
  icu_fifo #(
      .WIDTH(QUEUE_BITS),
      .DEPTH(MAX_BURSTS)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (aw_load),
      .in_ready (queue_in_ready),
      .in_data  ({pick_id, pick_len}),
      .out_valid(queue_out_valid),
      .out_ready(queue_take),
      .out_data (queue_out),
      .count    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // write data: every beat of a burst is buffered before its address goes out
  reg w_active_reg;
  reg [1:0] w_source_reg;
  reg [LEN_BITS-1:0] w_left_reg;
  reg w_valid_reg;
  reg [DATA_BITS-1:0] w_data_reg;
  reg [STRB_BITS-1:0] w_strb_reg;
  reg w_last_reg;
  reg skid_valid_reg;
  reg [DATA_BITS-1:0] skid_data_reg;
  reg [STRB_BITS-1:0] skid_strb_reg;
  reg skid_last_reg;
  reg [DATA_BITS-1:0] beat_data;
  reg [STRB_BITS-1:0] beat_strb;

  // Beats leave the buffers on registered state alone, so that WREADY reaches no RAM pin. The beat taken
  // while WREADY is low waits in the skid register, which keeps one beat per clock.
  assign queue_take = !w_active_reg && queue_out_valid;
  wire w_load = w_active_reg && !skid_valid_reg;
  wire w_free = !w_valid_reg || m_axi_wready;
  wire w_final = (w_left_reg == {{(LEN_BITS - 1) {1'b0}}, 1'b1});

  generate
    for (i = 0; i < SOURCES; i = i + 1) begin : g_pop
      assign pop[i] = w_load && (w_source_reg == i);
    end
  endgenerate

  always @(*) begin
    case (w_source_reg)
      ID_STRM[1:0]: begin
        beat_data = strm_pop_data;
        beat_strb = {STRB_BITS{1'b1}};
      end
      ID_REC[1:0]: begin
        beat_data = rec_beat_reg ? rec_data_reg[DATA_BITS+:DATA_BITS] : rec_data_reg[DATA_BITS-1:0];
        beat_strb = {STRB_BITS{1'b1}};
      end
      default: begin
        beat_data = smp_pop_data;
        beat_strb = smp_pop_strb;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      w_active_reg   <= 1'b0;
      w_valid_reg    <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else begin
      if (queue_take) begin
        w_active_reg <= 1'b1;
      end else if (w_load && w_final) begin
        w_active_reg <= 1'b0;
      end

      if (w_free) begin
        w_valid_reg    <= skid_valid_reg || w_load;
        skid_valid_reg <= 1'b0;
      end else if (w_load) begin
        skid_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (queue_take) begin
      w_source_reg <= queue_out[QUEUE_BITS-1:LEN_BITS];
      w_left_reg   <= queue_out[LEN_BITS-1:0];
    end else if (w_load) begin
      w_left_reg <= w_left_reg - 1'b1;
    end

    if (w_free && skid_valid_reg) begin
      w_data_reg <= skid_data_reg;
      w_strb_reg <= skid_strb_reg;
      w_last_reg <= skid_last_reg;
    end else if (w_free && w_load) begin
      w_data_reg <= beat_data;
      w_strb_reg <= beat_strb;
      w_last_reg <= w_final;
    end

    if (!w_free && w_load) begin
      skid_data_reg <= beat_data;
      skid_strb_reg <= beat_strb;
      skid_last_reg <= w_final;
    end
  end

  assign m_axi_wvalid = w_valid_reg;
  assign m_axi_wdata  = w_data_reg;
  assign m_axi_wstrb  = w_strb_reg;
  assign m_axi_wlast  = w_last_reg;

endmodule
