// Far-atomic unit host AXI4 slave
module sch_fau_host #(
    parameter integer HOST_SLOTS = 32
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
    sch_reg_fau_queue_busy,
    sch_reg_q_sqbase,
    sch_reg_q_cqbase,
    sch_reg_q_sqlog2,
    sch_reg_q_cqlog2,
    sch_reg_fau_table_busy,
    sch_reg_fau_stash_base,
    sch_reg_mov_logbase,
    sch_fau_host_ureq_valid,
    sch_fau_host_ureq_src,
    sch_fau_host_ureq_rid,
    sch_fau_host_ureq_op,
    sch_fau_host_ureq_line0,
    sch_fau_host_ureq_line1,
    sch_fau_host_ureq_pair,
    sch_fau_host_ureq_off0,
    sch_fau_host_ureq_off1,
    sch_fau_host_ureq_wide,
    sch_fau_host_ureq_opa,
    sch_fau_host_ureq_opb,
    sch_fau_host_ureq_wdata,
    sch_fau_host_ureq_wstrb,
    sch_fau_host_ureq_full,
    sch_fau_alloc_host_ready,
    sch_fau_ursp_valid,
    sch_fau_ursp_src,
    sch_fau_ursp_rid,
    sch_fau_ursp_status,
    sch_fau_ursp_applied,
    sch_fau_ursp_last,
    sch_fau_ursp_data,
    sch_fau_host_ursp_ready,
    sch_fau_host_err_valid,
    sch_fau_host_err_code,
    sch_fau_host_err_info,
    sch_fau_host_err_ready,
    sch_fau_maint_epoch,
    sch_fau_host_prior_open
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"

  localparam integer SLOT_W = $clog2(HOST_SLOTS);
  localparam integer AXLEN_W = 8;
  localparam integer AXSIZE_W = 3;
  localparam integer AXBURST_W = 2;
  localparam integer AXRESP_W = 2;

  input wire clk;
  input wire rst_n;

  input wire [SCH_HOST_ID_W-1:0] s_axi_awid;
  input wire [SCH_ADDR_W-1:0] s_axi_awaddr;
  input wire [AXLEN_W-1:0] s_axi_awlen;
  input wire [AXSIZE_W-1:0] s_axi_awsize;
  input wire [AXBURST_W-1:0] s_axi_awburst;
  input wire s_axi_awvalid;
  output wire s_axi_awready;
  input wire [SCH_DATA_W-1:0] s_axi_wdata;
  input wire [SCH_STRB_W-1:0] s_axi_wstrb;
  input wire s_axi_wlast;
  input wire s_axi_wvalid;
  output wire s_axi_wready;
  output wire [SCH_HOST_ID_W-1:0] s_axi_bid;
  output wire [AXRESP_W-1:0] s_axi_bresp;
  output wire s_axi_bvalid;
  input wire s_axi_bready;
  input wire [SCH_HOST_ID_W-1:0] s_axi_arid;
  input wire [SCH_ADDR_W-1:0] s_axi_araddr;
  input wire [AXLEN_W-1:0] s_axi_arlen;
  input wire [AXSIZE_W-1:0] s_axi_arsize;
  input wire [AXBURST_W-1:0] s_axi_arburst;
  input wire s_axi_arvalid;
  output wire s_axi_arready;
  output wire [SCH_HOST_ID_W-1:0] s_axi_rid;
  output wire [SCH_DATA_W-1:0] s_axi_rdata;
  output wire [AXRESP_W-1:0] s_axi_rresp;
  output wire s_axi_rlast;
  output wire s_axi_ruser;
  output wire s_axi_rvalid;
  input wire s_axi_rready;

  input wire [SCH_QUEUES-1:0] sch_reg_fau_queue_busy;
  input wire [SCH_QUEUES*SCH_LINE_W-1:0] sch_reg_q_sqbase;
  input wire [SCH_QUEUES*SCH_LINE_W-1:0] sch_reg_q_cqbase;
  input wire [SCH_QUEUES*SCH_QLOG2_W-1:0] sch_reg_q_sqlog2;
  input wire [SCH_QUEUES*SCH_QLOG2_W-1:0] sch_reg_q_cqlog2;
  input wire [SCH_TABLES-1:0] sch_reg_fau_table_busy;
  input wire [SCH_TABLES*SCH_STASH_BASE_W-1:0] sch_reg_fau_stash_base;
  input wire [SCH_LINE_W-1:0] sch_reg_mov_logbase;

  output wire sch_fau_host_ureq_valid;
  output wire [1:0] sch_fau_host_ureq_src;
  output wire [SCH_FAU_RID_W-1:0] sch_fau_host_ureq_rid;
  output wire [SCH_UOP_W-1:0] sch_fau_host_ureq_op;
  output wire [SCH_LINE_W-1:0] sch_fau_host_ureq_line0;
  output wire [SCH_LINE_W-1:0] sch_fau_host_ureq_line1;
  output wire sch_fau_host_ureq_pair;
  output wire [2:0] sch_fau_host_ureq_off0;
  output wire [2:0] sch_fau_host_ureq_off1;
  output wire sch_fau_host_ureq_wide;
  output wire [SCH_SLOTDATA_W-1:0] sch_fau_host_ureq_opa;
  output wire [SCH_SLOTDATA_W-1:0] sch_fau_host_ureq_opb;
  output wire [SCH_DATA_W-1:0] sch_fau_host_ureq_wdata;
  output wire [SCH_STRB_W-1:0] sch_fau_host_ureq_wstrb;
  output wire sch_fau_host_ureq_full;
  input wire sch_fau_alloc_host_ready;

  input wire sch_fau_ursp_valid;
  input wire [1:0] sch_fau_ursp_src;
  input wire [SCH_FAU_RID_W-1:0] sch_fau_ursp_rid;
  input wire [SCH_FST_W-1:0] sch_fau_ursp_status;
  input wire sch_fau_ursp_applied;
  input wire sch_fau_ursp_last;
  input wire [SCH_DATA_W-1:0] sch_fau_ursp_data;
  output wire sch_fau_host_ursp_ready;

  output wire sch_fau_host_err_valid;
  output wire [SCH_ERR_CODE_W-1:0] sch_fau_host_err_code;
  output wire [SCH_ERR_INFO_W-1:0] sch_fau_host_err_info;
  input wire sch_fau_host_err_ready;

  // Claim epoch
  input wire sch_fau_maint_epoch;
  output wire sch_fau_host_prior_open;

  // Burst type and WLAST carry nothing for a single-beat transaction, and a
  // bad write is drained by its AWLEN. The response's applied and last flags
  // are implied by the host opcodes.
  /* verilator lint_off UNUSEDSIGNAL */
  wire sch_fau_unused = ^{s_axi_awburst, s_axi_arburst, s_axi_wlast, sch_fau_ursp_applied,
                          sch_fau_ursp_last};
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot handshake between the two sides
  wire sch_fau_host_slot_free;
  wire sch_fau_host_alloc_epoch;
  wire sch_fau_host_req_prior;
  wire sch_fau_host_rsp_prior;
  wire [SLOT_W-1:0] sch_fau_host_free_slot;
  wire sch_fau_host_alloc;
  wire sch_fau_host_alloc_write;
  wire sch_fau_host_alloc_good;
  wire [SCH_HOST_ID_W-1:0] sch_fau_host_alloc_id;
  wire [AXLEN_W-1:0] sch_fau_host_alloc_len;
  wire [SCH_HOST_ID_W-1:0] sch_fau_host_ar_head_id;
  wire [SCH_HOST_ID_W-1:0] sch_fau_host_aw_head_id;

  // Requests
  sch_fau_host_req #(
      .HOST_SLOTS(HOST_SLOTS)
  ) u_req (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .s_axi_awid              (s_axi_awid),
      .s_axi_awaddr            (s_axi_awaddr),
      .s_axi_awlen             (s_axi_awlen),
      .s_axi_awsize            (s_axi_awsize),
      .s_axi_awvalid           (s_axi_awvalid),
      .s_axi_awready           (s_axi_awready),
      .s_axi_wdata             (s_axi_wdata),
      .s_axi_wstrb             (s_axi_wstrb),
      .s_axi_wvalid            (s_axi_wvalid),
      .s_axi_wready            (s_axi_wready),
      .s_axi_arid              (s_axi_arid),
      .s_axi_araddr            (s_axi_araddr),
      .s_axi_arlen             (s_axi_arlen),
      .s_axi_arsize            (s_axi_arsize),
      .s_axi_arvalid           (s_axi_arvalid),
      .s_axi_arready           (s_axi_arready),
      .s_axi_rvalid            (s_axi_rvalid),
      .s_axi_rready            (s_axi_rready),
      .s_axi_rlast             (s_axi_rlast),
      .s_axi_bvalid            (s_axi_bvalid),
      .s_axi_bready            (s_axi_bready),
      .sch_reg_fau_queue_busy  (sch_reg_fau_queue_busy),
      .sch_reg_q_sqbase        (sch_reg_q_sqbase),
      .sch_reg_q_cqbase        (sch_reg_q_cqbase),
      .sch_reg_q_sqlog2        (sch_reg_q_sqlog2),
      .sch_reg_q_cqlog2        (sch_reg_q_cqlog2),
      .sch_reg_fau_table_busy  (sch_reg_fau_table_busy),
      .sch_reg_fau_stash_base  (sch_reg_fau_stash_base),
      .sch_reg_mov_logbase     (sch_reg_mov_logbase),
      .sch_fau_host_ureq_valid (sch_fau_host_ureq_valid),
      .sch_fau_host_ureq_src   (sch_fau_host_ureq_src),
      .sch_fau_host_ureq_rid   (sch_fau_host_ureq_rid),
      .sch_fau_host_ureq_op    (sch_fau_host_ureq_op),
      .sch_fau_host_ureq_line0 (sch_fau_host_ureq_line0),
      .sch_fau_host_ureq_line1 (sch_fau_host_ureq_line1),
      .sch_fau_host_ureq_pair  (sch_fau_host_ureq_pair),
      .sch_fau_host_ureq_off0  (sch_fau_host_ureq_off0),
      .sch_fau_host_ureq_off1  (sch_fau_host_ureq_off1),
      .sch_fau_host_ureq_wide  (sch_fau_host_ureq_wide),
      .sch_fau_host_ureq_opa   (sch_fau_host_ureq_opa),
      .sch_fau_host_ureq_opb   (sch_fau_host_ureq_opb),
      .sch_fau_host_ureq_wdata (sch_fau_host_ureq_wdata),
      .sch_fau_host_ureq_wstrb (sch_fau_host_ureq_wstrb),
      .sch_fau_host_ureq_full  (sch_fau_host_ureq_full),
      .sch_fau_alloc_host_ready(sch_fau_alloc_host_ready),
      .sch_fau_host_slot_free  (sch_fau_host_slot_free),
      .sch_fau_host_free_slot  (sch_fau_host_free_slot),
      .sch_fau_host_alloc      (sch_fau_host_alloc),
      .sch_fau_host_alloc_write(sch_fau_host_alloc_write),
      .sch_fau_host_alloc_good (sch_fau_host_alloc_good),
      .sch_fau_host_alloc_id   (sch_fau_host_alloc_id),
      .sch_fau_host_alloc_len  (sch_fau_host_alloc_len),
      .sch_fau_host_ar_head_id (sch_fau_host_ar_head_id),
      .sch_fau_host_aw_head_id (sch_fau_host_aw_head_id),
      .sch_fau_host_epoch      (sch_fau_maint_epoch),
      .sch_fau_host_alloc_epoch(sch_fau_host_alloc_epoch),
      .sch_fau_host_req_prior  (sch_fau_host_req_prior),
      .sch_fau_host_err_valid  (sch_fau_host_err_valid),
      .sch_fau_host_err_code   (sch_fau_host_err_code),
      .sch_fau_host_err_info   (sch_fau_host_err_info),
      .sch_fau_host_err_ready  (sch_fau_host_err_ready)
  );

  // A transaction accepted before the last epoch change is still open
  assign sch_fau_host_prior_open = sch_fau_host_req_prior || sch_fau_host_rsp_prior;

  // Response slots and return
  sch_fau_host_rsp #(
      .HOST_SLOTS(HOST_SLOTS)
  ) u_rsp (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .s_axi_bid               (s_axi_bid),
      .s_axi_bresp             (s_axi_bresp),
      .s_axi_bvalid            (s_axi_bvalid),
      .s_axi_bready            (s_axi_bready),
      .s_axi_rid               (s_axi_rid),
      .s_axi_rdata             (s_axi_rdata),
      .s_axi_rresp             (s_axi_rresp),
      .s_axi_rlast             (s_axi_rlast),
      .s_axi_ruser             (s_axi_ruser),
      .s_axi_rvalid            (s_axi_rvalid),
      .s_axi_rready            (s_axi_rready),
      .sch_fau_host_slot_free  (sch_fau_host_slot_free),
      .sch_fau_host_epoch      (sch_fau_maint_epoch),
      .sch_fau_host_alloc_epoch(sch_fau_host_alloc_epoch),
      .sch_fau_host_rsp_prior  (sch_fau_host_rsp_prior),
      .sch_fau_host_free_slot  (sch_fau_host_free_slot),
      .sch_fau_host_alloc      (sch_fau_host_alloc),
      .sch_fau_host_alloc_write(sch_fau_host_alloc_write),
      .sch_fau_host_alloc_good (sch_fau_host_alloc_good),
      .sch_fau_host_alloc_id   (sch_fau_host_alloc_id),
      .sch_fau_host_alloc_len  (sch_fau_host_alloc_len),
      .sch_fau_host_ar_head_id (sch_fau_host_ar_head_id),
      .sch_fau_host_aw_head_id (sch_fau_host_aw_head_id),
      .sch_fau_ursp_valid      (sch_fau_ursp_valid),
      .sch_fau_ursp_src        (sch_fau_ursp_src),
      .sch_fau_ursp_rid        (sch_fau_ursp_rid),
      .sch_fau_ursp_status     (sch_fau_ursp_status),
      .sch_fau_ursp_data       (sch_fau_ursp_data),
      .sch_fau_host_ursp_ready (sch_fau_host_ursp_ready)
  );

endmodule
