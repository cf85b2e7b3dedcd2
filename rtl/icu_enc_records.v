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
    input  wire                        clk,
    input  wire                        clear,
    input  wire                        issue_enable,
    input  wire [                 2:0] quad_shift,
    input  wire                        push,
    input  wire                        push_sort,
    input  wire [                 2:0] push_phase,
    input  wire [   POSITION_BITS-1:0] push_position,
    input  wire [   POSITION_BITS-1:0] push_child,
    input  wire                        push_grandchildren,
    input  wire [ GROUP_WORD_BITS-1:0] push_data,
    input  wire [                 3:0] push_elements,
    input  wire [                 3:0] push_exists,
    input  wire [  COEF_ADDR_BITS-1:0] push_base,
    input  wire [                11:0] push_bands,
    input  wire [                 3:0] push_pending,
    input  wire                        push_marker,
    input  wire [       SLOT_BITS-1:0] push_slot,
    input  wire [ `ICU_PLANE_BITS-1:0] push_plane,
    input  wire                        push_part,
    input  wire                        scan_issue,
    input  wire [  COEF_ADDR_BITS-1:0] scan_address,
    input  wire                        scan_last,
    input  wire [                 1:0] scan_element,
    input  wire [ GROUP_WORD_BITS-1:0] visit_data,
    input  wire                        patch_valid,
    input  wire [       SLOT_BITS-1:0] patch_slot,
    input  wire [   POSITION_BITS-1:0] patch_position,
    input  wire [                15:0] patch_sig,
    input  wire [                23:0] visit_tests,
    input  wire                        dec_load,
    output wire                        cr_en,
    output wire [  COEF_ADDR_BITS-1:0] cr_addr,
    output wire                        arrive,
    output wire                        arrive_scan,
    output wire                        arrive_run,
    output wire                        arrive_last,
    output wire                        arrive_read,
    output wire [                 1:0] arrive_element,
    output wire                        head_sort,
    output wire [                 2:0] head_phase,
    output wire [   POSITION_BITS-1:0] head_position,
    output wire [   POSITION_BITS-1:0] head_child,
    output wire [ GROUP_WORD_BITS-1:0] head_data,
    output wire [                 3:0] head_exists,
    output wire [                11:0] head_bands,
    output wire [                23:0] head_tests,
    output wire                        head_grandchildren,
    output wire                        head_marker,
    output wire                        head_part,
    output wire [       SLOT_BITS-1:0] head_slot,
    output wire [ `ICU_PLANE_BITS-1:0] head_plane,
    output wire [       RECORD_BITS:0] record_count,
    output wire [QUEUE_COUNT_BITS-1:0] credit_count,
    output wire                        delay_busy,
    input  wire [                 2:0] phase,
    input  wire                        sort,
    input  wire                        part,
    input  wire [       SLOT_BITS-1:0] slot,
    input  wire [   POSITION_BITS-1:0] candidate,
    input  wire                        s1_valid,
    input  wire                        s1_sort,
    input  wire [                 2:0] s1_phase,
    input  wire [   POSITION_BITS-1:0] s1_child,
    input  wire                        s1_part,
    input  wire [       SLOT_BITS-1:0] s1_slot,
    input  wire                        s2_valid,
    input  wire                        s2_sort,
    input  wire [                 2:0] s2_phase,
    input  wire [   POSITION_BITS-1:0] s2_child,
    input  wire                        s2_part,
    input  wire [       SLOT_BITS-1:0] s2_slot,
    output reg                         search_blocked,
    output reg                         search_waits,
    output reg  [                 7:0] old_writes,
    output wire [   POSITION_BITS-1:0] split_child,
    output reg                         front_pending,
    output reg  [   POSITION_BITS-1:0] front_child,
    input  wire [       SLOT_BITS-1:0] fetch_slot,
    input  wire                        fetch_part,
    output reg  [                 7:0] fetch_old_writes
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
  reg [FLIGHT-1:0] flight_valid;
  reg [FLIGHT-1:0] flight_sort;
  reg [3*FLIGHT-1:0] flight_phase;
  reg [POSITION_BITS*FLIGHT-1:0] flight_child;
  reg [4*FLIGHT-1:0] flight_pending;
  reg [FLIGHT-1:0] flight_part;
  reg [SLOT_BITS*FLIGHT-1:0] flight_slot;
  reg [RECORD_BITS-1:0] flight_index;
  integer f;
  always @(*) begin
    for (f = 0; f < RECORDS; f = f + 1) begin
      flight_index = rec_retire_ptr_reg + f[RECORD_BITS-1:0];
      flight_valid[f] = ({1'b0, f[RECORD_BITS-1:0]} < rec_count_reg);
      flight_sort[f] = rec_sort_reg[flight_index];
      flight_phase[3*f+:3] = rec_phase_reg[flight_index];
      flight_child[f*POSITION_BITS+:POSITION_BITS] = rec_child_reg[flight_index];
      flight_pending[4*f+:4] = rec_pending_reg[flight_index];
      flight_part[f] = rec_part_reg[flight_index];
      flight_slot[SLOT_BITS*f+:SLOT_BITS] = rec_slot_reg[flight_index];
    end
    flight_valid[FLIGHT-2+:2] = {s1_valid, s2_valid};
    flight_sort[FLIGHT-2+:2] = {s1_sort, s2_sort};
    flight_phase[3*(FLIGHT-2)+:6] = {s1_phase, s2_phase};
    flight_child[POSITION_BITS*(FLIGHT-2)+:2*POSITION_BITS] = {s1_child, s2_child};
    flight_pending[4*(FLIGHT-2)+:8] = 8'h11;
    flight_part[FLIGHT-2+:2] = {s1_part, s2_part};
    flight_slot[SLOT_BITS*(FLIGHT-2)+:2*SLOT_BITS] = {s1_slot, s2_slot};
  end

  // Oldest split still undecided in the group phase, in the level phase before this one and in this phase.
  // S1 and S2 words count as splitting at their first child until their state is known. A record in
  // write-back no longer bounds the search, because its splits have set their search bits and its table
  // write lands a clock before any read the search can start.
  reg group_pending;
  reg [POSITION_BITS-1:0] group_child;
  reg level_pending;
  reg [POSITION_BITS-1:0] level_child;
  reg [3:0] undecided;
  integer g;
  always @(*) begin
    group_pending = 1'b0;
    group_child = {POSITION_BITS{1'b0}};
    level_pending = 1'b0;
    level_child = {POSITION_BITS{1'b0}};
    front_pending = 1'b0;
    front_child = {POSITION_BITS{1'b0}};
    undecided = 4'd0;
    for (g = FLIGHT - 1; g >= 0; g = g - 1) begin
      undecided = flight_pending[4*g+:4];
      if (flight_valid[g] && flight_sort[g] && flight_part[g] == part) begin
        if (flight_phase[3*g+:3] == PH_GROUP && undecided[0]) begin
          group_pending = 1'b1;
          group_child   = flight_child[g*POSITION_BITS+:POSITION_BITS];
        end
        if (flight_phase[3*g+:3] == phase - 3'd1 && undecided != 4'd0) begin
          level_pending = 1'b1;
          level_child = {
            flight_child[g*POSITION_BITS+2+:POSITION_BITS-2],
            undecided[0] ? 2'd0 : (undecided[1] ? 2'd1 : (undecided[2] ? 2'd2 : 2'd3))
          };
        end
        if (flight_phase[3*g+:3] == phase && phase == PH_GROUP && undecided[0]) begin
          front_pending = 1'b1;
          front_child   = flight_child[g*POSITION_BITS+:POSITION_BITS];
        end
        if (flight_phase[3*g+:3] == phase && phase >= PH_LEVEL1 && undecided != 4'd0) begin
          front_pending = 1'b1;
          front_child = {
            flight_child[g*POSITION_BITS+2+:POSITION_BITS-2],
            undecided[0] ? 2'd0 : (undecided[1] ? 2'd1 : (undecided[2] ? 2'd2 : 2'd3))
          };
        end
      end
    end
  end

  // sorting words of the part before, which still write this sub-stream's tables, as the search and the
  // search-map fetch see them
  integer w;
  always @(*) begin
    old_writes = 8'd0;
    fetch_old_writes = 8'd0;
    for (w = 0; w < FLIGHT; w = w + 1) begin
      if (flight_valid[w] && flight_sort[w] && flight_part[w] != part &&
          flight_slot[SLOT_BITS*w+:SLOT_BITS] == slot)
        old_writes[flight_phase[3*w+:3]] = 1'b1;
      if (flight_valid[w] && flight_sort[w] && flight_part[w] != fetch_part &&
          flight_slot[SLOT_BITS*w+:SLOT_BITS] == fetch_slot)
        fetch_old_writes[flight_phase[3*w+:3]] = 1'b1;
    end
  end

  assign split_child = (phase == PH_LEVEL1) ? group_child : level_child;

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
  wire [1:0] issue_element = issue_pending[0] ? 2'd0 :
      (issue_pending[1] ? 2'd1 : (issue_pending[2] ? 2'd2 : 2'd3));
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
    delay_element_reg <= {
      delay_element_reg[2*DELAY-3:0], scan_issue ? scan_element : issue_element
    };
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
  reg [RECORDS-1:0] patch_hit;
  reg [RECORD_BITS-1:0] patch_age;
  integer r;
  always @(*) begin
    for (r = 0; r < RECORDS; r = r + 1) begin
      patch_age = r[RECORD_BITS-1:0] - rec_retire_ptr_reg;
      patch_hit[r] = patch_valid && ({1'b0, patch_age} < rec_count_reg) && rec_sort_reg[r] &&
          (rec_phase_reg[r] == PH_GROUP) && (rec_position_reg[r] == patch_position) &&
          (rec_slot_reg[r] == patch_slot);
    end
  end

  integer h;
  always @(posedge clk) begin
    for (h = 0; h < RECORDS; h = h + 1) begin
      if (patch_hit[h]) rec_data_reg[h][15:0] <= rec_data_reg[h][15:0] | patch_sig;
    end
    if (arrive_run) begin
      rec_data_reg[head]  <= visit_data;
      rec_tests_reg[head] <= visit_tests;
      if (head_phase >= PH_LEVEL1)
        rec_pending_reg[head] <= rec_pending_reg[head] & ~(4'd1 << arrive_element);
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

  assign record_count = rec_count_reg;
  assign credit_count = credit_count_reg;
  assign delay_busy   = (delay_valid_reg != {DELAY{1'b0}});

endmodule
