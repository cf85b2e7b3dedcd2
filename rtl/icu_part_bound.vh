// A block costs T(L) bits (8, 35, 146 and 590 at L = 1 to 4) and a group of four blocks U(L) bits (3 at L = 1,
// 6 above). T(L) comes out as two terms, so the caller can add them to the group term a stage later.
function automatic [3*`ICU_PART_BITS-1:0] part_terms;
  input [`ICU_PART_BITS-1:0] n;
  input [`ICU_PART_BITS-1:0] group_count;
  input [2:0] level_count;
  reg [`ICU_PART_BITS-1:0] high;
  reg [`ICU_PART_BITS-1:0] low;
  reg [`ICU_PART_BITS-1:0] group_part;
  begin
    low = {`ICU_PART_BITS{1'b0}};
    case (level_count)
      3'd1: high = n << 3;
      3'd2: begin
        high = n << 5;
        low  = (n << 1) + n;
      end
      3'd3: begin
        high = (n << 7) + (n << 4);
        low  = n << 1;
      end
      default: begin
        high = (n << 9) + (n << 6) + (n << 3);
        low  = (n << 2) + (n << 1);
      end
    endcase
    if (level_count == 3'd1) group_part = (group_count << 1) + group_count;
    else group_part = (group_count << 2) + (group_count << 1);
    part_terms = {high, low, group_part};
  end
endfunction

// group sets of a sub-stream that owns n blocks
function automatic [`ICU_PART_BITS-1:0] group_sets;
  input [`ICU_PART_BITS-1:0] n;
  begin
    group_sets = (n + {{(`ICU_PART_BITS - 2) {1'b0}}, 2'd3}) >> 2;
  end
endfunction

function automatic [`ICU_PART_BITS-1:0] part_total;
  input [3*`ICU_PART_BITS-1:0] terms;
  begin
    part_total = terms[3*`ICU_PART_BITS-1:2*`ICU_PART_BITS] + terms[2*`ICU_PART_BITS-1:`ICU_PART_BITS] +
        terms[`ICU_PART_BITS-1:0];
  end
endfunction

// largest part of a sub-stream that owns n blocks, for parameters
function automatic integer part_bound;
  // no build has enough blocks to reach the upper bits of n
  /* verilator lint_off UNUSEDSIGNAL */
  input integer n;
  /* verilator lint_on UNUSEDSIGNAL */
  input [2:0] level_count;
  reg [`ICU_PART_BITS-1:0] count;
  begin
    count = n[`ICU_PART_BITS-1:0];
    part_bound = {{(32 - `ICU_PART_BITS) {1'b0}}, part_total(part_terms(count, group_sets(count), level_count))};
  end
endfunction

// lane buffer words for one worst-case part per sub-stream, at L = 4 where the part is largest
function automatic integer lane_part_words;
  input integer lanes;
  input integer max_columns;
  begin
    lane_part_words = (4 / lanes) * ((part_bound(max_columns / 32, 3'd4) + 63) / 64) + 2;
  end
endfunction
