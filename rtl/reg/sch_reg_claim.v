// Region claim at the start of a time of use
module sch_reg_claim (
    clk,
    rst_n,
    sch_reg_claim_start,
    sch_reg_claim_two,
    sch_reg_claim_base0,
    sch_reg_claim_mask0,
    sch_reg_claim_base1,
    sch_reg_claim_mask1,
    sch_reg_claim_done,
    sch_reg_claim_lost,
    sch_reg_claim_valid,
    sch_reg_claim_base,
    sch_reg_claim_mask,
    sch_reg_claim_other_base,
    sch_reg_claim_other_mask,
    sch_reg_claim_taken,
    sch_reg_claim_drained,
    sch_reg_claim_drain_lost
);

  `include "sch_defs.vh"

  input wire clk;
  input wire rst_n;

  // Claim from the queue or table registers
  input wire sch_reg_claim_start;
  input wire sch_reg_claim_two;
  input wire [SCH_LINE_W-1:0] sch_reg_claim_base0;
  input wire [SCH_LINE_W-1:0] sch_reg_claim_mask0;
  input wire [SCH_LINE_W-1:0] sch_reg_claim_base1;
  input wire [SCH_LINE_W-1:0] sch_reg_claim_mask1;
  output reg sch_reg_claim_done;
  output reg sch_reg_claim_lost;

  // Drain request to the maintenance sequencer, one for both regions
  output reg sch_reg_claim_valid;
  output reg [SCH_LINE_W-1:0] sch_reg_claim_base;
  output reg [SCH_LINE_W-1:0] sch_reg_claim_mask;
  output reg [SCH_LINE_W-1:0] sch_reg_claim_other_base;
  output reg [SCH_LINE_W-1:0] sch_reg_claim_other_mask;
  input wire sch_reg_claim_taken;
  input wire sch_reg_claim_drained;
  input wire sch_reg_claim_drain_lost;

  reg draining;

  // Name the first region twice when there is no second
  always @(posedge clk) begin
    if (sch_reg_claim_start) begin
      sch_reg_claim_base <= sch_reg_claim_base0 & ~sch_reg_claim_mask0;
      sch_reg_claim_mask <= sch_reg_claim_mask0;
      sch_reg_claim_other_base <= sch_reg_claim_two ? sch_reg_claim_base1 & ~sch_reg_claim_mask1 :
          sch_reg_claim_base0 & ~sch_reg_claim_mask0;
      sch_reg_claim_other_mask <= sch_reg_claim_two ? sch_reg_claim_mask1 : sch_reg_claim_mask0;
    end
  end

  // Drain both regions in one request, whose answer says whether a line of
  // either was lost
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      draining <= 1'b0;
      sch_reg_claim_valid <= 1'b0;
      sch_reg_claim_done <= 1'b0;
      sch_reg_claim_lost <= 1'b0;
    end else begin
      sch_reg_claim_done <= 1'b0;
      if (!draining) begin
        if (sch_reg_claim_start) begin
          sch_reg_claim_lost <= 1'b0;
          sch_reg_claim_valid <= 1'b1;
          draining <= 1'b1;
        end
      end else begin
        if (sch_reg_claim_taken) begin
          sch_reg_claim_valid <= 1'b0;
        end
        if (sch_reg_claim_drained) begin
          sch_reg_claim_lost <= sch_reg_claim_drain_lost;
          sch_reg_claim_done <= 1'b1;
          draining <= 1'b0;
        end
      end
    end
  end

endmodule
