// ASAP7 fakeram7_2048x39 simulation model
module fakeram7_2048x39 (
    input  wire        clk,
    output reg  [38:0] rd_out,
    input  wire        we_in,
    input  wire        ce_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in
);

  reg [38:0] mem[0:2047];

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
