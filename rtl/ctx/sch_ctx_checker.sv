// sch_ctx assertions
module sch_ctx_checker (
    input logic clk,
    input logic rst_n,

    input logic sch_qm_ctx_cmd_valid,
    input logic sch_ctx_qm_cmd_ready,
    input logic sch_ctx_reg_enable_ready,
    input logic sch_ctx_hash_rsp_ready,
    input logic sch_ctx_cmp_rsp_ready,
    input logic sch_ctx_fau_rsp_ready,
    input logic sch_ctx_mov_lock_ready,
    input logic sch_ctx_mov_done_ready,
    input logic sch_ctx_reg_desc_valid,
    input logic sch_ctx_reg_inflight_valid,
    input logic sch_ctx_reg_ready_valid,
    input logic sch_ctx_reg_ready_stash_error,
    input logic sch_ctx_reg_resize_valid,
    input logic sch_ctx_reg_err_valid,
    input logic sch_ctx_cmp_key_valid,
    input logic sch_ctx_cmp_setup_valid,
    input logic sch_ctx_mov_lock_valid,
    input logic [3:0] sch_ctx_mov_lock_mslot,
    input logic sch_mov_ctx_lock_valid,
    input logic [3:0] sch_mov_ctx_lock_mslot,
    input logic lock_held,

    input logic         sch_ctx_hash_req_valid,
    input logic         sch_hash_ctx_req_ready,
    input logic [  6:0] sch_ctx_hash_req_ctx,
    input logic [511:0] sch_ctx_hash_req_key,
    input logic [  6:0] sch_ctx_hash_req_keylen,

    input logic         sch_ctx_fau_req_valid,
    input logic         sch_fau_ctx_req_ready,
    input logic [  2:0] sch_ctx_fau_req_op,
    input logic [  7:0] sch_ctx_fau_req_tag,
    input logic [ 41:0] sch_ctx_fau_req_line0,
    input logic [ 41:0] sch_ctx_fau_req_line1,
    input logic [  2:0] sch_ctx_fau_req_slot0,
    input logic [127:0] sch_ctx_fau_req_cmp,
    input logic [127:0] sch_ctx_fau_req_new,

    input logic        sch_ctx_bfs_req_valid,
    input logic        sch_bfs_ctx_req_ready,
    input logic [ 6:0] sch_ctx_bfs_req_ctx,
    input logic [29:0] sch_ctx_bfs_req_bucket1,
    input logic [29:0] sch_ctx_bfs_req_bucket2,

    input logic       sch_ctx_mov_repair_valid,
    input logic       sch_mov_ctx_repair_ready,
    input logic [5:0] sch_ctx_mov_repair_table,

    input logic        sch_ctx_cpl_done_valid,
    input logic        sch_cpl_ctx_done_ready,
    input logic [ 7:0] sch_ctx_cpl_done_status,
    input logic [31:0] sch_ctx_cpl_done_cmdid,

    input logic         sch_fau_ctx_rsp_valid,
    input logic [  7:0] sch_fau_ctx_rsp_tag,
    input logic         sch_cmp_ctx_rsp_valid,
    input logic [  6:0] sch_cmp_ctx_rsp_ctx,
    input logic         sch_mov_ctx_done_valid,
    input logic [  6:0] sch_mov_ctx_done_ctx,
    input logic         sch_hash_ctx_rsp_valid,
    input logic [  6:0] sch_hash_ctx_rsp_ctx,
    input logic         sch_cmp_ctx_raw_valid,
    input logic [  7:0] sch_cmp_ctx_raw_tag,
    input logic [  2:0] sch_cmp_ctx_raw_status,

    input logic        dispatch_cpl_fire,
    input logic [ 6:0] dispatch_cpl_ctx,
    input logic        free_valid,
    input logic [ 6:0] free_ctx,
    input logic        key_hash_pop,
    input logic        hash_rsp_ctx,

    input logic        alloc_fire,
    input logic [ 6:0] alloc_ctx,
    input logic        cam_insert_fire,
    input logic        cam_insert_lock,
    input logic [ 7:0] cam_insert_id,
    input logic [51:0] cam_insert_key,
    input logic        cam_link_valid,
    input logic [ 7:0] cam_link_predecessor,
    input logic [ 6:0] cam_link_successor,
    input logic [ 1:0] cam_multi_tail,
    input logic        remove_valid,
    input logic [ 6:0] remove_ctx,

    input logic        directory_rd_enable,
    input logic [ 5:0] directory_rd_table,
    input logic [31:0] directory_rd_valid_bits,
    input logic        directory_wr_valid,
    input logic [ 5:0] directory_wr_table,
    input logic [31:0] directory_wr_valid_bits,
    input logic        directory_rebuild_valid,
    input logic        directory_rebuild_ready,
    input logic [ 5:0] directory_rebuild_table,
    input logic [31:0] directory_rebuild_valid_bits,
    input logic        enable_busy,

    input logic       table_wen,
    input logic [6:0] table_ctx,
    input logic [5:0] table_value,
    input logic       record_ren,
    input logic [6:0] record_raddr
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

  localparam int CTXS = 128;

  // Shadow the contexts, chains and directory
  logic [CTXS-1:0] busy;
  logic [CTXS-1:0] pending;
  logic [CTXS-1:0] in_cam;
  int unsigned outstanding[CTXS];
  logic [51:0] cam_key[CTXS];
  longint unsigned arrival[CTXS];
  longint unsigned arrival_count;
  logic [31:0] directory_valid_bits[64];
  logic directory_rd_q;
  logic [5:0] directory_rd_table_q;
  logic [5:0] table_of[CTXS];
  logic [CTXS-1:0] table_known;

  wire directory_rebuild_fire = directory_rebuild_valid && directory_rebuild_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= '0;
      pending <= '0;
      in_cam <= '0;
      arrival_count <= 0;
      directory_rd_q <= 1'b0;
      directory_rd_table_q <= '0;
      table_known <= '0;
      for (int t = 0; t < 64; t++) directory_valid_bits[t] <= '0;
      for (int c = 0; c < CTXS; c++) outstanding[c] <= 0;
    end else begin
      if (free_valid) busy[free_ctx] <= 1'b0;
      if (alloc_fire) begin
        busy[alloc_ctx] <= 1'b1;
        pending[alloc_ctx] <= 1'b1;
      end
      if (dispatch_cpl_fire) begin
        pending[dispatch_cpl_ctx] <= 1'b0;
      end
      for (int c = 0; c < CTXS; c++) begin
        outstanding[c] <= outstanding[c]
            + (sch_ctx_fau_req_valid && sch_fau_ctx_req_ready && !sch_ctx_fau_req_tag[7] &&
               (sch_ctx_fau_req_tag[6:0] == c[6:0]))
            + (sch_ctx_bfs_req_valid && sch_bfs_ctx_req_ready && (sch_ctx_bfs_req_ctx == c[6:0]))
            + (key_hash_pop && (sch_ctx_hash_req_ctx == c[6:0]))
            - (sch_fau_ctx_rsp_valid && sch_ctx_fau_rsp_ready && !sch_fau_ctx_rsp_tag[7] &&
               (sch_fau_ctx_rsp_tag[6:0] == c[6:0]))
            - (sch_cmp_ctx_rsp_valid && sch_ctx_cmp_rsp_ready && (sch_cmp_ctx_rsp_ctx == c[6:0]))
            - (sch_mov_ctx_done_valid && sch_ctx_mov_done_ready && (sch_mov_ctx_done_ctx == c[6:0]))
            - (hash_rsp_ctx && (sch_hash_ctx_rsp_ctx == c[6:0]));
      end
      if (remove_valid) in_cam[remove_ctx] <= 1'b0;
      if (cam_insert_fire && !cam_insert_lock) begin
        in_cam[cam_insert_id[6:0]] <= 1'b1;
        cam_key[cam_insert_id[6:0]] <= cam_insert_key;
        arrival[cam_insert_id[6:0]] <= arrival_count;
        arrival_count <= arrival_count + 1;
      end
      if (directory_wr_valid) directory_valid_bits[directory_wr_table] <= directory_wr_valid_bits;
      else if (directory_rebuild_fire)
        directory_valid_bits[directory_rebuild_table] <= directory_rebuild_valid_bits;
      directory_rd_q <= directory_rd_enable;
      if (directory_rd_enable) directory_rd_table_q <= directory_rd_table;
      if (table_wen) begin
        table_of[table_ctx] <= table_value;
        table_known[table_ctx] <= 1'b1;
      end
    end
  end

  // Read the directory row of the event's own table
  a_directory_rd_table :
  assert property (@(posedge clk) disable iff (!check_on)
      directory_rd_enable |-> record_ren && table_known[record_raddr] &&
      (directory_rd_table == table_of[record_raddr]));

  // Keep readies and valids low in reset
  /* verilator lint_off SYNCASYNCNET */
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen |->
      !sch_ctx_qm_cmd_ready && !sch_ctx_reg_enable_ready && !sch_ctx_hash_rsp_ready &&
      !sch_ctx_cmp_rsp_ready && !sch_ctx_fau_rsp_ready && !sch_ctx_mov_lock_ready &&
      !sch_ctx_mov_done_ready);
  a_valid_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen |->
      !sch_ctx_reg_desc_valid && !sch_ctx_reg_inflight_valid && !sch_ctx_reg_ready_valid &&
      !sch_ctx_reg_resize_valid && !sch_ctx_reg_err_valid && !sch_ctx_hash_req_valid &&
      !sch_ctx_cmp_key_valid && !sch_ctx_cmp_setup_valid && !sch_ctx_fau_req_valid &&
      !sch_ctx_bfs_req_valid && !sch_ctx_mov_lock_valid && !sch_ctx_mov_repair_valid &&
      !sch_ctx_cpl_done_valid);
  /* verilator lint_on SYNCASYNCNET */

  // Hold request payloads until taken
  a_hash_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_ctx_hash_req_valid && !sch_hash_ctx_req_ready |=>
      sch_ctx_hash_req_valid && $stable(
      sch_ctx_hash_req_ctx
  ) && $stable(
      sch_ctx_hash_req_key
  ) && $stable(
      sch_ctx_hash_req_keylen
  ));

  a_fau_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_ctx_fau_req_valid && !sch_fau_ctx_req_ready |=>
      sch_ctx_fau_req_valid && $stable(
      sch_ctx_fau_req_op
  ) && $stable(
      sch_ctx_fau_req_tag
  ) && $stable(
      sch_ctx_fau_req_line0
  ) && $stable(
      sch_ctx_fau_req_line1
  ) && $stable(
      sch_ctx_fau_req_slot0
  ) && $stable(
      sch_ctx_fau_req_cmp
  ) && $stable(
      sch_ctx_fau_req_new
  ));

  a_bfs_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_ctx_bfs_req_valid && !sch_bfs_ctx_req_ready |=>
      sch_ctx_bfs_req_valid && $stable(
      sch_ctx_bfs_req_ctx
  ) && $stable(
      sch_ctx_bfs_req_bucket1
  ) && $stable(
      sch_ctx_bfs_req_bucket2
  ));

  a_repair_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_ctx_mov_repair_valid && !sch_mov_ctx_repair_ready |=>
      sch_ctx_mov_repair_valid && $stable(
      sch_ctx_mov_repair_table
  ));

  a_cpl_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_ctx_cpl_done_valid && !sch_cpl_ctx_done_ready |=>
      sch_ctx_cpl_done_valid && $stable(
      dispatch_cpl_ctx
  ) && $stable(
      sch_ctx_cpl_done_status
  ) && $stable(
      sch_ctx_cpl_done_cmdid
  ));

  // Hand out free contexts only
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!check_on) alloc_fire |-> !busy[alloc_ctx]);

  a_free_busy :
  assert property (@(posedge clk) disable iff (!check_on)
      free_valid |-> busy[free_ctx] && !pending[free_ctx]);

  // Free a context exactly one cycle after its hand-off
  a_free_at_handoff :
  assert property (@(posedge clk) disable iff (!check_on)
      ##1 (free_valid == $past(dispatch_cpl_fire)) &&
      (!free_valid || (free_ctx == $past(dispatch_cpl_ctx))));

  // Hand off only a context with nothing left in flight
  a_handoff_quiet :
  assert property (@(posedge clk) disable iff (!check_on)
      dispatch_cpl_fire |-> (outstanding[dispatch_cpl_ctx] == 0) && !in_cam[dispatch_cpl_ctx]);

  // Complete every command once
  a_complete_once :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_ctx_cpl_done_valid |-> pending[dispatch_cpl_ctx]);

  // Enter the CAM once per pending command
  a_cam_insert :
  assert property (@(posedge clk) disable iff (!check_on)
      cam_insert_fire && !cam_insert_lock |-> pending[cam_insert_id[6:0]] && !in_cam[cam_insert_id[6:0]]);

  a_cam_id :
  assert property (@(posedge clk) disable iff (!check_on)
      cam_insert_fire |-> cam_insert_lock == cam_insert_id[7]);

  a_link_insert :
  assert property (@(posedge clk) disable iff (!check_on)
      cam_link_valid |-> cam_insert_fire && !cam_insert_lock && (cam_link_successor == cam_insert_id[6:0]));

  a_cam_remove :
  assert property (@(posedge clk) disable iff (!check_on) remove_valid |-> in_cam[remove_ctx]);

  // Link younger behind older, one tail per key
  a_chain_order :
  assert property (@(posedge clk) disable iff (!check_on)
      cam_link_valid && !cam_link_predecessor[7] |->
      in_cam[cam_link_predecessor[6:0]] && (arrival[cam_link_predecessor[6:0]] < arrival_count) &&
      (cam_key[cam_link_predecessor[6:0]] == cam_insert_key));

  a_single_tail :
  assert property (@(posedge clk) disable iff (!check_on) cam_multi_tail != 2'd2);

  // Grant no lock on a key in flight
  function automatic logic key_in_flight(logic [51:0] key);
    for (int c = 0; c < CTXS; c++) begin
      if (in_cam[c] && !(remove_valid && remove_ctx == c[6:0]) && cam_key[c] == key) return 1'b1;
    end
    return 1'b0;
  endfunction

  a_lock_exclusive :
  assert property (@(posedge clk) disable iff (!check_on)
      cam_insert_fire && cam_insert_lock |-> !key_in_flight(
      cam_insert_key
  ));

  // Keep a parked lock request alone, and hold the hash results for it
  a_lock_held_alone :
  assert property (@(posedge clk) disable iff (!check_on)
      lock_held |-> !sch_ctx_mov_lock_ready && !sch_ctx_hash_rsp_ready && !hash_rsp_ctx);

  // Answer every taken lock request once, in order, within four cycles
  logic [3:0] lock_taken[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_taken.delete();
    end else begin
      if (sch_ctx_mov_lock_valid && (lock_taken.size() != 0)) void'(lock_taken.pop_front());
      if (sch_mov_ctx_lock_valid && sch_ctx_mov_lock_ready) lock_taken.push_back(sch_mov_ctx_lock_mslot);
    end
  end

  a_lock_answer_once :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_ctx_mov_lock_valid |-> (lock_taken.size() != 0) && (lock_taken[0] == sch_ctx_mov_lock_mslot));
  a_lock_answer_bound :
  assert property (@(posedge clk) disable iff (!check_on) lock_taken.size() <= 4);

  // Change the directory only by writes
  a_directory_shadow :
  assert property (@(posedge clk) disable iff (!check_on)
      directory_rd_q |-> directory_rd_valid_bits == directory_valid_bits[directory_rd_table_q]);

  // Reserve or clear one entry per write
  a_directory_one_entry :
  assert property (@(posedge clk) disable iff (!check_on) directory_wr_valid |-> $countones(
      directory_wr_valid_bits ^ directory_rd_valid_bits
  ) == 1);

  // Read the stash for the rebuild and never write it
  a_rebuild_reads :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_ctx_fau_req_valid && sch_ctx_fau_req_tag[7] |-> (sch_ctx_fau_req_op == 3'd0) && enable_busy);
  a_raw_during_rebuild :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_cmp_ctx_raw_valid |-> enable_busy && sch_cmp_ctx_raw_tag[7] && (sch_cmp_ctx_raw_tag[6:3] == 4'd0));
  a_rebuild_not_on_ctx_port :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_ctx_rsp_valid |-> !sch_fau_ctx_rsp_tag[7]);

  // Fail an enable that could not read a stash line
  logic rebuild_failed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rebuild_failed <= 1'b0;
    else if (sch_ctx_reg_ready_valid) rebuild_failed <= 1'b0;
    else if (sch_cmp_ctx_raw_valid && (sch_cmp_ctx_raw_status != 3'd0)) rebuild_failed <= 1'b1;
  end

  a_rebuild_failed :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_ctx_reg_ready_valid |-> (sch_ctx_reg_ready_stash_error == rebuild_failed));

  // Rebuild only from the enable sequence
  a_directory_rebuild :
  assert property (@(posedge clk) disable iff (!check_on) directory_rebuild_valid |-> enable_busy);

  // Issue requests for pending contexts only
  a_fau_owner :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_ctx_fau_req_valid && !sch_ctx_fau_req_tag[7] |-> pending[sch_ctx_fau_req_tag[6:0]]);

  a_bfs_owner :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_ctx_bfs_req_valid |-> pending[sch_ctx_bfs_req_ctx]);

  a_hash_owner :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_ctx_hash_req_valid && !enable_busy |-> pending[sch_ctx_hash_req_ctx]);

  wire unused_ok = ^{sch_qm_ctx_cmd_valid, sch_ctx_mov_repair_table};

endmodule

bind sch_ctx sch_ctx_checker u_sch_ctx_checker (.*);

// Dispatcher assertions
module sch_ctx_dispatch_checker (
    input logic clk,
    input logic rst_n,
    input logic take_fau,
    input logic take_cmp,
    input logic take_mov,
    input logic take_early,
    input logic take_go,
    input logic busy_rsp,
    input logic room,
    input logic fau_s2,
    input logic [7:0] fau_count,
    input logic [7:0] fau_waiting,
    input logic [2:0] event_kind,
    input logic sch_ctx_dispatch_rsp_valid,
    input logic sch_ctx_dispatch_rsp_ready,
    input logic [6:0] event_ctx,
    input logic sch_ctx_record_ren,
    input logic [6:0] sch_ctx_record_raddr,
    input logic [363:0] fau_data_s2,
    input logic bfs_s2,
    input logic [341:0] bfs_data_s2,
    input logic sch_ctx_dispatch_req_valid,
    input logic sch_ctx_dispatch_req_pop,
    input logic [7:0] sch_ctx_dispatch_req_tag,
    input logic sch_ctx_bfs_req_valid,
    input logic sch_bfs_ctx_req_ready,
    input logic [6:0] sch_ctx_bfs_req_ctx
);

  // Start checking one edge after reset is first seen low
  logic reset_seen;
  logic check_on;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign check_on = rst_n && reset_seen;

  // Track the pair read taken in the cycle before
  logic go_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) go_s1 <= 1'b0;
    else go_s1 <= take_go;
  end

  // Model the requests each context has queued
  logic [127:0] fau_queued;
  logic [127:0] bfs_queued;
  wire [6:0] fau_push_ctx = fau_data_s2[359:353];
  wire [6:0] bfs_push_ctx = bfs_data_s2[341:335];
  wire fau_pop = sch_ctx_dispatch_req_valid && sch_ctx_dispatch_req_pop;
  wire bfs_pop = sch_ctx_bfs_req_valid && sch_bfs_ctx_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fau_queued <= '0;
      bfs_queued <= '0;
    end else begin
      if (fau_pop) fau_queued[sch_ctx_dispatch_req_tag[6:0]] <= 1'b0;
      if (fau_s2) fau_queued[fau_push_ctx] <= 1'b1;
      if (bfs_pop) bfs_queued[sch_ctx_bfs_req_ctx] <= 1'b0;
      if (bfs_s2) bfs_queued[bfs_push_ctx] <= 1'b1;
    end
  end

  // Queue at most one request per context, which bounds each queue by the
  // number of contexts
  a_one_fau_request :
  assert property (@(posedge clk) disable iff (!check_on)
      fau_s2 |-> !fau_queued[fau_push_ctx] && !bfs_queued[fau_push_ctx]);
  a_one_bfs_request :
  assert property (@(posedge clk) disable iff (!check_on)
      bfs_s2 |-> !bfs_queued[bfs_push_ctx] && !fau_queued[bfs_push_ctx]);
  a_fau_pop_queued :
  assert property (@(posedge clk) disable iff (!check_on)
      fau_pop |-> fau_queued[sch_ctx_dispatch_req_tag[6:0]]);

  // Take one event per cycle, a waiting response first
  a_one_event :
  assert property (@(posedge clk) disable iff (!check_on)
      $onehot0({take_fau, take_cmp, take_mov, take_early, take_go}));
  a_response_first :
  assert property (@(posedge clk) disable iff (!check_on)
      (take_early || take_go) |-> !busy_rsp);
  a_response_taken :
  assert property (@(posedge clk) disable iff (!check_on)
      (busy_rsp && room) |-> (take_fau || take_cmp || take_mov));

  // Take every sch_fau response in the cycle it is accepted
  a_fau_take_once :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_ctx_dispatch_rsp_valid && sch_ctx_dispatch_rsp_ready) == take_fau);

  // Take a pair read only while few requests wait
  a_go_limit :
  assert property (@(posedge clk) disable iff (!check_on)
      take_go |-> (int'(fau_count) + int'(go_s1) + int'(fau_s2) <= 3));
  a_fau_waiting :
  assert property (@(posedge clk) disable iff (!check_on)
      int'(fau_waiting) == int'(fau_count) + int'(go_s1) + int'(fau_s2));

  // Read the records of every taken event
  a_record_read :
  assert property (@(posedge clk) disable iff (!check_on)
      (event_kind != 3'd0) |-> sch_ctx_record_ren && (sch_ctx_record_raddr == event_ctx));

endmodule

bind sch_ctx_dispatch sch_ctx_dispatch_checker u_sch_ctx_dispatch_checker (.*);

// Request queue assertions
module sch_ctx_queue_checker #(
    parameter integer DEPTH  = 128,
    parameter integer ADDR_W = 7
) (
    input logic              clk,
    input logic              rst_n,
    input logic              push,
    input logic              pop,
    input logic              head_valid,
    input logic [ADDR_W:0]   count,
    input logic [ADDR_W:0]   sch_ctx_queue_stored,
    input logic              sch_ctx_queue_store,
    input logic              sch_ctx_queue_bypass,
    input logic              sch_ctx_queue_reading,
    input logic [2:0]        sch_ctx_queue_head_count
);

  // Start checking one edge after reset is first seen low
  logic reset_seen;
  logic check_on;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign check_on = rst_n && reset_seen;

  // Store only into a RAM with room, and pop only a held head
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_ctx_queue_store |-> (int'(sch_ctx_queue_stored) < DEPTH));
  a_pop_held :
  assert property (@(posedge clk) disable iff (!check_on) pop |-> head_valid);

  // Keep order: bypass the RAM only when it holds nothing and no read lands
  a_bypass_empty :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_ctx_queue_bypass |-> (sch_ctx_queue_stored == '0) && !sch_ctx_queue_reading);

  // Track the total from pushes and pops
  a_count_step :
  assert property (@(posedge clk) disable iff (!check_on)
      $past(rst_n) |-> int'(count) == int'($past(count)) + int'($past(push)) - int'($past(pop)));

  // Refill the head stage without overrunning it
  a_head_room :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_ctx_queue_reading |-> (sch_ctx_queue_head_count < 3'd4) || pop);

endmodule

bind sch_ctx_queue sch_ctx_queue_checker #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_sch_ctx_queue_checker (.*);

// sch_ctx_enable assertions
module sch_ctx_enable_checker #(
    parameter integer ST_W = 3,
    parameter integer LINE_W = 3,
    parameter logic [ST_W-1:0] DESC_STATE = 1,
    parameter logic [ST_W-1:0] READ_STATE = 5,
    parameter logic [ST_W-1:0] HASH_STATE = 6,
    parameter integer E = 32
) (
    input logic            clk,
    input logic            rst_n,
    input logic [ST_W-1:0] state,
    input logic [LINE_W:0] issued,
    input logic [LINE_W:0] line_count,
    input logic            sch_ctx_enable_desc_req,
    input logic            sch_ctx_rebuild_req_valid,
    input logic [   E-1:0] hash_left,
    input logic            sch_ctx_rebuild_hash_valid
);
  logic reset_seen;
  logic check_on;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign check_on = rst_n && reset_seen;

  // Keep the registered requests equal to their states
  a_desc_req_state :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_ctx_enable_desc_req == (state == DESC_STATE));
  a_rebuild_req_state :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_ctx_rebuild_req_valid == ((state == READ_STATE) && (issued != line_count)));
  a_rebuild_hash_state :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_ctx_rebuild_hash_valid == ((state == HASH_STATE) && (hash_left != '0)));
endmodule

bind sch_ctx_enable sch_ctx_enable_checker #(
    .ST_W      (ST_W),
    .LINE_W    (LINE_W),
    .DESC_STATE(ENABLE_DESC),
    .READ_STATE(ENABLE_READ),
    .HASH_STATE(ENABLE_HASH),
    .E         (E)
) u_sch_ctx_enable_checker (.*);

// sch_ctx_hash_port assertions
module sch_ctx_hash_port_checker (
    input logic clk,
    input logic rst_n,
    input logic hash_rsp_fire,
    input logic owner_valid,
    input logic hash_hold,
    input logic hash_hold_enable,
    input logic sch_ctx_rebuild_hash_valid,
    input logic sch_ctx_key_hash_valid
);
  logic reset_seen;
  logic check_on;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign check_on = rst_n && reset_seen;

  // Answer only hashes in flight, each to its owner
  a_response_owned :
  assert property (@(posedge clk) disable iff (!check_on) hash_rsp_fire |-> owner_valid);

  // Keep a waiting request of either source valid until it is taken
  a_rebuild_held :
  assert property (@(posedge clk) disable iff (!check_on)
      hash_hold && hash_hold_enable |-> sch_ctx_rebuild_hash_valid);
  a_command_held :
  assert property (@(posedge clk) disable iff (!check_on)
      hash_hold && !hash_hold_enable |-> sch_ctx_key_hash_valid);
endmodule

bind sch_ctx_hash_port sch_ctx_hash_port_checker u_sch_ctx_hash_port_checker (.*);

// Skid register assertions
module sch_ctx_skid_checker #(
    parameter integer WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             full,
    input logic             load
);
  logic reset_seen;
  logic check_on;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign check_on = rst_n && reset_seen;

  // Count transfers taken in and not yet passed on
  wire in_fire = in_valid && in_ready;
  wire out_fire = out_valid && out_ready;
  int unsigned stored;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stored <= 0;
    else stored <= stored + int'(in_fire) - int'(out_fire);
  end

  // Never overwrite the held transfer
  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!check_on) load |-> !full);

  // Pass on every transfer exactly once
  a_take_once :
  assert property (@(posedge clk) disable iff (!check_on) out_fire |-> full || in_fire);
  a_stored :
  assert property (@(posedge clk) disable iff (!check_on) stored == int'(full));

  // Hold a transfer that waits downstream
  a_out_held :
  assert property (@(posedge clk) disable iff (!check_on)
      out_valid && !out_ready |=> out_valid && $stable(out_data));
endmodule

bind sch_ctx_skid sch_ctx_skid_checker #(.WIDTH(WIDTH)) u_sch_ctx_skid_checker (.*);
