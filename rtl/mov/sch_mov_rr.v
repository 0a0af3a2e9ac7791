// Mover round-robin picker
module sch_mov_rr (
    input  wire       clk,
    input  wire       rst_n,
    input  wire [7:0] want,
    input  wire       advance,
    output reg  [2:0] pick,
    output wire       any
);

  reg [2:0] last;
  reg found;
  integer offset;
  reg [2:0] candidate;

  assign any = (want != 8'd0);

  // Search from the slot after the last grant
  always @* begin
    pick = 3'd0;
    found = 1'b0;
    candidate = 3'd0;
    for (offset = 1; offset <= 8; offset = offset + 1) begin
      candidate = last + offset[2:0];
      if (!found && want[candidate]) begin
        pick  = candidate;
        found = 1'b1;
      end
    end
  end

  // Remember the grant
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last <= 3'd7;
    end else if (advance && any) begin
      last <= pick;
    end
  end

endmodule
