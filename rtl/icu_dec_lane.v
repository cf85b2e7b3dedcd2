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
    // quads never written read as zero, which the updates rely on
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                 yl_rd_written,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                 yl_rd_corr,
    input  wire                 yl_rd_uncorr,
    output wire                 yl_wr_en,
    output wire [ADDR_BITS-1:0] yl_wr_addr,
    output wire [QUAD_BITS-1:0] yl_wr_quad
);

  localparam WORDS = BANK_QUADS / 4;
  localparam WORD_BITS = ADDR_BITS - 2;
  localparam DATA_BITS = 24;
  localparam PART_BITS = 1 + 2 + 5 + 7 + LENGTH_BITS;
  localparam QUEUE_DEPTH = 4;

  localparam [2:0] LANE_IDLE = 3'd0;
  localparam [2:0] LANE_PART = 3'd1;
  localparam [2:0] LANE_START = 3'd2;
  localparam [2:0] LANE_RUN = 3'd3;
  localparam [2:0] LANE_DISCARD = 3'd4;
  localparam [2:0] LANE_FINISH = 3'd5;
  localparam [2:0] LANE_DONE = 3'd6;

  reg [2:0] lane_state_reg;
  reg [4:0] plane_reg;
  reg ecc_error_reg;
  reg ecc_corr_reg;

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
  wire [1:0] consume;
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

  // part geometry, registered when the part is taken
  wire [1:0] head_group = (LANES == 1) ? head_sub : (LANES == 2) ? {1'b0, head_sub[1]} : 2'd0;
  wire [BLOCK_BITS-1:0] head_blocks = cfg_blocks[head_sub*BLOCK_BITS+:BLOCK_BITS];
  wire [BLOCK_BITS-1:0] group_stride = (cfg_stride + {{(BLOCK_BITS - 2) {1'b0}}, 2'd3}) >> 2;
  wire [BLOCK_BITS-1:0] head_block_base = (head_group[1] ? (cfg_stride << 1) : {BLOCK_BITS{1'b0}}) +
      (head_group[0] ? cfg_stride : {BLOCK_BITS{1'b0}});
  wire [BLOCK_BITS-1:0] head_group_base = (head_group[1] ? (group_stride << 1) : {BLOCK_BITS{1'b0}}) +
      (head_group[0] ? group_stride : {BLOCK_BITS{1'b0}});
  wire [BLOCK_BITS-1:0] head_groups = (head_blocks + {{(BLOCK_BITS - 2) {1'b0}}, 2'd3}) >> 2;
  wire [3:0] block_shift = (cfg_levels == 3'd4) ? 4'd4 : (cfg_levels == 3'd3) ? 4'd2 : 4'd0;

  reg [BLOCK_BITS-1:0] block_base_reg;
  reg [WORD_BITS-1:0] state_base_reg;
  reg [WORD_BITS:0] state_end_reg;
  reg [WORD_BITS-1:0] group_base_reg;
  reg [WORD_BITS:0] group_end_reg;
  reg [WORD_BITS-1:0] group_last_reg;
  reg [3:0] last_members_reg;
  reg [1:0] sub_reg;

  // only the one-lane build offsets sub-streams, and its bank holds 4 x S x Q quads
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off WIDTHEXPAND */
  always @(posedge clk) begin
    if (reader_load) begin
      plane_reg <= head_plane;
      sub_reg <= head_sub;
      block_base_reg <= head_block_base;
      state_base_reg <= head_block_base << block_shift;
      state_end_reg <= ({1'b0, head_block_base} + head_blocks) << block_shift;
      group_base_reg <= head_group_base;
      group_end_reg <= {1'b0, head_group_base} + head_groups;
      group_last_reg <= head_group_base + head_groups - 1'b1;
      last_members_reg <= (head_blocks[1:0] == 2'd0) ? 4'b1111 : (4'b0001 << head_blocks[1:0]) - 4'd1;
    end
  end

  // bases of the part waiting at the head, whose first chunks the summary loads once the search ends
  reg next_part_reg;
  reg [WORD_BITS-1:0] next_state_base_reg;
  reg [WORD_BITS-1:0] next_group_base_reg;
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      next_part_reg <= 1'b0;
    end else begin
      next_part_reg <= part_fifo_valid && !head_end;
    end
    next_state_base_reg <= head_block_base << block_shift;
    next_group_base_reg <= head_group_base;
  end
  /* verilator lint_on WIDTHEXPAND */
  /* verilator lint_on WIDTHTRUNC */

  // visit order
  wire fetch_finished;
  wire fetch_sorting;
  wire [2:0] fetch_phase;
  wire fetch_credit;
  wire summary_room;
  wire child_fast;
  wire level_entry;
  wire wait_valid;
  wire [WORD_BITS-1:0] wait_addr;
  wire wait_written;
  wire pick_valid;
  wire pick_step;
  wire [2:0] pick_phase;
  wire [WORD_BITS:0] pick_front;
  wire open_valid;
  wire [WORD_BITS-1:0] open_addr;
  wire limit_valid;
  wire [WORD_BITS:0] limit;
  wire f1_valid;
  wire f1_step;
  wire [2:0] f1_phase;
  wire [WORD_BITS-1:0] f1_addr;
  wire [WORD_BITS-1:0] f1_group;
  wire f1_state_written;
  wire f1_group_written;
  wire stop;
  wire pipe_abort = flush || stop;
  wire fetch_start = (lane_state_reg == LANE_START);
  wire fetch_quiet;

  wire dec_active;
  wire visit_done;
  wire dec_step;
  wire [2:0] dec_phase;
  wire [BLOCK_BITS-1:0] dec_block;
  wire dec_write_en;
  wire dec_group;
  wire [WORD_BITS-1:0] dec_addr;
  wire [DATA_BITS-1:0] dec_final;
  wire dec_refine;
  wire dec_sort;
  wire dec_root;
  wire dec_band;
  wire child_en;
  wire [WORD_BITS-1:0] child_addr;
  wire members_en;
  wire [WORD_BITS-1:0] members_addr;
  wire [2:0] child_phase = dec_phase + 3'd1;
  wire [3:0] members_mask;

  icu_dec_visit #(
      .WORDS    (WORDS),
      .WORD_BITS(WORD_BITS)
  ) u_visit (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (start),
      .discard            (flush),
      .cfg_levels         (cfg_levels),
      .start              (fetch_start),
      .abort              (pipe_abort),
      .sub                (sub_reg),
      .state_base         (state_base_reg),
      .state_end          (state_end_reg),
      .group_base         (group_base_reg),
      .group_end          (group_end_reg),
      .next_valid         (next_part_reg),
      .next_state_base    (next_state_base_reg),
      .next_group_base    (next_group_base_reg),
      .finished           (fetch_finished),
      .sorting            (fetch_sorting),
      .phase              (fetch_phase),
      .credit             (fetch_credit),
      .summary_room       (summary_room),
      .limit_valid        (limit_valid),
      .limit              (limit),
      .skip               (child_fast),
      .quiet              (fetch_quiet),
      .level_entry        (level_entry),
      .wait_valid_reg     (wait_valid),
      .wait_addr_reg      (wait_addr),
      .wait_written       (wait_written),
      .pick_valid_reg     (pick_valid),
      .pick_step_reg      (pick_step),
      .pick_phase_reg     (pick_phase),
      .pick_front         (pick_front),
      .issue_valid_reg    (f1_valid),
      .issue_step_reg     (f1_step),
      .issue_phase_reg    (f1_phase),
      .issue_addr_reg     (f1_addr),
      .issue_group_reg    (f1_group),
      .issue_state_written(f1_state_written),
      .issue_group_written(f1_group_written),
      .state_update_en    (dec_write_en && !dec_group),
      .state_update_phase (dec_phase),
      .state_update_addr  (dec_addr),
      .state_update_refine(dec_refine),
      .state_update_sort  (dec_sort),
      .group_update_en    (dec_write_en && dec_group),
      .group_update_addr  (dec_addr),
      .group_update_refine(dec_refine),
      .group_update_root  (dec_root),
      .group_update_band  (dec_band),
      .child_en           (child_en),
      .child_phase        (child_phase),
      .child_addr         (child_addr),
      .members_en         (members_en),
      .members_addr       (members_addr),
      .members_mask       (members_mask)
  );

  // table reads, look-ahead queue and lazy initialisation
  wire load;
  wire next_is_group;
  wire next_step;
  wire [2:0] next_phase;
  wire [WORD_BITS-1:0] next_addr;
  wire [BLOCK_BITS-1:0] next_block;
  wire [DATA_BITS-1:0] load_word;
  wire [3:0] load_members;
  wire fetch_empty;
  wire write_busy;
  wire fetch_run = (lane_state_reg == LANE_RUN) && !stop;

  icu_dec_fetch #(
      .WORDS      (WORDS),
      .WORD_BITS  (WORD_BITS),
      .BLOCK_BITS (BLOCK_BITS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_fetch (
      .clk                (clk),
      .rst_n              (rst_n),
      .abort              (pipe_abort),
      .run                (fetch_run),
      .state_base         (state_base_reg),
      .group_base         (group_base_reg),
      .block_shift        (block_shift),
      .group_last         (group_last_reg),
      .last_members       (last_members_reg),
      .pick_valid         (pick_valid),
      .pick_step          (pick_step),
      .pick_phase         (pick_phase),
      .pick_front         (pick_front),
      .issue_valid        (f1_valid),
      .issue_step         (f1_step),
      .issue_phase        (f1_phase),
      .issue_addr         (f1_addr),
      .issue_group        (f1_group),
      .issue_state_written(f1_state_written),
      .issue_group_written(f1_group_written),
      .search_sorting     (fetch_sorting),
      .search_phase       (fetch_phase),
      .credit             (fetch_credit),
      .summary_room       (summary_room),
      .limit_valid_reg    (limit_valid),
      .limit_reg          (limit),
      .search_wait        (wait_valid),
      .search_wait_addr   (wait_addr),
      .search_wait_written(wait_written),
      .skip               (child_fast),
      .level_entry        (level_entry),
      .decide_active      (dec_active),
      .decide_done        (visit_done),
      .decide_step        (dec_step),
      .decide_phase       (dec_phase),
      .decide_block       (dec_block),
      .write_en           (dec_write_en),
      .write_group        (dec_group),
      .write_addr         (dec_addr),
      .write_word         (dec_final),
      .open_valid         (open_valid),
      .open_addr          (open_addr),
      .child_en           (child_en),
      .child_addr         (child_addr),
      .members_en         (members_en),
      .members_addr       (members_addr),
      .load               (load),
      .load_group         (next_is_group),
      .load_step          (next_step),
      .load_phase         (next_phase),
      .load_addr          (next_addr),
      .load_block         (next_block),
      .load_word          (load_word),
      .load_members       (load_members),
      .empty              (fetch_empty),
      .write_busy         (write_busy)
  );

  // decisions
  wire y_valid;
  wire [ADDR_BITS-1:0] y_addr;
  wire [1:0] y_node;
  wire y_sig;
  wire y_bit;

  icu_dec_decide #(
      .WORD_BITS  (WORD_BITS),
      .ADDR_BITS  (ADDR_BITS),
      .BLOCK_BITS (BLOCK_BITS),
      .LENGTH_BITS(LENGTH_BITS)
  ) u_decide (
      .clk         (clk),
      .rst_n       (rst_n),
      .abort       (flush),
      .cfg_levels  (cfg_levels),
      .state_base  (state_base_reg),
      .block_base  (block_base_reg),
      .load        (load),
      .load_group  (next_is_group),
      .load_step   (next_step),
      .load_phase  (next_phase),
      .load_addr   (next_addr),
      .load_block  (next_block),
      .load_word   (load_word),
      .load_members(load_members),
      .bit0        (bit0),
      .bit1        (bit1),
      .reader_ready(reader_ready),
      .bits_left   (bits_left),
      .consume     (consume),
      .active      (dec_active),
      .visit_done  (visit_done),
      .stop        (stop),
      // decisions are counted by the tests through the hierarchy
      /* verilator lint_off PINCONNECTEMPTY */
      .fire        (),
      /* verilator lint_on PINCONNECTEMPTY */
      .cur_group   (dec_group),
      .cur_step    (dec_step),
      .cur_phase   (dec_phase),
      .cur_addr    (dec_addr),
      .cur_block   (dec_block),
      .final_word  (dec_final),
      .write_en    (dec_write_en),
      .final_refine(dec_refine),
      .final_sort  (dec_sort),
      .final_root  (dec_root),
      .final_band  (dec_band),
      .child_en    (child_en),
      .child_addr  (child_addr),
      .open_valid  (open_valid),
      .open_addr   (open_addr),
      .members_en  (members_en),
      .members_addr(members_addr),
      .members_mask(members_mask),
      .y_valid     (y_valid),
      .y_addr      (y_addr),
      .y_node      (y_node),
      .y_sig       (y_sig),
      .y_bit       (y_bit)
  );

  // reconstruction read-modify-write
  wire update_busy;
  wire update_corr;
  wire update_uncorr;

  icu_dec_update #(
      .COEF_BITS(COEF_BITS),
      .QUAD_BITS(QUAD_BITS),
      .ADDR_BITS(ADDR_BITS)
  ) u_update (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .op_valid    (y_valid),
      .op_addr     (y_addr),
      .op_node     (y_node),
      .op_sig      (y_sig),
      .op_bit      (y_bit),
      .op_plane    (plane_reg),
      .busy        (update_busy),
      .yl_rd_en    (yl_rd_en),
      .yl_rd_addr  (yl_rd_addr),
      .yl_rd_quad  (yl_rd_quad),
      .yl_rd_corr  (yl_rd_corr),
      .yl_rd_uncorr(yl_rd_uncorr),
      .yl_wr_en    (yl_wr_en),
      .yl_wr_addr  (yl_wr_addr),
      .yl_wr_quad  (yl_wr_quad),
      .corr        (update_corr),
      .uncorr      (update_uncorr)
  );

  // corrections are registered like the error flag, so both reach the scheduler in the same cycle
  always @(posedge clk) begin
    if (!rst_n || start) begin
      ecc_error_reg <= 1'b0;
      ecc_corr_reg  <= 1'b0;
    end else begin
      if (update_uncorr) ecc_error_reg <= 1'b1;
      ecc_corr_reg <= update_corr;
    end
  end
  assign ecc_error = ecc_error_reg;
  assign ecc_corr  = ecc_corr_reg;

  // part sequencing
  // the next part is taken as soon as the last one has drained
  wire drained;
  wire part_wanted = (lane_state_reg == LANE_PART) || (reader_idle &&
      (((lane_state_reg == LANE_RUN) && drained && !stop) || (lane_state_reg == LANE_DISCARD)));
  wire take_part = part_wanted && part_fifo_valid;
  assign part_fifo_ready = take_part;
  assign reader_load = take_part && !head_end && (head_length != {LENGTH_BITS{1'b0}});
  assign drained = fetch_finished && fetch_empty && !dec_active;
  assign fetch_quiet = fetch_empty && (!dec_active || visit_done);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      lane_state_reg <= LANE_IDLE;
    end else begin
      case (lane_state_reg)
        LANE_IDLE: if (start) lane_state_reg <= LANE_PART;
        LANE_PART, LANE_RUN, LANE_DISCARD: begin
          if (take_part && head_end) lane_state_reg <= LANE_FINISH;
          else if (reader_load) lane_state_reg <= LANE_START;
          else if (take_part) lane_state_reg <= LANE_PART;
          else if ((lane_state_reg == LANE_RUN) && (stop || drained)) lane_state_reg <= LANE_DISCARD;
          else if ((lane_state_reg == LANE_DISCARD) && reader_idle) lane_state_reg <= LANE_PART;
        end
        LANE_START: lane_state_reg <= LANE_RUN;
        LANE_FINISH: if (!update_busy && !write_busy) lane_state_reg <= LANE_DONE;
        LANE_DONE: lane_state_reg <= LANE_IDLE;
        default: lane_state_reg <= LANE_IDLE;
      endcase
    end
  end

  assign done = (lane_state_reg == LANE_DONE);

endmodule
