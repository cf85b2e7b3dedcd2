module icu_enc_scan #(
    parameter ENTRY_BITS = 12
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  init,
    input  wire [           2:0] cfg_quad_shift,
    input  wire [  ENTRY_BITS:0] cfg_entry_limit,
    input  wire                  find_sort,
    input  wire [           1:0] find_group,
    input  wire [  ENTRY_BITS:0] find_position,
    output wire                  found,
    output wire [ENTRY_BITS-1:0] found_entry,
    input  wire [ENTRY_BITS-1:0] lookup_entry,
    output wire                  lookup_sort,
    output wire                  lookup_written,
    input  wire                  update_valid,
    input  wire [ENTRY_BITS-1:0] update_entry,
    input  wire                  update_work,
    input  wire                  update_any_sig,
    input  wire                  update_split,
    input  wire [           5:0] update_child_bit,
    input  wire [           3:0] update_child_mask
);

  localparam WORD_BITS = 64;
  localparam BIT_INDEX_BITS = 6;
  localparam WORD_INDEX_BITS = ENTRY_BITS - BIT_INDEX_BITS;
  localparam WORDS = 1 << WORD_INDEX_BITS;
  localparam GROUPS = 3;

  // work bitmaps: sorting work, refinement work (any sig), written this segment
  reg [WORD_BITS-1:0] sort_map_reg[0:WORDS-1];
  reg [WORD_BITS-1:0] refine_map_reg[0:WORDS-1];
  reg [WORD_BITS-1:0] written_map_reg[0:WORDS-1];

  // word summaries per step and entry group
  reg [WORDS-1:0] sort_top_reg[0:GROUPS-1];
  reg [WORDS-1:0] refine_top_reg[0:GROUPS-1];

  function [WORD_BITS-1:0] group_mask;
    input [1:0] group;
    input [2:0] quad_shift;
    begin
      case (quad_shift)
        3'd6: begin
          case (group)
            2'd0: group_mask = 64'h0000_0000_0000_000F;
            2'd1: group_mask = 64'h0000_0000_0000_FFF0;
            2'd2: group_mask = 64'hFFFF_FFFF_FFFF_0000;
            default: group_mask = 64'd0;
          endcase
        end
        3'd4: begin
          case (group)
            2'd0: group_mask = 64'h000F_000F_000F_000F;
            2'd1: group_mask = 64'hFFF0_FFF0_FFF0_FFF0;
            default: group_mask = 64'd0;
          endcase
        end
        default: group_mask = (group == 2'd0) ? {WORD_BITS{1'b1}} : 64'd0;
      endcase
    end
  endfunction

  // lowest set bit of 8, then of 64 as eight bytes, to keep the search a shallow tree
  function [2:0] first_of_eight;
    input [7:0] value;
    begin
      casez (value)
        8'b???????1: first_of_eight = 3'd0;
        8'b??????10: first_of_eight = 3'd1;
        8'b?????100: first_of_eight = 3'd2;
        8'b????1000: first_of_eight = 3'd3;
        8'b???10000: first_of_eight = 3'd4;
        8'b??100000: first_of_eight = 3'd5;
        8'b?1000000: first_of_eight = 3'd6;
        default: first_of_eight = 3'd7;
      endcase
    end
  endfunction

  function [5:0] first_of_64;
    input [63:0] value;
    integer i;
    reg [7:0] byte_any;
    reg [2:0] byte_index;
    begin
      for (i = 0; i < 8; i = i + 1) byte_any[i] = |value[8*i+:8];
      byte_index  = first_of_eight(byte_any);
      first_of_64 = {byte_index, first_of_eight(value[8*byte_index+:8])};
    end
  endfunction

  function [BIT_INDEX_BITS-1:0] first_bit;
    input [WORD_BITS-1:0] value;
    begin
      first_bit = first_of_64(value);
    end
  endfunction

  // the padding keeps the index below WORDS, so its top bits are unused in the small build
  function [WORD_INDEX_BITS-1:0] first_word;
    input [WORDS-1:0] value;
    reg [63:0] padded;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [ 5:0] index;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      padded = {{(64 - WORDS) {1'b0}}, value};
      index = first_of_64(padded);
      first_word = index[WORD_INDEX_BITS-1:0];
    end
  endfunction

  // entries 1..3 of a block whose entry 0 has not split yet may be split into
  // during this visit, so the scan offers them ahead of the split
  function [WORD_BITS-1:0] split_candidates;
    input [WORD_BITS-1:0] sort_word;
    input [WORD_BITS-1:0] refine_word;
    input [2:0] quad_shift;
    integer i;
    reg [WORD_BITS-1:0] result;
    begin
      result = {WORD_BITS{1'b0}};
      if (quad_shift >= 3'd2) begin
        for (i = 0; i < WORD_BITS; i = i + 4) begin
          if ((i & ((1 << quad_shift) - 1)) == 0) begin
            if (sort_word[i] && !sort_word[i+1] && !refine_word[i+1]) result[i+:4] = 4'b1110;
          end
        end
      end
      split_candidates = result;
    end
  endfunction

  // search
  wire [WORD_INDEX_BITS-1:0] position_word = find_position[ENTRY_BITS-1:BIT_INDEX_BITS];
  wire [BIT_INDEX_BITS-1:0] position_bit = find_position[BIT_INDEX_BITS-1:0];
  wire position_end = find_position[ENTRY_BITS];
  wire [WORD_BITS-1:0] active_mask = group_mask(find_group, cfg_quad_shift);
  wire group_zero_sort = find_sort && (find_group == 2'd0);

  wire [WORD_BITS-1:0] current_sort = sort_map_reg[position_word];
  wire [WORD_BITS-1:0] current_refine = refine_map_reg[position_word];
  wire [WORD_BITS-1:0] current_split = group_zero_sort ? split_candidates(
      current_sort, current_refine, cfg_quad_shift
  ) : {WORD_BITS{1'b0}};
  wire [WORD_BITS-1:0] current_work = (find_sort ? (current_sort | current_split) : current_refine) & active_mask;
  wire [WORD_BITS-1:0] at_or_after = {WORD_BITS{1'b1}} << position_bit;
  wire [WORD_BITS-1:0] current_hits = position_end ? {WORD_BITS{1'b0}} : (current_work & at_or_after);
  wire current_found = |current_hits;

  wire [WORDS-1:0] group_top = find_sort ? sort_top_reg[find_group] : refine_top_reg[find_group];
  wire [WORDS-1:0] after_word = {{(WORDS - 1) {1'b1}}, 1'b0} << position_word;
  wire [WORDS-1:0] later_words = position_end ? {WORDS{1'b0}} : (group_top & after_word);
  wire later_found = |later_words;
  wire [WORD_INDEX_BITS-1:0] next_word = first_word(later_words);

  wire [WORD_BITS-1:0] next_sort = sort_map_reg[next_word];
  wire [WORD_BITS-1:0] next_refine = refine_map_reg[next_word];
  wire [WORD_BITS-1:0] next_split = group_zero_sort ? split_candidates(
      next_sort, next_refine, cfg_quad_shift
  ) : {WORD_BITS{1'b0}};
  wire [WORD_BITS-1:0] next_work = (find_sort ? (next_sort | next_split) : next_refine) & active_mask;

  wire [WORD_INDEX_BITS-1:0] hit_word = current_found ? position_word : next_word;
  wire [BIT_INDEX_BITS-1:0] hit_bit = current_found ? first_bit(
      current_hits
  ) : first_bit(
      next_work
  );

  assign found = current_found || later_found;
  assign found_entry = {hit_word, hit_bit};

  // bits of an issued entry, read a cycle after the search to keep it short
  wire [WORD_INDEX_BITS-1:0] lookup_word = lookup_entry[ENTRY_BITS-1:BIT_INDEX_BITS];
  wire [WORD_BITS-1:0] lookup_sort_word = sort_map_reg[lookup_word];
  wire [WORD_BITS-1:0] lookup_written_word = written_map_reg[lookup_word];
  assign lookup_sort = lookup_sort_word[lookup_entry[BIT_INDEX_BITS-1:0]];
  assign lookup_written = lookup_written_word[lookup_entry[BIT_INDEX_BITS-1:0]];

  // update of one word per clock
  wire [WORD_INDEX_BITS-1:0] update_word = update_entry[ENTRY_BITS-1:BIT_INDEX_BITS];
  wire [WORD_BITS-1:0] update_bit = {{(WORD_BITS - 1) {1'b0}}, 1'b1} << update_entry[BIT_INDEX_BITS-1:0];
  wire [WORD_BITS-1:0] child_bits = {{(WORD_BITS - 4) {1'b0}}, update_child_mask} << update_child_bit;
  wire [WORD_BITS-1:0] sort_old = sort_map_reg[update_word];
  wire [WORD_BITS-1:0] sort_new = (sort_old & ~update_bit) | (update_work ? update_bit : {WORD_BITS{1'b0}}) |
      (update_split ? child_bits : {WORD_BITS{1'b0}});
  wire [WORD_BITS-1:0] refine_new = refine_map_reg[update_word] | (update_any_sig ? update_bit : {WORD_BITS{1'b0}});
  wire [WORD_BITS-1:0] written_new = written_map_reg[update_word] | update_bit;

  // initial sorting work: entry 0 of every owned block
  wire [WORD_BITS-1:0] entry_zero_pattern = (cfg_quad_shift == 3'd6) ? 64'h0000_0000_0000_0001 :
      (cfg_quad_shift == 3'd4) ? 64'h0001_0001_0001_0001 :
      (cfg_quad_shift == 3'd2) ? 64'h1111_1111_1111_1111 : {WORD_BITS{1'b1}};
  wire [WORD_INDEX_BITS:0] limit_word = cfg_entry_limit[ENTRY_BITS:BIT_INDEX_BITS];
  wire [WORD_BITS-1:0] limit_partial = ~({WORD_BITS{1'b1}} << cfg_entry_limit[BIT_INDEX_BITS-1:0]);

  integer w;
  integer g;
  always @(posedge clk) begin
    if (!rst_n || init) begin
      for (w = 0; w < WORDS; w = w + 1) begin
        if (!rst_n) sort_map_reg[w] <= {WORD_BITS{1'b0}};
        else if (w < limit_word) sort_map_reg[w] <= entry_zero_pattern;
        else if (w == {{(31 - WORD_INDEX_BITS) {1'b0}}, limit_word})
          sort_map_reg[w] <= entry_zero_pattern & limit_partial;
        else sort_map_reg[w] <= {WORD_BITS{1'b0}};
        refine_map_reg[w]  <= {WORD_BITS{1'b0}};
        written_map_reg[w] <= {WORD_BITS{1'b0}};
      end
      for (g = 0; g < GROUPS; g = g + 1) begin
        for (w = 0; w < WORDS; w = w + 1) begin
          sort_top_reg[g][w] <= rst_n && (g == 0) && ((w < limit_word) || ((w == {{(31 - WORD_INDEX_BITS) {1'b0}}, limit_word}) && (cfg_entry_limit[BIT_INDEX_BITS-1:0] != 0)));
        end
        refine_top_reg[g] <= {WORDS{1'b0}};
      end
    end else if (update_valid) begin
      sort_map_reg[update_word] <= sort_new;
      refine_map_reg[update_word] <= refine_new;
      written_map_reg[update_word] <= written_new;
      for (g = 0; g < GROUPS; g = g + 1) begin
        sort_top_reg[g][update_word]   <= |(sort_new & group_mask(g[1:0], cfg_quad_shift));
        refine_top_reg[g][update_word] <= |(refine_new & group_mask(g[1:0], cfg_quad_shift));
      end
    end
  end

endmodule
