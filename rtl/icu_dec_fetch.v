`include "icu_defs.vh"

module icu_dec_fetch #(
    parameter WORDS = 1024,
    parameter WORD_BITS = $clog2(WORDS),
    parameter BLOCK_BITS = 13,
    parameter QUEUE_DEPTH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire abort,
    input wire run,

    input wire [WORD_BITS-1:0] state_base,
    input wire [WORD_BITS-1:0] group_base,
    input wire [          3:0] block_shift,
    input wire [WORD_BITS-1:0] group_last,
    input wire [          3:0] last_members,

    input  wire                 pick_valid,
    input  wire                 pick_step,
    input  wire [          2:0] pick_phase,
    input  wire [  WORD_BITS:0] pick_front,
    input  wire                 issue_valid,
    input  wire                 issue_step,
    input  wire [          2:0] issue_phase,
    input  wire [WORD_BITS-1:0] issue_addr,
    input  wire [WORD_BITS-1:0] issue_group,
    input  wire                 issue_state_written,
    input  wire                 issue_group_written,
    input  wire                 search_sorting,
    input  wire [          2:0] search_phase,
    output wire                 credit,
    input  wire                 summary_room,
    output reg                  limit_valid_reg,
    output reg  [  WORD_BITS:0] limit_reg,
    input  wire                 search_wait,
    input  wire [WORD_BITS-1:0] search_wait_addr,
    input  wire                 search_wait_written,
    input  wire                 level_entry,
    output wire                 skip,

    input wire                  decide_active,
    input wire                  decide_done,
    input wire                  decide_step,
    input wire [           2:0] decide_phase,
    input wire [BLOCK_BITS-1:0] decide_block,
    input wire                  write_en,
    input wire                  write_group,
    input wire [ WORD_BITS-1:0] write_addr,
    input wire [          23:0] write_word,
    input wire                  open_valid,
    input wire [ WORD_BITS-1:0] open_addr,
    input wire                  child_en,
    input wire [ WORD_BITS-1:0] child_addr,
    input wire                  members_en,
    input wire [ WORD_BITS-1:0] members_addr,

    output wire                  load,
    output wire                  load_group,
    output wire                  load_step,
    output wire [           2:0] load_phase,
    output wire [ WORD_BITS-1:0] load_addr,
    output wire [BLOCK_BITS-1:0] load_block,
    output wire [          23:0] load_word,
    output wire [           3:0] load_members,

    output wire empty,
    output wire write_busy
);

  localparam DATA_BITS = 24;
  localparam META_BITS = 1 + 3 + WORD_BITS + WORD_BITS + BLOCK_BITS;
  localparam ENTRY_BITS = META_BITS + 2 * DATA_BITS + 2;
  localparam COUNT_BITS = $clog2(QUEUE_DEPTH + 1);
  localparam INDEX_BITS = $clog2(QUEUE_DEPTH);

  localparam [2:0] PHASE_GROUP = 3'd1;
  localparam [2:0] PHASE_LEVEL1 = 3'd2;

  // an unwritten group word has every band TYPE_A, an activated table word every entry TYPE_A
  localparam [DATA_BITS-1:0] GROUP_INIT = {2'b01, 4'd0, 2'b01, 4'd0, 2'b01, 4'd0, 2'b00, 4'd0};
  localparam [DATA_BITS-1:0] STATE_ACTIVE = {2'b01, 4'd0, 2'b01, 4'd0, 2'b01, 4'd0, 2'b01, 4'd0};

  // table words: state entries, and group sets with the root significance bits
  wire f1_reads_state = (issue_phase >= PHASE_LEVEL1);
  wire f1_reads_group = (issue_phase <= PHASE_LEVEL1);
  wire [DATA_BITS-1:0] state_rdata;
  wire [DATA_BITS-1:0] group_rdata;
  reg wb_valid_reg;
  reg wb_group_reg;
  reg [WORD_BITS-1:0] wb_addr_reg;
  reg [DATA_BITS-1:0] wb_data_reg;

  icu_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(DATA_BITS)
  ) u_state (
      .clk  (clk),
      .re   (issue_valid && f1_reads_state),
      .raddr(issue_addr),
      .rdata(state_rdata),
      .we   (wb_valid_reg && !wb_group_reg),
      .waddr(wb_addr_reg),
      .wdata(wb_data_reg)
  );

  icu_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(DATA_BITS)
  ) u_group (
      .clk  (clk),
      .re   (issue_valid && f1_reads_group),
      .raddr(issue_group),
      .rdata(group_rdata),
      .we   (wb_valid_reg && wb_group_reg),
      .waddr(wb_addr_reg),
      .wdata(wb_data_reg)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_reg <= 1'b0;
    end else begin
      wb_valid_reg <= write_en;
    end
  end

  always @(posedge clk) begin
    if (write_en) begin
      wb_group_reg <= write_group;
      wb_addr_reg  <= write_addr;
      wb_data_reg  <= write_word;
    end
  end

  // a read does not see the word finishing now or the word being written, so
  // both are taken from the write-back instead
  wire f1_state_now = write_en && !write_group && f1_reads_state && (write_addr == issue_addr);
  wire f1_state_late = wb_valid_reg && !wb_group_reg && f1_reads_state && (wb_addr_reg == issue_addr);
  wire f1_group_now = write_en && write_group && f1_reads_group && (write_addr == issue_group);
  wire f1_group_late = wb_valid_reg && wb_group_reg && f1_reads_group && (wb_addr_reg == issue_group);

  reg f2_valid_reg;
  reg [META_BITS-1:0] f2_meta_reg;
  reg f2_state_written_reg;
  reg f2_group_written_reg;
  reg f2_state_patch_reg;
  reg f2_group_patch_reg;
  reg [DATA_BITS-1:0] f2_state_data_reg;
  reg [DATA_BITS-1:0] f2_group_data_reg;

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      f2_valid_reg <= 1'b0;
    end else begin
      f2_valid_reg <= issue_valid;
    end
  end

  // block of the word read; a group word covers four blocks, so its first block needs two bits more
  // than the word index
  localparam WIDE_BITS = WORD_BITS + BLOCK_BITS + 1;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORD_BITS-1:0] state_offset = issue_addr - state_base;
  wire [WORD_BITS-1:0] group_offset = issue_addr - group_base;
  wire [WORD_BITS-1:0] level_block = state_offset >> block_shift;
  wire [WIDE_BITS-1:0] issue_block_wide = f1_reads_state ? {{(WIDE_BITS - WORD_BITS) {1'b0}}, level_block} :
      {{(WIDE_BITS - WORD_BITS - 2) {1'b0}}, group_offset, 2'b00};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BLOCK_BITS-1:0] issue_block = issue_block_wide[BLOCK_BITS-1:0];

  always @(posedge clk) begin
    f2_meta_reg <= {issue_step, issue_phase, issue_addr, issue_group, issue_block};
    f2_state_written_reg <= issue_state_written;
    f2_group_written_reg <= issue_group_written;
    f2_state_patch_reg <= f1_state_now || f1_state_late;
    f2_group_patch_reg <= f1_group_now || f1_group_late;
    f2_state_data_reg <= f1_state_now ? write_word : wb_data_reg;
    f2_group_data_reg <= f1_group_now ? write_word : wb_data_reg;
  end

  // an entry is {meta, group written, group data, state written, state data}
  function automatic [ENTRY_BITS-1:0] snoop;
    input [ENTRY_BITS-1:0] entry;
    input snoop_en;
    input snoop_group;
    input [WORD_BITS-1:0] snoop_addr;
    input [DATA_BITS-1:0] snoop_data;
    reg [2:0] phase;
    reg [WORD_BITS-1:0] addr;
    reg [WORD_BITS-1:0] group;
    begin
      snoop = entry;
      phase = entry[ENTRY_BITS-2-:3];
      addr  = entry[ENTRY_BITS-5-:WORD_BITS];
      group = entry[ENTRY_BITS-5-WORD_BITS-:WORD_BITS];
      if (snoop_en && !snoop_group && (phase >= PHASE_LEVEL1) && (addr == snoop_addr)) begin
        snoop[DATA_BITS:0] = {1'b1, snoop_data};
      end
      if (snoop_en && snoop_group && (phase <= PHASE_LEVEL1) && (group == snoop_addr)) begin
        snoop[2*DATA_BITS+1:DATA_BITS+1] = {1'b1, snoop_data};
      end
    end
  endfunction

  wire [ENTRY_BITS-1:0] f2_entry = {
    f2_meta_reg,
    f2_group_patch_reg || f2_group_written_reg,
    f2_group_patch_reg ? f2_group_data_reg : group_rdata,
    f2_state_patch_reg || f2_state_written_reg,
    f2_state_patch_reg ? f2_state_data_reg : state_rdata
  };
  wire [ENTRY_BITS-1:0] f2_live = snoop(f2_entry, write_en, write_group, write_addr, write_word);

  // look-ahead queue, kept current with every write-back
  reg [ENTRY_BITS-1:0] queue_reg[0:QUEUE_DEPTH-1];
  reg [COUNT_BITS-1:0] queue_count_reg;
  reg [ENTRY_BITS-1:0] queue_live[0:QUEUE_DEPTH-1];
  integer live_index;
  integer shift_index;
  integer frontier_index;
  always @(*) begin
    for (live_index = 0; live_index < QUEUE_DEPTH; live_index = live_index + 1) begin
      queue_live[live_index] = snoop(queue_reg[live_index], write_en, write_group, write_addr, write_word);
    end
  end

  // a child word activated where the search waits is never written yet, so it is
  // queued at once with every entry TYPE_A instead of being read
  wire fast_room = search_wait && !search_wait_written && (search_phase == decide_phase + 3'd1) && !pick_valid &&
      !issue_valid && !f2_valid_reg && (queue_count_reg != QUEUE_DEPTH);
  wire member_fast = members_en && fast_room && (members_addr == search_wait_addr);
  assign skip = (child_en && fast_room && (child_addr == search_wait_addr)) || member_fast;
  wire [ENTRY_BITS-1:0] child_entry = {
    1'b1, search_phase, search_wait_addr, write_addr, decide_block, member_fast, write_word, 1'b0, {DATA_BITS{1'b0}}
  };
  wire in_valid = f2_valid_reg || skip;
  wire [ENTRY_BITS-1:0] in_entry = f2_valid_reg ? f2_live : child_entry;

  wire queue_any = (queue_count_reg != {COUNT_BITS{1'b0}});
  wire next_valid = queue_any || in_valid;
  wire [ENTRY_BITS-1:0] next_entry = queue_any ? queue_live[0] : in_entry;
  // A word is handed to the decisions only while the summaries have room for its pending sets and for those
  // of the word finishing beside it, so the words waiting here need none reserved.
  assign load = run && next_valid && (!decide_active || decide_done) && summary_room;
  wire pop = load && queue_any;
  wire push = in_valid && !(load && !queue_any);

  always @(posedge clk) begin
    if (!rst_n || abort) begin
      queue_count_reg <= {COUNT_BITS{1'b0}};
    end else begin
      queue_count_reg <= queue_count_reg + {{(COUNT_BITS - 1) {1'b0}}, push} - {{(COUNT_BITS - 1) {1'b0}}, pop};
    end
  end

  wire [INDEX_BITS-1:0] push_index = queue_count_reg[INDEX_BITS-1:0] - {{(INDEX_BITS - 1) {1'b0}}, pop};

  always @(posedge clk) begin
    for (shift_index = 0; shift_index < QUEUE_DEPTH; shift_index = shift_index + 1) begin
      if (pop)
        queue_reg[shift_index] <= (shift_index == QUEUE_DEPTH - 1) ? queue_live[shift_index] : queue_live[shift_index+1];
      else queue_reg[shift_index] <= queue_live[shift_index];
    end
    if (push) queue_reg[push_index] <= in_entry;
  end

  wire [COUNT_BITS+1:0] in_flight = {2'b00, queue_count_reg} + {{(COUNT_BITS + 1) {1'b0}}, f2_valid_reg} +
      {{(COUNT_BITS + 1) {1'b0}}, issue_valid} + {{(COUNT_BITS + 1) {1'b0}}, pick_valid};
  assign credit = (in_flight < QUEUE_DEPTH);
  assign empty = !pick_valid && !issue_valid && !f2_valid_reg && !queue_any;
  assign write_busy = wb_valid_reg;

  // first word that an undecided word of the phase before the one searched can
  // still activate, by block for words in flight and exactly for the word under decision
  wire hold_search = search_sorting && (search_phase >= PHASE_LEVEL1);
  wire [2:0] prior_phase = search_phase - 3'd1;
  reg frontier_valid;
  reg [BLOCK_BITS-1:0] frontier_block;
  always @(*) begin
    frontier_valid = 1'b0;
    frontier_block = {BLOCK_BITS{1'b0}};
    if (f2_valid_reg && f2_entry[ENTRY_BITS-1] && (f2_entry[ENTRY_BITS-2-:3] == prior_phase)) begin
      frontier_valid = 1'b1;
      frontier_block = f2_entry[ENTRY_BITS-META_BITS+BLOCK_BITS-1-:BLOCK_BITS];
    end
    for (frontier_index = QUEUE_DEPTH - 1; frontier_index >= 0; frontier_index = frontier_index - 1) begin
      if ((frontier_index < queue_count_reg) && queue_reg[frontier_index][ENTRY_BITS-1] &&
          (queue_reg[frontier_index][ENTRY_BITS-2-:3] == prior_phase)) begin
        frontier_valid = 1'b1;
        frontier_block = queue_reg[frontier_index][ENTRY_BITS-META_BITS+BLOCK_BITS-1-:BLOCK_BITS];
      end
    end
  end

  // only the low bits of the sum are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WIDE_BITS-1:0] frontier_wide = {{(WIDE_BITS - WORD_BITS) {1'b0}}, state_base} +
      ({{(WIDE_BITS - BLOCK_BITS) {1'b0}}, frontier_block} << block_shift);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WORD_BITS:0] frontier_limit = frontier_wide[WORD_BITS:0];

  // Words in the pick and read stages are newer, so they count only when nothing older does. Their
  // block is not known yet, so a level word stands for the start of its own block and a group word
  // for the start of the part.
  wire [WORD_BITS:0] block_mask = {(WORD_BITS + 1) {1'b1}} << block_shift;
  wire issue_prior = issue_valid && issue_step && (issue_phase == prior_phase);
  wire pick_prior = pick_valid && pick_step && (pick_phase == prior_phase);
  wire issue_group_prior = issue_prior && (issue_phase <= PHASE_GROUP);
  wire [WORD_BITS:0] early_limit = issue_prior ? ({1'b0, issue_addr} & block_mask) : pick_front;
  wire queue_open = frontier_valid || issue_prior || pick_prior;
  wire [WORD_BITS:0] queue_limit = issue_group_prior ? {1'b0, state_base} :
      frontier_valid ? frontier_limit : early_limit;
  // a word decided to its end in this clock has made its splits, which the search sees in the next clock
  wire decide_open = decide_active && !decide_done && decide_step && (decide_phase == prior_phase) && open_valid;

  // The limit is registered, which only delays it, because inside one phase it never moves back. A
  // sorting level phase starts with the start of the table as its limit, because the limit of its first
  // clock was computed for the phase before and misses a word issued in the clock the phase is entered.
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      limit_valid_reg <= 1'b0;
    end else begin
      limit_valid_reg <= level_entry || (hold_search && (queue_open || decide_open));
    end
  end

  always @(posedge clk) begin
    limit_reg <= queue_limit;
    if (decide_open && (!queue_open || ({1'b0, open_addr} < queue_limit))) limit_reg <= {1'b0, open_addr};
    if (level_entry) limit_reg <= {1'b0, state_base};
  end

  // lazy initialisation: unwritten words, and level-1 entries whose band split
  wire next_step = next_entry[ENTRY_BITS-1];
  wire [2:0] next_phase = next_entry[ENTRY_BITS-2-:3];
  wire [WORD_BITS-1:0] next_addr = next_entry[ENTRY_BITS-5-:WORD_BITS];
  wire [BLOCK_BITS-1:0] next_block = next_entry[ENTRY_BITS-META_BITS+BLOCK_BITS-1-:BLOCK_BITS];
  wire next_group_written = next_entry[2*DATA_BITS+1];
  wire [DATA_BITS-1:0] next_group_data = next_group_written ? next_entry[2*DATA_BITS:DATA_BITS+1] : GROUP_INIT;
  wire next_state_written = next_entry[DATA_BITS];
  wire [DATA_BITS-1:0] next_state_data = next_entry[DATA_BITS-1:0];
  wire next_is_group = (next_phase <= PHASE_GROUP);

  reg [DATA_BITS-1:0] level1_word;
  integer e;
  always @(*) begin
    level1_word = next_state_written ? next_state_data : {DATA_BITS{1'b0}};
    for (e = 1; e < 4; e = e + 1) begin
      if ((level1_word[6*e+4+:2] == `ICU_SET_IDLE) && (next_group_data[6*e+4+:2] == `ICU_SET_DONE)) begin
        level1_word[6*e+4+:2] = `ICU_SET_TYPE_A;
      end
    end
  end

  assign load_group = next_is_group;
  assign load_step = next_step;
  assign load_phase = next_phase;
  assign load_addr = next_addr;
  assign load_block = next_block;
  assign load_word = next_is_group ? next_group_data :
      (next_phase == PHASE_LEVEL1) ? level1_word : (next_state_written ? next_state_data : STATE_ACTIVE);
  assign load_members = (next_addr == group_last) ? last_members : 4'b1111;

endmodule
