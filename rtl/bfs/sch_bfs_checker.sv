// sch_bfs assertions
module sch_bfs_checker (
    input logic clk,
    input logic rst_n,

    input logic       sch_ctx_bfs_req_valid,
    input logic       sch_bfs_ctx_req_ready,
    input logic [6:0] sch_ctx_bfs_req_ctx,

    input logic        sch_bfs_fau_req_valid,
    input logic        sch_fau_bfs_req_ready,
    input logic [ 2:0] sch_bfs_fau_req_op,
    input logic [ 7:0] sch_bfs_fau_req_tag,
    input logic [ 5:0] sch_bfs_fau_req_table,
    input logic [41:0] sch_bfs_fau_req_line0,
    input logic [41:0] sch_bfs_fau_req_line1,
    input logic        sch_bfs_fau_req_wide,
    input logic        sch_fau_bfs_rsp_valid,
    input logic        sch_bfs_fau_rsp_ready,
    input logic [ 7:0] sch_fau_bfs_rsp_tag,
    input logic        sch_fau_bfs_rsp_last,

    input logic         sch_bfs_hash_req_valid,
    input logic         sch_hash_bfs_req_ready,
    input logic [  7:0] sch_bfs_hash_req_tag,
    input logic         sch_bfs_hash_req_mode,
    input logic [  4:0] sch_bfs_hash_req_log2,
    input logic [ 31:0] sch_bfs_hash_req_seed1,
    input logic [ 31:0] sch_bfs_hash_req_seed2,
    input logic [ 29:0] sch_bfs_hash_req_bucket,
    input logic [511:0] sch_bfs_hash_req_line,
    input logic         sch_hash_bfs_rsp_valid,
    input logic         sch_bfs_hash_rsp_ready,
    input logic [  7:0] sch_hash_rsp_tag,

    input logic         sch_bfs_mov_path_valid,
    input logic         sch_bfs_reg_err_valid,
    input logic         sch_mov_bfs_path_ready,
    input logic [  6:0] sch_bfs_mov_path_ctx,
    input logic [  3:0] sch_bfs_mov_path_kick,
    input logic [ 29:0] sch_bfs_mov_path_bucket1,
    input logic [ 29:0] sch_bfs_mov_path_bucket2,
    input logic [127:0] sch_bfs_mov_path_new,
    input logic         sch_bfs_mov_path_found,
    input logic [  3:0] sch_bfs_mov_path_length,
    input logic [269:0] sch_bfs_mov_path_bucket,
    input logic [ 26:0] sch_bfs_mov_path_slot,

    // Inside the unit
    input logic [ 7:0] active,
    input logic [55:0] pending,
    input logic [71:0] count,
    input logic [71:0] reads,
    input logic [71:0] budget,
    input logic        accept,
    input logic [ 2:0] alloc,
    input logic        i2_valid,
    input logic [ 2:0] i2_search,
    input logic        i2_root,
    input logic [29:0] i2_bucket,
    input logic        i2_seen,
    input logic        i2_full,
    input logic        i2_read,
    input logic        i2_revisit,
    input logic [63:0] land_busy,
    input logic [ 6:0] ready_count,
    input logic [ 3:0] hq_count,
    input logic [ 7:0] hq_tag,
    input logic [ 2:0] freq_count,
    input logic        walk_ren,
    input logic [ 7:0] walk_ren_bank,
    input logic        issue_node,
    input logic [ 7:0] grant,
    input logic [ 7:0] spent,
    input logic [ 7:0] open_level,
    input logic [71:0] issue,
    input logic [71:0] lend
);

  // Start checking one edge after reset is first seen low
  // Reset is held low from time zero with no falling edge, so the first edge
  // still shows the start values of the flops.
  logic reset_seen;
  logic check_on;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign check_on = rst_n && reset_seen;

  localparam int SEARCHES = 8;
  localparam int NODES = 256;
  localparam int WAYS = 8;
  localparam int SET_W = 7;
  localparam int LANDS = 64;
  localparam int HQ_DEPTH = 8;
  localparam int REQ_DEPTH = 4;
  localparam logic [2:0] EOP_RD1 = 3'd0;

  logic ctx_hs, req_hs, rsp_hs, hreq_hs, hrsp_hs, path_hs;
  assign ctx_hs  = sch_ctx_bfs_req_valid && sch_bfs_ctx_req_ready;
  assign req_hs  = sch_bfs_fau_req_valid && sch_fau_bfs_req_ready;
  assign rsp_hs  = sch_fau_bfs_rsp_valid && sch_bfs_fau_rsp_ready;
  assign hreq_hs = sch_bfs_hash_req_valid && sch_hash_bfs_req_ready;
  assign hrsp_hs = sch_hash_bfs_rsp_valid && sch_bfs_hash_rsp_ready;
  assign path_hs = sch_bfs_mov_path_valid && sch_mov_bfs_path_ready;

  // Nothing accepted or offered in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_seen |->
      !sch_bfs_ctx_req_ready && !sch_bfs_fau_rsp_ready && !sch_bfs_hash_rsp_ready &&
      !sch_bfs_fau_req_valid && !sch_bfs_hash_req_valid && !sch_bfs_mov_path_valid &&
      !sch_bfs_reg_err_valid)
  else $error("sch_bfs: ready or valid high in reset");

  // Outputs hold until taken
  a_fau_req_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_bfs_fau_req_valid && !sch_fau_bfs_req_ready |=> sch_bfs_fau_req_valid && $stable(
      {sch_bfs_fau_req_op, sch_bfs_fau_req_tag, sch_bfs_fau_req_table, sch_bfs_fau_req_line0,
       sch_bfs_fau_req_wide}
  ))
  else $error("sch_bfs: bucket read dropped or changed before ready");

  a_hash_req_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_bfs_hash_req_valid && !sch_hash_bfs_req_ready |=> sch_bfs_hash_req_valid && $stable(
      {sch_bfs_hash_req_tag, sch_bfs_hash_req_mode, sch_bfs_hash_req_log2, sch_bfs_hash_req_seed1,
       sch_bfs_hash_req_seed2, sch_bfs_hash_req_bucket, sch_bfs_hash_req_line}
  ))
  else $error("sch_bfs: hash request dropped or changed before ready");

  a_path_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_bfs_mov_path_valid && !sch_mov_bfs_path_ready |=> sch_bfs_mov_path_valid && $stable(
      {sch_bfs_mov_path_ctx, sch_bfs_mov_path_found, sch_bfs_mov_path_length,
       sch_bfs_mov_path_bucket, sch_bfs_mov_path_slot, sch_bfs_mov_path_new}
  ))
  else $error("sch_bfs: path dropped or changed before ready");

  // Responses are never held once out of reset
  a_rsp_ready :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_bfs_rsp_valid |-> sch_bfs_fau_rsp_ready)
  else $error("sch_bfs: bucket data held");

  a_hash_rsp_ready :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_hash_bfs_rsp_valid |-> sch_bfs_hash_rsp_ready)
  else $error("sch_bfs: hash result held");

  // Bucket reads: RD1 of one line, tags unique in flight, one beat each
  logic [255:0] tag_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_live <= '0;
    end else begin
      if (rsp_hs) tag_live[sch_fau_bfs_rsp_tag] <= 1'b0;
      if (req_hs) tag_live[sch_bfs_fau_req_tag] <= 1'b1;
    end
  end

  a_req_shape :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_bfs_fau_req_valid |-> sch_bfs_fau_req_op == EOP_RD1 &&
      sch_bfs_fau_req_line1 == sch_bfs_fau_req_line0 && sch_bfs_fau_req_tag < 8'(LANDS))
  else $error("sch_bfs: bucket read is not a one-line RD1");

  a_req_tag_unique :
  assert property (@(posedge clk) disable iff (!check_on) req_hs |-> !tag_live[sch_bfs_fau_req_tag])
  else $error("sch_bfs: read tag 0x%02x reused in flight", sch_bfs_fau_req_tag);

  a_req_tag_landed :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_bfs_fau_req_valid |-> land_busy[sch_bfs_fau_req_tag[5:0]])
  else $error("sch_bfs: read tag 0x%02x has no landing entry", sch_bfs_fau_req_tag);

  a_rsp_tag_known :
  assert property (@(posedge clk) disable iff (!check_on) rsp_hs |-> tag_live[sch_fau_bfs_rsp_tag])
  else $error("sch_bfs: bucket data for idle tag 0x%02x", sch_fau_bfs_rsp_tag);

  a_rsp_one_beat :
  assert property (@(posedge clk) disable iff (!check_on) rsp_hs |-> sch_fau_bfs_rsp_last)
  else $error("sch_bfs: bucket data of tag 0x%02x has a second beat", sch_fau_bfs_rsp_tag);

  // Hash results return in request order
  logic [7:0] hash_expect[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hash_expect.delete();
    end else begin
      if (hrsp_hs && hash_expect.size() > 0) void'(hash_expect.pop_front());
      if (hreq_hs) hash_expect.push_back(sch_bfs_hash_req_tag);
    end
  end

  a_hash_rsp_expected :
  assert property (@(posedge clk) disable iff (!check_on)
      hrsp_hs |-> hash_expect.size() > 0 && sch_hash_rsp_tag == hash_expect[0] &&
      hq_tag == sch_hash_rsp_tag)
  else $error("sch_bfs: hash result tag 0x%02x out of order", sch_hash_rsp_tag);

  // Queues stay within their depth
  a_ready_bound :
  assert property (@(posedge clk) disable iff (!check_on) ready_count <= 7'(LANDS))
  else $error("sch_bfs: landing queue overflow");

  a_hq_bound :
  assert property (@(posedge clk) disable iff (!check_on) hq_count <= 4'(HQ_DEPTH))
  else $error("sch_bfs: hash owner queue overflow");

  a_freq_bound :
  assert property (@(posedge clk) disable iff (!check_on) freq_count <= 3'(REQ_DEPTH))
  else $error("sch_bfs: read request queue overflow");

  a_hq_covers_hash :
  assert property (@(posedge clk) disable iff (!check_on) 32'(hq_count) == hash_expect.size())
  else $error("sch_bfs: hash owner queue lost step with the hash unit");

  // Store read port has one user per cycle
  a_store_one_reader :
  assert property (@(posedge clk) disable iff (!check_on) !(walk_ren && issue_node))
  else $error("sch_bfs: walk and issue read the parent store together");

  // Bank copies of the walk read flag agree
  a_walk_ren_copies :
  assert property (@(posedge clk) disable iff (!check_on) walk_ren_bank == {8{walk_ren}})
  else $error("sch_bfs: walk read flag copies disagree");

  // At most one search is granted the store
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!check_on) $onehot0(grant))
  else $error("sch_bfs: store grant 0x%02x is not one-hot", grant);

  // Per-search bounds
  for (genvar search = 0; search < SEARCHES; search++) begin : g_search
    a_pending_bound :
    assert property (@(posedge clk) disable iff (!check_on)
        pending[search*7+:7] <= 7'(LANDS + HQ_DEPTH + 2))
    else $error("sch_bfs: search %0d pending count wrapped", search);

    a_idle_quiet :
    assert property (@(posedge clk) disable iff (!check_on)
        !active[search] |-> pending[search*7+:7] == 0)
    else $error("sch_bfs: idle search %0d has reads in flight", search);

    a_spent_exact :
    assert property (@(posedge clk) disable iff (!check_on)
        active[search] |-> spent[search] == (reads[search*9+:9] >= budget[search*9+:9]))
    else $error("sch_bfs: search %0d budget flag out of step with its reads", search);

    a_open_exact :
    assert property (@(posedge clk) disable iff (!check_on)
        open_level[search] == (issue[search*9+:9] != lend[search*9+:9]))
    else $error("sch_bfs: search %0d level flag out of step with its counters", search);

    a_count_cap :
    assert property (@(posedge clk) disable iff (!check_on)
        active[search] |-> count[search*9+:9] <= 9'(NODES))
    else $error("sch_bfs: search %0d holds more than %0d nodes", search, NODES);

    a_reads_budget :
    assert property (@(posedge clk) disable iff (!check_on)
        active[search] |-> reads[search*9+:9] <= budget[search*9+:9])
    else $error("sch_bfs: search %0d read more buckets than its budget", search);
  end

  // Shadow every search's reads and index sets, keyed by a run number per
  // search so that a new search starts empty. Run numbers are never reset, so
  // entries left from before a reset cannot match.
  int unsigned run[SEARCHES];
  int unsigned next_run;
  bit reached[bit [71:0]];
  int unsigned set_fill[bit [71:0]];
  logic [71:0] bucket_key;
  logic [71:0] set_key;
  logic model_reached;
  int unsigned model_fill;

  always_comb begin
    bucket_key = {3'(i2_search), 32'(run[i2_search]), 7'd0, i2_bucket};
    set_key = {3'(i2_search), 32'(run[i2_search]), 30'd0, i2_bucket[SET_W-1:0]};
    model_reached = reached.exists(bucket_key);
    model_fill = set_fill.exists(set_key) ? set_fill[set_key] : 0;
  end

  always @(posedge clk) begin
    if (check_on && accept) begin
      run[alloc] <= next_run;
      next_run <= next_run + 1;
    end
  end

  // Write the shadow with blocking assignments, which dynamic arrays need.
  // The assertions sample it before the edge.
  always @(posedge clk) begin
    if (check_on && i2_read) begin
      reached[bucket_key] = 1'b1;
      if (model_fill < WAYS) set_fill[set_key] = model_fill + 1;
    end
  end

  // A skipped bucket was read before, and a bucket is read twice only once its set is full
  a_revisit_exact :
  assert property (@(posedge clk) disable iff (!check_on) i2_revisit |-> model_reached)
  else $error("sch_bfs: search %0d skipped bucket 0x%08x that it never read", i2_search, i2_bucket);

  a_reread_full :
  assert property (@(posedge clk) disable iff (!check_on) i2_read && model_reached |-> i2_full)
  else $error("sch_bfs: search %0d read bucket 0x%08x again with room in its set", i2_search,
              i2_bucket);

  a_index_fill :
  assert property (@(posedge clk) disable iff (!check_on)
      i2_valid |-> i2_full == (model_fill >= WAYS) && (i2_seen == model_reached || i2_full))
  else $error("sch_bfs: index set of bucket 0x%08x out of step, fill %0d", i2_bucket, model_fill);

  a_root_read :
  assert property (@(posedge clk) disable iff (!check_on) i2_valid && i2_root |-> i2_read)
  else $error("sch_bfs: search %0d skipped a starting bucket", i2_search);

  // Each request is answered exactly once with a path that fits the kick limit
  logic [127:0] ctx_live;
  int unsigned live_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_live <= '0;
    end else begin
      if (path_hs) ctx_live[sch_bfs_mov_path_ctx] <= 1'b0;
      if (ctx_hs) ctx_live[sch_ctx_bfs_req_ctx] <= 1'b1;
    end
  end

  assign live_count = $countones(ctx_live);

  a_ctx_unique :
  assert property (@(posedge clk) disable iff (!check_on) ctx_hs |-> !ctx_live[sch_ctx_bfs_req_ctx])
  else $error("sch_bfs: second search for context %0d", sch_ctx_bfs_req_ctx);

  a_path_owned :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_bfs_mov_path_valid |-> ctx_live[sch_bfs_mov_path_ctx])
  else $error("sch_bfs: path for context %0d with no search", sch_bfs_mov_path_ctx);

  // A finished path waiting for the mover no longer holds its search
  a_search_bound :
  assert property (@(posedge clk) disable iff (!check_on) live_count <= SEARCHES + 1)
  else $error("sch_bfs: more than eight searches in flight");

  a_path_length :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_bfs_mov_path_valid |-> sch_bfs_mov_path_length <= sch_bfs_mov_path_kick &&
      sch_bfs_mov_path_length <= 8 && (sch_bfs_mov_path_found || sch_bfs_mov_path_length == 0))
  else $error("sch_bfs: path of %0d moves over the kick limit", sch_bfs_mov_path_length);

  // A path never holds a bucket twice
  logic path_repeat;

  always_comb begin
    path_repeat = 1'b0;
    for (int entry = 0; entry < 9; entry++) begin
      for (int later = entry + 1; later < 9; later++) begin
        if (later <= int'(sch_bfs_mov_path_length) &&
            sch_bfs_mov_path_bucket[entry*30+:30] == sch_bfs_mov_path_bucket[later*30+:30])
          path_repeat = 1'b1;
      end
    end
  end

  a_path_distinct :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_bfs_mov_path_valid && sch_bfs_mov_path_found |-> !path_repeat)
  else $error("sch_bfs: path of context %0d holds a bucket twice", sch_bfs_mov_path_ctx);

  a_path_root :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_bfs_mov_path_valid && sch_bfs_mov_path_found |->
      sch_bfs_mov_path_bucket[29:0] == sch_bfs_mov_path_bucket1 ||
      sch_bfs_mov_path_bucket[29:0] == sch_bfs_mov_path_bucket2)
  else
    $error(
        "sch_bfs: path of context %0d does not start at a candidate bucket", sch_bfs_mov_path_ctx
    );

  // Paths worth seeing
  c_path_found :
  cover property (@(posedge clk) path_hs && sch_bfs_mov_path_found && sch_bfs_mov_path_length > 1);
  c_path_failed :
  cover property (@(posedge clk) path_hs && !sch_bfs_mov_path_found);
  c_revisit :
  cover property (@(posedge clk) i2_revisit);
  c_index_full :
  cover property (@(posedge clk) i2_valid && i2_full);

endmodule

bind sch_bfs sch_bfs_checker u_sch_bfs_checker (
    .*,
    .active     (sch_bfs_active),
    .pending    (sch_bfs_pending),
    .count      (sch_bfs_count),
    .reads      (sch_bfs_reads),
    .budget     (sch_bfs_budget_all),
    .accept     (sch_bfs_accept),
    .alloc      (sch_bfs_alloc),
    .i2_valid   (sch_bfs_i2_valid),
    .i2_search  (sch_bfs_i2_search),
    .i2_root    (sch_bfs_i2_root),
    .i2_bucket  (sch_bfs_i2_bucket),
    .i2_seen    (sch_bfs_i2_seen),
    .i2_full    (sch_bfs_i2_full),
    .i2_read    (sch_bfs_i2_read),
    .i2_revisit (sch_bfs_i2_revisit),
    .land_busy  (sch_bfs_land_busy),
    .ready_count(sch_bfs_ready_count),
    .hq_count   (sch_bfs_hq_count),
    .hq_tag     (sch_bfs_hq_tag),
    .freq_count (sch_bfs_freq_count),
    .walk_ren   (sch_bfs_walk_ren),
    .walk_ren_bank(sch_bfs_walk_ren_bank),
    .issue_node (sch_bfs_issue_node),
    .grant      (sch_bfs_grant),
    .spent      (sch_bfs_spent),
    .open_level (sch_bfs_open),
    .issue      (sch_bfs_issue),
    .lend       (sch_bfs_lend)
);
