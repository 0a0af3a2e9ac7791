// RAM wrappers as black boxes for equivalence proofs

// Every instance shares one black box, whose ports are wider than any
// instance's, so no address or data bit is cut off on either side.

module sch_ram_1r1w #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = 6
) (
    input  wire          clk,
    input  wire          ren,
    input  wire [  31:0] raddr,
    output wire [1023:0] rdata,
    input  wire          wen,
    input  wire [  31:0] waddr,
    input  wire [1023:0] wdata
);
endmodule

module sch_ram_sp #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = 6
) (
    input  wire          clk,
    input  wire          en,
    input  wire          we,
    input  wire [  31:0] addr,
    input  wire [1023:0] wdata,
    output wire [1023:0] rdata
);
endmodule
