`include "icu_defs.vh"

module icu_enc_lane #(
    parameter LANES = 4,
    parameter LANE = 0,
    parameter MAX_COLUMNS = 2048,
    parameter SAMPLE_BITS = 16,
    parameter BUFFER_WORDS = 1 << $clog2(MAX_COLUMNS * 19 / 64 * (4 / LANES) + 64),
    parameter MAG_BITS = SAMPLE_BITS + 5,
    parameter COEF_BITS = MAG_BITS + 1,
    parameter QUAD_BITS = 4 * COEF_BITS,
    parameter COEF_ADDR_BITS = $clog2(8 * MAX_COLUMNS / LANES),
    parameter LENGTH_BITS = $clog2(MAX_COLUMNS * 19),
    parameter BUFFER_ADDR_BITS = $clog2(BUFFER_WORDS)
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        start,
    input  wire                        flush,
    input  wire                        stop,
    input  wire [ `ICU_WIDTH_BITS-1:0] cfg_width,
    input  wire [                 2:0] cfg_levels,
    input  wire [ `ICU_PLANE_BITS-1:0] cfg_n_top,
    input  wire [ `ICU_PLANE_BITS-1:0] cfg_final,
    output wire                        busy,
    output wire                        done,
    output wire                        cr_en,
    output wire [  COEF_ADDR_BITS-1:0] cr_addr,
    input  wire [       QUAD_BITS-1:0] cr_quad,
    input  wire [ `ICU_PLANE_BITS-1:0] cr_dmax,
    input  wire [ `ICU_PLANE_BITS-1:0] cr_gmax,
    input  wire                        cr_corr,
    input  wire                        cr_uncorr,
    output wire                        ecc_corrected,
    output wire                        ecc_uncorrectable,
    output wire                        part_valid,
    input  wire                        part_ready,
    output wire [     LENGTH_BITS-1:0] part_bits,
    output wire [  BUFFER_ADDR_BITS:0] part_progress,
    input  wire                        buffer_read_enable,
    input  wire [BUFFER_ADDR_BITS-1:0] buffer_read_address,
    output wire [                63:0] buffer_read_data,
    input  wire [  BUFFER_ADDR_BITS:0] buffer_release
);

  localparam SUBS = 4 / LANES;
  localparam SLOT_BITS = (SUBS > 1) ? $clog2(SUBS) : 1;
  localparam ENTRY_BITS = $clog2(2 * MAX_COLUMNS);
  localparam ENTRY_COUNT_BITS = ENTRY_BITS + 1;
  localparam STATE_ADDR_BITS = (SUBS > 1) ? (ENTRY_BITS + SLOT_BITS) : ENTRY_BITS;
  localparam CR_LATENCY = 3;
  localparam QUEUE_DEPTH = 8;
  localparam QUEUE_COUNT_BITS = $clog2(QUEUE_DEPTH + 1);
  localparam STATE_WORD_BITS = 6;
  localparam SLOTS = 10;
  localparam PLANE_BITS = `ICU_PLANE_BITS;
  localparam QUEUE_BITS = 1 + ENTRY_BITS + 1 + 1 + STATE_WORD_BITS + QUAD_BITS + 2 * PLANE_BITS;
  localparam SETUP_CYCLES = 3'd4;
  localparam PART_QUEUE_DEPTH = 8 * SUBS;

  // control states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SETUP = 3'd1;
  localparam [2:0] ST_SCAN = 3'd2;
  localparam [2:0] ST_DRAIN = 3'd3;
  localparam [2:0] ST_PART_END = 3'd4;

  // set states
  localparam [1:0] SET_IDLE = `ICU_SET_IDLE;
  localparam [1:0] SET_TYPE_A = `ICU_SET_TYPE_A;
  localparam [1:0] SET_TYPE_B = `ICU_SET_TYPE_B;
  localparam [1:0] SET_DONE = `ICU_SET_DONE;

  // geometry
  wire [2:0] quad_shift;
  // a lane uses only the limits of its own sub-streams, and the stride only when it has several
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ENTRY_COUNT_BITS-1:0] stride_entries;
  wire [4*ENTRY_COUNT_BITS-1:0] entry_limit;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [4:0] unused_field_width;

  icu_enc_geometry #(
      .ENTRY_COUNT_BITS(ENTRY_COUNT_BITS),
      .FIELD_WIDTH_BITS(5)
  ) u_geometry (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_width(cfg_width),
      .cfg_levels(cfg_levels),
      .quad_shift(quad_shift),
      .stride_entries(stride_entries),
      .entry_limit(entry_limit),
      .field_width(unused_field_width)
  );

  // control registers
  reg [2:0] state_reg;
  reg [2:0] setup_count_reg;
  reg [PLANE_BITS-1:0] plane_reg;
  reg [PLANE_BITS-1:0] final_reg;
  reg [SLOT_BITS-1:0] slot_reg;
  reg sort_reg;
  reg [1:0] group_reg;
  reg [1:0] last_group_reg;
  reg [ENTRY_BITS:0] position_reg;
  reg [COEF_ADDR_BITS-1:0] slot_base_reg;
  reg done_reg;
  reg scan_init_reg;

  wire pipeline_empty;
  wire part_end;
  wire part_room;

  // scan of the active sub-stream
  wire scan_found;
  wire [ENTRY_BITS-1:0] scan_entry;
  wire issue_sort_bit;
  wire issue_written;
  wire [SUBS-1:0] slot_found;
  wire [SUBS*ENTRY_BITS-1:0] slot_entry;
  wire [SUBS-1:0] slot_sort_bit;
  wire [SUBS-1:0] slot_written;
  reg [ENTRY_BITS-1:0] issue_entry_reg;

  reg update_valid_reg;
  reg [ENTRY_BITS-1:0] update_entry_reg;
  reg [STATE_WORD_BITS-1:0] update_word_reg;
  reg update_work_reg;
  reg update_any_sig_reg;
  reg update_split_reg;
  reg [5:0] update_child_bit_reg;
  reg [3:0] update_child_mask_reg;

  genvar s;
  generate
    for (s = 0; s < SUBS; s = s + 1) begin : g_slot
      localparam integer SUB = LANE + LANES * s;
      icu_enc_scan #(
          .ENTRY_BITS(ENTRY_BITS)
      ) u_scan (
          .clk(clk),
          .rst_n(rst_n),
          .init(scan_init_reg),
          .cfg_quad_shift(quad_shift),
          .cfg_entry_limit(entry_limit[SUB*ENTRY_COUNT_BITS+:ENTRY_COUNT_BITS]),
          .find_sort(sort_reg),
          .find_group(group_reg),
          .find_position(position_reg),
          .found(slot_found[s]),
          .found_entry(slot_entry[s*ENTRY_BITS+:ENTRY_BITS]),
          .lookup_entry(issue_entry_reg),
          .lookup_sort(slot_sort_bit[s]),
          .lookup_written(slot_written[s]),
          .update_valid(update_valid_reg && (slot_reg == s)),
          .update_entry(update_entry_reg),
          .update_work(update_work_reg),
          .update_any_sig(update_any_sig_reg),
          .update_split(update_split_reg),
          .update_child_bit(update_child_bit_reg),
          .update_child_mask(update_child_mask_reg)
      );
    end
  endgenerate

  assign scan_found = slot_found[slot_reg];
  assign scan_entry = slot_entry[slot_reg*ENTRY_BITS+:ENTRY_BITS];
  assign issue_sort_bit = slot_sort_bit[slot_reg];
  assign issue_written = slot_written[slot_reg];

  // issue
  reg [QUEUE_COUNT_BITS-1:0] credit_count_reg;
  wire queue_pop;
  wire issue = (state_reg == ST_SCAN) && scan_found && (credit_count_reg < QUEUE_DEPTH[QUEUE_COUNT_BITS-1:0]);
  wire scan_exhausted = (state_reg == ST_SCAN) && !scan_found;

  // next slot base
  wire [SLOT_BITS-1:0] slot_next = slot_reg + 1'b1;
  // the sub-streams of one lane share its bank at multiples of the stride
  wire [COEF_ADDR_BITS-1:0] slot_next_base;
  generate
    if (SUBS > 1) begin : g_slot_base
      wire [COEF_ADDR_BITS-1:0] stride_wide = {
        {(COEF_ADDR_BITS - ENTRY_COUNT_BITS) {1'b0}}, stride_entries
      };
      assign slot_next_base = (slot_next[0] ? stride_wide : {COEF_ADDR_BITS{1'b0}}) +
          ((SUBS > 2 && slot_next[SLOT_BITS-1]) ? (stride_wide << 1) : {COEF_ADDR_BITS{1'b0}});
    end else begin : g_slot_base_single
      assign slot_next_base = {COEF_ADDR_BITS{1'b0}};
    end
  endgenerate
  wire last_slot = (slot_reg == SUBS[SLOT_BITS-1:0] - 1'b1);
  wire last_group = (group_reg == last_group_reg);
  wire [1:0] last_group_of_levels = (cfg_levels < 3'd3) ? 2'd0 : (cfg_levels[1:0] - 2'd2);

  always @(posedge clk) begin
    if (!rst_n || flush || stop) begin
      state_reg <= ST_IDLE;
      setup_count_reg <= 3'd0;
      plane_reg <= {PLANE_BITS{1'b0}};
      final_reg <= {PLANE_BITS{1'b0}};
      slot_reg <= {SLOT_BITS{1'b0}};
      sort_reg <= 1'b0;
      group_reg <= 2'd0;
      last_group_reg <= 2'd0;
      position_reg <= {(ENTRY_BITS + 1) {1'b0}};
      slot_base_reg <= {COEF_ADDR_BITS{1'b0}};
      done_reg <= 1'b0;
      scan_init_reg <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      scan_init_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg <= ST_SETUP;
            setup_count_reg <= 3'd0;
            plane_reg <= cfg_n_top - 1'b1;
            final_reg <= cfg_final;
            last_group_reg <= last_group_of_levels;
            slot_reg <= {SLOT_BITS{1'b0}};
            slot_base_reg <= {COEF_ADDR_BITS{1'b0}};
            sort_reg <= 1'b0;
            group_reg <= 2'd0;
            position_reg <= {(ENTRY_BITS + 1) {1'b0}};
          end
        end
        ST_SETUP: begin
          setup_count_reg <= setup_count_reg + 1'b1;
          if (setup_count_reg == SETUP_CYCLES - 3'd1) scan_init_reg <= 1'b1;
          if (setup_count_reg == SETUP_CYCLES) begin
            if (cfg_n_top <= cfg_final) begin
              state_reg <= ST_IDLE;
              done_reg  <= 1'b1;
            end else begin
              state_reg <= ST_SCAN;
            end
          end
        end
        ST_SCAN: begin
          if (issue) begin
            position_reg <= {1'b0, scan_entry} + 1'b1;
          end else if (scan_exhausted) begin
            position_reg <= {(ENTRY_BITS + 1) {1'b0}};
            if (sort_reg) begin
              state_reg <= ST_DRAIN;
            end else if (!last_group) begin
              group_reg <= group_reg + 1'b1;
            end else begin
              sort_reg  <= 1'b1;
              group_reg <= 2'd0;
            end
          end
        end
        // a split sets entries of the next group, so the pipeline empties before that group is searched
        ST_DRAIN: begin
          if (pipeline_empty) begin
            if (!last_group) begin
              group_reg <= group_reg + 1'b1;
              state_reg <= ST_SCAN;
            end else begin
              state_reg <= ST_PART_END;
            end
          end
        end
        ST_PART_END: begin
          if (part_room) begin
            sort_reg  <= 1'b0;
            group_reg <= 2'd0;
            if (!last_slot) begin
              slot_reg <= slot_next;
              slot_base_reg <= slot_next_base;
              state_reg <= ST_SCAN;
            end else if (plane_reg == final_reg) begin
              state_reg <= ST_IDLE;
              done_reg  <= 1'b1;
            end else begin
              slot_reg <= {SLOT_BITS{1'b0}};
              slot_base_reg <= {COEF_ADDR_BITS{1'b0}};
              plane_reg <= plane_reg - 1'b1;
              state_reg <= ST_SCAN;
            end
          end
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  assign part_end = (state_reg == ST_PART_END) && part_room;
  assign busy = (state_reg != ST_IDLE);
  assign done = done_reg;

  // coefficient and state reads
  reg issue_valid_reg;
  reg issue_sort_reg;
  reg [CR_LATENCY-1:0] delay_valid_reg;
  reg [CR_LATENCY-1:0] delay_sort_reg;
  reg [CR_LATENCY*ENTRY_BITS-1:0] delay_entry_reg;
  reg [CR_LATENCY-1:0] delay_spec_reg;
  reg [CR_LATENCY-1:0] delay_written_reg;
  reg [STATE_WORD_BITS-1:0] delay_word_reg[1:CR_LATENCY-1];
  wire [STATE_WORD_BITS-1:0] state_read_word;
  wire clear_pipeline = !rst_n || flush || stop || start;

  always @(posedge clk) begin
    if (clear_pipeline) begin
      issue_valid_reg <= 1'b0;
      delay_valid_reg <= {CR_LATENCY{1'b0}};
    end else begin
      issue_valid_reg <= issue;
      delay_valid_reg <= {delay_valid_reg[CR_LATENCY-2:0], issue_valid_reg};
    end
  end

  integer k;
  always @(posedge clk) begin
    issue_sort_reg <= sort_reg;
    issue_entry_reg <= scan_entry;
    delay_sort_reg <= {delay_sort_reg[CR_LATENCY-2:0], issue_sort_reg};
    delay_entry_reg <= {delay_entry_reg[(CR_LATENCY-1)*ENTRY_BITS-1:0], issue_entry_reg};
    // an entry whose sorting bit is still clear was offered ahead of its parent's split
    delay_spec_reg <= {delay_spec_reg[CR_LATENCY-2:0], issue_sort_reg && !issue_sort_bit};
    delay_written_reg <= {delay_written_reg[CR_LATENCY-2:0], issue_written};
    delay_word_reg[1] <= state_read_word;
    for (k = 2; k < CR_LATENCY; k = k + 1) delay_word_reg[k] <= delay_word_reg[k-1];
  end

  assign cr_en   = issue_valid_reg;
  assign cr_addr = slot_base_reg + {{(COEF_ADDR_BITS - ENTRY_BITS) {1'b0}}, issue_entry_reg};

  wire [STATE_ADDR_BITS-1:0] state_read_address;
  wire [STATE_ADDR_BITS-1:0] state_write_address;
  generate
    if (SUBS > 1) begin : g_state_address_slot
      assign state_read_address  = {slot_reg, issue_entry_reg};
      assign state_write_address = {slot_reg, update_entry_reg};
    end else begin : g_state_address
      assign state_read_address  = issue_entry_reg;
      assign state_write_address = update_entry_reg;
    end
  endgenerate

  // a read never meets the write-back of the same entry: each entry is visited once per step, and
  // the pipeline drains between the sorting step and the next refinement step
  icu_ram_1r1w #(
      .DEPTH(1 << STATE_ADDR_BITS),
      .WIDTH(STATE_WORD_BITS)
  ) u_state_ram (
      .clk(clk),
      .re(issue_valid_reg),
      .raddr(state_read_address),
      .rdata(state_read_word),
      .we(update_valid_reg),
      .waddr(state_write_address),
      .wdata(update_word_reg)
  );

  // entry queue, sized by the credits so the fixed-latency reads always land
  wire arrive = delay_valid_reg[CR_LATENCY-1];
  // read by the bound checker: the credits keep the queue from overflowing
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire queue_out_valid;
  wire [QUEUE_BITS-1:0] queue_out_data;
  wire [QUEUE_COUNT_BITS-1:0] unused_queue_count;
  wire [QUEUE_BITS-1:0] queue_in_data = {
    delay_sort_reg[CR_LATENCY-1],
    delay_entry_reg[(CR_LATENCY-1)*ENTRY_BITS+:ENTRY_BITS],
    delay_spec_reg[CR_LATENCY-1],
    delay_written_reg[CR_LATENCY-1],
    delay_word_reg[CR_LATENCY-1],
    cr_quad,
    cr_dmax,
    cr_gmax
  };

  icu_fifo #(
      .WIDTH(QUEUE_BITS),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush || stop || start),
      .in_valid(arrive),
      .in_ready(queue_in_ready),
      .in_data(queue_in_data),
      .out_valid(queue_out_valid),
      .out_ready(queue_pop),
      .out_data(queue_out_data),
      .count(unused_queue_count)
  );

  always @(posedge clk) begin
    if (clear_pipeline) credit_count_reg <= {QUEUE_COUNT_BITS{1'b0}};
    else
      credit_count_reg <= credit_count_reg + {{(QUEUE_COUNT_BITS - 1) {1'b0}}, issue} -
        {{(QUEUE_COUNT_BITS - 1) {1'b0}}, queue_pop};
  end

  // ecc reports
  reg ecc_corrected_reg;
  reg ecc_uncorrectable_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_corrected_reg <= 1'b0;
      ecc_uncorrectable_reg <= 1'b0;
    end else begin
      ecc_corrected_reg <= arrive && cr_corr;
      ecc_uncorrectable_reg <= arrive && cr_uncorr;
    end
  end
  assign ecc_corrected = ecc_corrected_reg;
  assign ecc_uncorrectable = ecc_uncorrectable_reg;

  // queue head fields
  wire load_sort;
  wire [ENTRY_BITS-1:0] load_entry;
  wire load_spec;
  wire load_written;
  wire [STATE_WORD_BITS-1:0] load_word;
  wire [QUAD_BITS-1:0] load_quad;
  wire [PLANE_BITS-1:0] load_dmax;
  wire [PLANE_BITS-1:0] load_gmax;
  assign {load_sort, load_entry, load_spec, load_written, load_word, load_quad, load_dmax, load_gmax} = queue_out_data;

  // decision stage registers
  reg dec_valid_reg;
  reg [SLOTS-1:0] dec_slots_reg;
  reg [SLOTS-1:0] dec_bit_reg;
  reg [SLOTS-1:0] dec_sign_valid_reg;
  reg [SLOTS-1:0] dec_sign_reg;
  reg dec_write_reg;
  reg dec_zero_reg;
  reg [ENTRY_BITS-1:0] dec_entry_reg;
  reg [STATE_WORD_BITS-1:0] dec_word_reg;
  reg dec_work_reg;
  reg dec_any_sig_reg;
  reg dec_split_reg;
  reg [5:0] dec_child_bit_reg;
  reg [3:0] dec_child_mask_reg;
  reg split_zero_reg;

  wire stall;
  wire [SLOTS-1:0] emit_slot = dec_slots_reg & (~dec_slots_reg + 1'b1);
  wire [SLOTS-1:0] remaining_slots = dec_slots_reg & ~emit_slot;
  wire emit = dec_valid_reg && !stall && (dec_slots_reg != {SLOTS{1'b0}});
  wire retire = dec_valid_reg && !stall && (remaining_slots == {SLOTS{1'b0}});
  assign queue_pop = queue_out_valid && (!dec_valid_reg || retire);

  // entry decode
  wire [ENTRY_BITS-1:0] quad_mask = ~({ENTRY_BITS{1'b1}} << quad_shift);
  wire [ENTRY_BITS-1:0] load_q = load_entry & quad_mask;
  wire load_q_zero = (load_q == {ENTRY_BITS{1'b0}});
  wire [2:0] grandchild_shift = quad_shift - 3'd2;
  wire load_has_grandchildren = (quad_shift >= 3'd2) && (load_q_zero || ((load_q >> grandchild_shift) == {ENTRY_BITS{1'b0}}));
  wire split_seen = (retire && dec_zero_reg) ? dec_split_reg : split_zero_reg;

  wire [1:0] load_state = load_written ? load_word[5:4] : ((load_spec && !split_seen) ? SET_IDLE : SET_TYPE_A);
  wire [3:0] load_sig = load_written ? load_word[3:0] : 4'b0000;

  // coefficient tests
  reg [3:0] coef_sig;
  reg [3:0] coef_refine;
  reg [3:0] coef_sign;
  integer j;
  always @(*) begin
    for (j = 0; j < 4; j = j + 1) begin
      coef_sig[j] = ((load_quad[j*COEF_BITS+:MAG_BITS] >> plane_reg) != {MAG_BITS{1'b0}});
      coef_refine[j] = load_quad[j*COEF_BITS+{27'd0, plane_reg}];
      coef_sign[j] = load_quad[j*COEF_BITS+COEF_BITS-1];
    end
  end

  // sorting visit
  wire load_reached = (load_state == SET_TYPE_B) || (load_state == SET_DONE);
  wire [3:0] reached = {{3{load_reached}}, load_reached || load_q_zero};
  wire [3:0] step_one = reached & ~load_sig;
  wire is_type_a = (load_state == SET_TYPE_A);
  wire set_test = (load_dmax > plane_reg);
  wire [3:0] step_two = (is_type_a && set_test) ? {3'b111, !load_q_zero} : 4'b0000;
  wire [1:0] after_a = !is_type_a ? load_state : (!set_test ? SET_TYPE_A : (load_has_grandchildren ? SET_TYPE_B : SET_DONE));
  wire level_test_valid = (after_a == SET_TYPE_B);
  wire level_test = (load_gmax > plane_reg);
  wire split = level_test_valid && level_test;
  wire [1:0] state_new = split ? SET_DONE : after_a;
  wire [3:0] sig_new = load_sig | ((step_one | step_two) & coef_sig);
  wire reached_new = (state_new == SET_TYPE_B) || (state_new == SET_DONE);
  wire [3:0] reached_after = {{3{reached_new}}, reached_new || load_q_zero};
  wire work_new = (state_new == SET_TYPE_A) || (state_new == SET_TYPE_B) || ((reached_after & ~sig_new) != 4'b0000);

  wire [SLOTS-1:0] sort_slots = {level_test_valid, step_two, is_type_a, step_one};
  wire [SLOTS-1:0] sort_bits = {level_test, coef_sig, set_test, coef_sig};
  wire [SLOTS-1:0] sort_sign_valid = {1'b0, coef_sig, 1'b0, coef_sig};
  wire [SLOTS-1:0] sort_signs = {1'b0, coef_sign, 1'b0, coef_sign};
  wire [SLOTS-1:0] refine_slots = {6'd0, load_sig};
  wire [SLOTS-1:0] refine_bits = {6'd0, coef_refine};

  // children of q sit at 4q in the same block, and a block never spans two bitmap words
  wire [5:0] child_bit = load_q_zero ? load_entry[5:0] : (load_entry[5:0] + {load_q[4:0], 1'b0} + load_q[5:0]);

  always @(posedge clk) begin
    if (clear_pipeline) begin
      dec_valid_reg  <= 1'b0;
      split_zero_reg <= 1'b0;
    end else begin
      if (queue_pop) dec_valid_reg <= 1'b1;
      else if (retire) dec_valid_reg <= 1'b0;
      if (retire && dec_zero_reg) split_zero_reg <= dec_split_reg;
    end
  end

  always @(posedge clk) begin
    if (queue_pop) begin
      dec_slots_reg <= load_sort ? sort_slots : refine_slots;
      dec_bit_reg <= load_sort ? sort_bits : refine_bits;
      dec_sign_valid_reg <= load_sort ? sort_sign_valid : {SLOTS{1'b0}};
      dec_sign_reg <= sort_signs;
      dec_write_reg <= load_sort && (load_state != SET_IDLE);
      dec_zero_reg <= load_sort && load_q_zero;
      dec_entry_reg <= load_entry;
      dec_word_reg <= {state_new, sig_new};
      dec_work_reg <= work_new;
      dec_any_sig_reg <= (sig_new != 4'b0000);
      dec_split_reg <= split;
      dec_child_bit_reg <= child_bit;
      dec_child_mask_reg <= {3'b111, !load_q_zero};
    end else if (emit) begin
      dec_slots_reg <= remaining_slots;
    end
  end

  // write-back
  always @(posedge clk) begin
    if (clear_pipeline) update_valid_reg <= 1'b0;
    else update_valid_reg <= retire && dec_write_reg;
  end

  always @(posedge clk) begin
    update_entry_reg <= dec_entry_reg;
    update_word_reg <= dec_word_reg;
    update_work_reg <= dec_work_reg;
    update_any_sig_reg <= dec_any_sig_reg;
    update_split_reg <= dec_split_reg;
    update_child_bit_reg <= dec_child_bit_reg;
    update_child_mask_reg <= dec_child_mask_reg;
  end

  assign pipeline_empty = (credit_count_reg == {QUEUE_COUNT_BITS{1'b0}}) && !dec_valid_reg && !update_valid_reg;

  // bit packing
  wire emit_bit = |(emit_slot & dec_bit_reg);
  wire emit_pair = |(emit_slot & dec_sign_valid_reg);
  wire emit_sign = |(emit_slot & dec_sign_reg);
  wire packer_word_valid;
  wire [63:0] packer_word;
  wire length_valid;
  wire [LENGTH_BITS-1:0] length_bits;
  wire [BUFFER_ADDR_BITS:0] packer_words;
  wire buffer_room;
  // read by the bound checker against the release pointer
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BUFFER_ADDR_BITS:0] buffer_write_pointer;
  /* verilator lint_on UNUSEDSIGNAL */
  wire part_queue_ready;
  wire [$clog2(PART_QUEUE_DEPTH+1)-1:0] unused_part_count;

  assign stall = !buffer_room;
  assign part_room = buffer_room && part_queue_ready;

  icu_bit_packer #(
      .LENGTH_BITS(LENGTH_BITS),
      .WORD_COUNT_BITS(BUFFER_ADDR_BITS + 1)
  ) u_packer (
      .clk(clk),
      .rst_n(rst_n),
      .clear(flush || start),
      .in_valid(emit),
      .in_pair(emit_pair),
      .in_bits({emit_bit, emit_sign}),
      .part_end(part_end),
      .word_valid(packer_word_valid),
      .word_data(packer_word),
      .length_valid(length_valid),
      .length_bits(length_bits),
      .part_words(packer_words)
  );

  icu_lane_buffer #(
      .WORDS(BUFFER_WORDS)
  ) u_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .clear(flush || start),
      .write_valid(packer_word_valid),
      .write_data(packer_word),
      .has_room(buffer_room),
      .write_pointer(buffer_write_pointer),
      .read_enable(buffer_read_enable),
      .read_address(buffer_read_address),
      .read_data(buffer_read_data),
      .release_pointer(buffer_release)
  );

  // lengths of eight passes, so the queue does not hold the lane back before its buffer fills
  icu_fifo #(
      .WIDTH(LENGTH_BITS),
      .DEPTH(PART_QUEUE_DEPTH)
  ) u_part_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush || start),
      .in_valid(length_valid),
      .in_ready(part_queue_ready),
      .in_data(length_bits),
      .out_valid(part_valid),
      .out_ready(part_ready),
      .out_data(part_bits),
      .count(unused_part_count)
  );

  assign part_progress = packer_words;

endmodule
