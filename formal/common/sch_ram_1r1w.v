// RAM wrapper model for proofs

// Only the low KEEP bits of each word are stored and the other bits read as
// zero. This keeps the state small while the command flags still pass
// through the RAM, as they do in the design.
module sch_ram_1r1w #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH),
    parameter integer KEEP   = 16
) (
    input  wire              clk,
    input  wire              ren,
    input  wire [ADDR_W-1:0] raddr,
    output reg  [ WIDTH-1:0] rdata,
    input  wire              wen,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [ WIDTH-1:0] wdata
);

  localparam integer KEPT = (KEEP < WIDTH) ? KEEP : WIDTH;

  reg [KEPT-1:0] words[0:DEPTH-1];

  always @(posedge clk) begin
    if (wen) begin
      words[waddr] <= wdata[KEPT-1:0];
    end
    if (ren) begin
      rdata <= {{(WIDTH - KEPT) {1'b0}}, words[raddr]};
    end
  end

endmodule
