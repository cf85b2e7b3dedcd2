module icu_enc_search_formal #(
    parameter SLOTS = 1,
    parameter SLOT_BITS = 1,
    parameter POSITION_BITS = 7,
    parameter MASKS = 2,
    parameter RAM_KINDS = 2,
    parameter LINES = 3,
    parameter PIN_WORDS = 2,
    parameter CHUNK = 64
) (
    input wire clk,

    // every input of the search is free
    input wire rst_n,
    input wire clear,
    input wire [MASKS*CHUNK-1:0] cfg_masks,
    input wire [1:0] find_kind,
    input wire [1:0] find_mask,
    input wire [SLOT_BITS-1:0] find_slot,
    input wire [POSITION_BITS:0] find_position,
    input wire find_enable,
    input wire find_sort,
    input wire reserve_valid,
    input wire [SLOT_BITS-1:0] reserve_slot,
    input wire [POSITION_BITS-1:0] reserve_position,
    input wire hint_valid,
    input wire [1:0] hint_kind,
    input wire [1:0] hint_mask,
    input wire [SLOT_BITS-1:0] hint_slot,
    input wire [PIN_WORDS-1:0] pin_valid,
    input wire [PIN_WORDS*SLOT_BITS-1:0] pin_slot,
    input wire [PIN_WORDS*POSITION_BITS-1:0] pin_position,
    input wire write_valid,
    input wire [SLOT_BITS-1:0] write_slot,
    input wire [POSITION_BITS-1:0] write_position,
    input wire [2:0] write_bits,
    input wire set_valid,
    input wire set_may,
    input wire [SLOT_BITS-1:0] set_slot,
    input wire [POSITION_BITS-1:0] set_position,
    input wire [3:0] set_mask,
    input wire [2:0] set_shift
);

  wire found;
  wire [POSITION_BITS-1:0] found_position;
  wire ready;
  wire reserve_ready;
  wire lookup_written;

  // the kinds a search uses, and a set only where the lane says one may come
  always @(*) begin
    if (set_valid) assume (set_may);
    assume (find_kind < RAM_KINDS);
    assume (find_mask < MASKS);
    assume (hint_kind < RAM_KINDS);
    assume (hint_mask < MASKS);
  end

  icu_enc_search #(
      .SLOTS(SLOTS),
      .SLOT_BITS(SLOT_BITS),
      .POSITION_BITS(POSITION_BITS),
      .MASKS(MASKS),
      .RAM_KINDS(RAM_KINDS),
      .FLAGS(0),
      .LINES(LINES),
      .PIN_WORDS(PIN_WORDS)
  ) u_search (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .cfg_masks(cfg_masks),
      .find_bits(cfg_masks[find_mask*CHUNK+:CHUNK]),
      .find_kind(find_kind),
      .find_mask(find_mask),
      .find_slot(find_slot),
      .find_position(find_position),
      .find_enable(find_enable),
      .find_sort(find_sort),
      .found(found),
      .found_position(found_position),
      .ready(ready),
      .reserve_valid(reserve_valid),
      .reserve_slot(reserve_slot),
      .reserve_position(reserve_position),
      .reserve_ready(reserve_ready),
      .hint_valid(hint_valid),
      .hint_kind(hint_kind),
      .hint_mask(hint_mask),
      .hint_slot(hint_slot),
      .pin_valid(pin_valid),
      .pin_slot(pin_slot),
      .pin_position(pin_position),
      .lookup_slot(write_slot),
      .lookup_position(write_position),
      .lookup_written(lookup_written),
      .write_valid(write_valid),
      .write_slot(write_slot),
      .write_position(write_position),
      .write_bits(write_bits),
      .set_valid(set_valid),
      .set_may(set_may),
      .set_slot(set_slot),
      .set_position(set_position),
      .set_mask(set_mask),
      .set_shift(set_shift)
  );

endmodule
