// first requester after the last winner, or the last winner when none requests
function automatic [1:0] round_robin;
  input [3:0] requests;
  input [1:0] last;
  input integer count;
  integer offset;
  integer candidate;
  begin
    round_robin = last;
    for (offset = count; offset >= 1; offset = offset - 1) begin
      candidate = {30'd0, last} + offset;
      if (candidate >= count) candidate = candidate - count;
      if (requests[candidate[1:0]]) round_robin = candidate[1:0];
    end
  end
endfunction
