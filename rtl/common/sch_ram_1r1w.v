// One-read one-write RAM wrapper
module sch_ram_1r1w #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              ren,
    input  wire [ADDR_W-1:0] raddr,
    output reg  [ WIDTH-1:0] rdata,
    input  wire              wen,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata
);

  // Arrays of up to 4,096 bits stay flops
  localparam integer FLOP_BITS = 4096;
  localparam integer LAYOUT_MACROS = (DEPTH * WIDTH > FLOP_BITS) ? 1 : 0;

`ifdef SCH_ASAP7_MACROS
  localparam integer USE_MACROS = LAYOUT_MACROS;

  // ASAP7 two-port macros: fakeregfile_<depth>x<width>
  // fakeregfile_128x64 is never picked, because the power straps of its
  // abstract block the router from its pins. Two fakeregfile_64x64 by depth
  // hold the same bits.
  localparam integer MACRO_KINDS = 2;

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        0: macro_depth = 32;
        default: macro_depth = 64;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        0: macro_width = 46;
        default: macro_width = 64;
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
      wire [ADDR_W+MACRO_ADDR_W-1:0] raddr_wide;
      wire [ADDR_W+MACRO_ADDR_W-1:0] waddr_wide;
      wire [       MACRO_ADDR_W-1:0] tile_raddr;
      wire [       MACRO_ADDR_W-1:0] tile_waddr;
      wire [              ROW_W-1:0] rrow_sel;
      wire [              ROW_W-1:0] wrow_sel;
      wire [       TILE_W+WIDTH-1:0] wdata_wide;
      wire [        ROWS*TILE_W-1:0] tile_rdata;
      wire [             TILE_W-1:0] row_rdata;
      /* verilator lint_on UNUSEDSIGNAL */

      // Split both addresses into tile row and macro word
      assign raddr_wide = {{MACRO_ADDR_W{1'b0}}, raddr};
      assign waddr_wide = {{MACRO_ADDR_W{1'b0}}, waddr};
      assign tile_raddr = raddr_wide[MACRO_ADDR_W-1:0];
      assign tile_waddr = waddr_wide[MACRO_ADDR_W-1:0];
      assign rrow_sel   = raddr_wide[MACRO_ADDR_W+:ROW_W];
      assign wrow_sel   = waddr_wide[MACRO_ADDR_W+:ROW_W];
      assign wdata_wide = {{TILE_W{1'b0}}, wdata};

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_ren = ren && (rrow_sel == row);
        wire row_wen = wen && (wrow_sel == row);

        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] tile_wdata = wdata_wide[col*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] tile_rd;

          assign tile_rdata[row*TILE_W+col*MACRO_WIDTH+:MACRO_WIDTH] = tile_rd;

          if (KIND == 0) begin : g_32x46
            fakeregfile_32x46 u_ram (
                .rclk     (clk),
                .wclk     (clk),
                .rdata_out(tile_rd),
                .wen_in   (row_wen),
                .ren_in   (row_ren),
                .raddr_in (tile_raddr),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end else begin : g_64x64
            fakeregfile_64x64 u_ram (
                .rclk     (clk),
                .wclk     (clk),
                .rdata_out(tile_rd),
                .wen_in   (row_wen),
                .ren_in   (row_ren),
                .raddr_in (tile_raddr),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ({MACRO_WIDTH{1'b1}})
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
        reg  [                ROW_W-1:0] rrow_q;

        assign rows_padded = {{(((1 << ROW_W) - ROWS + 1) * TILE_W) {1'b0}}, tile_rdata};

        always @(posedge clk) begin
          if (ren) begin
            rrow_q <= rrow_sel;
          end
        end

        assign row_rdata = rows_padded[rrow_q*TILE_W+:TILE_W];
      end

      always @(*) begin
        rdata = row_rdata[WIDTH-1:0];
      end
`endif
    end else begin : g_flop
      reg [WIDTH-1:0] mem[0:DEPTH-1];

      always @(posedge clk) begin
        if (wen) begin
          mem[waddr] <= wdata;
        end
      end

      // A read of the word written on the same edge returns the old word
      // where the array stays flops in the layout, as those flops do. Where the
      // layout maps the array to macros, whose read is then undefined, it
      // returns X.
      if (LAYOUT_MACROS == 0) begin : g_old_word
        always @(posedge clk) begin
          if (ren) begin
            rdata <= mem[raddr];
          end
        end
      end else begin : g_undefined
        always @(posedge clk) begin
          if (ren) begin
            if (wen && (waddr == raddr)) begin
              rdata <= {WIDTH{1'bx}};
            end else begin
              rdata <= mem[raddr];
            end
          end
        end
      end
    end
  endgenerate

endmodule
