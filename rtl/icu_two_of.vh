// two or more bits set, by pairs of (any, two) so that no carry chain is built
function automatic two_of_64;
  input [63:0] value;
  integer i;
  integer level;
  reg [63:0] any;
  reg [63:0] two;
  begin
    any = value;
    two = 64'd0;
    for (level = 32; level >= 1; level = level / 2) begin
      for (i = 0; i < level; i = i + 1) begin
        two[i] = two[2*i] || two[2*i+1] || (any[2*i] && any[2*i+1]);
        any[i] = any[2*i] || any[2*i+1];
      end
    end
    two_of_64 = two[0];
  end
endfunction
