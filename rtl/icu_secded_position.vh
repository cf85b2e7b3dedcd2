// data bit d sits at the (d+1)-th codeword position that is not a power of two
function integer data_position;
  input integer index;
  integer position;
  integer count;
  begin
    position = 2;
    count = -1;
    while (count < index) begin
      position = position + 1;
      if ((position & (position - 1)) != 0) count = count + 1;
    end
    data_position = position;
  end
endfunction
