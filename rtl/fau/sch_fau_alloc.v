// Far-atomic unit allocation lookup and commit
module sch_fau_alloc #(
    parameter integer LINES        = 256,
    parameter integer SET_WAYS     = 8,
    parameter integer LCT_ENTRIES  = 128,
    parameter integer HOST_RESERVE = 16,
    parameter integer RIDS         = 160
) (
    clk,
    rst_n,
    sch_fau_a1_valid,
    sch_fau_a1_sweep,
    sch_fau_a1_src,
    sch_fau_a1_slot,
    sch_fau_a1_rqid,
    sch_fau_a1_op,
    sch_fau_a1_line0,
    sch_fau_a1_line1,
    sch_fau_a1_pair,
    sch_fau_a1_full,
    sch_fau_a1_host,
    sch_fau_a1_mask,
    sch_fau_a1_kill,
    sch_fau_a2_fail,
    sch_fau_a2_commit,
    sch_fau_a2_src,
    sch_fau_a2_slot,
    sch_fau_accept_fire,
    sch_fau_accept_slot,
    sch_fau_alloc_valid,
    sch_fau_alloc_rqid,
    sch_fau_alloc_pair,
    sch_fau_alloc_move,
    sch_fau_alloc_full,
    sch_fau_alloc_way0,
    sch_fau_alloc_way1,
    sch_fau_alloc_hit0,
    sch_fau_alloc_hit1,
    sch_fau_alloc_new0,
    sch_fau_alloc_new1,
    sch_fau_alloc_line0,
    sch_fau_alloc_line1,
    sch_fau_sched_tag_way,
    sch_fau_alloc_tag_line,
    sch_fau_sched_busy,
    sch_fau_sched_issue_leave0_valid,
    sch_fau_sched_issue_leave0_way,
    sch_fau_sched_issue_leave1_valid,
    sch_fau_sched_issue_leave1_way,
    sch_fau_sched_release_leave0_valid,
    sch_fau_sched_release_leave0_way,
    sch_fau_sched_release_leave1_valid,
    sch_fau_sched_release_leave1_way,
    sch_fau_alloc_inval_busy
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"

  // Geometry
  localparam integer WAY_W = $clog2(LINES);
  localparam integer SET_W = $clog2(LINES / SET_WAYS);
  localparam integer SET_WAY_W = $clog2(SET_WAYS);
  localparam integer RQID_W = $clog2(RIDS);
  localparam integer ENG_SLOT_W = 3;
  localparam integer USED_W = $clog2(LINES + 1);
  localparam integer GENERAL_ENTRIES = LCT_ENTRIES - HOST_RESERVE;

  input wire clk;
  input wire rst_n;

  // Request picked for the tag lookup
  input wire sch_fau_a1_valid;
  input wire sch_fau_a1_sweep;
  input wire [1:0] sch_fau_a1_src;
  input wire [ENG_SLOT_W-1:0] sch_fau_a1_slot;
  input wire [RQID_W-1:0] sch_fau_a1_rqid;
  input wire [SCH_UOP_W-1:0] sch_fau_a1_op;
  input wire [SCH_LINE_W-1:0] sch_fau_a1_line0;
  input wire [SCH_LINE_W-1:0] sch_fau_a1_line1;
  input wire sch_fau_a1_pair;
  input wire sch_fau_a1_full;
  input wire sch_fau_a1_host;
  input wire [SCH_LINE_W-1:0] sch_fau_a1_mask;
  input wire sch_fau_a1_kill;

  // Commit outcome back to the intake
  output wire sch_fau_a2_fail;
  output wire sch_fau_a2_commit;
  output wire [1:0] sch_fau_a2_src;
  output wire [ENG_SLOT_W-1:0] sch_fau_a2_slot;

  // Request accepted into a waiting slot
  input wire sch_fau_accept_fire;
  input wire [SCH_FAU_WAIT_SLOT_W-1:0] sch_fau_accept_slot;

  // Accepted request to the scheduler
  output reg sch_fau_alloc_valid;
  output reg [RQID_W-1:0] sch_fau_alloc_rqid;
  output reg sch_fau_alloc_pair;
  output reg sch_fau_alloc_move;
  output reg sch_fau_alloc_full;
  output reg [WAY_W-1:0] sch_fau_alloc_way0;
  output reg [WAY_W-1:0] sch_fau_alloc_way1;
  output reg sch_fau_alloc_hit0;
  output reg sch_fau_alloc_hit1;
  output reg sch_fau_alloc_new0;
  output reg sch_fau_alloc_new1;
  output reg [SCH_LINE_W-1:0] sch_fau_alloc_line0;
  output reg [SCH_LINE_W-1:0] sch_fau_alloc_line1;

  // Tag read port, one cycle
  input wire [WAY_W-1:0] sch_fau_sched_tag_way;
  output wire [SCH_LINE_W-1:0] sch_fau_alloc_tag_line;

  // Way state and queue departures from the scheduler
  input wire [LINES-1:0] sch_fau_sched_busy;
  input wire sch_fau_sched_issue_leave0_valid;
  input wire [WAY_W-1:0] sch_fau_sched_issue_leave0_way;
  input wire sch_fau_sched_issue_leave1_valid;
  input wire [WAY_W-1:0] sch_fau_sched_issue_leave1_way;
  input wire sch_fau_sched_release_leave0_valid;
  input wire [WAY_W-1:0] sch_fau_sched_release_leave0_way;
  input wire sch_fau_sched_release_leave1_valid;
  input wire [WAY_W-1:0] sch_fau_sched_release_leave1_way;

  output wire sch_fau_alloc_inval_busy;

  integer k;

  // Rotated first-set search over one set
  function [SET_WAY_W-1:0] first_index;
    input [SET_WAYS-1:0] vector;
    input [SET_WAY_W-1:0] start;
    reg [SET_WAY_W-1:0] index;
    integer n;
    begin
      first_index = {SET_WAY_W{1'b0}};
      for (n = SET_WAYS - 1; n >= 0; n = n - 1) begin
        index = start + n[SET_WAY_W-1:0];
        if (vector[index]) begin
          first_index = index;
        end
      end
    end
  endfunction

  function [1:0] count_sat;
    input [SET_WAYS-1:0] vector;
    integer n;
    reg [3:0] total;
    begin
      total = 4'd0;
      for (n = 0; n < SET_WAYS; n = n + 1) begin
        total = total + {3'd0, vector[n]};
      end
      count_sat = (total > 4'd3) ? 2'd3 : total[1:0];
    end
  endfunction

  function [SET_WAYS-1:0] onehot;
    input [SET_WAY_W-1:0] index;
    begin
      onehot = {{(SET_WAYS - 1) {1'b0}}, 1'b1} << index;
    end
  endfunction

  // Tag array and per-way state
  wire [LINES-1:0] tag_valid;
  wire [LINES-1:0] drain;
  wire [LINES-1:0] entry;
  wire [USED_W:0] used_bound;
  wire [SET_WAYS*SCH_LINE_W-1:0] bank_read0;
  wire [SET_WAYS*SCH_LINE_W-1:0] bank_read1;

  // Request in the first lookup stage
  wire a1_valid = sch_fau_a1_valid;
  wire a1_sweep = sch_fau_a1_sweep;
  wire [1:0] a1_src = sch_fau_a1_src;
  wire [ENG_SLOT_W-1:0] a1_slot = sch_fau_a1_slot;
  wire [RQID_W-1:0] a1_rqid = sch_fau_a1_rqid;
  wire [SCH_UOP_W-1:0] a1_op = sch_fau_a1_op;
  wire [SCH_LINE_W-1:0] a1_line0 = sch_fau_a1_line0;
  wire [SCH_LINE_W-1:0] a1_line1 = sch_fau_a1_line1;
  wire a1_pair = sch_fau_a1_pair;
  wire a1_full = sch_fau_a1_full;
  wire a1_host = sch_fau_a1_host;
  wire [SCH_LINE_W-1:0] a1_mask = sch_fau_a1_mask;
  wire a1_kill = sch_fau_a1_kill;

  // Commit stage registers
  reg a2_valid;
  reg a2_sweep;
  reg [1:0] a2_src;
  reg [ENG_SLOT_W-1:0] a2_slot;
  reg [RQID_W-1:0] a2_rqid;
  reg [SCH_UOP_W-1:0] a2_op;
  reg [SCH_LINE_W-1:0] a2_line0;
  reg [SCH_LINE_W-1:0] a2_line1;
  reg a2_pair;
  reg a2_full;
  reg a2_host;
  reg a2_elder;
  reg [SET_WAYS-1:0] a2_hitvec0;
  reg [SET_WAYS-1:0] a2_hitvec1;
  reg [SET_WAYS-1:0] a2_match;
  reg a2_eq00;
  reg a2_eq01;
  reg a2_eq10;
  reg a2_eq11;
  reg a2_prior_eq00;
  reg a2_prior_eq01;
  reg a2_prior_eq10;
  reg a2_prior_eq11;

  // Last two commits, whose tag writes a lookup does not yet see
  reg last_valid;
  reg [WAY_W-1:0] last_way0;
  reg [WAY_W-1:0] last_way1;
  reg [SCH_LINE_W-1:0] last_line0;
  reg [SCH_LINE_W-1:0] last_line1;
  reg last_new0;
  reg last_new1;
  reg last_pair;
  reg prior_valid;
  reg [WAY_W-1:0] prior_way0;
  reg [WAY_W-1:0] prior_way1;
  reg prior_new0;
  reg prior_new1;
  reg prior_pair;

  // Claimant
  reg claim_valid;
  reg [SCH_FAU_WAIT_SLOT_W-1:0] claim_slot;
  reg claim_host;
  reg [1:0] claim_entries;
  reg claim_need0;
  reg claim_need1;
  reg [SET_W-1:0] claim_set0;
  reg [SET_W-1:0] claim_set1;

  reg [SET_WAY_W-1:0] rotate;

  // Fail and success of the commit stage
  wire a2_fail;
  wire a2_commit;
  wire becomes_claimant;

  assign sch_fau_a2_fail   = a2_fail;
  assign sch_fau_a2_commit = a2_commit;
  assign sch_fau_a2_src    = a2_src;
  assign sch_fau_a2_slot   = a2_slot;

  // Age of the looked-up request against the claimant and the request ahead
  wire [SCH_FAU_WAIT_SLOT_W-1:0] a1_wait_slot = {a1_src[1], a1_slot};
  wire [SCH_FAU_WAIT_SLOT_W-1:0] a2_wait_slot = {a2_src[1], a2_slot};
  wire a1_before_claim;
  wire a1_before_a2;

  sch_fau_alloc_age u_age (
      .clk                (clk),
      .rst_n              (rst_n),
      .sch_fau_accept_fire(sch_fau_accept_fire),
      .sch_fau_accept_slot(sch_fau_accept_slot),
      .sch_fau_age_slot   (a1_wait_slot),
      .sch_fau_age_ref0   (claim_slot),
      .sch_fau_age_ref1   (a2_wait_slot),
      .sch_fau_age_before0(a1_before_claim),
      .sch_fau_age_before1(a1_before_a2)
  );

  // Read both sets of every way bank
  wire [SET_W-1:0] a1_set0 = a1_line0[SET_W-1:0];
  wire [SET_W-1:0] a1_set1 = a1_line1[SET_W-1:0];
  reg [SET_WAYS-1:0] a1_hitvec0;
  reg [SET_WAYS-1:0] a1_hitvec1;
  reg [SET_WAYS-1:0] a1_match;

  always @(*) begin
    for (k = 0; k < SET_WAYS; k = k + 1) begin
      a1_hitvec0[k] = tag_valid[{a1_set0, k[SET_WAY_W-1:0]}] && (bank_read0[k*SCH_LINE_W+:SCH_LINE_W] == a1_line0);
      a1_hitvec1[k] = a1_pair && tag_valid[{a1_set1, k[SET_WAY_W-1:0]}] &&
          (bank_read1[k*SCH_LINE_W+:SCH_LINE_W] == a1_line1);
      a1_match[k] = tag_valid[{a1_set0, k[SET_WAY_W-1:0]}] &&
          ((bank_read0[k*SCH_LINE_W+:SCH_LINE_W] & ~a1_mask) == (a1_line1 & ~a1_mask));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a2_valid <= 1'b0;
      a2_sweep <= 1'b0;
      a2_src <= 2'd0;
      a2_slot <= {ENG_SLOT_W{1'b0}};
      a2_rqid <= {RQID_W{1'b0}};
      a2_op <= {SCH_UOP_W{1'b0}};
      a2_line0 <= {SCH_LINE_W{1'b0}};
      a2_line1 <= {SCH_LINE_W{1'b0}};
      a2_pair <= 1'b0;
      a2_full <= 1'b0;
      a2_host <= 1'b0;
      a2_elder <= 1'b0;
      a2_hitvec0 <= {SET_WAYS{1'b0}};
      a2_hitvec1 <= {SET_WAYS{1'b0}};
      a2_match <= {SET_WAYS{1'b0}};
      a2_eq00 <= 1'b0;
      a2_eq01 <= 1'b0;
      a2_eq10 <= 1'b0;
      a2_eq11 <= 1'b0;
      a2_prior_eq00 <= 1'b0;
      a2_prior_eq01 <= 1'b0;
      a2_prior_eq10 <= 1'b0;
      a2_prior_eq11 <= 1'b0;
    end else begin
      a2_valid <= a1_valid && !a1_kill;
      a2_sweep <= a1_sweep;
      a2_src <= a1_src;
      a2_slot <= a1_slot;
      a2_rqid <= a1_rqid;
      a2_op <= a1_op;
      a2_line0 <= a1_line0;
      a2_line1 <= a1_line1;
      a2_pair <= a1_pair;
      a2_full <= a1_full;
      a2_host <= a1_host;
      a2_elder <= becomes_claimant ? a1_before_a2 : a1_before_claim;
      a2_hitvec0 <= a1_hitvec0;
      a2_hitvec1 <= a1_hitvec1;
      a2_match <= a1_match;
      a2_eq00 <= a2_valid && (a1_line0 == a2_line0);
      a2_eq01 <= a2_valid && a2_pair && (a1_line0 == a2_line1);
      a2_eq10 <= a2_valid && a1_pair && (a1_line1 == a2_line0);
      a2_eq11 <= a2_valid && a2_pair && a1_pair && (a1_line1 == a2_line1);
      a2_prior_eq00 <= last_valid && (a1_line0 == last_line0);
      a2_prior_eq01 <= last_valid && last_pair && (a1_line0 == last_line1);
      a2_prior_eq10 <= last_valid && a1_pair && (a1_line1 == last_line0);
      a2_prior_eq11 <= last_valid && last_pair && a1_pair && (a1_line1 == last_line1);
    end
  end

  // Commit stage: live state of the two sets
  wire [SET_W-1:0] a2_set0 = a2_line0[SET_W-1:0];
  wire [SET_W-1:0] a2_set1 = a2_line1[SET_W-1:0];
  wire same_set = a2_pair && (a2_set0 == a2_set1);
  reg [SET_WAYS-1:0] valid0;
  reg [SET_WAYS-1:0] valid1;
  reg [SET_WAYS-1:0] pinned0;
  reg [SET_WAYS-1:0] pinned1;
  reg [SET_WAYS-1:0] drain0;
  reg [SET_WAYS-1:0] drain1;
  reg [SET_WAYS-1:0] entry0;
  reg [SET_WAYS-1:0] entry1;

  always @(*) begin
    for (k = 0; k < SET_WAYS; k = k + 1) begin
      valid0[k]  = tag_valid[{a2_set0, k[SET_WAY_W-1:0]}];
      valid1[k]  = tag_valid[{a2_set1, k[SET_WAY_W-1:0]}];
      entry0[k]  = entry[{a2_set0, k[SET_WAY_W-1:0]}];
      entry1[k]  = entry[{a2_set1, k[SET_WAY_W-1:0]}];
      drain0[k]  = drain[{a2_set0, k[SET_WAY_W-1:0]}];
      drain1[k]  = drain[{a2_set1, k[SET_WAY_W-1:0]}];
      pinned0[k] = entry0[k] || drain0[k] || sch_fau_sched_busy[{a2_set0, k[SET_WAY_W-1:0]}];
      pinned1[k] = entry1[k] || drain1[k] || sch_fau_sched_busy[{a2_set1, k[SET_WAY_W-1:0]}];
    end
  end

  // Correct the hit vectors for the previous commit
  wire [SET_WAYS-1:0] last_new_in0 =
      ((last_valid && last_new0 && (last_way0[WAY_W-1:SET_WAY_W] == a2_set0)) ?
       onehot(
      last_way0[SET_WAY_W-1:0]
  ) : {SET_WAYS{1'b0}}) | ((last_valid && last_pair && last_new1 &&
                            (last_way1[WAY_W-1:SET_WAY_W] == a2_set0)) ? onehot(
      last_way1[SET_WAY_W-1:0]
  ) : {SET_WAYS{1'b0}});
  wire [SET_WAYS-1:0] last_new_in1 =
      ((last_valid && last_new0 && (last_way0[WAY_W-1:SET_WAY_W] == a2_set1)) ?
       onehot(
      last_way0[SET_WAY_W-1:0]
  ) : {SET_WAYS{1'b0}}) | ((last_valid && last_pair && last_new1 &&
                            (last_way1[WAY_W-1:SET_WAY_W] == a2_set1)) ? onehot(
      last_way1[SET_WAY_W-1:0]
  ) : {SET_WAYS{1'b0}});

  wire [SET_WAYS-1:0] prior_new_in0 =
      ((prior_valid && prior_new0 && (prior_way0[WAY_W-1:SET_WAY_W] == a2_set0)) ?
       onehot(
      prior_way0[SET_WAY_W-1:0]
  ) : {SET_WAYS{1'b0}}) | ((prior_valid && prior_pair && prior_new1 &&
                            (prior_way1[WAY_W-1:SET_WAY_W] == a2_set0)) ? onehot(
      prior_way1[SET_WAY_W-1:0]
  ) : {SET_WAYS{1'b0}});
  wire [SET_WAYS-1:0] prior_new_in1 =
      ((prior_valid && prior_new0 && (prior_way0[WAY_W-1:SET_WAY_W] == a2_set1)) ?
       onehot(
      prior_way0[SET_WAY_W-1:0]
  ) : {SET_WAYS{1'b0}}) | ((prior_valid && prior_pair && prior_new1 &&
                            (prior_way1[WAY_W-1:SET_WAY_W] == a2_set1)) ? onehot(
      prior_way1[SET_WAY_W-1:0]
  ) : {SET_WAYS{1'b0}});

  reg [SET_WAYS-1:0] hit_vec0;
  reg [SET_WAYS-1:0] hit_vec1;

  always @(*) begin
    hit_vec0 = a2_hitvec0 & ~prior_new_in0;
    if (prior_valid && a2_prior_eq00) begin
      hit_vec0 = onehot(prior_way0[SET_WAY_W-1:0]);
    end else if (prior_valid && a2_prior_eq01) begin
      hit_vec0 = onehot(prior_way1[SET_WAY_W-1:0]);
    end
    hit_vec0 = hit_vec0 & ~last_new_in0;
    if (last_valid && a2_eq00) begin
      hit_vec0 = onehot(last_way0[SET_WAY_W-1:0]);
    end else if (last_valid && a2_eq01) begin
      hit_vec0 = onehot(last_way1[SET_WAY_W-1:0]);
    end
    hit_vec0 = hit_vec0 & valid0;

    hit_vec1 = a2_hitvec1 & ~prior_new_in1;
    if (prior_valid && a2_prior_eq10) begin
      hit_vec1 = onehot(prior_way0[SET_WAY_W-1:0]);
    end else if (prior_valid && a2_prior_eq11) begin
      hit_vec1 = onehot(prior_way1[SET_WAY_W-1:0]);
    end
    hit_vec1 = hit_vec1 & ~last_new_in1;
    if (last_valid && a2_eq10) begin
      hit_vec1 = onehot(last_way0[SET_WAY_W-1:0]);
    end else if (last_valid && a2_eq11) begin
      hit_vec1 = onehot(last_way1[SET_WAY_W-1:0]);
    end
    hit_vec1 = hit_vec1 & valid1 & {SET_WAYS{a2_pair}};
  end

  wire hit0 = |hit_vec0;
  wire hit1 = |hit_vec1;
  wire [WAY_W-1:0] hit_way0 = {a2_set0, first_index(hit_vec0, {SET_WAY_W{1'b0}})};
  wire [WAY_W-1:0] hit_way1 = {a2_set1, first_index(hit_vec1, {SET_WAY_W{1'b0}})};
  wire has_entry0 = hit0 && entry[hit_way0];
  wire has_entry1 = hit1 && entry[hit_way1];
  wire drain_wait = (hit0 && drain[hit_way0]) || (a2_pair && hit1 && drain[hit_way1]);
  wire need_way0 = !hit0;
  wire need_way1 = a2_pair && !hit1;
  wire [1:0] need_entries = {1'b0, !has_entry0} + {1'b0, a2_pair && !has_entry1};

  // Victim candidates
  wire [SET_WAYS-1:0] own_hits0 = hit_vec0 | (same_set ? hit_vec1 : {SET_WAYS{1'b0}});
  wire [SET_WAYS-1:0] own_hits1 = hit_vec1 | (same_set ? hit_vec0 : {SET_WAYS{1'b0}});
  wire [SET_WAYS-1:0] elig0 = (~valid0 | ~pinned0) & ~drain0 & ~own_hits0;
  wire [SET_WAYS-1:0] elig1 = (~valid1 | ~pinned1) & ~drain1 & ~own_hits1;
  wire [SET_WAYS-1:0] empty0 = ~valid0 & ~drain0;
  wire [SET_WAYS-1:0] empty1 = ~valid1 & ~drain1;
  wire [SET_WAY_W-1:0] victim0 = (|empty0) ? first_index(
      empty0, rotate
  ) : first_index(
      elig0, rotate
  );
  wire [SET_WAYS-1:0] elig0_rest = elig0 & ~onehot(victim0);
  wire [SET_WAYS-1:0] empty0_rest = empty0 & ~onehot(victim0);
  wire [SET_WAY_W-1:0] victim_b0 = (|empty0_rest) ? first_index(
      empty0_rest, rotate
  ) : first_index(
      elig0_rest, rotate
  );
  wire [SET_WAY_W-1:0] victim_a1 = (|empty1) ? first_index(
      empty1, rotate
  ) : first_index(
      elig1, rotate
  );
  wire [SET_WAY_W-1:0] victim1 = (same_set && need_way0) ? victim_b0 : victim_a1;

  // Ways and entries held for the claimant
  // A request older than the claimant is not held back by it, and takes the
  // claim over when it fails.
  wire is_claimant = claim_valid && (claim_slot == a2_wait_slot);
  wire claim_other = claim_valid && !is_claimant && !a2_elder;
  wire [1:0] held_ways0 = claim_other ?
      ({1'b0, claim_need0 && (claim_set0 == a2_set0)} +
       {1'b0, claim_need1 && (claim_set1 == a2_set0)}) : 2'd0;
  wire [1:0] held_ways1 = claim_other ?
      ({1'b0, claim_need0 && (claim_set0 == a2_set1)} +
       {1'b0, claim_need1 && (claim_set1 == a2_set1)}) : 2'd0;
  wire [2:0] avail0 = {1'b0, count_sat(elig0)};
  wire [2:0] avail1 = {1'b0, count_sat(elig1)};
  wire [2:0] want0 = same_set ? ({2'd0, need_way0} + {2'd0, need_way1}) : {2'd0, need_way0};
  wire [2:0] want1 = same_set ? 3'd0 : {2'd0, need_way1};
  wire ways_ok = ((want0 + {1'b0, held_ways0}) <= avail0) &&
      ((want1 + (same_set ? 3'd0 : {1'b0, held_ways1})) <= avail1);

  wire [USED_W:0] general_free = (used_bound >= GENERAL_ENTRIES[USED_W:0]) ?
      {(USED_W + 1) {1'b0}} : (GENERAL_ENTRIES[USED_W:0] - used_bound);
  wire [USED_W:0] total_free = LCT_ENTRIES[USED_W:0] - used_bound;
  wire [USED_W:0] claim_need_entries = {{(USED_W - 1) {1'b0}}, claim_entries};
  wire [USED_W:0] claim_pool = claim_host ? total_free : general_free;
  wire claim_short = claim_pool < claim_need_entries;
  wire [USED_W:0] held_entries = claim_other ? claim_need_entries : {(USED_W + 1) {1'b0}};

  // A host request counts against the general pool while a claimant outside
  // the host pool needs entries, because any entry it takes delays the
  // claimant as much as a general one.
  wire host_on_general = claim_other && !claim_host && (claim_entries != 2'd0);
  wire [USED_W:0] my_pool = (a2_host && !host_on_general) ? total_free : general_free;
  wire entries_ok = ({{(USED_W - 1) {1'b0}}, need_entries} + held_entries) <= my_pool;

  // Hold back every younger request while the claimant is short of entries,
  // joins included, so the entries in use can only drain. A join keeps its
  // line's entry in use for as long as the traffic to that line lasts.
  wire short_hold = claim_other && claim_short;

  assign a2_commit = a2_valid && !a2_sweep && !drain_wait && ways_ok && entries_ok && !short_hold;
  assign a2_fail   = a2_valid && !a2_sweep && !a2_commit;

  wire [WAY_W-1:0] way0_final = hit0 ? hit_way0 : {a2_set0, victim0};
  wire [WAY_W-1:0] way1_final = hit1 ? hit_way1 : {a2_set1, victim1};

  // Drain a victim for a starved claimant
  assign becomes_claimant = a2_fail && !claim_other;
  wire [SET_WAYS-1:0] drain_pick0 = valid0 & ~drain0 & ~own_hits0;
  wire [SET_WAYS-1:0] drain_pick1 = valid1 & ~drain1 & ~own_hits1;
  wire [SET_WAY_W-1:0] drain_victim0 = first_index(drain_pick0, rotate);
  wire [SET_WAY_W-1:0] drain_victim1 = first_index(drain_pick1, rotate);
  wire starve0 = becomes_claimant && !drain_wait && (want0 > avail0) && !(|drain0) &&
      (|drain_pick0);
  wire starve1 = becomes_claimant && !drain_wait && !same_set && (want1 > avail1) &&
      !(|drain1) && (|drain_pick1);

  // Sweep marks matching lines for invalidation
  wire [SET_WAYS-1:0] sweep_mark = (a2_valid && a2_sweep) ?
      (a2_match & valid0 & ~last_new_in0 & ~prior_new_in0) : {SET_WAYS{1'b0}};

  // Claim bookkeeping and commit record
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_valid <= 1'b0;
      claim_slot <= {SCH_FAU_WAIT_SLOT_W{1'b0}};
      claim_host <= 1'b0;
      claim_entries <= 2'd0;
      claim_need0 <= 1'b0;
      claim_need1 <= 1'b0;
      claim_set0 <= {SET_W{1'b0}};
      claim_set1 <= {SET_W{1'b0}};
      last_valid <= 1'b0;
      last_way0 <= {WAY_W{1'b0}};
      last_way1 <= {WAY_W{1'b0}};
      last_new0 <= 1'b0;
      last_new1 <= 1'b0;
      last_pair <= 1'b0;
      last_line0 <= {SCH_LINE_W{1'b0}};
      last_line1 <= {SCH_LINE_W{1'b0}};
      prior_valid <= 1'b0;
      prior_way0 <= {WAY_W{1'b0}};
      prior_way1 <= {WAY_W{1'b0}};
      prior_new0 <= 1'b0;
      prior_new1 <= 1'b0;
      prior_pair <= 1'b0;
      rotate <= {SET_WAY_W{1'b0}};
    end else begin
      if (becomes_claimant) begin
        claim_valid <= 1'b1;
        claim_slot <= a2_wait_slot;
        claim_host <= a2_host;
        claim_entries <= need_entries;
        claim_need0 <= need_way0;
        claim_need1 <= need_way1;
        claim_set0 <= a2_set0;
        claim_set1 <= a2_set1;
      end else if (a2_commit && is_claimant) begin
        claim_valid <= 1'b0;
      end

      last_valid <= a2_commit;
      last_way0  <= way0_final;
      last_way1  <= way1_final;
      last_new0  <= need_way0;
      last_new1  <= need_way1;
      last_pair  <= a2_pair;
      last_line0 <= a2_line0;
      last_line1 <= a2_line1;
      prior_valid <= last_valid;
      prior_way0 <= last_way0;
      prior_way1 <= last_way1;
      prior_new0 <= last_new0;
      prior_new1 <= last_new1;
      prior_pair <= last_pair;
      if (a2_commit) begin
        rotate <= rotate + 1'b1;
      end
    end
  end

  // Hand the request to the scheduler
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_alloc_valid <= 1'b0;
      sch_fau_alloc_rqid  <= {RQID_W{1'b0}};
      sch_fau_alloc_pair  <= 1'b0;
      sch_fau_alloc_move  <= 1'b0;
      sch_fau_alloc_full  <= 1'b0;
      sch_fau_alloc_way0  <= {WAY_W{1'b0}};
      sch_fau_alloc_way1  <= {WAY_W{1'b0}};
      sch_fau_alloc_hit0  <= 1'b0;
      sch_fau_alloc_hit1  <= 1'b0;
      sch_fau_alloc_new0  <= 1'b0;
      sch_fau_alloc_new1  <= 1'b0;
      sch_fau_alloc_line0 <= {SCH_LINE_W{1'b0}};
      sch_fau_alloc_line1 <= {SCH_LINE_W{1'b0}};
    end else begin
      sch_fau_alloc_valid <= a2_commit;
      if (a2_commit) begin
        sch_fau_alloc_rqid  <= a2_rqid;
        sch_fau_alloc_pair  <= a2_pair;
        sch_fau_alloc_move  <= a2_op == SCH_UOP_MOVE;
        sch_fau_alloc_full  <= a2_full;
        sch_fau_alloc_way0  <= way0_final;
        sch_fau_alloc_way1  <= a2_pair ? way1_final : way0_final;
        sch_fau_alloc_hit0  <= hit0;
        sch_fau_alloc_hit1  <= a2_pair && hit1;
        sch_fau_alloc_new0  <= !has_entry0;
        sch_fau_alloc_new1  <= a2_pair && !has_entry1;
        sch_fau_alloc_line0 <= a2_line0;
        sch_fau_alloc_line1 <= a2_pair ? a2_line1 : a2_line0;
      end
    end
  end

  // Tag writes of the commit
  wire tag_write0 = a2_commit && need_way0;
  wire tag_write1 = a2_commit && need_way1;

  // Conflict table and way flags
  // The evict vector is read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LINES-1:0] evict;
  /* verilator lint_on UNUSEDSIGNAL */

  sch_fau_alloc_lct #(
      .LINES   (LINES),
      .SET_WAYS(SET_WAYS),
      .RIDS    (RIDS)
  ) u_lct (
      .clk                               (clk),
      .rst_n                             (rst_n),
      .sch_fau_a1_set0                   (a1_set0),
      .sch_fau_a1_set1                   (a1_set1),
      .sch_fau_lct_read0                 (bank_read0),
      .sch_fau_lct_read1                 (bank_read1),
      .sch_fau_sched_tag_way             (sch_fau_sched_tag_way),
      .sch_fau_alloc_tag_line            (sch_fau_alloc_tag_line),
      .sch_fau_a2_commit                 (a2_commit),
      .sch_fau_a2_pair                   (a2_pair),
      .sch_fau_a2_way0                   (way0_final),
      .sch_fau_a2_way1                   (way1_final),
      .sch_fau_a2_entries                (need_entries),
      .sch_fau_a2_tag_write0             (tag_write0),
      .sch_fau_a2_tag_way0               ({a2_set0, victim0}),
      .sch_fau_a2_tag_write1             (tag_write1),
      .sch_fau_a2_tag_way1               ({a2_set1, victim1}),
      .sch_fau_a2_line0                  (a2_line0),
      .sch_fau_a2_line1                  (a2_line1),
      .sch_fau_a2_sweep_set              (a2_set0),
      .sch_fau_a2_sweep_mark             (sweep_mark),
      .sch_fau_a2_drain0                 (starve0),
      .sch_fau_a2_drain_way0             ({a2_set0, drain_victim0}),
      .sch_fau_a2_drain1                 (starve1),
      .sch_fau_a2_drain_way1             ({a2_set1, drain_victim1}),
      .sch_fau_sched_busy                (sch_fau_sched_busy),
      .sch_fau_sched_issue_leave0_valid  (sch_fau_sched_issue_leave0_valid),
      .sch_fau_sched_issue_leave0_way    (sch_fau_sched_issue_leave0_way),
      .sch_fau_sched_issue_leave1_valid  (sch_fau_sched_issue_leave1_valid),
      .sch_fau_sched_issue_leave1_way    (sch_fau_sched_issue_leave1_way),
      .sch_fau_sched_release_leave0_valid(sch_fau_sched_release_leave0_valid),
      .sch_fau_sched_release_leave0_way  (sch_fau_sched_release_leave0_way),
      .sch_fau_sched_release_leave1_valid(sch_fau_sched_release_leave1_valid),
      .sch_fau_sched_release_leave1_way  (sch_fau_sched_release_leave1_way),
      .sch_fau_lct_entry                 (entry),
      .sch_fau_lct_tag_valid             (tag_valid),
      .sch_fau_lct_drain                 (drain),
      .sch_fau_lct_evict                 (evict),
      .sch_fau_lct_used_bound            (used_bound),
      .sch_fau_alloc_inval_busy          (sch_fau_alloc_inval_busy)
  );

endmodule
