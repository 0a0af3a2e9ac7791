// Far-atomic unit
module sch_fau #(
    parameter integer LINES         = 256,
    parameter integer SET_WAYS      = 8,
    parameter integer LCT_ENTRIES   = 128,
    parameter integer HOST_RESERVE  = 16,
    parameter integer FAR_TAGS      = 64,
    parameter integer HOST_SLOTS    = 32,
    parameter integer RIDS          = 160,
    parameter integer ENG_RSP_BEATS = 128,
    parameter integer MOVE_SLOTS    = 8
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
    sch_fau_mem_rd_valid,
    sch_mem_fau_rd_ready,
    sch_fau_mem_rd_addr,
    sch_fau_mem_rd_tag,
    sch_mem_fau_rdrsp_valid,
    sch_fau_mem_rdrsp_ready,
    sch_mem_fau_rdrsp_tag,
    sch_mem_fau_rdrsp_data,
    sch_mem_fau_rdrsp_err,
    sch_fau_mem_wr_valid,
    sch_mem_fau_wr_ready,
    sch_fau_mem_wr_addr,
    sch_fau_mem_wr_data,
    sch_fau_mem_wr_strb,
    sch_fau_mem_wr_tag,
    sch_mem_fau_wrrsp_valid,
    sch_fau_mem_wrrsp_ready,
    sch_mem_fau_wrrsp_tag,
    sch_mem_fau_wrrsp_err,
    sch_reg_fau_ecc_inject,
    sch_reg_fau_queue_busy,
    sch_reg_q_sqbase,
    sch_reg_q_cqbase,
    sch_reg_q_sqlog2,
    sch_reg_q_cqlog2,
    sch_reg_fau_table_busy,
    sch_reg_fau_stash_base,
    sch_reg_mov_logbase,
    sch_fau_reg_ecc_corr,
    sch_fau_reg_ecc_uncorr,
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
    sch_bfs_fau_req_valid,
    sch_fau_bfs_req_ready,
    sch_bfs_fau_req_op,
    sch_bfs_fau_req_tag,
    sch_bfs_fau_req_table,
    sch_bfs_fau_req_line0,
    sch_bfs_fau_req_line1,
    sch_bfs_fau_req_slot0,
    sch_bfs_fau_req_slot1,
    sch_bfs_fau_req_wide,
    sch_bfs_fau_req_cmp,
    sch_bfs_fau_req_new,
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
    sch_fau_ctx_rsp_valid,
    sch_ctx_fau_rsp_ready,
    sch_fau_ctx_rsp_tag,
    sch_fau_ctx_rsp_status,
    sch_fau_ctx_rsp_applied,
    sch_fau_ctx_rsp_last,
    sch_fau_ctx_rsp_data,
    sch_fau_cmp_rsp_valid,
    sch_cmp_fau_rsp_ready,
    sch_fau_cmp_rsp_tag,
    sch_fau_cmp_rsp_status,
    sch_fau_cmp_rsp_applied,
    sch_fau_cmp_rsp_last,
    sch_fau_cmp_rsp_data,
    sch_fau_bfs_rsp_valid,
    sch_bfs_fau_rsp_ready,
    sch_fau_bfs_rsp_tag,
    sch_fau_bfs_rsp_status,
    sch_fau_bfs_rsp_applied,
    sch_fau_bfs_rsp_last,
    sch_fau_bfs_rsp_data,
    sch_fau_mov_rsp_valid,
    sch_mov_fau_rsp_ready,
    sch_fau_mov_rsp_tag,
    sch_fau_mov_rsp_status,
    sch_fau_mov_rsp_applied,
    sch_fau_mov_rsp_last,
    sch_fau_mov_rsp_data,
    sch_reg_fau_mnt_valid,
    sch_fau_reg_mnt_ready,
    sch_reg_fau_mnt_op,
    sch_reg_fau_mnt_base,
    sch_reg_fau_mnt_mask,
    sch_reg_fau_mnt_base1,
    sch_reg_fau_mnt_mask1,
    sch_fau_reg_mnt_done,
    sch_fau_reg_mnt_lost,
    sch_fau_reg_err_valid,
    sch_fau_reg_err_code,
    sch_fau_reg_err_info
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"
  `include "sch_fau_dp_defs.vh"

  localparam integer AXLEN_W = 8;
  localparam integer WAY_W = $clog2(LINES);
  localparam integer SET_W = $clog2(LINES / SET_WAYS);
  localparam integer RQID_W = $clog2(RIDS);
  localparam integer FAR_TAG_W = $clog2(FAR_TAGS);
  localparam integer MOVE_ID_W = $clog2(MOVE_SLOTS);

  // Parameter checks
  generate
    if ((LINES < 8) || (LINES > 256) || ((LINES & (LINES - 1)) != 0)) begin : bad_lines
      $error("sch_fau: LINES must be a power of two from 8 to 256");
    end
    if ((SET_WAYS < 2) || (SET_WAYS > 8) || ((SET_WAYS & (SET_WAYS - 1)) != 0) ||
        (SET_WAYS > LINES / 2)) begin : bad_set_ways
      $error("sch_fau: SET_WAYS must be 2, 4 or 8 and at most LINES / 2");
    end
    if ((HOST_RESERVE < 1) || (LCT_ENTRIES < HOST_RESERVE + 2) || (LCT_ENTRIES > LINES))
    begin : bad_lct_entries
      $error("sch_fau: LCT_ENTRIES must lie from HOST_RESERVE + 2 to LINES, HOST_RESERVE from 1");
    end
    if ((FAR_TAGS < 2) || (FAR_TAGS > 256) || ((FAR_TAGS & (FAR_TAGS - 1)) != 0)) begin : bad_far_tags
      $error("sch_fau: FAR_TAGS must be a power of two from 2 to 256");
    end
    if ((HOST_SLOTS < 2) || (HOST_SLOTS > 256) || ((HOST_SLOTS & (HOST_SLOTS - 1)) != 0))
    begin : bad_host_slots
      $error("sch_fau: HOST_SLOTS must be a power of two from 2 to 256");
    end
    if ((RIDS < 4) || (RIDS > 1024)) begin : bad_rids
      $error("sch_fau: RIDS must lie from 4 to 1024");
    end
    if ((ENG_RSP_BEATS < 4) || (ENG_RSP_BEATS > 256) ||
        ((ENG_RSP_BEATS & (ENG_RSP_BEATS - 1)) != 0)) begin : bad_eng_rsp_beats
      $error("sch_fau: ENG_RSP_BEATS must be a power of two from 4 to 256");
    end
    if ((MOVE_SLOTS < 2) || (MOVE_SLOTS > 8) || ((MOVE_SLOTS & (MOVE_SLOTS - 1)) != 0))
    begin : bad_move_slots
      $error("sch_fau: MOVE_SLOTS must be 2, 4 or 8");
    end
  endgenerate

  input wire clk;
  input wire rst_n;
  input wire [SCH_HOST_ID_W-1:0] s_axi_awid;
  input wire [SCH_ADDR_W-1:0] s_axi_awaddr;
  input wire [AXLEN_W-1:0] s_axi_awlen;
  input wire [2:0] s_axi_awsize;
  input wire [1:0] s_axi_awburst;
  input wire s_axi_awvalid;
  output wire s_axi_awready;
  input wire [SCH_DATA_W-1:0] s_axi_wdata;
  input wire [SCH_STRB_W-1:0] s_axi_wstrb;
  input wire s_axi_wlast;
  input wire s_axi_wvalid;
  output wire s_axi_wready;
  output wire [SCH_HOST_ID_W-1:0] s_axi_bid;
  output wire [1:0] s_axi_bresp;
  output wire s_axi_bvalid;
  input wire s_axi_bready;
  input wire [SCH_HOST_ID_W-1:0] s_axi_arid;
  input wire [SCH_ADDR_W-1:0] s_axi_araddr;
  input wire [AXLEN_W-1:0] s_axi_arlen;
  input wire [2:0] s_axi_arsize;
  input wire [1:0] s_axi_arburst;
  input wire s_axi_arvalid;
  output wire s_axi_arready;
  output wire [SCH_HOST_ID_W-1:0] s_axi_rid;
  output wire [SCH_DATA_W-1:0] s_axi_rdata;
  output wire [1:0] s_axi_rresp;
  output wire s_axi_rlast;
  output wire s_axi_ruser;
  output wire s_axi_rvalid;
  input wire s_axi_rready;
  input wire far_req_valid;
  output wire far_req_ready;
  input wire [FAR_TAG_W-1:0] far_req_tag;
  input wire [SCH_FAR_OP_W-1:0] far_req_op;
  input wire [SCH_ADDR_W-1:0] far_req_addr0;
  input wire [SCH_ADDR_W-1:0] far_req_addr1;
  input wire [SCH_SLOTDATA_W-1:0] far_req_cmp;
  input wire [SCH_SLOTDATA_W-1:0] far_req_swp;
  output wire far_rsp_valid;
  input wire far_rsp_ready;
  output wire [FAR_TAG_W-1:0] far_rsp_tag;
  output wire [SCH_FST_W-1:0] far_rsp_status;
  output wire far_rsp_applied;
  output wire far_rsp_last;
  output wire [SCH_DATA_W-1:0] far_rsp_data;
  output wire sch_fau_mem_rd_valid;
  input wire sch_mem_fau_rd_ready;
  output wire [SCH_LINE_W-1:0] sch_fau_mem_rd_addr;
  output wire [SCH_MEM_TAG_W-1:0] sch_fau_mem_rd_tag;
  input wire sch_mem_fau_rdrsp_valid;
  output wire sch_fau_mem_rdrsp_ready;
  input wire [SCH_MEM_TAG_W-1:0] sch_mem_fau_rdrsp_tag;
  input wire [SCH_DATA_W-1:0] sch_mem_fau_rdrsp_data;
  input wire [SCH_MEM_ERR_W-1:0] sch_mem_fau_rdrsp_err;
  output wire sch_fau_mem_wr_valid;
  input wire sch_mem_fau_wr_ready;
  output wire [SCH_LINE_W-1:0] sch_fau_mem_wr_addr;
  output wire [SCH_DATA_W-1:0] sch_fau_mem_wr_data;
  output wire [SCH_STRB_W-1:0] sch_fau_mem_wr_strb;
  output wire [SCH_MEM_TAG_W-1:0] sch_fau_mem_wr_tag;
  input wire sch_mem_fau_wrrsp_valid;
  output wire sch_fau_mem_wrrsp_ready;
  input wire [SCH_MEM_TAG_W-1:0] sch_mem_fau_wrrsp_tag;
  input wire [SCH_MEM_ERR_W-1:0] sch_mem_fau_wrrsp_err;
  input wire [1:0] sch_reg_fau_ecc_inject;
  input wire [SCH_QUEUES-1:0] sch_reg_fau_queue_busy;
  input wire [SCH_QUEUES*SCH_LINE_W-1:0] sch_reg_q_sqbase;
  input wire [SCH_QUEUES*SCH_LINE_W-1:0] sch_reg_q_cqbase;
  input wire [SCH_QUEUES*SCH_QLOG2_W-1:0] sch_reg_q_sqlog2;
  input wire [SCH_QUEUES*SCH_QLOG2_W-1:0] sch_reg_q_cqlog2;
  input wire [SCH_TABLES-1:0] sch_reg_fau_table_busy;
  input wire [SCH_TABLES*SCH_STASH_BASE_W-1:0] sch_reg_fau_stash_base;
  input wire [SCH_LINE_W-1:0] sch_reg_mov_logbase;
  output wire sch_fau_reg_ecc_corr;
  output wire sch_fau_reg_ecc_uncorr;
  input wire sch_ctx_fau_req_valid;
  output wire sch_fau_ctx_req_ready;
  input wire [SCH_EOP_W-1:0] sch_ctx_fau_req_op;
  input wire [SCH_ETAG_W-1:0] sch_ctx_fau_req_tag;
  input wire [SCH_TABLE_W-1:0] sch_ctx_fau_req_table;
  input wire [SCH_LINE_W-1:0] sch_ctx_fau_req_line0;
  input wire [SCH_LINE_W-1:0] sch_ctx_fau_req_line1;
  input wire [SCH_SLOT_IDX_W-1:0] sch_ctx_fau_req_slot0;
  input wire [SCH_SLOT_IDX_W-1:0] sch_ctx_fau_req_slot1;
  input wire sch_ctx_fau_req_wide;
  input wire [SCH_SLOTDATA_W-1:0] sch_ctx_fau_req_cmp;
  input wire [SCH_SLOTDATA_W-1:0] sch_ctx_fau_req_new;
  input wire sch_bfs_fau_req_valid;
  output wire sch_fau_bfs_req_ready;
  input wire [SCH_EOP_W-1:0] sch_bfs_fau_req_op;
  input wire [SCH_ETAG_W-1:0] sch_bfs_fau_req_tag;
  input wire [SCH_TABLE_W-1:0] sch_bfs_fau_req_table;
  input wire [SCH_LINE_W-1:0] sch_bfs_fau_req_line0;
  input wire [SCH_LINE_W-1:0] sch_bfs_fau_req_line1;
  input wire [SCH_SLOT_IDX_W-1:0] sch_bfs_fau_req_slot0;
  input wire [SCH_SLOT_IDX_W-1:0] sch_bfs_fau_req_slot1;
  input wire sch_bfs_fau_req_wide;
  input wire [SCH_SLOTDATA_W-1:0] sch_bfs_fau_req_cmp;
  input wire [SCH_SLOTDATA_W-1:0] sch_bfs_fau_req_new;
  input wire sch_mov_fau_req_valid;
  output wire sch_fau_mov_req_ready;
  input wire [SCH_EOP_W-1:0] sch_mov_fau_req_op;
  input wire [SCH_ETAG_W-1:0] sch_mov_fau_req_tag;
  input wire [SCH_TABLE_W-1:0] sch_mov_fau_req_table;
  input wire [SCH_LINE_W-1:0] sch_mov_fau_req_line0;
  input wire [SCH_LINE_W-1:0] sch_mov_fau_req_line1;
  input wire [SCH_SLOT_IDX_W-1:0] sch_mov_fau_req_slot0;
  input wire [SCH_SLOT_IDX_W-1:0] sch_mov_fau_req_slot1;
  input wire sch_mov_fau_req_wide;
  input wire [SCH_SLOTDATA_W-1:0] sch_mov_fau_req_cmp;
  input wire [SCH_SLOTDATA_W-1:0] sch_mov_fau_req_new;
  output wire sch_fau_ctx_rsp_valid;
  input wire sch_ctx_fau_rsp_ready;
  output wire [SCH_ETAG_W-1:0] sch_fau_ctx_rsp_tag;
  output wire [SCH_FST_W-1:0] sch_fau_ctx_rsp_status;
  output wire sch_fau_ctx_rsp_applied;
  output wire sch_fau_ctx_rsp_last;
  output wire [SCH_DATA_W-1:0] sch_fau_ctx_rsp_data;
  output wire sch_fau_cmp_rsp_valid;
  input wire sch_cmp_fau_rsp_ready;
  output wire [SCH_ETAG_W-1:0] sch_fau_cmp_rsp_tag;
  output wire [SCH_FST_W-1:0] sch_fau_cmp_rsp_status;
  output wire sch_fau_cmp_rsp_applied;
  output wire sch_fau_cmp_rsp_last;
  output wire [SCH_DATA_W-1:0] sch_fau_cmp_rsp_data;
  output wire sch_fau_bfs_rsp_valid;
  input wire sch_bfs_fau_rsp_ready;
  output wire [SCH_ETAG_W-1:0] sch_fau_bfs_rsp_tag;
  output wire [SCH_FST_W-1:0] sch_fau_bfs_rsp_status;
  output wire sch_fau_bfs_rsp_applied;
  output wire sch_fau_bfs_rsp_last;
  output wire [SCH_DATA_W-1:0] sch_fau_bfs_rsp_data;
  output wire sch_fau_mov_rsp_valid;
  input wire sch_mov_fau_rsp_ready;
  output wire [SCH_ETAG_W-1:0] sch_fau_mov_rsp_tag;
  output wire [SCH_FST_W-1:0] sch_fau_mov_rsp_status;
  output wire sch_fau_mov_rsp_applied;
  output wire sch_fau_mov_rsp_last;
  output wire [SCH_DATA_W-1:0] sch_fau_mov_rsp_data;
  input wire sch_reg_fau_mnt_valid;
  output wire sch_fau_reg_mnt_ready;
  input wire [SCH_MNT_OP_W-1:0] sch_reg_fau_mnt_op;
  input wire [SCH_LINE_W-1:0] sch_reg_fau_mnt_base;
  input wire [SCH_LINE_W-1:0] sch_reg_fau_mnt_mask;
  input wire [SCH_LINE_W-1:0] sch_reg_fau_mnt_base1;
  input wire [SCH_LINE_W-1:0] sch_reg_fau_mnt_mask1;
  output wire sch_fau_reg_mnt_done;
  output wire sch_fau_reg_mnt_lost;
  output wire sch_fau_reg_err_valid;
  output wire [SCH_ERR_CODE_W-1:0] sch_fau_reg_err_code;
  output wire [SCH_ERR_INFO_W-1:0] sch_fau_reg_err_info;

  // Internal streams
  wire sch_fau_host_ureq_valid;
  wire [1:0] sch_fau_host_ureq_src;
  wire [SCH_FAU_RID_W-1:0] sch_fau_host_ureq_rid;
  wire [SCH_UOP_W-1:0] sch_fau_host_ureq_op;
  wire [SCH_LINE_W-1:0] sch_fau_host_ureq_line0;
  wire [SCH_LINE_W-1:0] sch_fau_host_ureq_line1;
  wire sch_fau_host_ureq_pair;
  wire [2:0] sch_fau_host_ureq_off0;
  wire [2:0] sch_fau_host_ureq_off1;
  wire sch_fau_host_ureq_wide;
  wire [SCH_SLOTDATA_W-1:0] sch_fau_host_ureq_opa;
  wire [SCH_SLOTDATA_W-1:0] sch_fau_host_ureq_opb;
  wire [SCH_DATA_W-1:0] sch_fau_host_ureq_wdata;
  wire [SCH_STRB_W-1:0] sch_fau_host_ureq_wstrb;
  wire sch_fau_host_ureq_full;
  wire sch_fau_host_ursp_ready;
  wire sch_fau_far_ureq_valid;
  wire [1:0] sch_fau_far_ureq_src;
  wire [SCH_FAU_RID_W-1:0] sch_fau_far_ureq_rid;
  wire [SCH_UOP_W-1:0] sch_fau_far_ureq_op;
  wire [SCH_LINE_W-1:0] sch_fau_far_ureq_line0;
  wire [SCH_LINE_W-1:0] sch_fau_far_ureq_line1;
  wire sch_fau_far_ureq_pair;
  wire [2:0] sch_fau_far_ureq_off0;
  wire [2:0] sch_fau_far_ureq_off1;
  wire sch_fau_far_ureq_wide;
  wire [SCH_SLOTDATA_W-1:0] sch_fau_far_ureq_opa;
  wire [SCH_SLOTDATA_W-1:0] sch_fau_far_ureq_opb;
  wire [SCH_DATA_W-1:0] sch_fau_far_ureq_wdata;
  wire [SCH_STRB_W-1:0] sch_fau_far_ureq_wstrb;
  wire sch_fau_far_ureq_full;
  wire sch_fau_far_ursp_ready;
  wire sch_fau_eng_ureq_valid;
  wire [1:0] sch_fau_eng_ureq_src;
  wire [SCH_FAU_RID_W-1:0] sch_fau_eng_ureq_rid;
  wire [SCH_UOP_W-1:0] sch_fau_eng_ureq_op;
  wire [SCH_LINE_W-1:0] sch_fau_eng_ureq_line0;
  wire [SCH_LINE_W-1:0] sch_fau_eng_ureq_line1;
  wire sch_fau_eng_ureq_pair;
  wire [2:0] sch_fau_eng_ureq_off0;
  wire [2:0] sch_fau_eng_ureq_off1;
  wire sch_fau_eng_ureq_wide;
  wire [SCH_SLOTDATA_W-1:0] sch_fau_eng_ureq_opa;
  wire [SCH_SLOTDATA_W-1:0] sch_fau_eng_ureq_opb;
  wire [SCH_DATA_W-1:0] sch_fau_eng_ureq_wdata;
  wire [SCH_STRB_W-1:0] sch_fau_eng_ureq_wstrb;
  wire sch_fau_eng_ureq_full;
  wire sch_fau_eng_ursp_ready;
  wire sch_fau_alloc_host_ready;
  wire sch_fau_alloc_far_ready;
  wire sch_fau_alloc_eng_ready;
  wire sch_fau_alloc_valid;
  wire [RQID_W-1:0] sch_fau_alloc_rqid;
  wire sch_fau_alloc_pair;
  wire sch_fau_alloc_move;
  wire sch_fau_alloc_full;
  wire [WAY_W-1:0] sch_fau_alloc_way0;
  wire [WAY_W-1:0] sch_fau_alloc_way1;
  wire sch_fau_alloc_hit0;
  wire sch_fau_alloc_hit1;
  wire sch_fau_alloc_new0;
  wire sch_fau_alloc_new1;
  wire [SCH_LINE_W-1:0] sch_fau_alloc_line0;
  wire [SCH_LINE_W-1:0] sch_fau_alloc_line1;
  wire [1:0] sch_fau_alloc_rs_src;
  wire [SCH_FAU_RID_W-1:0] sch_fau_alloc_rs_rid;
  wire [SCH_UOP_W-1:0] sch_fau_alloc_rs_op;
  wire [SCH_LINE_W-1:0] sch_fau_alloc_rs_line0;
  wire [SCH_LINE_W-1:0] sch_fau_alloc_rs_line1;
  wire sch_fau_alloc_rs_pair;
  wire [2:0] sch_fau_alloc_rs_off0;
  wire [2:0] sch_fau_alloc_rs_off1;
  wire sch_fau_alloc_rs_wide;
  wire [SCH_SLOTDATA_W-1:0] sch_fau_alloc_rs_opa;
  wire [SCH_SLOTDATA_W-1:0] sch_fau_alloc_rs_opb;
  wire [SCH_DATA_W-1:0] sch_fau_alloc_rs_wdata;
  wire [SCH_STRB_W-1:0] sch_fau_alloc_rs_wstrb;
  wire [SCH_LINE_W-1:0] sch_fau_alloc_tag_line;

  // Allocation lookup stages
  wire sch_fau_a1_valid;
  wire sch_fau_a1_sweep;
  wire [1:0] sch_fau_a1_src;
  wire [SCH_FAU_WAIT_SLOT_W-2:0] sch_fau_a1_slot;
  wire [RQID_W-1:0] sch_fau_a1_rqid;
  wire [SCH_UOP_W-1:0] sch_fau_a1_op;
  wire [SCH_LINE_W-1:0] sch_fau_a1_line0;
  wire [SCH_LINE_W-1:0] sch_fau_a1_line1;
  wire sch_fau_a1_pair;
  wire sch_fau_a1_full;
  wire sch_fau_a1_host;
  wire [SCH_LINE_W-1:0] sch_fau_a1_mask;
  wire sch_fau_a1_kill;
  wire sch_fau_a2_fail;
  wire sch_fau_a2_commit;
  wire [1:0] sch_fau_a2_src;
  wire [SCH_FAU_WAIT_SLOT_W-2:0] sch_fau_a2_slot;
  wire sch_fau_accept_fire;
  wire [SCH_FAU_WAIT_SLOT_W-1:0] sch_fau_accept_slot;
  wire sch_fau_alloc_sweep_ready;
  wire sch_fau_alloc_inval_busy;
  wire sch_fau_sched_rs_ren;
  wire [RQID_W-1:0] sch_fau_sched_rs_rqid;
  wire [WAY_W-1:0] sch_fau_sched_tag_way;
  wire [LINES-1:0] sch_fau_sched_busy;
  wire sch_fau_sched_issue_leave0_valid;
  wire [WAY_W-1:0] sch_fau_sched_issue_leave0_way;
  wire sch_fau_sched_issue_leave1_valid;
  wire [WAY_W-1:0] sch_fau_sched_issue_leave1_way;
  wire sch_fau_sched_release_leave0_valid;
  wire [WAY_W-1:0] sch_fau_sched_release_leave0_way;
  wire sch_fau_sched_release_leave1_valid;
  wire [WAY_W-1:0] sch_fau_sched_release_leave1_way;
  wire sch_fau_sched_rqfree0_valid;
  wire [RQID_W-1:0] sch_fau_sched_rqfree0_rqid;
  wire sch_fau_sched_rqfree1_valid;
  wire [RQID_W-1:0] sch_fau_sched_rqfree1_rqid;
  wire sch_fau_exec_valid;
  wire [RQID_W-1:0] sch_fau_exec_rqid;
  wire [1:0] sch_fau_exec_src;
  wire [SCH_FAU_RID_W-1:0] sch_fau_exec_rid;
  wire [SCH_UOP_W-1:0] sch_fau_exec_op;
  wire [SCH_LINE_W-1:0] sch_fau_exec_line0;
  wire [SCH_LINE_W-1:0] sch_fau_exec_line1;
  wire [WAY_W-1:0] sch_fau_exec_way0;
  wire [WAY_W-1:0] sch_fau_exec_way1;
  wire sch_fau_exec_pair;
  wire [2:0] sch_fau_exec_off0;
  wire [2:0] sch_fau_exec_off1;
  wire sch_fau_exec_wide;
  wire [SCH_SLOTDATA_W-1:0] sch_fau_exec_opa;
  wire [SCH_SLOTDATA_W-1:0] sch_fau_exec_opb;
  wire [SCH_DATA_W-1:0] sch_fau_exec_wdata;
  wire [SCH_STRB_W-1:0] sch_fau_exec_wstrb;
  wire [SCH_MEM_ERR_W-1:0] sch_fau_exec_err;
  wire [2*SCH_MEM_ERR_W-1:0] sch_fau_exec_line_err;
  wire sch_fau_fill_valid;
  wire [WAY_W-1:0] sch_fau_fill_way;
  wire [SCH_DATA_W-1:0] sch_fau_fill_data;
  wire sch_fau_sched_flush_busy;
  wire sch_fau_dp_exec_ready;
  wire sch_fau_dp_fill_ready;
  wire sch_fau_dp_fill_done_valid;
  wire [WAY_W-1:0] sch_fau_dp_fill_done_way;
  wire sch_fau_dp_wrpost_valid;
  wire [WAY_W-1:0] sch_fau_dp_wrpost_way;
  wire sch_fau_dp_wrack_valid;
  wire [WAY_W-1:0] sch_fau_dp_wrack_way;
  wire sch_fau_dp_wrack_err;
  wire sch_fau_dp_release_valid;
  wire [RQID_W-1:0] sch_fau_dp_release_rqid;
  wire sch_fau_ursp_valid;
  wire [1:0] sch_fau_ursp_src;
  wire [SCH_FAU_RID_W-1:0] sch_fau_ursp_rid;
  wire [SCH_FST_W-1:0] sch_fau_ursp_status;
  wire sch_fau_ursp_applied;
  wire sch_fau_ursp_last;
  wire [SCH_DATA_W-1:0] sch_fau_ursp_data;
  wire sch_fau_maint_sweep_valid;
  wire [SET_W-1:0] sch_fau_maint_sweep_set;
  wire [SCH_LINE_W-1:0] sch_fau_maint_sweep_base;
  wire [SCH_LINE_W-1:0] sch_fau_maint_sweep_mask;
  wire sch_fau_maint_flush_start;
  wire sch_fau_maint_epoch;
  wire sch_fau_host_prior_open;
  wire sch_fau_far_prior_open;
  wire sch_fau_host_err_valid;
  wire [SCH_ERR_CODE_W-1:0] sch_fau_host_err_code;
  wire [SCH_ERR_INFO_W-1:0] sch_fau_host_err_info;
  wire sch_fau_host_err_ready;
  wire sch_fau_far_err_valid;
  wire [SCH_ERR_CODE_W-1:0] sch_fau_far_err_code;
  wire [SCH_ERR_INFO_W-1:0] sch_fau_far_err_info;
  wire sch_fau_far_err_ready;
  wire sch_fau_sched_err_valid;
  wire [SCH_ERR_CODE_W-1:0] sch_fau_sched_err_code;
  wire [SCH_ERR_INFO_W-1:0] sch_fau_sched_err_info;
  wire sch_fau_sched_err_ready;
  wire sch_fau_sched_log_busy;
  wire sch_fau_dp_err_valid;
  wire [SCH_ERR_CODE_W-1:0] sch_fau_dp_err_code;
  wire [SCH_ERR_INFO_W-1:0] sch_fau_dp_err_info;

  // Host AXI4 slave
  sch_fau_host #(
      .HOST_SLOTS(HOST_SLOTS)
  ) u_host (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_ruser(s_axi_ruser),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .sch_reg_fau_queue_busy(sch_reg_fau_queue_busy),
      .sch_reg_q_sqbase(sch_reg_q_sqbase),
      .sch_reg_q_cqbase(sch_reg_q_cqbase),
      .sch_reg_q_sqlog2(sch_reg_q_sqlog2),
      .sch_reg_q_cqlog2(sch_reg_q_cqlog2),
      .sch_reg_fau_table_busy(sch_reg_fau_table_busy),
      .sch_reg_fau_stash_base(sch_reg_fau_stash_base),
      .sch_reg_mov_logbase(sch_reg_mov_logbase),
      .sch_fau_host_ureq_valid(sch_fau_host_ureq_valid),
      .sch_fau_host_ureq_src(sch_fau_host_ureq_src),
      .sch_fau_host_ureq_rid(sch_fau_host_ureq_rid),
      .sch_fau_host_ureq_op(sch_fau_host_ureq_op),
      .sch_fau_host_ureq_line0(sch_fau_host_ureq_line0),
      .sch_fau_host_ureq_line1(sch_fau_host_ureq_line1),
      .sch_fau_host_ureq_pair(sch_fau_host_ureq_pair),
      .sch_fau_host_ureq_off0(sch_fau_host_ureq_off0),
      .sch_fau_host_ureq_off1(sch_fau_host_ureq_off1),
      .sch_fau_host_ureq_wide(sch_fau_host_ureq_wide),
      .sch_fau_host_ureq_opa(sch_fau_host_ureq_opa),
      .sch_fau_host_ureq_opb(sch_fau_host_ureq_opb),
      .sch_fau_host_ureq_wdata(sch_fau_host_ureq_wdata),
      .sch_fau_host_ureq_wstrb(sch_fau_host_ureq_wstrb),
      .sch_fau_host_ureq_full(sch_fau_host_ureq_full),
      .sch_fau_alloc_host_ready(sch_fau_alloc_host_ready),
      .sch_fau_ursp_valid(sch_fau_ursp_valid),
      .sch_fau_ursp_src(sch_fau_ursp_src),
      .sch_fau_ursp_rid(sch_fau_ursp_rid),
      .sch_fau_ursp_status(sch_fau_ursp_status),
      .sch_fau_ursp_applied(sch_fau_ursp_applied),
      .sch_fau_ursp_last(sch_fau_ursp_last),
      .sch_fau_ursp_data(sch_fau_ursp_data),
      .sch_fau_host_ursp_ready(sch_fau_host_ursp_ready),
      .sch_fau_host_err_valid(sch_fau_host_err_valid),
      .sch_fau_host_err_code(sch_fau_host_err_code),
      .sch_fau_host_err_info(sch_fau_host_err_info),
      .sch_fau_host_err_ready(sch_fau_host_err_ready),
      .sch_fau_maint_epoch(sch_fau_maint_epoch),
      .sch_fau_host_prior_open(sch_fau_host_prior_open)
  );

  // Far-atomic channel
  sch_fau_far #(
      .FAR_TAGS(FAR_TAGS)
  ) u_far (
      .clk(clk),
      .rst_n(rst_n),
      .far_req_valid(far_req_valid),
      .far_req_ready(far_req_ready),
      .far_req_tag(far_req_tag),
      .far_req_op(far_req_op),
      .far_req_addr0(far_req_addr0),
      .far_req_addr1(far_req_addr1),
      .far_req_cmp(far_req_cmp),
      .far_req_swp(far_req_swp),
      .far_rsp_valid(far_rsp_valid),
      .far_rsp_ready(far_rsp_ready),
      .far_rsp_tag(far_rsp_tag),
      .far_rsp_status(far_rsp_status),
      .far_rsp_applied(far_rsp_applied),
      .far_rsp_last(far_rsp_last),
      .far_rsp_data(far_rsp_data),
      .sch_reg_fau_queue_busy(sch_reg_fau_queue_busy),
      .sch_reg_q_sqbase(sch_reg_q_sqbase),
      .sch_reg_q_cqbase(sch_reg_q_cqbase),
      .sch_reg_q_sqlog2(sch_reg_q_sqlog2),
      .sch_reg_q_cqlog2(sch_reg_q_cqlog2),
      .sch_reg_fau_table_busy(sch_reg_fau_table_busy),
      .sch_reg_fau_stash_base(sch_reg_fau_stash_base),
      .sch_reg_mov_logbase(sch_reg_mov_logbase),
      .sch_fau_far_ureq_valid(sch_fau_far_ureq_valid),
      .sch_fau_far_ureq_src(sch_fau_far_ureq_src),
      .sch_fau_far_ureq_rid(sch_fau_far_ureq_rid),
      .sch_fau_far_ureq_op(sch_fau_far_ureq_op),
      .sch_fau_far_ureq_line0(sch_fau_far_ureq_line0),
      .sch_fau_far_ureq_line1(sch_fau_far_ureq_line1),
      .sch_fau_far_ureq_pair(sch_fau_far_ureq_pair),
      .sch_fau_far_ureq_off0(sch_fau_far_ureq_off0),
      .sch_fau_far_ureq_off1(sch_fau_far_ureq_off1),
      .sch_fau_far_ureq_wide(sch_fau_far_ureq_wide),
      .sch_fau_far_ureq_opa(sch_fau_far_ureq_opa),
      .sch_fau_far_ureq_opb(sch_fau_far_ureq_opb),
      .sch_fau_far_ureq_wdata(sch_fau_far_ureq_wdata),
      .sch_fau_far_ureq_wstrb(sch_fau_far_ureq_wstrb),
      .sch_fau_far_ureq_full(sch_fau_far_ureq_full),
      .sch_fau_alloc_far_ready(sch_fau_alloc_far_ready),
      .sch_fau_ursp_valid(sch_fau_ursp_valid),
      .sch_fau_ursp_src(sch_fau_ursp_src),
      .sch_fau_ursp_rid(sch_fau_ursp_rid),
      .sch_fau_ursp_status(sch_fau_ursp_status),
      .sch_fau_ursp_applied(sch_fau_ursp_applied),
      .sch_fau_ursp_last(sch_fau_ursp_last),
      .sch_fau_ursp_data(sch_fau_ursp_data),
      .sch_fau_far_ursp_ready(sch_fau_far_ursp_ready),
      .sch_fau_far_err_valid(sch_fau_far_err_valid),
      .sch_fau_far_err_code(sch_fau_far_err_code),
      .sch_fau_far_err_info(sch_fau_far_err_info),
      .sch_fau_far_err_ready(sch_fau_far_err_ready),
      .sch_fau_maint_epoch(sch_fau_maint_epoch),
      .sch_fau_far_prior_open(sch_fau_far_prior_open)
  );

  // Engine requests and responses
  sch_fau_eng #(
      .ENG_RSP_BEATS(ENG_RSP_BEATS)
  ) u_eng (
      .clk(clk),
      .rst_n(rst_n),
      .sch_ctx_fau_req_valid(sch_ctx_fau_req_valid),
      .sch_fau_ctx_req_ready(sch_fau_ctx_req_ready),
      .sch_ctx_fau_req_op(sch_ctx_fau_req_op),
      .sch_ctx_fau_req_tag(sch_ctx_fau_req_tag),
      .sch_ctx_fau_req_table(sch_ctx_fau_req_table),
      .sch_ctx_fau_req_line0(sch_ctx_fau_req_line0),
      .sch_ctx_fau_req_line1(sch_ctx_fau_req_line1),
      .sch_ctx_fau_req_slot0(sch_ctx_fau_req_slot0),
      .sch_ctx_fau_req_slot1(sch_ctx_fau_req_slot1),
      .sch_ctx_fau_req_wide(sch_ctx_fau_req_wide),
      .sch_ctx_fau_req_cmp(sch_ctx_fau_req_cmp),
      .sch_ctx_fau_req_new(sch_ctx_fau_req_new),
      .sch_bfs_fau_req_valid(sch_bfs_fau_req_valid),
      .sch_fau_bfs_req_ready(sch_fau_bfs_req_ready),
      .sch_bfs_fau_req_op(sch_bfs_fau_req_op),
      .sch_bfs_fau_req_tag(sch_bfs_fau_req_tag),
      .sch_bfs_fau_req_table(sch_bfs_fau_req_table),
      .sch_bfs_fau_req_line0(sch_bfs_fau_req_line0),
      .sch_bfs_fau_req_line1(sch_bfs_fau_req_line1),
      .sch_bfs_fau_req_slot0(sch_bfs_fau_req_slot0),
      .sch_bfs_fau_req_slot1(sch_bfs_fau_req_slot1),
      .sch_bfs_fau_req_wide(sch_bfs_fau_req_wide),
      .sch_bfs_fau_req_cmp(sch_bfs_fau_req_cmp),
      .sch_bfs_fau_req_new(sch_bfs_fau_req_new),
      .sch_mov_fau_req_valid(sch_mov_fau_req_valid),
      .sch_fau_mov_req_ready(sch_fau_mov_req_ready),
      .sch_mov_fau_req_op(sch_mov_fau_req_op),
      .sch_mov_fau_req_tag(sch_mov_fau_req_tag),
      .sch_mov_fau_req_table(sch_mov_fau_req_table),
      .sch_mov_fau_req_line0(sch_mov_fau_req_line0),
      .sch_mov_fau_req_line1(sch_mov_fau_req_line1),
      .sch_mov_fau_req_slot0(sch_mov_fau_req_slot0),
      .sch_mov_fau_req_slot1(sch_mov_fau_req_slot1),
      .sch_mov_fau_req_wide(sch_mov_fau_req_wide),
      .sch_mov_fau_req_cmp(sch_mov_fau_req_cmp),
      .sch_mov_fau_req_new(sch_mov_fau_req_new),
      .sch_fau_ctx_rsp_valid(sch_fau_ctx_rsp_valid),
      .sch_ctx_fau_rsp_ready(sch_ctx_fau_rsp_ready),
      .sch_fau_ctx_rsp_tag(sch_fau_ctx_rsp_tag),
      .sch_fau_ctx_rsp_status(sch_fau_ctx_rsp_status),
      .sch_fau_ctx_rsp_applied(sch_fau_ctx_rsp_applied),
      .sch_fau_ctx_rsp_last(sch_fau_ctx_rsp_last),
      .sch_fau_ctx_rsp_data(sch_fau_ctx_rsp_data),
      .sch_fau_cmp_rsp_valid(sch_fau_cmp_rsp_valid),
      .sch_cmp_fau_rsp_ready(sch_cmp_fau_rsp_ready),
      .sch_fau_cmp_rsp_tag(sch_fau_cmp_rsp_tag),
      .sch_fau_cmp_rsp_status(sch_fau_cmp_rsp_status),
      .sch_fau_cmp_rsp_applied(sch_fau_cmp_rsp_applied),
      .sch_fau_cmp_rsp_last(sch_fau_cmp_rsp_last),
      .sch_fau_cmp_rsp_data(sch_fau_cmp_rsp_data),
      .sch_fau_bfs_rsp_valid(sch_fau_bfs_rsp_valid),
      .sch_bfs_fau_rsp_ready(sch_bfs_fau_rsp_ready),
      .sch_fau_bfs_rsp_tag(sch_fau_bfs_rsp_tag),
      .sch_fau_bfs_rsp_status(sch_fau_bfs_rsp_status),
      .sch_fau_bfs_rsp_applied(sch_fau_bfs_rsp_applied),
      .sch_fau_bfs_rsp_last(sch_fau_bfs_rsp_last),
      .sch_fau_bfs_rsp_data(sch_fau_bfs_rsp_data),
      .sch_fau_mov_rsp_valid(sch_fau_mov_rsp_valid),
      .sch_mov_fau_rsp_ready(sch_mov_fau_rsp_ready),
      .sch_fau_mov_rsp_tag(sch_fau_mov_rsp_tag),
      .sch_fau_mov_rsp_status(sch_fau_mov_rsp_status),
      .sch_fau_mov_rsp_applied(sch_fau_mov_rsp_applied),
      .sch_fau_mov_rsp_last(sch_fau_mov_rsp_last),
      .sch_fau_mov_rsp_data(sch_fau_mov_rsp_data),
      .sch_fau_eng_ureq_valid(sch_fau_eng_ureq_valid),
      .sch_fau_eng_ureq_src(sch_fau_eng_ureq_src),
      .sch_fau_eng_ureq_rid(sch_fau_eng_ureq_rid),
      .sch_fau_eng_ureq_op(sch_fau_eng_ureq_op),
      .sch_fau_eng_ureq_line0(sch_fau_eng_ureq_line0),
      .sch_fau_eng_ureq_line1(sch_fau_eng_ureq_line1),
      .sch_fau_eng_ureq_pair(sch_fau_eng_ureq_pair),
      .sch_fau_eng_ureq_off0(sch_fau_eng_ureq_off0),
      .sch_fau_eng_ureq_off1(sch_fau_eng_ureq_off1),
      .sch_fau_eng_ureq_wide(sch_fau_eng_ureq_wide),
      .sch_fau_eng_ureq_opa(sch_fau_eng_ureq_opa),
      .sch_fau_eng_ureq_opb(sch_fau_eng_ureq_opb),
      .sch_fau_eng_ureq_wdata(sch_fau_eng_ureq_wdata),
      .sch_fau_eng_ureq_wstrb(sch_fau_eng_ureq_wstrb),
      .sch_fau_eng_ureq_full(sch_fau_eng_ureq_full),
      .sch_fau_alloc_eng_ready(sch_fau_alloc_eng_ready),
      .sch_fau_ursp_valid(sch_fau_ursp_valid),
      .sch_fau_ursp_src(sch_fau_ursp_src),
      .sch_fau_ursp_rid(sch_fau_ursp_rid),
      .sch_fau_ursp_status(sch_fau_ursp_status),
      .sch_fau_ursp_applied(sch_fau_ursp_applied),
      .sch_fau_ursp_last(sch_fau_ursp_last),
      .sch_fau_ursp_data(sch_fau_ursp_data),
      .sch_fau_eng_ursp_ready(sch_fau_eng_ursp_ready)
  );

  // Arrival and conflict table
  sch_fau_alloc_in #(
      .LINES   (LINES),
      .SET_WAYS(SET_WAYS),
      .RIDS    (RIDS)
  ) u_alloc_in (
      .clk(clk),
      .rst_n(rst_n),
      .sch_fau_host_ureq_valid(sch_fau_host_ureq_valid),
      .sch_fau_host_ureq_src(sch_fau_host_ureq_src),
      .sch_fau_host_ureq_rid(sch_fau_host_ureq_rid),
      .sch_fau_host_ureq_op(sch_fau_host_ureq_op),
      .sch_fau_host_ureq_line0(sch_fau_host_ureq_line0),
      .sch_fau_host_ureq_line1(sch_fau_host_ureq_line1),
      .sch_fau_host_ureq_pair(sch_fau_host_ureq_pair),
      .sch_fau_host_ureq_off0(sch_fau_host_ureq_off0),
      .sch_fau_host_ureq_off1(sch_fau_host_ureq_off1),
      .sch_fau_host_ureq_wide(sch_fau_host_ureq_wide),
      .sch_fau_host_ureq_opa(sch_fau_host_ureq_opa),
      .sch_fau_host_ureq_opb(sch_fau_host_ureq_opb),
      .sch_fau_host_ureq_wdata(sch_fau_host_ureq_wdata),
      .sch_fau_host_ureq_wstrb(sch_fau_host_ureq_wstrb),
      .sch_fau_host_ureq_full(sch_fau_host_ureq_full),
      .sch_fau_alloc_host_ready(sch_fau_alloc_host_ready),
      .sch_fau_far_ureq_valid(sch_fau_far_ureq_valid),
      .sch_fau_far_ureq_src(sch_fau_far_ureq_src),
      .sch_fau_far_ureq_rid(sch_fau_far_ureq_rid),
      .sch_fau_far_ureq_op(sch_fau_far_ureq_op),
      .sch_fau_far_ureq_line0(sch_fau_far_ureq_line0),
      .sch_fau_far_ureq_line1(sch_fau_far_ureq_line1),
      .sch_fau_far_ureq_pair(sch_fau_far_ureq_pair),
      .sch_fau_far_ureq_off0(sch_fau_far_ureq_off0),
      .sch_fau_far_ureq_off1(sch_fau_far_ureq_off1),
      .sch_fau_far_ureq_wide(sch_fau_far_ureq_wide),
      .sch_fau_far_ureq_opa(sch_fau_far_ureq_opa),
      .sch_fau_far_ureq_opb(sch_fau_far_ureq_opb),
      .sch_fau_far_ureq_wdata(sch_fau_far_ureq_wdata),
      .sch_fau_far_ureq_wstrb(sch_fau_far_ureq_wstrb),
      .sch_fau_far_ureq_full(sch_fau_far_ureq_full),
      .sch_fau_alloc_far_ready(sch_fau_alloc_far_ready),
      .sch_fau_eng_ureq_valid(sch_fau_eng_ureq_valid),
      .sch_fau_eng_ureq_src(sch_fau_eng_ureq_src),
      .sch_fau_eng_ureq_rid(sch_fau_eng_ureq_rid),
      .sch_fau_eng_ureq_op(sch_fau_eng_ureq_op),
      .sch_fau_eng_ureq_line0(sch_fau_eng_ureq_line0),
      .sch_fau_eng_ureq_line1(sch_fau_eng_ureq_line1),
      .sch_fau_eng_ureq_pair(sch_fau_eng_ureq_pair),
      .sch_fau_eng_ureq_off0(sch_fau_eng_ureq_off0),
      .sch_fau_eng_ureq_off1(sch_fau_eng_ureq_off1),
      .sch_fau_eng_ureq_wide(sch_fau_eng_ureq_wide),
      .sch_fau_eng_ureq_opa(sch_fau_eng_ureq_opa),
      .sch_fau_eng_ureq_opb(sch_fau_eng_ureq_opb),
      .sch_fau_eng_ureq_wdata(sch_fau_eng_ureq_wdata),
      .sch_fau_eng_ureq_wstrb(sch_fau_eng_ureq_wstrb),
      .sch_fau_eng_ureq_full(sch_fau_eng_ureq_full),
      .sch_fau_alloc_eng_ready(sch_fau_alloc_eng_ready),
      .sch_fau_sched_rs_ren(sch_fau_sched_rs_ren),
      .sch_fau_sched_rs_rqid(sch_fau_sched_rs_rqid),
      .sch_fau_alloc_rs_src(sch_fau_alloc_rs_src),
      .sch_fau_alloc_rs_rid(sch_fau_alloc_rs_rid),
      .sch_fau_alloc_rs_op(sch_fau_alloc_rs_op),
      .sch_fau_alloc_rs_line0(sch_fau_alloc_rs_line0),
      .sch_fau_alloc_rs_line1(sch_fau_alloc_rs_line1),
      .sch_fau_alloc_rs_pair(sch_fau_alloc_rs_pair),
      .sch_fau_alloc_rs_off0(sch_fau_alloc_rs_off0),
      .sch_fau_alloc_rs_off1(sch_fau_alloc_rs_off1),
      .sch_fau_alloc_rs_wide(sch_fau_alloc_rs_wide),
      .sch_fau_alloc_rs_opa(sch_fau_alloc_rs_opa),
      .sch_fau_alloc_rs_opb(sch_fau_alloc_rs_opb),
      .sch_fau_alloc_rs_wdata(sch_fau_alloc_rs_wdata),
      .sch_fau_alloc_rs_wstrb(sch_fau_alloc_rs_wstrb),
      .sch_fau_sched_rqfree0_valid(sch_fau_sched_rqfree0_valid),
      .sch_fau_sched_rqfree0_rqid(sch_fau_sched_rqfree0_rqid),
      .sch_fau_sched_rqfree1_valid(sch_fau_sched_rqfree1_valid),
      .sch_fau_sched_rqfree1_rqid(sch_fau_sched_rqfree1_rqid),
      .sch_fau_maint_sweep_valid(sch_fau_maint_sweep_valid),
      .sch_fau_maint_sweep_set(sch_fau_maint_sweep_set),
      .sch_fau_maint_sweep_base(sch_fau_maint_sweep_base),
      .sch_fau_maint_sweep_mask(sch_fau_maint_sweep_mask),
      .sch_fau_alloc_sweep_ready(sch_fau_alloc_sweep_ready),
      .sch_fau_a2_fail(sch_fau_a2_fail),
      .sch_fau_a2_commit(sch_fau_a2_commit),
      .sch_fau_a2_src(sch_fau_a2_src),
      .sch_fau_a2_slot(sch_fau_a2_slot),
      .sch_fau_a1_valid(sch_fau_a1_valid),
      .sch_fau_a1_sweep(sch_fau_a1_sweep),
      .sch_fau_a1_src(sch_fau_a1_src),
      .sch_fau_a1_slot(sch_fau_a1_slot),
      .sch_fau_a1_rqid(sch_fau_a1_rqid),
      .sch_fau_a1_op(sch_fau_a1_op),
      .sch_fau_a1_line0(sch_fau_a1_line0),
      .sch_fau_a1_line1(sch_fau_a1_line1),
      .sch_fau_a1_pair(sch_fau_a1_pair),
      .sch_fau_a1_full(sch_fau_a1_full),
      .sch_fau_a1_host(sch_fau_a1_host),
      .sch_fau_a1_mask(sch_fau_a1_mask),
      .sch_fau_a1_kill(sch_fau_a1_kill),
      .sch_fau_accept_fire(sch_fau_accept_fire),
      .sch_fau_accept_slot(sch_fau_accept_slot)
  );

  sch_fau_alloc #(
      .LINES       (LINES),
      .SET_WAYS    (SET_WAYS),
      .LCT_ENTRIES (LCT_ENTRIES),
      .HOST_RESERVE(HOST_RESERVE),
      .RIDS        (RIDS)
  ) u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .sch_fau_a1_valid(sch_fau_a1_valid),
      .sch_fau_a1_sweep(sch_fau_a1_sweep),
      .sch_fau_a1_src(sch_fau_a1_src),
      .sch_fau_a1_slot(sch_fau_a1_slot),
      .sch_fau_a1_rqid(sch_fau_a1_rqid),
      .sch_fau_a1_op(sch_fau_a1_op),
      .sch_fau_a1_line0(sch_fau_a1_line0),
      .sch_fau_a1_line1(sch_fau_a1_line1),
      .sch_fau_a1_pair(sch_fau_a1_pair),
      .sch_fau_a1_full(sch_fau_a1_full),
      .sch_fau_a1_host(sch_fau_a1_host),
      .sch_fau_a1_mask(sch_fau_a1_mask),
      .sch_fau_a1_kill(sch_fau_a1_kill),
      .sch_fau_a2_fail(sch_fau_a2_fail),
      .sch_fau_a2_commit(sch_fau_a2_commit),
      .sch_fau_a2_src(sch_fau_a2_src),
      .sch_fau_a2_slot(sch_fau_a2_slot),
      .sch_fau_accept_fire(sch_fau_accept_fire),
      .sch_fau_accept_slot(sch_fau_accept_slot),
      .sch_fau_alloc_valid(sch_fau_alloc_valid),
      .sch_fau_alloc_rqid(sch_fau_alloc_rqid),
      .sch_fau_alloc_pair(sch_fau_alloc_pair),
      .sch_fau_alloc_move(sch_fau_alloc_move),
      .sch_fau_alloc_full(sch_fau_alloc_full),
      .sch_fau_alloc_way0(sch_fau_alloc_way0),
      .sch_fau_alloc_way1(sch_fau_alloc_way1),
      .sch_fau_alloc_hit0(sch_fau_alloc_hit0),
      .sch_fau_alloc_hit1(sch_fau_alloc_hit1),
      .sch_fau_alloc_new0(sch_fau_alloc_new0),
      .sch_fau_alloc_new1(sch_fau_alloc_new1),
      .sch_fau_alloc_line0(sch_fau_alloc_line0),
      .sch_fau_alloc_line1(sch_fau_alloc_line1),
      .sch_fau_sched_tag_way(sch_fau_sched_tag_way),
      .sch_fau_alloc_tag_line(sch_fau_alloc_tag_line),
      .sch_fau_sched_busy(sch_fau_sched_busy),
      .sch_fau_sched_issue_leave0_valid(sch_fau_sched_issue_leave0_valid),
      .sch_fau_sched_issue_leave0_way(sch_fau_sched_issue_leave0_way),
      .sch_fau_sched_issue_leave1_valid(sch_fau_sched_issue_leave1_valid),
      .sch_fau_sched_issue_leave1_way(sch_fau_sched_issue_leave1_way),
      .sch_fau_sched_release_leave0_valid(sch_fau_sched_release_leave0_valid),
      .sch_fau_sched_release_leave0_way(sch_fau_sched_release_leave0_way),
      .sch_fau_sched_release_leave1_valid(sch_fau_sched_release_leave1_valid),
      .sch_fau_sched_release_leave1_way(sch_fau_sched_release_leave1_way),
      .sch_fau_alloc_inval_busy(sch_fau_alloc_inval_busy)
  );

  // Line queues and fills
  sch_fau_sched #(
      .LINES(LINES),
      .RIDS (RIDS)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .sch_fau_alloc_valid(sch_fau_alloc_valid),
      .sch_fau_alloc_rqid(sch_fau_alloc_rqid),
      .sch_fau_alloc_pair(sch_fau_alloc_pair),
      .sch_fau_alloc_move(sch_fau_alloc_move),
      .sch_fau_alloc_full(sch_fau_alloc_full),
      .sch_fau_alloc_way0(sch_fau_alloc_way0),
      .sch_fau_alloc_way1(sch_fau_alloc_way1),
      .sch_fau_alloc_hit0(sch_fau_alloc_hit0),
      .sch_fau_alloc_hit1(sch_fau_alloc_hit1),
      .sch_fau_alloc_new0(sch_fau_alloc_new0),
      .sch_fau_alloc_new1(sch_fau_alloc_new1),
      .sch_fau_alloc_line0(sch_fau_alloc_line0),
      .sch_fau_alloc_line1(sch_fau_alloc_line1),
      .sch_fau_sched_rs_ren(sch_fau_sched_rs_ren),
      .sch_fau_sched_rs_rqid(sch_fau_sched_rs_rqid),
      .sch_fau_alloc_rs_src(sch_fau_alloc_rs_src),
      .sch_fau_alloc_rs_rid(sch_fau_alloc_rs_rid),
      .sch_fau_alloc_rs_op(sch_fau_alloc_rs_op),
      .sch_fau_alloc_rs_line0(sch_fau_alloc_rs_line0),
      .sch_fau_alloc_rs_line1(sch_fau_alloc_rs_line1),
      .sch_fau_alloc_rs_pair(sch_fau_alloc_rs_pair),
      .sch_fau_alloc_rs_off0(sch_fau_alloc_rs_off0),
      .sch_fau_alloc_rs_off1(sch_fau_alloc_rs_off1),
      .sch_fau_alloc_rs_wide(sch_fau_alloc_rs_wide),
      .sch_fau_alloc_rs_opa(sch_fau_alloc_rs_opa),
      .sch_fau_alloc_rs_opb(sch_fau_alloc_rs_opb),
      .sch_fau_alloc_rs_wdata(sch_fau_alloc_rs_wdata),
      .sch_fau_alloc_rs_wstrb(sch_fau_alloc_rs_wstrb),
      .sch_fau_sched_tag_way(sch_fau_sched_tag_way),
      .sch_fau_alloc_tag_line(sch_fau_alloc_tag_line),
      .sch_fau_sched_busy(sch_fau_sched_busy),
      .sch_fau_sched_issue_leave0_valid(sch_fau_sched_issue_leave0_valid),
      .sch_fau_sched_issue_leave0_way(sch_fau_sched_issue_leave0_way),
      .sch_fau_sched_issue_leave1_valid(sch_fau_sched_issue_leave1_valid),
      .sch_fau_sched_issue_leave1_way(sch_fau_sched_issue_leave1_way),
      .sch_fau_sched_release_leave0_valid(sch_fau_sched_release_leave0_valid),
      .sch_fau_sched_release_leave0_way(sch_fau_sched_release_leave0_way),
      .sch_fau_sched_release_leave1_valid(sch_fau_sched_release_leave1_valid),
      .sch_fau_sched_release_leave1_way(sch_fau_sched_release_leave1_way),
      .sch_fau_sched_rqfree0_valid(sch_fau_sched_rqfree0_valid),
      .sch_fau_sched_rqfree0_rqid(sch_fau_sched_rqfree0_rqid),
      .sch_fau_sched_rqfree1_valid(sch_fau_sched_rqfree1_valid),
      .sch_fau_sched_rqfree1_rqid(sch_fau_sched_rqfree1_rqid),
      .sch_fau_exec_valid(sch_fau_exec_valid),
      .sch_fau_dp_exec_ready(sch_fau_dp_exec_ready),
      .sch_fau_exec_rqid(sch_fau_exec_rqid),
      .sch_fau_exec_src(sch_fau_exec_src),
      .sch_fau_exec_rid(sch_fau_exec_rid),
      .sch_fau_exec_op(sch_fau_exec_op),
      .sch_fau_exec_line0(sch_fau_exec_line0),
      .sch_fau_exec_line1(sch_fau_exec_line1),
      .sch_fau_exec_way0(sch_fau_exec_way0),
      .sch_fau_exec_way1(sch_fau_exec_way1),
      .sch_fau_exec_pair(sch_fau_exec_pair),
      .sch_fau_exec_off0(sch_fau_exec_off0),
      .sch_fau_exec_off1(sch_fau_exec_off1),
      .sch_fau_exec_wide(sch_fau_exec_wide),
      .sch_fau_exec_opa(sch_fau_exec_opa),
      .sch_fau_exec_opb(sch_fau_exec_opb),
      .sch_fau_exec_wdata(sch_fau_exec_wdata),
      .sch_fau_exec_wstrb(sch_fau_exec_wstrb),
      .sch_fau_exec_err(sch_fau_exec_err),
      .sch_fau_exec_line_err(sch_fau_exec_line_err),
      .sch_fau_mem_rd_valid(sch_fau_mem_rd_valid),
      .sch_mem_fau_rd_ready(sch_mem_fau_rd_ready),
      .sch_fau_mem_rd_addr(sch_fau_mem_rd_addr),
      .sch_fau_mem_rd_tag(sch_fau_mem_rd_tag),
      .sch_mem_fau_rdrsp_valid(sch_mem_fau_rdrsp_valid),
      .sch_fau_mem_rdrsp_ready(sch_fau_mem_rdrsp_ready),
      .sch_mem_fau_rdrsp_tag(sch_mem_fau_rdrsp_tag),
      .sch_mem_fau_rdrsp_data(sch_mem_fau_rdrsp_data),
      .sch_mem_fau_rdrsp_err(sch_mem_fau_rdrsp_err),
      .sch_fau_fill_valid(sch_fau_fill_valid),
      .sch_fau_dp_fill_ready(sch_fau_dp_fill_ready),
      .sch_fau_fill_way(sch_fau_fill_way),
      .sch_fau_fill_data(sch_fau_fill_data),
      .sch_fau_dp_fill_done_valid(sch_fau_dp_fill_done_valid),
      .sch_fau_dp_fill_done_way(sch_fau_dp_fill_done_way),
      .sch_fau_dp_wrpost_valid(sch_fau_dp_wrpost_valid),
      .sch_fau_dp_wrpost_way(sch_fau_dp_wrpost_way),
      .sch_fau_dp_wrack_valid(sch_fau_dp_wrack_valid),
      .sch_fau_dp_wrack_way(sch_fau_dp_wrack_way),
      .sch_fau_dp_wrack_err(sch_fau_dp_wrack_err),
      .sch_fau_dp_release_valid(sch_fau_dp_release_valid),
      .sch_fau_dp_release_rqid(sch_fau_dp_release_rqid),
      .sch_fau_maint_flush_start(sch_fau_maint_flush_start),
      .sch_fau_sched_flush_busy(sch_fau_sched_flush_busy),
      .sch_fau_sched_err_valid(sch_fau_sched_err_valid),
      .sch_fau_sched_err_code(sch_fau_sched_err_code),
      .sch_fau_sched_err_info(sch_fau_sched_err_info),
      .sch_fau_sched_log_busy(sch_fau_sched_log_busy),
      .sch_fau_sched_err_ready(sch_fau_sched_err_ready)
  );

  // Buffer and atomic pipeline
  wire sch_fau_dp_valid_s2;
  wire sch_fau_dp_last_s2;
  wire [MOVE_ID_W-1:0] sch_fau_dp_move_s2;
  wire [RQID_W-1:0] sch_fau_dp_rqid_s2;
  wire [1:0] sch_fau_dp_src_s2;
  wire [SCH_FAU_RID_W-1:0] sch_fau_dp_rid_s2;
  wire [SCH_LINE_W-1:0] sch_fau_dp_line_s2;
  wire [WAY_W-1:0] sch_fau_dp_way_s2;
  wire [SCH_LINE_W-1:0] sch_fau_dp_line0_s2;
  wire [SCH_LINE_W-1:0] sch_fau_dp_line1_s2;
  wire [WAY_W-1:0] sch_fau_dp_way0_s2;
  wire [WAY_W-1:0] sch_fau_dp_way1_s2;
  wire sch_fau_dp_pair_s2;
  wire [2:0] sch_fau_dp_pos0_s2;
  wire [2:0] sch_fau_dp_pos1_s2;
  wire sch_fau_dp_wide_s2;
  wire [SCH_SLOTDATA_W-1:0] sch_fau_dp_opa_s2;
  wire [SCH_SLOTDATA_W-1:0] sch_fau_dp_dest_s2;
  wire [SCH_DATA_W-1:0] sch_fau_dp_new_line_s2;
  wire sch_fau_dp_buf_write_s2;
  wire sch_fau_dp_post_s2;
  wire [SCH_FAU_DP_AK_W-1:0] sch_fau_dp_ack_kind_s2;
  wire [SCH_SLOTDATA_W-1:0] sch_fau_dp_ack_data_s2;
  wire sch_fau_dp_rsp_s2;
  wire [SCH_FST_W-1:0] sch_fau_dp_rsp_status_s2;
  wire sch_fau_dp_rsp_applied_s2;
  wire [SCH_DATA_W-1:0] sch_fau_dp_rsp_data_s2;
  wire sch_fau_dp_release_s2;
  wire sch_fau_dp_move_alloc_s2;
  wire sch_fau_dp_poison_post_s2;
  wire sch_fau_dp_clear_poison_s2;
  wire sch_fau_dp_log_uncorr_s2;
  wire sch_fau_commit_valid_s3;
  wire [WAY_W-1:0] sch_fau_commit_way_s3;
  wire sch_fau_commit_write_s3;
  wire [SCH_FAU_DP_CODE_W-1:0] sch_fau_commit_code_s3;
  wire sch_fau_commit_clear_s3;
  wire sch_fau_commit_move_s3;
  wire [SCH_FAU_DP_QUEUE_COUNT_W-1:0] sch_fau_commit_rsp_count;
  wire [SCH_FAU_DP_QUEUE_COUNT_W-1:0] sch_fau_commit_post_count;
  wire [SCH_FAU_DP_ACK_ID_W:0] sch_fau_commit_ack_used;
  wire [MOVE_ID_W:0] sch_fau_commit_move_free;
  wire sch_fau_commit_inject_valid;
  wire sch_fau_dp_inject_take;
  wire [MOVE_ID_W-1:0] sch_fau_commit_inject_index;
  wire [1:0] sch_fau_commit_inject_kind;
  wire [1:0] sch_fau_commit_inject_src;
  wire [SCH_FAU_RID_W-1:0] sch_fau_commit_inject_rid;
  wire [RQID_W-1:0] sch_fau_commit_inject_rqid;
  wire [SCH_LINE_W-1:0] sch_fau_commit_inject_line0;
  wire [SCH_LINE_W-1:0] sch_fau_commit_inject_line1;
  wire [WAY_W-1:0] sch_fau_commit_inject_way0;
  wire [WAY_W-1:0] sch_fau_commit_inject_way1;
  wire [2:0] sch_fau_commit_inject_pos0;
  wire [2:0] sch_fau_commit_inject_pos1;
  wire sch_fau_commit_inject_wide;
  wire sch_fau_commit_inject_two;
  wire [SCH_SLOTDATA_W-1:0] sch_fau_commit_inject_victim;
  wire [SCH_SLOTDATA_W-1:0] sch_fau_commit_inject_dest;

  sch_fau_dp #(
      .LINES     (LINES),
      .SET_WAYS  (SET_WAYS),
      .RIDS      (RIDS),
      .MOVE_SLOTS(MOVE_SLOTS)
  ) u_dp (
      .clk(clk),
      .rst_n(rst_n),
      .sch_fau_exec_valid(sch_fau_exec_valid),
      .sch_fau_dp_exec_ready(sch_fau_dp_exec_ready),
      .sch_fau_exec_rqid(sch_fau_exec_rqid),
      .sch_fau_exec_src(sch_fau_exec_src),
      .sch_fau_exec_rid(sch_fau_exec_rid),
      .sch_fau_exec_op(sch_fau_exec_op),
      .sch_fau_exec_line0(sch_fau_exec_line0),
      .sch_fau_exec_line1(sch_fau_exec_line1),
      .sch_fau_exec_way0(sch_fau_exec_way0),
      .sch_fau_exec_way1(sch_fau_exec_way1),
      .sch_fau_exec_pair(sch_fau_exec_pair),
      .sch_fau_exec_off0(sch_fau_exec_off0),
      .sch_fau_exec_off1(sch_fau_exec_off1),
      .sch_fau_exec_wide(sch_fau_exec_wide),
      .sch_fau_exec_opa(sch_fau_exec_opa),
      .sch_fau_exec_opb(sch_fau_exec_opb),
      .sch_fau_exec_wdata(sch_fau_exec_wdata),
      .sch_fau_exec_wstrb(sch_fau_exec_wstrb),
      .sch_fau_exec_err(sch_fau_exec_err),
      .sch_fau_exec_line_err(sch_fau_exec_line_err),
      .sch_fau_fill_valid(sch_fau_fill_valid),
      .sch_fau_dp_fill_ready(sch_fau_dp_fill_ready),
      .sch_fau_fill_way(sch_fau_fill_way),
      .sch_fau_fill_data(sch_fau_fill_data),
      .sch_fau_dp_fill_done_valid(sch_fau_dp_fill_done_valid),
      .sch_fau_dp_fill_done_way(sch_fau_dp_fill_done_way),
      .sch_fau_dp_wrpost_valid(sch_fau_dp_wrpost_valid),
      .sch_fau_dp_wrpost_way(sch_fau_dp_wrpost_way),
      .sch_fau_dp_valid_s2(sch_fau_dp_valid_s2),
      .sch_fau_dp_last_s2(sch_fau_dp_last_s2),
      .sch_fau_dp_move_s2(sch_fau_dp_move_s2),
      .sch_fau_dp_rqid_s2(sch_fau_dp_rqid_s2),
      .sch_fau_dp_src_s2(sch_fau_dp_src_s2),
      .sch_fau_dp_rid_s2(sch_fau_dp_rid_s2),
      .sch_fau_dp_line_s2(sch_fau_dp_line_s2),
      .sch_fau_dp_way_s2(sch_fau_dp_way_s2),
      .sch_fau_dp_line0_s2(sch_fau_dp_line0_s2),
      .sch_fau_dp_line1_s2(sch_fau_dp_line1_s2),
      .sch_fau_dp_way0_s2(sch_fau_dp_way0_s2),
      .sch_fau_dp_way1_s2(sch_fau_dp_way1_s2),
      .sch_fau_dp_pair_s2(sch_fau_dp_pair_s2),
      .sch_fau_dp_pos0_s2(sch_fau_dp_pos0_s2),
      .sch_fau_dp_pos1_s2(sch_fau_dp_pos1_s2),
      .sch_fau_dp_wide_s2(sch_fau_dp_wide_s2),
      .sch_fau_dp_opa_s2(sch_fau_dp_opa_s2),
      .sch_fau_dp_dest_s2(sch_fau_dp_dest_s2),
      .sch_fau_dp_new_line_s2(sch_fau_dp_new_line_s2),
      .sch_fau_dp_buf_write_s2(sch_fau_dp_buf_write_s2),
      .sch_fau_dp_post_s2(sch_fau_dp_post_s2),
      .sch_fau_dp_ack_kind_s2(sch_fau_dp_ack_kind_s2),
      .sch_fau_dp_ack_data_s2(sch_fau_dp_ack_data_s2),
      .sch_fau_dp_rsp_s2(sch_fau_dp_rsp_s2),
      .sch_fau_dp_rsp_status_s2(sch_fau_dp_rsp_status_s2),
      .sch_fau_dp_rsp_applied_s2(sch_fau_dp_rsp_applied_s2),
      .sch_fau_dp_rsp_data_s2(sch_fau_dp_rsp_data_s2),
      .sch_fau_dp_release_s2(sch_fau_dp_release_s2),
      .sch_fau_dp_move_alloc_s2(sch_fau_dp_move_alloc_s2),
      .sch_fau_dp_poison_post_s2(sch_fau_dp_poison_post_s2),
      .sch_fau_dp_clear_poison_s2(sch_fau_dp_clear_poison_s2),
      .sch_fau_dp_log_uncorr_s2(sch_fau_dp_log_uncorr_s2),
      .sch_fau_commit_valid_s3(sch_fau_commit_valid_s3),
      .sch_fau_commit_way_s3(sch_fau_commit_way_s3),
      .sch_fau_commit_write_s3(sch_fau_commit_write_s3),
      .sch_fau_commit_code_s3(sch_fau_commit_code_s3),
      .sch_fau_commit_clear_s3(sch_fau_commit_clear_s3),
      .sch_fau_commit_move_s3(sch_fau_commit_move_s3),
      .sch_fau_commit_rsp_count(sch_fau_commit_rsp_count),
      .sch_fau_commit_post_count(sch_fau_commit_post_count),
      .sch_fau_commit_ack_used(sch_fau_commit_ack_used),
      .sch_fau_commit_move_free(sch_fau_commit_move_free),
      .sch_fau_commit_inject_valid(sch_fau_commit_inject_valid),
      .sch_fau_dp_inject_take(sch_fau_dp_inject_take),
      .sch_fau_commit_inject_index(sch_fau_commit_inject_index),
      .sch_fau_commit_inject_kind(sch_fau_commit_inject_kind),
      .sch_fau_commit_inject_src(sch_fau_commit_inject_src),
      .sch_fau_commit_inject_rid(sch_fau_commit_inject_rid),
      .sch_fau_commit_inject_rqid(sch_fau_commit_inject_rqid),
      .sch_fau_commit_inject_line0(sch_fau_commit_inject_line0),
      .sch_fau_commit_inject_line1(sch_fau_commit_inject_line1),
      .sch_fau_commit_inject_way0(sch_fau_commit_inject_way0),
      .sch_fau_commit_inject_way1(sch_fau_commit_inject_way1),
      .sch_fau_commit_inject_pos0(sch_fau_commit_inject_pos0),
      .sch_fau_commit_inject_pos1(sch_fau_commit_inject_pos1),
      .sch_fau_commit_inject_wide(sch_fau_commit_inject_wide),
      .sch_fau_commit_inject_two(sch_fau_commit_inject_two),
      .sch_fau_commit_inject_victim(sch_fau_commit_inject_victim),
      .sch_fau_commit_inject_dest(sch_fau_commit_inject_dest),
      .sch_reg_fau_ecc_inject(sch_reg_fau_ecc_inject),
      .sch_fau_reg_ecc_corr(sch_fau_reg_ecc_corr),
      .sch_fau_reg_ecc_uncorr(sch_fau_reg_ecc_uncorr)
  );

  // Line write-back, acknowledgments and responses
  sch_fau_dp_commit #(
      .LINES     (LINES),
      .RIDS      (RIDS),
      .MOVE_SLOTS(MOVE_SLOTS)
  ) u_dp_commit (
      .clk(clk),
      .rst_n(rst_n),
      .sch_fau_dp_valid_s2(sch_fau_dp_valid_s2),
      .sch_fau_dp_last_s2(sch_fau_dp_last_s2),
      .sch_fau_dp_move_s2(sch_fau_dp_move_s2),
      .sch_fau_dp_rqid_s2(sch_fau_dp_rqid_s2),
      .sch_fau_dp_src_s2(sch_fau_dp_src_s2),
      .sch_fau_dp_rid_s2(sch_fau_dp_rid_s2),
      .sch_fau_dp_line_s2(sch_fau_dp_line_s2),
      .sch_fau_dp_way_s2(sch_fau_dp_way_s2),
      .sch_fau_dp_line0_s2(sch_fau_dp_line0_s2),
      .sch_fau_dp_line1_s2(sch_fau_dp_line1_s2),
      .sch_fau_dp_way0_s2(sch_fau_dp_way0_s2),
      .sch_fau_dp_way1_s2(sch_fau_dp_way1_s2),
      .sch_fau_dp_pair_s2(sch_fau_dp_pair_s2),
      .sch_fau_dp_pos0_s2(sch_fau_dp_pos0_s2),
      .sch_fau_dp_pos1_s2(sch_fau_dp_pos1_s2),
      .sch_fau_dp_wide_s2(sch_fau_dp_wide_s2),
      .sch_fau_dp_opa_s2(sch_fau_dp_opa_s2),
      .sch_fau_dp_dest_s2(sch_fau_dp_dest_s2),
      .sch_fau_dp_new_line_s2(sch_fau_dp_new_line_s2),
      .sch_fau_dp_buf_write_s2(sch_fau_dp_buf_write_s2),
      .sch_fau_dp_post_s2(sch_fau_dp_post_s2),
      .sch_fau_dp_ack_kind_s2(sch_fau_dp_ack_kind_s2),
      .sch_fau_dp_ack_data_s2(sch_fau_dp_ack_data_s2),
      .sch_fau_dp_rsp_s2(sch_fau_dp_rsp_s2),
      .sch_fau_dp_rsp_status_s2(sch_fau_dp_rsp_status_s2),
      .sch_fau_dp_rsp_applied_s2(sch_fau_dp_rsp_applied_s2),
      .sch_fau_dp_rsp_data_s2(sch_fau_dp_rsp_data_s2),
      .sch_fau_dp_release_s2(sch_fau_dp_release_s2),
      .sch_fau_dp_move_alloc_s2(sch_fau_dp_move_alloc_s2),
      .sch_fau_dp_poison_post_s2(sch_fau_dp_poison_post_s2),
      .sch_fau_dp_clear_poison_s2(sch_fau_dp_clear_poison_s2),
      .sch_fau_dp_log_uncorr_s2(sch_fau_dp_log_uncorr_s2),
      .sch_fau_commit_valid_s3(sch_fau_commit_valid_s3),
      .sch_fau_commit_way_s3(sch_fau_commit_way_s3),
      .sch_fau_commit_write_s3(sch_fau_commit_write_s3),
      .sch_fau_commit_code_s3(sch_fau_commit_code_s3),
      .sch_fau_commit_clear_s3(sch_fau_commit_clear_s3),
      .sch_fau_commit_move_s3(sch_fau_commit_move_s3),
      .sch_fau_commit_rsp_count(sch_fau_commit_rsp_count),
      .sch_fau_commit_post_count(sch_fau_commit_post_count),
      .sch_fau_commit_ack_used(sch_fau_commit_ack_used),
      .sch_fau_commit_move_free(sch_fau_commit_move_free),
      .sch_fau_commit_inject_valid(sch_fau_commit_inject_valid),
      .sch_fau_dp_inject_take(sch_fau_dp_inject_take),
      .sch_fau_commit_inject_index(sch_fau_commit_inject_index),
      .sch_fau_commit_inject_kind(sch_fau_commit_inject_kind),
      .sch_fau_commit_inject_src(sch_fau_commit_inject_src),
      .sch_fau_commit_inject_rid(sch_fau_commit_inject_rid),
      .sch_fau_commit_inject_rqid(sch_fau_commit_inject_rqid),
      .sch_fau_commit_inject_line0(sch_fau_commit_inject_line0),
      .sch_fau_commit_inject_line1(sch_fau_commit_inject_line1),
      .sch_fau_commit_inject_way0(sch_fau_commit_inject_way0),
      .sch_fau_commit_inject_way1(sch_fau_commit_inject_way1),
      .sch_fau_commit_inject_pos0(sch_fau_commit_inject_pos0),
      .sch_fau_commit_inject_pos1(sch_fau_commit_inject_pos1),
      .sch_fau_commit_inject_wide(sch_fau_commit_inject_wide),
      .sch_fau_commit_inject_two(sch_fau_commit_inject_two),
      .sch_fau_commit_inject_victim(sch_fau_commit_inject_victim),
      .sch_fau_commit_inject_dest(sch_fau_commit_inject_dest),
      .sch_fau_dp_wrack_valid(sch_fau_dp_wrack_valid),
      .sch_fau_dp_wrack_way(sch_fau_dp_wrack_way),
      .sch_fau_dp_wrack_err(sch_fau_dp_wrack_err),
      .sch_fau_dp_release_valid(sch_fau_dp_release_valid),
      .sch_fau_dp_release_rqid(sch_fau_dp_release_rqid),
      .sch_fau_ursp_valid(sch_fau_ursp_valid),
      .sch_fau_ursp_src(sch_fau_ursp_src),
      .sch_fau_ursp_rid(sch_fau_ursp_rid),
      .sch_fau_ursp_status(sch_fau_ursp_status),
      .sch_fau_ursp_applied(sch_fau_ursp_applied),
      .sch_fau_ursp_last(sch_fau_ursp_last),
      .sch_fau_ursp_data(sch_fau_ursp_data),
      .sch_fau_host_ursp_ready(sch_fau_host_ursp_ready),
      .sch_fau_far_ursp_ready(sch_fau_far_ursp_ready),
      .sch_fau_eng_ursp_ready(sch_fau_eng_ursp_ready),
      .sch_fau_mem_wr_valid(sch_fau_mem_wr_valid),
      .sch_mem_fau_wr_ready(sch_mem_fau_wr_ready),
      .sch_fau_mem_wr_addr(sch_fau_mem_wr_addr),
      .sch_fau_mem_wr_data(sch_fau_mem_wr_data),
      .sch_fau_mem_wr_strb(sch_fau_mem_wr_strb),
      .sch_fau_mem_wr_tag(sch_fau_mem_wr_tag),
      .sch_mem_fau_wrrsp_valid(sch_mem_fau_wrrsp_valid),
      .sch_fau_mem_wrrsp_ready(sch_fau_mem_wrrsp_ready),
      .sch_mem_fau_wrrsp_tag(sch_mem_fau_wrrsp_tag),
      .sch_mem_fau_wrrsp_err(sch_mem_fau_wrrsp_err),
      .sch_fau_dp_err_valid(sch_fau_dp_err_valid),
      .sch_fau_dp_err_code(sch_fau_dp_err_code),
      .sch_fau_dp_err_info(sch_fau_dp_err_info)
  );

  // Flush and invalidate
  sch_fau_maint #(
      .LINES   (LINES),
      .SET_WAYS(SET_WAYS)
  ) u_maint (
      .clk(clk),
      .rst_n(rst_n),
      .sch_reg_fau_mnt_valid(sch_reg_fau_mnt_valid),
      .sch_fau_reg_mnt_ready(sch_fau_reg_mnt_ready),
      .sch_reg_fau_mnt_op(sch_reg_fau_mnt_op),
      .sch_reg_fau_mnt_base(sch_reg_fau_mnt_base),
      .sch_reg_fau_mnt_mask(sch_reg_fau_mnt_mask),
      .sch_reg_fau_mnt_base1(sch_reg_fau_mnt_base1),
      .sch_reg_fau_mnt_mask1(sch_reg_fau_mnt_mask1),
      .sch_fau_reg_mnt_done(sch_fau_reg_mnt_done),
      .sch_fau_reg_mnt_lost(sch_fau_reg_mnt_lost),
      .sch_fau_maint_sweep_valid(sch_fau_maint_sweep_valid),
      .sch_fau_maint_sweep_set(sch_fau_maint_sweep_set),
      .sch_fau_maint_sweep_base(sch_fau_maint_sweep_base),
      .sch_fau_maint_sweep_mask(sch_fau_maint_sweep_mask),
      .sch_fau_alloc_sweep_ready(sch_fau_alloc_sweep_ready),
      .sch_fau_alloc_inval_busy(sch_fau_alloc_inval_busy),
      .sch_fau_maint_flush_start(sch_fau_maint_flush_start),
      .sch_fau_sched_flush_busy(sch_fau_sched_flush_busy),
      .sch_fau_sched_err_valid(sch_fau_sched_err_valid),
      .sch_fau_sched_err_code(sch_fau_sched_err_code),
      .sch_fau_sched_err_info(sch_fau_sched_err_info),
      .sch_fau_sched_log_busy(sch_fau_sched_log_busy),
      .sch_fau_maint_epoch(sch_fau_maint_epoch),
      .sch_fau_host_prior_open(sch_fau_host_prior_open),
      .sch_fau_far_prior_open(sch_fau_far_prior_open)
  );

  // Error-log merge
  sch_fau_err u_err (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sch_fau_host_err_valid (sch_fau_host_err_valid),
      .sch_fau_host_err_code  (sch_fau_host_err_code),
      .sch_fau_host_err_info  (sch_fau_host_err_info),
      .sch_fau_host_err_ready (sch_fau_host_err_ready),
      .sch_fau_far_err_valid  (sch_fau_far_err_valid),
      .sch_fau_far_err_code   (sch_fau_far_err_code),
      .sch_fau_far_err_info   (sch_fau_far_err_info),
      .sch_fau_far_err_ready  (sch_fau_far_err_ready),
      .sch_fau_sched_err_valid(sch_fau_sched_err_valid),
      .sch_fau_sched_err_code (sch_fau_sched_err_code),
      .sch_fau_sched_err_info (sch_fau_sched_err_info),
      .sch_fau_sched_err_ready(sch_fau_sched_err_ready),
      .sch_fau_dp_err_valid   (sch_fau_dp_err_valid),
      .sch_fau_dp_err_code    (sch_fau_dp_err_code),
      .sch_fau_dp_err_info    (sch_fau_dp_err_info),
      .sch_fau_reg_err_valid  (sch_fau_reg_err_valid),
      .sch_fau_reg_err_code   (sch_fau_reg_err_code),
      .sch_fau_reg_err_info   (sch_fau_reg_err_info)
  );

endmodule
