// Far-atomic unit allocation checkers

// One checker for each allocation module shares this file
// verilator lint_off DECLFILENAME

module sch_fau_alloc_in_checker #(
    parameter int RIDS = 160,
    parameter int RQID_W = $clog2(RIDS),
    parameter int FREE_W = $clog2(RIDS + 1)
) (
    input logic       clk,
    input logic       rst_n,
    input logic       sch_fau_host_ureq_valid,
    input logic       sch_fau_alloc_host_ready,
    input logic [3:0] sch_fau_host_ureq_op,
    input logic [41:0] sch_fau_host_ureq_line0,
    input logic [9:0] sch_fau_host_ureq_rid,
    input logic       sch_fau_far_ureq_valid,
    input logic       sch_fau_alloc_far_ready,
    input logic [3:0] sch_fau_far_ureq_op,
    input logic [41:0] sch_fau_far_ureq_line0,
    input logic [9:0] sch_fau_far_ureq_rid,
    input logic       sch_fau_eng_ureq_valid,
    input logic       sch_fau_alloc_eng_ready,
    input logic [3:0] sch_fau_eng_ureq_op,
    input logic [41:0] sch_fau_eng_ureq_line0,
    input logic [41:0] sch_fau_eng_ureq_line1,
    input logic       sch_fau_eng_ureq_pair,
    input logic [9:0] sch_fau_eng_ureq_rid,
    input logic       accept_fire,
    input logic [RQID_W-1:0] accept_rqid,
    input logic [FREE_W-1:0] free_count,
    input logic       sch_fau_sched_rqfree0_valid,
    input logic [RQID_W-1:0] sch_fau_sched_rqfree0_rqid,
    input logic       sch_fau_sched_rqfree1_valid,
    input logic [RQID_W-1:0] sch_fau_sched_rqfree1_rqid,
    input logic       sch_fau_accept_fire,
    input logic [3:0] sch_fau_accept_slot,
    input logic       sch_fau_a2_commit,
    input logic [1:0] sch_fau_a2_src,
    input logic [2:0] sch_fau_a2_slot,
    input logic [1:0] sch_fau_host_ureq_src,
    input logic       sch_fau_host_ureq_pair,
    input logic [1:0] sch_fau_far_ureq_src,
    input logic       sch_fau_far_ureq_pair,
    input logic [41:0] sch_fau_far_ureq_line1,
    input logic [1:0] sch_fau_eng_ureq_src,
    input logic [41:0] accept_line0,
    input logic [41:0] accept_line1,
    input logic       accept_pair,
    input logic [41:0] sch_fau_host_ureq_line1,
    input logic [RQID_W-1:0] free_rd,
    input logic [RQID_W-1:0] free_wr,
    input logic [RQID_W-1:0] free_head
);

  // Judge nothing before reset has been seen low at a clock edge. With reset
  // low from time zero there is no falling edge, so the first edge still
  // shows the flops' start values.
  logic reset_seen;
  logic check_on;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign check_on = rst_n && reset_seen;

  // Track request ids and waiting slots in use
  logic [RIDS-1:0] rqid_busy;
  logic [15:0] slot_busy;
  wire [3:0] done_slot = {sch_fau_a2_src[1], sch_fau_a2_slot};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rqid_busy <= '0;
      slot_busy <= '0;
    end else begin
      if (accept_fire) rqid_busy[accept_rqid] <= 1'b1;
      if (sch_fau_sched_rqfree0_valid) rqid_busy[sch_fau_sched_rqfree0_rqid] <= 1'b0;
      if (sch_fau_sched_rqfree1_valid) rqid_busy[sch_fau_sched_rqfree1_rqid] <= 1'b0;
      if (sch_fau_a2_commit) slot_busy[done_slot] <= 1'b0;
      if (sch_fau_accept_fire) slot_busy[sch_fau_accept_slot] <= 1'b1;
    end
  end

  // Check the unified request handshakes
  a_host_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_fau_host_ureq_valid && !sch_fau_alloc_host_ready) |=>
      (sch_fau_host_ureq_valid &&
       $stable(
      {sch_fau_host_ureq_op, sch_fau_host_ureq_line0, sch_fau_host_ureq_rid}
  )));
  a_far_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_fau_far_ureq_valid && !sch_fau_alloc_far_ready) |=>
      (sch_fau_far_ureq_valid &&
       $stable(
      {sch_fau_far_ureq_op, sch_fau_far_ureq_line0, sch_fau_far_ureq_rid}
  )));
  a_eng_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_fau_eng_ureq_valid && !sch_fau_alloc_eng_ready) |=>
      (sch_fau_eng_ureq_valid && $stable(
      {sch_fau_eng_ureq_op, sch_fau_eng_ureq_line0,
                                          sch_fau_eng_ureq_line1, sch_fau_eng_ureq_pair,
                                          sch_fau_eng_ureq_rid}
  )));
  a_one_accept :
  assert property (@(posedge clk) disable iff (!check_on) $onehot0(
      {sch_fau_alloc_host_ready, sch_fau_alloc_far_ready, sch_fau_alloc_eng_ready}
  ));
  a_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_fau_host_ureq_valid || !sch_fau_alloc_host_ready) &&
      (sch_fau_far_ureq_valid || !sch_fau_alloc_far_ready) &&
      (sch_fau_eng_ureq_valid || !sch_fau_alloc_eng_ready));
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n && reset_seen |-> !(sch_fau_alloc_host_ready || sch_fau_alloc_far_ready ||
                   sch_fau_alloc_eng_ready));

  // Check the request id free list
  // The free list views read zero past the last id, so an id past RIDS-1
  // would be lost there
  a_free_pointers_in_range :
  assert property (@(posedge clk) disable iff (!check_on)
      int'(free_rd) < RIDS && int'(free_wr) < RIDS && int'(free_head) < RIDS);
  a_free_no_underflow :
  assert property (@(posedge clk) disable iff (!check_on) accept_fire |-> free_count != 0);
  a_free_no_overflow :
  assert property (@(posedge clk) disable iff (!check_on) free_count <= FREE_W'(RIDS));
  a_free_no_duplicate :
  assert property (@(posedge clk) disable iff (!check_on) accept_fire |-> !rqid_busy[accept_rqid]);
  a_free_only_used0 :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_sched_rqfree0_valid |-> rqid_busy[sch_fau_sched_rqfree0_rqid]);
  a_free_only_used1 :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_sched_rqfree1_valid |-> (rqid_busy[sch_fau_sched_rqfree1_rqid] &&
      !(sch_fau_sched_rqfree0_valid &&
        (sch_fau_sched_rqfree0_rqid == sch_fau_sched_rqfree1_rqid))));
  a_free_count_matches :
  assert property (@(posedge clk) disable iff (!check_on) free_count == FREE_W'(RIDS) - FREE_W'($countones(
      rqid_busy
  )));

  // Check the waiting slots named to the lookup stage
  a_slot_accept_free :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_accept_fire |-> !slot_busy[sch_fau_accept_slot]);
  a_slot_commit_used :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_a2_commit |-> slot_busy[done_slot]);
  a_slot_accept_matches :
  assert property (@(posedge clk) disable iff (!check_on) sch_fau_accept_fire == accept_fire);

  // Check the request fields the front-ends promise
  a_host_source :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_host_ureq_valid |-> (sch_fau_host_ureq_src == 2'd0 && !sch_fau_host_ureq_pair));
  a_far_source :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_far_ureq_valid |-> (sch_fau_far_ureq_src == 2'd1 &&
      (!sch_fau_far_ureq_pair || sch_fau_far_ureq_line0 != sch_fau_far_ureq_line1)));
  a_eng_source :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_eng_ureq_valid |-> (sch_fau_eng_ureq_src == 2'd2 &&
      (!sch_fau_eng_ureq_pair || sch_fau_eng_ureq_line0 != sch_fau_eng_ureq_line1)));

  // Check a single-line request names its line twice
  a_single_line_fields :
  assert property (@(posedge clk) disable iff (!check_on)
      (!sch_fau_host_ureq_valid || sch_fau_host_ureq_line1 == sch_fau_host_ureq_line0) &&
      (!sch_fau_far_ureq_valid || sch_fau_far_ureq_pair ||
       sch_fau_far_ureq_line1 == sch_fau_far_ureq_line0) &&
      (!sch_fau_eng_ureq_valid || sch_fau_eng_ureq_pair ||
       sch_fau_eng_ureq_line1 == sch_fau_eng_ureq_line0));

  // Remember each waiting request's lines and the requests accepted before it
  logic [41:0] wait_line0[16];
  logic [41:0] wait_line1[16];
  logic [15:0] wait_pair;
  logic [15:0] wait_before[16];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_pair <= '0;
      for (int s = 0; s < 16; s++) wait_before[s] <= '0;
    end else if (sch_fau_accept_fire) begin
      wait_line0[sch_fau_accept_slot] <= accept_line0;
      wait_line1[sch_fau_accept_slot] <= accept_line1;
      wait_pair[sch_fau_accept_slot] <= accept_pair;
      wait_before[sch_fau_accept_slot] <= slot_busy &
          ~(sch_fau_a2_commit ? (16'd1 << done_slot) : 16'd0);
      for (int s = 0; s < 16; s++) wait_before[s][sch_fau_accept_slot] <= 1'b0;
    end
  end

  function automatic logic shares_line(input int a, input int b);
    return wait_line0[a] == wait_line0[b] || (wait_pair[b] && wait_line0[a] == wait_line1[b]) ||
        (wait_pair[a] && wait_line1[a] == wait_line0[b]) ||
        (wait_pair[a] && wait_pair[b] && wait_line1[a] == wait_line1[b]);
  endfunction

  // Older requests that must be committed first: every older one of a host or
  // far slot ring, and the older engine requests on a shared line
  logic [15:0] commit_blocked;

  always_comb begin
    commit_blocked = '0;
    for (int s = 0; s < 16; s++) begin
      if (slot_busy[s] && wait_before[done_slot][s]) begin
        if (sch_fau_a2_src == 2'd2) commit_blocked[s] = (s >= 8) && shares_line(int'(done_slot), s);
        else commit_blocked[s] = (s[3:2] == done_slot[3:2]);
      end
    end
  end

  // Check arrival order at commit
  a_commit_in_order :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_a2_commit |-> commit_blocked == '0)
  else
    $error("sch_fau_alloc_in: slot %0d committed ahead of older slots %b",
           $sampled(done_slot), $sampled(commit_blocked));

endmodule

module sch_fau_alloc_pool_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       sch_fau_pool_accept,
    input logic       sch_fau_pool_full,
    input logic [2:0] sch_fau_pool_free_slot,
    input logic       sch_fau_pool_pick,
    input logic       sch_fau_pool_ready,
    input logic [2:0] sch_fau_pool_pick_slot,
    input logic       sch_fau_pool_kill,
    input logic       sch_fau_pool_fail,
    input logic       sch_fau_pool_done,
    input logic [2:0] sch_fau_a1_slot,
    input logic [2:0] sch_fau_a2_slot,
    input logic [7:0] eng_used,
    input logic [7:0] eng_flight,
    input logic [7:0] eng_ready
);

  logic reset_seen;
  logic check_on;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign check_on = rst_n && reset_seen;

  // Check the pool handshakes
  a_pool_accept_room :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_pool_accept |-> (!sch_fau_pool_full && !eng_used[sch_fau_pool_free_slot]));
  a_pool_pick_ready :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_pool_pick |-> (sch_fau_pool_ready && eng_ready[sch_fau_pool_pick_slot]));
  a_pool_kill_flight :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_pool_kill |-> eng_flight[sch_fau_a1_slot]);
  a_pool_end_flight :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_fau_pool_fail || sch_fau_pool_done) |-> eng_flight[sch_fau_a2_slot]);
  a_pool_one_end :
  assert property (@(posedge clk) disable iff (!check_on)
      !(sch_fau_pool_fail && sch_fau_pool_done));

  // Check the slot state
  a_pool_flight_used :
  assert property (@(posedge clk) disable iff (!check_on) (eng_flight & ~eng_used) == '0);
  a_pool_ready_idle :
  assert property (@(posedge clk) disable iff (!check_on)
      (eng_ready & (eng_flight | ~eng_used)) == '0);

endmodule

module sch_fau_alloc_checker #(
    parameter int LINES = 256,
    parameter int SET_WAYS = 8,
    parameter int LCT_ENTRIES = 128,
    parameter int HOST_RESERVE = 16,
    parameter int WAY_W = $clog2(LINES),
    parameter int SET_WAY_W = $clog2(SET_WAYS)
) (
    input logic         clk,
    input logic         rst_n,
    input logic [LINES-1:0] entry,
    input logic [LINES-1:0] tag_valid,
    input logic [LINES-1:0] drain,
    input logic [LINES-1:0] evict,
    input logic         a2_valid,
    input logic         a2_commit,
    input logic         a2_fail,
    input logic         a2_host,
    input logic         a2_pair,
    input logic [ 41:0] a2_line0,
    input logic [ 41:0] a2_line1,
    input logic [  3:0] a2_wait_slot,
    input logic [  1:0] need_entries,
    input logic         hit0,
    input logic         hit1,
    input logic [WAY_W-1:0] hit_way0,
    input logic [WAY_W-1:0] hit_way1,
    input logic [WAY_W-1:0] way0_final,
    input logic [WAY_W-1:0] way1_final,
    input logic         tag_write0,
    input logic         tag_write1,
    input logic         sch_fau_accept_fire,
    input logic [  3:0] sch_fau_accept_slot,
    input logic         claim_valid,
    input logic [  3:0] claim_slot,
    input logic         claim_host,
    input logic [  1:0] claim_entries
);

  logic reset_seen;
  logic check_on;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign check_on = rst_n && reset_seen;

  localparam int CLAIM_BOUND = 20000;

  // Shadow of the tag array
  logic [41:0] shadow_line[LINES];
  int unsigned claim_age;
  logic dup0;
  logic dup1;
  int other0;
  int other1;

  always_ff @(posedge clk) begin
    if (tag_write0) shadow_line[way0_final] <= a2_line0;
    if (tag_write1) shadow_line[way1_final] <= a2_line1;
  end

  // Look for the new line elsewhere in its set
  always_comb begin
    dup0 = 1'b0;
    dup1 = 1'b0;
    for (int w = 0; w < SET_WAYS; w++) begin
      other0 = (int'(way0_final) / SET_WAYS) * SET_WAYS + w;
      other1 = (int'(way1_final) / SET_WAYS) * SET_WAYS + w;
      if (tag_write0 && (other0 != int'(way0_final)) && tag_valid[other0] && !evict[other0] &&
          (shadow_line[other0] == a2_line0))
        dup0 = 1'b1;
      if (tag_write1 && (other1 != int'(way1_final)) && tag_valid[other1] && !evict[other1] &&
          (shadow_line[other1] == a2_line1))
        dup1 = 1'b1;
    end
  end

  // Stamp each waiting slot with its acceptance cycle, and time the claim
  longint unsigned cycle;
  longint unsigned stamp[16];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      claim_age <= 0;
    end else begin
      cycle <= cycle + 1;
      if (sch_fau_accept_fire) stamp[sch_fau_accept_slot] <= cycle;
      claim_age <= claim_valid ? claim_age + 1 : 0;
    end
  end

  wire a2_older = stamp[a2_wait_slot] < stamp[claim_slot];

  // Check the host reserve
  a_host_reserve :
  assert property (@(posedge clk) disable iff (!check_on)
      (a2_commit && !a2_host && (need_entries != 2'd0)) |->
      ($countones(entry) + 32'(need_entries) <= LCT_ENTRIES - HOST_RESERVE))
  else
    $error("sch_fau_alloc: %0d entries in use and %0d more for a request outside the host reserve",
           $countones($sampled(entry)), $sampled(need_entries));

  // Check the table size
  a_lct_limit :
  assert property (@(posedge clk) disable iff (!check_on) $countones(entry) <= LCT_ENTRIES);

  // Check exclusive line ownership
  a_line_unique0 :
  assert property (@(posedge clk) disable iff (!check_on) !dup0);
  a_line_unique1 :
  assert property (@(posedge clk) disable iff (!check_on) !dup1);
  a_hit_matches0 :
  assert property (@(posedge clk) disable iff (!check_on)
      (a2_commit && hit0) |-> (tag_valid[hit_way0] && (shadow_line[hit_way0] == a2_line0)));
  a_hit_matches1 :
  assert property (@(posedge clk) disable iff (!check_on)
      (a2_commit && a2_pair && hit1) |->
      (tag_valid[hit_way1] && (shadow_line[hit_way1] == a2_line1)));
  a_pair_two_lines :
  assert property (@(posedge clk) disable iff (!check_on)
      (a2_commit && a2_pair) |-> (a2_line0 != a2_line1));
  a_pair_two_ways :
  assert property (@(posedge clk) disable iff (!check_on)
      (a2_commit && a2_pair) |-> (way0_final != way1_final));
  a_victim_free0 :
  assert property (@(posedge clk) disable iff (!check_on)
      tag_write0 |-> (!entry[way0_final] && !drain[way0_final]));
  a_victim_free1 :
  assert property (@(posedge clk) disable iff (!check_on)
      tag_write1 |-> (!entry[way1_final] && !drain[way1_final]));
  a_no_join_draining :
  assert property (@(posedge clk) disable iff (!check_on)
      a2_commit |-> !(hit0 && drain[hit_way0]) && !(a2_pair && hit1 && drain[hit_way1]));

  // Check the claim goes to the oldest request that fails
  a_claim_taken :
  assert property (@(posedge clk) disable iff (!check_on)
      (a2_fail && !claim_valid) |=> (claim_valid && (claim_slot == $past(a2_wait_slot))));
  a_claim_to_older :
  assert property (@(posedge clk) disable iff (!check_on)
      (a2_fail && claim_valid && a2_older) |=>
      (claim_valid && (claim_slot == $past(a2_wait_slot))));
  a_claim_kept :
  assert property (@(posedge clk) disable iff (!check_on)
      (a2_fail && claim_valid && (a2_wait_slot != claim_slot) && !a2_older) |=>
      (claim_valid && $stable(claim_slot)));
  a_claim_released :
  assert property (@(posedge clk) disable iff (!check_on)
      (a2_commit && claim_valid && (a2_wait_slot == claim_slot)) |=> !claim_valid);
  a_claim_quiet :
  assert property (@(posedge clk) disable iff (!check_on)
      (!a2_valid && claim_valid) |=> (claim_valid && $stable(claim_slot)));

  // Entries free to the claimant and to the committing request, from the
  // true count of entries in use
  int unsigned used_now;
  int unsigned total_free;
  int unsigned general_free;
  int unsigned claim_free;
  int unsigned claim_left;
  logic younger_commit;

  always_comb begin
    used_now = $countones(entry);
    total_free = LCT_ENTRIES - used_now;
    general_free = (used_now >= LCT_ENTRIES - HOST_RESERVE) ? 0 : LCT_ENTRIES - HOST_RESERVE - used_now;
    claim_free = claim_host ? total_free : general_free;
    if (claim_host) claim_left = total_free - need_entries;
    else if (used_now + need_entries >= LCT_ENTRIES - HOST_RESERVE) claim_left = 0;
    else claim_left = LCT_ENTRIES - HOST_RESERVE - used_now - need_entries;
    younger_commit = a2_commit && claim_valid && (a2_wait_slot != claim_slot) && !a2_older;
  end

  // Check no younger request leaves the claimant's pool short of what the
  // claimant needs, and none joins a line while the claimant is short
  a_claim_withheld :
  assert property (@(posedge clk) disable iff (!check_on)
      (younger_commit && (need_entries != 2'd0)) |-> (claim_left >= claim_entries))
  else
    $error("sch_fau_alloc: slot %0d takes %0d entries, leaving %0d of the %0d the claimant needs",
           $sampled(a2_wait_slot), $sampled(need_entries), $sampled(claim_left),
           $sampled(claim_entries));
  a_claim_short_no_join :
  assert property (@(posedge clk) disable iff (!check_on)
      (younger_commit && (need_entries == 2'd0)) |-> (claim_free >= claim_entries))
  else
    $error("sch_fau_alloc: slot %0d joins a line while the claimant waits for %0d entries with %0d free",
           $sampled(a2_wait_slot), $sampled(claim_entries), $sampled(claim_free));

  // Check entries sit on tagged ways
  a_entry_tagged :
  assert property (@(posedge clk) disable iff (!check_on) (entry & ~tag_valid) == '0);

  // Check the oldest waiting request is served within a bound
  a_claim_progress :
  assert property (@(posedge clk) disable iff (!check_on) claim_age < CLAIM_BOUND);

  // A host request at allocation while the engine holds every entry outside
  // the host reserve
  c_engine_full_host :
  cover property (@(posedge clk) disable iff (!check_on)
      a2_valid && a2_host && ($countones(entry) >= LCT_ENTRIES - HOST_RESERVE));

endmodule

module sch_fau_alloc_lct_checker #(
    parameter int LINES = 256,
    parameter int RIDS = 160,
    parameter int WAY_W = $clog2(LINES),
    parameter int USED_W = $clog2(LINES + 1),
    parameter int COUNT_W = $clog2(RIDS + 1)
) (
    input logic         clk,
    input logic         rst_n,
    input logic         sch_fau_sched_issue_leave0_valid,
    input logic [WAY_W-1:0] sch_fau_sched_issue_leave0_way,
    input logic         sch_fau_sched_issue_leave1_valid,
    input logic [WAY_W-1:0] sch_fau_sched_issue_leave1_way,
    input logic         sch_fau_sched_release_leave0_valid,
    input logic [WAY_W-1:0] sch_fau_sched_release_leave0_way,
    input logic         sch_fau_sched_release_leave1_valid,
    input logic [WAY_W-1:0] sch_fau_sched_release_leave1_way,
    input logic         sch_fau_a2_commit,
    input logic         sch_fau_a2_pair,
    input logic [WAY_W-1:0] sch_fau_a2_way0,
    input logic [WAY_W-1:0] sch_fau_a2_way1,
    input logic [  1:0] sch_fau_a2_entries,
    input logic         sch_fau_a2_tag_write0,
    input logic [WAY_W-1:0] sch_fau_a2_tag_way0,
    input logic         sch_fau_a2_tag_write1,
    input logic [WAY_W-1:0] sch_fau_a2_tag_way1,
    input logic         sch_fau_a2_drain0,
    input logic [WAY_W-1:0] sch_fau_a2_drain_way0,
    input logic         sch_fau_a2_drain1,
    input logic [WAY_W-1:0] sch_fau_a2_drain_way1,
    input logic [USED_W:0] used_base,
    input logic [  1:0] used_add,
    input logic [USED_W:0] used_bound,
    input logic [  2:0] freed,
    input logic [LINES-1:0] entry,
    input logic [LINES-1:0] tag_valid,
    input logic [LINES-1:0] drain,
    input logic [LINES-1:0] evict,
    input logic [LINES-1:0] sch_fau_sched_busy,
    input logic [LINES-1:0] count_pending,
    input logic [COUNT_W*LINES-1:0] count_flat
);

  logic reset_seen;
  logic check_on;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign check_on = rst_n && reset_seen;

  // Busy ways of the cycle before
  logic [LINES-1:0] busy_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy_last <= '0;
    else busy_last <= sch_fau_sched_busy;
  end

  // Check a way turns busy only while requests are queued on it
  a_busy_rises_queued :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_fau_sched_busy & ~busy_last & ~entry) == '0);

  // Check conflict-table accounting
  wire [USED_W:0] used = used_base + (USED_W + 1)'(used_add) - (USED_W + 1)'(freed);

  a_lct_count :
  assert property (@(posedge clk) disable iff (!check_on) used == (USED_W + 1)'($countones(entry)));
  a_lct_bound :
  assert property (@(posedge clk) disable iff (!check_on) used_bound == used + (USED_W + 1)'(freed));
  a_lct_entries :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_a2_commit |-> (sch_fau_a2_entries <= 2'd2));
  a_leave_has_entry :
  assert property (@(posedge clk) disable iff (!check_on)
      (!sch_fau_sched_issue_leave0_valid || entry[sch_fau_sched_issue_leave0_way]) &&
      (!sch_fau_sched_issue_leave1_valid || entry[sch_fau_sched_issue_leave1_way]) &&
      (!sch_fau_sched_release_leave0_valid || entry[sch_fau_sched_release_leave0_way]) &&
      (!sch_fau_sched_release_leave1_valid || entry[sch_fau_sched_release_leave1_way]));
  a_evict_unpinned :
  assert property (@(posedge clk) disable iff (!check_on) (evict & entry) == '0);

  // Keep the per-way counts as they were when a commit changed them at once
  logic [COUNT_W-1:0] shadow_count[LINES];
  logic [COUNT_W-1:0] shadow_next[LINES];
  logic [LINES-1:0] count_off;
  logic [LINES-1:0] entry_off;

  always_comb begin
    for (int w = 0; w < LINES; w++) begin
      shadow_next[w] = shadow_count[w];
      if (sch_fau_a2_commit && (sch_fau_a2_way0 == w || (sch_fau_a2_pair && sch_fau_a2_way1 == w)))
        shadow_next[w] = shadow_next[w] + 1'b1;
      if (sch_fau_sched_issue_leave0_valid && sch_fau_sched_issue_leave0_way == w)
        shadow_next[w] = shadow_next[w] - 1'b1;
      if (sch_fau_sched_issue_leave1_valid && sch_fau_sched_issue_leave1_way == w)
        shadow_next[w] = shadow_next[w] - 1'b1;
      if (sch_fau_sched_release_leave0_valid && sch_fau_sched_release_leave0_way == w)
        shadow_next[w] = shadow_next[w] - 1'b1;
      if (sch_fau_sched_release_leave1_valid && sch_fau_sched_release_leave1_way == w)
        shadow_next[w] = shadow_next[w] - 1'b1;
      count_off[w] = shadow_count[w] !=
          count_flat[w*COUNT_W+:COUNT_W] + COUNT_W'(count_pending[w]);
      entry_off[w] = entry[w] != (shadow_count[w] != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int w = 0; w < LINES; w++) shadow_count[w] <= '0;
    end else begin
      for (int w = 0; w < LINES; w++) shadow_count[w] <= shadow_next[w];
    end
  end

  // Check the registered count change against the shadow, and the in-use
  // flag the lookup reads every cycle
  a_count_pending :
  assert property (@(posedge clk) disable iff (!check_on) count_off == '0)
  else $error("sch_fau_alloc_lct: count and pending change differ from the shadow at ways %h",
              $sampled(count_off));
  a_entry_shadow :
  assert property (@(posedge clk) disable iff (!check_on) entry_off == '0)
  else $error("sch_fau_alloc_lct: in-use flags differ from the shadow at ways %h",
              $sampled(entry_off));

  // Check the way flags
  a_tag_write_two_ways :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_fau_a2_tag_write0 && sch_fau_a2_tag_write1) |->
      (sch_fau_a2_tag_way0 != sch_fau_a2_tag_way1));
  a_drain_valid0 :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_a2_drain0 |-> (tag_valid[sch_fau_a2_drain_way0] && !drain[sch_fau_a2_drain_way0]));
  a_drain_valid1 :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_a2_drain1 |-> (tag_valid[sch_fau_a2_drain_way1] && !drain[sch_fau_a2_drain_way1]));
endmodule

module sch_fau_alloc_return_checker #(
    parameter int LINES = 256,
    parameter int RIDS = 160,
    parameter int WAY_W = $clog2(LINES),
    parameter int RQID_W = $clog2(RIDS)
) (
    input logic clk,
    input logic rst_n,
    input logic sch_fau_alloc_valid,
    input logic [RQID_W-1:0] sch_fau_alloc_rqid,
    input logic sch_fau_alloc_pair,
    input logic [WAY_W-1:0] sch_fau_alloc_way0,
    input logic [WAY_W-1:0] sch_fau_alloc_way1,
    input logic sch_fau_sched_issue_leave0_valid,
    input logic [WAY_W-1:0] sch_fau_sched_issue_leave0_way,
    input logic sch_fau_sched_issue_leave1_valid,
    input logic [WAY_W-1:0] sch_fau_sched_issue_leave1_way,
    input logic sch_fau_sched_release_leave0_valid,
    input logic [WAY_W-1:0] sch_fau_sched_release_leave0_way,
    input logic sch_fau_sched_release_leave1_valid,
    input logic [WAY_W-1:0] sch_fau_sched_release_leave1_way,
    input logic sch_fau_sched_rqfree0_valid,
    input logic [RQID_W-1:0] sch_fau_sched_rqfree0_rqid,
    input logic sch_fau_sched_rqfree1_valid,
    input logic [RQID_W-1:0] sch_fau_sched_rqfree1_rqid
);

  logic reset_seen;
  logic check_on;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign check_on = rst_n && reset_seen;

  // Count the requests queued on each way and the request ids the scheduler holds
  int unsigned queued[LINES];
  logic [RIDS-1:0] held;
  int unsigned leaves[LINES];
  logic [RIDS-1:0] held_after;
  logic queue_over;

  always_comb begin
    for (int w = 0; w < LINES; w++) leaves[w] = 0;
    if (sch_fau_sched_issue_leave0_valid) leaves[sch_fau_sched_issue_leave0_way]++;
    if (sch_fau_sched_issue_leave1_valid) leaves[sch_fau_sched_issue_leave1_way]++;
    if (sch_fau_sched_release_leave0_valid) leaves[sch_fau_sched_release_leave0_way]++;
    if (sch_fau_sched_release_leave1_valid) leaves[sch_fau_sched_release_leave1_way]++;
    held_after = held;
    if (sch_fau_sched_rqfree0_valid) held_after[sch_fau_sched_rqfree0_rqid] = 1'b0;
    if (sch_fau_sched_rqfree1_valid) held_after[sch_fau_sched_rqfree1_rqid] = 1'b0;
    queue_over = 1'b0;
    for (int w = 0; w < LINES; w++) begin
      if (queued[w] > leaves[w] + $countones(held_after)) queue_over = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
      for (int w = 0; w < LINES; w++) queued[w] <= 0;
    end else begin
      held <= held_after;
      if (sch_fau_alloc_valid) held[sch_fau_alloc_rqid] <= 1'b1;
      for (int w = 0; w < LINES; w++) begin
        queued[w] <= queued[w] - leaves[w] +
            ((sch_fau_alloc_valid && (sch_fau_alloc_way0 == w ||
              (sch_fau_alloc_pair && sch_fau_alloc_way1 == w))) ? 1 : 0);
      end
    end
  end

  // Check a request id comes back only while no way queues more requests than
  // the ids still held
  a_return_after_leave :
  assert property (@(posedge clk) disable iff (!check_on) !queue_over);

endmodule

bind sch_fau sch_fau_alloc_return_checker #(
    .LINES(LINES),
    .RIDS (RIDS)
) u_sch_fau_alloc_return_checker (
    .*
);
bind sch_fau_alloc_in sch_fau_alloc_in_checker #(
    .RIDS(RIDS)
) u_sch_fau_alloc_in_checker (.*);
bind sch_fau_alloc_pool sch_fau_alloc_pool_checker u_sch_fau_alloc_pool_checker (.*);
bind sch_fau_alloc sch_fau_alloc_checker #(
    .LINES       (LINES),
    .SET_WAYS    (SET_WAYS),
    .LCT_ENTRIES (LCT_ENTRIES),
    .HOST_RESERVE(HOST_RESERVE)
) u_sch_fau_alloc_checker (.*);
bind sch_fau_alloc_lct sch_fau_alloc_lct_checker #(
    .LINES(LINES),
    .RIDS (RIDS)
) u_sch_fau_alloc_lct_checker (.*);
