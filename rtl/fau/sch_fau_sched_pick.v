// Far-atomic unit issue pick
module sch_fau_sched_pick (
    sch_fau_pick_candidates,
    sch_fau_pick_wrbacks,
    sch_fau_pick_last,
    sch_fau_pick_valid,
    sch_fau_pick_wrback,
    sch_fau_pick_way
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"

  localparam integer WAYS = SCH_FAU_LINES;
  localparam integer WAY_W = SCH_FAU_WAY_ID_W;
  localparam integer GROUPS = 16;
  localparam integer GROUP_SIZE = 16;
  localparam integer GROUP_W = 4;

  input wire [WAYS-1:0] sch_fau_pick_candidates;
  input wire [WAYS-1:0] sch_fau_pick_wrbacks;
  input wire [WAY_W-1:0] sch_fau_pick_last;
  output wire sch_fau_pick_valid;
  output wire sch_fau_pick_wrback;
  output wire [WAY_W-1:0] sch_fau_pick_way;

  // Lowest set bit of a 4-bit, 16-bit and way vector
  function [1:0] first_of4;
    input [3:0] vector;
    begin
      if (vector[0]) begin
        first_of4 = 2'd0;
      end else if (vector[1]) begin
        first_of4 = 2'd1;
      end else if (vector[2]) begin
        first_of4 = 2'd2;
      end else if (vector[3]) begin
        first_of4 = 2'd3;
      end else begin
        first_of4 = 2'd0;
      end
    end
  endfunction

  function [GROUP_W-1:0] first_of16;
    input [15:0] vector;
    reg [3:0] quad_any;
    reg [1:0] quad;
    begin
      quad_any = {|vector[15:12], |vector[11:8], |vector[7:4], |vector[3:0]};
      quad = first_of4(quad_any);
      first_of16 = {quad, first_of4(vector[quad*4+:4])};
    end
  endfunction

  // Build the way pick as a tree of 16 groups, to keep the issue pick shallow
  function [WAY_W:0] first_set;
    input [WAYS-1:0] vector;
    reg [GROUPS-1:0] group_any;
    reg [GROUPS*GROUP_W-1:0] group_idx;
    reg [GROUP_W-1:0] group;
    integer n;
    begin
      for (n = 0; n < GROUPS; n = n + 1) begin
        group_any[n] = |vector[n*GROUP_SIZE+:GROUP_SIZE];
        group_idx[n*GROUP_W+:GROUP_W] = first_of16(vector[n*GROUP_SIZE+:GROUP_SIZE]);
      end
      group = first_of16(group_any);
      first_set = {|group_any, group, group_idx[group*GROUP_W+:GROUP_W]};
    end
  endfunction

  // Take a write-back first, then the next request way above the last one picked
  wire [WAYS-1:0] upper_mask = {WAYS{1'b1}} << ({1'b0, sch_fau_pick_last} + 9'd1);
  wire [ WAY_W:0] pick_upper = first_set(sch_fau_pick_candidates & upper_mask);
  wire [ WAY_W:0] pick_lower = first_set(sch_fau_pick_candidates);
  wire [ WAY_W:0] pick_wrback = first_set(sch_fau_pick_wrbacks);

  assign sch_fau_pick_valid = pick_wrback[WAY_W] || pick_lower[WAY_W];
  assign sch_fau_pick_wrback = pick_wrback[WAY_W];
  assign sch_fau_pick_way = pick_wrback[WAY_W] ? pick_wrback[WAY_W-1:0] :
      (pick_upper[WAY_W] ? pick_upper[WAY_W-1:0] : pick_lower[WAY_W-1:0]);

endmodule
