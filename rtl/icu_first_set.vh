// lowest set bit, as eight groups of eight to keep the tree shallow
function automatic [2:0] first_of_eight;
  // bit 7 is never tested, because the result is 7 whenever bits 0 to 6 are clear
  /* verilator lint_off UNUSEDSIGNAL */
  input [7:0] value;
  /* verilator lint_on UNUSEDSIGNAL */
  begin
    if (value[0]) first_of_eight = 3'd0;
    else if (value[1]) first_of_eight = 3'd1;
    else if (value[2]) first_of_eight = 3'd2;
    else if (value[3]) first_of_eight = 3'd3;
    else if (value[4]) first_of_eight = 3'd4;
    else if (value[5]) first_of_eight = 3'd5;
    else if (value[6]) first_of_eight = 3'd6;
    else first_of_eight = 3'd7;
  end
endfunction

function automatic [5:0] first_of_64;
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
