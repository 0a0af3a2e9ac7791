// Register slave
module sch_reg #(
    parameter integer IL_BIT = 0
) (
    clk,
    rst_n,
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
    sch_reg_mov_logbase,
    sch_cpl_reg_stat_valid,
    sch_cpl_reg_stat_table,
    sch_cpl_reg_stat_opcode,
    sch_cpl_reg_stat_status,
    sch_cpl_reg_stat_kicks,
    sch_cpl_reg_stat_retries,
    sch_cpl_reg_stat_stash,
    sch_cpl_reg_stat_fp,
    sch_cpl_reg_stat_counted,
    sch_reg_cpl_event_irq,
    sch_reg_q_enable,
    sch_reg_q_sqbase,
    sch_reg_q_cqbase,
    sch_reg_q_sqlog2,
    sch_reg_q_cqlog2,
    sch_reg_q_coal_count,
    sch_reg_q_coal_timer,
    sch_qm_reg_q_sqhead,
    sch_qm_reg_q_inflight,
    sch_qm_reg_q_idle,
    sch_qm_reg_q_ferr,
    sch_cpl_reg_q_cqtail,
    sch_cpl_reg_q_phase,
    sch_cpl_reg_q_idle,
    sch_cpl_reg_q_cqerr,
    sch_reg_qm_sqtail_valid,
    sch_reg_qm_sqtail_queue,
    sch_reg_qm_sqtail_value,
    sch_reg_qm_cqhead_valid,
    sch_reg_qm_cqhead_queue,
    sch_reg_qm_cqhead_value,
    sch_reg_cpl_cqhead_valid,
    sch_reg_cpl_cqhead_queue,
    sch_reg_cpl_cqhead_value,
    sch_reg_fau_mnt_valid,
    sch_fau_reg_mnt_ready,
    sch_reg_fau_mnt_op,
    sch_reg_fau_mnt_base,
    sch_reg_fau_mnt_mask,
    sch_reg_fau_mnt_base1,
    sch_reg_fau_mnt_mask1,
    sch_fau_reg_mnt_done,
    sch_fau_reg_mnt_lost,
    sch_reg_fau_ecc_inject,
    sch_reg_fau_queue_busy,
    sch_reg_fau_table_busy,
    sch_reg_fau_stash_base,
    sch_fau_reg_ecc_corr,
    sch_fau_reg_ecc_uncorr,
    sch_fau_reg_err_valid,
    sch_fau_reg_err_code,
    sch_fau_reg_err_info,
    sch_mem_reg_err_valid,
    sch_mem_reg_err_code,
    sch_mem_reg_err_info,
    sch_qm_reg_err_valid,
    sch_qm_reg_err_code,
    sch_qm_reg_err_info,
    sch_ctx_reg_err_valid,
    sch_ctx_reg_err_code,
    sch_ctx_reg_err_info,
    sch_cmp_reg_err_valid,
    sch_cmp_reg_err_code,
    sch_cmp_reg_err_info,
    sch_bfs_reg_err_valid,
    sch_bfs_reg_err_code,
    sch_bfs_reg_err_info,
    sch_mov_reg_err_valid,
    sch_mov_reg_err_code,
    sch_mov_reg_err_info,
    sch_cpl_reg_err_valid,
    sch_cpl_reg_err_code,
    sch_cpl_reg_err_info
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_regs.vh"

  // Move log lines, aligned to their count
  localparam [SCH_LINE_W-1:0] LOG_MASK = 42'hF;

  input wire clk;
  input wire rst_n;

  // AXI4-Lite slave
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

  // Descriptors and table state
  input wire sch_ctx_reg_desc_valid;
  input wire [SCH_TABLE_W-1:0] sch_ctx_reg_desc_table;
  output wire sch_reg_ctx_desc_valid;
  output wire [SCH_DESC_W-1:0] sch_reg_ctx_desc_row;
  output wire sch_reg_ctx_desc_ready;
  input wire sch_ctx_reg_inflight_valid;
  input wire [SCH_TABLE_W-1:0] sch_ctx_reg_inflight_table;
  output wire sch_reg_ctx_enable_valid;
  input wire sch_ctx_reg_enable_ready;
  output wire [SCH_TABLE_W-1:0] sch_reg_ctx_enable_table;
  input wire sch_ctx_reg_ready_valid;
  input wire [SCH_TABLE_W-1:0] sch_ctx_reg_ready_table;
  input wire sch_ctx_reg_ready_stash_error;
  input wire sch_ctx_reg_resize_valid;
  input wire [SCH_TABLE_W-1:0] sch_ctx_reg_resize_table;
  output wire [SCH_LINE_W-1:0] sch_reg_mov_logbase;

  // Statistics events
  input wire sch_cpl_reg_stat_valid;
  input wire [SCH_TABLE_W-1:0] sch_cpl_reg_stat_table;
  input wire [SCH_OPCODE_W-1:0] sch_cpl_reg_stat_opcode;
  input wire [SCH_STATUS_W-1:0] sch_cpl_reg_stat_status;
  input wire [SCH_DESC_KICK_W-1:0] sch_cpl_reg_stat_kicks;
  input wire [SCH_DESC_RETRY_W-1:0] sch_cpl_reg_stat_retries;
  input wire sch_cpl_reg_stat_stash;
  input wire [SCH_FP_W-1:0] sch_cpl_reg_stat_fp;
  input wire sch_cpl_reg_stat_counted;
  output wire [SCH_QUEUES-1:0] sch_reg_cpl_event_irq;

  // Queues
  output wire [SCH_QUEUES-1:0] sch_reg_q_enable;
  output wire [SCH_QUEUES * SCH_LINE_W-1:0] sch_reg_q_sqbase;
  output wire [SCH_QUEUES * SCH_LINE_W-1:0] sch_reg_q_cqbase;
  output wire [SCH_QUEUES * SCH_QLOG2_W-1:0] sch_reg_q_sqlog2;
  output wire [SCH_QUEUES * SCH_QLOG2_W-1:0] sch_reg_q_cqlog2;
  output wire [SCH_QUEUES * SCH_REG_QCOAL_COUNT_W-1:0] sch_reg_q_coal_count;
  output wire [SCH_QUEUES * SCH_REG_QCOAL_TIMER_W-1:0] sch_reg_q_coal_timer;
  input wire [SCH_QUEUES * SCH_REG_QINDEX_W-1:0] sch_qm_reg_q_sqhead;
  input wire [SCH_QUEUES * SCH_REG_QSTATUS_INFLIGHT_W-1:0] sch_qm_reg_q_inflight;
  input wire [SCH_QUEUES-1:0] sch_qm_reg_q_idle;
  input wire [SCH_QUEUES-1:0] sch_qm_reg_q_ferr;
  input wire [SCH_QUEUES * SCH_REG_QINDEX_W-1:0] sch_cpl_reg_q_cqtail;
  input wire [SCH_QUEUES-1:0] sch_cpl_reg_q_phase;
  input wire [SCH_QUEUES-1:0] sch_cpl_reg_q_idle;
  input wire [SCH_QUEUES-1:0] sch_cpl_reg_q_cqerr;
  output wire sch_reg_qm_sqtail_valid;
  output wire [SCH_QUEUE_W-1:0] sch_reg_qm_sqtail_queue;
  output wire [SCH_REG_QINDEX_W-1:0] sch_reg_qm_sqtail_value;
  output wire sch_reg_qm_cqhead_valid;
  output wire [SCH_QUEUE_W-1:0] sch_reg_qm_cqhead_queue;
  output wire [SCH_REG_QINDEX_W-1:0] sch_reg_qm_cqhead_value;
  output wire sch_reg_cpl_cqhead_valid;
  output wire [SCH_QUEUE_W-1:0] sch_reg_cpl_cqhead_queue;
  output wire [SCH_REG_QINDEX_W-1:0] sch_reg_cpl_cqhead_value;

  // Maintenance and ECC
  output wire sch_reg_fau_mnt_valid;
  input wire sch_fau_reg_mnt_ready;
  output wire [SCH_MNT_OP_W-1:0] sch_reg_fau_mnt_op;
  output wire [SCH_LINE_W-1:0] sch_reg_fau_mnt_base;
  output wire [SCH_LINE_W-1:0] sch_reg_fau_mnt_mask;
  output wire [SCH_LINE_W-1:0] sch_reg_fau_mnt_base1;
  output wire [SCH_LINE_W-1:0] sch_reg_fau_mnt_mask1;
  input wire sch_fau_reg_mnt_done;
  input wire sch_fau_reg_mnt_lost;
  output wire [SCH_ECC_INJECT_W-1:0] sch_reg_fau_ecc_inject;
  output reg [SCH_QUEUES-1:0] sch_reg_fau_queue_busy;
  output reg [SCH_TABLES-1:0] sch_reg_fau_table_busy;
  output wire [SCH_TABLES * SCH_STASH_BASE_W-1:0] sch_reg_fau_stash_base;
  input wire sch_fau_reg_ecc_corr;
  input wire sch_fau_reg_ecc_uncorr;

  // Error records
  input wire sch_fau_reg_err_valid;
  input wire [SCH_ERR_CODE_W-1:0] sch_fau_reg_err_code;
  input wire [SCH_ERR_INFO_W-1:0] sch_fau_reg_err_info;
  input wire sch_mem_reg_err_valid;
  input wire [SCH_ERR_CODE_W-1:0] sch_mem_reg_err_code;
  input wire [SCH_ERR_INFO_W-1:0] sch_mem_reg_err_info;
  input wire sch_qm_reg_err_valid;
  input wire [SCH_ERR_CODE_W-1:0] sch_qm_reg_err_code;
  input wire [SCH_ERR_INFO_W-1:0] sch_qm_reg_err_info;
  input wire sch_ctx_reg_err_valid;
  input wire [SCH_ERR_CODE_W-1:0] sch_ctx_reg_err_code;
  input wire [SCH_ERR_INFO_W-1:0] sch_ctx_reg_err_info;
  input wire sch_cmp_reg_err_valid;
  input wire [SCH_ERR_CODE_W-1:0] sch_cmp_reg_err_code;
  input wire [SCH_ERR_INFO_W-1:0] sch_cmp_reg_err_info;
  input wire sch_bfs_reg_err_valid;
  input wire [SCH_ERR_CODE_W-1:0] sch_bfs_reg_err_code;
  input wire [SCH_ERR_INFO_W-1:0] sch_bfs_reg_err_info;
  input wire sch_mov_reg_err_valid;
  input wire [SCH_ERR_CODE_W-1:0] sch_mov_reg_err_code;
  input wire [SCH_ERR_INFO_W-1:0] sch_mov_reg_err_info;
  input wire sch_cpl_reg_err_valid;
  input wire [SCH_ERR_CODE_W-1:0] sch_cpl_reg_err_code;
  input wire [SCH_ERR_INFO_W-1:0] sch_cpl_reg_err_info;

  localparam integer ERR_SOURCES = 8;

  // Access sequence
  wire init_busy;
  wire [SCH_TABLE_W-1:0] init_row;
  wire acc_write;
  wire [SCH_REG_DATA_W-1:0] acc_wdata;
  wire [SCH_TABLE_W-1:0] desc_table;
  wire [SCH_REG_TDESC_INDEX_W-1:0] desc_index;
  wire [SCH_TABLE_W-1:0] tctl_table;
  wire [SCH_REG_TCTL_INDEX_W-1:0] tctl_index;
  wire [SCH_QUEUE_W-1:0] queue_queue;
  wire [SCH_REG_QUEUE_INDEX_W-1:0] queue_index;
  wire [SCH_TABLE_W-1:0] stat_table;
  wire [SCH_REG_STAT_INDEX_W-1:0] stat_index;
  wire global_decode;
  wire global_strb_ok;
  wire [SCH_REG_ADDR_W-1:0] global_addr;
  wire [SCH_REG_DATA_W-1:0] global_rdata;
  wire global_err;
  wire desc_req;
  wire tctl_req;
  wire queue_req;
  wire stat_req;
  wire desc_done;
  wire tctl_done;
  wire queue_done;
  wire stat_done;
  wire [SCH_REG_DATA_W-1:0] desc_rdata;
  wire [SCH_REG_DATA_W-1:0] tctl_rdata;
  wire [SCH_REG_DATA_W-1:0] queue_rdata;
  wire [SCH_REG_DATA_W-1:0] stat_rdata;
  wire desc_slverr;
  wire tctl_slverr;
  wire queue_slverr;
  wire [SCH_REG_STAT_FIFO_COUNT_W-1:0] stat_fifo_count;

  sch_reg_slave u_slave (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_axil_awvalid        (s_axil_awvalid),
      .s_axil_awready        (s_axil_awready),
      .s_axil_awaddr         (s_axil_awaddr),
      .s_axil_wvalid         (s_axil_wvalid),
      .s_axil_wready         (s_axil_wready),
      .s_axil_wdata          (s_axil_wdata),
      .s_axil_wstrb          (s_axil_wstrb),
      .s_axil_bvalid         (s_axil_bvalid),
      .s_axil_bready         (s_axil_bready),
      .s_axil_bresp          (s_axil_bresp),
      .s_axil_arvalid        (s_axil_arvalid),
      .s_axil_arready        (s_axil_arready),
      .s_axil_araddr         (s_axil_araddr),
      .s_axil_rvalid         (s_axil_rvalid),
      .s_axil_rready         (s_axil_rready),
      .s_axil_rdata          (s_axil_rdata),
      .s_axil_rresp          (s_axil_rresp),
      .sch_reg_init_busy     (init_busy),
      .sch_reg_init_row      (init_row),
      .sch_reg_acc_write     (acc_write),
      .sch_reg_acc_wdata     (acc_wdata),
      .sch_reg_desc_table    (desc_table),
      .sch_reg_desc_index    (desc_index),
      .sch_reg_tctl_table    (tctl_table),
      .sch_reg_tctl_index    (tctl_index),
      .sch_reg_queue_queue   (queue_queue),
      .sch_reg_queue_index   (queue_index),
      .sch_reg_stat_table    (stat_table),
      .sch_reg_stat_index    (stat_index),
      .sch_reg_global_decode (global_decode),
      .sch_reg_global_strb_ok(global_strb_ok),
      .sch_reg_global_addr   (global_addr),
      .sch_reg_global_rdata  (global_rdata),
      .sch_reg_global_err    (global_err),
      .sch_reg_desc_req      (desc_req),
      .sch_reg_desc_done     (desc_done),
      .sch_reg_desc_rdata    (desc_rdata),
      .sch_reg_desc_slverr   (desc_slverr),
      .sch_reg_tctl_req      (tctl_req),
      .sch_reg_tctl_done     (tctl_done),
      .sch_reg_tctl_rdata    (tctl_rdata),
      .sch_reg_tctl_slverr   (tctl_slverr),
      .sch_reg_queue_req     (queue_req),
      .sch_reg_queue_done    (queue_done),
      .sch_reg_queue_rdata   (queue_rdata),
      .sch_reg_queue_slverr  (queue_slverr),
      .sch_reg_stat_req      (stat_req),
      .sch_reg_stat_done     (stat_done),
      .sch_reg_stat_rdata    (stat_rdata)
  );

  // Global registers
  wire errlog_pop;
  wire errlog_ovf_clear;
  wire [SCH_TABLES-1:0] resize_clear;
  wire [SCH_REG_ERRLOG_COUNT_W-1:0] errlog_count;
  wire [SCH_ERR_INFO_W-1:0] errlog_info;
  wire [SCH_ERR_CODE_W-1:0] errlog_code;
  wire [SCH_REG_ERRLOG_UNIT_W-1:0] errlog_unit;
  wire [SCH_REG_DATA_W-1:0] errlog_overflow;
  wire [SCH_TABLES-1:0] desc_locked;
  wire [SCH_TABLES-1:0] table_ready;
  wire [SCH_TABLES-1:0] resize_req;
  wire queues_idle;
  wire [SCH_QUEUES-1:0] queue_claim;
  wire queue_claim_start;
  wire [SCH_LINE_W-1:0] queue_claim_sq_base;
  wire [SCH_LINE_W-1:0] queue_claim_sq_mask;
  wire [SCH_LINE_W-1:0] queue_claim_cq_base;
  wire [SCH_LINE_W-1:0] queue_claim_cq_mask;
  wire log_claim_start;
  wire claim_done;
  wire claim_lost;
  wire claim_valid;
  wire [SCH_LINE_W-1:0] claim_base;
  wire [SCH_LINE_W-1:0] claim_mask;
  wire [SCH_LINE_W-1:0] claim_other_base;
  wire [SCH_LINE_W-1:0] claim_other_mask;
  wire claim_taken;
  wire claim_drained;
  wire claim_drain_lost;

  sch_reg_global #(
      .IL_BIT(IL_BIT)
  ) u_global (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sch_reg_global_decode   (global_decode),
      .sch_reg_global_strb_ok  (global_strb_ok),
      .sch_reg_global_addr     (global_addr),
      .sch_reg_acc_write       (acc_write),
      .sch_reg_acc_wdata       (acc_wdata),
      .sch_reg_global_rdata    (global_rdata),
      .sch_reg_global_err      (global_err),
      .sch_reg_queues_idle     (queues_idle),
      .sch_reg_table_locked    (desc_locked),
      .sch_reg_table_ready     (table_ready),
      .sch_reg_resize_req      (resize_req),
      .sch_reg_errlog_count    (errlog_count),
      .sch_reg_errlog_info     (errlog_info),
      .sch_reg_errlog_code     (errlog_code),
      .sch_reg_errlog_unit     (errlog_unit),
      .sch_reg_errlog_overflow (errlog_overflow),
      .sch_reg_errlog_pop      (errlog_pop),
      .sch_reg_errlog_ovf_clear(errlog_ovf_clear),
      .sch_reg_resize_clear    (resize_clear),
      .sch_fau_reg_ecc_corr    (sch_fau_reg_ecc_corr),
      .sch_fau_reg_ecc_uncorr  (sch_fau_reg_ecc_uncorr),
      .sch_reg_fau_ecc_inject  (sch_reg_fau_ecc_inject),
      .sch_reg_mov_logbase     (sch_reg_mov_logbase),
      .sch_reg_cpl_event_irq   (sch_reg_cpl_event_irq)
  );

  // Descriptor store
  wire [ SCH_TABLES-1:0] desc_ok;
  wire [ SCH_TABLES-1:0] maint_flush_busy;
  wire [ SCH_TABLES-1:0] maint_inval_busy;
  wire                   maint_start;
  wire [SCH_TABLE_W-1:0] maint_table;
  wire                   maint_flush;
  wire                   maint_inval;
  wire                   maint_rd_req;
  wire [SCH_TABLE_W-1:0] maint_rd_table;
  wire                   maint_rd_done;
  wire [ SCH_DESC_W-1:0] maint_rd_row;

  sch_reg_desc u_desc (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sch_reg_init_busy     (init_busy),
      .sch_reg_init_row      (init_row),
      .sch_ctx_reg_desc_valid(sch_ctx_reg_desc_valid),
      .sch_ctx_reg_desc_table(sch_ctx_reg_desc_table),
      .sch_reg_ctx_desc_valid(sch_reg_ctx_desc_valid),
      .sch_reg_ctx_desc_row  (sch_reg_ctx_desc_row),
      .sch_reg_ctx_desc_ready(sch_reg_ctx_desc_ready),
      .sch_reg_table_ready   (table_ready),
      .sch_reg_desc_req      (desc_req),
      .sch_reg_desc_write    (acc_write),
      .sch_reg_desc_table    (desc_table),
      .sch_reg_desc_index    (desc_index),
      .sch_reg_desc_wdata    (acc_wdata),
      .sch_reg_desc_done     (desc_done),
      .sch_reg_desc_rdata    (desc_rdata),
      .sch_reg_desc_slverr   (desc_slverr),
      .sch_reg_desc_locked   (desc_locked),
      .sch_reg_desc_ok       (desc_ok),
      .sch_reg_maint_rd_req  (maint_rd_req),
      .sch_reg_maint_rd_table(maint_rd_table),
      .sch_reg_maint_rd_done (maint_rd_done),
      .sch_reg_maint_rd_row  (maint_rd_row),
      .sch_reg_fau_stash_base(sch_reg_fau_stash_base)
  );

  // Table state
  sch_reg_tables u_tables (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .sch_reg_tctl_req          (tctl_req),
      .sch_reg_tctl_write        (acc_write),
      .sch_reg_tctl_table        (tctl_table),
      .sch_reg_tctl_index        (tctl_index),
      .sch_reg_tctl_wdata        (acc_wdata),
      .sch_reg_tctl_done         (tctl_done),
      .sch_reg_tctl_rdata        (tctl_rdata),
      .sch_reg_tctl_slverr       (tctl_slverr),
      .sch_reg_desc_ok           (desc_ok),
      .sch_reg_maint_flush_busy  (maint_flush_busy),
      .sch_reg_maint_inval_busy  (maint_inval_busy),
      .sch_reg_maint_start       (maint_start),
      .sch_reg_maint_table       (maint_table),
      .sch_reg_maint_flush       (maint_flush),
      .sch_reg_maint_inval       (maint_inval),
      .sch_reg_ctx_enable_valid  (sch_reg_ctx_enable_valid),
      .sch_ctx_reg_enable_ready  (sch_ctx_reg_enable_ready),
      .sch_reg_ctx_enable_table  (sch_reg_ctx_enable_table),
      .sch_ctx_reg_ready_valid   (sch_ctx_reg_ready_valid),
      .sch_ctx_reg_ready_table   (sch_ctx_reg_ready_table),
      .sch_ctx_reg_ready_stash_error(sch_ctx_reg_ready_stash_error),
      .sch_ctx_reg_inflight_valid(sch_ctx_reg_inflight_valid),
      .sch_ctx_reg_inflight_table(sch_ctx_reg_inflight_table),
      .sch_cpl_reg_stat_valid    (sch_cpl_reg_stat_valid),
      .sch_cpl_reg_stat_table    (sch_cpl_reg_stat_table),
      .sch_cpl_reg_stat_counted  (sch_cpl_reg_stat_counted),
      .sch_ctx_reg_resize_valid  (sch_ctx_reg_resize_valid),
      .sch_ctx_reg_resize_table  (sch_ctx_reg_resize_table),
      .sch_reg_resize_clear      (resize_clear),
      .sch_reg_table_ready       (table_ready),
      .sch_reg_resize_req        (resize_req),
      .sch_reg_desc_locked       (desc_locked),
      .sch_reg_log_claim_start   (log_claim_start),
      .sch_reg_claim_done        (claim_done),
      .sch_reg_claim_lost        (claim_lost)
  );

  // Queues and tables in use, for the host region check
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_reg_fau_queue_busy <= {SCH_QUEUES{1'b0}};
      sch_reg_fau_table_busy <= {SCH_TABLES{1'b0}};
    end else begin
      sch_reg_fau_queue_busy <= sch_reg_q_enable | queue_claim |
          ~(sch_qm_reg_q_idle & sch_cpl_reg_q_idle);
      sch_reg_fau_table_busy <= desc_locked;
    end
  end

  // Flush and invalidate
  sch_reg_maint u_maint (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sch_reg_maint_start     (maint_start),
      .sch_reg_maint_table     (maint_table),
      .sch_reg_maint_flush     (maint_flush),
      .sch_reg_maint_inval     (maint_inval),
      .sch_reg_maint_flush_busy(maint_flush_busy),
      .sch_reg_maint_inval_busy(maint_inval_busy),
      .sch_reg_maint_rd_req    (maint_rd_req),
      .sch_reg_maint_rd_table  (maint_rd_table),
      .sch_reg_maint_rd_done   (maint_rd_done),
      .sch_reg_maint_rd_row    (maint_rd_row),
      .sch_reg_fau_mnt_valid   (sch_reg_fau_mnt_valid),
      .sch_fau_reg_mnt_ready   (sch_fau_reg_mnt_ready),
      .sch_reg_fau_mnt_op      (sch_reg_fau_mnt_op),
      .sch_reg_fau_mnt_base    (sch_reg_fau_mnt_base),
      .sch_reg_fau_mnt_mask    (sch_reg_fau_mnt_mask),
      .sch_reg_fau_mnt_base1   (sch_reg_fau_mnt_base1),
      .sch_reg_fau_mnt_mask1   (sch_reg_fau_mnt_mask1),
      .sch_fau_reg_mnt_done    (sch_fau_reg_mnt_done),
      .sch_fau_reg_mnt_lost    (sch_fau_reg_mnt_lost),
      .sch_reg_claim_valid     (claim_valid),
      .sch_reg_claim_base      (claim_base),
      .sch_reg_claim_mask      (claim_mask),
      .sch_reg_claim_other_base(claim_other_base),
      .sch_reg_claim_other_mask(claim_other_mask),
      .sch_reg_claim_taken     (claim_taken),
      .sch_reg_claim_drained   (claim_drained),
      .sch_reg_claim_drain_lost(claim_drain_lost)
  );

  // Drain a queue's rings or the move log before its time of use starts
  sch_reg_claim u_claim (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sch_reg_claim_start     (queue_claim_start || log_claim_start),
      .sch_reg_claim_two       (queue_claim_start),
      .sch_reg_claim_base0     (queue_claim_start ? queue_claim_sq_base : sch_reg_mov_logbase),
      .sch_reg_claim_mask0     (queue_claim_start ? queue_claim_sq_mask : LOG_MASK),
      .sch_reg_claim_base1     (queue_claim_cq_base),
      .sch_reg_claim_mask1     (queue_claim_cq_mask),
      .sch_reg_claim_done      (claim_done),
      .sch_reg_claim_lost      (claim_lost),
      .sch_reg_claim_valid     (claim_valid),
      .sch_reg_claim_base      (claim_base),
      .sch_reg_claim_mask      (claim_mask),
      .sch_reg_claim_other_base(claim_other_base),
      .sch_reg_claim_other_mask(claim_other_mask),
      .sch_reg_claim_taken     (claim_taken),
      .sch_reg_claim_drained   (claim_drained),
      .sch_reg_claim_drain_lost(claim_drain_lost)
  );

  // Queue registers
  sch_reg_queues u_queues (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sch_reg_queue_req       (queue_req),
      .sch_reg_queue_write     (acc_write),
      .sch_reg_queue_queue     (queue_queue),
      .sch_reg_queue_index     (queue_index),
      .sch_reg_queue_wdata     (acc_wdata),
      .sch_reg_queue_done      (queue_done),
      .sch_reg_queue_rdata     (queue_rdata),
      .sch_reg_queue_slverr    (queue_slverr),
      .sch_reg_q_enable        (sch_reg_q_enable),
      .sch_reg_q_sqbase        (sch_reg_q_sqbase),
      .sch_reg_q_cqbase        (sch_reg_q_cqbase),
      .sch_reg_q_sqlog2        (sch_reg_q_sqlog2),
      .sch_reg_q_cqlog2        (sch_reg_q_cqlog2),
      .sch_reg_q_coal_count    (sch_reg_q_coal_count),
      .sch_reg_q_coal_timer    (sch_reg_q_coal_timer),
      .sch_qm_reg_q_sqhead     (sch_qm_reg_q_sqhead),
      .sch_qm_reg_q_inflight   (sch_qm_reg_q_inflight),
      .sch_qm_reg_q_idle       (sch_qm_reg_q_idle),
      .sch_qm_reg_q_ferr       (sch_qm_reg_q_ferr),
      .sch_cpl_reg_q_cqtail    (sch_cpl_reg_q_cqtail),
      .sch_cpl_reg_q_phase     (sch_cpl_reg_q_phase),
      .sch_cpl_reg_q_idle      (sch_cpl_reg_q_idle),
      .sch_cpl_reg_q_cqerr     (sch_cpl_reg_q_cqerr),
      .sch_reg_qm_sqtail_valid (sch_reg_qm_sqtail_valid),
      .sch_reg_qm_sqtail_queue (sch_reg_qm_sqtail_queue),
      .sch_reg_qm_sqtail_value (sch_reg_qm_sqtail_value),
      .sch_reg_qm_cqhead_valid (sch_reg_qm_cqhead_valid),
      .sch_reg_qm_cqhead_queue (sch_reg_qm_cqhead_queue),
      .sch_reg_qm_cqhead_value (sch_reg_qm_cqhead_value),
      .sch_reg_cpl_cqhead_valid(sch_reg_cpl_cqhead_valid),
      .sch_reg_cpl_cqhead_queue(sch_reg_cpl_cqhead_queue),
      .sch_reg_cpl_cqhead_value(sch_reg_cpl_cqhead_value),
      .sch_reg_queues_idle     (queues_idle),
      .sch_reg_q_claim         (queue_claim),
      .sch_reg_claim_start     (queue_claim_start),
      .sch_reg_claim_sq_base   (queue_claim_sq_base),
      .sch_reg_claim_sq_mask   (queue_claim_sq_mask),
      .sch_reg_claim_cq_base   (queue_claim_cq_base),
      .sch_reg_claim_cq_mask   (queue_claim_cq_mask),
      .sch_reg_claim_done      (claim_done),
      .sch_reg_claim_lost      (claim_lost)
  );

  // Statistics
  sch_reg_stats u_stats (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sch_reg_init_busy       (init_busy),
      .sch_reg_init_row        (init_row),
      .sch_cpl_reg_stat_valid  (sch_cpl_reg_stat_valid),
      .sch_cpl_reg_stat_table  (sch_cpl_reg_stat_table),
      .sch_cpl_reg_stat_opcode (sch_cpl_reg_stat_opcode),
      .sch_cpl_reg_stat_status (sch_cpl_reg_stat_status),
      .sch_cpl_reg_stat_kicks  (sch_cpl_reg_stat_kicks),
      .sch_cpl_reg_stat_retries(sch_cpl_reg_stat_retries),
      .sch_cpl_reg_stat_fp     (sch_cpl_reg_stat_fp),
      .sch_reg_stat_req        (stat_req),
      .sch_reg_stat_write      (acc_write),
      .sch_reg_stat_table      (stat_table),
      .sch_reg_stat_index      (stat_index),
      .sch_reg_stat_done       (stat_done),
      .sch_reg_stat_rdata      (stat_rdata),
      .sch_reg_stat_fifo_count (stat_fifo_count)
  );

  // Error log
  wire [ERR_SOURCES-1:0] err_valid = {
    sch_cpl_reg_err_valid,
    sch_mov_reg_err_valid,
    sch_bfs_reg_err_valid,
    sch_cmp_reg_err_valid,
    sch_ctx_reg_err_valid,
    sch_qm_reg_err_valid,
    sch_mem_reg_err_valid,
    sch_fau_reg_err_valid
  };
  wire [SCH_REG_ERRLOG_UNIT_W*ERR_SOURCES-1:0] err_unit = {
    SCH_UNIT_CPL,
    SCH_UNIT_MOV,
    SCH_UNIT_BFS,
    SCH_UNIT_CMP,
    SCH_UNIT_CTX,
    SCH_UNIT_QM,
    SCH_UNIT_MEM,
    SCH_UNIT_FAU
  };
  wire [SCH_ERR_CODE_W*ERR_SOURCES-1:0] err_code = {
    sch_cpl_reg_err_code,
    sch_mov_reg_err_code,
    sch_bfs_reg_err_code,
    sch_cmp_reg_err_code,
    sch_ctx_reg_err_code,
    sch_qm_reg_err_code,
    sch_mem_reg_err_code,
    sch_fau_reg_err_code
  };
  wire [SCH_ERR_INFO_W*ERR_SOURCES-1:0] err_info = {
    sch_cpl_reg_err_info,
    sch_mov_reg_err_info,
    sch_bfs_reg_err_info,
    sch_cmp_reg_err_info,
    sch_ctx_reg_err_info,
    sch_qm_reg_err_info,
    sch_mem_reg_err_info,
    sch_fau_reg_err_info
  };

  sch_reg_errlog #(
      .SOURCES(ERR_SOURCES)
  ) u_errlog (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sch_reg_err_valid       (err_valid),
      .sch_reg_err_unit        (err_unit),
      .sch_reg_err_code        (err_code),
      .sch_reg_err_info        (err_info),
      .sch_reg_errlog_pop      (errlog_pop),
      .sch_reg_errlog_ovf_clear(errlog_ovf_clear),
      .sch_reg_errlog_count    (errlog_count),
      .sch_reg_errlog_info     (errlog_info),
      .sch_reg_errlog_code     (errlog_code),
      .sch_reg_errlog_unit     (errlog_unit),
      .sch_reg_errlog_overflow (errlog_overflow)
  );

  // Inputs without a use in this unit
  wire unused_ok = ^{s_axil_awprot, s_axil_arprot, sch_cpl_reg_stat_stash, stat_fifo_count};

endmodule
