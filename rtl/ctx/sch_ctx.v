// Operation context unit
module sch_ctx (
    clk,
    rst_n,

    sch_qm_ctx_cmd_valid,
    sch_ctx_qm_cmd_ready,
    sch_qm_ctx_cmd_queue,
    sch_qm_ctx_cmd_sqslot,
    sch_qm_ctx_cmd_cmd,

    sch_ctx_reg_desc_valid,
    sch_ctx_reg_desc_table,
    sch_reg_ctx_desc_valid,
    sch_reg_ctx_desc_row,
    sch_reg_ctx_desc_ready,
    sch_ctx_reg_inflight_valid,
    sch_ctx_reg_inflight_table,
    sch_reg_ctx_enable_valid,
    sch_ctx_reg_enable_ready,
    sch_reg_ctx_enable_table,
    sch_ctx_reg_ready_valid,
    sch_ctx_reg_ready_table,
    sch_ctx_reg_ready_stash_error,
    sch_ctx_reg_resize_valid,
    sch_ctx_reg_resize_table,

    sch_ctx_hash_req_valid,
    sch_hash_ctx_req_ready,
    sch_ctx_hash_req_ctx,
    sch_ctx_hash_req_key,
    sch_ctx_hash_req_keylen,
    sch_ctx_hash_req_seed1,
    sch_ctx_hash_req_seed2,
    sch_ctx_hash_req_log2,
    sch_ctx_hash_req_mode,
    sch_hash_ctx_rsp_valid,
    sch_ctx_hash_rsp_ready,
    sch_hash_ctx_rsp_ctx,
    sch_hash_ctx_rsp_bucket1,
    sch_hash_ctx_rsp_bucket2,
    sch_hash_ctx_rsp_tag,

    sch_ctx_cmp_key_valid,
    sch_ctx_cmp_key_ctx,
    sch_ctx_cmp_key_key,
    sch_ctx_cmp_key_keylen,
    sch_ctx_cmp_setup_valid,
    sch_ctx_cmp_setup_ctx,
    sch_ctx_cmp_setup_mode,
    sch_ctx_cmp_setup_tag,
    sch_ctx_cmp_setup_stash,
    sch_cmp_ctx_rsp_valid,
    sch_ctx_cmp_rsp_ready,
    sch_cmp_ctx_rsp_ctx,
    sch_cmp_ctx_rsp_status,
    sch_cmp_ctx_rsp_hit,
    sch_cmp_ctx_rsp_hit_bucket,
    sch_cmp_ctx_rsp_hit_slot,
    sch_cmp_ctx_rsp_hit_data,
    sch_cmp_ctx_rsp_dup,
    sch_cmp_ctx_rsp_dup_bucket,
    sch_cmp_ctx_rsp_dup_slot,
    sch_cmp_ctx_rsp_dup_data,
    sch_cmp_ctx_rsp_free,
    sch_cmp_ctx_rsp_free_bucket,
    sch_cmp_ctx_rsp_free_slot,
    sch_cmp_ctx_rsp_fp,
    sch_cmp_ctx_raw_valid,
    sch_cmp_ctx_raw_tag,
    sch_cmp_ctx_raw_status,
    sch_cmp_ctx_raw_data,

    sch_ctx_fau_req_valid,
    sch_fau_ctx_req_ready,
    sch_ctx_fau_req_op,
    sch_ctx_fau_req_tag,
    sch_ctx_fau_req_table,
    sch_ctx_fau_req_line0,
    sch_ctx_fau_req_line1,
    sch_ctx_fau_req_slot0,
    sch_ctx_fau_req_slot1,
    sch_ctx_fau_req_wide,
    sch_ctx_fau_req_cmp,
    sch_ctx_fau_req_new,
    sch_fau_ctx_rsp_valid,
    sch_ctx_fau_rsp_ready,
    sch_fau_ctx_rsp_tag,
    sch_fau_ctx_rsp_status,
    sch_fau_ctx_rsp_applied,
    sch_fau_ctx_rsp_last,
    sch_fau_ctx_rsp_data,

    sch_ctx_bfs_req_valid,
    sch_bfs_ctx_req_ready,
    sch_ctx_bfs_req_ctx,
    sch_ctx_bfs_req_table,
    sch_ctx_bfs_req_mode,
    sch_ctx_bfs_req_log2,
    sch_ctx_bfs_req_base,
    sch_ctx_bfs_req_seed1,
    sch_ctx_bfs_req_seed2,
    sch_ctx_bfs_req_kick,
    sch_ctx_bfs_req_budget,
    sch_ctx_bfs_req_bucket1,
    sch_ctx_bfs_req_bucket2,
    sch_ctx_bfs_req_new,
    sch_ctx_bfs_req_keytag,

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

    sch_ctx_cpl_done_valid,
    sch_cpl_ctx_done_ready,
    sch_ctx_cpl_done_queue,
    sch_ctx_cpl_done_sqslot,
    sch_ctx_cpl_done_cmdid,
    sch_ctx_cpl_done_status,
    sch_ctx_cpl_done_result,
    sch_ctx_cpl_done_kicks,
    sch_ctx_cpl_done_opcode,
    sch_ctx_cpl_done_table,
    sch_ctx_cpl_done_retries,
    sch_ctx_cpl_done_stash,
    sch_ctx_cpl_done_fp,
    sch_ctx_cpl_done_counted,

    sch_ctx_reg_err_valid,
    sch_ctx_reg_err_code,
    sch_ctx_reg_err_info
);
  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_ctx_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire sch_qm_ctx_cmd_valid;
  output wire sch_ctx_qm_cmd_ready;
  input wire [SCH_QUEUE_W-1:0] sch_qm_ctx_cmd_queue;
  input wire [SCH_CTX_SQSLOT_W-1:0] sch_qm_ctx_cmd_sqslot;
  input wire [SCH_CMD_W-1:0] sch_qm_ctx_cmd_cmd;

  output wire sch_ctx_reg_desc_valid;
  output wire [SCH_TABLE_W-1:0] sch_ctx_reg_desc_table;
  input wire sch_reg_ctx_desc_valid;
  input wire [SCH_DESC_W-1:0] sch_reg_ctx_desc_row;
  input wire sch_reg_ctx_desc_ready;
  output wire sch_ctx_reg_inflight_valid;
  output wire [SCH_TABLE_W-1:0] sch_ctx_reg_inflight_table;
  input wire sch_reg_ctx_enable_valid;
  output wire sch_ctx_reg_enable_ready;
  input wire [SCH_TABLE_W-1:0] sch_reg_ctx_enable_table;
  output wire sch_ctx_reg_ready_valid;
  output wire [SCH_TABLE_W-1:0] sch_ctx_reg_ready_table;
  output wire sch_ctx_reg_ready_stash_error;
  output wire sch_ctx_reg_resize_valid;
  output wire [SCH_TABLE_W-1:0] sch_ctx_reg_resize_table;

  output wire sch_ctx_hash_req_valid;
  input wire sch_hash_ctx_req_ready;
  output wire [SCH_CTX_W-1:0] sch_ctx_hash_req_ctx;
  output wire [SCH_KEY_W-1:0] sch_ctx_hash_req_key;
  output wire [SCH_KEYLEN_W-1:0] sch_ctx_hash_req_keylen;
  output wire [SCH_HASH_W-1:0] sch_ctx_hash_req_seed1;
  output wire [SCH_HASH_W-1:0] sch_ctx_hash_req_seed2;
  output wire [SCH_DESC_LOG2_W-1:0] sch_ctx_hash_req_log2;
  output wire sch_ctx_hash_req_mode;
  input wire sch_hash_ctx_rsp_valid;
  output wire sch_ctx_hash_rsp_ready;
  input wire [SCH_CTX_W-1:0] sch_hash_ctx_rsp_ctx;
  input wire [SCH_BUCKET_W-1:0] sch_hash_ctx_rsp_bucket1;
  input wire [SCH_BUCKET_W-1:0] sch_hash_ctx_rsp_bucket2;
  input wire [SCH_TAG_W-1:0] sch_hash_ctx_rsp_tag;

  output wire sch_ctx_cmp_key_valid;
  output wire [SCH_CTX_W-1:0] sch_ctx_cmp_key_ctx;
  output wire [SCH_KEY_W-1:0] sch_ctx_cmp_key_key;
  output wire [SCH_KEYLEN_W-1:0] sch_ctx_cmp_key_keylen;
  output wire sch_ctx_cmp_setup_valid;
  output wire [SCH_CTX_W-1:0] sch_ctx_cmp_setup_ctx;
  output wire sch_ctx_cmp_setup_mode;
  output wire [SCH_TAG_W-1:0] sch_ctx_cmp_setup_tag;
  output wire sch_ctx_cmp_setup_stash;
  input wire sch_cmp_ctx_rsp_valid;
  output wire sch_ctx_cmp_rsp_ready;
  input wire [SCH_CTX_W-1:0] sch_cmp_ctx_rsp_ctx;
  input wire [SCH_FST_W-1:0] sch_cmp_ctx_rsp_status;
  input wire sch_cmp_ctx_rsp_hit;
  input wire sch_cmp_ctx_rsp_hit_bucket;
  input wire [SCH_SLOT_IDX_W-1:0] sch_cmp_ctx_rsp_hit_slot;
  input wire [SCH_SLOTDATA_W-1:0] sch_cmp_ctx_rsp_hit_data;
  input wire sch_cmp_ctx_rsp_dup;
  input wire sch_cmp_ctx_rsp_dup_bucket;
  input wire [SCH_SLOT_IDX_W-1:0] sch_cmp_ctx_rsp_dup_slot;
  input wire [SCH_SLOTDATA_W-1:0] sch_cmp_ctx_rsp_dup_data;
  input wire sch_cmp_ctx_rsp_free;
  input wire sch_cmp_ctx_rsp_free_bucket;
  input wire [SCH_SLOT_IDX_W-1:0] sch_cmp_ctx_rsp_free_slot;
  input wire [SCH_CTX_FP_W-1:0] sch_cmp_ctx_rsp_fp;
  input wire sch_cmp_ctx_raw_valid;
  input wire [SCH_ETAG_W-1:0] sch_cmp_ctx_raw_tag;
  input wire [SCH_FST_W-1:0] sch_cmp_ctx_raw_status;
  input wire [SCH_DATA_W-1:0] sch_cmp_ctx_raw_data;

  output wire sch_ctx_fau_req_valid;
  input wire sch_fau_ctx_req_ready;
  output wire [SCH_EOP_W-1:0] sch_ctx_fau_req_op;
  output wire [SCH_ETAG_W-1:0] sch_ctx_fau_req_tag;
  output wire [SCH_TABLE_W-1:0] sch_ctx_fau_req_table;
  output wire [SCH_LINE_W-1:0] sch_ctx_fau_req_line0;
  output wire [SCH_LINE_W-1:0] sch_ctx_fau_req_line1;
  output wire [SCH_SLOT_IDX_W-1:0] sch_ctx_fau_req_slot0;
  output wire [SCH_SLOT_IDX_W-1:0] sch_ctx_fau_req_slot1;
  output wire sch_ctx_fau_req_wide;
  output wire [SCH_SLOTDATA_W-1:0] sch_ctx_fau_req_cmp;
  output wire [SCH_SLOTDATA_W-1:0] sch_ctx_fau_req_new;
  input wire sch_fau_ctx_rsp_valid;
  output wire sch_ctx_fau_rsp_ready;
  input wire [SCH_ETAG_W-1:0] sch_fau_ctx_rsp_tag;
  input wire [SCH_FST_W-1:0] sch_fau_ctx_rsp_status;
  input wire sch_fau_ctx_rsp_applied;
  input wire sch_fau_ctx_rsp_last;
  input wire [SCH_DATA_W-1:0] sch_fau_ctx_rsp_data;

  output wire sch_ctx_bfs_req_valid;
  input wire sch_bfs_ctx_req_ready;
  output wire [SCH_CTX_W-1:0] sch_ctx_bfs_req_ctx;
  output wire [SCH_TABLE_W-1:0] sch_ctx_bfs_req_table;
  output wire sch_ctx_bfs_req_mode;
  output wire [SCH_DESC_LOG2_W-1:0] sch_ctx_bfs_req_log2;
  output wire [SCH_LINE_W-1:0] sch_ctx_bfs_req_base;
  output wire [SCH_HASH_W-1:0] sch_ctx_bfs_req_seed1;
  output wire [SCH_HASH_W-1:0] sch_ctx_bfs_req_seed2;
  output wire [SCH_DESC_KICK_W-1:0] sch_ctx_bfs_req_kick;
  output wire [SCH_DESC_BUDGET_W-1:0] sch_ctx_bfs_req_budget;
  output wire [SCH_BUCKET_W-1:0] sch_ctx_bfs_req_bucket1;
  output wire [SCH_BUCKET_W-1:0] sch_ctx_bfs_req_bucket2;
  output wire [SCH_SLOTDATA_W-1:0] sch_ctx_bfs_req_new;
  output wire [SCH_TAG_W-1:0] sch_ctx_bfs_req_keytag;

  input wire sch_mov_ctx_lock_valid;
  output wire sch_ctx_mov_lock_ready;
  input wire [SCH_CTX_MOVER_SLOT_W-1:0] sch_mov_ctx_lock_mslot;
  input wire [SCH_TABLE_W-1:0] sch_mov_ctx_lock_table;
  input wire [SCH_BUCKET_W-1:0] sch_mov_ctx_lock_bucket;
  input wire [SCH_TAG_W-1:0] sch_mov_ctx_lock_tag;
  output wire sch_ctx_mov_lock_valid;
  output wire [SCH_CTX_MOVER_SLOT_W-1:0] sch_ctx_mov_lock_mslot;
  output wire sch_ctx_mov_lock_granted;
  input wire sch_mov_ctx_unlock_valid;
  input wire [SCH_CTX_MOVER_SLOT_W-1:0] sch_mov_ctx_unlock_mslot;
  input wire sch_mov_ctx_done_valid;
  output wire sch_ctx_mov_done_ready;
  input wire [SCH_CTX_W-1:0] sch_mov_ctx_done_ctx;
  input wire [SCH_MOV_ST_W-1:0] sch_mov_ctx_done_status;
  input wire [SCH_DESC_KICK_W-1:0] sch_mov_ctx_done_kicks;
  output wire sch_ctx_mov_repair_valid;
  input wire sch_mov_ctx_repair_ready;
  output wire [SCH_TABLE_W-1:0] sch_ctx_mov_repair_table;
  output wire sch_ctx_mov_repair_mode;
  output wire [SCH_LINE_W-1:0] sch_ctx_mov_repair_base;
  input wire sch_mov_ctx_repair_done_valid;
  input wire [SCH_TABLE_W-1:0] sch_mov_ctx_repair_done_table;

  output wire sch_ctx_cpl_done_valid;
  input wire sch_cpl_ctx_done_ready;
  output wire [SCH_QUEUE_W-1:0] sch_ctx_cpl_done_queue;
  output wire [SCH_CTX_SQSLOT_W-1:0] sch_ctx_cpl_done_sqslot;
  output wire [SCH_CMD_ID_W-1:0] sch_ctx_cpl_done_cmdid;
  output wire [SCH_STATUS_W-1:0] sch_ctx_cpl_done_status;
  output wire [SCH_CMD_VALUE_W-1:0] sch_ctx_cpl_done_result;
  output wire [SCH_DESC_KICK_W-1:0] sch_ctx_cpl_done_kicks;
  output wire [SCH_CTX_OPCODE_W-1:0] sch_ctx_cpl_done_opcode;
  output wire [SCH_TABLE_W-1:0] sch_ctx_cpl_done_table;
  output wire [SCH_DESC_RETRY_W-1:0] sch_ctx_cpl_done_retries;
  output wire sch_ctx_cpl_done_stash;
  output wire [SCH_CTX_FP_W-1:0] sch_ctx_cpl_done_fp;
  output wire sch_ctx_cpl_done_counted;

  output wire sch_ctx_reg_err_valid;
  output wire [SCH_ERR_CODE_W-1:0] sch_ctx_reg_err_code;
  output wire [SCH_ERR_INFO_W-1:0] sch_ctx_reg_err_info;

  // Free a context one cycle after its completion is handed over
  wire dispatch_cpl_fire;
  wire [SCH_CTX_W-1:0] dispatch_cpl_ctx;
  reg free_valid;
  reg [SCH_CTX_W-1:0] free_ctx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid <= 1'b0;
      free_ctx   <= 7'd0;
    end else begin
      free_valid <= dispatch_cpl_fire;
      free_ctx   <= dispatch_cpl_ctx;
    end
  end

  // Allocate contexts and check commands
  wire                        enable_desc_req;
  wire [     SCH_TABLE_W-1:0] enable_desc_table;
  wire                        enable_desc_grant;
  wire                        enable_desc_valid;
  wire                        key_hash_valid;
  wire                        key_hash_pop;
  wire [       SCH_CTX_W-1:0] key_hash_ctx;
  wire [       SCH_KEY_W-1:0] key_hash_key;
  wire [    SCH_KEYLEN_W-1:0] key_hash_keylen;
  wire [      SCH_HASH_W-1:0] key_hash_seed1;
  wire [      SCH_HASH_W-1:0] key_hash_seed2;
  wire [ SCH_DESC_LOG2_W-1:0] key_hash_log2;
  wire                        key_hash_mode;
  wire                        early_valid;
  wire                        early_pop;
  wire [       SCH_CTX_W-1:0] early_ctx;
  wire [    SCH_STATUS_W-1:0] early_status;
  wire                        record_wen;
  wire [       SCH_CTX_W-1:0] record_waddr;
  wire [SCH_CTX_RECORD_W-1:0] record_wdata;
  wire                        table_wen;
  wire [       SCH_CTX_W-1:0] table_ctx;
  wire [     SCH_TABLE_W-1:0] table_value;
  wire                        alloc_fire;
  wire [       SCH_CTX_W-1:0] alloc_ctx;

  sch_ctx_alloc u_alloc (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .sch_qm_ctx_cmd_valid      (sch_qm_ctx_cmd_valid),
      .sch_ctx_qm_cmd_ready      (sch_ctx_qm_cmd_ready),
      .sch_qm_ctx_cmd_queue      (sch_qm_ctx_cmd_queue),
      .sch_qm_ctx_cmd_sqslot     (sch_qm_ctx_cmd_sqslot),
      .sch_qm_ctx_cmd_cmd        (sch_qm_ctx_cmd_cmd),
      .sch_ctx_reg_desc_valid    (sch_ctx_reg_desc_valid),
      .sch_ctx_reg_desc_table    (sch_ctx_reg_desc_table),
      .sch_reg_ctx_desc_valid    (sch_reg_ctx_desc_valid),
      .sch_reg_ctx_desc_row      (sch_reg_ctx_desc_row),
      .sch_reg_ctx_desc_ready    (sch_reg_ctx_desc_ready),
      .sch_ctx_reg_inflight_valid(sch_ctx_reg_inflight_valid),
      .sch_ctx_reg_inflight_table(sch_ctx_reg_inflight_table),
      .sch_ctx_cmp_key_valid     (sch_ctx_cmp_key_valid),
      .sch_ctx_cmp_key_ctx       (sch_ctx_cmp_key_ctx),
      .sch_ctx_cmp_key_key       (sch_ctx_cmp_key_key),
      .sch_ctx_cmp_key_keylen    (sch_ctx_cmp_key_keylen),
      .sch_ctx_free_valid        (free_valid),
      .sch_ctx_free_ctx          (free_ctx),
      .sch_ctx_enable_desc_req   (enable_desc_req),
      .sch_ctx_enable_desc_table (enable_desc_table),
      .sch_ctx_enable_desc_grant (enable_desc_grant),
      .sch_ctx_enable_desc_valid (enable_desc_valid),
      .sch_ctx_key_hash_valid    (key_hash_valid),
      .sch_ctx_key_hash_pop      (key_hash_pop),
      .sch_ctx_key_hash_ctx      (key_hash_ctx),
      .sch_ctx_key_hash_key      (key_hash_key),
      .sch_ctx_key_hash_keylen   (key_hash_keylen),
      .sch_ctx_key_hash_seed1    (key_hash_seed1),
      .sch_ctx_key_hash_seed2    (key_hash_seed2),
      .sch_ctx_key_hash_log2     (key_hash_log2),
      .sch_ctx_key_hash_mode     (key_hash_mode),
      .sch_ctx_early_valid       (early_valid),
      .sch_ctx_early_pop         (early_pop),
      .sch_ctx_early_ctx         (early_ctx),
      .sch_ctx_early_status      (early_status),
      .sch_ctx_record_wen        (record_wen),
      .sch_ctx_record_waddr      (record_waddr),
      .sch_ctx_record_wdata      (record_wdata),
      .sch_ctx_table_wen         (table_wen),
      .sch_ctx_table_ctx         (table_ctx),
      .sch_ctx_table_value       (table_value),
      .sch_ctx_alloc_fire        (alloc_fire),
      .sch_ctx_alloc_ctx         (alloc_ctx)
  );

  // Keep the table of each context
  reg [SCH_TABLE_W-1:0] ctx_table[0:SCH_CTXS-1];
  wire [SCH_CTX_W-1:0] dispatch_pick_ctx;

  always @(posedge clk) begin
    if (table_wen) begin
      ctx_table[table_ctx] <= table_value;
    end
  end

  // Merge the hash requests of allocation and rebuild
  wire rebuild_hash_valid;
  wire rebuild_hash_ready;
  wire [SCH_CTX_W-1:0] rebuild_hash_ctx;
  wire [SCH_CTX_INLINE_KEY_W-1:0] rebuild_hash_key;
  wire [SCH_HASH_W-1:0] rebuild_hash_seed1;
  wire [SCH_HASH_W-1:0] rebuild_hash_seed2;
  wire [SCH_DESC_LOG2_W-1:0] rebuild_hash_log2;
  wire hash_rsp_ctx;
  wire hash_rsp_enable;
  wire lock_held;

  sch_ctx_hash_port u_hash_port (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .sch_ctx_key_hash_valid    (key_hash_valid),
      .sch_ctx_key_hash_pop      (key_hash_pop),
      .sch_ctx_key_hash_ctx      (key_hash_ctx),
      .sch_ctx_key_hash_key      (key_hash_key),
      .sch_ctx_key_hash_keylen   (key_hash_keylen),
      .sch_ctx_key_hash_seed1    (key_hash_seed1),
      .sch_ctx_key_hash_seed2    (key_hash_seed2),
      .sch_ctx_key_hash_log2     (key_hash_log2),
      .sch_ctx_key_hash_mode     (key_hash_mode),
      .sch_ctx_rebuild_hash_valid(rebuild_hash_valid),
      .sch_ctx_rebuild_hash_ready(rebuild_hash_ready),
      .sch_ctx_rebuild_hash_ctx  (rebuild_hash_ctx),
      .sch_ctx_rebuild_hash_key  (rebuild_hash_key),
      .sch_ctx_rebuild_hash_seed1(rebuild_hash_seed1),
      .sch_ctx_rebuild_hash_seed2(rebuild_hash_seed2),
      .sch_ctx_rebuild_hash_log2 (rebuild_hash_log2),
      .sch_ctx_hash_req_valid    (sch_ctx_hash_req_valid),
      .sch_hash_ctx_req_ready    (sch_hash_ctx_req_ready),
      .sch_ctx_hash_req_ctx      (sch_ctx_hash_req_ctx),
      .sch_ctx_hash_req_key      (sch_ctx_hash_req_key),
      .sch_ctx_hash_req_keylen   (sch_ctx_hash_req_keylen),
      .sch_ctx_hash_req_seed1    (sch_ctx_hash_req_seed1),
      .sch_ctx_hash_req_seed2    (sch_ctx_hash_req_seed2),
      .sch_ctx_hash_req_log2     (sch_ctx_hash_req_log2),
      .sch_ctx_hash_req_mode     (sch_ctx_hash_req_mode),
      .sch_ctx_lock_held         (lock_held),
      .sch_hash_ctx_rsp_valid    (sch_hash_ctx_rsp_valid),
      .sch_ctx_hash_rsp_ready    (sch_ctx_hash_rsp_ready),
      .sch_ctx_hash_rsp_context  (hash_rsp_ctx),
      .sch_ctx_hash_rsp_rebuild  (hash_rsp_enable)
  );

  // Store the hash results
  wire [SCH_CTX_HASH_RECORD_W-1:0] hash_record_rdata;
  wire [SCH_CTX_RECORD_W-1:0] record_rdata;
  wire record_ren;
  wire [SCH_CTX_W-1:0] record_raddr;

  sch_ram_1r1w #(
      .DEPTH(SCH_CTXS),
      .WIDTH(SCH_CTX_HASH_RECORD_W)
  ) u_hash_record (
      .clk  (clk),
      .ren  (record_ren),
      .raddr(record_raddr),
      .rdata(hash_record_rdata),
      .wen  (hash_rsp_ctx),
      .waddr(sch_hash_ctx_rsp_ctx),
      .wdata({sch_hash_ctx_rsp_tag, sch_hash_ctx_rsp_bucket2, sch_hash_ctx_rsp_bucket1})
  );

  // Store the command records
  sch_ram_1r1w #(
      .DEPTH(SCH_CTXS),
      .WIDTH(SCH_CTX_RECORD_W)
  ) u_record (
      .clk  (clk),
      .ren  (record_ren),
      .raddr(record_raddr),
      .rdata(record_rdata),
      .wen  (record_wen),
      .waddr(record_waddr),
      .wdata(record_wdata)
  );

  // Chain operations on the same key
  wire go_valid;
  wire [SCH_CTX_W-1:0] go_ctx;
  wire release_remove_valid;
  wire [SCH_CTX_W-1:0] release_remove_ctx;
  wire release_unlock_valid;
  wire [SCH_CTX_W-1:0] release_unlock_ctx;
  wire remove_valid;
  wire [SCH_CTX_W-1:0] remove_ctx;
  wire cam_insert_fire;
  wire cam_insert_lock;
  wire [SCH_CTX_CAM_ID_W-1:0] cam_insert_id;
  wire [SCH_CTX_CAM_KEY_W-1:0] cam_insert_key;
  wire cam_link_valid;
  wire [SCH_CTX_CAM_ID_W-1:0] cam_link_predecessor;
  wire [SCH_CTX_W-1:0] cam_link_successor;
  wire [SCH_CTX_CAM_TAIL_COUNT_W-1:0] cam_multi_tail;

  sch_ctx_cam u_cam (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .sch_ctx_insert_valid        (hash_rsp_ctx),
      .sch_ctx_insert_ctx          (sch_hash_ctx_rsp_ctx),
      .sch_ctx_insert_table        (ctx_table[sch_hash_ctx_rsp_ctx]),
      .sch_ctx_insert_bucket1      (sch_hash_ctx_rsp_bucket1),
      .sch_ctx_insert_bucket2      (sch_hash_ctx_rsp_bucket2),
      .sch_ctx_insert_tag          (sch_hash_ctx_rsp_tag),
      .sch_mov_ctx_lock_valid      (sch_mov_ctx_lock_valid),
      .sch_ctx_mov_lock_ready      (sch_ctx_mov_lock_ready),
      .sch_mov_ctx_lock_mslot      (sch_mov_ctx_lock_mslot),
      .sch_mov_ctx_lock_table      (sch_mov_ctx_lock_table),
      .sch_mov_ctx_lock_bucket     (sch_mov_ctx_lock_bucket),
      .sch_mov_ctx_lock_tag        (sch_mov_ctx_lock_tag),
      .sch_ctx_mov_lock_valid      (sch_ctx_mov_lock_valid),
      .sch_ctx_mov_lock_mslot      (sch_ctx_mov_lock_mslot),
      .sch_ctx_mov_lock_granted    (sch_ctx_mov_lock_granted),
      .sch_ctx_lock_held           (lock_held),
      .sch_mov_ctx_unlock_valid    (sch_mov_ctx_unlock_valid),
      .sch_mov_ctx_unlock_mslot    (sch_mov_ctx_unlock_mslot),
      .sch_ctx_remove_valid        (remove_valid),
      .sch_ctx_remove_ctx          (remove_ctx),
      .sch_ctx_go_valid            (go_valid),
      .sch_ctx_go_ctx              (go_ctx),
      .sch_ctx_release_remove_valid(release_remove_valid),
      .sch_ctx_release_remove_ctx  (release_remove_ctx),
      .sch_ctx_release_unlock_valid(release_unlock_valid),
      .sch_ctx_release_unlock_ctx  (release_unlock_ctx),
      .sch_ctx_cam_insert_fire     (cam_insert_fire),
      .sch_ctx_cam_insert_lock     (cam_insert_lock),
      .sch_ctx_cam_insert_id       (cam_insert_id),
      .sch_ctx_cam_insert_key      (cam_insert_key),
      .sch_ctx_cam_link_valid      (cam_link_valid),
      .sch_ctx_cam_link_predecessor(cam_link_predecessor),
      .sch_ctx_cam_link_successor  (cam_link_successor),
      .sch_ctx_cam_multi_tail      (cam_multi_tail)
  );

  // Keep the stash directories
  wire directory_rd_enable;
  wire [SCH_TABLE_W-1:0] directory_rd_table;
  wire [SCH_CTX_DIRECTORY_ROW_W-1:0] directory_rd_tags;
  wire [SCH_STASH_ENTRIES-1:0] directory_rd_valid_bits;
  wire directory_wr_valid;
  wire [SCH_TABLE_W-1:0] directory_wr_table;
  wire [SCH_CTX_DIRECTORY_ROW_W-1:0] directory_wr_tags;
  wire [SCH_STASH_ENTRIES-1:0] directory_wr_valid_bits;
  wire directory_rebuild_valid;
  wire directory_rebuild_ready;
  wire [SCH_TABLE_W-1:0] directory_rebuild_table;
  wire [SCH_CTX_DIRECTORY_ROW_W-1:0] directory_rebuild_tags;
  wire [SCH_STASH_ENTRIES-1:0] directory_rebuild_valid_bits;
  wire directory_changed;

  sch_ctx_stash u_stash (
      .clk                                 (clk),
      .rst_n                               (rst_n),
      .sch_ctx_directory_rd_enable         (directory_rd_enable),
      .sch_ctx_directory_rd_table          (directory_rd_table),
      .sch_ctx_directory_rd_tags           (directory_rd_tags),
      .sch_ctx_directory_rd_valid_bits     (directory_rd_valid_bits),
      .sch_ctx_directory_wr_valid          (directory_wr_valid),
      .sch_ctx_directory_wr_table          (directory_wr_table),
      .sch_ctx_directory_wr_tags           (directory_wr_tags),
      .sch_ctx_directory_wr_valid_bits     (directory_wr_valid_bits),
      .sch_ctx_directory_rebuild_valid     (directory_rebuild_valid),
      .sch_ctx_directory_rebuild_ready     (directory_rebuild_ready),
      .sch_ctx_directory_rebuild_table     (directory_rebuild_table),
      .sch_ctx_directory_rebuild_tags      (directory_rebuild_tags),
      .sch_ctx_directory_rebuild_valid_bits(directory_rebuild_valid_bits),
      .sch_ctx_directory_changed           (directory_changed)
  );

  // Run the table enable sequence
  wire rebuild_req_valid;
  wire rebuild_req_ready;
  wire [SCH_ETAG_W-1:0] rebuild_req_tag;
  wire [SCH_TABLE_W-1:0] rebuild_req_table;
  wire [SCH_LINE_W-1:0] rebuild_req_line;
  wire enable_busy;

  sch_ctx_enable u_enable (
      .clk                                 (clk),
      .rst_n                               (rst_n),
      .sch_reg_ctx_enable_valid            (sch_reg_ctx_enable_valid),
      .sch_ctx_reg_enable_ready            (sch_ctx_reg_enable_ready),
      .sch_reg_ctx_enable_table            (sch_reg_ctx_enable_table),
      .sch_ctx_enable_desc_req             (enable_desc_req),
      .sch_ctx_enable_desc_table           (enable_desc_table),
      .sch_ctx_enable_desc_grant           (enable_desc_grant),
      .sch_ctx_enable_desc_valid           (enable_desc_valid),
      .sch_reg_ctx_desc_row                (sch_reg_ctx_desc_row),
      .sch_ctx_mov_repair_valid            (sch_ctx_mov_repair_valid),
      .sch_mov_ctx_repair_ready            (sch_mov_ctx_repair_ready),
      .sch_ctx_mov_repair_table            (sch_ctx_mov_repair_table),
      .sch_ctx_mov_repair_mode             (sch_ctx_mov_repair_mode),
      .sch_ctx_mov_repair_base             (sch_ctx_mov_repair_base),
      .sch_mov_ctx_repair_done_valid       (sch_mov_ctx_repair_done_valid),
      .sch_mov_ctx_repair_done_table       (sch_mov_ctx_repair_done_table),
      .sch_ctx_rebuild_req_valid           (rebuild_req_valid),
      .sch_ctx_rebuild_req_ready           (rebuild_req_ready),
      .sch_ctx_rebuild_req_tag             (rebuild_req_tag),
      .sch_ctx_rebuild_req_table           (rebuild_req_table),
      .sch_ctx_rebuild_req_line            (rebuild_req_line),
      .sch_ctx_rebuild_rsp_valid           (sch_cmp_ctx_raw_valid),
      .sch_ctx_rebuild_rsp_tag             (sch_cmp_ctx_raw_tag),
      .sch_ctx_rebuild_rsp_status          (sch_cmp_ctx_raw_status),
      .sch_ctx_rebuild_rsp_data            (sch_cmp_ctx_raw_data),
      .sch_ctx_rebuild_hash_valid          (rebuild_hash_valid),
      .sch_ctx_rebuild_hash_ready          (rebuild_hash_ready),
      .sch_ctx_rebuild_hash_ctx            (rebuild_hash_ctx),
      .sch_ctx_rebuild_hash_key            (rebuild_hash_key),
      .sch_ctx_rebuild_hash_seed1          (rebuild_hash_seed1),
      .sch_ctx_rebuild_hash_seed2          (rebuild_hash_seed2),
      .sch_ctx_rebuild_hash_log2           (rebuild_hash_log2),
      .sch_ctx_rebuild_hash_rsp_valid      (hash_rsp_enable),
      .sch_ctx_rebuild_hash_rsp_ctx        (sch_hash_ctx_rsp_ctx),
      .sch_ctx_rebuild_hash_rsp_tag        (sch_hash_ctx_rsp_tag),
      .sch_ctx_directory_rebuild_valid     (directory_rebuild_valid),
      .sch_ctx_directory_rebuild_ready     (directory_rebuild_ready),
      .sch_ctx_directory_rebuild_table     (directory_rebuild_table),
      .sch_ctx_directory_rebuild_tags      (directory_rebuild_tags),
      .sch_ctx_directory_rebuild_valid_bits(directory_rebuild_valid_bits),
      .sch_ctx_reg_ready_valid             (sch_ctx_reg_ready_valid),
      .sch_ctx_reg_ready_table             (sch_ctx_reg_ready_table),
      .sch_ctx_reg_ready_stash_error       (sch_ctx_reg_ready_stash_error),
      .sch_ctx_reg_err_valid               (sch_ctx_reg_err_valid),
      .sch_ctx_reg_err_code                (sch_ctx_reg_err_code),
      .sch_ctx_reg_err_info                (sch_ctx_reg_err_info),
      .sch_ctx_enable_busy                 (enable_busy)
  );

  // Catch the sch_cmp and sch_mov responses in skid registers, because the
  // dispatcher takes them only behind a sch_fau response
  localparam integer CMP_SKID_W = SCH_CTX_W + SCH_FST_W + 3 * (2 + SCH_SLOT_IDX_W) +
      SCH_SLOTDATA_W + SCH_CTX_INLINE_KEY_W + SCH_CTX_FP_W;
  localparam integer MOV_SKID_W = SCH_CTX_W + SCH_MOV_ST_W + SCH_DESC_KICK_W;

  wire cmp_rsp_valid;
  wire cmp_rsp_take;
  wire [CMP_SKID_W-1:0] cmp_skid_in;
  wire [CMP_SKID_W-1:0] cmp_skid_out;
  wire [SCH_CTX_W-1:0] cmp_rsp_ctx;
  wire [SCH_FST_W-1:0] cmp_rsp_status;
  wire cmp_rsp_hit;
  wire cmp_rsp_hit_bucket;
  wire [SCH_SLOT_IDX_W-1:0] cmp_rsp_hit_slot;
  wire [SCH_SLOTDATA_W-1:0] cmp_rsp_hit_data;
  wire cmp_rsp_dup;
  wire cmp_rsp_dup_bucket;
  wire [SCH_SLOT_IDX_W-1:0] cmp_rsp_dup_slot;
  wire [SCH_CTX_INLINE_KEY_W-1:0] cmp_rsp_dup_key;
  wire cmp_rsp_free;
  wire cmp_rsp_free_bucket;
  wire [SCH_SLOT_IDX_W-1:0] cmp_rsp_free_slot;
  wire [SCH_CTX_FP_W-1:0] cmp_rsp_fp;

  // Only the inline key of the duplicate slot is used
  assign cmp_skid_in = {
    sch_cmp_ctx_rsp_ctx,
    sch_cmp_ctx_rsp_status,
    sch_cmp_ctx_rsp_hit,
    sch_cmp_ctx_rsp_hit_bucket,
    sch_cmp_ctx_rsp_hit_slot,
    sch_cmp_ctx_rsp_hit_data,
    sch_cmp_ctx_rsp_dup,
    sch_cmp_ctx_rsp_dup_bucket,
    sch_cmp_ctx_rsp_dup_slot,
    sch_cmp_ctx_rsp_dup_data[SCH_CTX_INLINE_KEY_W-1:0],
    sch_cmp_ctx_rsp_free,
    sch_cmp_ctx_rsp_free_bucket,
    sch_cmp_ctx_rsp_free_slot,
    sch_cmp_ctx_rsp_fp
  };

  assign {
    cmp_rsp_ctx,
    cmp_rsp_status,
    cmp_rsp_hit,
    cmp_rsp_hit_bucket,
    cmp_rsp_hit_slot,
    cmp_rsp_hit_data,
    cmp_rsp_dup,
    cmp_rsp_dup_bucket,
    cmp_rsp_dup_slot,
    cmp_rsp_dup_key,
    cmp_rsp_free,
    cmp_rsp_free_bucket,
    cmp_rsp_free_slot,
    cmp_rsp_fp
  } = cmp_skid_out;

  wire [SCH_SLOTDATA_W-1:0] cmp_rsp_dup_data = {
    {(SCH_SLOTDATA_W - SCH_CTX_INLINE_KEY_W) {1'b0}}, cmp_rsp_dup_key
  };

  sch_ctx_skid #(
      .WIDTH(CMP_SKID_W)
  ) u_cmp_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sch_cmp_ctx_rsp_valid),
      .in_ready (sch_ctx_cmp_rsp_ready),
      .in_data  (cmp_skid_in),
      .out_valid(cmp_rsp_valid),
      .out_ready(cmp_rsp_take),
      .out_data (cmp_skid_out)
  );

  wire mov_done_valid;
  wire mov_done_take;
  wire [SCH_CTX_W-1:0] mov_done_ctx;
  wire [SCH_MOV_ST_W-1:0] mov_done_status;
  wire [SCH_DESC_KICK_W-1:0] mov_done_kicks;

  sch_ctx_skid #(
      .WIDTH(MOV_SKID_W)
  ) u_mov_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sch_mov_ctx_done_valid),
      .in_ready (sch_ctx_mov_done_ready),
      .in_data  ({sch_mov_ctx_done_ctx, sch_mov_ctx_done_status, sch_mov_ctx_done_kicks}),
      .out_valid(mov_done_valid),
      .out_ready(mov_done_take),
      .out_data ({mov_done_ctx, mov_done_status, mov_done_kicks})
  );

  // Dispatch context events
  wire dispatch_req_valid;
  wire dispatch_req_pop;
  wire [SCH_EOP_W-1:0] dispatch_req_op;
  wire [SCH_ETAG_W-1:0] dispatch_req_tag;
  wire [SCH_TABLE_W-1:0] dispatch_req_table;
  wire [SCH_LINE_W-1:0] dispatch_req_line0;
  wire [SCH_LINE_W-1:0] dispatch_req_line1;
  wire [SCH_SLOT_IDX_W-1:0] dispatch_req_slot0;
  wire [SCH_SLOT_IDX_W-1:0] dispatch_req_slot1;
  wire dispatch_req_wide;
  wire [SCH_SLOTDATA_W-1:0] dispatch_req_cmp;
  wire [SCH_SLOTDATA_W-1:0] dispatch_req_new;
  wire dispatch_directory_write;

  sch_ctx_dispatch u_dispatch (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .sch_ctx_alloc_fire              (alloc_fire),
      .sch_ctx_alloc_ctx               (alloc_ctx),
      .sch_ctx_free_valid              (free_valid),
      .sch_ctx_free_ctx                (free_ctx),
      .sch_ctx_go_valid                (go_valid),
      .sch_ctx_go_ctx                  (go_ctx),
      .sch_ctx_release_remove_valid    (release_remove_valid),
      .sch_ctx_release_remove_ctx      (release_remove_ctx),
      .sch_ctx_release_unlock_valid    (release_unlock_valid),
      .sch_ctx_release_unlock_ctx      (release_unlock_ctx),
      .sch_ctx_early_valid             (early_valid),
      .sch_ctx_early_pop               (early_pop),
      .sch_ctx_early_ctx               (early_ctx),
      .sch_ctx_early_status            (early_status),
      .sch_cmp_ctx_rsp_valid           (cmp_rsp_valid),
      .sch_ctx_cmp_rsp_ready           (cmp_rsp_take),
      .sch_cmp_ctx_rsp_ctx             (cmp_rsp_ctx),
      .sch_cmp_ctx_rsp_status          (cmp_rsp_status),
      .sch_cmp_ctx_rsp_hit             (cmp_rsp_hit),
      .sch_cmp_ctx_rsp_hit_bucket      (cmp_rsp_hit_bucket),
      .sch_cmp_ctx_rsp_hit_slot        (cmp_rsp_hit_slot),
      .sch_cmp_ctx_rsp_hit_data        (cmp_rsp_hit_data),
      .sch_cmp_ctx_rsp_dup             (cmp_rsp_dup),
      .sch_cmp_ctx_rsp_dup_bucket      (cmp_rsp_dup_bucket),
      .sch_cmp_ctx_rsp_dup_slot        (cmp_rsp_dup_slot),
      .sch_cmp_ctx_rsp_dup_data        (cmp_rsp_dup_data),
      .sch_cmp_ctx_rsp_free            (cmp_rsp_free),
      .sch_cmp_ctx_rsp_free_bucket     (cmp_rsp_free_bucket),
      .sch_cmp_ctx_rsp_free_slot       (cmp_rsp_free_slot),
      .sch_cmp_ctx_rsp_fp              (cmp_rsp_fp),
      .sch_ctx_dispatch_rsp_valid      (sch_fau_ctx_rsp_valid),
      .sch_ctx_dispatch_rsp_ready      (sch_ctx_fau_rsp_ready),
      .sch_ctx_dispatch_rsp_ctx        (sch_fau_ctx_rsp_tag[6:0]),
      .sch_ctx_dispatch_rsp_status     (sch_fau_ctx_rsp_status),
      .sch_ctx_dispatch_rsp_applied    (sch_fau_ctx_rsp_applied),
      .sch_ctx_dispatch_rsp_data       (sch_fau_ctx_rsp_data[127:0]),
      .sch_mov_ctx_done_valid          (mov_done_valid),
      .sch_ctx_mov_done_ready          (mov_done_take),
      .sch_mov_ctx_done_ctx            (mov_done_ctx),
      .sch_mov_ctx_done_status         (mov_done_status),
      .sch_mov_ctx_done_kicks          (mov_done_kicks),
      .sch_ctx_record_ren              (record_ren),
      .sch_ctx_record_raddr            (record_raddr),
      .sch_ctx_record_rdata            (record_rdata),
      .sch_ctx_hash_record_rdata       (hash_record_rdata),
      .sch_ctx_pick_ctx                (dispatch_pick_ctx),
      .sch_ctx_fau_table               (ctx_table[sch_fau_ctx_rsp_tag[6:0]]),
      .sch_ctx_cmp_table               (ctx_table[cmp_rsp_ctx]),
      .sch_ctx_mov_table               (ctx_table[mov_done_ctx]),
      .sch_ctx_early_table             (ctx_table[early_ctx]),
      .sch_ctx_pick_table              (ctx_table[dispatch_pick_ctx]),
      .sch_ctx_directory_rd_enable     (directory_rd_enable),
      .sch_ctx_directory_rd_table      (directory_rd_table),
      .sch_ctx_directory_rd_tags       (directory_rd_tags),
      .sch_ctx_directory_rd_valid_bits (directory_rd_valid_bits),
      .sch_ctx_directory_wr_valid      (directory_wr_valid),
      .sch_ctx_directory_wr_table      (directory_wr_table),
      .sch_ctx_directory_wr_tags       (directory_wr_tags),
      .sch_ctx_directory_wr_valid_bits (directory_wr_valid_bits),
      .sch_ctx_cmp_setup_valid         (sch_ctx_cmp_setup_valid),
      .sch_ctx_cmp_setup_ctx           (sch_ctx_cmp_setup_ctx),
      .sch_ctx_cmp_setup_mode          (sch_ctx_cmp_setup_mode),
      .sch_ctx_cmp_setup_tag           (sch_ctx_cmp_setup_tag),
      .sch_ctx_cmp_setup_stash         (sch_ctx_cmp_setup_stash),
      .sch_ctx_dispatch_req_valid      (dispatch_req_valid),
      .sch_ctx_dispatch_req_pop        (dispatch_req_pop),
      .sch_ctx_dispatch_req_op         (dispatch_req_op),
      .sch_ctx_dispatch_req_tag        (dispatch_req_tag),
      .sch_ctx_dispatch_req_table      (dispatch_req_table),
      .sch_ctx_dispatch_req_line0      (dispatch_req_line0),
      .sch_ctx_dispatch_req_line1      (dispatch_req_line1),
      .sch_ctx_dispatch_req_slot0      (dispatch_req_slot0),
      .sch_ctx_dispatch_req_slot1      (dispatch_req_slot1),
      .sch_ctx_dispatch_req_wide       (dispatch_req_wide),
      .sch_ctx_dispatch_req_cmp        (dispatch_req_cmp),
      .sch_ctx_dispatch_req_new        (dispatch_req_new),
      .sch_ctx_bfs_req_valid           (sch_ctx_bfs_req_valid),
      .sch_bfs_ctx_req_ready           (sch_bfs_ctx_req_ready),
      .sch_ctx_bfs_req_ctx             (sch_ctx_bfs_req_ctx),
      .sch_ctx_bfs_req_table           (sch_ctx_bfs_req_table),
      .sch_ctx_bfs_req_mode            (sch_ctx_bfs_req_mode),
      .sch_ctx_bfs_req_log2            (sch_ctx_bfs_req_log2),
      .sch_ctx_bfs_req_base            (sch_ctx_bfs_req_base),
      .sch_ctx_bfs_req_seed1           (sch_ctx_bfs_req_seed1),
      .sch_ctx_bfs_req_seed2           (sch_ctx_bfs_req_seed2),
      .sch_ctx_bfs_req_kick            (sch_ctx_bfs_req_kick),
      .sch_ctx_bfs_req_budget          (sch_ctx_bfs_req_budget),
      .sch_ctx_bfs_req_bucket1         (sch_ctx_bfs_req_bucket1),
      .sch_ctx_bfs_req_bucket2         (sch_ctx_bfs_req_bucket2),
      .sch_ctx_bfs_req_new             (sch_ctx_bfs_req_new),
      .sch_ctx_bfs_req_keytag          (sch_ctx_bfs_req_keytag),
      .sch_ctx_cpl_done_valid          (sch_ctx_cpl_done_valid),
      .sch_cpl_ctx_done_ready          (sch_cpl_ctx_done_ready),
      .sch_ctx_cpl_done_queue          (sch_ctx_cpl_done_queue),
      .sch_ctx_cpl_done_sqslot         (sch_ctx_cpl_done_sqslot),
      .sch_ctx_cpl_done_cmdid          (sch_ctx_cpl_done_cmdid),
      .sch_ctx_cpl_done_status         (sch_ctx_cpl_done_status),
      .sch_ctx_cpl_done_result         (sch_ctx_cpl_done_result),
      .sch_ctx_cpl_done_kicks          (sch_ctx_cpl_done_kicks),
      .sch_ctx_cpl_done_opcode         (sch_ctx_cpl_done_opcode),
      .sch_ctx_cpl_done_table          (sch_ctx_cpl_done_table),
      .sch_ctx_cpl_done_retries        (sch_ctx_cpl_done_retries),
      .sch_ctx_cpl_done_stash          (sch_ctx_cpl_done_stash),
      .sch_ctx_cpl_done_fp             (sch_ctx_cpl_done_fp),
      .sch_ctx_cpl_done_counted        (sch_ctx_cpl_done_counted),
      .sch_ctx_reg_resize_valid        (sch_ctx_reg_resize_valid),
      .sch_ctx_reg_resize_table        (sch_ctx_reg_resize_table),
      .sch_ctx_remove_valid            (remove_valid),
      .sch_ctx_remove_ctx              (remove_ctx),
      .sch_ctx_dispatch_cpl_fire       (dispatch_cpl_fire),
      .sch_ctx_dispatch_cpl_ctx        (dispatch_cpl_ctx),
      .sch_ctx_dispatch_directory_write(dispatch_directory_write)
  );

  // Share the engine port with the rebuild
  reg  fau_hold;
  reg  fau_hold_enable;
  wire fau_select_enable = fau_hold ? fau_hold_enable : rebuild_req_valid;

  assign sch_ctx_fau_req_valid = fau_select_enable ? rebuild_req_valid : dispatch_req_valid;
  assign sch_ctx_fau_req_op = fau_select_enable ? SCH_EOP_RD1 : dispatch_req_op;
  assign sch_ctx_fau_req_tag = fau_select_enable ? rebuild_req_tag : dispatch_req_tag;
  assign sch_ctx_fau_req_table = fau_select_enable ? rebuild_req_table : dispatch_req_table;
  assign sch_ctx_fau_req_line0 = fau_select_enable ? rebuild_req_line : dispatch_req_line0;
  assign sch_ctx_fau_req_line1 = fau_select_enable ? rebuild_req_line : dispatch_req_line1;
  assign sch_ctx_fau_req_slot0 = fau_select_enable ? 3'd0 : dispatch_req_slot0;
  assign sch_ctx_fau_req_slot1 = fau_select_enable ? 3'd0 : dispatch_req_slot1;
  assign sch_ctx_fau_req_wide = fau_select_enable ? 1'b0 : dispatch_req_wide;
  assign sch_ctx_fau_req_cmp = fau_select_enable ? 128'd0 : dispatch_req_cmp;
  assign sch_ctx_fau_req_new = fau_select_enable ? 128'd0 : dispatch_req_new;
  assign rebuild_req_ready = fau_select_enable && sch_fau_ctx_req_ready;
  assign dispatch_req_pop = !fau_select_enable && sch_fau_ctx_req_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fau_hold <= 1'b0;
      fau_hold_enable <= 1'b0;
    end else begin
      fau_hold <= sch_ctx_fau_req_valid && !sch_fau_ctx_req_ready;
      fau_hold_enable <= fau_select_enable;
    end
  end

  wire unused_ok = ^{
    sch_fau_ctx_rsp_last,
    sch_fau_ctx_rsp_tag[SCH_CTX_ENGINE_TAG_ENABLE_BIT],
    sch_fau_ctx_rsp_data[511:128],
    sch_cmp_ctx_rsp_dup_data[SCH_SLOTDATA_W-1:SCH_CTX_INLINE_KEY_W],
    enable_busy,
    directory_changed,
    dispatch_directory_write,
    cam_insert_fire,
    cam_insert_lock,
    cam_insert_id,
    cam_insert_key,
    cam_link_valid,
    cam_link_predecessor,
    cam_link_successor,
    cam_multi_tail
  };

endmodule
