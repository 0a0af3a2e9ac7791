// Schooner-CHE top level
module sch_top #(
    parameter integer IL_BIT = 0
) (
    clk,
    rst_n,
    s_axi_awid,
    s_axi_awaddr,
    s_axi_awlen,
    s_axi_awsize,
    s_axi_awburst,
    s_axi_awvalid,
    s_axi_awready,
    s_axi_wdata,
    s_axi_wstrb,
    s_axi_wlast,
    s_axi_wvalid,
    s_axi_wready,
    s_axi_bid,
    s_axi_bresp,
    s_axi_bvalid,
    s_axi_bready,
    s_axi_arid,
    s_axi_araddr,
    s_axi_arlen,
    s_axi_arsize,
    s_axi_arburst,
    s_axi_arvalid,
    s_axi_arready,
    s_axi_rid,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rlast,
    s_axi_ruser,
    s_axi_rvalid,
    s_axi_rready,
    far_req_valid,
    far_req_ready,
    far_req_tag,
    far_req_op,
    far_req_addr0,
    far_req_addr1,
    far_req_cmp,
    far_req_swp,
    far_rsp_valid,
    far_rsp_ready,
    far_rsp_tag,
    far_rsp_status,
    far_rsp_applied,
    far_rsp_last,
    far_rsp_data,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    irq,
    m0_axi_awid,
    m0_axi_awaddr,
    m0_axi_awlen,
    m0_axi_awsize,
    m0_axi_awburst,
    m0_axi_awvalid,
    m0_axi_awready,
    m0_axi_wdata,
    m0_axi_wstrb,
    m0_axi_wlast,
    m0_axi_wvalid,
    m0_axi_wready,
    m0_axi_bid,
    m0_axi_bresp,
    m0_axi_bvalid,
    m0_axi_bready,
    m0_axi_arid,
    m0_axi_araddr,
    m0_axi_arlen,
    m0_axi_arsize,
    m0_axi_arburst,
    m0_axi_arvalid,
    m0_axi_arready,
    m0_axi_rid,
    m0_axi_rdata,
    m0_axi_rresp,
    m0_axi_rlast,
    m0_axi_ruser,
    m0_axi_rvalid,
    m0_axi_rready,
    m1_axi_awid,
    m1_axi_awaddr,
    m1_axi_awlen,
    m1_axi_awsize,
    m1_axi_awburst,
    m1_axi_awvalid,
    m1_axi_awready,
    m1_axi_wdata,
    m1_axi_wstrb,
    m1_axi_wlast,
    m1_axi_wvalid,
    m1_axi_wready,
    m1_axi_bid,
    m1_axi_bresp,
    m1_axi_bvalid,
    m1_axi_bready,
    m1_axi_arid,
    m1_axi_araddr,
    m1_axi_arlen,
    m1_axi_arsize,
    m1_axi_arburst,
    m1_axi_arvalid,
    m1_axi_arready,
    m1_axi_rid,
    m1_axi_rdata,
    m1_axi_rresp,
    m1_axi_rlast,
    m1_axi_ruser,
    m1_axi_rvalid,
    m1_axi_rready
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_regs.vh"
  `include "sch_mov_defs.vh"

  input wire clk;
  input wire rst_n;

  // Host AXI4 slave
  input wire [SCH_HOST_ID_W-1:0] s_axi_awid;
  input wire [SCH_ADDR_W-1:0] s_axi_awaddr;
  input wire [SCH_AXI_LEN_W-1:0] s_axi_awlen;
  input wire [SCH_AXI_SIZE_W-1:0] s_axi_awsize;
  input wire [SCH_AXI_BURST_W-1:0] s_axi_awburst;
  input wire s_axi_awvalid;
  output wire s_axi_awready;
  input wire [SCH_DATA_W-1:0] s_axi_wdata;
  input wire [SCH_STRB_W-1:0] s_axi_wstrb;
  input wire s_axi_wlast;
  input wire s_axi_wvalid;
  output wire s_axi_wready;
  output wire [SCH_HOST_ID_W-1:0] s_axi_bid;
  output wire [SCH_AXI_RESP_W-1:0] s_axi_bresp;
  output wire s_axi_bvalid;
  input wire s_axi_bready;
  input wire [SCH_HOST_ID_W-1:0] s_axi_arid;
  input wire [SCH_ADDR_W-1:0] s_axi_araddr;
  input wire [SCH_AXI_LEN_W-1:0] s_axi_arlen;
  input wire [SCH_AXI_SIZE_W-1:0] s_axi_arsize;
  input wire [SCH_AXI_BURST_W-1:0] s_axi_arburst;
  input wire s_axi_arvalid;
  output wire s_axi_arready;
  output wire [SCH_HOST_ID_W-1:0] s_axi_rid;
  output wire [SCH_DATA_W-1:0] s_axi_rdata;
  output wire [SCH_AXI_RESP_W-1:0] s_axi_rresp;
  output wire s_axi_rlast;
  output wire s_axi_ruser;
  output wire s_axi_rvalid;
  input wire s_axi_rready;

  // Far-atomic channel
  input wire far_req_valid;
  output wire far_req_ready;
  input wire [SCH_FAR_TAG_W-1:0] far_req_tag;
  input wire [SCH_FAR_OP_W-1:0] far_req_op;
  input wire [SCH_ADDR_W-1:0] far_req_addr0;
  input wire [SCH_ADDR_W-1:0] far_req_addr1;
  input wire [SCH_SLOTDATA_W-1:0] far_req_cmp;
  input wire [SCH_SLOTDATA_W-1:0] far_req_swp;
  output wire far_rsp_valid;
  input wire far_rsp_ready;
  output wire [SCH_FAR_TAG_W-1:0] far_rsp_tag;
  output wire [SCH_FST_W-1:0] far_rsp_status;
  output wire far_rsp_applied;
  output wire far_rsp_last;
  output wire [SCH_DATA_W-1:0] far_rsp_data;

  // Register slave
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [SCH_REG_ADDR_W-1:0] s_axil_awaddr;
  input wire [SCH_REG_PROT_W-1:0] s_axil_awprot;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [SCH_REG_DATA_W-1:0] s_axil_wdata;
  input wire [SCH_REG_STRB_W-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [SCH_AXI_RESP_W-1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [SCH_REG_ADDR_W-1:0] s_axil_araddr;
  input wire [SCH_REG_PROT_W-1:0] s_axil_arprot;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [SCH_REG_DATA_W-1:0] s_axil_rdata;
  output wire [SCH_AXI_RESP_W-1:0] s_axil_rresp;

  // Interrupts
  output wire [SCH_QUEUES-1:0] irq;

  // Memory port 0
  output wire [SCH_MEM_AXI_ID_W-1:0] m0_axi_awid;
  output wire [SCH_ADDR_W-1:0] m0_axi_awaddr;
  output wire [SCH_AXI_LEN_W-1:0] m0_axi_awlen;
  output wire [SCH_AXI_SIZE_W-1:0] m0_axi_awsize;
  output wire [SCH_AXI_BURST_W-1:0] m0_axi_awburst;
  output wire m0_axi_awvalid;
  input wire m0_axi_awready;
  output wire [SCH_DATA_W-1:0] m0_axi_wdata;
  output wire [SCH_STRB_W-1:0] m0_axi_wstrb;
  output wire m0_axi_wlast;
  output wire m0_axi_wvalid;
  input wire m0_axi_wready;
  input wire [SCH_MEM_AXI_ID_W-1:0] m0_axi_bid;
  input wire [SCH_AXI_RESP_W-1:0] m0_axi_bresp;
  input wire m0_axi_bvalid;
  output wire m0_axi_bready;
  output wire [SCH_MEM_AXI_ID_W-1:0] m0_axi_arid;
  output wire [SCH_ADDR_W-1:0] m0_axi_araddr;
  output wire [SCH_AXI_LEN_W-1:0] m0_axi_arlen;
  output wire [SCH_AXI_SIZE_W-1:0] m0_axi_arsize;
  output wire [SCH_AXI_BURST_W-1:0] m0_axi_arburst;
  output wire m0_axi_arvalid;
  input wire m0_axi_arready;
  input wire [SCH_MEM_AXI_ID_W-1:0] m0_axi_rid;
  input wire [SCH_DATA_W-1:0] m0_axi_rdata;
  input wire [SCH_AXI_RESP_W-1:0] m0_axi_rresp;
  input wire m0_axi_rlast;
  input wire m0_axi_ruser;
  input wire m0_axi_rvalid;
  output wire m0_axi_rready;

  // Memory port 1
  output wire [SCH_MEM_AXI_ID_W-1:0] m1_axi_awid;
  output wire [SCH_ADDR_W-1:0] m1_axi_awaddr;
  output wire [SCH_AXI_LEN_W-1:0] m1_axi_awlen;
  output wire [SCH_AXI_SIZE_W-1:0] m1_axi_awsize;
  output wire [SCH_AXI_BURST_W-1:0] m1_axi_awburst;
  output wire m1_axi_awvalid;
  input wire m1_axi_awready;
  output wire [SCH_DATA_W-1:0] m1_axi_wdata;
  output wire [SCH_STRB_W-1:0] m1_axi_wstrb;
  output wire m1_axi_wlast;
  output wire m1_axi_wvalid;
  input wire m1_axi_wready;
  input wire [SCH_MEM_AXI_ID_W-1:0] m1_axi_bid;
  input wire [SCH_AXI_RESP_W-1:0] m1_axi_bresp;
  input wire m1_axi_bvalid;
  output wire m1_axi_bready;
  output wire [SCH_MEM_AXI_ID_W-1:0] m1_axi_arid;
  output wire [SCH_ADDR_W-1:0] m1_axi_araddr;
  output wire [SCH_AXI_LEN_W-1:0] m1_axi_arlen;
  output wire [SCH_AXI_SIZE_W-1:0] m1_axi_arsize;
  output wire [SCH_AXI_BURST_W-1:0] m1_axi_arburst;
  output wire m1_axi_arvalid;
  input wire m1_axi_arready;
  input wire [SCH_MEM_AXI_ID_W-1:0] m1_axi_rid;
  input wire [SCH_DATA_W-1:0] m1_axi_rdata;
  input wire [SCH_AXI_RESP_W-1:0] m1_axi_rresp;
  input wire m1_axi_rlast;
  input wire m1_axi_ruser;
  input wire m1_axi_rvalid;
  output wire m1_axi_rready;


  wire sch_top_rst_n;

  // sch_reg outputs
  wire sch_reg_ctx_desc_valid;
  wire [SCH_DESC_W-1:0] sch_reg_ctx_desc_row;
  wire sch_reg_ctx_desc_ready;
  wire sch_reg_ctx_enable_valid;
  wire [SCH_TABLE_W-1:0] sch_reg_ctx_enable_table;
  wire [SCH_LINE_W-1:0] sch_reg_mov_logbase;
  wire [SCH_QUEUES-1:0] sch_reg_fau_queue_busy;
  wire [SCH_TABLES-1:0] sch_reg_fau_table_busy;
  wire [SCH_TABLES * SCH_STASH_BASE_W-1:0] sch_reg_fau_stash_base;
  wire [SCH_QUEUES-1:0] sch_reg_cpl_event_irq;
  wire [SCH_QUEUES-1:0] sch_reg_q_enable;
  wire [SCH_QUEUES * SCH_LINE_W-1:0] sch_reg_q_sqbase;
  wire [SCH_QUEUES * SCH_LINE_W-1:0] sch_reg_q_cqbase;
  wire [SCH_QUEUES * SCH_QLOG2_W-1:0] sch_reg_q_sqlog2;
  wire [SCH_QUEUES * SCH_QLOG2_W-1:0] sch_reg_q_cqlog2;
  wire [SCH_QUEUES * SCH_REG_QCOAL_COUNT_W-1:0] sch_reg_q_coal_count;
  wire [SCH_QUEUES * SCH_REG_QCOAL_TIMER_W-1:0] sch_reg_q_coal_timer;
  wire sch_reg_qm_sqtail_valid;
  wire [SCH_QUEUE_W-1:0] sch_reg_qm_sqtail_queue;
  wire [SCH_REG_QINDEX_W-1:0] sch_reg_qm_sqtail_value;
  wire sch_reg_qm_cqhead_valid;
  wire [SCH_QUEUE_W-1:0] sch_reg_qm_cqhead_queue;
  wire [SCH_REG_QINDEX_W-1:0] sch_reg_qm_cqhead_value;
  wire sch_reg_cpl_cqhead_valid;
  wire [SCH_QUEUE_W-1:0] sch_reg_cpl_cqhead_queue;
  wire [SCH_REG_QINDEX_W-1:0] sch_reg_cpl_cqhead_value;
  wire sch_reg_fau_mnt_valid;
  wire [SCH_MNT_OP_W-1:0] sch_reg_fau_mnt_op;
  wire [SCH_LINE_W-1:0] sch_reg_fau_mnt_base;
  wire [SCH_LINE_W-1:0] sch_reg_fau_mnt_mask;
  wire [SCH_LINE_W-1:0] sch_reg_fau_mnt_base1;
  wire [SCH_LINE_W-1:0] sch_reg_fau_mnt_mask1;
  wire [SCH_ECC_INJECT_W-1:0] sch_reg_fau_ecc_inject;

  // sch_qm outputs
  wire [SCH_QUEUES * SCH_REG_QINDEX_W-1:0] sch_qm_reg_q_sqhead;
  wire [SCH_QUEUES * SCH_REG_QSTATUS_INFLIGHT_W-1:0] sch_qm_reg_q_inflight;
  wire [SCH_QUEUES-1:0] sch_qm_reg_q_idle;
  wire [SCH_QUEUES-1:0] sch_qm_reg_q_ferr;
  wire sch_qm_reg_err_valid;
  wire [SCH_ERR_CODE_W-1:0] sch_qm_reg_err_code;
  wire [SCH_ERR_INFO_W-1:0] sch_qm_reg_err_info;
  wire sch_qm_mem_rd_valid;
  wire [SCH_LINE_W-1:0] sch_qm_mem_rd_addr;
  wire [SCH_MEM_TAG_W-1:0] sch_qm_mem_rd_tag;
  wire sch_qm_mem_rdrsp_ready;
  wire sch_qm_ctx_cmd_valid;
  wire [SCH_QUEUE_W-1:0] sch_qm_ctx_cmd_queue;
  wire [SCH_REG_QINDEX_W-1:0] sch_qm_ctx_cmd_sqslot;
  wire [SCH_CMD_W-1:0] sch_qm_ctx_cmd_cmd;
  wire sch_qm_cpl_ferr_valid;
  wire [SCH_QUEUE_W-1:0] sch_qm_cpl_ferr_queue;
  wire [SCH_REG_QINDEX_W-1:0] sch_qm_cpl_ferr_sqslot;
  wire [SCH_STATUS_W-1:0] sch_qm_cpl_ferr_status;

  // sch_ctx outputs
  wire sch_ctx_qm_cmd_ready;
  wire sch_ctx_reg_desc_valid;
  wire [SCH_TABLE_W-1:0] sch_ctx_reg_desc_table;
  wire sch_ctx_reg_inflight_valid;
  wire [SCH_TABLE_W-1:0] sch_ctx_reg_inflight_table;
  wire sch_ctx_reg_enable_ready;
  wire sch_ctx_reg_ready_valid;
  wire [SCH_TABLE_W-1:0] sch_ctx_reg_ready_table;
  wire sch_ctx_reg_ready_stash_error;
  wire sch_ctx_reg_resize_valid;
  wire [SCH_TABLE_W-1:0] sch_ctx_reg_resize_table;
  wire sch_ctx_hash_req_valid;
  wire [SCH_CTX_W-1:0] sch_ctx_hash_req_ctx;
  wire [SCH_KEY_W-1:0] sch_ctx_hash_req_key;
  wire [SCH_KEYLEN_W-1:0] sch_ctx_hash_req_keylen;
  wire [SCH_HASH_W-1:0] sch_ctx_hash_req_seed1;
  wire [SCH_HASH_W-1:0] sch_ctx_hash_req_seed2;
  wire [SCH_DESC_LOG2_W-1:0] sch_ctx_hash_req_log2;
  wire sch_ctx_hash_req_mode;
  wire sch_ctx_hash_rsp_ready;
  wire sch_ctx_cmp_key_valid;
  wire [SCH_CTX_W-1:0] sch_ctx_cmp_key_ctx;
  wire [SCH_KEY_W-1:0] sch_ctx_cmp_key_key;
  wire [SCH_KEYLEN_W-1:0] sch_ctx_cmp_key_keylen;
  wire sch_ctx_cmp_setup_valid;
  wire [SCH_CTX_W-1:0] sch_ctx_cmp_setup_ctx;
  wire sch_ctx_cmp_setup_mode;
  wire [SCH_TAG_W-1:0] sch_ctx_cmp_setup_tag;
  wire sch_ctx_cmp_setup_stash;
  wire sch_ctx_cmp_rsp_ready;
  wire sch_ctx_fau_req_valid;
  wire [SCH_EOP_W-1:0] sch_ctx_fau_req_op;
  wire [SCH_ETAG_W-1:0] sch_ctx_fau_req_tag;
  wire [SCH_TABLE_W-1:0] sch_ctx_fau_req_table;
  wire [SCH_LINE_W-1:0] sch_ctx_fau_req_line0;
  wire [SCH_LINE_W-1:0] sch_ctx_fau_req_line1;
  wire [SCH_SLOT_IDX_W-1:0] sch_ctx_fau_req_slot0;
  wire [SCH_SLOT_IDX_W-1:0] sch_ctx_fau_req_slot1;
  wire sch_ctx_fau_req_wide;
  wire [SCH_SLOTDATA_W-1:0] sch_ctx_fau_req_cmp;
  wire [SCH_SLOTDATA_W-1:0] sch_ctx_fau_req_new;
  wire sch_ctx_fau_rsp_ready;
  wire sch_ctx_bfs_req_valid;
  wire [SCH_CTX_W-1:0] sch_ctx_bfs_req_ctx;
  wire [SCH_TABLE_W-1:0] sch_ctx_bfs_req_table;
  wire sch_ctx_bfs_req_mode;
  wire [SCH_DESC_LOG2_W-1:0] sch_ctx_bfs_req_log2;
  wire [SCH_LINE_W-1:0] sch_ctx_bfs_req_base;
  wire [SCH_HASH_W-1:0] sch_ctx_bfs_req_seed1;
  wire [SCH_HASH_W-1:0] sch_ctx_bfs_req_seed2;
  wire [SCH_DESC_KICK_W-1:0] sch_ctx_bfs_req_kick;
  wire [SCH_DESC_BUDGET_W-1:0] sch_ctx_bfs_req_budget;
  wire [SCH_BUCKET_W-1:0] sch_ctx_bfs_req_bucket1;
  wire [SCH_BUCKET_W-1:0] sch_ctx_bfs_req_bucket2;
  wire [SCH_SLOTDATA_W-1:0] sch_ctx_bfs_req_new;
  wire [SCH_TAG_W-1:0] sch_ctx_bfs_req_keytag;
  wire sch_ctx_mov_lock_ready;
  wire sch_ctx_mov_lock_valid;
  wire [SCH_MOV_SLOT_W-1:0] sch_ctx_mov_lock_mslot;
  wire sch_ctx_mov_lock_granted;
  wire sch_ctx_mov_done_ready;
  wire sch_ctx_mov_repair_valid;
  wire [SCH_TABLE_W-1:0] sch_ctx_mov_repair_table;
  wire sch_ctx_mov_repair_mode;
  wire [SCH_LINE_W-1:0] sch_ctx_mov_repair_base;
  wire sch_ctx_cpl_done_valid;
  wire [SCH_QUEUE_W-1:0] sch_ctx_cpl_done_queue;
  wire [SCH_REG_QINDEX_W-1:0] sch_ctx_cpl_done_sqslot;
  wire [SCH_CMD_ID_W-1:0] sch_ctx_cpl_done_cmdid;
  wire [SCH_STATUS_W-1:0] sch_ctx_cpl_done_status;
  wire [SCH_CMD_VALUE_W-1:0] sch_ctx_cpl_done_result;
  wire [SCH_DESC_KICK_W-1:0] sch_ctx_cpl_done_kicks;
  wire [SCH_OPCODE_W-1:0] sch_ctx_cpl_done_opcode;
  wire [SCH_TABLE_W-1:0] sch_ctx_cpl_done_table;
  wire [SCH_DESC_RETRY_W-1:0] sch_ctx_cpl_done_retries;
  wire sch_ctx_cpl_done_stash;
  wire [SCH_FP_W-1:0] sch_ctx_cpl_done_fp;
  wire sch_ctx_cpl_done_counted;
  wire sch_ctx_reg_err_valid;
  wire [SCH_ERR_CODE_W-1:0] sch_ctx_reg_err_code;
  wire [SCH_ERR_INFO_W-1:0] sch_ctx_reg_err_info;

  // sch_hash outputs
  wire sch_hash_ctx_req_ready;
  wire sch_hash_ctx_rsp_valid;
  wire [SCH_CTX_W-1:0] sch_hash_ctx_rsp_ctx;
  wire [SCH_BUCKET_W-1:0] sch_hash_ctx_rsp_bucket1;
  wire [SCH_BUCKET_W-1:0] sch_hash_ctx_rsp_bucket2;
  wire [SCH_TAG_W-1:0] sch_hash_ctx_rsp_tag;
  wire sch_hash_bfs_req_ready;
  wire sch_hash_mov_req_ready;
  wire sch_hash_bfs_rsp_valid;
  wire sch_hash_mov_rsp_valid;
  wire [SCH_HASH_REQ_TAG_W-1:0] sch_hash_rsp_tag;
  wire [SCH_HASH_OTHERS_W-1:0] sch_hash_rsp_other;
  wire [SCH_HASH_SLOT_TAGS_W-1:0] sch_hash_rsp_slot_tag;

  // sch_cmp outputs
  wire sch_cmp_fau_rsp_ready;
  wire sch_cmp_ctx_rsp_valid;
  wire [SCH_CTX_W-1:0] sch_cmp_ctx_rsp_ctx;
  wire [SCH_FST_W-1:0] sch_cmp_ctx_rsp_status;
  wire sch_cmp_ctx_rsp_hit;
  wire sch_cmp_ctx_rsp_hit_bucket;
  wire [SCH_SLOT_IDX_W-1:0] sch_cmp_ctx_rsp_hit_slot;
  wire [SCH_SLOTDATA_W-1:0] sch_cmp_ctx_rsp_hit_data;
  wire sch_cmp_ctx_rsp_dup;
  wire sch_cmp_ctx_rsp_dup_bucket;
  wire [SCH_SLOT_IDX_W-1:0] sch_cmp_ctx_rsp_dup_slot;
  wire [SCH_SLOTDATA_W-1:0] sch_cmp_ctx_rsp_dup_data;
  wire sch_cmp_ctx_rsp_free;
  wire sch_cmp_ctx_rsp_free_bucket;
  wire [SCH_SLOT_IDX_W-1:0] sch_cmp_ctx_rsp_free_slot;
  wire [SCH_FP_W-1:0] sch_cmp_ctx_rsp_fp;
  wire sch_cmp_ctx_raw_valid;
  wire [SCH_ETAG_W-1:0] sch_cmp_ctx_raw_tag;
  wire [SCH_FST_W-1:0] sch_cmp_ctx_raw_status;
  wire [SCH_DATA_W-1:0] sch_cmp_ctx_raw_data;
  wire sch_cmp_mem_rd_valid;
  wire [SCH_LINE_W-1:0] sch_cmp_mem_rd_addr;
  wire [SCH_MEM_TAG_W-1:0] sch_cmp_mem_rd_tag;
  wire sch_cmp_mem_rdrsp_ready;
  wire sch_cmp_reg_err_valid;
  wire [SCH_ERR_CODE_W-1:0] sch_cmp_reg_err_code;
  wire [SCH_ERR_INFO_W-1:0] sch_cmp_reg_err_info;

  // sch_bfs outputs
  wire sch_bfs_ctx_req_ready;
  wire sch_bfs_fau_req_valid;
  wire [SCH_EOP_W-1:0] sch_bfs_fau_req_op;
  wire [SCH_ETAG_W-1:0] sch_bfs_fau_req_tag;
  wire [SCH_TABLE_W-1:0] sch_bfs_fau_req_table;
  wire [SCH_LINE_W-1:0] sch_bfs_fau_req_line0;
  wire [SCH_LINE_W-1:0] sch_bfs_fau_req_line1;
  wire [SCH_SLOT_IDX_W-1:0] sch_bfs_fau_req_slot0;
  wire [SCH_SLOT_IDX_W-1:0] sch_bfs_fau_req_slot1;
  wire sch_bfs_fau_req_wide;
  wire [SCH_SLOTDATA_W-1:0] sch_bfs_fau_req_cmp;
  wire [SCH_SLOTDATA_W-1:0] sch_bfs_fau_req_new;
  wire sch_bfs_fau_rsp_ready;
  wire sch_bfs_hash_req_valid;
  wire [SCH_HASH_REQ_TAG_W-1:0] sch_bfs_hash_req_tag;
  wire sch_bfs_hash_req_mode;
  wire [SCH_DESC_LOG2_W-1:0] sch_bfs_hash_req_log2;
  wire [SCH_HASH_W-1:0] sch_bfs_hash_req_seed1;
  wire [SCH_HASH_W-1:0] sch_bfs_hash_req_seed2;
  wire [SCH_BUCKET_W-1:0] sch_bfs_hash_req_bucket;
  wire [SCH_DATA_W-1:0] sch_bfs_hash_req_line;
  wire sch_bfs_hash_rsp_ready;
  wire sch_bfs_mov_path_valid;
  wire [SCH_CTX_W-1:0] sch_bfs_mov_path_ctx;
  wire [SCH_TABLE_W-1:0] sch_bfs_mov_path_table;
  wire sch_bfs_mov_path_mode;
  wire [SCH_DESC_LOG2_W-1:0] sch_bfs_mov_path_log2;
  wire [SCH_LINE_W-1:0] sch_bfs_mov_path_base;
  wire [SCH_HASH_W-1:0] sch_bfs_mov_path_seed1;
  wire [SCH_HASH_W-1:0] sch_bfs_mov_path_seed2;
  wire [SCH_DESC_KICK_W-1:0] sch_bfs_mov_path_kick;
  wire [SCH_DESC_BUDGET_W-1:0] sch_bfs_mov_path_budget;
  wire [SCH_BUCKET_W-1:0] sch_bfs_mov_path_bucket1;
  wire [SCH_BUCKET_W-1:0] sch_bfs_mov_path_bucket2;
  wire [SCH_SLOTDATA_W-1:0] sch_bfs_mov_path_new;
  wire [SCH_TAG_W-1:0] sch_bfs_mov_path_keytag;
  wire sch_bfs_mov_path_found;
  wire [SCH_PATH_LENGTH_W-1:0] sch_bfs_mov_path_length;
  wire [SCH_PATH_BUCKETS_W-1:0] sch_bfs_mov_path_bucket;
  wire [SCH_PATH_SLOTS_W-1:0] sch_bfs_mov_path_slot;
  wire sch_bfs_reg_err_valid;
  wire [SCH_ERR_CODE_W-1:0] sch_bfs_reg_err_code;
  wire [SCH_ERR_INFO_W-1:0] sch_bfs_reg_err_info;

  // sch_mov outputs
  wire sch_mov_bfs_path_ready;
  wire sch_mov_fau_req_valid;
  wire [SCH_EOP_W-1:0] sch_mov_fau_req_op;
  wire [SCH_ETAG_W-1:0] sch_mov_fau_req_tag;
  wire [SCH_TABLE_W-1:0] sch_mov_fau_req_table;
  wire [SCH_LINE_W-1:0] sch_mov_fau_req_line0;
  wire [SCH_LINE_W-1:0] sch_mov_fau_req_line1;
  wire [SCH_SLOT_IDX_W-1:0] sch_mov_fau_req_slot0;
  wire [SCH_SLOT_IDX_W-1:0] sch_mov_fau_req_slot1;
  wire sch_mov_fau_req_wide;
  wire [SCH_SLOTDATA_W-1:0] sch_mov_fau_req_cmp;
  wire [SCH_SLOTDATA_W-1:0] sch_mov_fau_req_new;
  wire sch_mov_fau_rsp_ready;
  wire sch_mov_hash_req_valid;
  wire [SCH_HASH_REQ_TAG_W-1:0] sch_mov_hash_req_tag;
  wire sch_mov_hash_req_mode;
  wire [SCH_DESC_LOG2_W-1:0] sch_mov_hash_req_log2;
  wire [SCH_HASH_W-1:0] sch_mov_hash_req_seed1;
  wire [SCH_HASH_W-1:0] sch_mov_hash_req_seed2;
  wire [SCH_BUCKET_W-1:0] sch_mov_hash_req_bucket;
  wire [SCH_DATA_W-1:0] sch_mov_hash_req_line;
  wire sch_mov_hash_rsp_ready;
  wire sch_mov_ctx_lock_valid;
  wire [SCH_MOV_SLOT_W-1:0] sch_mov_ctx_lock_mslot;
  wire [SCH_TABLE_W-1:0] sch_mov_ctx_lock_table;
  wire [SCH_BUCKET_W-1:0] sch_mov_ctx_lock_bucket;
  wire [SCH_TAG_W-1:0] sch_mov_ctx_lock_tag;
  wire sch_mov_ctx_unlock_valid;
  wire [SCH_MOV_SLOT_W-1:0] sch_mov_ctx_unlock_mslot;
  wire sch_mov_ctx_done_valid;
  wire [SCH_CTX_W-1:0] sch_mov_ctx_done_ctx;
  wire [SCH_MOV_ST_W-1:0] sch_mov_ctx_done_status;
  wire [SCH_DESC_KICK_W-1:0] sch_mov_ctx_done_kicks;
  wire sch_mov_ctx_repair_ready;
  wire sch_mov_ctx_repair_done_valid;
  wire [SCH_TABLE_W-1:0] sch_mov_ctx_repair_done_table;
  wire sch_mov_mem_rd_valid;
  wire [SCH_LINE_W-1:0] sch_mov_mem_rd_addr;
  wire [SCH_MEM_TAG_W-1:0] sch_mov_mem_rd_tag;
  wire sch_mov_mem_rdrsp_ready;
  wire sch_mov_mem_wr_valid;
  wire [SCH_LINE_W-1:0] sch_mov_mem_wr_addr;
  wire [SCH_DATA_W-1:0] sch_mov_mem_wr_data;
  wire [SCH_STRB_W-1:0] sch_mov_mem_wr_strb;
  wire [SCH_MEM_TAG_W-1:0] sch_mov_mem_wr_tag;
  wire sch_mov_mem_wrrsp_ready;
  wire sch_mov_reg_err_valid;
  wire [SCH_ERR_CODE_W-1:0] sch_mov_reg_err_code;
  wire [SCH_ERR_INFO_W-1:0] sch_mov_reg_err_info;

  // sch_cpl outputs
  wire sch_cpl_ctx_done_ready;
  wire sch_cpl_qm_ferr_ready;
  wire sch_cpl_qm_done_valid;
  wire [SCH_QUEUE_W-1:0] sch_cpl_qm_done_queue;
  wire [SCH_QUEUES-1:0] sch_cpl_qm_cqerr;
  wire [SCH_QUEUES * SCH_REG_QINDEX_W-1:0] sch_cpl_reg_q_cqtail;
  wire [SCH_QUEUES-1:0] sch_cpl_reg_q_phase;
  wire [SCH_QUEUES-1:0] sch_cpl_reg_q_idle;
  wire [SCH_QUEUES-1:0] sch_cpl_reg_q_cqerr;
  wire sch_cpl_reg_stat_valid;
  wire [SCH_TABLE_W-1:0] sch_cpl_reg_stat_table;
  wire [SCH_OPCODE_W-1:0] sch_cpl_reg_stat_opcode;
  wire [SCH_STATUS_W-1:0] sch_cpl_reg_stat_status;
  wire [SCH_DESC_KICK_W-1:0] sch_cpl_reg_stat_kicks;
  wire [SCH_DESC_RETRY_W-1:0] sch_cpl_reg_stat_retries;
  wire sch_cpl_reg_stat_stash;
  wire [SCH_FP_W-1:0] sch_cpl_reg_stat_fp;
  wire sch_cpl_reg_stat_counted;
  wire sch_cpl_reg_err_valid;
  wire [SCH_ERR_CODE_W-1:0] sch_cpl_reg_err_code;
  wire [SCH_ERR_INFO_W-1:0] sch_cpl_reg_err_info;
  wire sch_cpl_mem_wr_valid;
  wire [SCH_LINE_W-1:0] sch_cpl_mem_wr_addr;
  wire [SCH_DATA_W-1:0] sch_cpl_mem_wr_data;
  wire [SCH_STRB_W-1:0] sch_cpl_mem_wr_strb;
  wire [SCH_MEM_TAG_W-1:0] sch_cpl_mem_wr_tag;
  wire sch_cpl_mem_wrrsp_ready;

  // sch_fau outputs
  wire sch_fau_mem_rd_valid;
  wire [SCH_LINE_W-1:0] sch_fau_mem_rd_addr;
  wire [SCH_MEM_TAG_W-1:0] sch_fau_mem_rd_tag;
  wire sch_fau_mem_rdrsp_ready;
  wire sch_fau_mem_wr_valid;
  wire [SCH_LINE_W-1:0] sch_fau_mem_wr_addr;
  wire [SCH_DATA_W-1:0] sch_fau_mem_wr_data;
  wire [SCH_STRB_W-1:0] sch_fau_mem_wr_strb;
  wire [SCH_MEM_TAG_W-1:0] sch_fau_mem_wr_tag;
  wire sch_fau_mem_wrrsp_ready;
  wire sch_fau_reg_ecc_corr;
  wire sch_fau_reg_ecc_uncorr;
  wire sch_fau_ctx_req_ready;
  wire sch_fau_bfs_req_ready;
  wire sch_fau_mov_req_ready;
  wire sch_fau_ctx_rsp_valid;
  wire [SCH_ETAG_W-1:0] sch_fau_ctx_rsp_tag;
  wire [SCH_FST_W-1:0] sch_fau_ctx_rsp_status;
  wire sch_fau_ctx_rsp_applied;
  wire sch_fau_ctx_rsp_last;
  wire [SCH_DATA_W-1:0] sch_fau_ctx_rsp_data;
  wire sch_fau_cmp_rsp_valid;
  wire [SCH_ETAG_W-1:0] sch_fau_cmp_rsp_tag;
  wire [SCH_FST_W-1:0] sch_fau_cmp_rsp_status;
  wire sch_fau_cmp_rsp_applied;
  wire sch_fau_cmp_rsp_last;
  wire [SCH_DATA_W-1:0] sch_fau_cmp_rsp_data;
  wire sch_fau_bfs_rsp_valid;
  wire [SCH_ETAG_W-1:0] sch_fau_bfs_rsp_tag;
  wire [SCH_FST_W-1:0] sch_fau_bfs_rsp_status;
  wire sch_fau_bfs_rsp_applied;
  wire sch_fau_bfs_rsp_last;
  wire [SCH_DATA_W-1:0] sch_fau_bfs_rsp_data;
  wire sch_fau_mov_rsp_valid;
  wire [SCH_ETAG_W-1:0] sch_fau_mov_rsp_tag;
  wire [SCH_FST_W-1:0] sch_fau_mov_rsp_status;
  wire sch_fau_mov_rsp_applied;
  wire sch_fau_mov_rsp_last;
  wire [SCH_DATA_W-1:0] sch_fau_mov_rsp_data;
  wire sch_fau_reg_mnt_ready;
  wire sch_fau_reg_mnt_done;
  wire sch_fau_reg_mnt_lost;
  wire sch_fau_reg_err_valid;
  wire [SCH_ERR_CODE_W-1:0] sch_fau_reg_err_code;
  wire [SCH_ERR_INFO_W-1:0] sch_fau_reg_err_info;

  // sch_mem outputs
  wire sch_mem_fau_rd_ready;
  wire sch_mem_fau_rdrsp_valid;
  wire [SCH_MEM_TAG_W-1:0] sch_mem_fau_rdrsp_tag;
  wire [SCH_DATA_W-1:0] sch_mem_fau_rdrsp_data;
  wire [SCH_MEM_ERR_W-1:0] sch_mem_fau_rdrsp_err;
  wire sch_mem_qm_rd_ready;
  wire sch_mem_qm_rdrsp_valid;
  wire [SCH_MEM_TAG_W-1:0] sch_mem_qm_rdrsp_tag;
  wire [SCH_DATA_W-1:0] sch_mem_qm_rdrsp_data;
  wire [SCH_MEM_ERR_W-1:0] sch_mem_qm_rdrsp_err;
  wire sch_mem_cmp_rd_ready;
  wire sch_mem_cmp_rdrsp_valid;
  wire [SCH_MEM_TAG_W-1:0] sch_mem_cmp_rdrsp_tag;
  wire [SCH_DATA_W-1:0] sch_mem_cmp_rdrsp_data;
  wire [SCH_MEM_ERR_W-1:0] sch_mem_cmp_rdrsp_err;
  wire sch_mem_mov_rd_ready;
  wire sch_mem_mov_rdrsp_valid;
  wire [SCH_MEM_TAG_W-1:0] sch_mem_mov_rdrsp_tag;
  wire [SCH_DATA_W-1:0] sch_mem_mov_rdrsp_data;
  wire [SCH_MEM_ERR_W-1:0] sch_mem_mov_rdrsp_err;
  wire sch_mem_fau_wr_ready;
  wire sch_mem_fau_wrrsp_valid;
  wire [SCH_MEM_TAG_W-1:0] sch_mem_fau_wrrsp_tag;
  wire [SCH_MEM_ERR_W-1:0] sch_mem_fau_wrrsp_err;
  wire sch_mem_cpl_wr_ready;
  wire sch_mem_cpl_wrrsp_valid;
  wire [SCH_MEM_TAG_W-1:0] sch_mem_cpl_wrrsp_tag;
  wire [SCH_MEM_ERR_W-1:0] sch_mem_cpl_wrrsp_err;
  wire sch_mem_mov_wr_ready;
  wire sch_mem_mov_wrrsp_valid;
  wire [SCH_MEM_TAG_W-1:0] sch_mem_mov_wrrsp_tag;
  wire [SCH_MEM_ERR_W-1:0] sch_mem_mov_wrrsp_err;
  wire sch_mem_reg_err_valid;
  wire [SCH_ERR_CODE_W-1:0] sch_mem_reg_err_code;
  wire [SCH_ERR_INFO_W-1:0] sch_mem_reg_err_info;

  // Release reset in step with the clock
  sch_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(sch_top_rst_n)
  );

  // Registers
  sch_reg #(
      .IL_BIT(IL_BIT)
  ) u_reg (
      .clk                       (clk),
      .rst_n                     (sch_top_rst_n),
      .s_axil_awvalid            (s_axil_awvalid),
      .s_axil_awready            (s_axil_awready),
      .s_axil_awaddr             (s_axil_awaddr),
      .s_axil_awprot             (s_axil_awprot),
      .s_axil_wvalid             (s_axil_wvalid),
      .s_axil_wready             (s_axil_wready),
      .s_axil_wdata              (s_axil_wdata),
      .s_axil_wstrb              (s_axil_wstrb),
      .s_axil_bvalid             (s_axil_bvalid),
      .s_axil_bready             (s_axil_bready),
      .s_axil_bresp              (s_axil_bresp),
      .s_axil_arvalid            (s_axil_arvalid),
      .s_axil_arready            (s_axil_arready),
      .s_axil_araddr             (s_axil_araddr),
      .s_axil_arprot             (s_axil_arprot),
      .s_axil_rvalid             (s_axil_rvalid),
      .s_axil_rready             (s_axil_rready),
      .s_axil_rdata              (s_axil_rdata),
      .s_axil_rresp              (s_axil_rresp),
      .sch_ctx_reg_desc_valid    (sch_ctx_reg_desc_valid),
      .sch_ctx_reg_desc_table    (sch_ctx_reg_desc_table),
      .sch_reg_ctx_desc_valid    (sch_reg_ctx_desc_valid),
      .sch_reg_ctx_desc_row      (sch_reg_ctx_desc_row),
      .sch_reg_ctx_desc_ready    (sch_reg_ctx_desc_ready),
      .sch_ctx_reg_inflight_valid(sch_ctx_reg_inflight_valid),
      .sch_ctx_reg_inflight_table(sch_ctx_reg_inflight_table),
      .sch_reg_ctx_enable_valid  (sch_reg_ctx_enable_valid),
      .sch_ctx_reg_enable_ready  (sch_ctx_reg_enable_ready),
      .sch_reg_ctx_enable_table  (sch_reg_ctx_enable_table),
      .sch_ctx_reg_ready_valid   (sch_ctx_reg_ready_valid),
      .sch_ctx_reg_ready_table   (sch_ctx_reg_ready_table),
      .sch_ctx_reg_ready_stash_error(sch_ctx_reg_ready_stash_error),
      .sch_ctx_reg_resize_valid  (sch_ctx_reg_resize_valid),
      .sch_ctx_reg_resize_table  (sch_ctx_reg_resize_table),
      .sch_reg_mov_logbase       (sch_reg_mov_logbase),
      .sch_cpl_reg_stat_valid    (sch_cpl_reg_stat_valid),
      .sch_cpl_reg_stat_table    (sch_cpl_reg_stat_table),
      .sch_cpl_reg_stat_opcode   (sch_cpl_reg_stat_opcode),
      .sch_cpl_reg_stat_status   (sch_cpl_reg_stat_status),
      .sch_cpl_reg_stat_kicks    (sch_cpl_reg_stat_kicks),
      .sch_cpl_reg_stat_retries  (sch_cpl_reg_stat_retries),
      .sch_cpl_reg_stat_stash    (sch_cpl_reg_stat_stash),
      .sch_cpl_reg_stat_fp       (sch_cpl_reg_stat_fp),
      .sch_cpl_reg_stat_counted  (sch_cpl_reg_stat_counted),
      .sch_reg_cpl_event_irq     (sch_reg_cpl_event_irq),
      .sch_reg_q_enable          (sch_reg_q_enable),
      .sch_reg_q_sqbase          (sch_reg_q_sqbase),
      .sch_reg_q_cqbase          (sch_reg_q_cqbase),
      .sch_reg_q_sqlog2          (sch_reg_q_sqlog2),
      .sch_reg_q_cqlog2          (sch_reg_q_cqlog2),
      .sch_reg_q_coal_count      (sch_reg_q_coal_count),
      .sch_reg_q_coal_timer      (sch_reg_q_coal_timer),
      .sch_qm_reg_q_sqhead       (sch_qm_reg_q_sqhead),
      .sch_qm_reg_q_inflight     (sch_qm_reg_q_inflight),
      .sch_qm_reg_q_idle         (sch_qm_reg_q_idle),
      .sch_qm_reg_q_ferr         (sch_qm_reg_q_ferr),
      .sch_cpl_reg_q_cqtail      (sch_cpl_reg_q_cqtail),
      .sch_cpl_reg_q_phase       (sch_cpl_reg_q_phase),
      .sch_cpl_reg_q_idle        (sch_cpl_reg_q_idle),
      .sch_cpl_reg_q_cqerr       (sch_cpl_reg_q_cqerr),
      .sch_reg_qm_sqtail_valid   (sch_reg_qm_sqtail_valid),
      .sch_reg_qm_sqtail_queue   (sch_reg_qm_sqtail_queue),
      .sch_reg_qm_sqtail_value   (sch_reg_qm_sqtail_value),
      .sch_reg_qm_cqhead_valid   (sch_reg_qm_cqhead_valid),
      .sch_reg_qm_cqhead_queue   (sch_reg_qm_cqhead_queue),
      .sch_reg_qm_cqhead_value   (sch_reg_qm_cqhead_value),
      .sch_reg_cpl_cqhead_valid  (sch_reg_cpl_cqhead_valid),
      .sch_reg_cpl_cqhead_queue  (sch_reg_cpl_cqhead_queue),
      .sch_reg_cpl_cqhead_value  (sch_reg_cpl_cqhead_value),
      .sch_reg_fau_mnt_valid     (sch_reg_fau_mnt_valid),
      .sch_fau_reg_mnt_ready     (sch_fau_reg_mnt_ready),
      .sch_reg_fau_mnt_op        (sch_reg_fau_mnt_op),
      .sch_reg_fau_mnt_base      (sch_reg_fau_mnt_base),
      .sch_reg_fau_mnt_mask      (sch_reg_fau_mnt_mask),
      .sch_reg_fau_mnt_base1     (sch_reg_fau_mnt_base1),
      .sch_reg_fau_mnt_mask1     (sch_reg_fau_mnt_mask1),
      .sch_fau_reg_mnt_done      (sch_fau_reg_mnt_done),
      .sch_fau_reg_mnt_lost      (sch_fau_reg_mnt_lost),
      .sch_reg_fau_ecc_inject    (sch_reg_fau_ecc_inject),
      .sch_reg_fau_queue_busy    (sch_reg_fau_queue_busy),
      .sch_reg_fau_table_busy    (sch_reg_fau_table_busy),
      .sch_reg_fau_stash_base    (sch_reg_fau_stash_base),
      .sch_fau_reg_ecc_corr      (sch_fau_reg_ecc_corr),
      .sch_fau_reg_ecc_uncorr    (sch_fau_reg_ecc_uncorr),
      .sch_fau_reg_err_valid     (sch_fau_reg_err_valid),
      .sch_fau_reg_err_code      (sch_fau_reg_err_code),
      .sch_fau_reg_err_info      (sch_fau_reg_err_info),
      .sch_mem_reg_err_valid     (sch_mem_reg_err_valid),
      .sch_mem_reg_err_code      (sch_mem_reg_err_code),
      .sch_mem_reg_err_info      (sch_mem_reg_err_info),
      .sch_qm_reg_err_valid      (sch_qm_reg_err_valid),
      .sch_qm_reg_err_code       (sch_qm_reg_err_code),
      .sch_qm_reg_err_info       (sch_qm_reg_err_info),
      .sch_ctx_reg_err_valid     (sch_ctx_reg_err_valid),
      .sch_ctx_reg_err_code      (sch_ctx_reg_err_code),
      .sch_ctx_reg_err_info      (sch_ctx_reg_err_info),
      .sch_cmp_reg_err_valid     (sch_cmp_reg_err_valid),
      .sch_cmp_reg_err_code      (sch_cmp_reg_err_code),
      .sch_cmp_reg_err_info      (sch_cmp_reg_err_info),
      .sch_bfs_reg_err_valid     (sch_bfs_reg_err_valid),
      .sch_bfs_reg_err_code      (sch_bfs_reg_err_code),
      .sch_bfs_reg_err_info      (sch_bfs_reg_err_info),
      .sch_mov_reg_err_valid     (sch_mov_reg_err_valid),
      .sch_mov_reg_err_code      (sch_mov_reg_err_code),
      .sch_mov_reg_err_info      (sch_mov_reg_err_info),
      .sch_cpl_reg_err_valid     (sch_cpl_reg_err_valid),
      .sch_cpl_reg_err_code      (sch_cpl_reg_err_code),
      .sch_cpl_reg_err_info      (sch_cpl_reg_err_info)
  );

  // Queues
  sch_qm u_qm (
      .clk                    (clk),
      .rst_n                  (sch_top_rst_n),
      .sch_reg_q_enable       (sch_reg_q_enable),
      .sch_reg_q_sqbase       (sch_reg_q_sqbase),
      .sch_reg_q_sqlog2       (sch_reg_q_sqlog2),
      .sch_reg_q_cqlog2       (sch_reg_q_cqlog2),
      .sch_reg_qm_sqtail_valid(sch_reg_qm_sqtail_valid),
      .sch_reg_qm_sqtail_queue(sch_reg_qm_sqtail_queue),
      .sch_reg_qm_sqtail_value(sch_reg_qm_sqtail_value),
      .sch_reg_qm_cqhead_valid(sch_reg_qm_cqhead_valid),
      .sch_reg_qm_cqhead_queue(sch_reg_qm_cqhead_queue),
      .sch_reg_qm_cqhead_value(sch_reg_qm_cqhead_value),
      .sch_qm_reg_q_sqhead    (sch_qm_reg_q_sqhead),
      .sch_qm_reg_q_inflight  (sch_qm_reg_q_inflight),
      .sch_qm_reg_q_idle      (sch_qm_reg_q_idle),
      .sch_qm_reg_q_ferr      (sch_qm_reg_q_ferr),
      .sch_qm_reg_err_valid   (sch_qm_reg_err_valid),
      .sch_qm_reg_err_code    (sch_qm_reg_err_code),
      .sch_qm_reg_err_info    (sch_qm_reg_err_info),
      .sch_qm_mem_rd_valid    (sch_qm_mem_rd_valid),
      .sch_mem_qm_rd_ready    (sch_mem_qm_rd_ready),
      .sch_qm_mem_rd_addr     (sch_qm_mem_rd_addr),
      .sch_qm_mem_rd_tag      (sch_qm_mem_rd_tag),
      .sch_mem_qm_rdrsp_valid (sch_mem_qm_rdrsp_valid),
      .sch_qm_mem_rdrsp_ready (sch_qm_mem_rdrsp_ready),
      .sch_mem_qm_rdrsp_tag   (sch_mem_qm_rdrsp_tag),
      .sch_mem_qm_rdrsp_data  (sch_mem_qm_rdrsp_data),
      .sch_mem_qm_rdrsp_err   (sch_mem_qm_rdrsp_err),
      .sch_qm_ctx_cmd_valid   (sch_qm_ctx_cmd_valid),
      .sch_ctx_qm_cmd_ready   (sch_ctx_qm_cmd_ready),
      .sch_qm_ctx_cmd_queue   (sch_qm_ctx_cmd_queue),
      .sch_qm_ctx_cmd_sqslot  (sch_qm_ctx_cmd_sqslot),
      .sch_qm_ctx_cmd_cmd     (sch_qm_ctx_cmd_cmd),
      .sch_qm_cpl_ferr_valid  (sch_qm_cpl_ferr_valid),
      .sch_cpl_qm_ferr_ready  (sch_cpl_qm_ferr_ready),
      .sch_qm_cpl_ferr_queue  (sch_qm_cpl_ferr_queue),
      .sch_qm_cpl_ferr_sqslot (sch_qm_cpl_ferr_sqslot),
      .sch_qm_cpl_ferr_status (sch_qm_cpl_ferr_status),
      .sch_cpl_qm_done_valid  (sch_cpl_qm_done_valid),
      .sch_cpl_qm_done_queue  (sch_cpl_qm_done_queue),
      .sch_cpl_qm_cqerr       (sch_cpl_qm_cqerr)
  );

  // Operation contexts
  sch_ctx u_ctx (
      .clk                          (clk),
      .rst_n                        (sch_top_rst_n),
      .sch_qm_ctx_cmd_valid         (sch_qm_ctx_cmd_valid),
      .sch_ctx_qm_cmd_ready         (sch_ctx_qm_cmd_ready),
      .sch_qm_ctx_cmd_queue         (sch_qm_ctx_cmd_queue),
      .sch_qm_ctx_cmd_sqslot        (sch_qm_ctx_cmd_sqslot),
      .sch_qm_ctx_cmd_cmd           (sch_qm_ctx_cmd_cmd),
      .sch_ctx_reg_desc_valid       (sch_ctx_reg_desc_valid),
      .sch_ctx_reg_desc_table       (sch_ctx_reg_desc_table),
      .sch_reg_ctx_desc_valid       (sch_reg_ctx_desc_valid),
      .sch_reg_ctx_desc_row         (sch_reg_ctx_desc_row),
      .sch_reg_ctx_desc_ready       (sch_reg_ctx_desc_ready),
      .sch_ctx_reg_inflight_valid   (sch_ctx_reg_inflight_valid),
      .sch_ctx_reg_inflight_table   (sch_ctx_reg_inflight_table),
      .sch_reg_ctx_enable_valid     (sch_reg_ctx_enable_valid),
      .sch_ctx_reg_enable_ready     (sch_ctx_reg_enable_ready),
      .sch_reg_ctx_enable_table     (sch_reg_ctx_enable_table),
      .sch_ctx_reg_ready_valid      (sch_ctx_reg_ready_valid),
      .sch_ctx_reg_ready_table      (sch_ctx_reg_ready_table),
      .sch_ctx_reg_ready_stash_error(sch_ctx_reg_ready_stash_error),
      .sch_ctx_reg_resize_valid     (sch_ctx_reg_resize_valid),
      .sch_ctx_reg_resize_table     (sch_ctx_reg_resize_table),
      .sch_ctx_hash_req_valid       (sch_ctx_hash_req_valid),
      .sch_hash_ctx_req_ready       (sch_hash_ctx_req_ready),
      .sch_ctx_hash_req_ctx         (sch_ctx_hash_req_ctx),
      .sch_ctx_hash_req_key         (sch_ctx_hash_req_key),
      .sch_ctx_hash_req_keylen      (sch_ctx_hash_req_keylen),
      .sch_ctx_hash_req_seed1       (sch_ctx_hash_req_seed1),
      .sch_ctx_hash_req_seed2       (sch_ctx_hash_req_seed2),
      .sch_ctx_hash_req_log2        (sch_ctx_hash_req_log2),
      .sch_ctx_hash_req_mode        (sch_ctx_hash_req_mode),
      .sch_hash_ctx_rsp_valid       (sch_hash_ctx_rsp_valid),
      .sch_ctx_hash_rsp_ready       (sch_ctx_hash_rsp_ready),
      .sch_hash_ctx_rsp_ctx         (sch_hash_ctx_rsp_ctx),
      .sch_hash_ctx_rsp_bucket1     (sch_hash_ctx_rsp_bucket1),
      .sch_hash_ctx_rsp_bucket2     (sch_hash_ctx_rsp_bucket2),
      .sch_hash_ctx_rsp_tag         (sch_hash_ctx_rsp_tag),
      .sch_ctx_cmp_key_valid        (sch_ctx_cmp_key_valid),
      .sch_ctx_cmp_key_ctx          (sch_ctx_cmp_key_ctx),
      .sch_ctx_cmp_key_key          (sch_ctx_cmp_key_key),
      .sch_ctx_cmp_key_keylen       (sch_ctx_cmp_key_keylen),
      .sch_ctx_cmp_setup_valid      (sch_ctx_cmp_setup_valid),
      .sch_ctx_cmp_setup_ctx        (sch_ctx_cmp_setup_ctx),
      .sch_ctx_cmp_setup_mode       (sch_ctx_cmp_setup_mode),
      .sch_ctx_cmp_setup_tag        (sch_ctx_cmp_setup_tag),
      .sch_ctx_cmp_setup_stash      (sch_ctx_cmp_setup_stash),
      .sch_cmp_ctx_rsp_valid        (sch_cmp_ctx_rsp_valid),
      .sch_ctx_cmp_rsp_ready        (sch_ctx_cmp_rsp_ready),
      .sch_cmp_ctx_rsp_ctx          (sch_cmp_ctx_rsp_ctx),
      .sch_cmp_ctx_rsp_status       (sch_cmp_ctx_rsp_status),
      .sch_cmp_ctx_rsp_hit          (sch_cmp_ctx_rsp_hit),
      .sch_cmp_ctx_rsp_hit_bucket   (sch_cmp_ctx_rsp_hit_bucket),
      .sch_cmp_ctx_rsp_hit_slot     (sch_cmp_ctx_rsp_hit_slot),
      .sch_cmp_ctx_rsp_hit_data     (sch_cmp_ctx_rsp_hit_data),
      .sch_cmp_ctx_rsp_dup          (sch_cmp_ctx_rsp_dup),
      .sch_cmp_ctx_rsp_dup_bucket   (sch_cmp_ctx_rsp_dup_bucket),
      .sch_cmp_ctx_rsp_dup_slot     (sch_cmp_ctx_rsp_dup_slot),
      .sch_cmp_ctx_rsp_dup_data     (sch_cmp_ctx_rsp_dup_data),
      .sch_cmp_ctx_rsp_free         (sch_cmp_ctx_rsp_free),
      .sch_cmp_ctx_rsp_free_bucket  (sch_cmp_ctx_rsp_free_bucket),
      .sch_cmp_ctx_rsp_free_slot    (sch_cmp_ctx_rsp_free_slot),
      .sch_cmp_ctx_rsp_fp           (sch_cmp_ctx_rsp_fp),
      .sch_cmp_ctx_raw_valid        (sch_cmp_ctx_raw_valid),
      .sch_cmp_ctx_raw_tag          (sch_cmp_ctx_raw_tag),
      .sch_cmp_ctx_raw_status       (sch_cmp_ctx_raw_status),
      .sch_cmp_ctx_raw_data         (sch_cmp_ctx_raw_data),
      .sch_ctx_fau_req_valid        (sch_ctx_fau_req_valid),
      .sch_fau_ctx_req_ready        (sch_fau_ctx_req_ready),
      .sch_ctx_fau_req_op           (sch_ctx_fau_req_op),
      .sch_ctx_fau_req_tag          (sch_ctx_fau_req_tag),
      .sch_ctx_fau_req_table        (sch_ctx_fau_req_table),
      .sch_ctx_fau_req_line0        (sch_ctx_fau_req_line0),
      .sch_ctx_fau_req_line1        (sch_ctx_fau_req_line1),
      .sch_ctx_fau_req_slot0        (sch_ctx_fau_req_slot0),
      .sch_ctx_fau_req_slot1        (sch_ctx_fau_req_slot1),
      .sch_ctx_fau_req_wide         (sch_ctx_fau_req_wide),
      .sch_ctx_fau_req_cmp          (sch_ctx_fau_req_cmp),
      .sch_ctx_fau_req_new          (sch_ctx_fau_req_new),
      .sch_fau_ctx_rsp_valid        (sch_fau_ctx_rsp_valid),
      .sch_ctx_fau_rsp_ready        (sch_ctx_fau_rsp_ready),
      .sch_fau_ctx_rsp_tag          (sch_fau_ctx_rsp_tag),
      .sch_fau_ctx_rsp_status       (sch_fau_ctx_rsp_status),
      .sch_fau_ctx_rsp_applied      (sch_fau_ctx_rsp_applied),
      .sch_fau_ctx_rsp_last         (sch_fau_ctx_rsp_last),
      .sch_fau_ctx_rsp_data         (sch_fau_ctx_rsp_data),
      .sch_ctx_bfs_req_valid        (sch_ctx_bfs_req_valid),
      .sch_bfs_ctx_req_ready        (sch_bfs_ctx_req_ready),
      .sch_ctx_bfs_req_ctx          (sch_ctx_bfs_req_ctx),
      .sch_ctx_bfs_req_table        (sch_ctx_bfs_req_table),
      .sch_ctx_bfs_req_mode         (sch_ctx_bfs_req_mode),
      .sch_ctx_bfs_req_log2         (sch_ctx_bfs_req_log2),
      .sch_ctx_bfs_req_base         (sch_ctx_bfs_req_base),
      .sch_ctx_bfs_req_seed1        (sch_ctx_bfs_req_seed1),
      .sch_ctx_bfs_req_seed2        (sch_ctx_bfs_req_seed2),
      .sch_ctx_bfs_req_kick         (sch_ctx_bfs_req_kick),
      .sch_ctx_bfs_req_budget       (sch_ctx_bfs_req_budget),
      .sch_ctx_bfs_req_bucket1      (sch_ctx_bfs_req_bucket1),
      .sch_ctx_bfs_req_bucket2      (sch_ctx_bfs_req_bucket2),
      .sch_ctx_bfs_req_new          (sch_ctx_bfs_req_new),
      .sch_ctx_bfs_req_keytag       (sch_ctx_bfs_req_keytag),
      .sch_mov_ctx_lock_valid       (sch_mov_ctx_lock_valid),
      .sch_ctx_mov_lock_ready       (sch_ctx_mov_lock_ready),
      .sch_mov_ctx_lock_mslot       (sch_mov_ctx_lock_mslot),
      .sch_mov_ctx_lock_table       (sch_mov_ctx_lock_table),
      .sch_mov_ctx_lock_bucket      (sch_mov_ctx_lock_bucket),
      .sch_mov_ctx_lock_tag         (sch_mov_ctx_lock_tag),
      .sch_ctx_mov_lock_valid       (sch_ctx_mov_lock_valid),
      .sch_ctx_mov_lock_mslot       (sch_ctx_mov_lock_mslot),
      .sch_ctx_mov_lock_granted     (sch_ctx_mov_lock_granted),
      .sch_mov_ctx_unlock_valid     (sch_mov_ctx_unlock_valid),
      .sch_mov_ctx_unlock_mslot     (sch_mov_ctx_unlock_mslot),
      .sch_mov_ctx_done_valid       (sch_mov_ctx_done_valid),
      .sch_ctx_mov_done_ready       (sch_ctx_mov_done_ready),
      .sch_mov_ctx_done_ctx         (sch_mov_ctx_done_ctx),
      .sch_mov_ctx_done_status      (sch_mov_ctx_done_status),
      .sch_mov_ctx_done_kicks       (sch_mov_ctx_done_kicks),
      .sch_ctx_mov_repair_valid     (sch_ctx_mov_repair_valid),
      .sch_mov_ctx_repair_ready     (sch_mov_ctx_repair_ready),
      .sch_ctx_mov_repair_table     (sch_ctx_mov_repair_table),
      .sch_ctx_mov_repair_mode      (sch_ctx_mov_repair_mode),
      .sch_ctx_mov_repair_base      (sch_ctx_mov_repair_base),
      .sch_mov_ctx_repair_done_valid(sch_mov_ctx_repair_done_valid),
      .sch_mov_ctx_repair_done_table(sch_mov_ctx_repair_done_table),
      .sch_ctx_cpl_done_valid       (sch_ctx_cpl_done_valid),
      .sch_cpl_ctx_done_ready       (sch_cpl_ctx_done_ready),
      .sch_ctx_cpl_done_queue       (sch_ctx_cpl_done_queue),
      .sch_ctx_cpl_done_sqslot      (sch_ctx_cpl_done_sqslot),
      .sch_ctx_cpl_done_cmdid       (sch_ctx_cpl_done_cmdid),
      .sch_ctx_cpl_done_status      (sch_ctx_cpl_done_status),
      .sch_ctx_cpl_done_result      (sch_ctx_cpl_done_result),
      .sch_ctx_cpl_done_kicks       (sch_ctx_cpl_done_kicks),
      .sch_ctx_cpl_done_opcode      (sch_ctx_cpl_done_opcode),
      .sch_ctx_cpl_done_table       (sch_ctx_cpl_done_table),
      .sch_ctx_cpl_done_retries     (sch_ctx_cpl_done_retries),
      .sch_ctx_cpl_done_stash       (sch_ctx_cpl_done_stash),
      .sch_ctx_cpl_done_fp          (sch_ctx_cpl_done_fp),
      .sch_ctx_cpl_done_counted     (sch_ctx_cpl_done_counted),
      .sch_ctx_reg_err_valid        (sch_ctx_reg_err_valid),
      .sch_ctx_reg_err_code         (sch_ctx_reg_err_code),
      .sch_ctx_reg_err_info         (sch_ctx_reg_err_info)
  );

  // Hashing
  sch_hash u_hash (
      .clk                     (clk),
      .rst_n                   (sch_top_rst_n),
      .sch_ctx_hash_req_valid  (sch_ctx_hash_req_valid),
      .sch_hash_ctx_req_ready  (sch_hash_ctx_req_ready),
      .sch_ctx_hash_req_ctx    (sch_ctx_hash_req_ctx),
      .sch_ctx_hash_req_key    (sch_ctx_hash_req_key),
      .sch_ctx_hash_req_keylen (sch_ctx_hash_req_keylen),
      .sch_ctx_hash_req_seed1  (sch_ctx_hash_req_seed1),
      .sch_ctx_hash_req_seed2  (sch_ctx_hash_req_seed2),
      .sch_ctx_hash_req_log2   (sch_ctx_hash_req_log2),
      .sch_ctx_hash_req_mode   (sch_ctx_hash_req_mode),
      .sch_hash_ctx_rsp_valid  (sch_hash_ctx_rsp_valid),
      .sch_ctx_hash_rsp_ready  (sch_ctx_hash_rsp_ready),
      .sch_hash_ctx_rsp_ctx    (sch_hash_ctx_rsp_ctx),
      .sch_hash_ctx_rsp_bucket1(sch_hash_ctx_rsp_bucket1),
      .sch_hash_ctx_rsp_bucket2(sch_hash_ctx_rsp_bucket2),
      .sch_hash_ctx_rsp_tag    (sch_hash_ctx_rsp_tag),
      .sch_bfs_hash_req_valid  (sch_bfs_hash_req_valid),
      .sch_hash_bfs_req_ready  (sch_hash_bfs_req_ready),
      .sch_bfs_hash_req_tag    (sch_bfs_hash_req_tag),
      .sch_bfs_hash_req_mode   (sch_bfs_hash_req_mode),
      .sch_bfs_hash_req_log2   (sch_bfs_hash_req_log2),
      .sch_bfs_hash_req_seed1  (sch_bfs_hash_req_seed1),
      .sch_bfs_hash_req_seed2  (sch_bfs_hash_req_seed2),
      .sch_bfs_hash_req_bucket (sch_bfs_hash_req_bucket),
      .sch_bfs_hash_req_line   (sch_bfs_hash_req_line),
      .sch_mov_hash_req_valid  (sch_mov_hash_req_valid),
      .sch_hash_mov_req_ready  (sch_hash_mov_req_ready),
      .sch_mov_hash_req_tag    (sch_mov_hash_req_tag),
      .sch_mov_hash_req_mode   (sch_mov_hash_req_mode),
      .sch_mov_hash_req_log2   (sch_mov_hash_req_log2),
      .sch_mov_hash_req_seed1  (sch_mov_hash_req_seed1),
      .sch_mov_hash_req_seed2  (sch_mov_hash_req_seed2),
      .sch_mov_hash_req_bucket (sch_mov_hash_req_bucket),
      .sch_mov_hash_req_line   (sch_mov_hash_req_line),
      .sch_hash_bfs_rsp_valid  (sch_hash_bfs_rsp_valid),
      .sch_bfs_hash_rsp_ready  (sch_bfs_hash_rsp_ready),
      .sch_hash_mov_rsp_valid  (sch_hash_mov_rsp_valid),
      .sch_mov_hash_rsp_ready  (sch_mov_hash_rsp_ready),
      .sch_hash_rsp_tag        (sch_hash_rsp_tag),
      .sch_hash_rsp_other      (sch_hash_rsp_other),
      .sch_hash_rsp_slot_tag   (sch_hash_rsp_slot_tag)
  );

  // Compare
  sch_cmp u_cmp (
      .clk                        (clk),
      .rst_n                      (sch_top_rst_n),
      .sch_ctx_cmp_key_valid      (sch_ctx_cmp_key_valid),
      .sch_ctx_cmp_key_ctx        (sch_ctx_cmp_key_ctx),
      .sch_ctx_cmp_key_key        (sch_ctx_cmp_key_key),
      .sch_ctx_cmp_key_keylen     (sch_ctx_cmp_key_keylen),
      .sch_ctx_cmp_setup_valid    (sch_ctx_cmp_setup_valid),
      .sch_ctx_cmp_setup_ctx      (sch_ctx_cmp_setup_ctx),
      .sch_ctx_cmp_setup_mode     (sch_ctx_cmp_setup_mode),
      .sch_ctx_cmp_setup_tag      (sch_ctx_cmp_setup_tag),
      .sch_ctx_cmp_setup_stash    (sch_ctx_cmp_setup_stash),
      .sch_fau_cmp_rsp_valid      (sch_fau_cmp_rsp_valid),
      .sch_cmp_fau_rsp_ready      (sch_cmp_fau_rsp_ready),
      .sch_fau_cmp_rsp_tag        (sch_fau_cmp_rsp_tag),
      .sch_fau_cmp_rsp_status     (sch_fau_cmp_rsp_status),
      .sch_fau_cmp_rsp_applied    (sch_fau_cmp_rsp_applied),
      .sch_fau_cmp_rsp_last       (sch_fau_cmp_rsp_last),
      .sch_fau_cmp_rsp_data       (sch_fau_cmp_rsp_data),
      .sch_cmp_ctx_rsp_valid      (sch_cmp_ctx_rsp_valid),
      .sch_ctx_cmp_rsp_ready      (sch_ctx_cmp_rsp_ready),
      .sch_cmp_ctx_rsp_ctx        (sch_cmp_ctx_rsp_ctx),
      .sch_cmp_ctx_rsp_status     (sch_cmp_ctx_rsp_status),
      .sch_cmp_ctx_rsp_hit        (sch_cmp_ctx_rsp_hit),
      .sch_cmp_ctx_rsp_hit_bucket (sch_cmp_ctx_rsp_hit_bucket),
      .sch_cmp_ctx_rsp_hit_slot   (sch_cmp_ctx_rsp_hit_slot),
      .sch_cmp_ctx_rsp_hit_data   (sch_cmp_ctx_rsp_hit_data),
      .sch_cmp_ctx_rsp_dup        (sch_cmp_ctx_rsp_dup),
      .sch_cmp_ctx_rsp_dup_bucket (sch_cmp_ctx_rsp_dup_bucket),
      .sch_cmp_ctx_rsp_dup_slot   (sch_cmp_ctx_rsp_dup_slot),
      .sch_cmp_ctx_rsp_dup_data   (sch_cmp_ctx_rsp_dup_data),
      .sch_cmp_ctx_rsp_free       (sch_cmp_ctx_rsp_free),
      .sch_cmp_ctx_rsp_free_bucket(sch_cmp_ctx_rsp_free_bucket),
      .sch_cmp_ctx_rsp_free_slot  (sch_cmp_ctx_rsp_free_slot),
      .sch_cmp_ctx_rsp_fp         (sch_cmp_ctx_rsp_fp),
      .sch_cmp_ctx_raw_valid      (sch_cmp_ctx_raw_valid),
      .sch_cmp_ctx_raw_tag        (sch_cmp_ctx_raw_tag),
      .sch_cmp_ctx_raw_status     (sch_cmp_ctx_raw_status),
      .sch_cmp_ctx_raw_data       (sch_cmp_ctx_raw_data),
      .sch_cmp_mem_rd_valid       (sch_cmp_mem_rd_valid),
      .sch_mem_cmp_rd_ready       (sch_mem_cmp_rd_ready),
      .sch_cmp_mem_rd_addr        (sch_cmp_mem_rd_addr),
      .sch_cmp_mem_rd_tag         (sch_cmp_mem_rd_tag),
      .sch_mem_cmp_rdrsp_valid    (sch_mem_cmp_rdrsp_valid),
      .sch_cmp_mem_rdrsp_ready    (sch_cmp_mem_rdrsp_ready),
      .sch_mem_cmp_rdrsp_tag      (sch_mem_cmp_rdrsp_tag),
      .sch_mem_cmp_rdrsp_data     (sch_mem_cmp_rdrsp_data),
      .sch_mem_cmp_rdrsp_err      (sch_mem_cmp_rdrsp_err),
      .sch_cmp_reg_err_valid      (sch_cmp_reg_err_valid),
      .sch_cmp_reg_err_code       (sch_cmp_reg_err_code),
      .sch_cmp_reg_err_info       (sch_cmp_reg_err_info)
  );

  // Path search
  sch_bfs u_bfs (
      .clk                     (clk),
      .rst_n                   (sch_top_rst_n),
      .sch_ctx_bfs_req_valid   (sch_ctx_bfs_req_valid),
      .sch_bfs_ctx_req_ready   (sch_bfs_ctx_req_ready),
      .sch_ctx_bfs_req_ctx     (sch_ctx_bfs_req_ctx),
      .sch_ctx_bfs_req_table   (sch_ctx_bfs_req_table),
      .sch_ctx_bfs_req_mode    (sch_ctx_bfs_req_mode),
      .sch_ctx_bfs_req_log2    (sch_ctx_bfs_req_log2),
      .sch_ctx_bfs_req_base    (sch_ctx_bfs_req_base),
      .sch_ctx_bfs_req_seed1   (sch_ctx_bfs_req_seed1),
      .sch_ctx_bfs_req_seed2   (sch_ctx_bfs_req_seed2),
      .sch_ctx_bfs_req_kick    (sch_ctx_bfs_req_kick),
      .sch_ctx_bfs_req_budget  (sch_ctx_bfs_req_budget),
      .sch_ctx_bfs_req_bucket1 (sch_ctx_bfs_req_bucket1),
      .sch_ctx_bfs_req_bucket2 (sch_ctx_bfs_req_bucket2),
      .sch_ctx_bfs_req_new     (sch_ctx_bfs_req_new),
      .sch_ctx_bfs_req_keytag  (sch_ctx_bfs_req_keytag),
      .sch_bfs_fau_req_valid   (sch_bfs_fau_req_valid),
      .sch_fau_bfs_req_ready   (sch_fau_bfs_req_ready),
      .sch_bfs_fau_req_op      (sch_bfs_fau_req_op),
      .sch_bfs_fau_req_tag     (sch_bfs_fau_req_tag),
      .sch_bfs_fau_req_table   (sch_bfs_fau_req_table),
      .sch_bfs_fau_req_line0   (sch_bfs_fau_req_line0),
      .sch_bfs_fau_req_line1   (sch_bfs_fau_req_line1),
      .sch_bfs_fau_req_slot0   (sch_bfs_fau_req_slot0),
      .sch_bfs_fau_req_slot1   (sch_bfs_fau_req_slot1),
      .sch_bfs_fau_req_wide    (sch_bfs_fau_req_wide),
      .sch_bfs_fau_req_cmp     (sch_bfs_fau_req_cmp),
      .sch_bfs_fau_req_new     (sch_bfs_fau_req_new),
      .sch_fau_bfs_rsp_valid   (sch_fau_bfs_rsp_valid),
      .sch_bfs_fau_rsp_ready   (sch_bfs_fau_rsp_ready),
      .sch_fau_bfs_rsp_tag     (sch_fau_bfs_rsp_tag),
      .sch_fau_bfs_rsp_status  (sch_fau_bfs_rsp_status),
      .sch_fau_bfs_rsp_applied (sch_fau_bfs_rsp_applied),
      .sch_fau_bfs_rsp_last    (sch_fau_bfs_rsp_last),
      .sch_fau_bfs_rsp_data    (sch_fau_bfs_rsp_data),
      .sch_bfs_hash_req_valid  (sch_bfs_hash_req_valid),
      .sch_hash_bfs_req_ready  (sch_hash_bfs_req_ready),
      .sch_bfs_hash_req_tag    (sch_bfs_hash_req_tag),
      .sch_bfs_hash_req_mode   (sch_bfs_hash_req_mode),
      .sch_bfs_hash_req_log2   (sch_bfs_hash_req_log2),
      .sch_bfs_hash_req_seed1  (sch_bfs_hash_req_seed1),
      .sch_bfs_hash_req_seed2  (sch_bfs_hash_req_seed2),
      .sch_bfs_hash_req_bucket (sch_bfs_hash_req_bucket),
      .sch_bfs_hash_req_line   (sch_bfs_hash_req_line),
      .sch_hash_bfs_rsp_valid  (sch_hash_bfs_rsp_valid),
      .sch_bfs_hash_rsp_ready  (sch_bfs_hash_rsp_ready),
      .sch_hash_rsp_tag        (sch_hash_rsp_tag),
      .sch_hash_rsp_other      (sch_hash_rsp_other),
      .sch_bfs_mov_path_valid  (sch_bfs_mov_path_valid),
      .sch_mov_bfs_path_ready  (sch_mov_bfs_path_ready),
      .sch_bfs_mov_path_ctx    (sch_bfs_mov_path_ctx),
      .sch_bfs_mov_path_table  (sch_bfs_mov_path_table),
      .sch_bfs_mov_path_mode   (sch_bfs_mov_path_mode),
      .sch_bfs_mov_path_log2   (sch_bfs_mov_path_log2),
      .sch_bfs_mov_path_base   (sch_bfs_mov_path_base),
      .sch_bfs_mov_path_seed1  (sch_bfs_mov_path_seed1),
      .sch_bfs_mov_path_seed2  (sch_bfs_mov_path_seed2),
      .sch_bfs_mov_path_kick   (sch_bfs_mov_path_kick),
      .sch_bfs_mov_path_budget (sch_bfs_mov_path_budget),
      .sch_bfs_mov_path_bucket1(sch_bfs_mov_path_bucket1),
      .sch_bfs_mov_path_bucket2(sch_bfs_mov_path_bucket2),
      .sch_bfs_mov_path_new    (sch_bfs_mov_path_new),
      .sch_bfs_mov_path_keytag (sch_bfs_mov_path_keytag),
      .sch_bfs_mov_path_found  (sch_bfs_mov_path_found),
      .sch_bfs_mov_path_length (sch_bfs_mov_path_length),
      .sch_bfs_mov_path_bucket (sch_bfs_mov_path_bucket),
      .sch_bfs_mov_path_slot   (sch_bfs_mov_path_slot),
      .sch_bfs_reg_err_valid   (sch_bfs_reg_err_valid),
      .sch_bfs_reg_err_code    (sch_bfs_reg_err_code),
      .sch_bfs_reg_err_info    (sch_bfs_reg_err_info)
  );

  // Mover
  sch_mov u_mov (
      .clk                          (clk),
      .rst_n                        (sch_top_rst_n),
      .sch_bfs_mov_path_valid       (sch_bfs_mov_path_valid),
      .sch_mov_bfs_path_ready       (sch_mov_bfs_path_ready),
      .sch_bfs_mov_path_ctx         (sch_bfs_mov_path_ctx),
      .sch_bfs_mov_path_table       (sch_bfs_mov_path_table),
      .sch_bfs_mov_path_mode        (sch_bfs_mov_path_mode),
      .sch_bfs_mov_path_log2        (sch_bfs_mov_path_log2),
      .sch_bfs_mov_path_base        (sch_bfs_mov_path_base),
      .sch_bfs_mov_path_seed1       (sch_bfs_mov_path_seed1),
      .sch_bfs_mov_path_seed2       (sch_bfs_mov_path_seed2),
      .sch_bfs_mov_path_kick        (sch_bfs_mov_path_kick),
      .sch_bfs_mov_path_budget      (sch_bfs_mov_path_budget),
      .sch_bfs_mov_path_bucket1     (sch_bfs_mov_path_bucket1),
      .sch_bfs_mov_path_bucket2     (sch_bfs_mov_path_bucket2),
      .sch_bfs_mov_path_new         (sch_bfs_mov_path_new),
      .sch_bfs_mov_path_keytag      (sch_bfs_mov_path_keytag),
      .sch_bfs_mov_path_found       (sch_bfs_mov_path_found),
      .sch_bfs_mov_path_length      (sch_bfs_mov_path_length),
      .sch_bfs_mov_path_bucket      (sch_bfs_mov_path_bucket),
      .sch_bfs_mov_path_slot        (sch_bfs_mov_path_slot),
      .sch_mov_fau_req_valid        (sch_mov_fau_req_valid),
      .sch_fau_mov_req_ready        (sch_fau_mov_req_ready),
      .sch_mov_fau_req_op           (sch_mov_fau_req_op),
      .sch_mov_fau_req_tag          (sch_mov_fau_req_tag),
      .sch_mov_fau_req_table        (sch_mov_fau_req_table),
      .sch_mov_fau_req_line0        (sch_mov_fau_req_line0),
      .sch_mov_fau_req_line1        (sch_mov_fau_req_line1),
      .sch_mov_fau_req_slot0        (sch_mov_fau_req_slot0),
      .sch_mov_fau_req_slot1        (sch_mov_fau_req_slot1),
      .sch_mov_fau_req_wide         (sch_mov_fau_req_wide),
      .sch_mov_fau_req_cmp          (sch_mov_fau_req_cmp),
      .sch_mov_fau_req_new          (sch_mov_fau_req_new),
      .sch_fau_mov_rsp_valid        (sch_fau_mov_rsp_valid),
      .sch_mov_fau_rsp_ready        (sch_mov_fau_rsp_ready),
      .sch_fau_mov_rsp_tag          (sch_fau_mov_rsp_tag),
      .sch_fau_mov_rsp_status       (sch_fau_mov_rsp_status),
      .sch_fau_mov_rsp_applied      (sch_fau_mov_rsp_applied),
      .sch_fau_mov_rsp_last         (sch_fau_mov_rsp_last),
      .sch_fau_mov_rsp_data         (sch_fau_mov_rsp_data),
      .sch_mov_hash_req_valid       (sch_mov_hash_req_valid),
      .sch_hash_mov_req_ready       (sch_hash_mov_req_ready),
      .sch_mov_hash_req_tag         (sch_mov_hash_req_tag),
      .sch_mov_hash_req_mode        (sch_mov_hash_req_mode),
      .sch_mov_hash_req_log2        (sch_mov_hash_req_log2),
      .sch_mov_hash_req_seed1       (sch_mov_hash_req_seed1),
      .sch_mov_hash_req_seed2       (sch_mov_hash_req_seed2),
      .sch_mov_hash_req_bucket      (sch_mov_hash_req_bucket),
      .sch_mov_hash_req_line        (sch_mov_hash_req_line),
      .sch_hash_mov_rsp_valid       (sch_hash_mov_rsp_valid),
      .sch_mov_hash_rsp_ready       (sch_mov_hash_rsp_ready),
      .sch_hash_rsp_tag             (sch_hash_rsp_tag),
      .sch_hash_rsp_other           (sch_hash_rsp_other),
      .sch_hash_rsp_slot_tag        (sch_hash_rsp_slot_tag),
      .sch_mov_ctx_lock_valid       (sch_mov_ctx_lock_valid),
      .sch_ctx_mov_lock_ready       (sch_ctx_mov_lock_ready),
      .sch_mov_ctx_lock_mslot       (sch_mov_ctx_lock_mslot),
      .sch_mov_ctx_lock_table       (sch_mov_ctx_lock_table),
      .sch_mov_ctx_lock_bucket      (sch_mov_ctx_lock_bucket),
      .sch_mov_ctx_lock_tag         (sch_mov_ctx_lock_tag),
      .sch_ctx_mov_lock_valid       (sch_ctx_mov_lock_valid),
      .sch_ctx_mov_lock_mslot       (sch_ctx_mov_lock_mslot),
      .sch_ctx_mov_lock_granted     (sch_ctx_mov_lock_granted),
      .sch_mov_ctx_unlock_valid     (sch_mov_ctx_unlock_valid),
      .sch_mov_ctx_unlock_mslot     (sch_mov_ctx_unlock_mslot),
      .sch_mov_ctx_done_valid       (sch_mov_ctx_done_valid),
      .sch_ctx_mov_done_ready       (sch_ctx_mov_done_ready),
      .sch_mov_ctx_done_ctx         (sch_mov_ctx_done_ctx),
      .sch_mov_ctx_done_status      (sch_mov_ctx_done_status),
      .sch_mov_ctx_done_kicks       (sch_mov_ctx_done_kicks),
      .sch_ctx_mov_repair_valid     (sch_ctx_mov_repair_valid),
      .sch_mov_ctx_repair_ready     (sch_mov_ctx_repair_ready),
      .sch_ctx_mov_repair_table     (sch_ctx_mov_repair_table),
      .sch_ctx_mov_repair_mode      (sch_ctx_mov_repair_mode),
      .sch_ctx_mov_repair_base      (sch_ctx_mov_repair_base),
      .sch_mov_ctx_repair_done_valid(sch_mov_ctx_repair_done_valid),
      .sch_mov_ctx_repair_done_table(sch_mov_ctx_repair_done_table),
      .sch_mov_mem_rd_valid         (sch_mov_mem_rd_valid),
      .sch_mem_mov_rd_ready         (sch_mem_mov_rd_ready),
      .sch_mov_mem_rd_addr          (sch_mov_mem_rd_addr),
      .sch_mov_mem_rd_tag           (sch_mov_mem_rd_tag),
      .sch_mem_mov_rdrsp_valid      (sch_mem_mov_rdrsp_valid),
      .sch_mov_mem_rdrsp_ready      (sch_mov_mem_rdrsp_ready),
      .sch_mem_mov_rdrsp_tag        (sch_mem_mov_rdrsp_tag),
      .sch_mem_mov_rdrsp_data       (sch_mem_mov_rdrsp_data),
      .sch_mem_mov_rdrsp_err        (sch_mem_mov_rdrsp_err),
      .sch_mov_mem_wr_valid         (sch_mov_mem_wr_valid),
      .sch_mem_mov_wr_ready         (sch_mem_mov_wr_ready),
      .sch_mov_mem_wr_addr          (sch_mov_mem_wr_addr),
      .sch_mov_mem_wr_data          (sch_mov_mem_wr_data),
      .sch_mov_mem_wr_strb          (sch_mov_mem_wr_strb),
      .sch_mov_mem_wr_tag           (sch_mov_mem_wr_tag),
      .sch_mem_mov_wrrsp_valid      (sch_mem_mov_wrrsp_valid),
      .sch_mov_mem_wrrsp_ready      (sch_mov_mem_wrrsp_ready),
      .sch_mem_mov_wrrsp_tag        (sch_mem_mov_wrrsp_tag),
      .sch_mem_mov_wrrsp_err        (sch_mem_mov_wrrsp_err),
      .sch_reg_mov_logbase          (sch_reg_mov_logbase),
      .sch_mov_reg_err_valid        (sch_mov_reg_err_valid),
      .sch_mov_reg_err_code         (sch_mov_reg_err_code),
      .sch_mov_reg_err_info         (sch_mov_reg_err_info)
  );

  // Completions
  sch_cpl u_cpl (
      .clk                     (clk),
      .rst_n                   (sch_top_rst_n),
      .sch_ctx_cpl_done_valid  (sch_ctx_cpl_done_valid),
      .sch_cpl_ctx_done_ready  (sch_cpl_ctx_done_ready),
      .sch_ctx_cpl_done_queue  (sch_ctx_cpl_done_queue),
      .sch_ctx_cpl_done_sqslot (sch_ctx_cpl_done_sqslot),
      .sch_ctx_cpl_done_cmdid  (sch_ctx_cpl_done_cmdid),
      .sch_ctx_cpl_done_status (sch_ctx_cpl_done_status),
      .sch_ctx_cpl_done_result (sch_ctx_cpl_done_result),
      .sch_ctx_cpl_done_kicks  (sch_ctx_cpl_done_kicks),
      .sch_ctx_cpl_done_opcode (sch_ctx_cpl_done_opcode),
      .sch_ctx_cpl_done_table  (sch_ctx_cpl_done_table),
      .sch_ctx_cpl_done_retries(sch_ctx_cpl_done_retries),
      .sch_ctx_cpl_done_stash  (sch_ctx_cpl_done_stash),
      .sch_ctx_cpl_done_fp     (sch_ctx_cpl_done_fp),
      .sch_ctx_cpl_done_counted(sch_ctx_cpl_done_counted),
      .sch_qm_cpl_ferr_valid   (sch_qm_cpl_ferr_valid),
      .sch_cpl_qm_ferr_ready   (sch_cpl_qm_ferr_ready),
      .sch_qm_cpl_ferr_queue   (sch_qm_cpl_ferr_queue),
      .sch_qm_cpl_ferr_sqslot  (sch_qm_cpl_ferr_sqslot),
      .sch_qm_cpl_ferr_status  (sch_qm_cpl_ferr_status),
      .sch_cpl_qm_done_valid   (sch_cpl_qm_done_valid),
      .sch_cpl_qm_done_queue   (sch_cpl_qm_done_queue),
      .sch_cpl_qm_cqerr        (sch_cpl_qm_cqerr),
      .sch_qm_cpl_q_idle       (sch_qm_reg_q_idle),
      .sch_reg_q_enable        (sch_reg_q_enable),
      .sch_reg_q_cqbase        (sch_reg_q_cqbase),
      .sch_reg_q_cqlog2        (sch_reg_q_cqlog2),
      .sch_reg_q_coal_count    (sch_reg_q_coal_count),
      .sch_reg_q_coal_timer    (sch_reg_q_coal_timer),
      .sch_reg_cpl_cqhead_valid(sch_reg_cpl_cqhead_valid),
      .sch_reg_cpl_cqhead_queue(sch_reg_cpl_cqhead_queue),
      .sch_reg_cpl_cqhead_value(sch_reg_cpl_cqhead_value),
      .sch_reg_cpl_event_irq   (sch_reg_cpl_event_irq),
      .sch_cpl_reg_q_cqtail    (sch_cpl_reg_q_cqtail),
      .sch_cpl_reg_q_phase     (sch_cpl_reg_q_phase),
      .sch_cpl_reg_q_idle      (sch_cpl_reg_q_idle),
      .sch_cpl_reg_q_cqerr     (sch_cpl_reg_q_cqerr),
      .sch_cpl_reg_stat_valid  (sch_cpl_reg_stat_valid),
      .sch_cpl_reg_stat_table  (sch_cpl_reg_stat_table),
      .sch_cpl_reg_stat_opcode (sch_cpl_reg_stat_opcode),
      .sch_cpl_reg_stat_status (sch_cpl_reg_stat_status),
      .sch_cpl_reg_stat_kicks  (sch_cpl_reg_stat_kicks),
      .sch_cpl_reg_stat_retries(sch_cpl_reg_stat_retries),
      .sch_cpl_reg_stat_stash  (sch_cpl_reg_stat_stash),
      .sch_cpl_reg_stat_fp     (sch_cpl_reg_stat_fp),
      .sch_cpl_reg_stat_counted(sch_cpl_reg_stat_counted),
      .sch_cpl_reg_err_valid   (sch_cpl_reg_err_valid),
      .sch_cpl_reg_err_code    (sch_cpl_reg_err_code),
      .sch_cpl_reg_err_info    (sch_cpl_reg_err_info),
      .sch_cpl_mem_wr_valid    (sch_cpl_mem_wr_valid),
      .sch_mem_cpl_wr_ready    (sch_mem_cpl_wr_ready),
      .sch_cpl_mem_wr_addr     (sch_cpl_mem_wr_addr),
      .sch_cpl_mem_wr_data     (sch_cpl_mem_wr_data),
      .sch_cpl_mem_wr_strb     (sch_cpl_mem_wr_strb),
      .sch_cpl_mem_wr_tag      (sch_cpl_mem_wr_tag),
      .sch_mem_cpl_wrrsp_valid (sch_mem_cpl_wrrsp_valid),
      .sch_cpl_mem_wrrsp_ready (sch_cpl_mem_wrrsp_ready),
      .sch_mem_cpl_wrrsp_tag   (sch_mem_cpl_wrrsp_tag),
      .sch_mem_cpl_wrrsp_err   (sch_mem_cpl_wrrsp_err),
      .irq                     (irq)
  );

  // Far-atomic unit
  sch_fau u_fau (
      .clk                    (clk),
      .rst_n                  (sch_top_rst_n),
      .s_axi_awid             (s_axi_awid),
      .s_axi_awaddr           (s_axi_awaddr),
      .s_axi_awlen            (s_axi_awlen),
      .s_axi_awsize           (s_axi_awsize),
      .s_axi_awburst          (s_axi_awburst),
      .s_axi_awvalid          (s_axi_awvalid),
      .s_axi_awready          (s_axi_awready),
      .s_axi_wdata            (s_axi_wdata),
      .s_axi_wstrb            (s_axi_wstrb),
      .s_axi_wlast            (s_axi_wlast),
      .s_axi_wvalid           (s_axi_wvalid),
      .s_axi_wready           (s_axi_wready),
      .s_axi_bid              (s_axi_bid),
      .s_axi_bresp            (s_axi_bresp),
      .s_axi_bvalid           (s_axi_bvalid),
      .s_axi_bready           (s_axi_bready),
      .s_axi_arid             (s_axi_arid),
      .s_axi_araddr           (s_axi_araddr),
      .s_axi_arlen            (s_axi_arlen),
      .s_axi_arsize           (s_axi_arsize),
      .s_axi_arburst          (s_axi_arburst),
      .s_axi_arvalid          (s_axi_arvalid),
      .s_axi_arready          (s_axi_arready),
      .s_axi_rid              (s_axi_rid),
      .s_axi_rdata            (s_axi_rdata),
      .s_axi_rresp            (s_axi_rresp),
      .s_axi_rlast            (s_axi_rlast),
      .s_axi_ruser            (s_axi_ruser),
      .s_axi_rvalid           (s_axi_rvalid),
      .s_axi_rready           (s_axi_rready),
      .far_req_valid          (far_req_valid),
      .far_req_ready          (far_req_ready),
      .far_req_tag            (far_req_tag),
      .far_req_op             (far_req_op),
      .far_req_addr0          (far_req_addr0),
      .far_req_addr1          (far_req_addr1),
      .far_req_cmp            (far_req_cmp),
      .far_req_swp            (far_req_swp),
      .far_rsp_valid          (far_rsp_valid),
      .far_rsp_ready          (far_rsp_ready),
      .far_rsp_tag            (far_rsp_tag),
      .far_rsp_status         (far_rsp_status),
      .far_rsp_applied        (far_rsp_applied),
      .far_rsp_last           (far_rsp_last),
      .far_rsp_data           (far_rsp_data),
      .sch_fau_mem_rd_valid   (sch_fau_mem_rd_valid),
      .sch_mem_fau_rd_ready   (sch_mem_fau_rd_ready),
      .sch_fau_mem_rd_addr    (sch_fau_mem_rd_addr),
      .sch_fau_mem_rd_tag     (sch_fau_mem_rd_tag),
      .sch_mem_fau_rdrsp_valid(sch_mem_fau_rdrsp_valid),
      .sch_fau_mem_rdrsp_ready(sch_fau_mem_rdrsp_ready),
      .sch_mem_fau_rdrsp_tag  (sch_mem_fau_rdrsp_tag),
      .sch_mem_fau_rdrsp_data (sch_mem_fau_rdrsp_data),
      .sch_mem_fau_rdrsp_err  (sch_mem_fau_rdrsp_err),
      .sch_fau_mem_wr_valid   (sch_fau_mem_wr_valid),
      .sch_mem_fau_wr_ready   (sch_mem_fau_wr_ready),
      .sch_fau_mem_wr_addr    (sch_fau_mem_wr_addr),
      .sch_fau_mem_wr_data    (sch_fau_mem_wr_data),
      .sch_fau_mem_wr_strb    (sch_fau_mem_wr_strb),
      .sch_fau_mem_wr_tag     (sch_fau_mem_wr_tag),
      .sch_mem_fau_wrrsp_valid(sch_mem_fau_wrrsp_valid),
      .sch_fau_mem_wrrsp_ready(sch_fau_mem_wrrsp_ready),
      .sch_mem_fau_wrrsp_tag  (sch_mem_fau_wrrsp_tag),
      .sch_mem_fau_wrrsp_err  (sch_mem_fau_wrrsp_err),
      .sch_reg_fau_ecc_inject (sch_reg_fau_ecc_inject),
      .sch_reg_fau_queue_busy (sch_reg_fau_queue_busy),
      .sch_reg_q_sqbase       (sch_reg_q_sqbase),
      .sch_reg_q_cqbase       (sch_reg_q_cqbase),
      .sch_reg_q_sqlog2       (sch_reg_q_sqlog2),
      .sch_reg_q_cqlog2       (sch_reg_q_cqlog2),
      .sch_reg_fau_table_busy (sch_reg_fau_table_busy),
      .sch_reg_fau_stash_base (sch_reg_fau_stash_base),
      .sch_reg_mov_logbase    (sch_reg_mov_logbase),
      .sch_fau_reg_ecc_corr   (sch_fau_reg_ecc_corr),
      .sch_fau_reg_ecc_uncorr (sch_fau_reg_ecc_uncorr),
      .sch_ctx_fau_req_valid  (sch_ctx_fau_req_valid),
      .sch_fau_ctx_req_ready  (sch_fau_ctx_req_ready),
      .sch_ctx_fau_req_op     (sch_ctx_fau_req_op),
      .sch_ctx_fau_req_tag    (sch_ctx_fau_req_tag),
      .sch_ctx_fau_req_table  (sch_ctx_fau_req_table),
      .sch_ctx_fau_req_line0  (sch_ctx_fau_req_line0),
      .sch_ctx_fau_req_line1  (sch_ctx_fau_req_line1),
      .sch_ctx_fau_req_slot0  (sch_ctx_fau_req_slot0),
      .sch_ctx_fau_req_slot1  (sch_ctx_fau_req_slot1),
      .sch_ctx_fau_req_wide   (sch_ctx_fau_req_wide),
      .sch_ctx_fau_req_cmp    (sch_ctx_fau_req_cmp),
      .sch_ctx_fau_req_new    (sch_ctx_fau_req_new),
      .sch_bfs_fau_req_valid  (sch_bfs_fau_req_valid),
      .sch_fau_bfs_req_ready  (sch_fau_bfs_req_ready),
      .sch_bfs_fau_req_op     (sch_bfs_fau_req_op),
      .sch_bfs_fau_req_tag    (sch_bfs_fau_req_tag),
      .sch_bfs_fau_req_table  (sch_bfs_fau_req_table),
      .sch_bfs_fau_req_line0  (sch_bfs_fau_req_line0),
      .sch_bfs_fau_req_line1  (sch_bfs_fau_req_line1),
      .sch_bfs_fau_req_slot0  (sch_bfs_fau_req_slot0),
      .sch_bfs_fau_req_slot1  (sch_bfs_fau_req_slot1),
      .sch_bfs_fau_req_wide   (sch_bfs_fau_req_wide),
      .sch_bfs_fau_req_cmp    (sch_bfs_fau_req_cmp),
      .sch_bfs_fau_req_new    (sch_bfs_fau_req_new),
      .sch_mov_fau_req_valid  (sch_mov_fau_req_valid),
      .sch_fau_mov_req_ready  (sch_fau_mov_req_ready),
      .sch_mov_fau_req_op     (sch_mov_fau_req_op),
      .sch_mov_fau_req_tag    (sch_mov_fau_req_tag),
      .sch_mov_fau_req_table  (sch_mov_fau_req_table),
      .sch_mov_fau_req_line0  (sch_mov_fau_req_line0),
      .sch_mov_fau_req_line1  (sch_mov_fau_req_line1),
      .sch_mov_fau_req_slot0  (sch_mov_fau_req_slot0),
      .sch_mov_fau_req_slot1  (sch_mov_fau_req_slot1),
      .sch_mov_fau_req_wide   (sch_mov_fau_req_wide),
      .sch_mov_fau_req_cmp    (sch_mov_fau_req_cmp),
      .sch_mov_fau_req_new    (sch_mov_fau_req_new),
      .sch_fau_ctx_rsp_valid  (sch_fau_ctx_rsp_valid),
      .sch_ctx_fau_rsp_ready  (sch_ctx_fau_rsp_ready),
      .sch_fau_ctx_rsp_tag    (sch_fau_ctx_rsp_tag),
      .sch_fau_ctx_rsp_status (sch_fau_ctx_rsp_status),
      .sch_fau_ctx_rsp_applied(sch_fau_ctx_rsp_applied),
      .sch_fau_ctx_rsp_last   (sch_fau_ctx_rsp_last),
      .sch_fau_ctx_rsp_data   (sch_fau_ctx_rsp_data),
      .sch_fau_cmp_rsp_valid  (sch_fau_cmp_rsp_valid),
      .sch_cmp_fau_rsp_ready  (sch_cmp_fau_rsp_ready),
      .sch_fau_cmp_rsp_tag    (sch_fau_cmp_rsp_tag),
      .sch_fau_cmp_rsp_status (sch_fau_cmp_rsp_status),
      .sch_fau_cmp_rsp_applied(sch_fau_cmp_rsp_applied),
      .sch_fau_cmp_rsp_last   (sch_fau_cmp_rsp_last),
      .sch_fau_cmp_rsp_data   (sch_fau_cmp_rsp_data),
      .sch_fau_bfs_rsp_valid  (sch_fau_bfs_rsp_valid),
      .sch_bfs_fau_rsp_ready  (sch_bfs_fau_rsp_ready),
      .sch_fau_bfs_rsp_tag    (sch_fau_bfs_rsp_tag),
      .sch_fau_bfs_rsp_status (sch_fau_bfs_rsp_status),
      .sch_fau_bfs_rsp_applied(sch_fau_bfs_rsp_applied),
      .sch_fau_bfs_rsp_last   (sch_fau_bfs_rsp_last),
      .sch_fau_bfs_rsp_data   (sch_fau_bfs_rsp_data),
      .sch_fau_mov_rsp_valid  (sch_fau_mov_rsp_valid),
      .sch_mov_fau_rsp_ready  (sch_mov_fau_rsp_ready),
      .sch_fau_mov_rsp_tag    (sch_fau_mov_rsp_tag),
      .sch_fau_mov_rsp_status (sch_fau_mov_rsp_status),
      .sch_fau_mov_rsp_applied(sch_fau_mov_rsp_applied),
      .sch_fau_mov_rsp_last   (sch_fau_mov_rsp_last),
      .sch_fau_mov_rsp_data   (sch_fau_mov_rsp_data),
      .sch_reg_fau_mnt_valid  (sch_reg_fau_mnt_valid),
      .sch_fau_reg_mnt_ready  (sch_fau_reg_mnt_ready),
      .sch_reg_fau_mnt_op     (sch_reg_fau_mnt_op),
      .sch_reg_fau_mnt_base   (sch_reg_fau_mnt_base),
      .sch_reg_fau_mnt_mask   (sch_reg_fau_mnt_mask),
      .sch_reg_fau_mnt_base1  (sch_reg_fau_mnt_base1),
      .sch_reg_fau_mnt_mask1  (sch_reg_fau_mnt_mask1),
      .sch_fau_reg_mnt_done   (sch_fau_reg_mnt_done),
      .sch_fau_reg_mnt_lost   (sch_fau_reg_mnt_lost),
      .sch_fau_reg_err_valid  (sch_fau_reg_err_valid),
      .sch_fau_reg_err_code   (sch_fau_reg_err_code),
      .sch_fau_reg_err_info   (sch_fau_reg_err_info)
  );

  // Memory ports
  sch_mem #(
      .IL_BIT(IL_BIT)
  ) u_mem (
      .clk                    (clk),
      .rst_n                  (sch_top_rst_n),
      .sch_fau_mem_rd_valid   (sch_fau_mem_rd_valid),
      .sch_mem_fau_rd_ready   (sch_mem_fau_rd_ready),
      .sch_fau_mem_rd_addr    (sch_fau_mem_rd_addr),
      .sch_fau_mem_rd_tag     (sch_fau_mem_rd_tag),
      .sch_mem_fau_rdrsp_valid(sch_mem_fau_rdrsp_valid),
      .sch_fau_mem_rdrsp_ready(sch_fau_mem_rdrsp_ready),
      .sch_mem_fau_rdrsp_tag  (sch_mem_fau_rdrsp_tag),
      .sch_mem_fau_rdrsp_data (sch_mem_fau_rdrsp_data),
      .sch_mem_fau_rdrsp_err  (sch_mem_fau_rdrsp_err),
      .sch_qm_mem_rd_valid    (sch_qm_mem_rd_valid),
      .sch_mem_qm_rd_ready    (sch_mem_qm_rd_ready),
      .sch_qm_mem_rd_addr     (sch_qm_mem_rd_addr),
      .sch_qm_mem_rd_tag      (sch_qm_mem_rd_tag),
      .sch_mem_qm_rdrsp_valid (sch_mem_qm_rdrsp_valid),
      .sch_qm_mem_rdrsp_ready (sch_qm_mem_rdrsp_ready),
      .sch_mem_qm_rdrsp_tag   (sch_mem_qm_rdrsp_tag),
      .sch_mem_qm_rdrsp_data  (sch_mem_qm_rdrsp_data),
      .sch_mem_qm_rdrsp_err   (sch_mem_qm_rdrsp_err),
      .sch_cmp_mem_rd_valid   (sch_cmp_mem_rd_valid),
      .sch_mem_cmp_rd_ready   (sch_mem_cmp_rd_ready),
      .sch_cmp_mem_rd_addr    (sch_cmp_mem_rd_addr),
      .sch_cmp_mem_rd_tag     (sch_cmp_mem_rd_tag),
      .sch_mem_cmp_rdrsp_valid(sch_mem_cmp_rdrsp_valid),
      .sch_cmp_mem_rdrsp_ready(sch_cmp_mem_rdrsp_ready),
      .sch_mem_cmp_rdrsp_tag  (sch_mem_cmp_rdrsp_tag),
      .sch_mem_cmp_rdrsp_data (sch_mem_cmp_rdrsp_data),
      .sch_mem_cmp_rdrsp_err  (sch_mem_cmp_rdrsp_err),
      .sch_mov_mem_rd_valid   (sch_mov_mem_rd_valid),
      .sch_mem_mov_rd_ready   (sch_mem_mov_rd_ready),
      .sch_mov_mem_rd_addr    (sch_mov_mem_rd_addr),
      .sch_mov_mem_rd_tag     (sch_mov_mem_rd_tag),
      .sch_mem_mov_rdrsp_valid(sch_mem_mov_rdrsp_valid),
      .sch_mov_mem_rdrsp_ready(sch_mov_mem_rdrsp_ready),
      .sch_mem_mov_rdrsp_tag  (sch_mem_mov_rdrsp_tag),
      .sch_mem_mov_rdrsp_data (sch_mem_mov_rdrsp_data),
      .sch_mem_mov_rdrsp_err  (sch_mem_mov_rdrsp_err),
      .sch_fau_mem_wr_valid   (sch_fau_mem_wr_valid),
      .sch_mem_fau_wr_ready   (sch_mem_fau_wr_ready),
      .sch_fau_mem_wr_addr    (sch_fau_mem_wr_addr),
      .sch_fau_mem_wr_data    (sch_fau_mem_wr_data),
      .sch_fau_mem_wr_strb    (sch_fau_mem_wr_strb),
      .sch_fau_mem_wr_tag     (sch_fau_mem_wr_tag),
      .sch_mem_fau_wrrsp_valid(sch_mem_fau_wrrsp_valid),
      .sch_fau_mem_wrrsp_ready(sch_fau_mem_wrrsp_ready),
      .sch_mem_fau_wrrsp_tag  (sch_mem_fau_wrrsp_tag),
      .sch_mem_fau_wrrsp_err  (sch_mem_fau_wrrsp_err),
      .sch_cpl_mem_wr_valid   (sch_cpl_mem_wr_valid),
      .sch_mem_cpl_wr_ready   (sch_mem_cpl_wr_ready),
      .sch_cpl_mem_wr_addr    (sch_cpl_mem_wr_addr),
      .sch_cpl_mem_wr_data    (sch_cpl_mem_wr_data),
      .sch_cpl_mem_wr_strb    (sch_cpl_mem_wr_strb),
      .sch_cpl_mem_wr_tag     (sch_cpl_mem_wr_tag),
      .sch_mem_cpl_wrrsp_valid(sch_mem_cpl_wrrsp_valid),
      .sch_cpl_mem_wrrsp_ready(sch_cpl_mem_wrrsp_ready),
      .sch_mem_cpl_wrrsp_tag  (sch_mem_cpl_wrrsp_tag),
      .sch_mem_cpl_wrrsp_err  (sch_mem_cpl_wrrsp_err),
      .sch_mov_mem_wr_valid   (sch_mov_mem_wr_valid),
      .sch_mem_mov_wr_ready   (sch_mem_mov_wr_ready),
      .sch_mov_mem_wr_addr    (sch_mov_mem_wr_addr),
      .sch_mov_mem_wr_data    (sch_mov_mem_wr_data),
      .sch_mov_mem_wr_strb    (sch_mov_mem_wr_strb),
      .sch_mov_mem_wr_tag     (sch_mov_mem_wr_tag),
      .sch_mem_mov_wrrsp_valid(sch_mem_mov_wrrsp_valid),
      .sch_mov_mem_wrrsp_ready(sch_mov_mem_wrrsp_ready),
      .sch_mem_mov_wrrsp_tag  (sch_mem_mov_wrrsp_tag),
      .sch_mem_mov_wrrsp_err  (sch_mem_mov_wrrsp_err),
      .sch_mem_reg_err_valid  (sch_mem_reg_err_valid),
      .sch_mem_reg_err_code   (sch_mem_reg_err_code),
      .sch_mem_reg_err_info   (sch_mem_reg_err_info),
      .m0_axi_awid            (m0_axi_awid),
      .m0_axi_awaddr          (m0_axi_awaddr),
      .m0_axi_awlen           (m0_axi_awlen),
      .m0_axi_awsize          (m0_axi_awsize),
      .m0_axi_awburst         (m0_axi_awburst),
      .m0_axi_awvalid         (m0_axi_awvalid),
      .m0_axi_awready         (m0_axi_awready),
      .m0_axi_wdata           (m0_axi_wdata),
      .m0_axi_wstrb           (m0_axi_wstrb),
      .m0_axi_wlast           (m0_axi_wlast),
      .m0_axi_wvalid          (m0_axi_wvalid),
      .m0_axi_wready          (m0_axi_wready),
      .m0_axi_bid             (m0_axi_bid),
      .m0_axi_bresp           (m0_axi_bresp),
      .m0_axi_bvalid          (m0_axi_bvalid),
      .m0_axi_bready          (m0_axi_bready),
      .m0_axi_arid            (m0_axi_arid),
      .m0_axi_araddr          (m0_axi_araddr),
      .m0_axi_arlen           (m0_axi_arlen),
      .m0_axi_arsize          (m0_axi_arsize),
      .m0_axi_arburst         (m0_axi_arburst),
      .m0_axi_arvalid         (m0_axi_arvalid),
      .m0_axi_arready         (m0_axi_arready),
      .m0_axi_rid             (m0_axi_rid),
      .m0_axi_rdata           (m0_axi_rdata),
      .m0_axi_rresp           (m0_axi_rresp),
      .m0_axi_rlast           (m0_axi_rlast),
      .m0_axi_ruser           (m0_axi_ruser),
      .m0_axi_rvalid          (m0_axi_rvalid),
      .m0_axi_rready          (m0_axi_rready),
      .m1_axi_awid            (m1_axi_awid),
      .m1_axi_awaddr          (m1_axi_awaddr),
      .m1_axi_awlen           (m1_axi_awlen),
      .m1_axi_awsize          (m1_axi_awsize),
      .m1_axi_awburst         (m1_axi_awburst),
      .m1_axi_awvalid         (m1_axi_awvalid),
      .m1_axi_awready         (m1_axi_awready),
      .m1_axi_wdata           (m1_axi_wdata),
      .m1_axi_wstrb           (m1_axi_wstrb),
      .m1_axi_wlast           (m1_axi_wlast),
      .m1_axi_wvalid          (m1_axi_wvalid),
      .m1_axi_wready          (m1_axi_wready),
      .m1_axi_bid             (m1_axi_bid),
      .m1_axi_bresp           (m1_axi_bresp),
      .m1_axi_bvalid          (m1_axi_bvalid),
      .m1_axi_bready          (m1_axi_bready),
      .m1_axi_arid            (m1_axi_arid),
      .m1_axi_araddr          (m1_axi_araddr),
      .m1_axi_arlen           (m1_axi_arlen),
      .m1_axi_arsize          (m1_axi_arsize),
      .m1_axi_arburst         (m1_axi_arburst),
      .m1_axi_arvalid         (m1_axi_arvalid),
      .m1_axi_arready         (m1_axi_arready),
      .m1_axi_rid             (m1_axi_rid),
      .m1_axi_rdata           (m1_axi_rdata),
      .m1_axi_rresp           (m1_axi_rresp),
      .m1_axi_rlast           (m1_axi_rlast),
      .m1_axi_ruser           (m1_axi_ruser),
      .m1_axi_rvalid          (m1_axi_rvalid),
      .m1_axi_rready          (m1_axi_rready)
  );

endmodule
