// Path mover
module sch_mov (
    clk,
    rst_n,
    sch_bfs_mov_path_valid,
    sch_mov_bfs_path_ready,
    sch_bfs_mov_path_ctx,
    sch_bfs_mov_path_table,
    sch_bfs_mov_path_mode,
    sch_bfs_mov_path_log2,
    sch_bfs_mov_path_base,
    sch_bfs_mov_path_seed1,
    sch_bfs_mov_path_seed2,
    sch_bfs_mov_path_kick,
    sch_bfs_mov_path_budget,
    sch_bfs_mov_path_bucket1,
    sch_bfs_mov_path_bucket2,
    sch_bfs_mov_path_new,
    sch_bfs_mov_path_keytag,
    sch_bfs_mov_path_found,
    sch_bfs_mov_path_length,
    sch_bfs_mov_path_bucket,
    sch_bfs_mov_path_slot,
    sch_mov_fau_req_valid,
    sch_fau_mov_req_ready,
    sch_mov_fau_req_op,
    sch_mov_fau_req_tag,
    sch_mov_fau_req_table,
    sch_mov_fau_req_line0,
    sch_mov_fau_req_line1,
    sch_mov_fau_req_slot0,
    sch_mov_fau_req_slot1,
    sch_mov_fau_req_wide,
    sch_mov_fau_req_cmp,
    sch_mov_fau_req_new,
    sch_fau_mov_rsp_valid,
    sch_mov_fau_rsp_ready,
    sch_fau_mov_rsp_tag,
    sch_fau_mov_rsp_status,
    sch_fau_mov_rsp_applied,
    sch_fau_mov_rsp_last,
    sch_fau_mov_rsp_data,
    sch_mov_hash_req_valid,
    sch_hash_mov_req_ready,
    sch_mov_hash_req_tag,
    sch_mov_hash_req_mode,
    sch_mov_hash_req_log2,
    sch_mov_hash_req_seed1,
    sch_mov_hash_req_seed2,
    sch_mov_hash_req_bucket,
    sch_mov_hash_req_line,
    sch_hash_mov_rsp_valid,
    sch_mov_hash_rsp_ready,
    sch_hash_rsp_tag,
    sch_hash_rsp_other,
    sch_hash_rsp_slot_tag,
    sch_mov_ctx_lock_valid,
    sch_ctx_mov_lock_ready,
    sch_mov_ctx_lock_mslot,
    sch_mov_ctx_lock_table,
    sch_mov_ctx_lock_bucket,
    sch_mov_ctx_lock_tag,
    sch_ctx_mov_lock_valid,
    sch_ctx_mov_lock_mslot,
    sch_ctx_mov_lock_granted,
    sch_mov_ctx_unlock_valid,
    sch_mov_ctx_unlock_mslot,
    sch_mov_ctx_done_valid,
    sch_ctx_mov_done_ready,
    sch_mov_ctx_done_ctx,
    sch_mov_ctx_done_status,
    sch_mov_ctx_done_kicks,
    sch_ctx_mov_repair_valid,
    sch_mov_ctx_repair_ready,
    sch_ctx_mov_repair_table,
    sch_ctx_mov_repair_mode,
    sch_ctx_mov_repair_base,
    sch_mov_ctx_repair_done_valid,
    sch_mov_ctx_repair_done_table,
    sch_mov_mem_rd_valid,
    sch_mem_mov_rd_ready,
    sch_mov_mem_rd_addr,
    sch_mov_mem_rd_tag,
    sch_mem_mov_rdrsp_valid,
    sch_mov_mem_rdrsp_ready,
    sch_mem_mov_rdrsp_tag,
    sch_mem_mov_rdrsp_data,
    sch_mem_mov_rdrsp_err,
    sch_mov_mem_wr_valid,
    sch_mem_mov_wr_ready,
    sch_mov_mem_wr_addr,
    sch_mov_mem_wr_data,
    sch_mov_mem_wr_strb,
    sch_mov_mem_wr_tag,
    sch_mem_mov_wrrsp_valid,
    sch_mov_mem_wrrsp_ready,
    sch_mem_mov_wrrsp_tag,
    sch_mem_mov_wrrsp_err,
    sch_reg_mov_logbase,
    sch_mov_reg_err_valid,
    sch_mov_reg_err_code,
    sch_mov_reg_err_info
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_regs.vh"
  `include "sch_mov_defs.vh"

  input wire clk;
  input wire rst_n;

  // Path from the search
  input wire sch_bfs_mov_path_valid;
  output reg sch_mov_bfs_path_ready;
  input wire [SCH_CTX_W-1:0] sch_bfs_mov_path_ctx;
  input wire [SCH_TABLE_W-1:0] sch_bfs_mov_path_table;
  input wire sch_bfs_mov_path_mode;
  input wire [SCH_DESC_LOG2_W-1:0] sch_bfs_mov_path_log2;
  input wire [SCH_LINE_W-1:0] sch_bfs_mov_path_base;
  input wire [SCH_HASH_W-1:0] sch_bfs_mov_path_seed1;
  input wire [SCH_HASH_W-1:0] sch_bfs_mov_path_seed2;
  input wire [SCH_DESC_KICK_W-1:0] sch_bfs_mov_path_kick;
  input wire [SCH_DESC_BUDGET_W-1:0] sch_bfs_mov_path_budget;
  input wire [SCH_BUCKET_W-1:0] sch_bfs_mov_path_bucket1;
  input wire [SCH_BUCKET_W-1:0] sch_bfs_mov_path_bucket2;
  input wire [SCH_SLOTDATA_W-1:0] sch_bfs_mov_path_new;
  input wire [SCH_TAG_W-1:0] sch_bfs_mov_path_keytag;
  input wire sch_bfs_mov_path_found;
  input wire [SCH_PATH_LENGTH_W-1:0] sch_bfs_mov_path_length;
  input wire [SCH_PATH_BUCKETS_W-1:0] sch_bfs_mov_path_bucket;
  input wire [SCH_PATH_SLOTS_W-1:0] sch_bfs_mov_path_slot;

  // Engine requests to the far-atomic unit
  output reg sch_mov_fau_req_valid;
  input wire sch_fau_mov_req_ready;
  output reg [SCH_EOP_W-1:0] sch_mov_fau_req_op;
  output reg [SCH_ETAG_W-1:0] sch_mov_fau_req_tag;
  output reg [SCH_TABLE_W-1:0] sch_mov_fau_req_table;
  output reg [SCH_LINE_W-1:0] sch_mov_fau_req_line0;
  output reg [SCH_LINE_W-1:0] sch_mov_fau_req_line1;
  output reg [SCH_SLOT_IDX_W-1:0] sch_mov_fau_req_slot0;
  output reg [SCH_SLOT_IDX_W-1:0] sch_mov_fau_req_slot1;
  output reg sch_mov_fau_req_wide;
  output reg [SCH_SLOTDATA_W-1:0] sch_mov_fau_req_cmp;
  output reg [SCH_SLOTDATA_W-1:0] sch_mov_fau_req_new;
  input wire sch_fau_mov_rsp_valid;
  output reg sch_mov_fau_rsp_ready;
  input wire [SCH_ETAG_W-1:0] sch_fau_mov_rsp_tag;
  input wire [SCH_FST_W-1:0] sch_fau_mov_rsp_status;
  input wire sch_fau_mov_rsp_applied;
  input wire sch_fau_mov_rsp_last;
  input wire [SCH_DATA_W-1:0] sch_fau_mov_rsp_data;

  // Bucket hash
  output reg sch_mov_hash_req_valid;
  input wire sch_hash_mov_req_ready;
  output reg [SCH_HASH_REQ_TAG_W-1:0] sch_mov_hash_req_tag;
  output reg sch_mov_hash_req_mode;
  output reg [SCH_DESC_LOG2_W-1:0] sch_mov_hash_req_log2;
  output reg [SCH_HASH_W-1:0] sch_mov_hash_req_seed1;
  output reg [SCH_HASH_W-1:0] sch_mov_hash_req_seed2;
  output reg [SCH_BUCKET_W-1:0] sch_mov_hash_req_bucket;
  output reg [SCH_DATA_W-1:0] sch_mov_hash_req_line;
  input wire sch_hash_mov_rsp_valid;
  output reg sch_mov_hash_rsp_ready;
  input wire [SCH_HASH_REQ_TAG_W-1:0] sch_hash_rsp_tag;
  input wire [SCH_HASH_OTHERS_W-1:0] sch_hash_rsp_other;
  input wire [SCH_HASH_SLOT_TAGS_W-1:0] sch_hash_rsp_slot_tag;

  // Contexts: move locks, results and repair
  output reg sch_mov_ctx_lock_valid;
  input wire sch_ctx_mov_lock_ready;
  output reg [SCH_MOV_SLOT_W-1:0] sch_mov_ctx_lock_mslot;
  output reg [SCH_TABLE_W-1:0] sch_mov_ctx_lock_table;
  output reg [SCH_BUCKET_W-1:0] sch_mov_ctx_lock_bucket;
  output reg [SCH_TAG_W-1:0] sch_mov_ctx_lock_tag;
  input wire sch_ctx_mov_lock_valid;
  input wire [SCH_MOV_SLOT_W-1:0] sch_ctx_mov_lock_mslot;
  input wire sch_ctx_mov_lock_granted;
  output reg sch_mov_ctx_unlock_valid;
  output reg [SCH_MOV_SLOT_W-1:0] sch_mov_ctx_unlock_mslot;
  output reg sch_mov_ctx_done_valid;
  input wire sch_ctx_mov_done_ready;
  output reg [SCH_CTX_W-1:0] sch_mov_ctx_done_ctx;
  output reg [SCH_MOV_ST_W-1:0] sch_mov_ctx_done_status;
  output reg [SCH_DESC_KICK_W-1:0] sch_mov_ctx_done_kicks;
  input wire sch_ctx_mov_repair_valid;
  output wire sch_mov_ctx_repair_ready;
  input wire [SCH_TABLE_W-1:0] sch_ctx_mov_repair_table;
  input wire sch_ctx_mov_repair_mode;
  input wire [SCH_LINE_W-1:0] sch_ctx_mov_repair_base;
  output wire sch_mov_ctx_repair_done_valid;
  output wire [SCH_TABLE_W-1:0] sch_mov_ctx_repair_done_table;

  // Memory read client mov
  output wire sch_mov_mem_rd_valid;
  input wire sch_mem_mov_rd_ready;
  output wire [SCH_LINE_W-1:0] sch_mov_mem_rd_addr;
  output wire [SCH_MEM_TAG_W-1:0] sch_mov_mem_rd_tag;
  input wire sch_mem_mov_rdrsp_valid;
  output reg sch_mov_mem_rdrsp_ready;
  input wire [SCH_MEM_TAG_W-1:0] sch_mem_mov_rdrsp_tag;
  input wire [SCH_DATA_W-1:0] sch_mem_mov_rdrsp_data;
  input wire [SCH_MEM_ERR_W-1:0] sch_mem_mov_rdrsp_err;

  // Memory write client mov
  output reg sch_mov_mem_wr_valid;
  input wire sch_mem_mov_wr_ready;
  output reg [SCH_LINE_W-1:0] sch_mov_mem_wr_addr;
  output reg [SCH_DATA_W-1:0] sch_mov_mem_wr_data;
  output wire [SCH_STRB_W-1:0] sch_mov_mem_wr_strb;
  output reg [SCH_MEM_TAG_W-1:0] sch_mov_mem_wr_tag;
  input wire sch_mem_mov_wrrsp_valid;
  output reg sch_mov_mem_wrrsp_ready;
  input wire [SCH_MEM_TAG_W-1:0] sch_mem_mov_wrrsp_tag;
  input wire [SCH_MEM_ERR_W-1:0] sch_mem_mov_wrrsp_err;

  // Registers
  input wire [SCH_LINE_W-1:0] sch_reg_mov_logbase;
  output reg sch_mov_reg_err_valid;
  output reg [SCH_ERR_CODE_W-1:0] sch_mov_reg_err_code;
  output reg [SCH_ERR_INFO_W-1:0] sch_mov_reg_err_info;

  localparam integer N = SCH_MOV_SLOTS;

  // The search limits and the key's bucket pair are spent once a path
  // arrives, and the repair keeps one log read in flight, so these inputs
  // are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire sch_mov_unused = ^{sch_bfs_mov_path_kick, sch_bfs_mov_path_budget,
      sch_bfs_mov_path_bucket1, sch_bfs_mov_path_bucket2, sch_bfs_mov_path_keytag,
      sch_fau_mov_rsp_applied, sch_fau_mov_rsp_tag[7:5], sch_hash_rsp_tag[7:4],
      sch_mem_mov_rdrsp_tag, sch_mem_mov_wrrsp_tag[7:6]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Drop every ready while in reset
  reg sch_mov_live;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_mov_live <= 1'b0;
      sch_mov_fau_rsp_ready <= 1'b0;
      sch_mov_hash_rsp_ready <= 1'b0;
      sch_mov_mem_rdrsp_ready <= 1'b0;
      sch_mov_mem_wrrsp_ready <= 1'b0;
    end else begin
      sch_mov_live <= 1'b1;
      sch_mov_fau_rsp_ready <= 1'b1;
      sch_mov_hash_rsp_ready <= 1'b1;
      sch_mov_mem_rdrsp_ready <= 1'b1;
      sch_mov_mem_wrrsp_ready <= 1'b1;
    end
  end

  // Response handshakes
  wire fau_rsp_fire = sch_fau_mov_rsp_valid && sch_mov_fau_rsp_ready;
  wire fau_rsp_repair = sch_fau_mov_rsp_tag[SCH_MOV_TAG_REPAIR_BIT];
  wire [SCH_MOV_SLOT_W-1:0] fau_rsp_slot = sch_fau_mov_rsp_tag[SCH_MOV_SLOT_W-1:0];
  wire hash_rsp_fire = sch_hash_mov_rsp_valid && sch_mov_hash_rsp_ready;
  wire [SCH_MOV_SLOT_W-1:0] hash_rsp_slot = sch_hash_rsp_tag[SCH_MOV_SLOT_W-1:0];
  wire wrrsp_fire = sch_mem_mov_wrrsp_valid && sch_mov_mem_wrrsp_ready;
  wire wrrsp_repair = sch_mem_mov_wrrsp_tag[SCH_MOV_TAG_REPAIR_BIT];
  wire [SCH_MOV_SLOT_W-1:0] wrrsp_slot = sch_mem_mov_wrrsp_tag[SCH_MOV_SLOT_W-1:0];
  wire wrrsp_turn = sch_mem_mov_wrrsp_tag[SCH_MOV_TAG_TURN_BIT];
  wire rdrsp_fire = sch_mem_mov_rdrsp_valid && sch_mov_mem_rdrsp_ready;

  // Slot outputs, flattened
  wire [N-1:0] slot_idle;
  wire [N-1:0] slot_parked;
  wire [N-1:0] slot_want_wr;
  wire [N-1:0] slot_want_fau;
  wire [N-1:0] slot_want_hash;
  wire [N-1:0] slot_want_lock;
  wire [N-1:0] slot_want_done;
  wire [N-1:0] slot_unlock;
  wire [N-1:0] slot_holding_lock;
  wire [N-1:0] slot_logged_ack;
  wire [N-1:0] slot_wr_turn;
  wire [N*SCH_DATA_W-1:0] slot_wr_data;
  wire [N*SCH_EOP_W-1:0] slot_fau_op;
  wire [N*SCH_TABLE_W-1:0] slot_fau_table;
  wire [N*SCH_LINE_W-1:0] slot_fau_line0;
  wire [N*SCH_LINE_W-1:0] slot_fau_line1;
  wire [N*SCH_SLOT_IDX_W-1:0] slot_fau_slot0;
  wire [N*SCH_SLOT_IDX_W-1:0] slot_fau_slot1;
  wire [N-1:0] slot_fau_wide;
  wire [N*SCH_SLOTDATA_W-1:0] slot_fau_cmp;
  wire [N*SCH_SLOTDATA_W-1:0] slot_fau_new;
  wire [N-1:0] slot_hash_mode;
  wire [N*5-1:0] slot_hash_log2;
  wire [N*SCH_HASH_W-1:0] slot_hash_seed1;
  wire [N*SCH_HASH_W-1:0] slot_hash_seed2;
  wire [N*SCH_BUCKET_W-1:0] slot_hash_bucket;
  wire [N*SCH_DATA_W-1:0] slot_hash_line;
  wire [N*SCH_BUCKET_W-1:0] slot_lock_bucket;
  wire [N*SCH_TAG_W-1:0] slot_lock_tag;
  wire [N*SCH_CTX_W-1:0] slot_done_ctx;
  wire [N*SCH_MOV_ST_W-1:0] slot_done_status;
  wire [N*SCH_MOV_LEN_W-1:0] slot_done_kicks;
  wire [N*SCH_MOV_LEN_W-1:0] slot_length;

  // Grants
  wire [N-1:0] grant_wr;
  wire [N-1:0] grant_fau;
  wire [N-1:0] grant_hash;
  wire [N-1:0] grant_lock;
  wire [N-1:0] grant_done;

  // Take a path into the lowest idle slot
  wire path_fire = sch_bfs_mov_path_valid && sch_mov_bfs_path_ready;
  reg [SCH_MOV_SLOT_W-1:0] free_slot;
  integer free_index;
  always @* begin
    free_slot = {SCH_MOV_SLOT_W{1'b0}};
    for (free_index = N - 1; free_index >= 0; free_index = free_index - 1) begin
      if (slot_idle[free_index]) begin
        free_slot = free_index[SCH_MOV_SLOT_W-1:0];
      end
    end
  end

  // Bypass the slots while every one is parked
  wire all_parked = (slot_parked == {N{1'b1}});
  wire path_bypass = path_fire && all_parked;
  wire [N-1:0] start = (path_fire && !all_parked) ?
      ({{(N - 1) {1'b0}}, 1'b1} << free_slot) : {N{1'b0}};

  // Victim slot content of an engine response, for the slot it returns to
  wire [SCH_SLOT_IDX_W-1:0] rsp_slot_index =
      slot_fau_slot0[SCH_SLOT_IDX_W*fau_rsp_slot+:SCH_SLOT_IDX_W];
  wire rsp_wide = slot_fau_wide[fau_rsp_slot];
  wire [SCH_SLOTDATA_W-1:0] rsp_victim = rsp_wide ?
      sch_fau_mov_rsp_data[SCH_INL_SLOT_W*rsp_slot_index[1:0]+:SCH_INL_SLOT_W] :
      {64'd0, sch_fau_mov_rsp_data[SCH_PTR_SLOT_W*rsp_slot_index+:SCH_PTR_SLOT_W]};

  // Path slots
  genvar slot;
  generate
    for (slot = 0; slot < N; slot = slot + 1) begin : g_slot
      sch_mov_slot u_slot (
          .clk              (clk),
          .rst_n            (rst_n),
          .start            (start[slot]),
          .path_found       (sch_bfs_mov_path_found),
          .path_length      (sch_bfs_mov_path_length),
          .path_ctx         (sch_bfs_mov_path_ctx),
          .path_table       (sch_bfs_mov_path_table),
          .path_mode        (sch_bfs_mov_path_mode),
          .path_log2        (sch_bfs_mov_path_log2),
          .path_base        (sch_bfs_mov_path_base),
          .path_seed1       (sch_bfs_mov_path_seed1),
          .path_seed2       (sch_bfs_mov_path_seed2),
          .path_new         (sch_bfs_mov_path_new),
          .path_bucket      (sch_bfs_mov_path_bucket),
          .path_slot        (sch_bfs_mov_path_slot),
          .wr_grant         (grant_wr[slot]),
          .fau_grant        (grant_fau[slot]),
          .hash_grant       (grant_hash[slot]),
          .lock_grant       (grant_lock[slot]),
          .done_grant       (grant_done[slot]),
          .wrack_valid      (wrrsp_fire && !wrrsp_repair && (wrrsp_slot == slot)),
          .wrack_turn       (wrrsp_turn),
          .wrack_err        (sch_mem_mov_wrrsp_err),
          .fau_rsp_valid    (fau_rsp_fire && !fau_rsp_repair && (fau_rsp_slot == slot)),
          .fau_rsp_status   (sch_fau_mov_rsp_status),
          .fau_rsp_victim   (rsp_victim),
          .fau_rsp_lost     (sch_fau_mov_rsp_data[SCH_MOVE_RSP_LOST_BIT]),
          .repair_done      (sch_mov_ctx_repair_done_valid),
          .repair_table     (sch_mov_ctx_repair_done_table),
          .hash_rsp_valid   (hash_rsp_fire && (hash_rsp_slot == slot)),
          .hash_rsp_other   (sch_hash_rsp_other),
          .hash_rsp_slot_tag(sch_hash_rsp_slot_tag),
          .lock_rsp_valid   (sch_ctx_mov_lock_valid && (sch_ctx_mov_lock_mslot == slot)),
          .lock_rsp_granted (sch_ctx_mov_lock_granted),
          .idle             (slot_idle[slot]),
          .parked           (slot_parked[slot]),
          .want_wr          (slot_want_wr[slot]),
          .want_fau         (slot_want_fau[slot]),
          .want_hash        (slot_want_hash[slot]),
          .want_lock        (slot_want_lock[slot]),
          .want_done        (slot_want_done[slot]),
          .unlock           (slot_unlock[slot]),
          .holding_lock     (slot_holding_lock[slot]),
          .logged_ack       (slot_logged_ack[slot]),
          .wr_turn          (slot_wr_turn[slot]),
          .wr_data          (slot_wr_data[SCH_DATA_W*slot+:SCH_DATA_W]),
          .fau_op           (slot_fau_op[SCH_EOP_W*slot+:SCH_EOP_W]),
          .fau_table        (slot_fau_table[SCH_TABLE_W*slot+:SCH_TABLE_W]),
          .fau_line0        (slot_fau_line0[SCH_LINE_W*slot+:SCH_LINE_W]),
          .fau_line1        (slot_fau_line1[SCH_LINE_W*slot+:SCH_LINE_W]),
          .fau_slot0        (slot_fau_slot0[SCH_SLOT_IDX_W*slot+:SCH_SLOT_IDX_W]),
          .fau_slot1        (slot_fau_slot1[SCH_SLOT_IDX_W*slot+:SCH_SLOT_IDX_W]),
          .fau_wide         (slot_fau_wide[slot]),
          .fau_cmp          (slot_fau_cmp[SCH_SLOTDATA_W*slot+:SCH_SLOTDATA_W]),
          .fau_new          (slot_fau_new[SCH_SLOTDATA_W*slot+:SCH_SLOTDATA_W]),
          .hash_mode        (slot_hash_mode[slot]),
          .hash_log2        (slot_hash_log2[5*slot+:5]),
          .hash_seed1       (slot_hash_seed1[SCH_HASH_W*slot+:SCH_HASH_W]),
          .hash_seed2       (slot_hash_seed2[SCH_HASH_W*slot+:SCH_HASH_W]),
          .hash_bucket      (slot_hash_bucket[SCH_BUCKET_W*slot+:SCH_BUCKET_W]),
          .hash_line        (slot_hash_line[SCH_DATA_W*slot+:SCH_DATA_W]),
          .lock_bucket      (slot_lock_bucket[SCH_BUCKET_W*slot+:SCH_BUCKET_W]),
          .lock_tag         (slot_lock_tag[SCH_TAG_W*slot+:SCH_TAG_W]),
          .done_ctx         (slot_done_ctx[SCH_CTX_W*slot+:SCH_CTX_W]),
          .done_status      (slot_done_status[SCH_MOV_ST_W*slot+:SCH_MOV_ST_W]),
          .done_kicks       (slot_done_kicks[SCH_MOV_LEN_W*slot+:SCH_MOV_LEN_W]),
          .length_out       (slot_length[SCH_MOV_LEN_W*slot+:SCH_MOV_LEN_W])
      );
    end
  endgenerate

  // Mark the log lines that a path has claimed since the repair started
  wire repair_fire = sch_ctx_mov_repair_valid && sch_mov_ctx_repair_ready;
  reg [N-1:0] sch_mov_touched;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_mov_touched <= {N{1'b0}};
    end else if (repair_fire) begin
      sch_mov_touched <= ~(slot_idle | slot_parked) | start;
    end else begin
      sch_mov_touched <= sch_mov_touched | start;
    end
  end

  // Repair engine
  wire repair_want_fau;
  wire repair_want_wr;
  wire repair_want_err;
  wire repair_fau_grant;
  wire repair_wr_grant;
  wire repair_err_grant;
  wire [SCH_EOP_W-1:0] repair_fau_op;
  wire [SCH_TABLE_W-1:0] repair_fau_table;
  wire [SCH_LINE_W-1:0] repair_fau_line0;
  wire [SCH_LINE_W-1:0] repair_fau_line1;
  wire [SCH_SLOT_IDX_W-1:0] repair_fau_slot0;
  wire [SCH_SLOT_IDX_W-1:0] repair_fau_slot1;
  wire repair_fau_wide;
  wire [SCH_SLOTDATA_W-1:0] repair_fau_cmp;
  wire [SCH_MOV_SLOT_W-1:0] repair_wr_line;
  wire [SCH_ERR_CODE_W-1:0] repair_err_code;
  wire [SCH_ERR_INFO_W-1:0] repair_err_info;
  wire repair_active;

  sch_mov_repair u_repair (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .sch_ctx_mov_repair_valid     (sch_ctx_mov_repair_valid),
      .sch_mov_ctx_repair_ready     (sch_mov_ctx_repair_ready),
      .sch_ctx_mov_repair_table     (sch_ctx_mov_repair_table),
      .sch_ctx_mov_repair_mode      (sch_ctx_mov_repair_mode),
      .sch_ctx_mov_repair_base      (sch_ctx_mov_repair_base),
      .sch_mov_ctx_repair_done_valid(sch_mov_ctx_repair_done_valid),
      .sch_mov_ctx_repair_done_table(sch_mov_ctx_repair_done_table),
      .logbase                      (sch_reg_mov_logbase),
      .touched                      (sch_mov_touched),
      .sch_mov_mem_rd_valid         (sch_mov_mem_rd_valid),
      .sch_mem_mov_rd_ready         (sch_mem_mov_rd_ready),
      .sch_mov_mem_rd_addr          (sch_mov_mem_rd_addr),
      .sch_mov_mem_rd_tag           (sch_mov_mem_rd_tag),
      .rdrsp_valid                  (rdrsp_fire),
      .rdrsp_data                   (sch_mem_mov_rdrsp_data),
      .rdrsp_err                    (sch_mem_mov_rdrsp_err),
      .want_fau                     (repair_want_fau),
      .fau_grant                    (repair_fau_grant),
      .fau_op                       (repair_fau_op),
      .fau_table                    (repair_fau_table),
      .fau_line0                    (repair_fau_line0),
      .fau_line1                    (repair_fau_line1),
      .fau_slot0                    (repair_fau_slot0),
      .fau_slot1                    (repair_fau_slot1),
      .fau_wide                     (repair_fau_wide),
      .fau_cmp                      (repair_fau_cmp),
      .fau_rsp_valid                (fau_rsp_fire && fau_rsp_repair),
      .fau_rsp_status               (sch_fau_mov_rsp_status),
      .fau_rsp_last                 (sch_fau_mov_rsp_last),
      .fau_rsp_data                 (sch_fau_mov_rsp_data),
      .want_wr                      (repair_want_wr),
      .wr_grant                     (repair_wr_grant),
      .wr_line                      (repair_wr_line),
      .wrack_valid                  (wrrsp_fire && wrrsp_repair),
      .want_err                     (repair_want_err),
      .err_grant                    (repair_err_grant),
      .err_code                     (repair_err_code),
      .err_info                     (repair_err_info),
      .active                       (repair_active)
  );

  // Round-robin pickers
  wire fau_free = !sch_mov_fau_req_valid || sch_fau_mov_req_ready;
  wire hash_free = !sch_mov_hash_req_valid || sch_hash_mov_req_ready;
  wire lock_free = !sch_mov_ctx_lock_valid || sch_ctx_mov_lock_ready;
  wire wr_free = !sch_mov_mem_wr_valid || sch_mem_mov_wr_ready;
  wire done_free = !sch_mov_ctx_done_valid || sch_ctx_mov_done_ready;

  // Answer a path at once while every slot is parked
  // A parked slot leaves only after a repair, which runs at a table enable,
  // and an enable is refused while the table has commands in flight. Holding
  // the path until a slot frees would therefore hang the command for good.
  reg sch_mov_bypass_valid;
  reg [SCH_CTX_W-1:0] sch_mov_bypass_ctx;
  reg [SCH_MOV_ST_W-1:0] sch_mov_bypass_status;

  // The held answer goes ahead of slot results on the result port
  wire bypass_grant = done_free && sch_mov_bypass_valid;
  wire bypass_held = (sch_mov_bypass_valid && !bypass_grant) || path_bypass;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_mov_bypass_valid <= 1'b0;
    end else if (path_bypass) begin
      sch_mov_bypass_valid <= 1'b1;
    end else if (bypass_grant) begin
      sch_mov_bypass_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (path_bypass) begin
      sch_mov_bypass_ctx <= sch_bfs_mov_path_ctx;
      sch_mov_bypass_status <= sch_bfs_mov_path_found ? SCH_MOV_MEM_ERROR : SCH_MOV_NO_PATH;
    end
  end

  // Port picks
  wire [SCH_MOV_SLOT_W-1:0] pick_fau;
  wire [SCH_MOV_SLOT_W-1:0] pick_hash;
  wire [SCH_MOV_SLOT_W-1:0] pick_lock;
  wire [SCH_MOV_SLOT_W-1:0] pick_wr;
  wire [SCH_MOV_SLOT_W-1:0] pick_done;
  wire any_fau;
  wire any_hash;
  wire any_lock;
  wire any_wr;
  wire any_done;

  // The repair engine goes first on shared ports, since it runs once per
  // table enable and keeps one request in flight
  wire load_fau = fau_free && any_fau && !repair_want_fau;
  wire load_wr = wr_free && any_wr && !repair_want_wr;
  wire load_hash = hash_free && any_hash;
  wire load_lock = lock_free && any_lock;
  wire load_done = done_free && any_done && !sch_mov_bypass_valid;
  assign repair_fau_grant = fau_free && repair_want_fau;
  assign repair_wr_grant  = wr_free && repair_want_wr;

  sch_mov_rr u_rr_fau (
      .clk    (clk),
      .rst_n  (rst_n),
      .want   (slot_want_fau),
      .advance(load_fau),
      .pick   (pick_fau),
      .any    (any_fau)
  );

  sch_mov_rr u_rr_hash (
      .clk    (clk),
      .rst_n  (rst_n),
      .want   (slot_want_hash),
      .advance(load_hash),
      .pick   (pick_hash),
      .any    (any_hash)
  );

  sch_mov_rr u_rr_lock (
      .clk    (clk),
      .rst_n  (rst_n),
      .want   (slot_want_lock),
      .advance(load_lock),
      .pick   (pick_lock),
      .any    (any_lock)
  );

  sch_mov_rr u_rr_wr (
      .clk    (clk),
      .rst_n  (rst_n),
      .want   (slot_want_wr),
      .advance(load_wr),
      .pick   (pick_wr),
      .any    (any_wr)
  );

  sch_mov_rr u_rr_done (
      .clk    (clk),
      .rst_n  (rst_n),
      .want   (slot_want_done),
      .advance(load_done),
      .pick   (pick_done),
      .any    (any_done)
  );

  wire [N-1:0] one = {{(N - 1) {1'b0}}, 1'b1};
  assign grant_fau  = load_fau ? (one << pick_fau) : {N{1'b0}};
  assign grant_hash = load_hash ? (one << pick_hash) : {N{1'b0}};
  assign grant_lock = load_lock ? (one << pick_lock) : {N{1'b0}};
  assign grant_wr   = load_wr ? (one << pick_wr) : {N{1'b0}};
  assign grant_done = load_done ? (one << pick_done) : {N{1'b0}};

  // Keep ready while an idle slot will remain after this cycle, or while
  // every slot is parked and the bypass answer has left
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_mov_bfs_path_ready <= 1'b0;
    end else begin
      sch_mov_bfs_path_ready <= sch_mov_live && (((slot_idle & ~start) != {N{1'b0}}) ||
          (all_parked && !bypass_held));
    end
  end

  // Engine request register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_mov_fau_req_valid <= 1'b0;
    end else if (fau_free) begin
      sch_mov_fau_req_valid <= repair_want_fau || any_fau;
    end
  end

  always @(posedge clk) begin
    if (repair_fau_grant) begin
      sch_mov_fau_req_op <= repair_fau_op;
      sch_mov_fau_req_tag <= SCH_MOV_TAG_REPAIR;
      sch_mov_fau_req_table <= repair_fau_table;
      sch_mov_fau_req_line0 <= repair_fau_line0;
      sch_mov_fau_req_line1 <= repair_fau_line1;
      sch_mov_fau_req_slot0 <= repair_fau_slot0;
      sch_mov_fau_req_slot1 <= repair_fau_slot1;
      sch_mov_fau_req_wide <= repair_fau_wide;
      sch_mov_fau_req_cmp <= repair_fau_cmp;
      sch_mov_fau_req_new <= {SCH_SLOTDATA_W{1'b0}};
    end else if (load_fau) begin
      sch_mov_fau_req_op <= slot_fau_op[SCH_EOP_W*pick_fau+:SCH_EOP_W];
      sch_mov_fau_req_tag <= {4'd0, pick_fau};
      sch_mov_fau_req_table <= slot_fau_table[SCH_TABLE_W*pick_fau+:SCH_TABLE_W];
      sch_mov_fau_req_line0 <= slot_fau_line0[SCH_LINE_W*pick_fau+:SCH_LINE_W];
      sch_mov_fau_req_line1 <= slot_fau_line1[SCH_LINE_W*pick_fau+:SCH_LINE_W];
      sch_mov_fau_req_slot0 <= slot_fau_slot0[SCH_SLOT_IDX_W*pick_fau+:SCH_SLOT_IDX_W];
      sch_mov_fau_req_slot1 <= slot_fau_slot1[SCH_SLOT_IDX_W*pick_fau+:SCH_SLOT_IDX_W];
      sch_mov_fau_req_wide <= slot_fau_wide[pick_fau];
      sch_mov_fau_req_cmp <= slot_fau_cmp[SCH_SLOTDATA_W*pick_fau+:SCH_SLOTDATA_W];
      sch_mov_fau_req_new <= slot_fau_new[SCH_SLOTDATA_W*pick_fau+:SCH_SLOTDATA_W];
    end
  end

  // Hash request register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_mov_hash_req_valid <= 1'b0;
    end else if (hash_free) begin
      sch_mov_hash_req_valid <= any_hash;
    end
  end

  always @(posedge clk) begin
    if (load_hash) begin
      sch_mov_hash_req_tag <= {4'd0, pick_hash};
      sch_mov_hash_req_mode <= slot_hash_mode[pick_hash];
      sch_mov_hash_req_log2 <= slot_hash_log2[5*pick_hash+:5];
      sch_mov_hash_req_seed1 <= slot_hash_seed1[SCH_HASH_W*pick_hash+:SCH_HASH_W];
      sch_mov_hash_req_seed2 <= slot_hash_seed2[SCH_HASH_W*pick_hash+:SCH_HASH_W];
      sch_mov_hash_req_bucket <= slot_hash_bucket[SCH_BUCKET_W*pick_hash+:SCH_BUCKET_W];
      sch_mov_hash_req_line <= slot_hash_line[SCH_DATA_W*pick_hash+:SCH_DATA_W];
    end
  end

  // Lock request register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_mov_ctx_lock_valid <= 1'b0;
    end else if (lock_free) begin
      sch_mov_ctx_lock_valid <= any_lock;
    end
  end

  always @(posedge clk) begin
    if (load_lock) begin
      sch_mov_ctx_lock_mslot <= pick_lock;
      sch_mov_ctx_lock_table <= slot_fau_table[SCH_TABLE_W*pick_lock+:SCH_TABLE_W];
      sch_mov_ctx_lock_bucket <= slot_lock_bucket[SCH_BUCKET_W*pick_lock+:SCH_BUCKET_W];
      sch_mov_ctx_lock_tag <= slot_lock_tag[SCH_TAG_W*pick_lock+:SCH_TAG_W];
    end
  end

  // Release a move lock the cycle after its step is answered
  reg [SCH_MOV_SLOT_W-1:0] unlock_slot;
  integer unlock_index;
  always @* begin
    unlock_slot = {SCH_MOV_SLOT_W{1'b0}};
    for (unlock_index = 0; unlock_index < N; unlock_index = unlock_index + 1) begin
      if (slot_unlock[unlock_index]) begin
        unlock_slot = unlock_index[SCH_MOV_SLOT_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_mov_ctx_unlock_valid <= 1'b0;
      sch_mov_ctx_unlock_mslot <= {SCH_MOV_SLOT_W{1'b0}};
    end else begin
      sch_mov_ctx_unlock_valid <= (slot_unlock != {N{1'b0}});
      sch_mov_ctx_unlock_mslot <= unlock_slot;
    end
  end

  // Result register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_mov_ctx_done_valid <= 1'b0;
    end else if (done_free) begin
      sch_mov_ctx_done_valid <= sch_mov_bypass_valid || any_done;
    end
  end

  always @(posedge clk) begin
    if (bypass_grant) begin
      sch_mov_ctx_done_ctx <= sch_mov_bypass_ctx;
      sch_mov_ctx_done_status <= sch_mov_bypass_status;
      sch_mov_ctx_done_kicks <= {SCH_DESC_KICK_W{1'b0}};
    end else if (load_done) begin
      sch_mov_ctx_done_ctx <= slot_done_ctx[SCH_CTX_W*pick_done+:SCH_CTX_W];
      sch_mov_ctx_done_status <= slot_done_status[SCH_MOV_ST_W*pick_done+:SCH_MOV_ST_W];
      sch_mov_ctx_done_kicks <= slot_done_kicks[SCH_MOV_LEN_W*pick_done+:SCH_MOV_LEN_W];
    end
  end

  // Move log write register
  assign sch_mov_mem_wr_strb = {SCH_STRB_W{1'b1}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_mov_mem_wr_valid <= 1'b0;
    end else if (wr_free) begin
      sch_mov_mem_wr_valid <= repair_want_wr || any_wr;
    end
  end

  always @(posedge clk) begin
    if (repair_wr_grant) begin
      sch_mov_mem_wr_addr <= sch_reg_mov_logbase |
          {{(SCH_LINE_W - SCH_MOV_SLOT_W) {1'b0}}, repair_wr_line};
      sch_mov_mem_wr_data <= {SCH_DATA_W{1'b0}};
      sch_mov_mem_wr_tag <= SCH_MOV_TAG_REPAIR | {4'd0, repair_wr_line};
    end else if (load_wr) begin
      sch_mov_mem_wr_addr <= sch_reg_mov_logbase | {{(SCH_LINE_W - SCH_MOV_SLOT_W) {1'b0}}, pick_wr};
      sch_mov_mem_wr_data <= slot_wr_data[SCH_DATA_W*pick_wr+:SCH_DATA_W];
      sch_mov_mem_wr_tag <= {2'd0, slot_wr_turn[pick_wr], 1'b0, pick_wr};
    end
  end

  // Error records: a failed log write goes first, a repair read error waits
  wire wr_failed = wrrsp_fire && (sch_mem_mov_wrrsp_err != SCH_MEM_OK);
  assign repair_err_grant = repair_want_err && !wr_failed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_mov_reg_err_valid <= 1'b0;
      sch_mov_reg_err_code  <= {SCH_ERR_CODE_W{1'b0}};
      sch_mov_reg_err_info  <= {SCH_ERR_INFO_W{1'b0}};
    end else begin
      sch_mov_reg_err_valid <= wr_failed || repair_want_err;
      if (wr_failed) begin
        sch_mov_reg_err_code <= SCH_ERR_WRITE_SLVERR;
        sch_mov_reg_err_info <= {
          sch_reg_mov_logbase | {{(SCH_LINE_W - SCH_MOV_SLOT_W) {1'b0}}, wrrsp_slot}, 6'd0
        };
      end else if (repair_want_err) begin
        sch_mov_reg_err_code <= repair_err_code;
        sch_mov_reg_err_info <= repair_err_info;
      end
    end
  end

  // Slot and repair state read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire sch_mov_checker_taps = ^{slot_holding_lock, slot_logged_ack, slot_length, repair_active};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
