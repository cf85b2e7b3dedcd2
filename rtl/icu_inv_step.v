module icu_inv_step #(
    parameter NODE_BITS = 31,
    parameter AHEAD = 0,
    parameter signed [17:0] CONSTANT = 18'sd0,
    parameter FRAC = 16,
    // 5/3 form of the step: 0 none, 1 add half the sum, 2 subtract the rounded quarter
    parameter SHIFT53 = 0,
    parameter TAG_BITS = 1
) (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire mode53,

    input wire                 in_valid,
    input wire                 in_first,
    input wire                 in_last,
    input wire [ TAG_BITS-1:0] in_tag,
    input wire [NODE_BITS-1:0] in_even,
    input wire [NODE_BITS-1:0] in_odd,

    output wire                 out_valid,
    output wire                 out_first,
    output wire                 out_last,
    output wire [ TAG_BITS-1:0] out_tag,
    output wire [NODE_BITS-1:0] out_even,
    output wire [NODE_BITS-1:0] out_odd
);

  localparam [NODE_BITS-1:0] TWO = 2;

  wire                 fire;
  wire                 fire_first;
  wire                 fire_last;
  wire [ TAG_BITS-1:0] fire_tag;
  wire [NODE_BITS-1:0] fire_even;
  wire [NODE_BITS-1:0] fire_odd;
  wire [NODE_BITS-1:0] neighbour;

  generate
    if (AHEAD != 0) begin : g_ahead
      // the pair waits for the next even node, or for none at the row end
      reg                 pend_valid_reg;
      reg                 pend_first_reg;
      reg                 pend_last_reg;
      reg [ TAG_BITS-1:0] pend_tag_reg;
      reg [NODE_BITS-1:0] pend_even_reg;
      reg [NODE_BITS-1:0] pend_odd_reg;

      assign fire = pend_valid_reg && (pend_last_reg || in_valid);

      always @(posedge clk) begin
        if (!rst_n || clear) pend_valid_reg <= 1'b0;
        else if (in_valid) pend_valid_reg <= 1'b1;
        else if (fire) pend_valid_reg <= 1'b0;
      end

      always @(posedge clk) begin
        if (in_valid) begin
          pend_first_reg <= in_first;
          pend_last_reg  <= in_last;
          pend_tag_reg   <= in_tag;
          pend_even_reg  <= in_even;
          pend_odd_reg   <= in_odd;
        end
      end

      assign fire_first = pend_first_reg;
      assign fire_last  = pend_last_reg;
      assign fire_tag   = pend_tag_reg;
      assign fire_even  = pend_even_reg;
      assign fire_odd   = pend_odd_reg;
      assign neighbour  = pend_last_reg ? pend_even_reg : in_even;
    end else begin : g_back
      reg [NODE_BITS-1:0] odd_last_reg;

      always @(posedge clk) begin
        if (in_valid) odd_last_reg <= in_odd;
      end

      assign fire       = in_valid;
      assign fire_first = in_first;
      assign fire_last  = in_last;
      assign fire_tag   = in_tag;
      assign fire_even  = in_even;
      assign fire_odd   = in_odd;
      assign neighbour  = in_first ? in_odd : odd_last_reg;
    end
  endgenerate

  // stage 1: neighbour sum
  reg [3:0] valid_reg;
  reg [NODE_BITS-1:0] sum_reg;
  wire [NODE_BITS-1:0] own = (AHEAD != 0) ? fire_even : fire_odd;

  always @(posedge clk) begin
    if (!rst_n || clear) valid_reg <= 4'd0;
    else valid_reg <= {valid_reg[2:0], fire};
  end

  always @(posedge clk) begin
    sum_reg <= own + neighbour;
  end

  // stages 2 and 3: multiply, or the 5/3 shift
  wire [NODE_BITS-1:0] product;
  reg  [NODE_BITS-1:0] shifted_reg;
  wire [NODE_BITS-1:0] shifted;
  wire [NODE_BITS-1:0] quarter = sum_reg + TWO;

  icu_lift97_mul #(
      .NODE_BITS(NODE_BITS),
      .CONSTANT (CONSTANT),
      .FRAC     (FRAC)
  ) u_mul (
      .clk      (clk),
      .advance  (1'b1),
      .select   (1'b0),
      .in_value (sum_reg),
      .out_value(product)
  );

  always @(posedge clk) begin
    shifted_reg <= (SHIFT53 == 2) ? {{2{quarter[NODE_BITS-1]}}, quarter[NODE_BITS-1:2]} :
        {sum_reg[NODE_BITS-1], sum_reg[NODE_BITS-1:1]};
  end

  icu_dwt_delay #(
      .WIDTH(NODE_BITS),
      .DEPTH(1)
  ) u_shifted (
      .clk     (clk),
      .advance (1'b1),
      .in_data (shifted_reg),
      .out_data(shifted)
  );

  wire [NODE_BITS-1:0] even_3;
  wire [NODE_BITS-1:0] odd_3;
  wire [          1:0] flags_3;
  wire [ TAG_BITS-1:0] tag_3;

  icu_dwt_delay #(
      .WIDTH(2 + TAG_BITS + 2 * NODE_BITS),
      .DEPTH(3)
  ) u_carry (
      .clk     (clk),
      .advance (1'b1),
      .in_data ({fire_first, fire_last, fire_tag, fire_even, fire_odd}),
      .out_data({flags_3, tag_3, even_3, odd_3})
  );

  // stage 4: update
  reg [NODE_BITS-1:0] even_reg;
  reg [NODE_BITS-1:0] odd_reg;
  reg [1:0] flags_reg;
  reg [TAG_BITS-1:0] tag_reg;
  wire [NODE_BITS-1:0] target = (AHEAD != 0) ? odd_3 : even_3;
  reg [NODE_BITS-1:0] updated;

  always @(*) begin
    if (!mode53) updated = target - product;
    else if (SHIFT53 == 1) updated = target + shifted;
    else if (SHIFT53 == 2) updated = target - shifted;
    else updated = target;
  end

  always @(posedge clk) begin
    flags_reg <= flags_3;
    tag_reg   <= tag_3;
    even_reg  <= (AHEAD != 0) ? even_3 : updated;
    odd_reg   <= (AHEAD != 0) ? updated : odd_3;
  end

  assign out_valid = valid_reg[3];
  assign out_first = flags_reg[1];
  assign out_last  = flags_reg[0];
  assign out_tag   = tag_reg;
  assign out_even  = even_reg;
  assign out_odd   = odd_reg;

endmodule
