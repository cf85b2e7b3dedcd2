module icu_inv_row #(
    parameter NODE_BITS = 31,
    parameter TAG_BITS  = 1
) (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire mode53,

    input wire                   in_valid,
    input wire                   in_first,
    input wire                   in_last,
    input wire [   TAG_BITS-1:0] in_tag,
    input wire [2*NODE_BITS-1:0] in_data,

    output wire                   out_valid,
    output wire                   out_last,
    output wire [   TAG_BITS-1:0] out_tag,
    output wire [2*NODE_BITS-1:0] out_data
);

  localparam signed [17:0] ALPHA = -18'sd103948;
  localparam signed [17:0] BETA = -18'sd111111;
  localparam signed [17:0] GAMMA = 18'sd115723;
  localparam signed [17:0] DELTA = 18'sd116264;
  localparam STEPS = 4;

  wire [                STEPS:0] valid;
  wire [                STEPS:0] first;
  wire [                STEPS:0] last;
  wire [ (STEPS+1)*TAG_BITS-1:0] tag;
  wire [(STEPS+1)*NODE_BITS-1:0] even;
  wire [(STEPS+1)*NODE_BITS-1:0] odd;

  assign valid[0] = in_valid;
  assign first[0] = in_first;
  assign last[0] = in_last;
  assign tag[0+:TAG_BITS] = in_tag;
  assign even[0+:NODE_BITS] = in_data[0+:NODE_BITS];
  assign odd[0+:NODE_BITS] = in_data[NODE_BITS+:NODE_BITS];

  // delta and gamma double as the 5/3 update and predict
  genvar step;
  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_step
      icu_inv_step #(
          .NODE_BITS(NODE_BITS),
          .AHEAD    (step % 2),
          .CONSTANT ((step == 0) ? DELTA : (step == 1) ? GAMMA : (step == 2) ? BETA : ALPHA),
          .FRAC     ((step == 0) ? 18 : (step == 1) ? 17 : (step == 2) ? 21 : 16),
          .SHIFT53  ((step == 0) ? 2 : (step == 1) ? 1 : 0),
          .TAG_BITS (TAG_BITS)
      ) u_step (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (clear),
          .mode53   (mode53),
          .in_valid (valid[step]),
          .in_first (first[step]),
          .in_last  (last[step]),
          .in_tag   (tag[step*TAG_BITS+:TAG_BITS]),
          .in_even  (even[step*NODE_BITS+:NODE_BITS]),
          .in_odd   (odd[step*NODE_BITS+:NODE_BITS]),
          .out_valid(valid[step+1]),
          .out_first(first[step+1]),
          .out_last (last[step+1]),
          .out_tag  (tag[(step+1)*TAG_BITS+:TAG_BITS]),
          .out_even (even[(step+1)*NODE_BITS+:NODE_BITS]),
          .out_odd  (odd[(step+1)*NODE_BITS+:NODE_BITS])
      );
    end
  endgenerate

  assign out_valid = valid[STEPS];
  assign out_last  = last[STEPS];
  assign out_tag   = tag[STEPS*TAG_BITS+:TAG_BITS];
  assign out_data  = {odd[STEPS*NODE_BITS+:NODE_BITS], even[STEPS*NODE_BITS+:NODE_BITS]};

  wire unused_first = &{1'b0, first[STEPS]};

endmodule
