`include "icu_defs.vh"

module icu_dec_fetch_formal #(
    parameter WORDS = 32,
    parameter WORD_BITS = $clog2(WORDS),
    parameter BLOCK_BITS = 6,
    parameter QUEUE_DEPTH = 4
) (
    input wire clk,

    // every input of the unit is free apart from the rules below
    input wire                  start,
    input wire                  abort,
    input wire                  run,
    input wire [ WORD_BITS-1:0] state_base,
    input wire [ WORD_BITS-1:0] group_base,
    input wire [           3:0] block_shift,
    input wire [ WORD_BITS-1:0] group_last,
    input wire [           3:0] last_members,
    input wire                  pick_valid,
    input wire                  pick_step,
    input wire [           2:0] pick_phase,
    input wire [   WORD_BITS:0] pick_front,
    input wire                  issue_valid,
    input wire                  issue_step,
    input wire [           2:0] issue_phase,
    input wire [ WORD_BITS-1:0] issue_addr,
    input wire [ WORD_BITS-1:0] issue_group,
    input wire                  issue_state_written,
    input wire                  issue_group_written,
    input wire                  search_sorting,
    input wire [           2:0] search_phase,
    input wire                  search_wait,
    input wire [ WORD_BITS-1:0] search_wait_addr,
    input wire                  search_wait_written,
    input wire                  level_entry,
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
    input wire [ WORD_BITS-1:0] members_addr
);

  localparam DATA_BITS = 24;
  localparam [2:0] PHASE_GROUP = 3'd1;
  localparam [2:0] PHASE_LEVEL1 = 3'd2;

  reg reset_done = 1'b0;
  always @(posedge clk) reset_done <= 1'b1;
  wire rst_n = reset_done;

  wire credit;
  wire limit_valid;
  wire [WORD_BITS:0] limit;
  wire skip;
  wire load;
  wire load_group;
  wire load_step;
  wire [2:0] load_phase;
  wire [WORD_BITS-1:0] load_addr;
  wire [BLOCK_BITS-1:0] load_block;
  wire [DATA_BITS-1:0] load_word;
  wire [3:0] load_members;
  wire empty;
  wire write_busy;

  icu_dec_fetch #(
      .WORDS(WORDS),
      .WORD_BITS(WORD_BITS),
      .BLOCK_BITS(BLOCK_BITS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .abort(abort),
      .run(run),
      .state_base(state_base),
      .group_base(group_base),
      .block_shift(block_shift),
      .group_last(group_last),
      .last_members(last_members),
      .pick_valid(pick_valid),
      .pick_step(pick_step),
      .pick_phase(pick_phase),
      .pick_front(pick_front),
      .issue_valid(issue_valid),
      .issue_step(issue_step),
      .issue_phase(issue_phase),
      .issue_addr(issue_addr),
      .issue_group(issue_group),
      .issue_state_written(issue_state_written),
      .issue_group_written(issue_group_written),
      .search_sorting(search_sorting),
      .search_phase(search_phase),
      .credit(credit),
      .limit_valid_reg(limit_valid),
      .limit_reg(limit),
      .search_wait(search_wait),
      .search_wait_addr(search_wait_addr),
      .search_wait_written(search_wait_written),
      .level_entry        (level_entry),
      .skip(skip),
      .decide_active(decide_active),
      .decide_done(decide_done),
      .decide_step(decide_step),
      .decide_phase(decide_phase),
      .decide_block(decide_block),
      .write_en(write_en),
      .write_group(write_group),
      .write_addr(write_addr),
      .write_word(write_word),
      .open_valid(open_valid),
      .open_addr(open_addr),
      .child_en(child_en),
      .child_addr(child_addr),
      .members_en(members_en),
      .members_addr(members_addr),
      .load(load),
      .load_group(load_group),
      .load_step(load_step),
      .load_phase(load_phase),
      .load_addr(load_addr),
      .load_block(load_block),
      .load_word(load_word),
      .load_members(load_members),
      .empty(empty),
      .write_busy(write_busy)
  );

  // the tracked word of each table: last word decided into it this segment
  reg [WORD_BITS-1:0] tracked_reg;
  always @(posedge clk) tracked_reg <= tracked_reg;

  wire state_write = write_en && !write_group && (write_addr == tracked_reg);
  wire group_write = write_en && write_group && (write_addr == tracked_reg);
  reg state_written_reg;
  reg group_written_reg;
  reg [DATA_BITS-1:0] state_shadow_reg;
  reg [DATA_BITS-1:0] group_shadow_reg;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      state_written_reg <= 1'b0;
      group_written_reg <= 1'b0;
    end else begin
      if (state_write) state_written_reg <= 1'b1;
      if (group_write) group_written_reg <= 1'b1;
    end
    if (state_write) state_shadow_reg <= write_word;
    if (group_write) group_shadow_reg <= write_word;
  end

  // the same with the write of this clock, which a load sees through the snoop
  wire state_written_now = state_written_reg || state_write;
  wire group_written_now = group_written_reg || group_write;
  wire [DATA_BITS-1:0] state_shadow_now = state_write ? write_word : state_shadow_reg;
  wire [DATA_BITS-1:0] group_shadow_now = group_write ? write_word : group_shadow_reg;

  // decide unit: writes at the end of a visit, one word per visit, and a split writes its word
  reg split_pending_reg;
  reg visit_group_reg;
  reg [WORD_BITS-1:0] visit_addr_reg;
  reg visit_open_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      split_pending_reg <= 1'b0;
      visit_open_reg <= 1'b0;
    end else begin
      split_pending_reg <= decide_active && !decide_done && (split_pending_reg || child_en || members_en);
      visit_open_reg <= decide_active && !decide_done;
    end
    visit_group_reg <= write_group;
    visit_addr_reg  <= write_addr;
  end

  always @(*) begin
    if (!rst_n) assume (!write_en && !issue_valid && !pick_valid && !decide_active);
    if (write_en) assume (decide_active && decide_done);
    if (visit_open_reg)
      assume (decide_active && write_group == visit_group_reg && write_addr == visit_addr_reg);
    if (child_en || members_en) assume (decide_active);
    if (decide_active && decide_done && (split_pending_reg || child_en || members_en))
      assume (write_en);
    if (decide_active) assume (write_group == (decide_phase < PHASE_LEVEL1));
    if (child_en)
      assume (!write_group && child_addr != write_addr && decide_phase >= PHASE_LEVEL1 && decide_phase <= 3'd5);
    if (members_en) assume (write_group && decide_phase == PHASE_GROUP);
    if (search_wait) assume (search_phase >= PHASE_LEVEL1 && search_phase <= 3'd6);
  end

  // segment boundary and the written flags of the visit unit
  always @(*) begin
    if (start) assume (empty && !write_busy && !decide_active);
    assume (u_fetch.in_flight <= QUEUE_DEPTH);
    if (issue_valid && issue_phase >= PHASE_LEVEL1 && issue_addr == tracked_reg)
      assume (issue_state_written == state_written_reg);
    if (issue_valid && issue_phase <= PHASE_LEVEL1 && issue_group == tracked_reg)
      assume (issue_group_written == group_written_reg);
    if (search_wait && search_wait_addr == tracked_reg)
      assume (search_wait_written == state_written_reg);
  end

  // entry fields: {step, phase, address, group, block, group written, group word, state written, state word}
  localparam ENTRY_BITS = 1 + 3 + 2 * WORD_BITS + BLOCK_BITS + 2 * DATA_BITS + 2;

  function automatic entry_ok;
    input [ENTRY_BITS-1:0] entry;
    input [WORD_BITS-1:0] tracked;
    input state_written;
    input [DATA_BITS-1:0] state_shadow;
    input group_written;
    input [DATA_BITS-1:0] group_shadow;
    reg [2:0] phase;
    reg [WORD_BITS-1:0] address;
    reg [WORD_BITS-1:0] group;
    begin
      phase = entry[ENTRY_BITS-2-:3];
      address = entry[ENTRY_BITS-5-:WORD_BITS];
      group = entry[ENTRY_BITS-5-WORD_BITS-:WORD_BITS];
      entry_ok = 1'b1;
      if (phase >= PHASE_LEVEL1 && address == tracked) begin
        if (entry[DATA_BITS] != state_written) entry_ok = 1'b0;
        if (state_written && entry[DATA_BITS-1:0] != state_shadow) entry_ok = 1'b0;
      end
      if (phase <= PHASE_LEVEL1 && group == tracked) begin
        if (entry[2*DATA_BITS+1] != group_written) entry_ok = 1'b0;
        if (group_written && entry[2*DATA_BITS:DATA_BITS+1] != group_shadow) entry_ok = 1'b0;
      end
    end
  endfunction

  // a group word under decision that has split already: entries holding it get the final word by snoop
  wire group_open = decide_active && write_group && (write_addr == tracked_reg) && split_pending_reg;

  function automatic held_ok;
    input [ENTRY_BITS-1:0] entry;
    begin
      held_ok = entry_ok(
          entry,
          tracked_reg,
          state_written_reg,
          state_shadow_reg,
          group_written_reg,
          group_shadow_reg
      ) || (group_open && entry_ok(
          entry,
          tracked_reg,
          state_written_reg,
          state_shadow_reg,
          1'b1,
          entry[2*DATA_BITS:DATA_BITS+1]
      ));
    end
  endfunction

  // strengthening: write-back, table word, read stage and queue agree with the tracked word
  integer index;
  always @(*) begin
    if (rst_n) begin
      assert (u_fetch.queue_count_reg <= QUEUE_DEPTH);
      if (u_fetch.wb_valid_reg && !u_fetch.wb_group_reg && u_fetch.wb_addr_reg == tracked_reg)
        assert (state_written_reg && u_fetch.wb_data_reg == state_shadow_reg);
      if (u_fetch.wb_valid_reg && u_fetch.wb_group_reg && u_fetch.wb_addr_reg == tracked_reg)
        assert (group_written_reg && u_fetch.wb_data_reg == group_shadow_reg);
      if (state_written_reg && !(u_fetch.wb_valid_reg && !u_fetch.wb_group_reg && u_fetch.wb_addr_reg == tracked_reg))
        assert (u_fetch.u_state.mem_reg[tracked_reg] == state_shadow_reg);
      if (group_written_reg && !(u_fetch.wb_valid_reg && u_fetch.wb_group_reg && u_fetch.wb_addr_reg == tracked_reg))
        assert (u_fetch.u_group.mem_reg[tracked_reg] == group_shadow_reg);
      if (u_fetch.f2_valid_reg) assert (held_ok(u_fetch.f2_entry));
      for (index = 0; index < QUEUE_DEPTH; index = index + 1) begin
        if (index < u_fetch.queue_count_reg) assert (held_ok(u_fetch.queue_reg[index]));
      end
    end
  end

  // coherence of every load
  always @(*) begin
    if (rst_n && load) begin
      assert (entry_ok(
          u_fetch.next_entry,
          tracked_reg,
          state_written_now,
          state_shadow_now,
          group_written_now,
          group_shadow_now
      ));
    end
  end

  // activation of the tracked word by the split of its parent entry
  reg activated_reg;
  always @(posedge clk) begin
    if (!rst_n || start) activated_reg <= 1'b0;
    else if (child_en && child_addr == tracked_reg) activated_reg <= 1'b1;
  end
  wire activated_now = activated_reg || (child_en && child_addr == tracked_reg);

  function automatic any_set;
    input [DATA_BITS-1:0] word;
    begin
      any_set = (word[23:22] != `ICU_SET_IDLE) || (word[17:16] != `ICU_SET_IDLE) ||
          (word[11:10] != `ICU_SET_IDLE) || (word[5:4] != `ICU_SET_IDLE);
    end
  endfunction

  // a state word belongs to one level, so every access to it names the same phase
  reg [2:0] tracked_phase_reg;
  always @(posedge clk) tracked_phase_reg <= tracked_phase_reg;
  always @(*) begin
    if (issue_valid && issue_phase >= PHASE_LEVEL1 && issue_addr == tracked_reg)
      assume (issue_phase == tracked_phase_reg);
    if (search_wait && search_wait_addr == tracked_reg) assume (search_phase == tracked_phase_reg);
    if (state_write) assume (decide_phase == tracked_phase_reg);
    if (child_en && child_addr == tracked_reg) assume (decide_phase + 3'd1 == tracked_phase_reg);
  end

  // The visit unit reads a word below level 1 only once it is activated or written, and the decide unit
  // never moves an entry out of IDLE, so a word it writes with a set is one loaded after activation.
  always @(*) begin
    if (issue_valid && issue_phase > PHASE_LEVEL1 && issue_addr == tracked_reg)
      assume (activated_reg || state_written_reg);
    if (state_write && decide_phase > PHASE_LEVEL1 && any_set(write_word)) assume (activated_reg);
  end

  function automatic entry_active_ok;
    input [ENTRY_BITS-1:0] entry;
    reg [2:0] phase;
    reg [WORD_BITS-1:0] address;
    begin
      phase = entry[ENTRY_BITS-2-:3];
      address = entry[ENTRY_BITS-5-:WORD_BITS];
      entry_active_ok = !(phase >= PHASE_LEVEL1 && phase != 3'd7 && address == tracked_reg) ||
          (phase == tracked_phase_reg && (phase == PHASE_LEVEL1 || activated_reg ||
          (entry[DATA_BITS] && !any_set(entry[DATA_BITS-1:0]))));
    end
  endfunction

  integer slot;
  always @(*) begin
    if (rst_n) begin
      if (u_fetch.f2_valid_reg) assert (entry_active_ok(u_fetch.f2_entry));
      for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
        if (slot < u_fetch.queue_count_reg) assert (entry_active_ok(u_fetch.queue_reg[slot]));
      end
    end
  end

  wire [2:0] load_phase_now = u_fetch.next_entry[ENTRY_BITS-2-:3];
  always @(*) begin
    if (rst_n) begin
      if (tracked_phase_reg > PHASE_LEVEL1 && state_written_reg && any_set(state_shadow_reg))
        assert (activated_reg);
      if (load && !load_group && load_phase_now > PHASE_LEVEL1 && load_phase_now != 3'd7 &&
          load_addr == tracked_reg && any_set(
              load_word
          ))
        assert (activated_now);
    end
  end

  // re-reads of a written word from each table, without a patch, and their loads
  wire [2:0] read_phase = u_fetch.f2_entry[ENTRY_BITS-2-:3];
  wire [WORD_BITS-1:0] read_address = u_fetch.f2_entry[ENTRY_BITS-5-:WORD_BITS];
  wire [WORD_BITS-1:0] read_group = u_fetch.f2_entry[ENTRY_BITS-5-WORD_BITS-:WORD_BITS];
  wire state_reread = rst_n && u_fetch.f2_valid_reg && !u_fetch.f2_state_patch_reg && u_fetch.f2_state_written_reg &&
      read_phase >= PHASE_LEVEL1 && read_address == tracked_reg;
  wire group_reread = rst_n && u_fetch.f2_valid_reg && !u_fetch.f2_group_patch_reg && u_fetch.f2_group_written_reg &&
      read_phase <= PHASE_LEVEL1 && read_group == tracked_reg;
  always @(*) begin
    cover (state_reread && !start);
    cover (group_reread && !start);
    cover (state_reread && load && !u_fetch.queue_any && !state_write);
    cover (load && !load_group && load_phase_now > PHASE_LEVEL1 && load_addr == tracked_reg && activated_reg &&
           !state_written_reg);
  end

endmodule
