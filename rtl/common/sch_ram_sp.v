// One-port RAM wrapper
module sch_ram_sp #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output reg  [ WIDTH-1:0] rdata
);

`ifdef SCH_ASAP7_MACROS
  // Arrays of up to 4,096 bits stay flops
  localparam integer FLOP_BITS = 4096;
  localparam integer USE_MACROS = (DEPTH * WIDTH > FLOP_BITS) ? 1 : 0;

  // ASAP7 one-port macros: fakeram7_<depth>x<width>
  localparam integer MACRO_KINDS = 9;

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        0, 1, 2, 3: macro_depth = 64;
        4: macro_depth = 128;
        5, 6, 7: macro_depth = 256;
        default: macro_depth = 2048;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        0: macro_width = 21;
        1: macro_width = 25;
        2: macro_width = 28;
        3: macro_width = 256;
        4: macro_width = 64;
        5: macro_width = 32;
        6: macro_width = 34;
        7: macro_width = 256;
        default: macro_width = 39;
      endcase
    end
  endfunction

  // Pick the tiling with the fewest macro bits, then the fewest macros
  function integer best_macro;
    input integer depth;
    input integer width;
    integer kind;
    integer tiles;
    integer cost;
    integer best_cost;
    integer best_tiles;
    begin
      best_macro = 0;
      best_cost  = 0;
      best_tiles = 0;
      for (kind = 0; kind < MACRO_KINDS; kind = kind + 1) begin
        tiles = ((depth + macro_depth(kind) - 1) / macro_depth(kind)) *
            ((width + macro_width(kind) - 1) / macro_width(kind));
        cost = tiles * macro_depth(kind) * macro_width(kind);
        if ((kind == 0) || (cost < best_cost) || ((cost == best_cost) && (tiles < best_tiles))) begin
          best_macro = kind;
          best_cost  = cost;
          best_tiles = tiles;
        end
      end
    end
  endfunction

  localparam integer KIND = best_macro(DEPTH, WIDTH);
  localparam integer MACRO_DEPTH = macro_depth(KIND);
  localparam integer MACRO_WIDTH = macro_width(KIND);
  localparam integer MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam integer ROW_W = (ROWS <= 2) ? 1 : $clog2(ROWS);
  localparam integer TILE_W = COLS * MACRO_WIDTH;

  genvar row;
  genvar col;
`else
  localparam integer USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS != 0) begin : g_macro
`ifdef SCH_ASAP7_MACROS
      // The padding above the array's own bits is left unused
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ADDR_W+MACRO_ADDR_W-1:0] addr_wide;
      wire [       MACRO_ADDR_W-1:0] tile_addr;
      wire [              ROW_W-1:0] row_sel;
      wire [       TILE_W+WIDTH-1:0] wdata_wide;
      wire [        ROWS*TILE_W-1:0] tile_rdata;
      wire [             TILE_W-1:0] row_rdata;
      /* verilator lint_on UNUSEDSIGNAL */

      // Split the address into tile row and macro word
      assign addr_wide  = {{MACRO_ADDR_W{1'b0}}, addr};
      assign tile_addr  = addr_wide[MACRO_ADDR_W-1:0];
      assign row_sel    = addr_wide[MACRO_ADDR_W+:ROW_W];
      assign wdata_wide = {{TILE_W{1'b0}}, wdata};

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_en = en && (row_sel == row);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] tile_wdata = wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] tile_rd;

          assign tile_rdata[row*TILE_W+col*MACRO_WIDTH+:MACRO_WIDTH] = tile_rd;

          if (KIND == 0) begin : g_64x21
            fakeram7_64x21 u_ram (
                .clk    (clk),
                .rd_out (tile_rd),
                .we_in  (we),
                .ce_in  (row_en),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata)
            );
          end else if (KIND == 1) begin : g_64x25
            fakeram7_64x25 u_ram (
                .clk    (clk),
                .rd_out (tile_rd),
                .we_in  (we),
                .ce_in  (row_en),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata)
            );
          end else if (KIND == 2) begin : g_64x28
            fakeram7_64x28 u_ram (
                .clk    (clk),
                .rd_out (tile_rd),
                .we_in  (we),
                .ce_in  (row_en),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata)
            );
          end else if (KIND == 3) begin : g_64x256
            fakeram7_64x256 u_ram (
                .clk    (clk),
                .rd_out (tile_rd),
                .we_in  (we),
                .ce_in  (row_en),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata)
            );
          end else if (KIND == 4) begin : g_128x64
            fakeram7_128x64 u_ram (
                .clk    (clk),
                .rd_out (tile_rd),
                .we_in  (we),
                .ce_in  (row_en),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata)
            );
          end else if (KIND == 5) begin : g_256x32
            fakeram7_256x32 u_ram (
                .clk    (clk),
                .rd_out (tile_rd),
                .we_in  (we),
                .ce_in  (row_en),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata)
            );
          end else if (KIND == 6) begin : g_256x34
            fakeram7_256x34 u_ram (
                .clk    (clk),
                .rd_out (tile_rd),
                .we_in  (we),
                .ce_in  (row_en),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata)
            );
          end else if (KIND == 7) begin : g_256x256
            fakeram7_256x256 u_ram (
                .clk    (clk),
                .rd_out (tile_rd),
                .we_in  (we),
                .ce_in  (row_en),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata)
            );
          end else begin : g_2048x39
            fakeram7_2048x39 u_ram (
                .clk    (clk),
                .rd_out (tile_rd),
                .we_in  (we),
                .ce_in  (row_en),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata)
            );
          end
        end
      end

      // Select the tile row that was read
      // A single row is passed straight through. Several rows are padded to a
      // power of two so that the row register cannot index past them.
      if (ROWS == 1) begin : g_one_row
        assign row_rdata = tile_rdata;
      end else begin : g_rows
        /* verilator lint_off UNUSEDSIGNAL */
        wire [((1<<ROW_W)+1)*TILE_W-1:0] rows_padded;
        /* verilator lint_on UNUSEDSIGNAL */
        reg  [                ROW_W-1:0] row_q;

        assign rows_padded = {{(((1 << ROW_W) - ROWS + 1) * TILE_W) {1'b0}}, tile_rdata};

        always @(posedge clk) begin
          if (en) begin
            row_q <= row_sel;
          end
        end

        assign row_rdata = rows_padded[row_q*TILE_W+:TILE_W];
      end

      always @(*) begin
        rdata = row_rdata[WIDTH-1:0];
      end
`endif
    end else begin : g_flop
      reg [WIDTH-1:0] mem[0:DEPTH-1];

      // Read returns the old contents on a write cycle, as the macros do
      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end
          rdata <= mem[addr];
        end
      end
    end
  endgenerate

endmodule
