// Far-atomic unit waiting request age
module sch_fau_alloc_age (
    clk,
    rst_n,
    sch_fau_accept_fire,
    sch_fau_accept_slot,
    sch_fau_age_slot,
    sch_fau_age_ref0,
    sch_fau_age_ref1,
    sch_fau_age_before0,
    sch_fau_age_before1
);

  `include "sch_fau_uop.vh"

  input wire clk;
  input wire rst_n;

  // Request accepted into a waiting slot
  input wire sch_fau_accept_fire;
  input wire [SCH_FAU_WAIT_SLOT_W-1:0] sch_fau_accept_slot;

  // Age of one slot against two others
  input wire [SCH_FAU_WAIT_SLOT_W-1:0] sch_fau_age_slot;
  input wire [SCH_FAU_WAIT_SLOT_W-1:0] sch_fau_age_ref0;
  input wire [SCH_FAU_WAIT_SLOT_W-1:0] sch_fau_age_ref1;
  output wire sch_fau_age_before0;
  output wire sch_fau_age_before1;

  integer k;

  // Row n holds the slots whose requests were accepted before the one in slot n.
  // A new request marks every other slot as older, free ones included, because
  // a free slot is never asked about and is cleared from every row when reused.
  reg [SCH_FAU_WAIT_SLOTS-1:0] older[0:SCH_FAU_WAIT_SLOTS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < SCH_FAU_WAIT_SLOTS; k = k + 1) begin
        older[k] <= {SCH_FAU_WAIT_SLOTS{1'b0}};
      end
    end else if (sch_fau_accept_fire) begin
      for (k = 0; k < SCH_FAU_WAIT_SLOTS; k = k + 1) begin
        older[k][sch_fau_accept_slot] <= 1'b0;
      end
      older[sch_fau_accept_slot] <= ~({{(SCH_FAU_WAIT_SLOTS - 1) {1'b0}}, 1'b1} <<
                                      sch_fau_accept_slot);
    end
  end

  wire [SCH_FAU_WAIT_SLOTS-1:0] row0 = older[sch_fau_age_ref0];
  wire [SCH_FAU_WAIT_SLOTS-1:0] row1 = older[sch_fau_age_ref1];

  assign sch_fau_age_before0 = row0[sch_fau_age_slot];
  assign sch_fau_age_before1 = row1[sch_fau_age_slot];

endmodule
