module icu_dec_update #(
    parameter COEF_BITS = 22,
    parameter QUAD_BITS = 4 * COEF_BITS,
    parameter ADDR_BITS = 12
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input  wire                 op_valid,
    input  wire [ADDR_BITS-1:0] op_addr,
    input  wire [          1:0] op_node,
    input  wire                 op_sig,
    input  wire                 op_bit,
    input  wire [          4:0] op_plane,
    output wire                 busy,

    output wire                 yl_rd_en,
    output wire [ADDR_BITS-1:0] yl_rd_addr,
    input  wire [QUAD_BITS-1:0] yl_rd_quad,
    input  wire                 yl_rd_corr,
    input  wire                 yl_rd_uncorr,
    output wire                 yl_wr_en,
    output wire [ADDR_BITS-1:0] yl_wr_addr,
    output wire [QUAD_BITS-1:0] yl_wr_quad,
    output wire                 corr,
    output wire                 uncorr
);

  localparam MAG_BITS = COEF_BITS - 1;
  localparam OP_BITS = ADDR_BITS + 2 + 1 + 1 + 5;
  localparam READ_DELAY = 4;
  // writes presented from the clock of a read to its data are not in the quad it returns
  localparam HISTORY = 5;

  // operation pipeline: read request, then four clocks to the data
  reg [READ_DELAY:0] valid_reg;
  reg [OP_BITS-1:0] op_reg[0:READ_DELAY];
  integer pipe_index;
  integer hist_search;
  integer hist_index;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg <= {(READ_DELAY + 1) {1'b0}};
    end else begin
      valid_reg <= {valid_reg[READ_DELAY-1:0], op_valid};
    end
  end

  always @(posedge clk) begin
    op_reg[0] <= {op_addr, op_node, op_sig, op_bit, op_plane};
    for (pipe_index = 1; pipe_index <= READ_DELAY; pipe_index = pipe_index + 1)
    op_reg[pipe_index] <= op_reg[pipe_index-1];
  end

  assign yl_rd_addr = op_reg[0][OP_BITS-1-:ADDR_BITS];

  wire [ADDR_BITS-1:0] addr = op_reg[READ_DELAY][OP_BITS-1-:ADDR_BITS];
  wire [1:0] node = op_reg[READ_DELAY][8:7];
  wire is_sig = op_reg[READ_DELAY][6];
  wire op_bit_late = op_reg[READ_DELAY][5];
  wire [4:0] plane = op_reg[READ_DELAY][4:0];
  wire arrive = valid_reg[READ_DELAY];

  // quads merged in the last clocks, newest first
  reg [HISTORY:1] hist_valid_reg;
  reg [ADDR_BITS-1:0] hist_addr_reg[1:HISTORY];
  reg [QUAD_BITS-1:0] hist_quad_reg[1:HISTORY];

  reg forward;
  reg [QUAD_BITS-1:0] base;
  always @(*) begin
    forward = 1'b0;
    base = yl_rd_quad;
    for (hist_search = HISTORY; hist_search >= 1; hist_search = hist_search - 1) begin
      if (hist_valid_reg[hist_search] && (hist_addr_reg[hist_search] == addr)) begin
        forward = 1'b1;
        base = hist_quad_reg[hist_search];
      end
    end
  end

  // interval midpoint updates in place
  wire [MAG_BITS-1:0] old_mag = base[node*COEF_BITS+:MAG_BITS];
  wire [MAG_BITS-1:0] half = {{(MAG_BITS - 1) {1'b0}}, 1'b1} << (plane - 5'd1);
  wire [MAG_BITS-1:0] refined_mag = (plane == 5'd0) ? (op_bit_late ? old_mag : old_mag - 1'b1) :
      (op_bit_late ? old_mag + half : old_mag - half);
  wire [MAG_BITS-1:0] new_mag = (plane == 5'd0) ? {{(MAG_BITS - 1) {1'b0}}, 1'b1} : (half | (half << 1));

  reg [QUAD_BITS-1:0] merged;
  always @(*) begin
    merged = base;
    if (is_sig) merged[node*COEF_BITS+:COEF_BITS] = {op_bit_late, new_mag};
    else merged[node*COEF_BITS+:MAG_BITS] = refined_mag;
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      hist_valid_reg <= {HISTORY{1'b0}};
    end else begin
      hist_valid_reg <= {hist_valid_reg[HISTORY-1:1], arrive};
    end
  end

  always @(posedge clk) begin
    hist_addr_reg[1] <= addr;
    hist_quad_reg[1] <= merged;
    for (hist_index = 2; hist_index <= HISTORY; hist_index = hist_index + 1) begin
      hist_addr_reg[hist_index] <= hist_addr_reg[hist_index-1];
      hist_quad_reg[hist_index] <= hist_quad_reg[hist_index-1];
    end
  end

  // a quad written this clock is not read from the store, because the history supplies it
  wire recent = hist_valid_reg[1] && (hist_addr_reg[1] == yl_rd_addr);

  // A read or write in a flush clock is dropped, because an abort moves the store's buffer select
  // on the next edge and the store would finish the access in the other buffer.
  assign yl_rd_en = valid_reg[0] && !recent && !flush;
  assign yl_wr_en = hist_valid_reg[1] && !flush;
  assign yl_wr_addr = hist_addr_reg[1];
  assign yl_wr_quad = hist_quad_reg[1];

  // ECC status of quads taken from the buffer
  assign corr = arrive && !forward && yl_rd_corr;
  assign uncorr = arrive && !forward && yl_rd_uncorr;
  assign busy = (valid_reg != {(READ_DELAY + 1) {1'b0}}) || (hist_valid_reg[2:1] != 2'b00);

endmodule
