module icu_dec_summary_prop #(
    parameter CHUNKS = 4,
    parameter CHUNK_BITS = 2,
    parameter ROW_BITS = 4,
    parameter [0:0] INIT = 1'b0,
    parameter DEPTH = 4,
    parameter INDEX_BITS = 2,
    parameter RAM_BITS = 2
) (
    input wire clk,
    input wire rst_n,
    input wire discard,

    input wire                  update_en,
    input wire [CHUNK_BITS-1:0] update_chunk,
    input wire [  ROW_BITS-1:0] set_in,
    input wire [  ROW_BITS-1:0] clear_in,
    input wire                  extra_en,
    input wire [CHUNK_BITS-1:0] extra_chunk,
    input wire [  ROW_BITS-1:0] extra_set,

    input wire [           1:0] held_state_reg,
    input wire [CHUNK_BITS-1:0] held_chunk_reg,
    input wire [  ROW_BITS-1:0] held_word_reg,
    input wire                  held_read_reg,
    input wire                  held_entry_any,
    input wire                  evict_valid_reg,
    input wire [CHUNK_BITS-1:0] evict_chunk_reg,
    input wire [  ROW_BITS-1:0] evict_word_reg,
    input wire [    CHUNKS-1:0] chunk_valid_reg,
    input wire [     DEPTH-1:0] entry_valid_reg,
    input wire [CHUNK_BITS-1:0] entry_chunk_reg[DEPTH],
    input wire [  ROW_BITS-1:0] entry_set_reg  [DEPTH],
    input wire [  ROW_BITS-1:0] entry_clear_reg[DEPTH],
    input wire [           1:0] merge_state_reg,
    input wire [INDEX_BITS-1:0] merge_index_reg,
    input wire                  merge_read_reg,
    input wire [  ROW_BITS-1:0] merge_base_reg,
    input wire                  ram_re,
    input wire [  RAM_BITS-1:0] ram_raddr,
    input wire [  ROW_BITS-1:0] ram_rdata,
    input wire                  ram_we,
    input wire [  RAM_BITS-1:0] ram_waddr,
    input wire [  ROW_BITS-1:0] ram_wdata,
    input wire [    CHUNKS-1:0] level2,
    input wire                  fresh,
    input wire [CHUNK_BITS-1:0] load_chunk,
    input wire [             3:0] ahead_state,
    input wire [2*CHUNK_BITS-1:0] ahead_held_chunk,
    input wire [  2*ROW_BITS-1:0] ahead_held_word,
    input wire [             1:0] ahead_read,

    input wire                  drop_held,
    input wire [INDEX_BITS-1:0] held_entry_index,
    input wire                  merge_cancel,
    input wire                  merge_begins,
    input wire                  absorb
);

  localparam [1:0] HELD_CAPTURE = 2'd2;
  localparam [1:0] HELD_READY = 2'd3;
  localparam [1:0] MERGE_CAPTURE = 2'd1;
  localparam [1:0] MERGE_WRITE = 2'd2;

  wire [ROW_BITS-1:0] init_word = {ROW_BITS{INIT}};

  // one free chunk, the word last written to it, and its word in the RAM
  reg [CHUNK_BITS-1:0] watch;
  wire [RAM_BITS-1:0] watch_ram = watch;
  reg [ROW_BITS-1:0] shadow_reg;
  reg [ROW_BITS-1:0] ram_word_reg;
  reg [ROW_BITS-1:0] read_word_reg;
  reg read_watch_reg;

  always @(posedge clk) begin
    watch <= watch;
    if (!rst_n || discard) shadow_reg <= init_word;
    else if (update_en && (update_chunk == watch)) shadow_reg <= (shadow_reg & ~clear_in) | set_in;
    else if (extra_en && (extra_chunk == watch)) shadow_reg <= shadow_reg | extra_set;
    if (ram_we && (ram_waddr == watch_ram)) ram_word_reg <= ram_wdata;
    read_watch_reg <= ram_re && (ram_raddr == watch_ram) && !(ram_we && (ram_waddr == watch_ram));
    read_word_reg  <= ram_word_reg;
  end

  // the RAM returns the word it holds, one clock after a read that no write meets
  always @(*) begin
    if (read_watch_reg) assume (ram_rdata == read_word_reg);
  end

  wire [ROW_BITS-1:0] ram_view = chunk_valid_reg[watch] ? ram_word_reg : init_word;

  // the entry of the watched chunk
  reg watch_entry;
  reg [INDEX_BITS-1:0] watch_index;
  reg unique_entries;
  integer i;
  integer j;
  always @(*) begin
    watch_entry = 1'b0;
    watch_index = {INDEX_BITS{1'b0}};
    unique_entries = 1'b1;
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (entry_valid_reg[i] && (entry_chunk_reg[i] == watch)) begin
        watch_entry = 1'b1;
        watch_index = i[INDEX_BITS-1:0];
      end
      for (j = 0; j < DEPTH; j = j + 1) begin
        if ((i != j) && entry_valid_reg[i] && entry_valid_reg[j] && (entry_chunk_reg[i] == entry_chunk_reg[j])) begin
          unique_entries = 1'b0;
        end
      end
    end
  end

  wire [ROW_BITS-1:0] watch_set = entry_set_reg[watch_index];
  wire [ROW_BITS-1:0] watch_clear = entry_clear_reg[watch_index];
  wire [ROW_BITS-1:0] queued_view = watch_entry ? ((ram_view & ~watch_clear) | watch_set) : ram_view;

  // read-ahead slots
  wire [1:0] slot_busy = {ahead_state[3:2] != 2'd0, ahead_state[1:0] != 2'd0};
  wire [1:0] slot_capture = {ahead_state[3:2] == 2'd2, ahead_state[1:0] == 2'd2};
  wire [1:0] slot_ready = {ahead_state[3:2] == 2'd3, ahead_state[1:0] == 2'd3};
  wire [1:0] slot_watch = {ahead_held_chunk[CHUNK_BITS+:CHUNK_BITS] == watch, ahead_held_chunk[0+:CHUNK_BITS] == watch};
  wire [1:0] slot_held = {ahead_held_chunk[CHUNK_BITS+:CHUNK_BITS] == held_chunk_reg,
                          ahead_held_chunk[0+:CHUNK_BITS] == held_chunk_reg};
  integer slot;

  wire held_watch = (held_state_reg == HELD_READY) && (held_chunk_reg == watch);
  wire capture_watch = (held_state_reg == HELD_CAPTURE) && (held_chunk_reg == watch);
  wire evict_watch = evict_valid_reg && (evict_chunk_reg == watch);
  wire merge_watch = (merge_state_reg != 2'd0) && entry_valid_reg[merge_index_reg] &&
      (entry_chunk_reg[merge_index_reg] == watch);

  always @(*) begin
    if (rst_n) begin
      // the held word is the word last written
      assert (!held_watch || (held_word_reg == shadow_reg));
      assert (!(fresh && (load_chunk == watch) && !held_watch) || (shadow_reg == init_word));

      // the second level is never clear while the chunk has work
      assert (level2[watch] || (shadow_reg == {ROW_BITS{1'b0}}));

      // where the word lives while it is not held
      assert (unique_entries);
      assert (!((held_state_reg == HELD_READY) && held_entry_any));
      assert (!evict_watch || (evict_word_reg == shadow_reg));
      assert (held_watch || evict_watch || (queued_view == shadow_reg));
      assert (!watch_entry || (((shadow_reg & ~watch_clear) | watch_set) == shadow_reg));
      assert (!watch_entry || ((watch_set & watch_clear) == {ROW_BITS{1'b0}}));

      // reads in flight
      assert (!(merge_watch && (merge_state_reg == MERGE_CAPTURE)) || (merge_read_reg == chunk_valid_reg[watch]));
      assert (!(merge_watch && (merge_state_reg == MERGE_CAPTURE)) || !merge_read_reg || read_watch_reg);
      assert (!(merge_watch && (merge_state_reg == MERGE_CAPTURE)) || !merge_read_reg ||
              (read_word_reg == ram_word_reg));
      assert (!(merge_watch && (merge_state_reg == MERGE_WRITE)) || (merge_base_reg == ram_view));
      assert (!merge_watch || !evict_watch);
      assert (!capture_watch || evict_watch || (held_read_reg == chunk_valid_reg[watch]));
      assert (!capture_watch || evict_watch || !held_read_reg || read_watch_reg);
      assert (!capture_watch || evict_watch || !held_read_reg || (read_word_reg == ram_word_reg));

      // read-ahead words: current once captured, read like the held word, never merged under, and
      // never a second copy of a chunk
      for (slot = 0; slot < 2; slot = slot + 1) begin
        assert (!(slot_ready[slot] && slot_watch[slot]) || (ahead_held_word[slot*ROW_BITS+:ROW_BITS] == shadow_reg));
        assert (!(slot_capture[slot] && slot_watch[slot]) || evict_watch || (ahead_read[slot] == chunk_valid_reg[watch]));
        assert (!(slot_capture[slot] && slot_watch[slot]) || evict_watch || !ahead_read[slot] ||
                (read_watch_reg && (read_word_reg == ram_word_reg)));
        assert (!((slot_ready[slot] || slot_capture[slot]) && slot_watch[slot]) || !merge_watch);
        assert (!(slot_busy[slot] && (held_state_reg != 2'd0) && slot_held[slot]));
      end
      assert (!(slot_busy[0] && slot_busy[1] &&
                (ahead_held_chunk[0+:CHUNK_BITS] == ahead_held_chunk[CHUNK_BITS+:CHUNK_BITS])));

      // a merge that captures beside a load read nothing, because the load took the port
      assert (!((merge_state_reg == MERGE_CAPTURE) && merge_read_reg && (held_state_reg == HELD_CAPTURE)));
    end
  end

  // load of the watched chunk meeting its merge
  // The queued entry must change the word, so a copy that left it out would fail the assertions above.
  wire entry_changes = watch_entry && (queued_view != ram_view);
  wire drop_in_write = capture_watch && drop_held && merge_watch && (merge_state_reg == MERGE_WRITE) &&
      (held_entry_index == merge_index_reg) && entry_changes;
  wire drop_in_capture = capture_watch && merge_cancel && merge_watch && entry_changes;
  wire update_changes = update_en && (update_chunk == watch) && (((shadow_reg & ~clear_in) | set_in) != shadow_reg);

  always @(*) begin
    if (rst_n && !discard) begin
      cover (drop_in_write && !merge_read_reg);
      cover (drop_in_write && merge_read_reg && (ram_view != init_word));
      cover (drop_in_write && update_changes && absorb);
      cover (drop_in_write && merge_begins);
      cover (drop_in_capture);
      cover (drop_in_capture && update_changes && absorb);
    end
  end

  // the clock after, with the merged word also in the RAM after a write
  reg drop_in_write_reg;
  reg drop_in_capture_reg;
  always @(posedge clk) begin
    drop_in_write_reg <= rst_n && !discard && drop_in_write;
    drop_in_capture_reg <= rst_n && !discard && drop_in_capture;
  end

  always @(*) begin
    if (rst_n && !discard) begin
      cover (drop_in_write_reg && held_watch && chunk_valid_reg[watch] && (ram_word_reg == shadow_reg));
      cover (drop_in_capture_reg && held_watch);
    end
  end

endmodule
