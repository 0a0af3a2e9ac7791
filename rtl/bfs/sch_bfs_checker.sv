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
    input logic [71:0] cap,
    input logic [63:0] land_busy,
    input logic [ 6:0] ready_count,
    input logic [ 3:0] hq_count,
    input logic [ 7:0] hq_tag,
    input logic [ 2:0] freq_count,
    input logic        walk_ren,
    input logic        issue_node
);

  localparam int SEARCHES = 8;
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
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !sch_bfs_ctx_req_ready &&
      !sch_bfs_fau_rsp_ready && !sch_bfs_hash_rsp_ready && !sch_bfs_fau_req_valid &&
      !sch_bfs_hash_req_valid && !sch_bfs_mov_path_valid)
  else $error("sch_bfs: ready or valid high in reset");

  // Outputs hold until taken
  a_fau_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_bfs_fau_req_valid && !sch_fau_bfs_req_ready |=> sch_bfs_fau_req_valid && $stable(
      {sch_bfs_fau_req_op, sch_bfs_fau_req_tag, sch_bfs_fau_req_table, sch_bfs_fau_req_line0,
       sch_bfs_fau_req_wide}
  ))
  else $error("sch_bfs: bucket read dropped or changed before ready");

  a_hash_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_bfs_hash_req_valid && !sch_hash_bfs_req_ready |=> sch_bfs_hash_req_valid && $stable(
      {sch_bfs_hash_req_tag, sch_bfs_hash_req_mode, sch_bfs_hash_req_log2, sch_bfs_hash_req_seed1,
       sch_bfs_hash_req_seed2, sch_bfs_hash_req_bucket, sch_bfs_hash_req_line}
  ))
  else $error("sch_bfs: hash request dropped or changed before ready");

  a_path_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_bfs_mov_path_valid && !sch_mov_bfs_path_ready |=> sch_bfs_mov_path_valid && $stable(
      {sch_bfs_mov_path_ctx, sch_bfs_mov_path_found, sch_bfs_mov_path_length,
       sch_bfs_mov_path_bucket, sch_bfs_mov_path_slot, sch_bfs_mov_path_new}
  ))
  else $error("sch_bfs: path dropped or changed before ready");

  // Responses are never held once out of reset
  a_rsp_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_fau_bfs_rsp_valid |-> sch_bfs_fau_rsp_ready)
  else $error("sch_bfs: bucket data held");

  a_hash_rsp_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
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
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_bfs_fau_req_valid |-> sch_bfs_fau_req_op == EOP_RD1 &&
      sch_bfs_fau_req_line1 == sch_bfs_fau_req_line0 && sch_bfs_fau_req_tag < 8'(LANDS))
  else $error("sch_bfs: bucket read is not a one-line RD1");

  a_req_tag_unique :
  assert property (@(posedge clk) disable iff (!rst_n) req_hs |-> !tag_live[sch_bfs_fau_req_tag])
  else $error("sch_bfs: read tag 0x%02x reused in flight", sch_bfs_fau_req_tag);

  a_req_tag_landed :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_bfs_fau_req_valid |-> land_busy[sch_bfs_fau_req_tag[5:0]])
  else $error("sch_bfs: read tag 0x%02x has no landing entry", sch_bfs_fau_req_tag);

  a_rsp_tag_known :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_hs |-> tag_live[sch_fau_bfs_rsp_tag])
  else $error("sch_bfs: bucket data for idle tag 0x%02x", sch_fau_bfs_rsp_tag);

  a_rsp_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_hs |-> sch_fau_bfs_rsp_last)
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
  assert property (@(posedge clk) disable iff (!rst_n)
      hrsp_hs |-> hash_expect.size() > 0 && sch_hash_rsp_tag == hash_expect[0] &&
      hq_tag == sch_hash_rsp_tag)
  else $error("sch_bfs: hash result tag 0x%02x out of order", sch_hash_rsp_tag);

  // Queues stay within their depth
  a_ready_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ready_count <= 7'(LANDS))
  else $error("sch_bfs: landing queue overflow");

  a_hq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) hq_count <= 4'(HQ_DEPTH))
  else $error("sch_bfs: hash owner queue overflow");

  a_freq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) freq_count <= 3'(REQ_DEPTH))
  else $error("sch_bfs: read request queue overflow");

  a_hq_covers_hash :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(hq_count) == hash_expect.size())
  else $error("sch_bfs: hash owner queue lost step with the hash unit");

  // Store read port has one user per cycle
  a_store_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n) !(walk_ren && issue_node))
  else $error("sch_bfs: walk and issue read the parent store together");

  // Per-search bounds
  for (genvar search = 0; search < SEARCHES; search++) begin : g_search
    a_pending_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        pending[search*7+:7] <= 7'(LANDS + HQ_DEPTH + 2))
    else $error("sch_bfs: search %0d pending count wrapped", search);

    a_idle_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
        !active[search] |-> pending[search*7+:7] == 0)
    else $error("sch_bfs: idle search %0d has reads in flight", search);

    a_count_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
        active[search] |-> count[search*9+:9] <= cap[search*9+:9] && cap[search*9+:9] <= 256)
    else $error("sch_bfs: search %0d holds more nodes than its budget", search);
  end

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
  assert property (@(posedge clk) disable iff (!rst_n) ctx_hs |-> !ctx_live[sch_ctx_bfs_req_ctx])
  else $error("sch_bfs: second search for context %0d", sch_ctx_bfs_req_ctx);

  a_path_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_bfs_mov_path_valid |-> ctx_live[sch_bfs_mov_path_ctx])
  else $error("sch_bfs: path for context %0d with no search", sch_bfs_mov_path_ctx);

  // A finished path waiting for the mover no longer holds its search
  a_search_bound :
  assert property (@(posedge clk) disable iff (!rst_n) live_count <= SEARCHES + 1)
  else $error("sch_bfs: more than eight searches in flight");

  a_path_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_bfs_mov_path_valid |-> sch_bfs_mov_path_length <= sch_bfs_mov_path_kick &&
      sch_bfs_mov_path_length <= 8 && (sch_bfs_mov_path_found || sch_bfs_mov_path_length == 0))
  else $error("sch_bfs: path of %0d moves over the kick limit", sch_bfs_mov_path_length);

  a_path_root :
  assert property (@(posedge clk) disable iff (!rst_n)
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

endmodule

bind sch_bfs sch_bfs_checker u_sch_bfs_checker (
    .*,
    .active     (sch_bfs_active),
    .pending    (sch_bfs_pending),
    .count      (sch_bfs_count),
    .cap        (sch_bfs_cap_all),
    .land_busy  (sch_bfs_land_busy),
    .ready_count(sch_bfs_ready_count),
    .hq_count   (sch_bfs_hq_count),
    .hq_tag     (sch_bfs_hq_tag),
    .freq_count (sch_bfs_freq_count),
    .walk_ren   (sch_bfs_walk_ren),
    .issue_node (sch_bfs_issue_node)
);
