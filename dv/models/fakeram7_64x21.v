// ASAP7 fakeram7_64x21 simulation model
module fakeram7_64x21 (
    input  wire        clk,
    output reg  [20:0] rd_out,
    input  wire        we_in,
    input  wire        ce_in,
    input  wire [ 5:0] addr_in,
    input  wire [20:0] wd_in
);

  reg [20:0] mem[0:63];

  // Read returns the old word on a write cycle, and holds while disabled
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end
  end

endmodule
