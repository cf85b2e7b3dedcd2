`include "icu_defs.vh"

module icu_dec_lane #(
    parameter LANES = 4,
    parameter SAMPLE_BITS = 16,
    parameter MAX_COLUMNS = 2048,
    parameter BUFFER_WORDS = 512,
    parameter COEF_BITS = SAMPLE_BITS + 6,
    parameter QUAD_BITS = 4 * COEF_BITS,
    parameter BANK_QUADS = 8 * MAX_COLUMNS / LANES,
    parameter ADDR_BITS = $clog2(BANK_QUADS),
    parameter BLOCK_BITS = 13,
    parameter LENGTH_BITS = 16
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input  wire                    start,
    input  wire [             2:0] cfg_levels,
    input  wire [  BLOCK_BITS-1:0] cfg_stride,
    input  wire [4*BLOCK_BITS-1:0] cfg_blocks,
    output wire                    done,
    output wire                    ecc_error,
    output wire                    ecc_corr,

    input  wire                   part_valid,
    output wire                   part_ready,
    input  wire                   part_end,
    input  wire [            1:0] part_sub,
    input  wire [            4:0] part_plane,
    input  wire [            6:0] part_offset,
    input  wire [LENGTH_BITS-1:0] part_length,

    input  wire         word_valid,
    output wire         word_ready,
    input  wire [127:0] word_data,

    output wire                 yl_rd_en,
    output wire [ADDR_BITS-1:0] yl_rd_addr,
    input  wire [QUAD_BITS-1:0] yl_rd_quad,
    input  wire                 yl_rd_written,
    input  wire                 yl_rd_corr,
    input  wire                 yl_rd_uncorr,
    output wire                 yl_wr_en,
    output wire [ADDR_BITS-1:0] yl_wr_addr,
    output wire [QUAD_BITS-1:0] yl_wr_quad
);

  localparam MAG_BITS = COEF_BITS - 1;
  localparam STATE_BITS = 6;
  localparam OUTSTANDING_MAX = 6;
  localparam RECORD_BITS = ADDR_BITS + 6 + STATE_BITS + 1 + QUAD_BITS;
  localparam PART_BITS = 1 + 2 + 5 + 7 + LENGTH_BITS;

  localparam [2:0] LANE_IDLE = 3'd0;
  localparam [2:0] LANE_PART = 3'd1;
  localparam [2:0] LANE_STEP = 3'd2;
  localparam [2:0] LANE_STOP = 3'd3;
  localparam [2:0] LANE_DISCARD = 3'd4;
  localparam [2:0] LANE_DONE = 3'd5;

  localparam [2:0] ITEM_NONE = 3'd0;
  localparam [2:0] ITEM_REFINE = 3'd1;
  localparam [2:0] ITEM_SIG = 3'd2;
  localparam [2:0] ITEM_SET_D = 3'd3;
  localparam [2:0] ITEM_SET_L = 3'd4;

  reg [2:0] lane_state_reg;
  reg sort_reg;
  reg [4:0] plane_reg;
  reg ecc_error_reg;
  reg [3:0] outstanding_reg;
  reg [1:0] write_recent_reg;

  // part headers and words
  wire part_fifo_valid;
  wire part_fifo_ready;
  wire [PART_BITS-1:0] part_fifo_data;

  icu_fifo #(
      .WIDTH(PART_BITS),
      .DEPTH(4)
  ) u_part_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (part_valid),
      .in_ready (part_ready),
      .in_data  ({part_end, part_sub, part_plane, part_offset, part_length}),
      .out_valid(part_fifo_valid),
      .out_ready(part_fifo_ready),
      .out_data (part_fifo_data),
      // occupancy is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  wire head_end = part_fifo_data[PART_BITS-1];
  wire [1:0] head_sub = part_fifo_data[PART_BITS-2-:2];
  wire [4:0] head_plane = part_fifo_data[PART_BITS-4-:5];
  wire [6:0] head_offset = part_fifo_data[LENGTH_BITS+:7];
  wire [LENGTH_BITS-1:0] head_length = part_fifo_data[LENGTH_BITS-1:0];

  wire buffer_valid;
  wire buffer_ready;
  wire [127:0] buffer_data;

  icu_dec_buffer #(
      .WIDTH(128),
      .DEPTH(BUFFER_WORDS)
  ) u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (word_valid),
      .in_ready (word_ready),
      .in_data  (word_data),
      .out_valid(buffer_valid),
      .out_ready(buffer_ready),
      .out_data (buffer_data)
  );

  // bit window
  wire reader_load;
  wire reader_discard = (lane_state_reg == LANE_DISCARD);
  wire bit0;
  wire bit1;
  wire reader_ready;
  wire [LENGTH_BITS-1:0] bits_left;
  reg [1:0] consume;
  wire reader_idle;

  icu_bit_reader #(
      .LENGTH_BITS(LENGTH_BITS)
  ) u_reader (
      .clk        (clk),
      .rst_n      (rst_n),
      .load       (reader_load),
      .load_offset(head_offset),
      .load_length(head_length),
      .discard    (reader_discard),
      .word_valid (buffer_valid),
      .word_ready (buffer_ready),
      .word_data  (buffer_data),
      .bit0       (bit0),
      .bit1       (bit1),
      .ready      (reader_ready),
      .bits_left  (bits_left),
      .consume    (consume),
      .idle       (reader_idle)
  );

  // sub-stream base address ((v div LANES) * S) * Q
  wire [1:0] head_group = (LANES == 1) ? head_sub : (LANES == 2) ? {1'b0, head_sub[1]} : 2'd0;
  // only the one-lane build offsets sub-streams, and there 3 x S x Q fits the bank
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ADDR_BITS+BLOCK_BITS-1:0] stride_wide = {{ADDR_BITS{1'b0}}, cfg_stride} << {cfg_levels - 3'd1, 1'b0};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ADDR_BITS-1:0] stride_quads = stride_wide[ADDR_BITS-1:0];
  wire [ADDR_BITS-1:0] head_base = (head_group[1] ? (stride_quads << 1) : {ADDR_BITS{1'b0}}) +
      (head_group[0] ? stride_quads : {ADDR_BITS{1'b0}});
  reg [ADDR_BITS-1:0] sub_base_reg;
  wire [BLOCK_BITS-1:0] head_blocks = cfg_blocks[head_sub*BLOCK_BITS+:BLOCK_BITS];
  reg [BLOCK_BITS-1:0] sub_blocks_reg;

  // visit order; the bitmaps are cleared with the first part, once the levels are known
  reg fresh_reg;
  wire bitmap_clear;
  wire step_start;
  wire step_issued;
  wire issue_valid;
  wire issue_ready;
  wire [ADDR_BITS-1:0] issue_addr;
  wire [5:0] issue_quad;
  wire stop;
  wire quiet = (outstanding_reg == 4'd0) && (write_recent_reg == 2'b00) && !yl_wr_en;
  wire update_en;
  wire update_refine;
  wire update_sort;
  wire activate_en;
  wire [ADDR_BITS-3:0] activate_group;
  reg [ADDR_BITS-1:0] vis_addr_reg;

  icu_dec_visit #(
      .BANK_QUADS(BANK_QUADS),
      .ADDR_BITS (ADDR_BITS),
      .BLOCK_BITS(BLOCK_BITS)
  ) u_visit (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (bitmap_clear),
      .cfg_levels    (cfg_levels),
      .step_start    (step_start),
      .step_sort     (!reader_load),
      .step_base     (reader_load ? head_base : sub_base_reg),
      .step_blocks   (reader_load ? head_blocks : sub_blocks_reg),
      .abort         (stop || flush),
      .quiet         (quiet),
      .step_issued   (step_issued),
      .issue_valid   (issue_valid),
      .issue_ready   (issue_ready),
      .issue_addr    (issue_addr),
      .issue_quad    (issue_quad),
      .update_en     (update_en),
      .update_addr   (vis_addr_reg),
      .update_refine (update_refine),
      .update_sort   (update_sort),
      .activate_en   (activate_en),
      .activate_group(activate_group)
  );

  // entry reads: state table (one cycle) aligned to Y (three cycles)
  wire visit_done;
  assign issue_ready = (lane_state_reg == LANE_STEP) && (outstanding_reg < OUTSTANDING_MAX);
  wire issued = issue_valid && issue_ready;
  wire [STATE_BITS-1:0] state_rdata;
  reg [2:0] issue_valid_pipe_reg;
  reg [ADDR_BITS-1:0] issue_addr_pipe_reg[0:2];
  reg [5:0] issue_quad_pipe_reg[0:2];
  reg [STATE_BITS-1:0] state_pipe_reg[0:1];

  assign yl_rd_en   = issued;
  assign yl_rd_addr = issue_addr;

  wire state_we;
  wire [STATE_BITS-1:0] state_wdata;

  icu_ram_1r1w #(
      .DEPTH(BANK_QUADS),
      .WIDTH(STATE_BITS)
  ) u_state (
      .clk  (clk),
      .re   (issued),
      .raddr(issue_addr),
      .rdata(state_rdata),
      .we   (state_we),
      .waddr(vis_addr_reg),
      .wdata(state_wdata)
  );

  always @(posedge clk) begin
    if (!rst_n || flush || stop) begin
      issue_valid_pipe_reg <= 3'b000;
    end else begin
      issue_valid_pipe_reg <= {issue_valid_pipe_reg[1:0], issued};
    end
  end

  always @(posedge clk) begin
    issue_addr_pipe_reg[0] <= issue_addr;
    issue_addr_pipe_reg[1] <= issue_addr_pipe_reg[0];
    issue_addr_pipe_reg[2] <= issue_addr_pipe_reg[1];
    issue_quad_pipe_reg[0] <= issue_quad;
    issue_quad_pipe_reg[1] <= issue_quad_pipe_reg[0];
    issue_quad_pipe_reg[2] <= issue_quad_pipe_reg[1];
    state_pipe_reg[0] <= state_rdata;
    state_pipe_reg[1] <= state_pipe_reg[0];
  end

  // entries waiting for the decision stage
  wire record_valid;
  wire record_ready;
  wire [RECORD_BITS-1:0] record_data;
  // room is guaranteed by the outstanding limit, which the bound checker asserts
  /* verilator lint_off UNUSEDSIGNAL */
  wire record_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  icu_fifo #(
      .WIDTH(RECORD_BITS),
      .DEPTH(OUTSTANDING_MAX)
  ) u_records (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush || stop),
      .in_valid(issue_valid_pipe_reg[2]),
      .in_ready(record_in_ready),
      .in_data({
        issue_addr_pipe_reg[2], issue_quad_pipe_reg[2], state_pipe_reg[1], yl_rd_written, yl_rd_quad
      }),
      .out_valid(record_valid),
      .out_ready(record_ready),
      .out_data(record_data),
      // the outstanding limit keeps it from filling
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  wire [ADDR_BITS-1:0] rec_addr = record_data[RECORD_BITS-1-:ADDR_BITS];
  wire [5:0] rec_quad = record_data[QUAD_BITS+1+STATE_BITS+:6];
  wire [1:0] rec_set = record_data[QUAD_BITS+1+4+:2];
  wire [3:0] rec_sig = record_data[QUAD_BITS+1+:4];
  wire rec_written = record_data[QUAD_BITS];
  wire [QUAD_BITS-1:0] rec_y = record_data[QUAD_BITS-1:0];

  // decision stage
  reg vis_active_reg;
  reg [5:0] vis_quad_reg;
  reg [1:0] vis_set_reg;
  reg [3:0] vis_sig_reg;
  reg [QUAD_BITS-1:0] vis_y_reg;
  reg [3:0] vis_mask1_reg;
  reg vis_dtest_reg;
  reg [3:0] vis_mask2_reg;
  reg vis_ltest_reg;
  reg [3:0] vis_refine_reg;
  reg vis_dirty_reg;
  reg [1:0] entry0_set_reg;
  reg entry0_valid_reg;
  reg [ADDR_BITS-1:0] entry0_addr_reg;

  wire vis_root = (vis_quad_reg == 6'd0);
  wire [5:0] split_limit = (cfg_levels == 3'd4) ? 6'd16 : (cfg_levels == 3'd3) ? 6'd4 : 6'd1;
  wire vis_grandchildren = vis_root ? (cfg_levels >= 3'd2) : (vis_quad_reg < split_limit);

  reg [2:0] item;
  reg [1:0] item_j;
  always @(*) begin
    item   = ITEM_NONE;
    item_j = 2'd0;
    if (!sort_reg) begin
      if (vis_refine_reg != 4'd0) item = ITEM_REFINE;
      item_j = vis_refine_reg[0] ? 2'd0 : vis_refine_reg[1] ? 2'd1 : vis_refine_reg[2] ? 2'd2 : 2'd3;
    end else if (vis_mask1_reg != 4'd0) begin
      item   = ITEM_SIG;
      item_j = vis_mask1_reg[0] ? 2'd0 : vis_mask1_reg[1] ? 2'd1 : vis_mask1_reg[2] ? 2'd2 : 2'd3;
    end else if (vis_dtest_reg) begin
      item = ITEM_SET_D;
    end else if (vis_mask2_reg != 4'd0) begin
      item   = ITEM_SIG;
      item_j = vis_mask2_reg[0] ? 2'd0 : vis_mask2_reg[1] ? 2'd1 : vis_mask2_reg[2] ? 2'd2 : 2'd3;
    end else if (vis_ltest_reg) begin
      item = ITEM_SET_L;
    end
  end

  // the sign of a significance bit must be in the part too, or the
  // decision is dropped and the sub-stream stops
  wire has_item = vis_active_reg && (item != ITEM_NONE);
  wire exhausted = has_item && reader_ready &&
      ((bits_left == {LENGTH_BITS{1'b0}}) || ((item == ITEM_SIG) && bit0 && (bits_left == 1)));
  wire fire = has_item && reader_ready && !exhausted;
  assign stop = exhausted;

  always @(*) begin
    consume = 2'd0;
    if (fire) consume = ((item == ITEM_SIG) && bit0) ? 2'd2 : 2'd1;
  end

  // coefficient updates
  wire [MAG_BITS-1:0] old_mag = vis_y_reg[item_j*COEF_BITS+:MAG_BITS];
  wire [MAG_BITS-1:0] half = {{(MAG_BITS - 1) {1'b0}}, 1'b1} << (plane_reg - 5'd1);
  wire [MAG_BITS-1:0] refined_mag = (plane_reg == 5'd0) ? (bit0 ? old_mag : old_mag - 1'b1) :
      (bit0 ? old_mag + half : old_mag - half);
  wire [MAG_BITS-1:0] new_mag = (plane_reg == 5'd0) ? {{(MAG_BITS - 1) {1'b0}}, 1'b1} :
      (half | (half << 1));

  reg [QUAD_BITS-1:0] y_next;
  reg [3:0] sig_next;
  reg [1:0] set_next;
  reg [3:0] mask1_next;
  reg dtest_next;
  reg [3:0] mask2_next;
  reg ltest_next;
  reg [3:0] refine_next;
  reg split;

  always @(*) begin
    y_next = vis_y_reg;
    sig_next = vis_sig_reg;
    set_next = vis_set_reg;
    mask1_next = vis_mask1_reg;
    dtest_next = vis_dtest_reg;
    mask2_next = vis_mask2_reg;
    ltest_next = vis_ltest_reg;
    refine_next = vis_refine_reg;
    split = 1'b0;
    if (fire) begin
      case (item)
        ITEM_REFINE: begin
          y_next[item_j*COEF_BITS+:MAG_BITS] = refined_mag;
          refine_next[item_j] = 1'b0;
        end
        ITEM_SIG: begin
          if (vis_mask1_reg != 4'd0) mask1_next[item_j] = 1'b0;
          else mask2_next[item_j] = 1'b0;
          if (bit0) begin
            y_next[item_j*COEF_BITS+:COEF_BITS] = {bit1, new_mag};
            sig_next[item_j] = 1'b1;
          end
        end
        ITEM_SET_D: begin
          dtest_next = 1'b0;
          if (bit0) begin
            mask2_next = vis_root ? 4'b1110 : 4'b1111;
            set_next   = vis_grandchildren ? `ICU_SET_TYPE_B : `ICU_SET_DONE;
            ltest_next = vis_grandchildren;
          end
        end
        ITEM_SET_L: begin
          ltest_next = 1'b0;
          if (bit0) begin
            set_next = `ICU_SET_DONE;
            split = 1'b1;
          end
        end
        default: begin
        end
      endcase
    end
  end

  wire nothing_left = (mask1_next == 4'd0) && !dtest_next && (mask2_next == 4'd0) && !ltest_next &&
      (refine_next == 4'd0);
  assign visit_done = vis_active_reg && (!has_item || exhausted || (fire && nothing_left));
  wire visit_write = visit_done && (vis_dirty_reg || fire);

  // write-back
  wire [1:0] final_reached = (set_next == `ICU_SET_TYPE_B) || (set_next == `ICU_SET_DONE) ? 2'b11 : 2'b00;
  wire [3:0] reached_after = vis_root ? {final_reached, final_reached[0], 1'b1} :
      {final_reached, final_reached};
  assign state_we = visit_write;
  assign state_wdata = {set_next, sig_next};
  assign yl_wr_en = visit_write;
  assign yl_wr_addr = vis_addr_reg;
  assign yl_wr_quad = y_next;
  assign update_en = visit_write;
  assign update_refine = (sig_next != 4'd0);
  assign update_sort = (set_next == `ICU_SET_TYPE_A) || (set_next == `ICU_SET_TYPE_B) ||
      ((reached_after & ~sig_next) != 4'd0);
  assign activate_en = split && !vis_root;
  // children entries 4q to 4q+3 start on a multiple of four
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ADDR_BITS-1:0] children_addr = vis_addr_reg + {{(ADDR_BITS - 7) {1'b0}}, vis_quad_reg, 1'b0} +
      {{(ADDR_BITS - 6) {1'b0}}, vis_quad_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  assign activate_group = children_addr[ADDR_BITS-1:2];

  // load the next entry, resolving entries never written this segment; entry
  // 0 of a block is visited before entries 1 to 3 when it has work, and has
  // none only once its sets are split
  wire root_done_now = visit_done && vis_root;
  wire [1:0] entry0_set_now = root_done_now ? set_next : entry0_set_reg;
  wire entry0_valid_now = root_done_now || entry0_valid_reg;
  wire [ADDR_BITS-1:0] entry0_addr_now = root_done_now ? vis_addr_reg : entry0_addr_reg;
  wire [ADDR_BITS-1:0] rec_root_addr = rec_addr - {{(ADDR_BITS - 6) {1'b0}}, rec_quad};
  wire root_seen = entry0_valid_now && (entry0_addr_now == rec_root_addr);
  wire load = record_valid && (!vis_active_reg || visit_done) && !stop;
  assign record_ready = load;

  reg [1:0] load_set;
  always @(*) begin
    if (rec_written) load_set = rec_set;
    else if (rec_quad == 6'd0) load_set = `ICU_SET_TYPE_A;
    else if (rec_quad < 6'd4)
      load_set = (!root_seen || (entry0_set_now == `ICU_SET_DONE)) ? `ICU_SET_TYPE_A : `ICU_SET_IDLE;
    else load_set = sort_reg ? `ICU_SET_TYPE_A : `ICU_SET_IDLE;
  end
  wire [3:0] load_sig = rec_written ? rec_sig : 4'd0;
  wire load_reached_sets = (load_set == `ICU_SET_TYPE_B) || (load_set == `ICU_SET_DONE);
  wire [3:0] load_reached = (rec_quad == 6'd0) ? {{3{load_reached_sets}}, 1'b1} : {4{load_reached_sets}};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      vis_active_reg <= 1'b0;
    end else if (load) begin
      vis_active_reg <= 1'b1;
    end else if (visit_done) begin
      vis_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      vis_addr_reg <= rec_addr;
      vis_quad_reg <= rec_quad;
      vis_set_reg <= load_set;
      vis_sig_reg <= load_sig;
      vis_y_reg <= rec_y;
      vis_mask1_reg <= sort_reg ? (load_reached & ~load_sig) : 4'd0;
      vis_dtest_reg <= sort_reg && (load_set == `ICU_SET_TYPE_A);
      vis_mask2_reg <= 4'd0;
      vis_ltest_reg <= sort_reg && (load_set == `ICU_SET_TYPE_B);
      vis_refine_reg <= sort_reg ? 4'd0 : load_sig;
      vis_dirty_reg <= 1'b0;
    end else if (vis_active_reg) begin
      vis_set_reg <= set_next;
      vis_sig_reg <= sig_next;
      vis_y_reg <= y_next;
      vis_mask1_reg <= mask1_next;
      vis_dtest_reg <= dtest_next;
      vis_mask2_reg <= mask2_next;
      vis_ltest_reg <= ltest_next;
      vis_refine_reg <= refine_next;
      vis_dirty_reg <= vis_dirty_reg || fire;
    end
  end

  always @(posedge clk) begin
    if (root_done_now) begin
      entry0_set_reg  <= set_next;
      entry0_addr_reg <= vis_addr_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || step_start) entry0_valid_reg <= 1'b0;
    else if (root_done_now) entry0_valid_reg <= 1'b1;
  end

  // outstanding entries and write settling
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      outstanding_reg  <= 4'd0;
      write_recent_reg <= 2'b00;
    end else begin
      write_recent_reg <= {write_recent_reg[0], yl_wr_en};
      if (stop) outstanding_reg <= 4'd0;
      else outstanding_reg <= outstanding_reg + {3'd0, issued} - {3'd0, visit_done};
    end
  end

  // ECC status of entries read this segment
  wire rec_uncorr = yl_rd_uncorr && issue_valid_pipe_reg[2];
  always @(posedge clk) begin
    if (!rst_n || start) begin
      ecc_error_reg <= 1'b0;
    end else if (rec_uncorr) begin
      ecc_error_reg <= 1'b1;
    end
  end
  assign ecc_error = ecc_error_reg;
  assign ecc_corr  = yl_rd_corr && issue_valid_pipe_reg[2];

  // part sequencing
  wire take_part = (lane_state_reg == LANE_PART) && part_fifo_valid;
  assign part_fifo_ready = take_part;
  assign reader_load = take_part && !head_end && (head_length != {LENGTH_BITS{1'b0}});
  wire step_finished = step_issued && quiet;
  assign step_start = (reader_load) || ((lane_state_reg == LANE_STEP) && step_finished && !sort_reg && !stop);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      lane_state_reg <= LANE_IDLE;
    end else begin
      case (lane_state_reg)
        LANE_IDLE: if (start) lane_state_reg <= LANE_PART;
        LANE_PART: begin
          if (take_part && head_end) lane_state_reg <= LANE_DONE;
          else if (reader_load) lane_state_reg <= LANE_STEP;
        end
        LANE_STEP: begin
          if (stop) lane_state_reg <= LANE_STOP;
          else if (step_finished && sort_reg) lane_state_reg <= LANE_DISCARD;
        end
        LANE_STOP: if (quiet) lane_state_reg <= LANE_DISCARD;
        LANE_DISCARD: if (reader_idle) lane_state_reg <= LANE_PART;
        LANE_DONE: lane_state_reg <= LANE_IDLE;
        default: lane_state_reg <= LANE_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (reader_load) begin
      sort_reg <= 1'b0;
      plane_reg <= head_plane;
      sub_base_reg <= head_base;
      sub_blocks_reg <= head_blocks;
    end else if (step_start) begin
      sort_reg <= 1'b1;
    end
  end

  assign done = (lane_state_reg == LANE_DONE);

  always @(posedge clk) begin
    if (!rst_n || start) fresh_reg <= 1'b1;
    else if (reader_load) fresh_reg <= 1'b0;
  end
  assign bitmap_clear = reader_load && fresh_reg;

endmodule
