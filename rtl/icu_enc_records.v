`include "icu_defs.vh"

module icu_enc_records #(
    parameter SLOT_BITS = 1,
    parameter COEF_ADDR_BITS = 14,
    parameter POSITION_BITS = 10,
    parameter GROUP_WORD_BITS = 52,
    parameter RECORDS = 8,
    parameter RECORD_BITS = 3,
    parameter QUEUE_DEPTH = 8,
    parameter QUEUE_COUNT_BITS = $clog2(QUEUE_DEPTH + 1),
    parameter DELAY = 4
) (
    input  wire                             clk,
    input  wire                             clear,
    input  wire                             issue_enable,
    input  wire [                      2:0] quad_shift,
    input  wire                             push,
    input  wire                             push_sort,
    input  wire [                      2:0] push_phase,
    input  wire [        POSITION_BITS-1:0] push_position,
    input  wire [        POSITION_BITS-1:0] push_child,
    input  wire                             push_grandchildren,
    input  wire [      GROUP_WORD_BITS-1:0] push_data,
    input  wire [                      3:0] push_elements,
    input  wire [                      3:0] push_exists,
    input  wire [       COEF_ADDR_BITS-1:0] push_base,
    input  wire [                     11:0] push_bands,
    input  wire [                      3:0] push_pending,
    input  wire                             push_marker,
    input  wire [            SLOT_BITS-1:0] push_slot,
    input  wire [      `ICU_PLANE_BITS-1:0] push_plane,
    input  wire                             push_part,
    input  wire                             scan_issue,
    input  wire [       COEF_ADDR_BITS-1:0] scan_address,
    input  wire                             scan_last,
    input  wire [                      1:0] scan_element,
    input  wire [      GROUP_WORD_BITS-1:0] visit_data,
    input  wire                             patch_valid,
    input  wire [            SLOT_BITS-1:0] patch_slot,
    input  wire [        POSITION_BITS-1:0] patch_position,
    input  wire [                     15:0] patch_sig,
    input  wire [                     23:0] visit_tests,
    input  wire                             dec_load,
    output wire                             cr_en,
    output wire [       COEF_ADDR_BITS-1:0] cr_addr,
    output wire                             arrive,
    output wire                             arrive_scan,
    output wire                             arrive_run,
    output wire                             arrive_last,
    output wire                             arrive_read,
    output wire [                      1:0] arrive_element,
    output wire                             head_sort,
    output wire [                      2:0] head_phase,
    output wire [        POSITION_BITS-1:0] head_position,
    output wire [        POSITION_BITS-1:0] head_child,
    output wire [      GROUP_WORD_BITS-1:0] head_data,
    output wire [                      3:0] head_exists,
    output wire [                     11:0] head_bands,
    output wire [                     23:0] head_tests,
    output wire                             head_grandchildren,
    output wire                             head_marker,
    output wire                             head_part,
    output wire [            SLOT_BITS-1:0] head_slot,
    output wire [      `ICU_PLANE_BITS-1:0] head_plane,
    output wire [            RECORD_BITS:0] record_count,
    output wire [     QUEUE_COUNT_BITS-1:0] credit_count,
    output wire                             delay_busy,
    input  wire [                      2:0] phase,
    input  wire                             sort,
    input  wire                             part,
    input  wire [            SLOT_BITS-1:0] slot,
    input  wire [        POSITION_BITS-1:0] candidate,
    input  wire                             s1_valid,
    input  wire                             s1_sort,
    input  wire [                      2:0] s1_phase,
    input  wire [        POSITION_BITS-1:0] s1_child,
    input  wire                             s1_part,
    input  wire [            SLOT_BITS-1:0] s1_slot,
    input  wire                             s2_valid,
    input  wire                             s2_sort,
    input  wire [                      2:0] s2_phase,
    input  wire [        POSITION_BITS-1:0] s2_child,
    input  wire                             s2_part,
    input  wire [            SLOT_BITS-1:0] s2_slot,
    output reg                              search_blocked,
    output reg                              search_waits,
    output wire [                      7:0] old_writes,
    output wire [              RECORDS-1:0] held_sort,
    output wire [            3*RECORDS-1:0] held_phase,
    output wire [    RECORDS*SLOT_BITS-1:0] held_slot,
    output wire [RECORDS*POSITION_BITS-1:0] held_position,
    output wire [RECORDS*POSITION_BITS-1:0] held_child
);

  localparam [2:0] PH_ROOT = 3'd0;
  localparam [2:0] PH_GROUP = 3'd1;
  localparam FLIGHT = RECORDS + 2;
  localparam [2:0] PH_LEVEL1 = 3'd2;

  // record fields
  reg rec_sort_reg[0:RECORDS-1];
  reg [2:0] rec_phase_reg[0:RECORDS-1];
  reg [POSITION_BITS-1:0] rec_position_reg[0:RECORDS-1];
  reg [POSITION_BITS-1:0] rec_child_reg[0:RECORDS-1];
  reg rec_grandchildren_reg[0:RECORDS-1];
  reg [GROUP_WORD_BITS-1:0] rec_data_reg[0:RECORDS-1];
  reg [3:0] rec_elements_reg[0:RECORDS-1];
  reg [3:0] rec_exists_reg[0:RECORDS-1];
  reg [COEF_ADDR_BITS-1:0] rec_base_reg[0:RECORDS-1];
  reg [11:0] rec_bands_reg[0:RECORDS-1];
  reg [23:0] rec_tests_reg[0:RECORDS-1];
  reg [3:0] rec_pending_reg[0:RECORDS-1];
  reg rec_marker_reg[0:RECORDS-1];
  reg [SLOT_BITS-1:0] rec_slot_reg[0:RECORDS-1];
  reg [`ICU_PLANE_BITS-1:0] rec_plane_reg[0:RECORDS-1];
  reg rec_part_reg[0:RECORDS-1];
  reg [RECORD_BITS-1:0] rec_write_ptr_reg;
  reg [RECORD_BITS-1:0] rec_issue_ptr_reg;
  reg [RECORD_BITS-1:0] rec_retire_ptr_reg;
  reg [RECORD_BITS:0] rec_count_reg;

  // words in flight, oldest first: records, S2, S1
  wire [FLIGHT-1:0] flight_valid;
  wire [FLIGHT-1:0] flight_sort;
  wire [3*FLIGHT-1:0] flight_phase;
  wire [POSITION_BITS*FLIGHT-1:0] flight_child;
  wire [4*FLIGHT-1:0] flight_pending;
  wire [FLIGHT-1:0] flight_part;
  wire [SLOT_BITS*FLIGHT-1:0] flight_slot;
  genvar f;
  generate
    for (f = 0; f < RECORDS; f = f + 1) begin : g_flight
      localparam [RECORD_BITS-1:0] AGE = f;
      wire [RECORD_BITS-1:0] index = rec_retire_ptr_reg + AGE;
      assign flight_valid[f] = ({1'b0, AGE} < rec_count_reg);
      assign flight_sort[f] = rec_sort_reg[index];
      assign flight_phase[3*f+:3] = rec_phase_reg[index];
      assign flight_child[f*POSITION_BITS+:POSITION_BITS] = rec_child_reg[index];
      assign flight_pending[4*f+:4] = rec_pending_reg[index];
      assign flight_part[f] = rec_part_reg[index];
      assign flight_slot[SLOT_BITS*f+:SLOT_BITS] = rec_slot_reg[index];
    end
  endgenerate

  assign flight_valid[FLIGHT-2+:2] = {s1_valid, s2_valid};
  assign flight_sort[FLIGHT-2+:2] = {s1_sort, s2_sort};
  assign flight_phase[3*(FLIGHT-2)+:6] = {s1_phase, s2_phase};
  assign flight_child[POSITION_BITS*(FLIGHT-2)+:2*POSITION_BITS] = {s1_child, s2_child};
  assign flight_pending[4*(FLIGHT-2)+:8] = 8'h11;
  assign flight_part[FLIGHT-2+:2] = {s1_part, s2_part};
  assign flight_slot[SLOT_BITS*(FLIGHT-2)+:2*SLOT_BITS] = {s1_slot, s2_slot};

  // Oldest split still undecided in the group phase and in the level phase before this one. S1 and S2
  // words count as splitting at their first child until their state is known. A record in write-back no
  // longer bounds the search, because its splits have set their search bits and its table write lands a
  // clock before any read the search can start.
  function automatic [2*POSITION_BITS+1:0] pending_of;
    input [2:0] current_phase;
    input current_part;
    integer i;
    reg [3:0] undecided;
    reg group_found;
    reg [POSITION_BITS-1:0] group_position;
    reg level_found;
    reg [POSITION_BITS-1:0] level_position;
    begin
      group_found = 1'b0;
      group_position = {POSITION_BITS{1'b0}};
      level_found = 1'b0;
      level_position = {POSITION_BITS{1'b0}};
      for (i = FLIGHT - 1; i >= 0; i = i - 1) begin
        undecided = flight_pending[4*i+:4];
        if (flight_valid[i] && flight_sort[i] && flight_part[i] == current_part) begin
          if (flight_phase[3*i+:3] == PH_GROUP && undecided[0]) begin
            group_found = 1'b1;
            group_position = flight_child[i*POSITION_BITS+:POSITION_BITS];
          end
          if (flight_phase[3*i+:3] == current_phase - 3'd1 && undecided != 4'd0) begin
            level_found = 1'b1;
            level_position = {
              flight_child[i*POSITION_BITS+2+:POSITION_BITS-2],
              undecided[0] ? 2'd0 : (undecided[1] ? 2'd1 : (undecided[2] ? 2'd2 : 2'd3))
            };
          end
        end
      end
      pending_of = {group_found, group_position, level_found, level_position};
    end
  endfunction

  wire group_pending;
  wire [POSITION_BITS-1:0] group_child;
  wire level_pending;
  wire [POSITION_BITS-1:0] level_child;
  assign {group_pending, group_child, level_pending, level_child} = pending_of(phase, part);

  // sorting words of the part before, which still write this sub-stream's tables
  function automatic [7:0] old_writes_of;
    input current_part;
    input [SLOT_BITS-1:0] current_slot;
    integer i;
    begin
      old_writes_of = 8'd0;
      for (i = 0; i < FLIGHT; i = i + 1) begin
        if (flight_valid[i] && flight_sort[i] && flight_part[i] != current_part &&
            flight_slot[SLOT_BITS*i+:SLOT_BITS] == current_slot)
          old_writes_of[flight_phase[3*i+:3]] = 1'b1;
      end
    end
  endfunction

  assign old_writes = old_writes_of(part, slot);

  // Group-table write-back lands in the clock after its record retires, and a table read in that clock
  // would return random data.
  wire group_table_retire = arrive_run && arrive_last && head_sort && (head_phase <= PH_GROUP);

  // A level-phase word can still be activated by an undecided split of the phase before it, so the search
  // waits at the first word such a split could reach.
  always @(*) begin
    search_blocked = 1'b0;
    search_waits   = 1'b0;
    if (sort) begin
      if (phase == PH_GROUP) begin
        search_blocked = group_table_retire;
      end else if (phase == PH_LEVEL1) begin
        search_blocked = group_table_retire || (group_pending && (candidate >= group_child));
        search_waits   = group_pending;
      end else if (phase != PH_ROOT) begin
        search_blocked = level_pending && (candidate >= level_child);
        search_waits   = level_pending;
      end
    end
  end

  // issue: one coefficient read per clock from the record at the issue pointer
  reg [QUEUE_COUNT_BITS-1:0] credit_count_reg;
  reg [3:0] issued_reg;
  reg [RECORD_BITS:0] unissued_count_reg;
  wire issue_ready = (unissued_count_reg != {(RECORD_BITS + 1) {1'b0}});
  wire [3:0] issue_pending = rec_elements_reg[rec_issue_ptr_reg] & ~issued_reg;
  wire [2:0] issue_phase = rec_phase_reg[rec_issue_ptr_reg];
  wire issue_dummy = (issue_pending == 4'd0);
  wire [1:0] issue_element = issue_pending[0] ? 2'd0 : (issue_pending[1] ? 2'd1 : (issue_pending[2] ? 2'd2 : 2'd3));
  wire [3:0] issue_rest = issue_pending & ~(4'd1 << issue_element);
  wire issue_last = (issue_rest == 4'd0);
  wire issue_marker = rec_marker_reg[rec_issue_ptr_reg];
  wire issue_makes_element = issue_marker || ((issue_phase == PH_GROUP) ? issue_last : !issue_dummy);
  wire credit_ok = (credit_count_reg < QUEUE_DEPTH[QUEUE_COUNT_BITS-1:0]);
  wire issue = issue_enable && issue_ready && (!issue_makes_element || credit_ok);
  wire [COEF_ADDR_BITS-1:0] issue_stride = (issue_phase <= PH_GROUP) ?
      ({{(COEF_ADDR_BITS - 1) {1'b0}}, 1'b1} << quad_shift) : {{(COEF_ADDR_BITS - 1) {1'b0}}, 1'b1};
  wire [COEF_ADDR_BITS-1:0] issue_address = rec_base_reg[rec_issue_ptr_reg] +
      (issue_element[1] ? (issue_stride << 1) : {COEF_ADDR_BITS{1'b0}}) +
      (issue_element[0] ? issue_stride : {COEF_ADDR_BITS{1'b0}});

  // coefficient port and its fixed-latency return
  reg cr_en_reg;
  reg [COEF_ADDR_BITS-1:0] cr_addr_reg;
  reg [DELAY-1:0] delay_valid_reg;
  reg [DELAY-1:0] delay_scan_reg;
  reg [DELAY-1:0] delay_last_reg;
  reg [DELAY-1:0] delay_read_reg;
  reg [2*DELAY-1:0] delay_element_reg;

  always @(posedge clk) begin
    if (clear) begin
      cr_en_reg <= 1'b0;
      delay_valid_reg <= {DELAY{1'b0}};
    end else begin
      cr_en_reg <= scan_issue || (issue && !issue_dummy);
      delay_valid_reg <= {delay_valid_reg[DELAY-2:0], scan_issue || issue};
    end
  end

  always @(posedge clk) begin
    cr_addr_reg <= scan_issue ? scan_address : issue_address;
    delay_scan_reg <= {delay_scan_reg[DELAY-2:0], scan_issue};
    delay_last_reg <= {delay_last_reg[DELAY-2:0], scan_issue ? scan_last : issue_last};
    delay_read_reg <= {delay_read_reg[DELAY-2:0], scan_issue || !issue_dummy};
    delay_element_reg <= {delay_element_reg[2*DELAY-3:0], scan_issue ? scan_element : issue_element};
  end

  assign cr_en   = cr_en_reg;
  assign cr_addr = cr_addr_reg;

  always @(posedge clk) begin
    if (clear) begin
      rec_issue_ptr_reg <= {RECORD_BITS{1'b0}};
      issued_reg <= 4'd0;
      unissued_count_reg <= {(RECORD_BITS + 1) {1'b0}};
    end else begin
      if (issue && issue_last) begin
        rec_issue_ptr_reg <= rec_issue_ptr_reg + 1'b1;
        issued_reg <= 4'd0;
      end else if (issue) begin
        issued_reg <= issued_reg | (4'd1 << issue_element);
      end
      if (push && !(issue && issue_last)) unissued_count_reg <= unissued_count_reg + 1'b1;
      else if (!push && issue && issue_last) unissued_count_reg <= unissued_count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (clear) credit_count_reg <= {QUEUE_COUNT_BITS{1'b0}};
    else
      credit_count_reg <= credit_count_reg +
          {{(QUEUE_COUNT_BITS - 1) {1'b0}}, issue && issue_makes_element} -
          {{(QUEUE_COUNT_BITS - 1) {1'b0}}, dec_load};
  end

  // arrival
  assign arrive = delay_valid_reg[DELAY-1];
  assign arrive_scan = arrive && delay_scan_reg[DELAY-1];
  assign arrive_run = arrive && !delay_scan_reg[DELAY-1];
  assign arrive_last = delay_last_reg[DELAY-1];
  assign arrive_read = delay_read_reg[DELAY-1];
  assign arrive_element = delay_element_reg[2*DELAY-1-:2];

  // oldest record
  wire [RECORD_BITS-1:0] head = rec_retire_ptr_reg;
  assign head_sort = rec_sort_reg[head];
  assign head_phase = rec_phase_reg[head];
  assign head_position = rec_position_reg[head];
  assign head_child = rec_child_reg[head];
  assign head_data = rec_data_reg[head];
  assign head_exists = rec_exists_reg[head];
  assign head_bands = rec_bands_reg[head];
  assign head_tests = rec_tests_reg[head];
  assign head_grandchildren = rec_grandchildren_reg[head];
  assign head_marker = rec_marker_reg[head];
  assign head_part = rec_part_reg[head];
  assign head_slot = rec_slot_reg[head];
  assign head_plane = rec_plane_reg[head];

  // push at S2, patch at arrival, retire with the last element
  wire retire = arrive_run && arrive_last;
  always @(posedge clk) begin
    if (clear) begin
      rec_write_ptr_reg <= {RECORD_BITS{1'b0}};
      rec_retire_ptr_reg <= {RECORD_BITS{1'b0}};
      rec_count_reg <= {(RECORD_BITS + 1) {1'b0}};
    end else begin
      if (push) rec_write_ptr_reg <= rec_write_ptr_reg + 1'b1;
      if (retire) rec_retire_ptr_reg <= rec_retire_ptr_reg + 1'b1;
      if (push && !retire) rec_count_reg <= rec_count_reg + 1'b1;
      else if (retire && !push) rec_count_reg <= rec_count_reg - 1'b1;
    end
  end

  // A group word read before the root phase wrote its word back gets the root results here, so its own
  // write-back does not undo them. Significance bits are only ever set, so an OR merges the two.
  wire [RECORDS-1:0] patch_hit;
  genvar r;
  generate
    for (r = 0; r < RECORDS; r = r + 1) begin : g_patch
      localparam [RECORD_BITS-1:0] INDEX = r;
      wire [RECORD_BITS-1:0] age = INDEX - rec_retire_ptr_reg;
      assign patch_hit[r] = patch_valid && ({1'b0, age} < rec_count_reg) && rec_sort_reg[r] &&
          (rec_phase_reg[r] == PH_GROUP) && (rec_position_reg[r] == patch_position) &&
          (rec_slot_reg[r] == patch_slot);
    end
  endgenerate

  integer h;
  always @(posedge clk) begin
    for (h = 0; h < RECORDS; h = h + 1) begin
      if (patch_hit[h]) rec_data_reg[h][15:0] <= rec_data_reg[h][15:0] | patch_sig;
    end
    if (arrive_run) begin
      rec_data_reg[head]  <= visit_data;
      rec_tests_reg[head] <= visit_tests;
      if (head_phase >= PH_LEVEL1) rec_pending_reg[head] <= rec_pending_reg[head] & ~(4'd1 << arrive_element);
    end
    if (push) begin
      rec_sort_reg[rec_write_ptr_reg] <= push_sort;
      rec_phase_reg[rec_write_ptr_reg] <= push_phase;
      rec_position_reg[rec_write_ptr_reg] <= push_position;
      rec_child_reg[rec_write_ptr_reg] <= push_child;
      rec_grandchildren_reg[rec_write_ptr_reg] <= push_grandchildren;
      rec_data_reg[rec_write_ptr_reg] <= push_data;
      rec_elements_reg[rec_write_ptr_reg] <= push_elements;
      rec_exists_reg[rec_write_ptr_reg] <= push_exists;
      rec_base_reg[rec_write_ptr_reg] <= push_base;
      rec_bands_reg[rec_write_ptr_reg] <= push_bands;
      rec_tests_reg[rec_write_ptr_reg] <= 24'd0;
      rec_pending_reg[rec_write_ptr_reg] <= push_pending;
      rec_marker_reg[rec_write_ptr_reg] <= push_marker;
      rec_slot_reg[rec_write_ptr_reg] <= push_slot;
      rec_plane_reg[rec_write_ptr_reg] <= push_plane;
      rec_part_reg[rec_write_ptr_reg] <= push_part;
    end
  end

  // sorting records still to write back, for the search maps
  genvar held;
  generate
    for (held = 0; held < RECORDS; held = held + 1) begin : g_held
      localparam [RECORD_BITS-1:0] INDEX = held;
      wire [RECORD_BITS-1:0] age = INDEX - rec_retire_ptr_reg;
      assign held_sort[held] = ({1'b0, age} < rec_count_reg) && rec_sort_reg[held];
      assign held_phase[3*held+:3] = rec_phase_reg[held];
      assign held_slot[held*SLOT_BITS+:SLOT_BITS] = rec_slot_reg[held];
      assign held_position[held*POSITION_BITS+:POSITION_BITS] = rec_position_reg[held];
      assign held_child[held*POSITION_BITS+:POSITION_BITS] = rec_child_reg[held];
    end
  endgenerate

  assign record_count = rec_count_reg;
  assign credit_count = credit_count_reg;
  assign delay_busy   = (delay_valid_reg != {DELAY{1'b0}});

endmodule
