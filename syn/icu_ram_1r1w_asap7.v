module icu_ram_1r1w #(
    parameter DEPTH = 1024,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     re,
    input  wire [$clog2(DEPTH)-1:0] raddr,
    output wire [        WIDTH-1:0] rdata,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [        WIDTH-1:0] wdata
);

  // 1R1W fakeregfile macros of the asap7 platform
  localparam MACRO_COUNT = 3;

  function integer macro_depth;
    input integer index;
    begin
      case (index)
        0: macro_depth = 32;
        1: macro_depth = 64;
        default: macro_depth = 128;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer index;
    begin
      case (index)
        0: macro_width = 46;
        default: macro_width = 64;
      endcase
    end
  endfunction

  // area of each macro in 0.001 um2, from its liberty file
  function integer macro_area;
    input integer index;
    begin
      case (index)
        0: macro_area = 82413;
        1: macro_area = 229324;
        default: macro_area = 275188;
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
  wire [PAD_ADDR_BITS-1:0] raddr_pad;
  wire [PAD_ADDR_BITS-1:0] waddr_pad;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MACRO_ADDR_BITS-1:0] macro_raddr;
  wire [MACRO_ADDR_BITS-1:0] macro_waddr;
  wire [ROW_BITS-1:0] read_row;
  wire [ROW_BITS-1:0] write_row;
  wire [PAD_WIDTH-1:0] wdata_pad;
  wire [ROWS*PAD_WIDTH-1:0] tile_rdata_all;

  assign raddr_pad = {{(PAD_ADDR_BITS - ADDR_BITS) {1'b0}}, raddr};
  assign waddr_pad = {{(PAD_ADDR_BITS - ADDR_BITS) {1'b0}}, waddr};
  assign macro_raddr = raddr_pad[MACRO_ADDR_BITS-1:0];
  assign macro_waddr = waddr_pad[MACRO_ADDR_BITS-1:0];
  assign read_row = raddr_pad[MACRO_ADDR_BITS+:ROW_BITS];
  assign write_row = waddr_pad[MACRO_ADDR_BITS+:ROW_BITS];

  generate
    if (PAD_WIDTH > WIDTH) begin : g_pad
      assign wdata_pad = {{(PAD_WIDTH - WIDTH) {1'b0}}, wdata};
    end else begin : g_no_pad
      assign wdata_pad = wdata;
    end
  endgenerate

  // tiles, whole words only
  genvar row_index;
  genvar column_index;
  generate
    for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin : g_row
      wire row_read;
      wire row_write;

      assign row_read  = re && (read_row == row_index);
      assign row_write = we && (write_row == row_index);

      for (
          column_index = 0; column_index < COLUMNS; column_index = column_index + 1
      ) begin : g_column
        wire [MACRO_WIDTH-1:0] tile_wdata;
        wire [MACRO_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_pad[column_index*MACRO_WIDTH+:MACRO_WIDTH];
        assign tile_rdata_all[row_index*PAD_WIDTH+column_index*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        if (MACRO == 0) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_read),
              .raddr_in (macro_raddr),
              .rdata_out(tile_rdata),
              .wen_in   (row_write),
              .waddr_in (macro_waddr),
              .wdata_in (tile_wdata),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else if (MACRO == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_read),
              .raddr_in (macro_raddr),
              .rdata_out(tile_rdata),
              .wen_in   (row_write),
              .waddr_in (macro_waddr),
              .wdata_in (tile_wdata),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_read),
              .raddr_in (macro_raddr),
              .rdata_out(tile_rdata),
              .wen_in   (row_write),
              .waddr_in (macro_waddr),
              .wdata_in (tile_wdata),
              .wmask_in ({MACRO_WIDTH{1'b1}})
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
        if (re) read_row_reg <= read_row;
      end

      assign rdata = tile_rdata_all[read_row_reg*PAD_WIDTH+:WIDTH];
    end else begin : g_single_row
      assign rdata = tile_rdata_all[WIDTH-1:0];
    end
  endgenerate

endmodule
