`include "icu_defs.vh"

module icu_write_ring #(
    parameter DEPTH = 32,
    parameter LEN_BITS = 5
) (
    input wire clk,
    input wire rst_n,

    // ring registers
    input  wire [`ICU_AXI_ADDR_BITS-1:0] out_base,
    input  wire [`ICU_AXI_ADDR_BITS-1:0] out_size,
    input  wire [`ICU_AXI_ADDR_BITS-1:0] out_rptr,
    input  wire                          out_clear,
    input  wire                          out_commit,
    input  wire [`ICU_AXI_ADDR_BITS-1:0] out_commit_ptr,
    output wire [`ICU_AXI_ADDR_BITS-1:0] out_wptr,

    // stream
    input  wire                          strm_begin,
    input  wire                          strm_valid,
    output wire                          strm_ready,
    input  wire [`ICU_AXI_DATA_BITS-1:0] strm_data,
    input  wire                          strm_last,
    output wire                          strm_done,
    output wire                          strm_err,
    output wire [`ICU_AXI_ADDR_BITS-1:0] strm_offset,
    input  wire                          strm_rollback,

    // burst request
    output wire                          req_valid,
    output wire [`ICU_AXI_ADDR_BITS-1:0] req_addr,
    output wire [          LEN_BITS-1:0] req_len,
    input  wire                          req_grant,

    // beats to the write channel
    input  wire                          pop,
    output wire [`ICU_AXI_DATA_BITS-1:0] pop_data,

    // write responses of this requester
    input wire resp_valid,
    input wire resp_err
);

  localparam ADDR_BITS = `ICU_AXI_ADDR_BITS;
  localparam COUNT_BITS = $clog2(DEPTH + 1);
  localparam [ADDR_BITS:0] BEAT_BYTES = 16;
  localparam BURST_COUNT_BITS = 5;
  localparam SETTLE_CYCLES = 2'd3;

  reg active_reg;
  reg last_in_reg;
  reg discard_reg;
  reg err_reg;
  reg done_reg;
  reg [ADDR_BITS-1:0] wptr_reg;
  reg [ADDR_BITS-1:0] fill_reg;
  reg [ADDR_BITS-1:0] offset_reg;
  reg [COUNT_BITS-1:0] claimed_reg;
  reg [BURST_COUNT_BITS-1:0] bursts_reg;
  reg [1:0] settle_reg;

  wire [COUNT_BITS-1:0] buffer_count;
  wire buffer_in_ready;
  wire buffer_out_valid;
  wire [COUNT_BITS-1:0] unclaimed = buffer_count - claimed_reg;

  reg slice_valid_reg;
  reg [`ICU_AXI_DATA_BITS-1:0] slice_data_reg;

  // stream beats
  wire slice_free = !slice_valid_reg || buffer_in_ready;
  wire accept = active_reg && !last_in_reg && (discard_reg || slice_free);
  wire take = strm_valid && accept;
  wire load = take && !discard_reg;
  wire push = slice_valid_reg && buffer_in_ready;
  wire drop_head = discard_reg && buffer_out_valid && (claimed_reg == {COUNT_BITS{1'b0}});

  assign strm_ready = accept;

  // Every beat waits one clock in flip-flops before the buffer, because a port wired straight to the RAM's
  // data pins misses hold. A beat held at a rollback goes on into the buffer and is dropped there.
  always @(posedge clk) begin
    if (!rst_n) begin
      slice_valid_reg <= 1'b0;
    end else if (load) begin
      slice_valid_reg <= 1'b1;
    end else if (push) begin
      slice_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) slice_data_reg <= strm_data;
  end

  icu_fifo_ram #(
      .WIDTH(`ICU_AXI_DATA_BITS),
      .DEPTH(DEPTH)
  ) u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (push),
      .in_ready (buffer_in_ready),
      .in_data  (slice_data_reg),
      .out_valid(buffer_out_valid),
      .out_ready(pop || drop_head),
      .out_data (pop_data),
      .count    (buffer_count)
  );

  // ring geometry, two register stages behind the fill pointer
  reg [ADDR_BITS-1:0] addr_p1_reg;
  reg [ADDR_BITS-1:0] end_p1_reg;
  reg [ADDR_BITS:0] ahead_p1_reg;
  reg [ADDR_BITS:0] room_p1_reg;
  reg [ADDR_BITS-1:0] rptr_p1_reg;
  reg behind_p1_reg;

  reg [ADDR_BITS-1:0] addr_p2_reg;
  reg [LEN_BITS-1:0] page_p2_reg;
  reg [LEN_BITS-1:0] end_p2_reg;
  reg end_near_p2_reg;
  reg [LEN_BITS-1:0] free_p2_reg;

  wire [ADDR_BITS:0] free_bytes = behind_p1_reg ? (ahead_p1_reg - BEAT_BYTES) : (room_p1_reg + {1'b0, rptr_p1_reg});
  wire [ADDR_BITS-1:0] end_beats = end_p1_reg >> 4;
  wire [ADDR_BITS:0] free_beats = free_bytes >> 4;

  always @(posedge clk) begin
    // used = (fill - rptr) mod size, free = size - 16 - used
    addr_p1_reg     <= out_base + fill_reg;
    end_p1_reg      <= out_size - fill_reg;
    ahead_p1_reg    <= {1'b0, out_rptr} - {1'b0, fill_reg};
    room_p1_reg     <= {1'b0, out_size} - BEAT_BYTES - {1'b0, fill_reg};
    rptr_p1_reg     <= out_rptr;
    behind_p1_reg   <= (fill_reg < out_rptr);

    addr_p2_reg     <= addr_p1_reg;
    page_p2_reg     <= (addr_p1_reg[11:8] == 4'hf) ? (5'd16 - {1'b0, addr_p1_reg[7:4]}) : 5'd16;
    end_near_p2_reg <= (end_beats <= 16);
    end_p2_reg      <= (end_beats <= 16) ? end_beats[LEN_BITS-1:0] : 5'd16;
    free_p2_reg     <= (free_beats <= 16) ? free_beats[LEN_BITS-1:0] : 5'd16;
  end

  // burst candidate
  reg cand_valid_reg;
  reg [ADDR_BITS-1:0] cand_addr_reg;
  reg [LEN_BITS-1:0] cand_len_reg;
  reg cand_wrap_reg;
  reg [ADDR_BITS-1:0] cand_fill_reg;

  wire [LEN_BITS-1:0] limit_page_end = (page_p2_reg < end_p2_reg) ? page_p2_reg : end_p2_reg;
  wire [LEN_BITS-1:0] limit_room = (free_p2_reg < limit_page_end) ? free_p2_reg : limit_page_end;
  wire unclaimed_short = (unclaimed < {{(COUNT_BITS - LEN_BITS) {1'b0}}, limit_room});
  wire [LEN_BITS-1:0] burst_len = unclaimed_short ? unclaimed[LEN_BITS-1:0] : limit_room;
  // a short burst is only formed once the stream's last beat is in the buffer
  wire burst_ok = active_reg && !discard_reg && (settle_reg == SETTLE_CYCLES) &&
      (burst_len != {LEN_BITS{1'b0}}) && (!unclaimed_short || (last_in_reg && !slice_valid_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      cand_valid_reg <= 1'b0;
    end else begin
      cand_valid_reg <= burst_ok && !req_grant && !strm_rollback && !out_clear;
    end
  end

  always @(posedge clk) begin
    cand_addr_reg <= addr_p2_reg;
    cand_len_reg  <= burst_len;
    cand_wrap_reg <= end_near_p2_reg && (burst_len == end_p2_reg);
    cand_fill_reg <= fill_reg + {{(ADDR_BITS - LEN_BITS - 4) {1'b0}}, burst_len, 4'd0};
  end

  assign req_valid = cand_valid_reg && !strm_rollback && !out_clear;
  assign req_addr  = cand_addr_reg;
  assign req_len   = cand_len_reg;

  // pointers; the geometry settles again after every fill move
  always @(posedge clk) begin
    if (!rst_n) begin
      wptr_reg   <= {ADDR_BITS{1'b0}};
      fill_reg   <= {ADDR_BITS{1'b0}};
      settle_reg <= 2'd0;
    end else begin
      if (out_clear) begin
        wptr_reg <= {ADDR_BITS{1'b0}};
      end else if (out_commit) begin
        wptr_reg <= out_commit_ptr;
      end

      if (out_clear) begin
        fill_reg <= {ADDR_BITS{1'b0}};
      end else if (strm_rollback) begin
        fill_reg <= out_commit ? out_commit_ptr : wptr_reg;
      end else if (req_grant) begin
        fill_reg <= cand_wrap_reg ? {ADDR_BITS{1'b0}} : cand_fill_reg;
      end

      if (out_clear || strm_rollback || req_grant) begin
        settle_reg <= 2'd0;
      end else if (settle_reg != SETTLE_CYCLES) begin
        settle_reg <= settle_reg + 2'd1;
      end
    end
  end

  // stream progress
  wire drained = !slice_valid_reg && (buffer_count == {COUNT_BITS{1'b0}}) &&
      (claimed_reg == {COUNT_BITS{1'b0}}) && (bursts_reg == {BURST_COUNT_BITS{1'b0}});
  wire finish = active_reg && (last_in_reg || discard_reg) && drained && !done_reg;
  wire [LEN_BITS-1:0] granted = req_grant ? cand_len_reg : {LEN_BITS{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg  <= 1'b0;
      last_in_reg <= 1'b0;
      discard_reg <= 1'b0;
      err_reg     <= 1'b0;
      done_reg    <= 1'b0;
      claimed_reg <= {COUNT_BITS{1'b0}};
      bursts_reg  <= {BURST_COUNT_BITS{1'b0}};
    end else begin
      done_reg <= finish;

      if (strm_begin) begin
        active_reg  <= 1'b1;
        last_in_reg <= 1'b0;
        discard_reg <= 1'b0;
        err_reg     <= 1'b0;
      end else begin
        if (finish) active_reg <= 1'b0;
        if (take && strm_last) last_in_reg <= 1'b1;
        if (strm_rollback && active_reg) discard_reg <= 1'b1;
        if (resp_valid && resp_err) err_reg <= 1'b1;
      end

      claimed_reg <= claimed_reg + {{(COUNT_BITS - LEN_BITS) {1'b0}}, granted} -
          {{(COUNT_BITS - 1) {1'b0}}, pop};
      if (req_grant && !resp_valid) bursts_reg <= bursts_reg + 1'b1;
      else if (resp_valid && !req_grant) bursts_reg <= bursts_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (strm_begin) offset_reg <= fill_reg;
  end

  assign strm_done   = done_reg;
  assign strm_err    = done_reg && err_reg;
  assign strm_offset = offset_reg;
  assign out_wptr    = wptr_reg;

endmodule
