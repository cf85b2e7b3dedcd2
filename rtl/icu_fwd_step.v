module icu_fwd_step #(
    parameter NODE_BITS = 29,
    parameter TAG_BITS = 3,
    parameter AHEAD = 1,
    parameter signed [17:0] CONSTANT = 18'sd0,
    parameter FRAC = 16,
    parameter STEP53 = 0
) (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire advance,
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
    output wire [NODE_BITS-1:0] out_odd,
    output wire                 busy
);

  localparam STEP53_PREDICT = 1;
  localparam STEP53_UPDATE = 2;
  localparam FIELD_BITS = 2 + TAG_BITS + 2 * NODE_BITS;

  // neighbour pairing
  wire                  fire;
  wire [ NODE_BITS-1:0] sum_value;
  wire [FIELD_BITS-1:0] fields;
  wire                  pending;

  generate
    if (AHEAD) begin : g_ahead
      // a pair waits for the next even node
      reg                  pend_valid_reg;
      reg                  pend_first_reg;
      reg                  pend_last_reg;
      reg  [ TAG_BITS-1:0] pend_tag_reg;
      reg  [NODE_BITS-1:0] pend_even_reg;
      reg  [NODE_BITS-1:0] pend_odd_reg;

      wire                 take = advance && in_valid;
      wire [NODE_BITS-1:0] next_even = pend_last_reg ? pend_even_reg : in_even;

      assign fire = advance && pend_valid_reg && (pend_last_reg || in_valid);

      always @(posedge clk) begin
        if (!rst_n || clear) pend_valid_reg <= 1'b0;
        else if (take) pend_valid_reg <= 1'b1;
        else if (fire) pend_valid_reg <= 1'b0;
      end

      always @(posedge clk) begin
        if (take) begin
          pend_first_reg <= in_first;
          pend_last_reg  <= in_last;
          pend_tag_reg   <= in_tag;
          pend_even_reg  <= in_even;
          pend_odd_reg   <= in_odd;
        end
      end

      assign pending = pend_valid_reg;
      assign sum_value = pend_even_reg + next_even;
      assign fields = {pend_first_reg, pend_last_reg, pend_tag_reg, pend_even_reg, pend_odd_reg};
    end else begin : g_back
      reg [NODE_BITS-1:0] odd_last_reg;

      always @(posedge clk) begin
        if (advance && in_valid) odd_last_reg <= in_odd;
      end

      assign fire = advance && in_valid;
      assign pending = 1'b0;
      assign sum_value = (in_first ? in_odd : odd_last_reg) + in_odd;
      assign fields = {in_first, in_last, in_tag, in_even, in_odd};
    end
  endgenerate

  // stages: sum, two multiply stages, update
  reg [3:0] valid_reg;
  reg [NODE_BITS-1:0] sum_reg;
  reg [FIELD_BITS-1:0] fields_reg[0:2];
  reg [FIELD_BITS-1:0] out_fields_reg;
  integer stage;

  always @(posedge clk) begin
    if (!rst_n || clear) valid_reg <= 4'd0;
    else if (advance) valid_reg <= {valid_reg[2:0], fire};
  end

  wire [NODE_BITS-1:0] product_97;
  wire [NODE_BITS-1:0] product_53;
  wire [NODE_BITS-1:0] shift_53;

  icu_lift97_mul #(
      .NODE_BITS(NODE_BITS),
      .CONSTANT (CONSTANT),
      .FRAC     (FRAC)
  ) u_mul (
      .clk      (clk),
      .advance  (advance),
      .select   (1'b0),
      .in_value (sum_reg),
      .out_value(product_97)
  );

  // 5/3 replaces the multiply: predict -floor(sum / 2), update floor((sum + 2) / 4)
  localparam [NODE_BITS-1:0] TWO = 2;
  wire [NODE_BITS-1:0] sum_round = sum_reg + TWO;
  generate
    if (STEP53 == STEP53_PREDICT) begin : g_predict
      wire [NODE_BITS-1:0] half = $signed(sum_reg) >>> 1;
      assign shift_53 = ~half + 1'b1;
      wire unused_round = &{1'b0, sum_round};
    end else if (STEP53 == STEP53_UPDATE) begin : g_update
      assign shift_53 = $signed(sum_round) >>> 2;
    end else begin : g_none
      assign shift_53 = {NODE_BITS{1'b0}};
      wire unused_round = &{1'b0, sum_round};
    end
  endgenerate

  icu_dwt_delay #(
      .WIDTH(NODE_BITS),
      .DEPTH(2)
  ) u_shift_delay (
      .clk     (clk),
      .advance (advance),
      .in_data (shift_53),
      .out_data(product_53)
  );

  wire [NODE_BITS-1:0] product = mode53 ? product_53 : product_97;
  wire [NODE_BITS-1:0] last_even = fields_reg[2][NODE_BITS+:NODE_BITS];
  wire [NODE_BITS-1:0] last_odd = fields_reg[2][0+:NODE_BITS];

  always @(posedge clk) begin
    if (advance) begin
      sum_reg <= sum_value;
      fields_reg[0] <= fields;
      for (stage = 1; stage < 3; stage = stage + 1) fields_reg[stage] <= fields_reg[stage-1];
      if (AHEAD) out_fields_reg <= {fields_reg[2][FIELD_BITS-1:NODE_BITS], last_odd + product};
      else
        out_fields_reg <= {fields_reg[2][FIELD_BITS-1:2*NODE_BITS], last_even + product, last_odd};
    end
  end

  assign out_valid = valid_reg[3];
  assign busy = pending || (|valid_reg);
  assign {out_first, out_last, out_tag, out_even, out_odd} = out_fields_reg;

endmodule
