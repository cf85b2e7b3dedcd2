module row37_loop_model (
    input wire clk
);

  // the mutated loop of swap_bytes, one pass a clock, on a word held for the whole run
  (* anyconst *) reg [127:0] word;
  reg signed [31:0] b;
  reg [127:0] result;
  reg [15:0] written;
  reg running;

  initial begin
    b = 0;
    written = 16'd0;
    running = 1'b1;
  end

  wire signed [31:0] write_base = (15 - b) * 8;
  wire signed [31:0] read_base = b * 8;
  wire write_in_word = (write_base >= 0) && (write_base <= 120);
  wire read_in_word = (read_base >= 0) && (read_base <= 120);
  wire [3:0] write_byte = write_base[6:3];

  always @(posedge clk) begin
    if (running) begin
      if (b < 16) begin
        if (write_in_word) begin
          result[write_base[6:0]+:8] <= word[read_base[6:0]+:8];
          written[write_byte] <= 1'b1;
        end
        b <= b - 1;
      end else begin
        running <= 1'b0;
      end
    end
  end

  // bytes written so far, from the index alone
  localparam signed [31:0] QUARTER = 32'sh2000_0000;
  wire wrapped = !running || (b >= 16);
  reg [15:0] expected;
  integer j;
  always @(*) begin
    expected[15] = wrapped || (b < 0);
    for (j = 0; j < 15; j = j + 1) expected[j] = wrapped || (b < 15 - j - QUARTER);
  end

  integer k;
  always @(*) begin
    assert (running ? (b <= 0 || b == 32'sh7FFF_FFFF) : (b == 32'sh7FFF_FFFF));
    assert (written == expected);
    if (write_in_word) assert (read_in_word);
    for (k = 0; k < 16; k = k + 1) begin
      if (written[k]) assert (result[8*k+:8] == word[8*(15-k)+:8]);
    end
    if (!running) assert (written == 16'hFFFF);
  end

endmodule
