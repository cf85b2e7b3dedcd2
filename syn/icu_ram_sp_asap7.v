module icu_ram_sp #(
    parameter DEPTH = 1024,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  // one-port fakeram macros of the asap7 platform
  localparam MACRO_COUNT = 15;

  function integer macro_depth;
    input integer index;
    begin
      case (index)
        0, 1, 2, 3, 10, 11: macro_depth = 64;
        4: macro_depth = 128;
        5, 6, 7, 12, 13: macro_depth = 256;
        8: macro_depth = 2048;
        9: macro_depth = 32;
        default: macro_depth = 512;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer index;
    begin
      case (index)
        0: macro_width = 21;
        1: macro_width = 25;
        2: macro_width = 28;
        3, 7: macro_width = 256;
        4, 12: macro_width = 64;
        5: macro_width = 32;
        6: macro_width = 34;
        8: macro_width = 39;
        9: macro_width = 46;
        10: macro_width = 20;
        11: macro_width = 22;
        13: macro_width = 128;
        default: macro_width = 8;
      endcase
    end
  endfunction

  // area of each macro in 0.001 um2, from its liberty file
  function integer macro_area;
    input integer index;
    begin
      case (index)
        0: macro_area = 56435;
        1: macro_area = 67185;
        2: macro_area = 75247;
        3: macro_area = 1517411;
        4, 5: macro_area = 343985;
        6: macro_area = 365484;
        7: macro_area = 2751883;
        8: macro_area = 3353857;
        9: macro_area = 61810;
        10: macro_area = 53748;
        11: macro_area = 59122;
        12: macro_area = 687971;
        13: macro_area = 1375941;
        default: macro_area = 171993;
      endcase
    end
  endfunction

  function integer tile_count;
    input integer index;
    begin
      tile_count = ((DEPTH + macro_depth(index) - 1) / macro_depth(index)) *
          ((WIDTH + macro_width(index) - 1) / macro_width(index));
    end
  endfunction

  // every tile also pays for its placement halo and read mux, counted as a
  // fixed 150 um2, so that a wide or deep array does not end up as many tiny macros
  localparam TILE_OVERHEAD = 150000;

  // smallest total macro area
  function integer best_macro;
    input integer unused;
    integer index;
    integer best_cost;
    begin
      best_macro = 0;
      best_cost  = tile_count(0) * (macro_area(0) + TILE_OVERHEAD);
      for (index = 1; index < MACRO_COUNT; index = index + 1) begin
        if (tile_count(index) * (macro_area(index) + TILE_OVERHEAD) < best_cost) begin
          best_macro = index;
          best_cost  = tile_count(index) * (macro_area(index) + TILE_OVERHEAD);
        end
      end
    end
  endfunction

  localparam ADDR_BITS = $clog2(DEPTH);
  localparam MACRO = best_macro(0);
  localparam MACRO_DEPTH = macro_depth(MACRO);
  localparam MACRO_WIDTH = macro_width(MACRO);
  localparam MACRO_ADDR_BITS = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_BITS = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam PAD_ADDR_BITS = MACRO_ADDR_BITS + ROW_BITS + 1;
  localparam PAD_WIDTH = COLUMNS * MACRO_WIDTH;

  // the extra top address bit keeps the zero pad at least one bit wide and is never read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAD_ADDR_BITS-1:0] addr_pad;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MACRO_ADDR_BITS-1:0] macro_addr;
  wire [ROW_BITS-1:0] row;
  wire [PAD_WIDTH-1:0] wdata_pad;
  wire [ROWS*PAD_WIDTH-1:0] tile_rdata_all;

  assign addr_pad = {{(PAD_ADDR_BITS - ADDR_BITS) {1'b0}}, addr};
  assign macro_addr = addr_pad[MACRO_ADDR_BITS-1:0];
  assign row = addr_pad[MACRO_ADDR_BITS+:ROW_BITS];

  generate
    if (PAD_WIDTH > WIDTH) begin : g_pad
      assign wdata_pad = {{(PAD_WIDTH - WIDTH) {1'b0}}, wdata};
    end else begin : g_no_pad
      assign wdata_pad = wdata;
    end
  endgenerate

  // tiles
  genvar row_index;
  genvar column_index;
  generate
    for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
      wire row_enable;

      assign row_enable = en && (row == row_index);

      for (
          column_index = 0; column_index < COLUMNS; column_index = column_index + 1
      ) begin : g_column
        wire [MACRO_WIDTH-1:0] tile_wdata;
        wire [MACRO_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_pad[column_index*MACRO_WIDTH+:MACRO_WIDTH];
        assign tile_rdata_all[row_index*PAD_WIDTH+column_index*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        if (MACRO == 0) begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (MACRO == 1) begin : g_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (MACRO == 2) begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (MACRO == 3) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (MACRO == 4) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (MACRO == 5) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (MACRO == 6) begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (MACRO == 7) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (MACRO == 8) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (MACRO == 9) begin : g_32x46
          fakeram_32x46 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (MACRO == 10) begin : g_64x20
          fakeram_64x20 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (MACRO == 11) begin : g_64x22
          fakeram_64x22 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (MACRO == 12) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (MACRO == 13) begin : g_256x128
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else begin : g_512x8
          fakeram_512x8 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end
      end
    end
  endgenerate

  // row select for read data
  generate
    if (ROWS > 1) begin : g_row_select
      reg [ROW_BITS-1:0] read_row_reg;

      always @(posedge clk) begin
        if (en && !we) read_row_reg <= row;
      end

      assign rdata = tile_rdata_all[read_row_reg*PAD_WIDTH+:WIDTH];
    end else begin : g_single_row
      assign rdata = tile_rdata_all[WIDTH-1:0];
    end
  endgenerate

endmodule
