// sch_mov assertions
module sch_mov_checker (
    input logic clk,
    input logic rst_n,

    input logic       sch_bfs_mov_path_valid,
    input logic       sch_mov_bfs_path_ready,
    input logic [6:0] sch_bfs_mov_path_ctx,
    input logic       sch_bfs_mov_path_found,

    input logic         sch_mov_fau_req_valid,
    input logic         sch_fau_mov_req_ready,
    input logic [  2:0] sch_mov_fau_req_op,
    input logic [  7:0] sch_mov_fau_req_tag,
    input logic [ 41:0] sch_mov_fau_req_line0,
    input logic [ 41:0] sch_mov_fau_req_line1,
    input logic [  2:0] sch_mov_fau_req_slot0,
    input logic [  2:0] sch_mov_fau_req_slot1,
    input logic [127:0] sch_mov_fau_req_cmp,
    input logic [127:0] sch_mov_fau_req_new,
    input logic         sch_mov_fau_req_wide,
    input logic         sch_fau_mov_rsp_valid,
    input logic         sch_mov_fau_rsp_ready,
    input logic [  7:0] sch_fau_mov_rsp_tag,
    input logic         sch_fau_mov_rsp_last,
    input logic [511:0] sch_fau_mov_rsp_data,

    input logic         sch_mov_hash_req_valid,
    input logic         sch_hash_mov_req_ready,
    input logic [  7:0] sch_mov_hash_req_tag,
    input logic [ 29:0] sch_mov_hash_req_bucket,
    input logic [511:0] sch_mov_hash_req_line,
    input logic         sch_hash_mov_rsp_valid,
    input logic         sch_mov_hash_rsp_ready,
    input logic [  7:0] sch_hash_rsp_tag,
    input logic [239:0] sch_hash_rsp_other,

    input logic        sch_mov_ctx_lock_valid,
    input logic        sch_ctx_mov_lock_ready,
    input logic [ 3:0] sch_mov_ctx_lock_mslot,
    input logic [29:0] sch_mov_ctx_lock_bucket,
    input logic [15:0] sch_mov_ctx_lock_tag,
    input logic        sch_ctx_mov_lock_valid,
    input logic [ 3:0] sch_ctx_mov_lock_mslot,
    input logic        sch_ctx_mov_lock_granted,
    input logic        sch_mov_ctx_unlock_valid,
    input logic [ 3:0] sch_mov_ctx_unlock_mslot,
    input logic        sch_mov_ctx_done_valid,
    input logic        sch_ctx_mov_done_ready,
    input logic [ 6:0] sch_mov_ctx_done_ctx,
    input logic [ 2:0] sch_mov_ctx_done_status,
    input logic [ 3:0] sch_mov_ctx_done_kicks,
    input logic        sch_ctx_mov_repair_valid,
    input logic        sch_mov_ctx_repair_ready,
    input logic        sch_mov_ctx_repair_done_valid,

    input logic         sch_mov_mem_rd_valid,
    input logic         sch_mem_mov_rd_ready,
    input logic [ 41:0] sch_mov_mem_rd_addr,
    input logic         sch_mem_mov_rdrsp_valid,
    input logic         sch_mov_mem_rdrsp_ready,
    input logic         sch_mov_mem_wr_valid,
    input logic         sch_mem_mov_wr_ready,
    input logic [ 41:0] sch_mov_mem_wr_addr,
    input logic [511:0] sch_mov_mem_wr_data,
    input logic [  7:0] sch_mov_mem_wr_tag,
    input logic [ 63:0] sch_mov_mem_wr_strb,
    input logic         sch_mem_mov_wrrsp_valid,
    input logic         sch_mov_mem_wrrsp_ready,
    input logic [  7:0] sch_mem_mov_wrrsp_tag,
    input logic [  1:0] sch_mem_mov_wrrsp_err,

    input logic [41:0] sch_reg_mov_logbase,
    input logic        sch_mov_reg_err_valid,
    input logic [ 7:0] sch_mov_reg_err_code,

    // Slot and repair state
    input logic [15:0] slot_idle,
    input logic [15:0] slot_parked,
    input logic [15:0] slot_holding_lock,
    input logic [15:0] slot_logged_ack,
    input logic [15:0] slot_want_hash,
    input logic [15:0] slot_want_lock,
    input logic [15:0] slot_want_wr,
    input logic [15:0] slot_want_fau,
    input logic [15:0] grant_fau,
    input logic [15:0] grant_hash,
    input logic [15:0] grant_lock,
    input logic [15:0] grant_wr,
    input logic [15:0] grant_done,
    input logic [15:0] start,
    input logic       repair_active,

    // Answer held for a path taken while every slot is parked
    input logic       sch_mov_bypass_valid,
    input logic [6:0] sch_mov_bypass_ctx,
    input logic [2:0] sch_mov_bypass_status,
    input logic       bypass_grant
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

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"

  localparam logic [2:0] EOP_RD2 = 3'd1;
  localparam logic [2:0] EOP_CAS = 3'd2;
  localparam logic [2:0] EOP_MOVE = 3'd5;
  localparam logic [7:0] ERR_FILL_SLVERR = 8'h01;
  localparam logic [7:0] ERR_FILL_POISON = 8'h02;
  localparam logic [7:0] ERR_WRITE_SLVERR = 8'h03;
  localparam logic [2:0] MOV_NO_PATH = 3'd2;
  localparam logic [2:0] MOV_MEM_ERROR = 3'd3;
  localparam logic [2:0] MOV_LAST_STATUS = 3'd4;
  localparam int SLOTS = 16;
  localparam int REPAIR_BIT = 4;
  localparam int TURN_BIT = 5;
  localparam int REPAIR_TAG = 16;
  localparam int TURN_OFFSET = 32;

  logic path_hs, fau_hs, fau_rsp_hs, hash_hs, hash_rsp_hs, lock_hs, done_hs;
  logic rd_hs, rdrsp_hs, wr_hs, wrrsp_hs;

  assign path_hs = sch_bfs_mov_path_valid && sch_mov_bfs_path_ready;
  assign fau_hs = sch_mov_fau_req_valid && sch_fau_mov_req_ready;
  assign fau_rsp_hs = sch_fau_mov_rsp_valid && sch_mov_fau_rsp_ready;
  assign hash_hs = sch_mov_hash_req_valid && sch_hash_mov_req_ready;
  assign hash_rsp_hs = sch_hash_mov_rsp_valid && sch_mov_hash_rsp_ready;
  assign lock_hs = sch_mov_ctx_lock_valid && sch_ctx_mov_lock_ready;
  assign done_hs = sch_mov_ctx_done_valid && sch_ctx_mov_done_ready;
  assign rd_hs = sch_mov_mem_rd_valid && sch_mem_mov_rd_ready;
  assign rdrsp_hs = sch_mem_mov_rdrsp_valid && sch_mov_mem_rdrsp_ready;
  assign wr_hs = sch_mov_mem_wr_valid && sch_mem_mov_wr_ready;
  assign wrrsp_hs = sch_mem_mov_wrrsp_valid && sch_mov_mem_wrrsp_ready;

  // Track requests in flight per tag
  logic [SLOTS:0] fau_busy;
  logic [SLOTS:0] fau_busy_move;
  logic [SLOTS-1:0] hash_busy;
  logic [2*TURN_OFFSET-1:0] wr_busy;
  logic rd_busy;
  logic [SLOTS-1:0] lock_pending;
  logic [SLOTS-1:0] lock_held;
  logic [2*TURN_OFFSET-1:0] log_pending;
  logic [SLOTS-1:0] log_written;
  logic [4:0] fau_index;
  logic [4:0] fau_rsp_index;
  logic [5:0] wr_index;
  logic [5:0] wrrsp_index;

  assign fau_index = sch_mov_fau_req_tag[REPAIR_BIT] ? 5'(REPAIR_TAG) :
      {1'b0, sch_mov_fau_req_tag[3:0]};
  assign fau_rsp_index = sch_fau_mov_rsp_tag[REPAIR_BIT] ? 5'(REPAIR_TAG) :
      {1'b0, sch_fau_mov_rsp_tag[3:0]};
  // A slot's log writes alternate the turn bit, so slot and turn name each write
  assign wr_index = sch_mov_mem_wr_tag[REPAIR_BIT] ? 6'(REPAIR_TAG) :
      {sch_mov_mem_wr_tag[TURN_BIT], 1'b0, sch_mov_mem_wr_tag[3:0]};
  assign wrrsp_index = sch_mem_mov_wrrsp_tag[REPAIR_BIT] ? 6'(REPAIR_TAG) :
      {sch_mem_mov_wrrsp_tag[TURN_BIT], 1'b0, sch_mem_mov_wrrsp_tag[3:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fau_busy <= '0;
      fau_busy_move <= '0;
      hash_busy <= '0;
      wr_busy <= '0;
      rd_busy <= 1'b0;
      lock_pending <= '0;
      lock_held <= '0;
      log_pending <= '0;
      log_written <= '0;
    end else begin
      log_written <= log_written & ~start;
      if (wr_hs && !sch_mov_mem_wr_tag[REPAIR_BIT]) begin
        log_pending[wr_index] <= sch_mov_mem_wr_data[0];
      end
      if (wrrsp_hs && !sch_mem_mov_wrrsp_tag[REPAIR_BIT]) begin
        log_written[sch_mem_mov_wrrsp_tag[3:0]] <=
            log_pending[wrrsp_index] && (sch_mem_mov_wrrsp_err == 2'd0);
      end
      if (fau_hs) fau_busy[fau_index] <= 1'b1;
      if (fau_hs) fau_busy_move[fau_index] <= (sch_mov_fau_req_op == EOP_MOVE);
      if (fau_rsp_hs && sch_fau_mov_rsp_last) fau_busy[fau_rsp_index] <= 1'b0;
      if (hash_hs) hash_busy[sch_mov_hash_req_tag[3:0]] <= 1'b1;
      if (hash_rsp_hs) hash_busy[sch_hash_rsp_tag[3:0]] <= 1'b0;
      if (wr_hs) wr_busy[wr_index] <= 1'b1;
      if (wrrsp_hs) wr_busy[wrrsp_index] <= 1'b0;
      if (rd_hs) rd_busy <= 1'b1;
      else if (rdrsp_hs) rd_busy <= 1'b0;
      if (lock_hs) lock_pending[sch_mov_ctx_lock_mslot] <= 1'b1;
      if (sch_ctx_mov_lock_valid) begin
        lock_pending[sch_ctx_mov_lock_mslot] <= 1'b0;
        if (sch_ctx_mov_lock_granted) lock_held[sch_ctx_mov_lock_mslot] <= 1'b1;
      end
      if (sch_mov_ctx_unlock_valid) lock_held[sch_mov_ctx_unlock_mslot] <= 1'b0;
    end
  end

  // Nothing offered and nothing accepted in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_seen |->
      !sch_mov_fau_req_valid && !sch_mov_hash_req_valid && !sch_mov_ctx_lock_valid &&
      !sch_mov_ctx_done_valid && !sch_mov_mem_rd_valid && !sch_mov_mem_wr_valid &&
      !sch_mov_reg_err_valid && !sch_mov_ctx_unlock_valid && !sch_mov_ctx_repair_done_valid)
  else $error("sch_mov: valid in reset");

  a_reset_not_ready :
  assert property (@(posedge clk) !rst_n && reset_seen |->
      !sch_mov_bfs_path_ready && !sch_mov_fau_rsp_ready && !sch_mov_hash_rsp_ready &&
      !sch_mov_ctx_repair_ready && !sch_mov_mem_rdrsp_ready && !sch_mov_mem_wrrsp_ready)
  else $error("sch_mov: ready in reset");

  // Requests hold until taken
  a_fau_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_mov_fau_req_valid && !sch_fau_mov_req_ready |=> sch_mov_fau_req_valid &&
      $stable(
      {sch_mov_fau_req_op, sch_mov_fau_req_tag, sch_mov_fau_req_line0,
               sch_mov_fau_req_line1, sch_mov_fau_req_slot0, sch_mov_fau_req_slot1,
               sch_mov_fau_req_cmp, sch_mov_fau_req_new}
  ))
  else $error("sch_mov: engine request changed before it was taken");

  a_hash_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_mov_hash_req_valid && !sch_hash_mov_req_ready |=> sch_mov_hash_req_valid &&
      $stable(
      {sch_mov_hash_req_tag, sch_mov_hash_req_bucket, sch_mov_hash_req_line}
  ))
  else $error("sch_mov: hash request changed before it was taken");

  a_lock_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_mov_ctx_lock_valid && !sch_ctx_mov_lock_ready |=> sch_mov_ctx_lock_valid &&
      $stable(
      {sch_mov_ctx_lock_mslot, sch_mov_ctx_lock_bucket, sch_mov_ctx_lock_tag}
  ))
  else $error("sch_mov: lock request changed before it was taken");

  a_done_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_mov_ctx_done_valid && !sch_ctx_mov_done_ready |=> sch_mov_ctx_done_valid &&
      $stable(
      {sch_mov_ctx_done_ctx, sch_mov_ctx_done_status, sch_mov_ctx_done_kicks}
  ))
  else $error("sch_mov: result changed before it was taken");

  a_rd_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_mov_mem_rd_valid && !sch_mem_mov_rd_ready |=> sch_mov_mem_rd_valid &&
      $stable(
      sch_mov_mem_rd_addr
  ))
  else $error("sch_mov: log read changed before it was taken");

  a_wr_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_mov_mem_wr_valid && !sch_mem_mov_wr_ready |=> sch_mov_mem_wr_valid &&
      $stable(
      {sch_mov_mem_wr_addr, sch_mov_mem_wr_data, sch_mov_mem_wr_tag}
  ))
  else $error("sch_mov: log write changed before it was taken");

  // Log writes stay inside the 16 log lines, as full lines
  a_wr_target :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_mov_mem_wr_valid |-> (sch_mov_mem_wr_addr[41:4] == sch_reg_mov_logbase[41:4]) &&
      (sch_mov_mem_wr_addr[3:0] == sch_mov_mem_wr_tag[3:0]) && (&sch_mov_mem_wr_strb))
  else $error("sch_mov: write outside the move log");

  // One request of each kind in flight per slot, and every response expected
  a_fau_one :
  assert property (@(posedge clk) disable iff (!check_on) fau_hs |-> !fau_busy[fau_index])
  else $error("sch_mov: second engine request from tag %0h", sch_mov_fau_req_tag);

  a_fau_rsp_expected :
  assert property (@(posedge clk) disable iff (!check_on) fau_rsp_hs |-> fau_busy[fau_rsp_index])
  else $error("sch_mov: engine response for idle tag %0h", sch_fau_mov_rsp_tag);

  a_hash_one :
  assert property (@(posedge clk) disable iff (!check_on)
      hash_hs |-> !hash_busy[sch_mov_hash_req_tag[3:0]])
  else $error("sch_mov: second hash request from a slot");

  a_hash_rsp_expected :
  assert property (@(posedge clk) disable iff (!check_on)
      hash_rsp_hs |-> hash_busy[sch_hash_rsp_tag[3:0]])
  else $error("sch_mov: hash response for an idle slot");

  a_wr_one :
  assert property (@(posedge clk) disable iff (!check_on) wr_hs |-> !wr_busy[wr_index])
  else $error("sch_mov: second log write from tag %0h", sch_mov_mem_wr_tag);

  a_wr_tag_shape :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_mov_mem_wr_valid |-> sch_mov_mem_wr_tag[7:6] == 2'd0 &&
      !(sch_mov_mem_wr_tag[REPAIR_BIT] && sch_mov_mem_wr_tag[TURN_BIT]))
  else $error("sch_mov: log write tag %0h out of range", sch_mov_mem_wr_tag);

  a_wrrsp_expected :
  assert property (@(posedge clk) disable iff (!check_on) wrrsp_hs |-> wr_busy[wrrsp_index])
  else $error("sch_mov: write acknowledgment for idle tag %0h", sch_mem_mov_wrrsp_tag);

  a_rd_one :
  assert property (@(posedge clk) disable iff (!check_on) rd_hs |-> !rd_busy)
  else $error("sch_mov: second log read in flight");

  a_rdrsp_expected :
  assert property (@(posedge clk) disable iff (!check_on) rdrsp_hs |-> rd_busy)
  else $error("sch_mov: log read response without a read");

  // Locks: one per slot, answered once, released once
  a_lock_free :
  assert property (@(posedge clk) disable iff (!check_on)
      lock_hs |-> !lock_held[sch_mov_ctx_lock_mslot] && !lock_pending[sch_mov_ctx_lock_mslot])
  else
    $error("sch_mov: lock request from slot %0d that holds or awaits one", sch_mov_ctx_lock_mslot);

  a_lock_logged :
  assert property (@(posedge clk) disable iff (!check_on)
      lock_hs |-> slot_logged_ack[sch_mov_ctx_lock_mslot] &&
      log_written[sch_mov_ctx_lock_mslot])
  else $error("sch_mov: lock request from slot %0d before its log write was acknowledged",
              sch_mov_ctx_lock_mslot);

  a_lock_answer :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_ctx_mov_lock_valid |-> lock_pending[sch_ctx_mov_lock_mslot])
  else $error("sch_mov: lock answer to slot %0d, which awaits none", sch_ctx_mov_lock_mslot);

  a_unlock_held :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_mov_ctx_unlock_valid |-> lock_held[sch_mov_ctx_unlock_mslot])
  else $error("sch_mov: unlock of slot %0d without a lock", sch_mov_ctx_unlock_mslot);

  // A slot holding a lock waits only for its own move step
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot++) begin : g_slot
      a_lock_no_wait :
      assert property (@(posedge clk) disable iff (!check_on)
          slot_holding_lock[slot] |-> !slot_want_hash[slot] && !slot_want_lock[slot] &&
          !slot_want_wr[slot])
      else $error("sch_mov: slot %0d waits on another port while it holds a lock", slot);

      // An idle slot can still owe the acknowledgment of its last path's clear
      a_idle_quiet :
      assert property (@(posedge clk) disable iff (!check_on)
          slot_idle[slot] |-> !slot_holding_lock[slot] && !hash_busy[slot] &&
          !(wr_busy[slot] && wr_busy[slot+TURN_OFFSET]) && !fau_busy[slot])
      else $error("sch_mov: idle slot %0d has work in flight", slot);
    end
  endgenerate

  // A result leaves its slot only after the slot's last log clear is acknowledged
  logic [5:0] clear_index[SLOTS];
  logic [SLOTS-1:0] clear_sent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_sent <= '0;
    end else if (wr_hs && !sch_mov_mem_wr_tag[REPAIR_BIT] && !sch_mov_mem_wr_data[0]) begin
      clear_sent[sch_mov_mem_wr_tag[3:0]] <= 1'b1;
      clear_index[sch_mov_mem_wr_tag[3:0]] <= wr_index;
    end
  end

  for (genvar result_slot = 0; result_slot < SLOTS; result_slot++) begin : g_result
    a_result_after_clear :
    assert property (@(posedge clk) disable iff (!check_on)
        grant_done[result_slot] && clear_sent[result_slot] |-> !wr_busy[clear_index[result_slot]])
    else $error("sch_mov: slot %0d gave its result before its log clear was acknowledged",
                result_slot);
  end

  // A step answered with a line never rewritten leaves its log line valid
  logic [SLOTS-1:0] log_kept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_kept <= '0;
    end else begin
      if (fau_rsp_hs && !sch_fau_mov_rsp_tag[REPAIR_BIT] && fau_busy_move[fau_rsp_index] &&
          sch_fau_mov_rsp_data[SCH_MOVE_RSP_LOST_BIT]) begin
        log_kept[sch_fau_mov_rsp_tag[3:0]] <= 1'b1;
      end
      for (int kept_slot = 0; kept_slot < SLOTS; kept_slot++) begin
        if (log_kept[kept_slot] && !slot_parked[kept_slot] && slot_idle[kept_slot]) begin
          log_kept[kept_slot] <= 1'b0;
        end
      end
    end
  end

  for (genvar kept_slot = 0; kept_slot < SLOTS; kept_slot++) begin : g_kept
    a_kept_log_unwritten :
    assert property (@(posedge clk) disable iff (!check_on)
        log_kept[kept_slot] |-> !(grant_wr[kept_slot]) && !start[kept_slot])
    else $error("sch_mov: slot %0d wrote or reused a log line that must stay valid", kept_slot);

    a_park_until_repair :
    assert property (@(posedge clk) disable iff (!check_on)
        $fell(slot_parked[kept_slot]) |-> $past(sch_mov_ctx_repair_done_valid))
    else $error("sch_mov: slot %0d left its parked state without a repair", kept_slot);
  end

  // Every move step is logged and acknowledged first
  a_move_logged :
  assert property (@(posedge clk) disable iff (!check_on)
      fau_hs && (sch_mov_fau_req_op == EOP_MOVE) |->
      !sch_mov_fau_req_tag[REPAIR_BIT] && log_written[sch_mov_fau_req_tag[3:0]] &&
      slot_logged_ack[sch_mov_fau_req_tag[3:0]] &&
      lock_held[sch_mov_fau_req_tag[3:0]])
  else $error("sch_mov: move step without its log line or lock");

  a_move_two_lines :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_mov_fau_req_valid && (sch_mov_fau_req_op == EOP_MOVE || sch_mov_fau_req_op == EOP_RD2)
      |-> sch_mov_fau_req_line0 != sch_mov_fau_req_line1 || sch_mov_fau_req_tag[REPAIR_BIT])
  else $error("sch_mov: move step within one line");

  // Keep what each slot last hashed and the buckets the hash named
  logic [511:0] hashed_line [SLOTS];
  logic [ 29:0] hashed_bucket[SLOTS];
  logic [239:0] hashed_other [SLOTS];
  logic [ 41:0] move_line1;
  logic [127:0] move_victim;
  logic [  3:0] move_slot;

  always_ff @(posedge clk) begin
    if (hash_hs) begin
      hashed_line[sch_mov_hash_req_tag[3:0]]   <= sch_mov_hash_req_line;
      hashed_bucket[sch_mov_hash_req_tag[3:0]] <= sch_mov_hash_req_bucket;
    end
    if (hash_rsp_hs) begin
      hashed_other[sch_hash_rsp_tag[3:0]] <= sch_hash_rsp_other;
    end
  end

  // Rebuild the move from the hash of its source slot
  always_comb begin
    move_slot = sch_mov_fau_req_tag[3:0];
    move_line1 = (sch_mov_fau_req_line0 & ~{12'd0, hashed_bucket[move_slot]}) |
        {12'd0, hashed_other[move_slot][30*sch_mov_fau_req_slot0+:30]};
    move_victim = sch_mov_fau_req_wide ?
        hashed_line[move_slot][128*sch_mov_fau_req_slot0[1:0]+:128] :
        {64'd0, hashed_line[move_slot][64*sch_mov_fau_req_slot0+:64]};
  end

  // A path writes a slot only by a move the hash has checked or a CAS into an
  // empty slot, so a key is never overwritten and never leaves its two buckets
  a_move_hashed :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_mov_fau_req_valid && (sch_mov_fau_req_op == EOP_MOVE) &&
      !sch_mov_fau_req_tag[REPAIR_BIT] |->
      (sch_mov_fau_req_cmp == move_victim) && (sch_mov_fau_req_line1 == move_line1))
  else $error("sch_mov: slot %0d moves a victim other than the one hashed, or off its bucket pair",
              move_slot);

  a_cas_empty :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_mov_fau_req_valid && (sch_mov_fau_req_op == EOP_CAS) &&
      !sch_mov_fau_req_tag[REPAIR_BIT] |-> sch_mov_fau_req_cmp == '0)
  else $error("sch_mov: a path CAS that can overwrite a slot in use");

  // Grants go to one requesting slot per port
  a_grants :
  assert property (@(posedge clk) disable iff (!check_on) $onehot0(
      grant_fau
  ) && $onehot0(
      grant_hash
  ) && $onehot0(
      grant_lock
  ) && $onehot0(
      grant_wr
  ) && $onehot0(
      grant_done
  ) && $onehot0(
      start
  ) && ((grant_fau & ~slot_want_fau) == 0) && ((grant_hash & ~slot_want_hash) == 0) &&
      ((grant_lock & ~slot_want_lock) == 0) && ((grant_wr & ~slot_want_wr) == 0))
  else $error("sch_mov: grant to a slot that did not ask");

  // A path is taken into an idle slot, or answered at once when every slot is parked
  logic all_parked;
  logic done_free;

  assign all_parked = (slot_parked == '1);
  assign done_free  = !sch_mov_ctx_done_valid || sch_ctx_mov_done_ready;

  a_path_slot :
  assert property (@(posedge clk) disable iff (!check_on)
      path_hs && !all_parked |->
      (slot_idle != '0) && ((start & slot_idle) == start) && (start != '0))
  else $error("sch_mov: path taken with no idle slot");

  a_path_parked :
  assert property (@(posedge clk) disable iff (!check_on)
      path_hs && all_parked |-> (start == '0) && !sch_mov_bypass_valid)
  else $error("sch_mov: path taken while every slot is parked and an answer is held");

  // Ready with no idle slot only while every slot is parked and no answer is held
  a_ready_parked :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_mov_bfs_path_ready && (slot_idle == '0) |-> all_parked && !sch_mov_bypass_valid)
  else $error("sch_mov: path ready with no idle slot");

  // Parked slots never hold up the search
  a_ready_when_parked :
  assert property (@(posedge clk) disable iff (!check_on)
      all_parked && !sch_mov_bypass_valid && !path_hs |=> sch_mov_bfs_path_ready)
  else $error("sch_mov: path not ready while every slot is parked");

  // A parked-time path gets MEM_ERROR when found and NO_PATH when not
  a_bypass_take :
  assert property (@(posedge clk) disable iff (!check_on)
      path_hs && all_parked |=> sch_mov_bypass_valid &&
      (sch_mov_bypass_ctx == $past(sch_bfs_mov_path_ctx)) &&
      (sch_mov_bypass_status == ($past(sch_bfs_mov_path_found) ? MOV_MEM_ERROR : MOV_NO_PATH)))
  else $error("sch_mov: answer to a path taken while parked is missing or wrong");

  a_bypass_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_mov_bypass_valid && !bypass_grant |=> sch_mov_bypass_valid &&
      $stable(
      {sch_mov_bypass_ctx, sch_mov_bypass_status}
  ))
  else $error("sch_mov: held answer dropped before the result port took it");

  // The held answer leaves on the first free result cycle, once, alone
  a_bypass_first :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_mov_bypass_valid && done_free |-> bypass_grant && (grant_done == '0))
  else $error("sch_mov: held answer passed over on a free result port");

  a_bypass_answer :
  assert property (@(posedge clk) disable iff (!check_on)
      bypass_grant |=> sch_mov_ctx_done_valid && !sch_mov_bypass_valid &&
      (sch_mov_ctx_done_ctx == $past(sch_mov_bypass_ctx)) &&
      (sch_mov_ctx_done_status == $past(sch_mov_bypass_status)) &&
      (sch_mov_ctx_done_kicks == 4'd0))
  else $error("sch_mov: held answer not offered as it was taken");

  // With the result port free, a parked-time path is answered two cycles on
  a_bypass_bound :
  assert property (@(posedge clk) disable iff (!check_on)
      path_hs && all_parked ##1 done_free |=> sch_mov_ctx_done_valid &&
      (sch_mov_ctx_done_ctx == $past(sch_bfs_mov_path_ctx, 2)))
  else $error("sch_mov: path taken while parked not answered within two cycles");

  // Results and error records in range
  a_done_fields :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_mov_ctx_done_valid |-> (sch_mov_ctx_done_kicks <= 4'd8) &&
      (sch_mov_ctx_done_status <= MOV_LAST_STATUS))
  else $error("sch_mov: result out of range");

  a_err_code :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_mov_reg_err_valid |-> (sch_mov_reg_err_code == ERR_WRITE_SLVERR) ||
      (sch_mov_reg_err_code == ERR_FILL_SLVERR) || (sch_mov_reg_err_code == ERR_FILL_POISON))
  else $error("sch_mov: unknown error code %02h", sch_mov_reg_err_code);

  // Repair runs one table at a time
  a_repair_idle_ready :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_ctx_mov_repair_valid && sch_mov_ctx_repair_ready |-> !repair_active)
  else $error("sch_mov: repair accepted while one runs");

  a_repair_done_once :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_mov_ctx_repair_done_valid |=> !sch_mov_ctx_repair_done_valid)
  else $error("sch_mov: repair done twice");

  a_repair_reads :
  assert property (@(posedge clk) disable iff (!check_on) rd_hs |-> repair_active)
  else $error("sch_mov: log read outside a repair");

  a_repair_fau :
  assert property (@(posedge clk) disable iff (!check_on)
      fau_hs && sch_mov_fau_req_tag[REPAIR_BIT] |-> repair_active && (fau_index == REPAIR_TAG[4:0]))
  else $error("sch_mov: repair request outside a repair");

  // Coverage of the main outcomes
  c_path :
  cover property (@(posedge clk) disable iff (!check_on) path_hs);
  c_all_busy :
  cover property (@(posedge clk) disable iff (!check_on) slot_idle == '0);
  c_abandon :
  cover property (@(posedge clk) disable iff (!check_on) done_hs && sch_mov_ctx_done_status == 3'd1);
  c_lock_refused :
  cover property (@(posedge clk) disable iff (!check_on)
      sch_ctx_mov_lock_valid && !sch_ctx_mov_lock_granted);
  c_repair :
  cover property (@(posedge clk) disable iff (!check_on) sch_mov_ctx_repair_done_valid);
  c_all_parked :
  cover property (@(posedge clk) disable iff (!check_on) path_hs && all_parked);

endmodule

bind sch_mov sch_mov_checker u_sch_mov_checker (
    .*,
    .slot_idle        (slot_idle),
    .slot_parked      (slot_parked),
    .slot_holding_lock(slot_holding_lock),
    .slot_logged_ack  (slot_logged_ack),
    .slot_want_hash   (slot_want_hash),
    .slot_want_lock   (slot_want_lock),
    .slot_want_wr     (slot_want_wr),
    .slot_want_fau    (slot_want_fau),
    .grant_fau        (grant_fau),
    .grant_hash       (grant_hash),
    .grant_lock       (grant_lock),
    .grant_wr         (grant_wr),
    .grant_done       (grant_done),
    .start            (start),
    .repair_active    (repair_active),
    .bypass_grant     (bypass_grant)
);
