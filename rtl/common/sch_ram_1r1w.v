// One-read one-write RAM wrapper
module sch_ram_1r1w #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 64,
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

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (wen) begin
      mem[waddr] <= wdata;
    end
  end

  // Read of the address written in the same cycle is undefined
  always @(posedge clk) begin
    if (ren) begin
      if (wen && (waddr == raddr)) begin
        rdata <= {WIDTH{1'bx}};
      end else begin
        rdata <= mem[raddr];
      end
    end
  end

endmodule
