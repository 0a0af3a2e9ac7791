// Reset synchronizer
module sch_rst_sync #(
    parameter integer STAGES = 2
) (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out
);

  reg [STAGES-1:0] sync;

  // Assert at once, release after STAGES clock edges
  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync <= {STAGES{1'b0}};
    end else begin
      sync <= {sync[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_out = sync[STAGES-1];

endmodule
