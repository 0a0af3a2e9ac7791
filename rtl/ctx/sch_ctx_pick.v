// Lowest set bit of a wide vector
module sch_ctx_pick #(
    parameter integer WIDTH   = 128,
    parameter integer INDEX_W = 7
) (
    input  wire [  WIDTH-1:0] bits,
    output reg                any,
    output reg  [INDEX_W-1:0] index
);
  localparam integer GROUP = 8;
  localparam integer GROUPS = WIDTH / GROUP;

  reg [GROUPS-1:0] group_any;
  reg [2:0] group_low[0:GROUPS-1];
  integer g;
  integer b;

  // Find the lowest bit of every group of eight, then the lowest group
  always @* begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_any[g] = |bits[GROUP*g+:GROUP];
      group_low[g] = 3'd0;
      for (b = GROUP - 1; b >= 0; b = b - 1) begin
        if (bits[GROUP*g+b]) begin
          group_low[g] = b[2:0];
        end
      end
    end
    any   = |group_any;
    index = {INDEX_W{1'b0}};
    for (g = GROUPS - 1; g >= 0; g = g - 1) begin
      if (group_any[g]) begin
        index = {g[INDEX_W-4:0], group_low[g]};
      end
    end
  end

endmodule
