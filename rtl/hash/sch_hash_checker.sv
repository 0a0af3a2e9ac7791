// Hash unit checker
module sch_hash_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         sch_ctx_hash_req_valid,
    input logic         sch_hash_ctx_req_ready,
    input logic [  6:0] sch_ctx_hash_req_ctx,
    input logic [511:0] sch_ctx_hash_req_key,
    input logic [  6:0] sch_ctx_hash_req_keylen,
    input logic [ 31:0] sch_ctx_hash_req_seed1,
    input logic [ 31:0] sch_ctx_hash_req_seed2,
    input logic [  4:0] sch_ctx_hash_req_log2,
    input logic         sch_ctx_hash_req_mode,
    input logic         sch_hash_ctx_rsp_valid,
    input logic         sch_ctx_hash_rsp_ready,
    input logic [  6:0] sch_hash_ctx_rsp_ctx,
    input logic [ 29:0] sch_hash_ctx_rsp_bucket1,
    input logic [ 29:0] sch_hash_ctx_rsp_bucket2,
    input logic [ 15:0] sch_hash_ctx_rsp_tag,
    input logic         sch_bfs_hash_req_valid,
    input logic         sch_hash_bfs_req_ready,
    input logic [  7:0] sch_bfs_hash_req_tag,
    input logic         sch_bfs_hash_req_mode,
    input logic [  4:0] sch_bfs_hash_req_log2,
    input logic [ 31:0] sch_bfs_hash_req_seed1,
    input logic [ 31:0] sch_bfs_hash_req_seed2,
    input logic [ 29:0] sch_bfs_hash_req_bucket,
    input logic [511:0] sch_bfs_hash_req_line,
    input logic         sch_mov_hash_req_valid,
    input logic         sch_hash_mov_req_ready,
    input logic [  7:0] sch_mov_hash_req_tag,
    input logic         sch_mov_hash_req_mode,
    input logic [  4:0] sch_mov_hash_req_log2,
    input logic [ 31:0] sch_mov_hash_req_seed1,
    input logic [ 31:0] sch_mov_hash_req_seed2,
    input logic [ 29:0] sch_mov_hash_req_bucket,
    input logic [511:0] sch_mov_hash_req_line,
    input logic         sch_hash_bfs_rsp_valid,
    input logic         sch_bfs_hash_rsp_ready,
    input logic         sch_hash_mov_rsp_valid,
    input logic         sch_mov_hash_rsp_ready,
    input logic [  7:0] sch_hash_rsp_tag,
    input logic [239:0] sch_hash_rsp_other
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

  // Name the handshakes
  logic key_req_hs;
  logic key_rsp_hs;
  logic bfs_req_hs;
  logic bfs_rsp_hs;
  logic mov_req_hs;
  logic mov_rsp_hs;

  assign key_req_hs = sch_ctx_hash_req_valid && sch_hash_ctx_req_ready;
  assign key_rsp_hs = sch_hash_ctx_rsp_valid && sch_ctx_hash_rsp_ready;
  assign bfs_req_hs = sch_bfs_hash_req_valid && sch_hash_bfs_req_ready;
  assign bfs_rsp_hs = sch_hash_bfs_rsp_valid && sch_bfs_hash_rsp_ready;
  assign mov_req_hs = sch_mov_hash_req_valid && sch_hash_mov_req_ready;
  assign mov_rsp_hs = sch_hash_mov_rsp_valid && sch_mov_hash_rsp_ready;

  // Keep the requests in flight of each client in order
  logic [6:0] key_expect[$];
  logic [7:0] bfs_expect[$];
  logic [7:0] mov_expect[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_expect.delete();
      bfs_expect.delete();
      mov_expect.delete();
    end else begin
      if (key_rsp_hs && key_expect.size() > 0) void'(key_expect.pop_front());
      if (bfs_rsp_hs && bfs_expect.size() > 0) void'(bfs_expect.pop_front());
      if (mov_rsp_hs && mov_expect.size() > 0) void'(mov_expect.pop_front());
      if (key_req_hs) key_expect.push_back(sch_ctx_hash_req_ctx);
      if (bfs_req_hs) bfs_expect.push_back(sch_bfs_hash_req_tag);
      if (mov_req_hs) mov_expect.push_back(sch_mov_hash_req_tag);
    end
  end

  // Check the pipelines neither lose nor invent a request
  // Each path holds its stages and output register, plus one skid entry per
  // client while the pipeline stalls.
  a_key_depth :
  assert property (@(posedge clk) disable iff (!check_on) key_expect.size() <= 5);
  a_bucket_depth :
  assert property (@(posedge clk) disable iff (!check_on)
      bfs_expect.size() + mov_expect.size() <= 5);

  // Check each client gets its answers in request order
  a_key_order :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_hash_ctx_rsp_valid |-> key_expect.size() > 0 && sch_hash_ctx_rsp_ctx == key_expect[0])
  else $error("sch_hash: key answer for ctx %0d out of order", sch_hash_ctx_rsp_ctx);
  a_bfs_order :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_hash_bfs_rsp_valid |-> bfs_expect.size() > 0 && sch_hash_rsp_tag == bfs_expect[0])
  else $error("sch_hash: search answer for tag %0d out of order", sch_hash_rsp_tag);
  a_mov_order :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_hash_mov_rsp_valid |-> mov_expect.size() > 0 && sch_hash_rsp_tag == mov_expect[0])
  else $error("sch_hash: mover answer for tag %0d out of order", sch_hash_rsp_tag);

  // Check the requesters hold a request until it is taken
  a_key_req_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_ctx_hash_req_valid && !sch_hash_ctx_req_ready |=> sch_ctx_hash_req_valid && $stable(
      {sch_ctx_hash_req_ctx, sch_ctx_hash_req_key, sch_ctx_hash_req_keylen, sch_ctx_hash_req_seed1,
       sch_ctx_hash_req_seed2, sch_ctx_hash_req_log2, sch_ctx_hash_req_mode}
  ))
  else $error("sch_hash: key request dropped or changed before ready");
  a_bfs_req_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_bfs_hash_req_valid && !sch_hash_bfs_req_ready |=> sch_bfs_hash_req_valid && $stable(
      {sch_bfs_hash_req_tag, sch_bfs_hash_req_mode, sch_bfs_hash_req_log2, sch_bfs_hash_req_seed1,
       sch_bfs_hash_req_seed2, sch_bfs_hash_req_bucket, sch_bfs_hash_req_line}
  ))
  else $error("sch_hash: search request dropped or changed before ready");
  a_mov_req_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_mov_hash_req_valid && !sch_hash_mov_req_ready |=> sch_mov_hash_req_valid && $stable(
      {sch_mov_hash_req_tag, sch_mov_hash_req_mode, sch_mov_hash_req_log2, sch_mov_hash_req_seed1,
       sch_mov_hash_req_seed2, sch_mov_hash_req_bucket, sch_mov_hash_req_line}
  ))
  else $error("sch_hash: mover request dropped or changed before ready");

  // Check the key path latency is four cycles without backpressure
  a_key_latency :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_ctx_hash_req_valid && sch_hash_ctx_req_ready && sch_ctx_hash_rsp_ready)
      ##1 sch_ctx_hash_rsp_ready [*3] |=> sch_hash_ctx_rsp_valid);

  // Check one bucket response at a time
  a_bucket_one_rsp :
  assert property (@(posedge clk) disable iff (!check_on)
      !(sch_hash_bfs_rsp_valid && sch_hash_mov_rsp_valid));

  // Check responses hold while stalled
  a_key_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_hash_ctx_rsp_valid && !sch_ctx_hash_rsp_ready) |=>
      (sch_hash_ctx_rsp_valid && $stable(
      {sch_hash_ctx_rsp_ctx, sch_hash_ctx_rsp_bucket1,
                                         sch_hash_ctx_rsp_bucket2, sch_hash_ctx_rsp_tag}
  )));
  a_bfs_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_hash_bfs_rsp_valid && !sch_bfs_hash_rsp_ready) |=>
      (sch_hash_bfs_rsp_valid && $stable(
      {sch_hash_rsp_tag, sch_hash_rsp_other}
  )));
  a_mov_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_hash_mov_rsp_valid && !sch_mov_hash_rsp_ready) |=>
      (sch_hash_mov_rsp_valid && $stable(
      {sch_hash_rsp_tag, sch_hash_rsp_other}
  )));

  // Check nothing is offered or accepted during reset
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n && reset_seen |-> !(sch_hash_ctx_req_ready || sch_hash_bfs_req_ready ||
        sch_hash_mov_req_ready || sch_hash_ctx_rsp_valid || sch_hash_bfs_rsp_valid ||
        sch_hash_mov_rsp_valid));

endmodule

// Key path skid checker
module sch_hash_key_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         advance,
    input logic         req_take,
    input logic [  6:0] sch_ctx_hash_req_ctx,
    input logic         skid_valid,
    input logic         skid_load,
    input logic [  6:0] skid_ctx,
    input logic [511:0] skid_key,
    input logic [  6:0] skid_keylen,
    input logic [ 31:0] skid_adv1,
    input logic [ 31:0] skid_adv2,
    input logic [  4:0] skid_log2,
    input logic         skid_mode,
    input logic         valid_s1,
    input logic [  6:0] ctx_s1
);

  // Start checking one edge after reset is first seen low
  logic reset_seen;
  logic check_on;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign check_on = rst_n && reset_seen;

  // Load the skid only when it is empty
  a_skid_no_overwrite :
  assert property (@(posedge clk) disable iff (!check_on) skid_load |-> !skid_valid)
  else $error("sch_hash_key: request skid overwritten");

  // Park a request taken while the pipeline stalls
  a_skid_park :
  assert property (@(posedge clk) disable iff (!check_on)
      req_take && !advance |=> skid_valid && skid_ctx == $past(
      sch_ctx_hash_req_ctx
  ))
  else $error("sch_hash_key: stalled request not parked");

  // Hold the parked request until it enters stage 1
  a_skid_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      skid_valid && !advance |=> skid_valid && $stable(
      {skid_ctx, skid_key, skid_keylen, skid_adv1, skid_adv2, skid_log2, skid_mode}
  ))
  else $error("sch_hash_key: parked request lost or changed");

  // Move the parked request into stage 1 first
  a_skid_enters :
  assert property (@(posedge clk) disable iff (!check_on)
      skid_valid && advance |=> valid_s1 && !skid_valid && ctx_s1 == $past(
      skid_ctx
  ))
  else $error("sch_hash_key: parked request did not enter stage 1");

  // Never take a request while one is parked
  a_skid_blocks :
  assert property (@(posedge clk) disable iff (!check_on) skid_valid |-> !req_take)
  else $error("sch_hash_key: request taken past a parked one");

endmodule

// Bucket path skid checker
module sch_hash_bucket_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         advance,
    input logic         bfs_take,
    input logic         mov_take,
    input logic [  7:0] sch_bfs_hash_req_tag,
    input logic [  7:0] sch_mov_hash_req_tag,
    input logic         bfs_enter,
    input logic         mov_enter,
    input logic         bfs_skid_valid,
    input logic         mov_skid_valid,
    input logic         bfs_skid_load,
    input logic         mov_skid_load,
    input logic [  7:0] bfs_skid_tag,
    input logic [  7:0] mov_skid_tag,
    input logic         bfs_skid_mode,
    input logic         mov_skid_mode,
    input logic [  4:0] bfs_skid_log2,
    input logic [  4:0] mov_skid_log2,
    input logic [ 31:0] bfs_skid_seed1,
    input logic [ 31:0] mov_skid_seed1,
    input logic [ 31:0] bfs_skid_seed2,
    input logic [ 31:0] mov_skid_seed2,
    input logic [ 29:0] bfs_skid_bucket,
    input logic [ 29:0] mov_skid_bucket,
    input logic [511:0] bfs_skid_line,
    input logic [511:0] mov_skid_line,
    input logic         valid_s1,
    input logic         client_s1,
    input logic [  7:0] tag_s1
);

  // Start checking one edge after reset is first seen low
  logic reset_seen;
  logic check_on;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign check_on = rst_n && reset_seen;

  // Load a skid only when it is empty
  a_bfs_skid_no_overwrite :
  assert property (@(posedge clk) disable iff (!check_on) bfs_skid_load |-> !bfs_skid_valid)
  else $error("sch_hash_bucket: search skid overwritten");
  a_mov_skid_no_overwrite :
  assert property (@(posedge clk) disable iff (!check_on) mov_skid_load |-> !mov_skid_valid)
  else $error("sch_hash_bucket: mover skid overwritten");

  // Let one request at most enter stage 1
  a_one_enter :
  assert property (@(posedge clk) disable iff (!check_on) !(bfs_enter && mov_enter))
  else $error("sch_hash_bucket: both clients entered stage 1");

  // Never take a request while the client has one parked
  a_bfs_skid_blocks :
  assert property (@(posedge clk) disable iff (!check_on) bfs_skid_valid |-> !bfs_take)
  else $error("sch_hash_bucket: search request taken past a parked one");
  a_mov_skid_blocks :
  assert property (@(posedge clk) disable iff (!check_on) mov_skid_valid |-> !mov_take)
  else $error("sch_hash_bucket: mover request taken past a parked one");

  // Park a request that is taken but does not enter
  a_bfs_skid_park :
  assert property (@(posedge clk) disable iff (!check_on)
      bfs_take && !bfs_enter |=> bfs_skid_valid && bfs_skid_tag == $past(
      sch_bfs_hash_req_tag
  ))
  else $error("sch_hash_bucket: search request not parked");
  a_mov_skid_park :
  assert property (@(posedge clk) disable iff (!check_on)
      mov_take && !mov_enter |=> mov_skid_valid && mov_skid_tag == $past(
      sch_mov_hash_req_tag
  ))
  else $error("sch_hash_bucket: mover request not parked");

  // Hold a parked request until it enters stage 1
  a_bfs_skid_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      bfs_skid_valid && !bfs_enter |=> bfs_skid_valid && $stable(
      {bfs_skid_tag, bfs_skid_mode, bfs_skid_log2, bfs_skid_seed1, bfs_skid_seed2,
       bfs_skid_bucket, bfs_skid_line}
  ))
  else $error("sch_hash_bucket: parked search request lost or changed");
  a_mov_skid_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      mov_skid_valid && !mov_enter |=> mov_skid_valid && $stable(
      {mov_skid_tag, mov_skid_mode, mov_skid_log2, mov_skid_seed1, mov_skid_seed2,
       mov_skid_bucket, mov_skid_line}
  ))
  else $error("sch_hash_bucket: parked mover request lost or changed");

  // Move a parked request into stage 1 when it enters
  a_bfs_skid_enters :
  assert property (@(posedge clk) disable iff (!check_on)
      bfs_skid_valid && bfs_enter |=> valid_s1 && !client_s1 && !bfs_skid_valid && tag_s1 == $past(
      bfs_skid_tag
  ))
  else $error("sch_hash_bucket: parked search request did not enter stage 1");
  a_mov_skid_enters :
  assert property (@(posedge clk) disable iff (!check_on)
      mov_skid_valid && mov_enter |=> valid_s1 && client_s1 && !mov_skid_valid && tag_s1 == $past(
      mov_skid_tag
  ))
  else $error("sch_hash_bucket: parked mover request did not enter stage 1");

  // Let neither client lose the round robin twice in a row
  logic bfs_passed;
  logic mov_passed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bfs_passed <= 1'b0;
      mov_passed <= 1'b0;
    end else begin
      if (bfs_enter) bfs_passed <= 1'b0;
      else if (mov_enter && (bfs_skid_valid || bfs_take)) bfs_passed <= 1'b1;
      if (mov_enter) mov_passed <= 1'b0;
      else if (bfs_enter && (mov_skid_valid || mov_take)) mov_passed <= 1'b1;
    end
  end

  a_bfs_fair :
  assert property (@(posedge clk) disable iff (!check_on) bfs_passed |-> !mov_enter)
  else $error("sch_hash_bucket: search request passed over twice");
  a_mov_fair :
  assert property (@(posedge clk) disable iff (!check_on) mov_passed |-> !bfs_enter)
  else $error("sch_hash_bucket: mover request passed over twice");

endmodule

bind sch_hash sch_hash_checker u_sch_hash_checker (.*);
bind sch_hash_key sch_hash_key_checker u_sch_hash_key_checker (.*);
bind sch_hash_bucket sch_hash_bucket_checker u_sch_hash_bucket_checker (.*);
