module icu_dec_summary_kind #(
    parameter CHUNKS = 32,
    parameter CHUNK_BITS = 5,
    parameter ROW_BITS = 64,
    parameter GROUPS = 3,
    parameter [0:0] INIT = 1'b0,
    parameter CLEARS = 1,
    parameter DEPTH = 8,
    parameter SPARE = 6,
    parameter AHEAD = 2
) (
    input wire clk,
    input wire rst_n,
    input wire discard,

    input wire [GROUPS*ROW_BITS-1:0] pattern,

    input wire                  update_en,
    input wire [CHUNK_BITS-1:0] update_chunk,
    input wire [  ROW_BITS-1:0] update_set,
    input wire [  ROW_BITS-1:0] update_clear,
    input wire                  extra_en,
    input wire [CHUNK_BITS-1:0] extra_chunk,
    input wire [  ROW_BITS-1:0] extra_set,

    input  wire                  load_req,
    input  wire [CHUNK_BITS-1:0] load_chunk,
    output wire                  held_ready,
    output wire                  fresh,
    output reg  [CHUNK_BITS-1:0] held_chunk_reg,
    output reg  [  ROW_BITS-1:0] held_word_reg,

    input  wire [  AHEAD-1:0]          ahead_req,
    input  wire [AHEAD*CHUNK_BITS-1:0] ahead_chunk,
    input  wire                        search_here,
    output wire [  AHEAD-1:0]          ahead_ready,
    output wire [AHEAD*CHUNK_BITS-1:0] ahead_held_chunk,
    output wire [  AHEAD*ROW_BITS-1:0] ahead_held_word,

    output wire [GROUPS*CHUNKS-1:0] level2,
    output wire                     room
);

  localparam INDEX_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam RAM_DEPTH = (CHUNKS > 1) ? CHUNKS : 2;
  localparam RAM_BITS = $clog2(RAM_DEPTH);

  localparam [1:0] HELD_EMPTY = 2'd0;
  localparam [1:0] HELD_REQUEST = 2'd1;
  localparam [1:0] HELD_CAPTURE = 2'd2;
  localparam [1:0] HELD_READY = 2'd3;

  localparam [1:0] AHEAD_EMPTY = 2'd0;
  localparam [1:0] AHEAD_REQUEST = 2'd1;
  localparam [1:0] AHEAD_CAPTURE = 2'd2;
  localparam [1:0] AHEAD_READY = 2'd3;

  localparam [1:0] MERGE_IDLE = 2'd0;
  localparam [1:0] MERGE_CAPTURE = 2'd1;
  localparam [1:0] MERGE_WRITE = 2'd2;

  wire [ROW_BITS-1:0] init_word = {ROW_BITS{INIT}};
  wire [ROW_BITS-1:0] set_in = update_set;
  wire [ROW_BITS-1:0] clear_in = CLEARS ? update_clear : {ROW_BITS{1'b0}};

  reg [1:0] held_state_reg;
  wire [AHEAD*2-1:0] ahead_state;
  wire [AHEAD-1:0] ahead_read;
  wire [AHEAD*ROW_BITS-1:0] ahead_applied;
  reg held_read_reg;
  reg evict_valid_reg;
  reg [CHUNK_BITS-1:0] evict_chunk_reg;
  reg [ROW_BITS-1:0] evict_word_reg;
  reg [CHUNKS-1:0] chunk_valid_reg;
  reg [CHUNKS-1:0] level2_reg[0:GROUPS-1];

  reg [DEPTH-1:0] entry_valid_reg;
  reg [CHUNK_BITS-1:0] entry_chunk_reg[0:DEPTH-1];
  reg [ROW_BITS-1:0] entry_set_reg[0:DEPTH-1];
  reg [ROW_BITS-1:0] entry_clear_reg[0:DEPTH-1];

  reg [1:0] merge_state_reg;
  reg [INDEX_BITS-1:0] merge_index_reg;
  reg merge_read_reg;
  reg [ROW_BITS-1:0] merge_base_reg;

  wire [ROW_BITS-1:0] ram_rdata;
  wire ram_re;
  wire [RAM_BITS-1:0] ram_raddr;
  wire ram_we;
  wire [RAM_BITS-1:0] ram_waddr;
  wire [ROW_BITS-1:0] ram_wdata;

  icu_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(ROW_BITS)
  ) u_ram (
      .clk  (clk),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [RAM_BITS-1:0] ram_index;
    input [CHUNK_BITS-1:0] chunk;
    reg [CHUNK_BITS+RAM_BITS-1:0] wide;
    begin
      wide = {{RAM_BITS{1'b0}}, chunk};
      ram_index = wide[RAM_BITS-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A chunk being loaded is not merged, because the load takes its entry, and a chunk whose eviction
  // is pending is not merged until that write has landed.
  wire loading = (held_state_reg == HELD_REQUEST) || (held_state_reg == HELD_CAPTURE);

  // entries of the update's and the extra port's chunks, at most one each because a chunk has at most one
  reg [DEPTH-1:0] match_hits;
  reg [DEPTH-1:0] extra_hits;
  reg [INDEX_BITS-1:0] second_free_index;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  reg free_any;
  reg second_free_any;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [INDEX_BITS-1:0] free_index;
  reg held_entry_any;
  reg [INDEX_BITS-1:0] held_entry_index;
  reg pick_any;
  reg [INDEX_BITS-1:0] pick_index;
  reg load_entry_any;
  reg [AHEAD-1:0] ahead_entry_any;
  reg [AHEAD*INDEX_BITS-1:0] ahead_entry_index;
  reg pick_free;
  integer i;
  integer a;
  always @(*) begin
    match_hits = {DEPTH{1'b0}};
    extra_hits = {DEPTH{1'b0}};
    second_free_any = 1'b0;
    second_free_index = {INDEX_BITS{1'b0}};
    free_any = 1'b0;
    free_index = {INDEX_BITS{1'b0}};
    held_entry_any = 1'b0;
    held_entry_index = {INDEX_BITS{1'b0}};
    pick_any = 1'b0;
    pick_index = {INDEX_BITS{1'b0}};
    load_entry_any = 1'b0;
    ahead_entry_any = {AHEAD{1'b0}};
    ahead_entry_index = {AHEAD * INDEX_BITS{1'b0}};
    for (i = DEPTH - 1; i >= 0; i = i - 1) begin
      match_hits[i] = entry_valid_reg[i] && (entry_chunk_reg[i] == update_chunk);
      extra_hits[i] = entry_valid_reg[i] && (entry_chunk_reg[i] == extra_chunk);
      if (!entry_valid_reg[i]) begin
        second_free_any   = free_any;
        second_free_index = free_index;
        free_any          = 1'b1;
        free_index        = i[INDEX_BITS-1:0];
      end
      if (entry_valid_reg[i] && (entry_chunk_reg[i] == load_chunk)) load_entry_any = 1'b1;
      if (entry_valid_reg[i] && (entry_chunk_reg[i] == held_chunk_reg)) begin
        held_entry_any   = 1'b1;
        held_entry_index = i[INDEX_BITS-1:0];
      end
      pick_free = 1'b1;
      for (a = 0; a < AHEAD; a = a + 1) begin
        if (entry_valid_reg[i] && (entry_chunk_reg[i] == ahead_held_chunk[a*CHUNK_BITS+:CHUNK_BITS])) begin
          ahead_entry_any[a] = 1'b1;
          ahead_entry_index[a*INDEX_BITS+:INDEX_BITS] = i[INDEX_BITS-1:0];
        end
        if (((ahead_state[a*2+:2] != AHEAD_EMPTY) && (entry_chunk_reg[i] == ahead_held_chunk[a*CHUNK_BITS+:CHUNK_BITS])) ||
            (ahead_req[a] && (entry_chunk_reg[i] == ahead_chunk[a*CHUNK_BITS+:CHUNK_BITS])))
          pick_free = 1'b0;
      end
      if (entry_valid_reg[i] && !(evict_valid_reg && (entry_chunk_reg[i] == evict_chunk_reg)) &&
          !(loading && (entry_chunk_reg[i] == held_chunk_reg)) && pick_free &&
          !((merge_state_reg == MERGE_WRITE) && (merge_index_reg == i[INDEX_BITS-1:0]))) begin
        pick_any   = 1'b1;
        pick_index = i[INDEX_BITS-1:0];
      end
    end
  end

  // A read-ahead word of a later chunk with work becomes the held word once the search reaches its
  // chunk. Until then its sets also stay queued, so dropping it loses nothing.
  reg [AHEAD-1:0] ahead_match;
  reg [AHEAD-1:0] extra_ahead_match;
  reg [AHEAD-1:0] ahead_at_search;
  reg [AHEAD-1:0] ahead_requested;
  reg promote_any;
  reg [INDEX_BITS-1:0] promote_entry_index;
  reg promote_entry_any;
  reg [CHUNK_BITS-1:0] promote_chunk;
  reg [ROW_BITS-1:0] promote_applied;
  reg [AHEAD-1:0] promote_slot;
  integer promote_index;
  wire held_free = (held_state_reg == HELD_EMPTY) || ((held_state_reg == HELD_READY) && !evict_valid_reg);
  always @(*) begin
    promote_any = 1'b0;
    promote_slot = {AHEAD{1'b0}};
    promote_chunk = ahead_held_chunk[0+:CHUNK_BITS];
    promote_applied = ahead_applied[0+:ROW_BITS];
    promote_entry_any = 1'b0;
    promote_entry_index = {INDEX_BITS{1'b0}};
    for (promote_index = 0; promote_index < AHEAD; promote_index = promote_index + 1) begin
      ahead_match[promote_index] = (ahead_held_chunk[promote_index*CHUNK_BITS+:CHUNK_BITS] == update_chunk);
      extra_ahead_match[promote_index] = (ahead_held_chunk[promote_index*CHUNK_BITS+:CHUNK_BITS] == extra_chunk);
      ahead_at_search[promote_index] = search_here && (ahead_state[promote_index*2+:2] != AHEAD_EMPTY) && (ahead_held_chunk[promote_index*CHUNK_BITS+:CHUNK_BITS] == load_chunk);
      ahead_requested[promote_index] = (ahead_req[0] && (ahead_chunk[0+:CHUNK_BITS] == ahead_held_chunk[promote_index*CHUNK_BITS+:CHUNK_BITS])) ||
          (ahead_req[AHEAD-1] && (ahead_chunk[(AHEAD-1)*CHUNK_BITS+:CHUNK_BITS] == ahead_held_chunk[promote_index*CHUNK_BITS+:CHUNK_BITS]));
      if (ahead_at_search[promote_index] && (ahead_state[promote_index*2+:2] == AHEAD_READY) && held_free) begin
        promote_any = 1'b1;
        promote_slot[promote_index] = 1'b1;
        promote_chunk = ahead_held_chunk[promote_index*CHUNK_BITS+:CHUNK_BITS];
        promote_applied = ahead_applied[promote_index*ROW_BITS+:ROW_BITS];
        promote_entry_any = ahead_entry_any[promote_index];
        promote_entry_index = ahead_entry_index[promote_index*INDEX_BITS+:INDEX_BITS];
      end
    end
  end
  wire promote = promote_any;

  // held word
  // The chunk that takes this clock's update is chosen from registers, so the update meets a single
  // compare on its way into the queue. At a promotion the word left behind keeps its update in the
  // eviction and also queues it, which the merge applies again without change.
  wire [CHUNK_BITS-1:0] owner_chunk = promote ? promote_chunk : held_chunk_reg;
  wire owner_valid = promote || (held_state_reg == HELD_READY) || (held_state_reg == HELD_CAPTURE);
  wire held_match = (held_chunk_reg == update_chunk);
  wire absorb = update_en && owner_valid && (owner_chunk == update_chunk);
  wire extra_held_match = (held_chunk_reg == extra_chunk);
  wire extra_absorb = extra_en && owner_valid && (owner_chunk == extra_chunk);

  // writes: a merge write before an eviction, which can wait
  wire merge_writes = (merge_state_reg == MERGE_WRITE);
  wire [CHUNK_BITS-1:0] merge_chunk = entry_chunk_reg[merge_index_reg];
  wire evict_writes = evict_valid_reg && !merge_writes;
  wire [CHUNK_BITS-1:0] write_chunk = merge_writes ? merge_chunk : evict_chunk_reg;
  wire writing = merge_writes || evict_writes;

  // loads of the search
  wire held_covers = (held_state_reg != HELD_EMPTY) && (held_chunk_reg == load_chunk);
  wire ahead_covers = |ahead_at_search;
  wire start_load = load_req && !held_covers && !ahead_covers && (held_state_reg != HELD_CAPTURE) &&
      !((held_state_reg == HELD_READY) && evict_valid_reg);
  wire evict = (start_load || promote) && (held_state_reg == HELD_READY);
  wire [CHUNK_BITS-1:0] read_chunk = start_load ? load_chunk : held_chunk_reg;
  wire load_reads = (start_load || (held_state_reg == HELD_REQUEST)) &&
      !(writing && (write_chunk == read_chunk));

  // Read-ahead: a slot is kept while its chunk is requested or searched, a new request takes a free slot
  // and is read at once when the port is free, and a chunk with a merge in flight waits for its write.
  reg [AHEAD-1:0] ahead_keep;
  reg [AHEAD-1:0] ahead_take;
  reg [AHEAD-1:0] ahead_wants;
  reg [AHEAD-1:0] ahead_reads;
  reg [AHEAD*CHUNK_BITS-1:0] ahead_target;
  reg [AHEAD-1:0] request_new;
  reg [AHEAD-1:0] request_placed;
  reg [CHUNK_BITS-1:0] request_chunk;
  reg read_taken;
  integer slot_index;
  integer request_index;
  always @(*) begin
    for (slot_index = 0; slot_index < AHEAD; slot_index = slot_index + 1) begin
      ahead_keep[slot_index] = (ahead_state[slot_index*2+:2] != AHEAD_EMPTY) && !promote_slot[slot_index] &&
          !(start_load && (load_chunk == ahead_held_chunk[slot_index*CHUNK_BITS+:CHUNK_BITS])) && (ahead_requested[slot_index] || ahead_at_search[slot_index]);
    end
    for (request_index = 0; request_index < AHEAD; request_index = request_index + 1) begin
      request_chunk = ahead_chunk[request_index*CHUNK_BITS+:CHUNK_BITS];
      request_new[request_index] = ahead_req[request_index] && !((held_state_reg != HELD_EMPTY) && (held_chunk_reg == request_chunk)) &&
          !(start_load && (load_chunk == request_chunk)) &&
          !((request_index != 0) && ahead_req[0] && (ahead_chunk[0+:CHUNK_BITS] == request_chunk));
      for (slot_index = 0; slot_index < AHEAD; slot_index = slot_index + 1) begin
        if ((ahead_state[slot_index*2+:2] != AHEAD_EMPTY) && (ahead_held_chunk[slot_index*CHUNK_BITS+:CHUNK_BITS] == request_chunk)) request_new[request_index] = 1'b0;
      end
    end
    ahead_take = {AHEAD{1'b0}};
    request_placed = {AHEAD{1'b0}};
    ahead_target = {AHEAD * CHUNK_BITS{1'b0}};
    for (slot_index = 0; slot_index < AHEAD; slot_index = slot_index + 1) begin
      ahead_target[slot_index*CHUNK_BITS+:CHUNK_BITS] = ahead_held_chunk[slot_index*CHUNK_BITS+:CHUNK_BITS];
      for (request_index = AHEAD - 1; request_index >= 0; request_index = request_index - 1) begin
        if (!ahead_keep[slot_index] && !ahead_take[slot_index] && request_new[request_index] && !request_placed[request_index] &&
            ((request_index == 0) || !request_new[0] || request_placed[0])) begin
          ahead_take[slot_index] = 1'b1;
          request_placed[request_index] = 1'b1;
          ahead_target[slot_index*CHUNK_BITS+:CHUNK_BITS] = ahead_chunk[request_index*CHUNK_BITS+:CHUNK_BITS];
        end
      end
    end
    read_taken = load_reads;
    for (slot_index = 0; slot_index < AHEAD; slot_index = slot_index + 1) begin
      ahead_wants[slot_index] = ahead_take[slot_index] || (ahead_keep[slot_index] && (ahead_state[slot_index*2+:2] == AHEAD_REQUEST));
      ahead_reads[slot_index] = ahead_wants[slot_index] && !read_taken &&
          !(writing && (write_chunk == ahead_target[slot_index*CHUNK_BITS+:CHUNK_BITS])) &&
          !((merge_state_reg != MERGE_IDLE) && (entry_chunk_reg[merge_index_reg] == ahead_target[slot_index*CHUNK_BITS+:CHUNK_BITS]));
      read_taken = read_taken || ahead_reads[slot_index];
    end
  end
  wire ahead_read_any = |ahead_reads;
  reg [CHUNK_BITS-1:0] ahead_read_chunk;
  integer read_index;
  always @(*) begin
    ahead_read_chunk = ahead_target[0+:CHUNK_BITS];
    for (read_index = AHEAD - 1; read_index >= 0; read_index = read_index - 1) begin
      if (ahead_reads[read_index]) ahead_read_chunk = ahead_target[read_index*CHUNK_BITS+:CHUNK_BITS];
    end
  end

  // a queued word is read only when neither the search nor the read-ahead reads, and the next merge
  // reads while the one before writes
  wire merge_starts = ((merge_state_reg == MERGE_IDLE) || (merge_state_reg == MERGE_WRITE)) && pick_any && !discard;
  wire [CHUNK_BITS-1:0] pick_chunk = entry_chunk_reg[pick_index];
  wire pick_needs_read = chunk_valid_reg[pick_chunk];
  wire merge_reads = merge_starts && pick_needs_read && !load_reads && !ahead_read_any;
  wire merge_begins = merge_starts && (!pick_needs_read || (!load_reads && !ahead_read_any));

  assign ram_re = load_reads || ahead_read_any || merge_reads;
  assign ram_raddr = ram_index(load_reads ? read_chunk : ahead_read_any ? ahead_read_chunk : pick_chunk);

  // A kind that never clears keeps no clear masks, so its entries hold only the sets.
  wire [ROW_BITS-1:0] merge_entry_clear = CLEARS ? entry_clear_reg[merge_index_reg] : {ROW_BITS{1'b0}};

  // merged masks of the entry being written, with the update of this clock
  wire merge_update = update_en && !absorb && (update_chunk == merge_chunk);
  wire merge_extra = extra_en && !extra_absorb && (extra_chunk == merge_chunk);
  wire [ROW_BITS-1:0] merge_set = (merge_update ?
      ((entry_set_reg[merge_index_reg] & ~clear_in) | set_in) : entry_set_reg[merge_index_reg]) |
      (merge_extra ? extra_set : {ROW_BITS{1'b0}});
  wire [ROW_BITS-1:0] merge_clear = merge_update ?
      ((merge_entry_clear & ~set_in) | clear_in) : merge_entry_clear;

  assign ram_we = writing && !discard;
  assign ram_waddr = ram_index(write_chunk);
  assign ram_wdata = merge_writes ? ((merge_base_reg & ~merge_clear) | merge_set) : evict_word_reg;

  // captured word: the eviction if it is still pending, else the RAM or the initial word, with the
  // chunk's queued sets
  // One read lands per clock, so the held word and the read-ahead words share this capture.
  wire capture = (held_state_reg == HELD_CAPTURE);
  reg [CHUNK_BITS-1:0] landing_chunk;
  reg landing_read;
  reg landing_entry_any;
  reg [INDEX_BITS-1:0] landing_entry_index;
  integer landing_slot;
  always @(*) begin
    landing_chunk = held_chunk_reg;
    landing_read = held_read_reg;
    landing_entry_any = held_entry_any;
    landing_entry_index = held_entry_index;
    for (landing_slot = 0; landing_slot < AHEAD; landing_slot = landing_slot + 1) begin
      if (!capture && (ahead_state[landing_slot*2+:2] == AHEAD_CAPTURE)) begin
        landing_chunk = ahead_held_chunk[landing_slot*CHUNK_BITS+:CHUNK_BITS];
        landing_read = ahead_read[landing_slot];
        landing_entry_any = ahead_entry_any[landing_slot];
        landing_entry_index = ahead_entry_index[landing_slot*INDEX_BITS+:INDEX_BITS];
      end
    end
  end
  wire [ROW_BITS-1:0] landing_base = (evict_valid_reg && (evict_chunk_reg == landing_chunk)) ? evict_word_reg :
      landing_read ? ram_rdata : init_word;
  wire [ROW_BITS-1:0] landing_clear = CLEARS ? entry_clear_reg[landing_entry_index] : {ROW_BITS{1'b0}};
  wire [ROW_BITS-1:0] landing_word = landing_entry_any ?
      ((landing_base & ~landing_clear) | entry_set_reg[landing_entry_index]) : landing_base;

  // the held word, or the word it captures, with the update of this clock
  wire [ROW_BITS-1:0] held_base = capture ? landing_word : held_word_reg;
  wire [ROW_BITS-1:0] held_applied = ((update_en && held_match) ? ((held_base & ~clear_in) | set_in) : held_base) |
      ((extra_en && extra_held_match) ? extra_set : {ROW_BITS{1'b0}});

  always @(posedge clk) begin
    if (!rst_n || discard) begin
      held_state_reg <= HELD_EMPTY;
    end else if (promote) begin
      held_state_reg <= HELD_READY;
    end else if (capture) begin
      held_state_reg <= HELD_READY;
    end else if (start_load) begin
      held_state_reg <= load_reads ? HELD_CAPTURE : HELD_REQUEST;
    end else if ((held_state_reg == HELD_REQUEST) && load_reads) begin
      held_state_reg <= HELD_CAPTURE;
    end
  end

  always @(posedge clk) begin
    if (start_load) held_chunk_reg <= load_chunk;
    else if (promote) held_chunk_reg <= promote_chunk;
    if (load_reads) held_read_reg <= chunk_valid_reg[read_chunk];
    if (promote) held_word_reg <= promote_applied;
    else held_word_reg <= held_applied;
  end

  // read-ahead words, captured like the held word, with their queued entries kept
  genvar slot;
  generate
    for (slot = 0; slot < AHEAD; slot = slot + 1) begin : g_ahead
      reg [1:0] state_reg;
      reg [CHUNK_BITS-1:0] chunk_reg;
      reg [ROW_BITS-1:0] word_reg;
      reg read_reg;

      wire [ROW_BITS-1:0] word = ahead_held_word[slot*ROW_BITS+:ROW_BITS];
      wire [ROW_BITS-1:0] start_word = (ahead_state[slot*2+:2] == AHEAD_CAPTURE) ? landing_word : word;
      wire [ROW_BITS-1:0] applied = ((update_en && ahead_match[slot]) ? ((start_word & ~clear_in) | set_in) :
          start_word) | ((extra_en && extra_ahead_match[slot]) ? extra_set : {ROW_BITS{1'b0}});

      always @(posedge clk) begin
        if (!rst_n || discard) begin
          state_reg <= AHEAD_EMPTY;
        end else if (ahead_keep[slot] && (state_reg != AHEAD_REQUEST)) begin
          state_reg <= AHEAD_READY;
        end else if (ahead_keep[slot] || ahead_take[slot]) begin
          state_reg <= ahead_reads[slot] ? AHEAD_CAPTURE : AHEAD_REQUEST;
        end else begin
          state_reg <= AHEAD_EMPTY;
        end
      end

      always @(posedge clk) begin
        if (ahead_take[slot]) chunk_reg <= ahead_target[slot*CHUNK_BITS+:CHUNK_BITS];
        if (ahead_reads[slot]) read_reg <= chunk_valid_reg[ahead_target[slot*CHUNK_BITS+:CHUNK_BITS]];
        word_reg <= applied;
      end

      assign ahead_state[slot*2+:2] = state_reg;
      assign ahead_read[slot] = read_reg;
      assign ahead_ready[slot] = (state_reg == AHEAD_READY);
      assign ahead_held_chunk[slot*CHUNK_BITS+:CHUNK_BITS] = chunk_reg;
      assign ahead_held_word[slot*ROW_BITS+:ROW_BITS] = word_reg;
      assign ahead_applied[slot*ROW_BITS+:ROW_BITS] = applied;
    end
  endgenerate

  // eviction of the held word
  wire evict_match = evict_valid_reg && (evict_chunk_reg == update_chunk);
  wire extra_evict_match = evict_valid_reg && (evict_chunk_reg == extra_chunk);
  wire [ROW_BITS-1:0] evict_updated = (update_en && evict_match) ? ((evict_word_reg & ~clear_in) | set_in) :
      evict_word_reg;
  always @(posedge clk) begin
    if (!rst_n || discard) begin
      evict_valid_reg <= 1'b0;
    end else if (evict) begin
      evict_valid_reg <= 1'b1;
    end else if (evict_writes) begin
      evict_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (evict) begin
      evict_chunk_reg <= held_chunk_reg;
      evict_word_reg  <= held_applied;
    end else begin
      evict_word_reg <= evict_updated | ((extra_en && extra_evict_match) ? extra_set : {ROW_BITS{1'b0}});
    end
  end

  // pending sets and clears, one entry per chunk
  wire match_any = |match_hits;
  wire extra_match_any = |extra_hits;
  wire push = update_en && !absorb;
  wire push_new = push && !match_any;
  wire extra_push = extra_en && !extra_absorb;
  wire extra_push_new = extra_push && !extra_match_any;
  wire [INDEX_BITS-1:0] extra_free_index = push_new ? second_free_index : free_index;
  wire merge_done = merge_writes;
  wire drop_held = capture && held_entry_any;
  always @(posedge clk) begin
    if (!rst_n || discard) begin
      entry_valid_reg <= {DEPTH{1'b0}};
    end else begin
      if (merge_done) entry_valid_reg[merge_index_reg] <= 1'b0;
      if (drop_held) entry_valid_reg[held_entry_index] <= 1'b0;
      if (promote && promote_entry_any) entry_valid_reg[promote_entry_index] <= 1'b0;
      if (push_new) entry_valid_reg[free_index] <= 1'b1;
      if (extra_push_new) entry_valid_reg[extra_free_index] <= 1'b1;
    end
  end

  // each entry merges its own update, so no entry is selected by the late match
  integer e;
  always @(posedge clk) begin
    for (e = 0; e < DEPTH; e = e + 1) begin
      if (push && match_hits[e]) begin
        entry_set_reg[e] <= (entry_set_reg[e] & ~clear_in) | set_in;
        entry_clear_reg[e] <= CLEARS ? ((entry_clear_reg[e] & ~set_in) | clear_in) : {ROW_BITS{1'b0}};
      end else if (push_new && (free_index == e[INDEX_BITS-1:0])) begin
        entry_chunk_reg[e] <= update_chunk;
        entry_set_reg[e]   <= set_in;
        entry_clear_reg[e] <= clear_in;
      end
      if (extra_push && extra_hits[e]) begin
        entry_set_reg[e] <= entry_set_reg[e] | extra_set;
        entry_clear_reg[e] <= CLEARS ? (entry_clear_reg[e] & ~extra_set) : {ROW_BITS{1'b0}};
      end else if (extra_push_new && (extra_free_index == e[INDEX_BITS-1:0])) begin
        entry_chunk_reg[e] <= extra_chunk;
        entry_set_reg[e]   <= extra_set;
        entry_clear_reg[e] <= {ROW_BITS{1'b0}};
      end
    end
  end

  // read-modify-write of one entry at a time
  wire merge_cancel = drop_held && (merge_state_reg == MERGE_CAPTURE) && (held_entry_index == merge_index_reg);
  always @(posedge clk) begin
    if (!rst_n || discard || merge_cancel) begin
      merge_state_reg <= MERGE_IDLE;
    end else begin
      case (merge_state_reg)
        MERGE_CAPTURE: merge_state_reg <= MERGE_WRITE;
        default: merge_state_reg <= merge_begins ? MERGE_CAPTURE : MERGE_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (merge_begins) begin
      merge_index_reg <= pick_index;
      merge_read_reg  <= pick_needs_read;
    end
    if (merge_state_reg == MERGE_CAPTURE) merge_base_reg <= merge_read_reg ? ram_rdata : init_word;
  end

  always @(posedge clk) begin
    if (!rst_n || discard) begin
      chunk_valid_reg <= {CHUNKS{1'b0}};
    end else if (ram_we) begin
      chunk_valid_reg[write_chunk] <= 1'b1;
    end
  end

  // second level: set with every set, and found again from every word written to the RAM, merged or
  // evicted
  // A word left while its last words are still being decided takes their clears through the queue,
  // so only a write can drop its bit.
  integer g;
  always @(posedge clk) begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      if (!rst_n || discard) begin
        level2_reg[g] <= {CHUNKS{INIT}};
      end else begin
        if (writing) level2_reg[g][write_chunk] <= |(ram_wdata & pattern[g*ROW_BITS+:ROW_BITS]);
        if (update_en && |(set_in & pattern[g*ROW_BITS+:ROW_BITS]))
          level2_reg[g][update_chunk] <= 1'b1;
        if (extra_en && |(extra_set & pattern[g*ROW_BITS+:ROW_BITS]))
          level2_reg[g][extra_chunk] <= 1'b1;
      end
    end
  end

  genvar group_index;
  generate
    for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin : g_level2
      assign level2[group_index*CHUNKS+:CHUNKS] = level2_reg[group_index];
    end
  endgenerate

  reg [INDEX_BITS:0] entry_count;
  integer c;
  always @(*) begin
    entry_count = {(INDEX_BITS + 1) {1'b0}};
    for (c = 0; c < DEPTH; c = c + 1)
    entry_count = entry_count + {{INDEX_BITS{1'b0}}, entry_valid_reg[c]};
  end

  assign held_ready = (held_state_reg == HELD_READY);

  // A chunk not written in the segment, with nothing queued or evicted for it, reads as the initial
  // word, so the search can use it while its load is still on the way.
  assign fresh = !chunk_valid_reg[load_chunk] && !load_entry_any && !(evict_valid_reg && (evict_chunk_reg == load_chunk));
  assign room = (entry_count + SPARE <= DEPTH);

endmodule
