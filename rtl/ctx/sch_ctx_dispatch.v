// Context event dispatcher
module sch_ctx_dispatch (
    clk,
    rst_n,

    sch_ctx_alloc_fire,
    sch_ctx_alloc_ctx,
    sch_ctx_free_valid,
    sch_ctx_free_ctx,

    sch_ctx_go_valid,
    sch_ctx_go_ctx,
    sch_ctx_release_remove_valid,
    sch_ctx_release_remove_ctx,
    sch_ctx_release_unlock_valid,
    sch_ctx_release_unlock_ctx,

    sch_ctx_early_valid,
    sch_ctx_early_pop,
    sch_ctx_early_ctx,
    sch_ctx_early_status,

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

    sch_ctx_dispatch_rsp_valid,
    sch_ctx_dispatch_rsp_ready,
    sch_ctx_dispatch_rsp_ctx,
    sch_ctx_dispatch_rsp_status,
    sch_ctx_dispatch_rsp_applied,
    sch_ctx_dispatch_rsp_data,

    sch_mov_ctx_done_valid,
    sch_ctx_mov_done_ready,
    sch_mov_ctx_done_ctx,
    sch_mov_ctx_done_status,
    sch_mov_ctx_done_kicks,

    sch_ctx_record_ren,
    sch_ctx_record_raddr,
    sch_ctx_record_rdata,
    sch_ctx_hash_record_rdata,
    sch_ctx_pick_ctx,
    sch_ctx_fau_table,
    sch_ctx_cmp_table,
    sch_ctx_mov_table,
    sch_ctx_early_table,
    sch_ctx_pick_table,

    sch_ctx_directory_rd_enable,
    sch_ctx_directory_rd_table,
    sch_ctx_directory_rd_tags,
    sch_ctx_directory_rd_valid_bits,
    sch_ctx_directory_wr_valid,
    sch_ctx_directory_wr_table,
    sch_ctx_directory_wr_tags,
    sch_ctx_directory_wr_valid_bits,

    sch_ctx_cmp_setup_valid,
    sch_ctx_cmp_setup_ctx,
    sch_ctx_cmp_setup_mode,
    sch_ctx_cmp_setup_tag,
    sch_ctx_cmp_setup_stash,

    sch_ctx_dispatch_req_valid,
    sch_ctx_dispatch_req_pop,
    sch_ctx_dispatch_req_op,
    sch_ctx_dispatch_req_tag,
    sch_ctx_dispatch_req_table,
    sch_ctx_dispatch_req_line0,
    sch_ctx_dispatch_req_line1,
    sch_ctx_dispatch_req_slot0,
    sch_ctx_dispatch_req_slot1,
    sch_ctx_dispatch_req_wide,
    sch_ctx_dispatch_req_cmp,
    sch_ctx_dispatch_req_new,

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

    sch_ctx_reg_resize_valid,
    sch_ctx_reg_resize_table,

    sch_ctx_remove_valid,
    sch_ctx_remove_ctx,

    sch_ctx_dispatch_cpl_fire,
    sch_ctx_dispatch_cpl_ctx,
    sch_ctx_dispatch_directory_write
);
  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_ctx_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire sch_ctx_alloc_fire;
  input wire [SCH_CTX_W-1:0] sch_ctx_alloc_ctx;
  input wire sch_ctx_free_valid;
  input wire [SCH_CTX_W-1:0] sch_ctx_free_ctx;

  input wire sch_ctx_go_valid;
  input wire [SCH_CTX_W-1:0] sch_ctx_go_ctx;
  input wire sch_ctx_release_remove_valid;
  input wire [SCH_CTX_W-1:0] sch_ctx_release_remove_ctx;
  input wire sch_ctx_release_unlock_valid;
  input wire [SCH_CTX_W-1:0] sch_ctx_release_unlock_ctx;

  input wire sch_ctx_early_valid;
  output wire sch_ctx_early_pop;
  input wire [SCH_CTX_W-1:0] sch_ctx_early_ctx;
  input wire [SCH_STATUS_W-1:0] sch_ctx_early_status;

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

  input wire sch_ctx_dispatch_rsp_valid;
  output wire sch_ctx_dispatch_rsp_ready;
  input wire [SCH_CTX_W-1:0] sch_ctx_dispatch_rsp_ctx;
  input wire [SCH_FST_W-1:0] sch_ctx_dispatch_rsp_status;
  input wire sch_ctx_dispatch_rsp_applied;
  input wire [SCH_SLOTDATA_W-1:0] sch_ctx_dispatch_rsp_data;

  input wire sch_mov_ctx_done_valid;
  output wire sch_ctx_mov_done_ready;
  input wire [SCH_CTX_W-1:0] sch_mov_ctx_done_ctx;
  input wire [SCH_MOV_ST_W-1:0] sch_mov_ctx_done_status;
  input wire [SCH_DESC_KICK_W-1:0] sch_mov_ctx_done_kicks;

  output wire sch_ctx_record_ren;
  output wire [SCH_CTX_W-1:0] sch_ctx_record_raddr;
  input wire [SCH_CTX_RECORD_W-1:0] sch_ctx_record_rdata;
  input wire [SCH_CTX_HASH_RECORD_W-1:0] sch_ctx_hash_record_rdata;
  output wire [SCH_CTX_W-1:0] sch_ctx_pick_ctx;
  input wire [SCH_TABLE_W-1:0] sch_ctx_fau_table;
  input wire [SCH_TABLE_W-1:0] sch_ctx_cmp_table;
  input wire [SCH_TABLE_W-1:0] sch_ctx_mov_table;
  input wire [SCH_TABLE_W-1:0] sch_ctx_early_table;
  input wire [SCH_TABLE_W-1:0] sch_ctx_pick_table;

  output wire sch_ctx_directory_rd_enable;
  output wire [SCH_TABLE_W-1:0] sch_ctx_directory_rd_table;
  input wire [SCH_CTX_DIRECTORY_ROW_W-1:0] sch_ctx_directory_rd_tags;
  input wire [SCH_STASH_ENTRIES-1:0] sch_ctx_directory_rd_valid_bits;
  output wire sch_ctx_directory_wr_valid;
  output wire [SCH_TABLE_W-1:0] sch_ctx_directory_wr_table;
  output wire [SCH_CTX_DIRECTORY_ROW_W-1:0] sch_ctx_directory_wr_tags;
  output wire [SCH_STASH_ENTRIES-1:0] sch_ctx_directory_wr_valid_bits;

  output reg sch_ctx_cmp_setup_valid;
  output reg [SCH_CTX_W-1:0] sch_ctx_cmp_setup_ctx;
  output reg sch_ctx_cmp_setup_mode;
  output reg [SCH_TAG_W-1:0] sch_ctx_cmp_setup_tag;
  output reg sch_ctx_cmp_setup_stash;

  output wire sch_ctx_dispatch_req_valid;
  input wire sch_ctx_dispatch_req_pop;
  output wire [SCH_EOP_W-1:0] sch_ctx_dispatch_req_op;
  output wire [SCH_ETAG_W-1:0] sch_ctx_dispatch_req_tag;
  output wire [SCH_TABLE_W-1:0] sch_ctx_dispatch_req_table;
  output wire [SCH_LINE_W-1:0] sch_ctx_dispatch_req_line0;
  output wire [SCH_LINE_W-1:0] sch_ctx_dispatch_req_line1;
  output wire [SCH_SLOT_IDX_W-1:0] sch_ctx_dispatch_req_slot0;
  output wire [SCH_SLOT_IDX_W-1:0] sch_ctx_dispatch_req_slot1;
  output wire sch_ctx_dispatch_req_wide;
  output wire [SCH_SLOTDATA_W-1:0] sch_ctx_dispatch_req_cmp;
  output wire [SCH_SLOTDATA_W-1:0] sch_ctx_dispatch_req_new;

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

  output reg sch_ctx_reg_resize_valid;
  output reg [SCH_TABLE_W-1:0] sch_ctx_reg_resize_table;

  output reg sch_ctx_remove_valid;
  output reg [SCH_CTX_W-1:0] sch_ctx_remove_ctx;

  output wire sch_ctx_dispatch_cpl_fire;
  output wire [SCH_CTX_W-1:0] sch_ctx_dispatch_cpl_ctx;
  output wire sch_ctx_dispatch_directory_write;

  localparam integer FAU_W = SCH_CTX_FAU_QUEUE_W;
  localparam integer BFS_W = SCH_CTX_BFS_QUEUE_W;
  localparam integer CPL_W = SCH_CTX_CPL_QUEUE_W;
  localparam integer OUT_LIMIT = SCH_CTX_OUT_DEPTH - SCH_CTX_OUT_SLACK;
  localparam [SCH_CTX_OUT_PTR_W:0] OUT_LIMIT_VALUE = OUT_LIMIT[SCH_CTX_OUT_PTR_W:0];
  localparam [SCH_CTX_W:0] GO_LIMIT_VALUE = SCH_CTX_GO_LIMIT[SCH_CTX_W:0];

  integer index;

  // Hold the dynamic state of each context
  reg [SCH_CTX_ST_W-1:0] ctx_state[0:SCH_CTXS-1];
  reg [SCH_DESC_RETRY_W-1:0] ctx_retries[0:SCH_CTXS-1];
  reg [SCH_CTX_FP_W-1:0] ctx_fp[0:SCH_CTXS-1];
  reg [SCH_CTX_STASH_LINES-1:0] ctx_stash_mask[0:SCH_CTXS-1];
  reg [SCH_CTX_STASH_LINE_W-1:0] ctx_stash_line[0:SCH_CTXS-1];
  reg [SCH_CTX_STASH_INDEX_W-1:0] ctx_stash_entry[0:SCH_CTXS-1];
  reg [SCH_CTXS-1:0] ctx_in_stash;
  reg [SCH_CTXS-1:0] ctx_free_ok;
  reg [SCH_CTXS-1:0] ctx_free_bucket;
  reg [SCH_SLOT_IDX_W-1:0] ctx_free_slot[0:SCH_CTXS-1];

  // Declare the runnable set and its pick
  reg [SCH_CTXS-1:0] runnable;
  reg [SCH_CTXS-1:0] runnable_next;
  reg pick_valid;
  reg [SCH_CTX_W-1:0] pick_ctx;
  wire pick_valid_next;
  wire [SCH_CTX_W-1:0] pick_ctx_next;
  reg [SCH_CTX_W-1:0] round_robin_base;

  wire [SCH_CTX_W:0] fau_count;
  wire [SCH_CTX_W:0] bfs_count;
  wire [SCH_CTX_OUT_PTR_W:0] cpl_count;
  wire cpl_full;
  wire room;
  wire go_room;
  reg fau_s2;
  reg [SCH_CTX_W:0] fau_waiting;

  // Take no event while in reset
  reg live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
    end else begin
      live <= 1'b1;
    end
  end

  // Select one event per cycle. The sch_fau and sch_bfs queues hold a
  // request of every context, so only the completion FIFO can stop a
  // response, and a response never waits for sch_fau or sch_bfs to take a
  // request. Pair reads are held back while a few requests wait, so that the
  // requests of responses do not queue behind many of them.
  assign room = live && (cpl_count <= OUT_LIMIT_VALUE);
  assign go_room = room && (fau_waiting <= GO_LIMIT_VALUE);

  wire take_fau = room && sch_ctx_dispatch_rsp_valid;
  wire take_cmp = room && !sch_ctx_dispatch_rsp_valid && sch_cmp_ctx_rsp_valid;
  wire take_mov = room && !sch_ctx_dispatch_rsp_valid && !sch_cmp_ctx_rsp_valid && sch_mov_ctx_done_valid;
  wire busy_rsp = sch_ctx_dispatch_rsp_valid || sch_cmp_ctx_rsp_valid || sch_mov_ctx_done_valid;
  wire take_early = room && !busy_rsp && sch_ctx_early_valid;
  wire take_go = go_room && !busy_rsp && !sch_ctx_early_valid && pick_valid;

  // The sch_fau ready is the room alone. The sch_cmp and sch_mov takes go to
  // the skid registers at the unit ports, so no ready of the unit follows a
  // response valid.
  assign sch_ctx_dispatch_rsp_ready = room;
  assign sch_ctx_cmp_rsp_ready = take_cmp;
  assign sch_ctx_mov_done_ready = take_mov;
  assign sch_ctx_early_pop = take_early;

  // Select the event with its table. The table of every candidate is looked
  // up in parallel and chosen here, because a lookup by the chosen context
  // put the pick and a 128-way read in series ahead of the directory address.
  reg [SCH_CTX_EVENT_W-1:0] event_kind;
  reg [SCH_CTX_W-1:0] event_ctx;
  reg [SCH_TABLE_W-1:0] event_table;
  always @* begin
    event_kind  = SCH_CTX_EVENT_NONE;
    event_ctx   = pick_ctx;
    event_table = sch_ctx_pick_table;
    if (take_fau) begin
      event_kind  = SCH_CTX_EVENT_FAU;
      event_ctx   = sch_ctx_dispatch_rsp_ctx;
      event_table = sch_ctx_fau_table;
    end else if (take_cmp) begin
      event_kind  = SCH_CTX_EVENT_CMP;
      event_ctx   = sch_cmp_ctx_rsp_ctx;
      event_table = sch_ctx_cmp_table;
    end else if (take_mov) begin
      event_kind  = SCH_CTX_EVENT_MOV;
      event_ctx   = sch_mov_ctx_done_ctx;
      event_table = sch_ctx_mov_table;
    end else if (take_early) begin
      event_kind  = SCH_CTX_EVENT_EARLY;
      event_ctx   = sch_ctx_early_ctx;
      event_table = sch_ctx_early_table;
    end else if (take_go) begin
      event_kind = SCH_CTX_EVENT_GO;
    end
  end

  // Read the records of the first valid candidate. Its address does not
  // wait for the room check or the event choice, because it drives every
  // record macro. Whenever an event is taken it is this candidate, and
  // otherwise the read is not used.
  reg [SCH_CTX_W-1:0] record_ctx;
  always @* begin
    if (sch_ctx_dispatch_rsp_valid) begin
      record_ctx = sch_ctx_dispatch_rsp_ctx;
    end else if (sch_cmp_ctx_rsp_valid) begin
      record_ctx = sch_cmp_ctx_rsp_ctx;
    end else if (sch_mov_ctx_done_valid) begin
      record_ctx = sch_mov_ctx_done_ctx;
    end else if (sch_ctx_early_valid) begin
      record_ctx = sch_ctx_early_ctx;
    end else begin
      record_ctx = pick_ctx;
    end
  end

  assign sch_ctx_record_ren = live && (busy_rsp || sch_ctx_early_valid || pick_valid);
  assign sch_ctx_record_raddr = record_ctx;

  // Read the directory row of the event
  assign sch_ctx_pick_ctx = pick_ctx;
  assign sch_ctx_directory_rd_enable = (event_kind != SCH_CTX_EVENT_NONE);
  assign sch_ctx_directory_rd_table = event_table;

  // Keep a chain head runnable until it is taken
  always @* begin
    runnable_next = runnable;
    if (take_go) begin
      runnable_next[pick_ctx] = 1'b0;
    end
    if (sch_ctx_go_valid) begin
      runnable_next[sch_ctx_go_ctx] = 1'b1;
    end
    if (sch_ctx_release_remove_valid) begin
      runnable_next[sch_ctx_release_remove_ctx] = 1'b1;
    end
    if (sch_ctx_release_unlock_valid) begin
      runnable_next[sch_ctx_release_unlock_ctx] = 1'b1;
    end
  end

  // Pick from the round-robin base upward, else from the bottom
  reg [SCH_CTXS-1:0] round_robin_mask;
  always @* begin
    for (index = 0; index < SCH_CTXS; index = index + 1) begin
      round_robin_mask[index] = (index[SCH_CTX_W-1:0] >= round_robin_base);
    end
  end

  wire upper_any;
  wire [SCH_CTX_W-1:0] upper_ctx;
  wire [SCH_CTX_W-1:0] lower_ctx;

  sch_ctx_pick #(
      .WIDTH  (SCH_CTXS),
      .INDEX_W(SCH_CTX_W)
  ) u_upper_pick (
      .bits (runnable_next & round_robin_mask),
      .any  (upper_any),
      .index(upper_ctx)
  );

  sch_ctx_pick #(
      .WIDTH  (SCH_CTXS),
      .INDEX_W(SCH_CTX_W)
  ) u_lower_pick (
      .bits (runnable_next),
      .any  (pick_valid_next),
      .index(lower_ctx)
  );

  assign pick_ctx_next = upper_any ? upper_ctx : lower_ctx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      runnable <= {SCH_CTXS{1'b0}};
      pick_valid <= 1'b0;
      pick_ctx <= {SCH_CTX_W{1'b0}};
      round_robin_base <= {SCH_CTX_W{1'b0}};
    end else begin
      runnable   <= runnable_next;
      pick_valid <= pick_valid_next;
      pick_ctx   <= pick_ctx_next;
      if (take_go) begin
        round_robin_base <= pick_ctx + 1'b1;
      end
    end
  end

  // Register the event
  reg valid_s1;
  reg [SCH_CTX_EVENT_W-1:0] kind_s1;
  reg [SCH_CTX_W-1:0] ctx_s1;
  reg [SCH_TABLE_W-1:0] table_s1;
  reg [SCH_FST_W-1:0] status_s1;
  reg applied_s1;
  reg [SCH_STATUS_W-1:0] early_status_s1;
  reg hit_s1;
  reg hit_bucket_s1;
  reg [SCH_SLOT_IDX_W-1:0] hit_slot_s1;
  reg [SCH_SLOTDATA_W-1:0] hit_data_s1;
  reg dup_s1;
  reg dup_bucket_s1;
  reg [SCH_SLOT_IDX_W-1:0] dup_slot_s1;
  reg [SCH_CTX_INLINE_KEY_W-1:0] dup_data_s1;
  reg free_s1;
  reg free_bucket_s1;
  reg [SCH_SLOT_IDX_W-1:0] free_slot_s1;
  reg [SCH_CTX_FP_W-1:0] fp_s1;
  reg [SCH_DESC_KICK_W-1:0] kicks_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      kind_s1  <= SCH_CTX_EVENT_NONE;
    end else begin
      valid_s1 <= (event_kind != SCH_CTX_EVENT_NONE);
      kind_s1  <= event_kind;
    end
  end

  always @(posedge clk) begin
    ctx_s1 <= event_ctx;
    table_s1 <= event_table;
    early_status_s1 <= sch_ctx_early_status;
    kicks_s1 <= sch_mov_ctx_done_kicks;
    hit_bucket_s1 <= sch_cmp_ctx_rsp_hit_bucket;
    hit_slot_s1 <= sch_cmp_ctx_rsp_hit_slot;
    dup_s1 <= sch_cmp_ctx_rsp_dup;
    dup_bucket_s1 <= sch_cmp_ctx_rsp_dup_bucket;
    dup_slot_s1 <= sch_cmp_ctx_rsp_dup_slot;
    dup_data_s1 <= sch_cmp_ctx_rsp_dup_data[63:0];
    free_s1 <= sch_cmp_ctx_rsp_free;
    free_bucket_s1 <= sch_cmp_ctx_rsp_free_bucket;
    free_slot_s1 <= sch_cmp_ctx_rsp_free_slot;
    fp_s1 <= sch_cmp_ctx_rsp_fp;
    applied_s1 <= sch_ctx_dispatch_rsp_applied;
    if (take_fau) begin
      status_s1 <= sch_ctx_dispatch_rsp_status;
      hit_s1 <= 1'b0;
      hit_data_s1 <= sch_ctx_dispatch_rsp_data;
    end else if (take_cmp) begin
      status_s1 <= sch_cmp_ctx_rsp_status;
      hit_s1 <= sch_cmp_ctx_rsp_hit;
      hit_data_s1 <= sch_cmp_ctx_rsp_hit_data;
    end else begin
      status_s1 <= sch_mov_ctx_done_status;
      hit_s1 <= 1'b0;
      hit_data_s1 <= sch_cmp_ctx_rsp_hit_data;
    end
  end

  // Decide the actions of the event
  wire [SCH_CTX_ST_W-1:0] next_state;
  wire [SCH_DESC_RETRY_W-1:0] next_retries;
  wire [SCH_CTX_FP_W-1:0] next_fp;
  wire stash_mask_we;
  wire [SCH_CTX_STASH_LINES-1:0] next_stash_mask;
  wire stash_line_we;
  wire [SCH_CTX_STASH_LINE_W-1:0] next_stash_line;
  wire free_we;
  wire entry_we;
  wire [SCH_CTX_STASH_INDEX_W-1:0] next_stash_entry;
  wire in_stash_we;
  wire next_in_stash;
  wire fau_valid;
  wire [FAU_W-1:0] fau_data;
  wire setup_valid;
  wire setup_mode;
  wire [SCH_TAG_W-1:0] setup_tag;
  wire setup_stash;
  wire bfs_valid;
  wire [BFS_W-1:0] bfs_data;
  wire cpl_valid;
  wire [CPL_W-1:0] cpl_data;
  wire remove_valid;
  wire resize_valid;
  wire directory_wr;

  sch_ctx_decide u_decide (
      .kind_s1                (kind_s1),
      .ctx_s1                 (ctx_s1),
      .table_s1               (table_s1),
      .status_s1              (status_s1),
      .applied_s1             (applied_s1),
      .early_status_s1        (early_status_s1),
      .hit_s1                 (hit_s1),
      .hit_bucket_s1          (hit_bucket_s1),
      .hit_slot_s1            (hit_slot_s1),
      .hit_data_s1            (hit_data_s1),
      .dup_s1                 (dup_s1),
      .dup_bucket_s1          (dup_bucket_s1),
      .dup_slot_s1            (dup_slot_s1),
      .dup_data_s1            (dup_data_s1),
      .free_s1                (free_s1),
      .free_bucket_s1         (free_bucket_s1),
      .free_slot_s1           (free_slot_s1),
      .fp_s1                  (fp_s1),
      .kicks_s1               (kicks_s1),
      .record                 (sch_ctx_record_rdata),
      .hash_record            (sch_ctx_hash_record_rdata),
      .directory_tags         (sch_ctx_directory_rd_tags),
      .directory_valid_bits   (sch_ctx_directory_rd_valid_bits),
      .current_state          (ctx_state[ctx_s1]),
      .current_retries        (ctx_retries[ctx_s1]),
      .current_fp             (ctx_fp[ctx_s1]),
      .current_stash_mask     (ctx_stash_mask[ctx_s1]),
      .current_stash_line     (ctx_stash_line[ctx_s1]),
      .current_stash_entry    (ctx_stash_entry[ctx_s1]),
      .current_in_stash       (ctx_in_stash[ctx_s1]),
      .saved_free_ok          (ctx_free_ok[ctx_s1]),
      .saved_free_bucket      (ctx_free_bucket[ctx_s1]),
      .saved_free_slot        (ctx_free_slot[ctx_s1]),
      .next_state             (next_state),
      .next_retries           (next_retries),
      .next_fp                (next_fp),
      .stash_mask_we          (stash_mask_we),
      .next_stash_mask        (next_stash_mask),
      .stash_line_we          (stash_line_we),
      .next_stash_line        (next_stash_line),
      .free_we                (free_we),
      .entry_we               (entry_we),
      .next_stash_entry       (next_stash_entry),
      .in_stash_we            (in_stash_we),
      .next_in_stash          (next_in_stash),
      .fau_valid              (fau_valid),
      .fau_data               (fau_data),
      .setup_valid            (setup_valid),
      .setup_mode             (setup_mode),
      .setup_tag              (setup_tag),
      .setup_stash            (setup_stash),
      .bfs_valid              (bfs_valid),
      .bfs_data               (bfs_data),
      .cpl_valid              (cpl_valid),
      .cpl_data               (cpl_data),
      .remove_valid           (remove_valid),
      .resize_valid           (resize_valid),
      .directory_wr           (directory_wr),
      .directory_wr_tags      (sch_ctx_directory_wr_tags),
      .directory_wr_valid_bits(sch_ctx_directory_wr_valid_bits)
  );

  assign sch_ctx_directory_wr_valid = valid_s1 && directory_wr;
  assign sch_ctx_directory_wr_table = table_s1;
  assign sch_ctx_dispatch_directory_write = sch_ctx_directory_wr_valid;

  // Write the dynamic state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (index = 0; index < SCH_CTXS; index = index + 1) begin
        ctx_state[index] <= SCH_CTX_ST_FREE;
        ctx_retries[index] <= 3'd0;
        ctx_fp[index] <= 4'd0;
        ctx_stash_mask[index] <= 8'd0;
        ctx_stash_line[index] <= 3'd0;
        ctx_stash_entry[index] <= 5'd0;
        ctx_free_slot[index] <= 3'd0;
      end
      ctx_in_stash <= {SCH_CTXS{1'b0}};
      ctx_free_ok <= {SCH_CTXS{1'b0}};
      ctx_free_bucket <= {SCH_CTXS{1'b0}};
    end else begin
      if (valid_s1) begin
        ctx_state[ctx_s1] <= next_state;
        ctx_retries[ctx_s1] <= next_retries;
        ctx_fp[ctx_s1] <= next_fp;
        if (stash_mask_we) begin
          ctx_stash_mask[ctx_s1] <= next_stash_mask;
        end
        if (stash_line_we) begin
          ctx_stash_line[ctx_s1] <= next_stash_line;
        end
        if (free_we) begin
          ctx_free_ok[ctx_s1] <= free_s1;
          ctx_free_bucket[ctx_s1] <= free_bucket_s1;
          ctx_free_slot[ctx_s1] <= free_slot_s1;
        end
        if (entry_we) begin
          ctx_stash_entry[ctx_s1] <= next_stash_entry;
        end
        if (in_stash_we) begin
          ctx_in_stash[ctx_s1] <= next_in_stash;
        end
      end
      if (sch_ctx_free_valid) begin
        ctx_state[sch_ctx_free_ctx] <= SCH_CTX_ST_FREE;
      end
      if (sch_ctx_alloc_fire) begin
        ctx_state[sch_ctx_alloc_ctx] <= SCH_CTX_ST_SETUP;
        ctx_retries[sch_ctx_alloc_ctx] <= 3'd0;
        ctx_fp[sch_ctx_alloc_ctx] <= 4'd0;
        ctx_stash_mask[sch_ctx_alloc_ctx] <= 8'd0;
        ctx_free_ok[sch_ctx_alloc_ctx] <= 1'b0;
        ctx_in_stash[sch_ctx_alloc_ctx] <= 1'b0;
      end
    end
  end

  // Register the actions
  reg [FAU_W-1:0] fau_data_s2;
  reg bfs_s2;
  reg [BFS_W-1:0] bfs_data_s2;
  reg cpl_s2;
  reg [CPL_W-1:0] cpl_data_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fau_s2 <= 1'b0;
      bfs_s2 <= 1'b0;
      cpl_s2 <= 1'b0;
      sch_ctx_cmp_setup_valid <= 1'b0;
      sch_ctx_reg_resize_valid <= 1'b0;
      sch_ctx_remove_valid <= 1'b0;
    end else begin
      fau_s2 <= valid_s1 && fau_valid;
      bfs_s2 <= valid_s1 && bfs_valid;
      cpl_s2 <= valid_s1 && cpl_valid;
      sch_ctx_cmp_setup_valid <= valid_s1 && setup_valid;
      sch_ctx_reg_resize_valid <= valid_s1 && resize_valid;
      sch_ctx_remove_valid <= valid_s1 && remove_valid;
    end
  end

  // Count the sch_fau requests queued, in s2 and behind a pair read in s1
  // for the next cycle, so the pair-read limit does not wait for the
  // queue's count
  wire fau_pop = sch_ctx_dispatch_req_pop && sch_ctx_dispatch_req_valid;
  wire fau_push_next = valid_s1 && fau_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fau_waiting <= {(SCH_CTX_W + 1) {1'b0}};
    end else begin
      fau_waiting <= fau_count + {{SCH_CTX_W{1'b0}}, fau_s2} + {{SCH_CTX_W{1'b0}}, take_go} +
          {{SCH_CTX_W{1'b0}}, fau_push_next} - {{SCH_CTX_W{1'b0}}, fau_pop};
    end
  end

  always @(posedge clk) begin
    fau_data_s2 <= fau_data;
    bfs_data_s2 <= bfs_data;
    cpl_data_s2 <= cpl_data;
    sch_ctx_cmp_setup_ctx <= ctx_s1;
    sch_ctx_cmp_setup_mode <= setup_mode;
    sch_ctx_cmp_setup_tag <= setup_tag;
    sch_ctx_cmp_setup_stash <= setup_stash;
    sch_ctx_reg_resize_table <= table_s1;
    sch_ctx_remove_ctx <= ctx_s1;
  end

  // Queue the requests and completions
  wire [FAU_W-1:0] fau_out;
  wire [BFS_W-1:0] bfs_out;
  wire [CPL_W-1:0] cpl_out;

  sch_ctx_queue #(
      .WIDTH(FAU_W),
      .DEPTH(SCH_CTXS)
  ) u_fau_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (fau_s2),
      .push_data (fau_data_s2),
      .pop       (fau_pop),
      .head_valid(sch_ctx_dispatch_req_valid),
      .head_data (fau_out),
      .count     (fau_count)
  );

  assign sch_ctx_dispatch_req_op = fau_out[SCH_CTX_FAU_OP_LSB+:SCH_EOP_W];
  assign sch_ctx_dispatch_req_tag = fau_out[SCH_CTX_FAU_TAG_LSB+:SCH_ETAG_W];
  assign sch_ctx_dispatch_req_table = fau_out[SCH_CTX_FAU_TABLE_LSB+:SCH_TABLE_W];
  assign sch_ctx_dispatch_req_line0 = fau_out[SCH_CTX_FAU_LINE0_LSB+:SCH_LINE_W];
  assign sch_ctx_dispatch_req_line1 = fau_out[SCH_CTX_FAU_LINE1_LSB+:SCH_LINE_W];
  assign sch_ctx_dispatch_req_slot0 = fau_out[SCH_CTX_FAU_SLOT0_LSB+:SCH_SLOT_IDX_W];
  assign sch_ctx_dispatch_req_slot1 = fau_out[SCH_CTX_FAU_SLOT1_LSB+:SCH_SLOT_IDX_W];
  assign sch_ctx_dispatch_req_wide = fau_out[SCH_CTX_FAU_WIDE_BIT];
  assign sch_ctx_dispatch_req_cmp = fau_out[SCH_CTX_FAU_CMP_LSB+:SCH_SLOTDATA_W];
  assign sch_ctx_dispatch_req_new = fau_out[SCH_CTX_FAU_NEW_LSB+:SCH_SLOTDATA_W];

  sch_ctx_queue #(
      .WIDTH(BFS_W),
      .DEPTH(SCH_CTXS)
  ) u_bfs_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (bfs_s2),
      .push_data (bfs_data_s2),
      .pop       (sch_ctx_bfs_req_valid && sch_bfs_ctx_req_ready),
      .head_valid(sch_ctx_bfs_req_valid),
      .head_data (bfs_out),
      .count     (bfs_count)
  );

  assign sch_ctx_bfs_req_ctx = bfs_out[SCH_CTX_BFS_CTX_LSB+:SCH_CTX_W];
  assign sch_ctx_bfs_req_table = bfs_out[SCH_CTX_BFS_TABLE_LSB+:SCH_TABLE_W];
  assign sch_ctx_bfs_req_mode = bfs_out[SCH_CTX_BFS_MODE_BIT];
  assign sch_ctx_bfs_req_log2 = bfs_out[SCH_CTX_BFS_LOG2_LSB+:SCH_DESC_LOG2_W];
  assign sch_ctx_bfs_req_base = bfs_out[SCH_CTX_BFS_BASE_LSB+:SCH_LINE_W];
  assign sch_ctx_bfs_req_seed1 = bfs_out[SCH_CTX_BFS_SEED1_LSB+:SCH_HASH_W];
  assign sch_ctx_bfs_req_seed2 = bfs_out[SCH_CTX_BFS_SEED2_LSB+:SCH_HASH_W];
  assign sch_ctx_bfs_req_kick = bfs_out[SCH_CTX_BFS_KICK_LSB+:SCH_DESC_KICK_W];
  assign sch_ctx_bfs_req_budget = bfs_out[SCH_CTX_BFS_BUDGET_LSB+:SCH_DESC_BUDGET_W];
  assign sch_ctx_bfs_req_bucket1 = bfs_out[SCH_CTX_BFS_BUCKET1_LSB+:SCH_BUCKET_W];
  assign sch_ctx_bfs_req_bucket2 = bfs_out[SCH_CTX_BFS_BUCKET2_LSB+:SCH_BUCKET_W];
  assign sch_ctx_bfs_req_new = bfs_out[SCH_CTX_BFS_NEW_LSB+:SCH_SLOTDATA_W];
  assign sch_ctx_bfs_req_keytag = bfs_out[SCH_CTX_BFS_KEYTAG_LSB+:SCH_TAG_W];

  sch_fifo #(
      .WIDTH(CPL_W),
      .DEPTH(SCH_CTX_OUT_DEPTH)
  ) u_cpl_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (cpl_s2),
      .push_data (cpl_data_s2),
      .pop       (sch_ctx_dispatch_cpl_fire),
      .head_valid(sch_ctx_cpl_done_valid),
      .head_data (cpl_out),
      .full      (cpl_full),
      .count     (cpl_count)
  );

  assign sch_ctx_dispatch_cpl_ctx = cpl_out[SCH_CTX_CPL_CTX_LSB+:SCH_CTX_W];
  assign sch_ctx_cpl_done_queue = cpl_out[SCH_CTX_CPL_QUEUE_LSB+:SCH_QUEUE_W];
  assign sch_ctx_cpl_done_sqslot = cpl_out[SCH_CTX_CPL_SQSLOT_LSB+:SCH_CTX_SQSLOT_W];
  assign sch_ctx_cpl_done_cmdid = cpl_out[SCH_CTX_CPL_CMDID_LSB+:SCH_CMD_ID_W];
  assign sch_ctx_cpl_done_status = cpl_out[SCH_CTX_CPL_STATUS_LSB+:SCH_STATUS_W];
  assign sch_ctx_cpl_done_result = cpl_out[SCH_CTX_CPL_RESULT_LSB+:SCH_CMD_VALUE_W];
  assign sch_ctx_cpl_done_kicks = cpl_out[SCH_CTX_CPL_KICKS_LSB+:SCH_DESC_KICK_W];
  assign sch_ctx_cpl_done_opcode = cpl_out[SCH_CTX_CPL_OPCODE_LSB+:SCH_CTX_OPCODE_W];
  assign sch_ctx_cpl_done_table = cpl_out[SCH_CTX_CPL_TABLE_LSB+:SCH_TABLE_W];
  assign sch_ctx_cpl_done_retries = cpl_out[SCH_CTX_CPL_RETRIES_LSB+:SCH_DESC_RETRY_W];
  assign sch_ctx_cpl_done_stash = cpl_out[SCH_CTX_CPL_STASH_BIT];
  assign sch_ctx_cpl_done_fp = cpl_out[SCH_CTX_CPL_FP_LSB+:SCH_CTX_FP_W];
  assign sch_ctx_cpl_done_counted = cpl_out[SCH_CTX_CPL_COUNTED_BIT];

  wire unused_ok = ^{sch_cmp_ctx_rsp_dup_data[127:64], bfs_count, cpl_full};

  assign sch_ctx_dispatch_cpl_fire = sch_ctx_cpl_done_valid && sch_cpl_ctx_done_ready;

endmodule
