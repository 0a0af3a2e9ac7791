// Queue manager
module sch_qm (
    input wire clk,
    input wire rst_n,

    // Queue setup
    input wire [ 15:0] sch_reg_q_enable,
    input wire [671:0] sch_reg_q_sqbase,
    input wire [ 79:0] sch_reg_q_sqlog2,
    input wire [ 79:0] sch_reg_q_cqlog2,

    // Doorbells
    input wire        sch_reg_qm_sqtail_valid,
    input wire [ 3:0] sch_reg_qm_sqtail_queue,
    input wire [15:0] sch_reg_qm_sqtail_value,
    input wire        sch_reg_qm_cqhead_valid,
    input wire [ 3:0] sch_reg_qm_cqhead_queue,
    input wire [15:0] sch_reg_qm_cqhead_value,

    // Queue status and error log
    output wire [255:0] sch_qm_reg_q_sqhead,
    output wire [127:0] sch_qm_reg_q_inflight,
    output wire [ 15:0] sch_qm_reg_q_idle,
    output wire [ 15:0] sch_qm_reg_q_ferr,
    output wire         sch_qm_reg_err_valid,
    output wire [  7:0] sch_qm_reg_err_code,
    output wire [ 47:0] sch_qm_reg_err_info,

    // sch_mem read client
    output wire         sch_qm_mem_rd_valid,
    input  wire         sch_mem_qm_rd_ready,
    output wire [ 41:0] sch_qm_mem_rd_addr,
    output wire [  7:0] sch_qm_mem_rd_tag,
    input  wire         sch_mem_qm_rdrsp_valid,
    output wire         sch_qm_mem_rdrsp_ready,
    input  wire [  7:0] sch_mem_qm_rdrsp_tag,
    input  wire [511:0] sch_mem_qm_rdrsp_data,
    input  wire [  1:0] sch_mem_qm_rdrsp_err,

    // Commands to sch_ctx
    output wire          sch_qm_ctx_cmd_valid,
    input  wire          sch_ctx_qm_cmd_ready,
    output wire [   3:0] sch_qm_ctx_cmd_queue,
    output wire [  15:0] sch_qm_ctx_cmd_sqslot,
    output wire [1023:0] sch_qm_ctx_cmd_cmd,

    // sch_cpl
    output wire        sch_qm_cpl_ferr_valid,
    input  wire        sch_cpl_qm_ferr_ready,
    output wire [ 3:0] sch_qm_cpl_ferr_queue,
    output wire [15:0] sch_qm_cpl_ferr_sqslot,
    output wire [ 7:0] sch_qm_cpl_ferr_status,
    input  wire        sch_cpl_qm_done_valid,
    input  wire [ 3:0] sch_cpl_qm_done_queue,
    input  wire [15:0] sch_cpl_qm_cqerr
);

  wire [15:0] sch_qm_init;
  wire [95:0] sch_qm_qres_bus;
  wire [ 5:0] sch_qm_free_entry;
  wire        sch_qm_alloc_valid;
  wire [ 3:0] sch_qm_alloc_queue;
  wire        sch_qm_retire_valid;
  wire [ 3:0] sch_qm_retire_queue;
  wire        sch_qm_retire_drop;
  wire        sch_qm_ferr_event_valid;
  wire [ 3:0] sch_qm_ferr_event_queue;
  wire        sch_qm_errarr_valid;
  wire [ 3:0] sch_qm_errarr_queue;

  sch_qm_sched u_sched (
      .clk                    (clk),
      .rst_n                  (rst_n),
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
      .sch_cpl_qm_cqerr       (sch_cpl_qm_cqerr),
      .sch_qm_mem_rd_valid    (sch_qm_mem_rd_valid),
      .sch_mem_qm_rd_ready    (sch_mem_qm_rd_ready),
      .sch_qm_mem_rd_addr     (sch_qm_mem_rd_addr),
      .sch_qm_mem_rd_tag      (sch_qm_mem_rd_tag),
      .sch_qm_free_entry      (sch_qm_free_entry),
      .sch_qm_alloc_valid     (sch_qm_alloc_valid),
      .sch_qm_alloc_queue     (sch_qm_alloc_queue),
      .sch_qm_retire_valid    (sch_qm_retire_valid),
      .sch_qm_retire_queue    (sch_qm_retire_queue),
      .sch_qm_retire_drop     (sch_qm_retire_drop),
      .sch_qm_ferr_event_valid(sch_qm_ferr_event_valid),
      .sch_qm_ferr_event_queue(sch_qm_ferr_event_queue),
      .sch_qm_errarr_valid    (sch_qm_errarr_valid),
      .sch_qm_errarr_queue    (sch_qm_errarr_queue),
      .sch_qm_init            (sch_qm_init),
      .sch_qm_qres_bus        (sch_qm_qres_bus),
      .sch_qm_reg_q_ferr      (sch_qm_reg_q_ferr)
  );

  sch_qm_buf u_buf (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sch_qm_init            (sch_qm_init),
      .sch_reg_q_sqbase       (sch_reg_q_sqbase),
      .sch_reg_q_sqlog2       (sch_reg_q_sqlog2),
      .sch_qm_free_entry      (sch_qm_free_entry),
      .sch_qm_alloc_valid     (sch_qm_alloc_valid),
      .sch_qm_alloc_queue     (sch_qm_alloc_queue),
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
      .sch_qm_retire_valid    (sch_qm_retire_valid),
      .sch_qm_retire_queue    (sch_qm_retire_queue),
      .sch_qm_retire_drop     (sch_qm_retire_drop),
      .sch_qm_ferr_event_valid(sch_qm_ferr_event_valid),
      .sch_qm_ferr_event_queue(sch_qm_ferr_event_queue),
      .sch_qm_errarr_valid    (sch_qm_errarr_valid),
      .sch_qm_errarr_queue    (sch_qm_errarr_queue),
      .sch_qm_qres_bus        (sch_qm_qres_bus),
      .sch_qm_reg_q_sqhead    (sch_qm_reg_q_sqhead),
      .sch_qm_reg_q_inflight  (sch_qm_reg_q_inflight),
      .sch_qm_reg_q_idle      (sch_qm_reg_q_idle),
      .sch_qm_reg_err_valid   (sch_qm_reg_err_valid),
      .sch_qm_reg_err_code    (sch_qm_reg_err_code),
      .sch_qm_reg_err_info    (sch_qm_reg_err_info)
  );

endmodule
