module icu_inv_col #(
    parameter NODE_BITS = 31,
    parameter MAX_COLUMNS = 2048,
    parameter FIRST_LEVEL = 1,
    parameter CONTEXTS = 1,
    parameter CONTEXT_BITS = 2,
    parameter ADDR_BITS = $clog2(MAX_COLUMNS >> FIRST_LEVEL),
    parameter KIND_BITS = 11,
    parameter BYPASS = 1,
    parameter SERIAL = 0
) (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire mode53,

    input wire                    issue_valid,
    input wire [CONTEXT_BITS-1:0] issue_context,
    input wire [   ADDR_BITS-1:0] issue_addr,
    input wire [   KIND_BITS-1:0] issue_kind,
    input wire [ 2*NODE_BITS-1:0] issue_low,
    input wire [ 2*NODE_BITS-1:0] issue_high,

    output wire                    out_valid,
    output wire [CONTEXT_BITS-1:0] out_context,
    output wire                    out_first,
    output wire                    out_last,
    output wire [ 2*NODE_BITS-1:0] out_data
);

  `include "icu_inv_kind.vh"

  localparam N = NODE_BITS;
  localparam PAIR_BITS = 2 * N;
  localparam COLUMNS = SERIAL ? 1 : 2;
  localparam BEAT_BITS = COLUMNS * N;
  localparam LAST_STAGE = 19;
  localparam CONTROL_BITS = 1 + CONTEXT_BITS + ADDR_BITS + KIND_BITS;
  localparam BUFFERS = 5;

  // A serial engine, issued at most every other cycle, lifts the low
  // column of a word in the issue cycle and its high column in the next.
  wire beat_valid;
  wire beat_high;
  wire [CONTEXT_BITS-1:0] beat_context;
  wire [ADDR_BITS-1:0] beat_addr;
  wire [KIND_BITS-1:0] beat_kind;
  wire [BEAT_BITS-1:0] beat_low;
  wire [BEAT_BITS-1:0] beat_high_row;

  generate
    if (SERIAL) begin : g_serial_issue
      reg second_reg;
      reg [CONTEXT_BITS+ADDR_BITS+KIND_BITS-1:0] second_control_reg;
      reg [N-1:0] second_low_reg;
      reg [N-1:0] second_high_reg;

      always @(posedge clk) begin
        if (!rst_n || clear) second_reg <= 1'b0;
        else second_reg <= issue_valid;
      end

      always @(posedge clk) begin
        second_control_reg <= {issue_context, issue_addr, issue_kind};
        second_low_reg <= issue_low[N+:N];
        second_high_reg <= issue_high[N+:N];
      end

      assign beat_valid = issue_valid || second_reg;
      assign beat_high = second_reg;
      assign {beat_context, beat_addr, beat_kind} = second_reg ? second_control_reg :
          {issue_context, issue_addr, issue_kind};
      assign beat_low = second_reg ? second_low_reg : issue_low[0+:N];
      assign beat_high_row = second_reg ? second_high_reg : issue_high[0+:N];
    end else begin : g_pair_issue
      assign beat_valid = issue_valid;
      assign beat_high = 1'b0;
      assign beat_context = issue_context;
      assign beat_addr = issue_addr;
      assign beat_kind = issue_kind;
      assign beat_low = issue_low;
      assign beat_high_row = issue_high;
    end
  endgenerate

  // beat control by stage
  reg [LAST_STAGE:1] valid_reg;
  reg [CONTROL_BITS-1:0] control_reg[1:LAST_STAGE];
  integer stage;

  always @(posedge clk) begin
    if (!rst_n || clear) valid_reg <= {LAST_STAGE{1'b0}};
    else valid_reg <= {valid_reg[LAST_STAGE-1:1], beat_valid};
  end

  always @(posedge clk) begin
    control_reg[1] <= {beat_high, beat_context, beat_addr, beat_kind};
    for (stage = 2; stage <= LAST_STAGE; stage = stage + 1)
    control_reg[stage] <= control_reg[stage-1];
  end

  // fields of each stage's control word
  wire [LAST_STAGE:1] high_at;
  wire [CONTEXT_BITS-1:0] context_at[1:LAST_STAGE];
  wire [ADDR_BITS-1:0] addr_at[1:LAST_STAGE];
  wire [KIND_BITS-1:0] kind_at[1:LAST_STAGE];

  genvar field_stage;
  generate
    for (field_stage = 1; field_stage <= LAST_STAGE; field_stage = field_stage + 1) begin : g_fields
      assign {high_at[field_stage], context_at[field_stage], addr_at[field_stage], kind_at[field_stage]} =
          control_reg[field_stage];
    end
  endgenerate

  // input beat
  reg [BEAT_BITS-1:0] low_reg;
  reg [BEAT_BITS-1:0] high_reg;

  always @(posedge clk) begin
    low_reg  <= beat_low;
    high_reg <= beat_high_row;
  end

  // the words made by the lanes; a serial engine writes a word with its high
  // column, joined to the low column made a cycle before
  wire [BUFFERS*BEAT_BITS-1:0] made_beat;
  wire [BUFFERS*PAIR_BITS-1:0] made;

  generate
    if (SERIAL) begin : g_serial_words
      reg [BUFFERS*BEAT_BITS-1:0] made_low_reg;
      genvar item;

      always @(posedge clk) made_low_reg <= made_beat;

      for (item = 0; item < BUFFERS; item = item + 1) begin : g_item
        assign made[item*PAIR_BITS+:PAIR_BITS] = {
          made_beat[item*BEAT_BITS+:BEAT_BITS], made_low_reg[item*BEAT_BITS+:BEAT_BITS]
        };
      end
    end else begin : g_pair_words
      assign made = made_beat;
    end
  endgenerate

  // line buffers: high2, low1, high1, even, odd. Each is read two stages
  // before its row is used and written in the stage that makes the row, so a
  // level needs three words a pass to see its own writes through the ram.
  wire [BUFFERS*PAIR_BITS-1:0] above;

  genvar buffer;
  generate
    for (buffer = 0; buffer < BUFFERS; buffer = buffer + 1) begin : g_buffer
      localparam READ_STAGE = 4 * buffer + 1;
      localparam USE_STAGE = READ_STAGE + 2;
      localparam WRITE_KIND = (buffer < 2) ? KIND_WRITE_LOW : (buffer < 4) ? KIND_WRITE_PAIR : KIND_WRITE_ODD;

      wire [PAIR_BITS-1:0] write_data = made[buffer*PAIR_BITS+:PAIR_BITS];
      wire [KIND_BITS-1:0] use_kind = kind_at[USE_STAGE];
      wire write = valid_reg[USE_STAGE] && use_kind[WRITE_KIND];
      wire write_word = write && (!SERIAL || high_at[USE_STAGE]);
      wire [CONTEXTS*PAIR_BITS-1:0] read_data;

      genvar slot;
      for (slot = 0; slot < CONTEXTS; slot = slot + 1) begin : g_context
        localparam DEPTH = MAX_COLUMNS >> (FIRST_LEVEL + slot);
        localparam DEPTH_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;
        wire [ADDR_BITS-1:0] read_addr = addr_at[READ_STAGE];
        wire [ADDR_BITS-1:0] write_addr = addr_at[USE_STAGE];
        wire unused_addr = &{1'b0, read_addr, write_addr};

        icu_ram_1r1w #(
            .DEPTH(DEPTH),
            .WIDTH(PAIR_BITS)
        ) u_ram (
            .clk  (clk),
            .re   (valid_reg[READ_STAGE] && context_at[READ_STAGE] == slot),
            .raddr(read_addr[DEPTH_BITS-1:0]),
            .rdata(read_data[slot*PAIR_BITS+:PAIR_BITS]),
            .we   (write_word && context_at[USE_STAGE] == slot),
            .waddr(write_addr[DEPTH_BITS-1:0]),
            .wdata(write_data)
        );
      end

      wire [CONTEXT_BITS-1:0] read_context = context_at[READ_STAGE+1];
      wire [PAIR_BITS-1:0] ram_row = read_data[read_context*PAIR_BITS+:PAIR_BITS];
      reg [PAIR_BITS-1:0] above_reg;

      if (BYPASS) begin : g_bypass
        // a row written in the cycle of its read or the cycle after is taken
        // from the write instead, because the ram read cannot have seen it
        reg last_write_reg;
        reg [CONTEXT_BITS+ADDR_BITS-1:0] last_place_reg;
        reg [PAIR_BITS-1:0] last_data_reg;
        wire [CONTEXT_BITS+ADDR_BITS-1:0] place = {read_context, addr_at[READ_STAGE+1]};
        wire [CONTEXT_BITS+ADDR_BITS-1:0] write_place = {context_at[USE_STAGE], addr_at[USE_STAGE]};

        always @(posedge clk) begin
          if (!rst_n || clear) last_write_reg <= 1'b0;
          else last_write_reg <= write_word;
        end

        always @(posedge clk) begin
          last_place_reg <= write_place;
          last_data_reg  <= write_data;
        end

        always @(posedge clk) begin
          if (write_word && write_place == place) above_reg <= write_data;
          else if (last_write_reg && last_place_reg == place) above_reg <= last_data_reg;
          else above_reg <= ram_row;
        end
      end else begin : g_direct
        always @(posedge clk) above_reg <= ram_row;
      end

      assign above[buffer*PAIR_BITS+:PAIR_BITS] = above_reg;
    end
  endgenerate

  // the column of each beat in a word read from a line buffer
  function [BEAT_BITS-1:0] column_of;
    input [PAIR_BITS-1:0] pair;
    input high;
    begin
      column_of = high ? pair[PAIR_BITS-1-:BEAT_BITS] : pair[BEAT_BITS-1:0];
    end
  endfunction

  wire [BEAT_BITS-1:0] high2_above_beat = column_of(above[0*PAIR_BITS+:PAIR_BITS], high_at[3]);
  wire [BEAT_BITS-1:0] low1_above_beat = column_of(above[1*PAIR_BITS+:PAIR_BITS], high_at[7]);
  wire [BEAT_BITS-1:0] high1_above_beat = column_of(above[2*PAIR_BITS+:PAIR_BITS], high_at[11]);
  wire [BEAT_BITS-1:0] even_above_beat = column_of(above[3*PAIR_BITS+:PAIR_BITS], high_at[15]);

  // one lane per column, or one serial lane
  wire [KIND_BITS-1:0] kind_3 = kind_at[3];
  wire [KIND_BITS-1:0] kind_7 = kind_at[7];
  wire [KIND_BITS-1:0] kind_11 = kind_at[11];
  wire [KIND_BITS-1:0] kind_15 = kind_at[15];
  genvar column;
  generate
    for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
      icu_inv_lane #(
          .NODE_BITS(N),
          .COLUMN   (column),
          .SERIAL   (SERIAL)
      ) u_lane (
          .clk           (clk),
          .mode53        (mode53),
          .high_column_1 (high_at[1]),
          .high_column_3 (high_at[3]),
          .low_1         (low_reg[column*N+:N]),
          .high_1        (high_reg[column*N+:N]),
          .only_low_3    (kind_3[KIND_ONLY_LOW]),
          .edge_7        (kind_7[KIND_EDGE]),
          .first_even_11 (kind_11[KIND_FIRST_EVEN]),
          .final_15      (kind_15[KIND_FINAL]),
          .high2_above_3 (high2_above_beat[column*N+:N]),
          .low1_above_7  (low1_above_beat[column*N+:N]),
          .high1_above_11(high1_above_beat[column*N+:N]),
          .even_above_15 (even_above_beat[column*N+:N]),
          .high2_3       (made_beat[0*BEAT_BITS+column*N+:N]),
          .low1_7        (made_beat[1*BEAT_BITS+column*N+:N]),
          .high1_11      (made_beat[2*BEAT_BITS+column*N+:N]),
          .even_15       (made_beat[3*BEAT_BITS+column*N+:N]),
          .odd_19        (made_beat[4*BEAT_BITS+column*N+:N])
      );
    end
  endgenerate

  // emitted row: the even row above in an even pass, the odd row in an odd pass
  wire [PAIR_BITS-1:0] even_above_19;

  icu_dwt_delay #(
      .WIDTH(PAIR_BITS),
      .DEPTH(4)
  ) u_even_above (
      .clk     (clk),
      .advance (1'b1),
      .in_data (above[3*PAIR_BITS+:PAIR_BITS]),
      .out_data(even_above_19)
  );

  reg out_valid_reg;
  reg [CONTEXT_BITS-1:0] out_context_reg;
  reg out_first_reg;
  reg out_last_reg;
  reg [PAIR_BITS-1:0] out_data_reg;
  wire [KIND_BITS-1:0] last_kind = kind_at[LAST_STAGE];

  always @(posedge clk) begin
    if (!rst_n || clear) out_valid_reg <= 1'b0;
    else
      out_valid_reg <= valid_reg[LAST_STAGE] && !high_at[LAST_STAGE] &&
          (last_kind[KIND_EMIT_EVEN] || last_kind[KIND_EMIT_ODD]);
  end

  always @(posedge clk) begin
    out_context_reg <= context_at[LAST_STAGE];
    out_first_reg <= last_kind[KIND_FIRST_WORD];
    out_last_reg <= last_kind[KIND_LAST_WORD];
    out_data_reg <= last_kind[KIND_EMIT_ODD] ? above[4*PAIR_BITS+:PAIR_BITS] : even_above_19;
  end

  assign out_valid = out_valid_reg;
  assign out_context = out_context_reg;
  assign out_first = out_first_reg;
  assign out_last = out_last_reg;
  assign out_data = out_data_reg;

endmodule
