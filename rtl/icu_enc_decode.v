`include "icu_defs.vh"

module icu_enc_decode #(
    parameter ENTRY_BITS = 12,
    parameter POSITION_BITS = ENTRY_BITS - 2,
    parameter GROUP_WORD_BITS = 52,
    parameter STATE_WORD_BITS = 24
) (
    input  wire [`ICU_PLANE_BITS-1:0] plane,
    input  wire [                2:0] levels,
    input  wire [       ENTRY_BITS:0] blocks,
    input  wire                       sort,
    input  wire [                2:0] phase,
    input  wire [  POSITION_BITS-1:0] position,
    input  wire                       word_valid,
    input  wire [GROUP_WORD_BITS-1:0] group_read_word,
    input  wire [STATE_WORD_BITS-1:0] state_read_word,
    output reg  [                3:0] exists,
    output reg  [                3:0] elements,
    output reg  [GROUP_WORD_BITS-1:0] data,
    output reg  [               11:0] bands
);

  localparam ENTRY_COUNT_BITS = ENTRY_BITS + 1;
  localparam [2:0] PH_ROOT = 3'd0;
  localparam [2:0] PH_GROUP = 3'd1;
  localparam [2:0] PH_LEVEL1 = 3'd2;
  localparam [1:0] SET_IDLE = `ICU_SET_IDLE;
  localparam [1:0] SET_TYPE_A = `ICU_SET_TYPE_A;
  localparam [1:0] SET_TYPE_B = `ICU_SET_TYPE_B;
  localparam [1:0] SET_DONE = `ICU_SET_DONE;

  // group word fields
  localparam GW_STATE = 16;
  localparam GW_GD = 22;
  localparam GW_GG = 37;

  wire [ENTRY_BITS-1:0] first_block = {position, 2'b00};
  reg [3:0] root_reached;
  reg [1:0] band_state;
  reg band_a_valid;
  reg band_a_test;
  reg [1:0] band_after_a;
  reg band_b_valid;
  reg band_b_test;
  reg [1:0] entry_state;
  reg [3:0] entry_sig;
  reg [3:0] entry_reached;
  reg [2:0] band_done;
  reg any_group_read;
  integer b;
  integer j;
  always @(*) begin
    data = group_read_word;
    bands = 12'd0;
    elements = 4'd0;
    any_group_read = 1'b0;
    band_state = SET_IDLE;
    band_a_valid = 1'b0;
    band_a_test = 1'b0;
    band_after_a = SET_IDLE;
    band_b_valid = 1'b0;
    band_b_test = 1'b0;
    entry_state = SET_IDLE;
    entry_sig = 4'd0;
    entry_reached = 4'd0;
    for (b = 0; b < 4; b = b + 1) begin
      exists[b] = ({1'b0, first_block} + b[ENTRY_COUNT_BITS-1:0] < blocks);
    end
    for (b = 1; b < 4; b = b + 1) begin
      root_reached[b] = (group_read_word[GW_STATE+2*(b-1)+:2] != SET_TYPE_A);
      band_done[b-1]  = (group_read_word[GW_STATE+2*(b-1)+:2] == SET_DONE);
    end
    root_reached[0] = 1'b1;

    if (phase == PH_ROOT) begin
      for (b = 0; b < 4; b = b + 1) begin
        if (sort) elements[b] = exists[b] && ((root_reached & ~group_read_word[4*b+:4]) != 4'd0);
        else elements[b] = exists[b] && (group_read_word[4*b+:4] != 4'd0);
      end
    end else if (phase == PH_GROUP) begin
      // band moves are known from gd and gg alone, before any coefficient arrives
      for (b = 1; b < 4; b = b + 1) begin
        band_state = group_read_word[GW_STATE+2*(b-1)+:2];
        band_a_valid = (band_state == SET_TYPE_A);
        band_a_test = (group_read_word[GW_GD+5*(b-1)+:5] > plane);
        band_after_a = !band_a_valid ? band_state : (!band_a_test ? SET_TYPE_A :
            ((levels >= 3'd2) ? SET_TYPE_B : SET_DONE));
        band_b_valid = (band_after_a == SET_TYPE_B);
        band_b_test = (group_read_word[GW_GG+5*(b-1)+:5] > plane);
        data[GW_STATE+2*(b-1)+:2] = (band_b_valid && band_b_test) ? SET_DONE : band_after_a;
        bands[4*(b-1)+:4] = {band_b_test, band_b_valid, band_a_test, band_a_valid};
        if (band_a_valid && band_a_test) any_group_read = 1'b1;
      end
      elements = any_group_read ? exists : 4'd0;
    end else begin
      data = {GROUP_WORD_BITS{1'b0}};
      for (j = 0; j < 4; j = j + 1) begin
        if (word_valid) begin
          entry_state = state_read_word[6*j+4+:2];
          entry_sig   = state_read_word[6*j+:4];
        end else begin
          entry_state = (phase == PH_LEVEL1) ? SET_IDLE : SET_TYPE_A;
          entry_sig   = 4'd0;
        end
        // A band split writes no state word, so entries 1 to 3 of word 0 stored IDLE read as TYPE_A once
        // their band is done.
        if (phase == PH_LEVEL1) begin
          if (j == 0) begin
            entry_state = SET_IDLE;
            entry_sig   = 4'd0;
          end else if (entry_state == SET_IDLE && band_done[j-1]) begin
            entry_state = SET_TYPE_A;
          end
        end
        entry_reached = {4{(entry_state == SET_TYPE_B) || (entry_state == SET_DONE)}};
        data[6*j+:6] = {entry_state, entry_sig};
        if (sort)
          elements[j] = (entry_state == SET_TYPE_A) || (entry_state == SET_TYPE_B) ||
              ((entry_reached & ~entry_sig) != 4'd0);
        else elements[j] = (entry_sig != 4'd0);
      end
    end
  end


endmodule
