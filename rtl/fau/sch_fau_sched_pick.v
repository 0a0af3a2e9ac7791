// Far-atomic unit issue pick
module sch_fau_sched_pick #(
    parameter integer LINES = 256,
    parameter integer RIDS  = 160
) (
    sch_fau_pick_candidates,
    sch_fau_pick_wrbacks,
    sch_fau_pick_last,
    sch_fau_pick_heads,
    sch_fau_pick_valid,
    sch_fau_pick_wrback,
    sch_fau_pick_way,
    sch_fau_pick_head
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"

  localparam integer WAYS = LINES;
  localparam integer WAY_W = $clog2(LINES);
  localparam integer RQID_W = $clog2(RIDS);
  localparam integer GROUP_W = (WAY_W + 1) / 2;
  localparam integer GROUP_SIZE = 1 << GROUP_W;
  localparam integer GROUP_COUNT_W = WAY_W - GROUP_W;
  localparam integer GROUPS = 1 << GROUP_COUNT_W;
  localparam integer HEAD_W = RQID_W + 3 + 2 * WAY_W;

  input wire [WAYS-1:0] sch_fau_pick_candidates;
  input wire [WAYS-1:0] sch_fau_pick_wrbacks;
  input wire [WAY_W-1:0] sch_fau_pick_last;
  input wire [WAYS*HEAD_W-1:0] sch_fau_pick_heads;
  output wire sch_fau_pick_valid;
  output wire sch_fau_pick_wrback;
  output wire [WAY_W-1:0] sch_fau_pick_way;
  output wire [HEAD_W-1:0] sch_fau_pick_head;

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

  function [3:0] first_of16;
    input [15:0] vector;
    reg [3:0] quad_any;
    reg [1:0] quad;
    begin
      quad_any = {|vector[15:12], |vector[11:8], |vector[7:4], |vector[3:0]};
      quad = first_of4(quad_any);
      first_of16 = {quad, first_of4(vector[quad*4+:4])};
    end
  endfunction

  // Lowest set bit of a group and of the group flags, both at most 16 wide
  function [GROUP_W-1:0] first_member;
    input [GROUP_SIZE-1:0] vector;
    reg [15:0] padded;
    reg [3:0] index;
    begin
      padded = 16'd0;
      padded[GROUP_SIZE-1:0] = vector;
      index = first_of16(padded);
      first_member = index[GROUP_W-1:0];
    end
  endfunction

  function [GROUP_COUNT_W-1:0] first_group;
    input [GROUPS-1:0] vector;
    reg [15:0] padded;
    reg [3:0] index;
    begin
      padded = 16'd0;
      padded[GROUPS-1:0] = vector;
      index = first_of16(padded);
      first_group = index[GROUP_COUNT_W-1:0];
    end
  endfunction

  // Build the way pick as a tree of groups, to keep the issue pick shallow
  function [WAY_W:0] first_set;
    input [WAYS-1:0] vector;
    reg [GROUPS-1:0] group_any;
    reg [GROUPS*GROUP_W-1:0] group_idx;
    reg [GROUP_COUNT_W-1:0] group;
    integer n;
    begin
      for (n = 0; n < GROUPS; n = n + 1) begin
        group_any[n] = |vector[n*GROUP_SIZE+:GROUP_SIZE];
        group_idx[n*GROUP_W+:GROUP_W] = first_member(vector[n*GROUP_SIZE+:GROUP_SIZE]);
      end
      group = first_group(group_any);
      first_set = {|group_any, group, group_idx[group*GROUP_W+:GROUP_W]};
    end
  endfunction

  // Pick the first candidate and read its head in every group
  // The head is read in each group beside the group pick, and the final pick
  // only selects among the group heads, to keep the head read off the end of
  // the way pick.
  wire [GROUPS-1:0] group_any;
  wire [GROUPS*GROUP_W-1:0] group_index;
  wire [GROUPS*HEAD_W-1:0] group_head;

  genvar gg;
  generate
    for (gg = 0; gg < GROUPS; gg = gg + 1) begin : gen_group
      wire [GROUP_SIZE-1:0] members = sch_fau_pick_candidates[gg*GROUP_SIZE+:GROUP_SIZE];
      wire [GROUP_SIZE*HEAD_W-1:0] heads = sch_fau_pick_heads[gg*GROUP_SIZE*HEAD_W+:GROUP_SIZE*HEAD_W];
      wire [GROUP_W-1:0] index = first_member(members);
      assign group_any[gg] = |members;
      assign group_index[gg*GROUP_W+:GROUP_W] = index;
      assign group_head[gg*HEAD_W+:HEAD_W] = heads[index*HEAD_W+:HEAD_W];
    end
  endgenerate

  // Pick in the group of the last pick, above it
  // The group and its heads are selected by the registered last pick, early
  // in the cycle.
  wire [GROUP_COUNT_W-1:0] last_group = sch_fau_pick_last[WAY_W-1:GROUP_W];
  wire [GROUP_W-1:0] last_index = sch_fau_pick_last[GROUP_W-1:0];
  wire [GROUP_SIZE-1:0] above_last = {GROUP_SIZE{1'b1}} << ({1'b0, last_index} + {{GROUP_W{1'b0}}, 1'b1});
  wire [GROUP_SIZE-1:0] last_members =
      sch_fau_pick_candidates[last_group*GROUP_SIZE+:GROUP_SIZE] & above_last;
  wire [GROUP_SIZE*HEAD_W-1:0] last_heads =
      sch_fau_pick_heads[last_group*GROUP_SIZE*HEAD_W+:GROUP_SIZE*HEAD_W];
  wire last_any = |last_members;
  wire [GROUP_W-1:0] last_pick = first_member(last_members);
  wire [HEAD_W-1:0] last_head = last_heads[last_pick*HEAD_W+:HEAD_W];

  // Pick the first group above the last one, else the first group
  wire [GROUPS-1:0] above_group = {GROUPS{1'b1}} << ({1'b0, last_group} + {{GROUP_COUNT_W{1'b0}}, 1'b1});
  wire [GROUPS-1:0] upper_any = group_any & above_group;
  wire [GROUP_COUNT_W-1:0] upper_group = first_group(upper_any);
  wire [GROUP_COUNT_W-1:0] lower_group = first_group(group_any);
  wire [GROUP_COUNT_W-1:0] rest_group = (|upper_any) ? upper_group : lower_group;
  wire [WAY_W-1:0] rest_way = {rest_group, group_index[rest_group*GROUP_W+:GROUP_W]};
  wire [HEAD_W-1:0] rest_head = group_head[rest_group*HEAD_W+:HEAD_W];

  // Take a write-back first, then the next request way above the last one picked
  wire [WAY_W:0] pick_wrback = first_set(sch_fau_pick_wrbacks);
  wire [WAY_W-1:0] request_way = last_any ? {last_group, last_pick} : rest_way;

  assign sch_fau_pick_valid = pick_wrback[WAY_W] || (|group_any);
  assign sch_fau_pick_wrback = pick_wrback[WAY_W];
  assign sch_fau_pick_way = pick_wrback[WAY_W] ? pick_wrback[WAY_W-1:0] : request_way;
  assign sch_fau_pick_head = last_any ? last_head : rest_head;

endmodule
