module icu_dec_summary #(
    parameter WORDS = 1024,
    parameter WORD_BITS = $clog2(WORDS),
    parameter ROW_BITS = (WORDS >= 64) ? 64 : WORDS,
    parameter COL_BITS = $clog2(ROW_BITS),
    parameter CHUNKS = WORDS / ROW_BITS,
    parameter CHUNK_BITS = (CHUNKS > 1) ? $clog2(CHUNKS) : 1
) (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire discard,
    input wire configure,
    input wire [2:0] cfg_levels,

    input wire                 state_update_en,
    input wire [WORD_BITS-1:0] state_update_addr,
    input wire                 state_update_refine,
    input wire                 state_update_sort,
    input wire                 group_update_en,
    input wire [WORD_BITS-1:0] group_update_addr,
    input wire                 group_update_refine,
    input wire                 group_update_root,
    input wire                 group_update_band,
    input wire                 child_en,
    input wire [WORD_BITS-1:0] child_addr,
    input wire                 members_en,
    input wire [WORD_BITS-1:0] members_addr,
    input wire [          3:0] members_mask,

    input  wire [           2:0] search_kind,
    input  wire [           1:0] search_group,
    input  wire                  search_load,
    input  wire [CHUNK_BITS-1:0] search_chunk,
    input  wire [             1:0] ahead_req,
    input  wire [2*CHUNK_BITS-1:0] ahead_chunk,
    input  wire                  prefetch,
    input  wire [CHUNK_BITS-1:0] prefetch_state_chunk,
    input  wire [CHUNK_BITS-1:0] prefetch_group_chunk,
    output wire                  window_ready,
    output wire [  ROW_BITS-1:0] window_word,
    output wire [  ROW_BITS-1:0] window_pattern,
    output wire [    CHUNKS-1:0] window_level2,
    output wire                  room
);

  localparam [2:0] KIND_STATE_REFINE = 3'd0;
  localparam [2:0] KIND_STATE_SORT = 3'd1;
  localparam [2:0] KIND_GROUP_REFINE = 3'd2;
  localparam [2:0] KIND_GROUP_ROOT = 3'd3;
  localparam [2:0] KIND_GROUP_BAND = 3'd4;
  localparam KINDS = 5;
  localparam LEVEL_GROUPS = 3;

  // Level patterns are taken at the start of every part, because the level count of a decode job
  // comes from its header, after the lanes have started.
  reg [LEVEL_GROUPS*ROW_BITS-1:0] level_pattern_reg;
  reg [5:0] member_step_reg;

  function automatic [ROW_BITS-1:0] repeat16;
    input [15:0] block;
    integer i;
    begin
      for (i = 0; i < ROW_BITS; i = i + 1) repeat16[i] = block[i%16];
    end
  endfunction

  always @(posedge clk) begin
    if (configure) begin
      case (cfg_levels)
        3'd4: begin
          level_pattern_reg <= {repeat16(16'hFFF0), repeat16(16'h000E), repeat16(16'h0001)};
          member_step_reg   <= 6'd16;
        end
        3'd3: begin
          level_pattern_reg <= {{ROW_BITS{1'b0}}, repeat16(16'hEEEE), repeat16(16'h1111)};
          member_step_reg   <= 6'd4;
        end
        default: begin
          level_pattern_reg <= {{ROW_BITS{1'b0}}, {ROW_BITS{1'b0}}, {ROW_BITS{1'b1}}};
          member_step_reg   <= 6'd1;
        end
      endcase
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [CHUNK_BITS-1:0] chunk_of;
    input [WORD_BITS-1:0] addr;
    reg [WORD_BITS+CHUNK_BITS-1:0] wide;
    begin
      wide = {{CHUNK_BITS{1'b0}}, addr} >> COL_BITS;
      chunk_of = wide[CHUNK_BITS-1:0];
    end
  endfunction

  function automatic [ROW_BITS-1:0] bit_of;
    input [WORD_BITS-1:0] addr;
    begin
      bit_of = {{(ROW_BITS - 1) {1'b0}}, 1'b1} << addr[COL_BITS-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Member words of a group are one block apart and can cross into the next chunk, because a
  // sub-stream's table starts at any multiple of the block size. The part past the chunk end goes
  // through the extra port of the sorting summary.
  reg [63:0] member_spread;
  always @(*) begin
    member_spread = 64'd0;
    case (member_step_reg)
      6'd16: begin
        member_spread[0]  = members_mask[0];
        member_spread[16] = members_mask[1];
        member_spread[32] = members_mask[2];
        member_spread[48] = members_mask[3];
      end
      6'd4: begin
        member_spread[0]  = members_mask[0];
        member_spread[4]  = members_mask[1];
        member_spread[8]  = members_mask[2];
        member_spread[12] = members_mask[3];
      end
      default: member_spread[3:0] = members_mask;
    endcase
  end
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*ROW_BITS+63:0] member_shifted = {{(2 * ROW_BITS) {1'b0}}, member_spread} << members_addr[COL_BITS-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2*ROW_BITS-1:0] member_bits = member_shifted[2*ROW_BITS-1:0];
  wire [CHUNK_BITS-1:0] members_chunk = chunk_of(members_addr);
  wire members_cross = members_en && (member_bits[2*ROW_BITS-1:ROW_BITS] != {ROW_BITS{1'b0}});

  // updates of each kind
  wire [ROW_BITS-1:0] state_bit = bit_of(state_update_addr);
  wire [ROW_BITS-1:0] group_bit = bit_of(group_update_addr);
  wire [ROW_BITS-1:0] child_bit = child_en ? bit_of(child_addr) : {ROW_BITS{1'b0}};
  wire [CHUNK_BITS-1:0] state_chunk = chunk_of(state_update_addr);
  wire [CHUNK_BITS-1:0] group_chunk = chunk_of(group_update_addr);

  wire [KINDS-1:0] update_en;
  wire [KINDS*CHUNK_BITS-1:0] update_chunk;
  wire [KINDS*ROW_BITS-1:0] update_set;
  wire [KINDS*ROW_BITS-1:0] update_clear;

  assign update_en[KIND_STATE_REFINE] = state_update_en && state_update_refine;
  assign update_chunk[KIND_STATE_REFINE*CHUNK_BITS+:CHUNK_BITS] = state_chunk;
  assign update_set[KIND_STATE_REFINE*ROW_BITS+:ROW_BITS] = state_bit;
  assign update_clear[KIND_STATE_REFINE*ROW_BITS+:ROW_BITS] = {ROW_BITS{1'b0}};

  // a split's child word lies in the chunk of its parent
  assign update_en[KIND_STATE_SORT] = state_update_en || child_en || members_en;
  assign update_chunk[KIND_STATE_SORT*CHUNK_BITS+:CHUNK_BITS] = state_update_en ? state_chunk :
      child_en ? chunk_of(
      child_addr
  ) : chunk_of(
      members_addr
  );
  assign update_set[KIND_STATE_SORT*ROW_BITS+:ROW_BITS] =
      ((state_update_en && state_update_sort) ? state_bit : {ROW_BITS{1'b0}}) | child_bit |
      (members_en ? member_bits[ROW_BITS-1:0] : {ROW_BITS{1'b0}});
  assign update_clear[KIND_STATE_SORT*ROW_BITS+:ROW_BITS] =
      (state_update_en && !state_update_sort) ? state_bit : {ROW_BITS{1'b0}};

  assign update_en[KIND_GROUP_REFINE] = group_update_en && group_update_refine;
  assign update_chunk[KIND_GROUP_REFINE*CHUNK_BITS+:CHUNK_BITS] = group_chunk;
  assign update_set[KIND_GROUP_REFINE*ROW_BITS+:ROW_BITS] = group_bit;
  assign update_clear[KIND_GROUP_REFINE*ROW_BITS+:ROW_BITS] = {ROW_BITS{1'b0}};

  assign update_en[KIND_GROUP_ROOT] = group_update_en;
  assign update_chunk[KIND_GROUP_ROOT*CHUNK_BITS+:CHUNK_BITS] = group_chunk;
  assign update_set[KIND_GROUP_ROOT*ROW_BITS+:ROW_BITS] = group_update_root ? group_bit : {ROW_BITS{1'b0}};
  assign update_clear[KIND_GROUP_ROOT*ROW_BITS+:ROW_BITS] = group_update_root ? {ROW_BITS{1'b0}} : group_bit;

  assign update_en[KIND_GROUP_BAND] = group_update_en;
  assign update_chunk[KIND_GROUP_BAND*CHUNK_BITS+:CHUNK_BITS] = group_chunk;
  assign update_set[KIND_GROUP_BAND*ROW_BITS+:ROW_BITS] = group_update_band ? group_bit : {ROW_BITS{1'b0}};
  assign update_clear[KIND_GROUP_BAND*ROW_BITS+:ROW_BITS] = group_update_band ? {ROW_BITS{1'b0}} : group_bit;

  // one summary per kind
  // A word is decided only with room for its sets and for those of the word finishing beside it. Each
  // queues at most two chunks of the sorting kind (a level word its own chunk and that of its children, a
  // group word the chunk of its members and the next one) and one of any other.
  wire [KINDS-1:0] held_ready;
  wire [KINDS-1:0] fresh;
  wire [KINDS*CHUNK_BITS-1:0] held_chunk;
  wire [KINDS*ROW_BITS-1:0] held_word;
  wire [2*KINDS-1:0] ahead_ready;
  wire [2*KINDS*CHUNK_BITS-1:0] ahead_held_chunk;
  wire [2*KINDS*ROW_BITS-1:0] ahead_word;
  wire [KINDS-1:0] kind_room;
  wire [KINDS*LEVEL_GROUPS*CHUNKS-1:0] level2_all;

  genvar k;
  generate
    for (k = 0; k < KINDS; k = k + 1) begin : g_kind
      localparam IS_STATE = (k == KIND_STATE_REFINE) || (k == KIND_STATE_SORT);
      localparam GROUPS = IS_STATE ? LEVEL_GROUPS : 1;
      localparam IS_SORT = (k == KIND_STATE_SORT);
      wire [GROUPS*CHUNKS-1:0] level2;
      wire [GROUPS*ROW_BITS-1:0] pattern;
      wire searched = (search_kind == k);

      // a kind not searched loads the first chunk of the part, where its next phase starts
      wire load_req = searched ? search_load : prefetch;
      wire [CHUNK_BITS-1:0] load_chunk = searched ? search_chunk : IS_STATE ? prefetch_state_chunk :
          prefetch_group_chunk;

      if (GROUPS < LEVEL_GROUPS) begin : g_pad
        assign level2_all[k*LEVEL_GROUPS*CHUNKS+:LEVEL_GROUPS*CHUNKS] = {
          {(LEVEL_GROUPS - GROUPS) * CHUNKS{1'b0}}, level2
        };
      end else begin : g_full
        assign level2_all[k*LEVEL_GROUPS*CHUNKS+:LEVEL_GROUPS*CHUNKS] = level2;
      end

      if (IS_STATE) begin : g_state
        assign pattern = level_pattern_reg;
      end else begin : g_group
        assign pattern = {ROW_BITS{1'b1}};
      end

      icu_dec_summary_kind #(
          .CHUNKS    (CHUNKS),
          .CHUNK_BITS(CHUNK_BITS),
          .ROW_BITS  (ROW_BITS),
          .GROUPS    (GROUPS),
          .INIT      ((k == KIND_GROUP_ROOT) || (k == KIND_GROUP_BAND)),
          .CLEARS    ((k == KIND_STATE_SORT) || (k == KIND_GROUP_ROOT) || (k == KIND_GROUP_BAND)),
          .DEPTH     (IS_SORT ? 6 : 4),
          .SPARE     (IS_SORT ? 4 : 2)
      ) u_kind (
          .clk           (clk),
          .rst_n         (rst_n),
          .discard       (clear || discard),
          .pattern       (pattern),
          .update_en     (update_en[k]),
          .update_chunk  (update_chunk[k*CHUNK_BITS+:CHUNK_BITS]),
          .update_set    (update_set[k*ROW_BITS+:ROW_BITS]),
          .update_clear  (update_clear[k*ROW_BITS+:ROW_BITS]),
          .extra_en      (IS_SORT && members_cross),
          .extra_chunk   (members_chunk + {{(CHUNK_BITS - 1) {1'b0}}, 1'b1}),
          .extra_set     (member_bits[2*ROW_BITS-1:ROW_BITS]),
          .load_req      (load_req),
          .load_chunk    (load_chunk),
          .held_ready    (held_ready[k]),
          .fresh         (fresh[k]),
          .held_chunk_reg(held_chunk[k*CHUNK_BITS+:CHUNK_BITS]),
          .held_word_reg (held_word[k*ROW_BITS+:ROW_BITS]),
          .ahead_req       (searched ? ahead_req : 2'b00),
          .ahead_chunk     (ahead_chunk),
          .search_here     (searched),
          .ahead_ready     (ahead_ready[2*k+:2]),
          .ahead_held_chunk(ahead_held_chunk[2*k*CHUNK_BITS+:2*CHUNK_BITS]),
          .ahead_held_word (ahead_word[2*k*ROW_BITS+:2*ROW_BITS]),
          .level2        (level2),
          .room          (kind_room[k])
      );
    end
  endgenerate

  // the view of the kind searched, selected with constant indices so that no shifter is built
  reg kind_held_ready;
  reg kind_fresh;
  reg [CHUNK_BITS-1:0] kind_chunk;
  reg [ROW_BITS-1:0] kind_word;
  reg [1:0] kind_ahead_ready;
  reg [2*CHUNK_BITS-1:0] kind_ahead_chunk;
  reg [2*ROW_BITS-1:0] kind_ahead_word;
  reg [CHUNKS-1:0] kind_level2;
  reg [ROW_BITS-1:0] group_pattern;
  integer kind_index;
  integer group_index;
  always @(*) begin
    kind_held_ready = 1'b0;
    kind_fresh = 1'b0;
    kind_chunk = {CHUNK_BITS{1'b0}};
    kind_word = {ROW_BITS{1'b0}};
    kind_ahead_ready = 2'b00;
    kind_ahead_chunk = {2 * CHUNK_BITS{1'b0}};
    kind_ahead_word = {2 * ROW_BITS{1'b0}};
    kind_level2 = {CHUNKS{1'b0}};
    group_pattern = {ROW_BITS{1'b0}};
    for (kind_index = 0; kind_index < KINDS; kind_index = kind_index + 1) begin
      if (search_kind == kind_index[2:0]) begin
        kind_held_ready = held_ready[kind_index];
        kind_fresh = fresh[kind_index];
        kind_chunk = held_chunk[kind_index*CHUNK_BITS+:CHUNK_BITS];
        kind_word = held_word[kind_index*ROW_BITS+:ROW_BITS];
        kind_ahead_ready = ahead_ready[2*kind_index+:2];
        kind_ahead_chunk = ahead_held_chunk[2*kind_index*CHUNK_BITS+:2*CHUNK_BITS];
        kind_ahead_word = ahead_word[2*kind_index*ROW_BITS+:2*ROW_BITS];
        kind_level2 = level2_all[kind_index*LEVEL_GROUPS*CHUNKS+:CHUNKS];
        for (group_index = 1; group_index < LEVEL_GROUPS; group_index = group_index + 1) begin
          if ((kind_index < 2) && (search_group == group_index[1:0])) begin
            kind_level2 = level2_all[(kind_index*LEVEL_GROUPS+group_index)*CHUNKS+:CHUNKS];
          end
        end
      end
    end
    for (group_index = 0; group_index < LEVEL_GROUPS; group_index = group_index + 1) begin
      if (search_group == group_index[1:0]) group_pattern = level_pattern_reg[group_index*ROW_BITS+:ROW_BITS];
    end
  end

  wire window_held = kind_held_ready && (kind_chunk == search_chunk);
  wire window_first = kind_ahead_ready[0] && (kind_ahead_chunk[0+:CHUNK_BITS] == search_chunk);
  wire window_second = kind_ahead_ready[1] && (kind_ahead_chunk[CHUNK_BITS+:CHUNK_BITS] == search_chunk);
  wire kind_ones = (search_kind == KIND_GROUP_ROOT) || (search_kind == KIND_GROUP_BAND);
  wire kind_state = (search_kind == KIND_STATE_REFINE) || (search_kind == KIND_STATE_SORT);
  assign window_ready = window_held || window_first || window_second || kind_fresh;
  assign window_word = window_held ? kind_word : window_first ? kind_ahead_word[0+:ROW_BITS] :
      window_second ? kind_ahead_word[ROW_BITS+:ROW_BITS] : {ROW_BITS{kind_ones}};
  assign window_level2 = kind_level2;
  assign window_pattern = kind_state ? group_pattern : {ROW_BITS{1'b1}};
  assign room = &kind_room;

endmodule
