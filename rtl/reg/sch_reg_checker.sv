// sch_reg assertions
module sch_reg_checker (
    input logic clk,
    input logic rst_n,

    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,

    input logic        sch_ctx_reg_desc_valid,
    input logic        sch_reg_ctx_desc_valid,
    input logic        sch_reg_ctx_desc_ready,
    input logic        sch_reg_ctx_enable_valid,
    input logic        sch_ctx_reg_enable_ready,
    input logic [ 5:0] sch_reg_ctx_enable_table,
    input logic        sch_ctx_reg_inflight_valid,
    input logic [ 5:0] sch_ctx_reg_inflight_table,
    input logic        sch_cpl_reg_stat_valid,
    input logic [ 5:0] sch_cpl_reg_stat_table,
    input logic [ 7:0] sch_cpl_reg_stat_status,
    input logic [ 3:0] sch_cpl_reg_stat_kicks,
    input logic        sch_cpl_reg_stat_counted,
    input logic        sch_reg_fau_mnt_valid,
    input logic        sch_fau_reg_mnt_ready,
    input logic [ 1:0] sch_reg_fau_mnt_op,
    input logic [41:0] sch_reg_fau_mnt_base,
    input logic [41:0] sch_reg_fau_mnt_mask,
    input logic        sch_fau_reg_mnt_done,
    input logic        sch_reg_qm_sqtail_valid,
    input logic        sch_reg_qm_cqhead_valid,
    input logic        sch_reg_cpl_cqhead_valid,
    input logic [ 1:0] sch_reg_fau_ecc_inject,
    input logic [41:0] sch_reg_mov_logbase,
    input logic [15:0] sch_reg_q_enable,
    input logic [15:0] sch_reg_fau_queue_busy,
    input logic [15:0] sch_qm_reg_q_idle,
    input logic [15:0] sch_cpl_reg_q_idle,
    input logic [16*42-1:0] sch_reg_q_sqbase,
    input logic [16*42-1:0] sch_reg_q_cqbase,

    // Internal state
    input logic [ 4:0] stat_fifo_count,
    input logic [ 5:0] errlog_count,
    input logic [ 3:0] errlog_arrived,
    input logic [ 3:0] errlog_taken,
    input logic [ 5:0] errlog_free,
    input logic [63:0] inflight_zero,
    input logic [63:0] table_enable,
    input logic [63:0] table_ready,
    input logic [63:0] enable_pending,
    input logic [63:0] enable_busy,
    input logic [63:0] desc_locked,
    input logic [ 6:0] maint_fifo_count,
    input logic [ 2:0] maint_state,
    input logic [15:0] queue_claim,
    input logic        claim_done,
    input logic        claim_lost,
    input logic        log_claiming
);

  localparam int STAT_FIFO_DEPTH = 16;
  localparam int ERRLOG_DEPTH = 32;
  localparam int TABLES = 64;
  localparam logic [2:0] MAINT_BUCKETS_WAIT = 3'd3;
  localparam logic [2:0] MAINT_STASH_WAIT = 3'd5;
  localparam logic [2:0] MAINT_CLAIM_WAIT = 3'd7;
  localparam logic [7:0] ST_INSERTED = 8'h02;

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

  // Keep every ready and valid low in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_seen |-> !(
      s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid ||
      sch_reg_ctx_desc_valid || sch_reg_ctx_desc_ready || sch_reg_ctx_enable_valid ||
      sch_reg_fau_mnt_valid || sch_reg_qm_sqtail_valid || sch_reg_qm_cqhead_valid || sch_reg_cpl_cqhead_valid ||
      (sch_reg_fau_ecc_inject != 2'b00)))
  else $error("sch_reg: ready or valid asserted in reset");

  // AXI4-Lite responses hold until taken
  assert property (@(posedge clk) disable iff (!check_on)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("sch_reg: write response dropped or changed before bready");

  assert property (@(posedge clk) disable iff (!check_on)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("sch_reg: read response dropped or changed before rready");

  assert property (@(posedge clk) disable iff (!check_on) s_axil_awready == s_axil_wready)
  else $error("sch_reg: AW and W not accepted together");

  assert property (@(posedge clk) disable iff (!check_on)
      s_axil_awready |-> s_axil_awvalid && s_axil_wvalid)
  else $error("sch_reg: write accepted without address and data");

  assert property (@(posedge clk) disable iff (!check_on) s_axil_arready |-> s_axil_arvalid)
  else $error("sch_reg: read accepted without a request");

  // One access at a time, answered once
  int outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + int'(s_axil_arvalid && s_axil_arready) +
          int'(s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready) -
          int'(s_axil_rvalid && s_axil_rready) - int'(s_axil_bvalid && s_axil_bready);
    end
  end

  assert property (@(posedge clk) disable iff (!check_on) outstanding >= 0 && outstanding <= 1)
  else $error("sch_reg: %0d register accesses outstanding", outstanding);

  assert property (@(posedge clk) disable iff (!check_on)
      (s_axil_bvalid || s_axil_rvalid) |-> outstanding == 1)
  else $error("sch_reg: response without an accepted request");

  // Descriptor answer two cycles after the request
  assert property (@(posedge clk) disable iff (!check_on)
      sch_ctx_reg_desc_valid |-> ##2 sch_reg_ctx_desc_valid)
  else $error("sch_reg: descriptor answer missing");

  assert property (@(posedge clk) disable iff (!check_on) sch_reg_ctx_desc_valid |-> $past(
      sch_ctx_reg_desc_valid, 2
  ))
  else $error("sch_reg: descriptor answer without a request");

  // Enable and maintenance streams hold their payload
  assert property (@(posedge clk) disable iff (!check_on)
      sch_reg_ctx_enable_valid && !sch_ctx_reg_enable_ready |=>
      sch_reg_ctx_enable_valid && $stable(
      sch_reg_ctx_enable_table
  ))
  else $error("sch_reg: enable request dropped or changed");

  assert property (@(posedge clk) disable iff (!check_on)
      sch_reg_fau_mnt_valid && !sch_fau_reg_mnt_ready |=> sch_reg_fau_mnt_valid &&
      $stable(
      sch_reg_fau_mnt_op
  ) && $stable(
      sch_reg_fau_mnt_base
  ) && $stable(
      sch_reg_fau_mnt_mask
  ))
  else $error("sch_reg: maintenance request dropped or changed");

  assert property (@(posedge clk) disable iff (!check_on)
      sch_reg_fau_mnt_valid |-> (sch_reg_fau_mnt_base & sch_reg_fau_mnt_mask) == 42'd0)
  else $error("sch_reg: maintenance base has bits inside its mask");

  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_reg_mnt_done |-> (maint_state == MAINT_BUCKETS_WAIT) ||
      (maint_state == MAINT_STASH_WAIT) || (maint_state == MAINT_CLAIM_WAIT))
  else $error("sch_reg: maintenance done without a request");

  assert property (@(posedge clk) disable iff (!check_on) maint_fifo_count <= 7'(TABLES))
  else $error("sch_reg: maintenance FIFO over one entry per table");

  // Statistics events never lost
  assert property (@(posedge clk) disable iff (!check_on)
      stat_fifo_count <= 5'(STAT_FIFO_DEPTH) &&
      !(sch_cpl_reg_stat_valid && stat_fifo_count == 5'(STAT_FIFO_DEPTH)))
  else $error("sch_reg: statistics event FIFO overflow");

  assert property (@(posedge clk) disable iff (!check_on)
      sch_cpl_reg_stat_valid && sch_cpl_reg_stat_status == ST_INSERTED |->
      sch_cpl_reg_stat_kicks <= 4'd8)
  else $error("sch_reg: INSERTED event with more than eight kicks");

  // Error log count and drops
  assert property (@(posedge clk) disable iff (!check_on) errlog_count <= 6'(ERRLOG_DEPTH))
  else $error("sch_reg: error log count %0d", errlog_count);

  assert property (@(posedge clk) disable iff (!check_on)
      errlog_taken != errlog_arrived |-> {2'b00, errlog_taken} == errlog_free)
  else $error("sch_reg: error record dropped while the log had room");

  // In-flight counts stay in range
  assert property (@(posedge clk) disable iff (!check_on)
      sch_cpl_reg_stat_valid && sch_cpl_reg_stat_counted &&
      !(sch_ctx_reg_inflight_valid && sch_ctx_reg_inflight_table == sch_cpl_reg_stat_table) |->
      !inflight_zero[sch_cpl_reg_stat_table])
  else $error("sch_reg: in-flight count of table %0d below zero", sch_cpl_reg_stat_table);

  // Table state invariants
  assert property (@(posedge clk) disable iff (!check_on) (table_ready & ~table_enable) == 64'd0)
  else $error("sch_reg: table ready while disabled");

  assert property (@(posedge clk) disable iff (!check_on) (enable_pending & ~table_enable) == 64'd0)
  else $error("sch_reg: enable pending on a disabled table");

  assert property (@(posedge clk) disable iff (!check_on) (table_ready & enable_pending) == 64'd0)
  else $error("sch_reg: table ready before its repair ran");

  assert property (@(posedge clk) disable iff (!check_on) (enable_busy & ~table_enable) == 64'd0)
  else $error("sch_reg: enable still running on a disabled table");

  // Move the log only while no table can use it
  assert property (@(posedge clk) disable iff (!check_on)
      sch_reg_mov_logbase != $past(sch_reg_mov_logbase) |-> $past(desc_locked) == 64'd0)
  else $error("sch_reg: move log base changed while a table could use it");

  // Move a queue's rings only once it is disabled and idle
  wire [15:0] queue_parked = ~sch_reg_q_enable & sch_qm_reg_q_idle & sch_cpl_reg_q_idle;

  for (genvar q = 0; q < 16; q++) begin : g_queue_base
    assert property (@(posedge clk) disable iff (!check_on)
        (sch_reg_q_sqbase[q*42+:42] != $past(sch_reg_q_sqbase[q*42+:42]) ||
         sch_reg_q_cqbase[q*42+:42] != $past(sch_reg_q_cqbase[q*42+:42])) |->
        $past(queue_parked[q]))
    else $error("sch_reg: rings of queue %0d moved while it was in use", q);
  end

  assert property (@(posedge clk) disable iff (!check_on)
      sch_reg_ctx_enable_valid |-> enable_busy[sch_reg_ctx_enable_table])
  else $error("sch_reg: enable request not tracked");

  // A queue starts fetching only after a claim of its rings ended clean, and
  // one claim runs at a time
  a_queue_enable_claimed :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_reg_q_enable & ~$past(sch_reg_q_enable)) != 16'd0 |->
      $past(claim_done && !claim_lost && (queue_claim != 16'd0)))
  else $error("sch_reg: queue enabled without a clean claim of its rings");

  a_one_claim :
  assert property (@(posedge clk) disable iff (!check_on)
      $onehot0(queue_claim) && !((queue_claim != 16'd0) && log_claiming))
  else $error("sch_reg: two claims at once");

  // No table enable reaches sch_ctx while the move log is claimed
  a_log_claim_holds_enable :
  assert property (@(posedge clk) disable iff (!check_on)
      log_claiming |-> !(sch_reg_ctx_enable_valid && !$past(sch_reg_ctx_enable_valid)))
  else $error("sch_reg: table enable sent while the move log is claimed");

  // Claimed rings are refused to the host
  a_claim_busy :
  assert property (@(posedge clk) disable iff (!check_on)
      $past(queue_claim) != 16'd0 |-> (sch_reg_fau_queue_busy & $past(queue_claim)) ==
      $past(queue_claim))
  else $error("sch_reg: claimed rings not shown busy to sch_fau");

  // Cover the contended cases
  cover property (@(posedge clk) disable iff (!check_on) claim_done && claim_lost);

  cover property (@(posedge clk) disable iff (!check_on)
      sch_cpl_reg_stat_valid && stat_fifo_count >= 5'd4);
  cover property (@(posedge clk) disable iff (!check_on) errlog_taken != errlog_arrived);
  cover property (@(posedge clk) disable iff (!check_on) s_axil_bvalid && s_axil_bresp == 2'b10);

endmodule

bind sch_reg sch_reg_checker u_sch_reg_checker (
    .*,
    .stat_fifo_count (stat_fifo_count),
    .errlog_count    (errlog_count),
    .errlog_arrived  (u_errlog.arrived),
    .errlog_taken    (u_errlog.taken),
    .errlog_free     (u_errlog.free),
    .inflight_zero   (u_tables.inflight_zero),
    .table_enable    (u_tables.sch_reg_table_enable),
    .table_ready     (table_ready),
    .enable_pending  (u_tables.enable_pending),
    .enable_busy     (u_tables.enable_busy),
    .desc_locked     (desc_locked),
    .maint_fifo_count(u_maint.fifo_count),
    .maint_state     (u_maint.state),
    .queue_claim     (queue_claim),
    .claim_done      (claim_done),
    .claim_lost      (claim_lost),
    .log_claiming    (u_tables.log_claiming)
);

// Access sequence of the register slave
module sch_reg_slave_checker (
    input logic clk,
    input logic rst_n,
    input logic [2:0] state,
    input logic sch_reg_init_busy,
    input logic s_axil_awready,
    input logic s_axil_arready,
    input logic sch_reg_desc_req,
    input logic sch_reg_tctl_req,
    input logic sch_reg_queue_req,
    input logic sch_reg_stat_req,
    input logic sch_reg_global_decode
);

  localparam logic [2:0] ST_WAIT = 3'd5;
  localparam logic [2:0] ST_RESP = 3'd6;

  logic reset_seen;
  logic check_on;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign check_on = rst_n && reset_seen;

  a_state_legal :
  assert property (@(posedge clk) disable iff (!check_on) state <= ST_RESP)
  else $error("sch_reg_slave: state %0d", state);

  // Nothing is accepted while the rows are cleared
  a_init_quiet :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_reg_init_busy |-> !s_axil_awready && !s_axil_arready)
  else $error("sch_reg_slave: access accepted during the row clear");

  // One unit request per access, and the slave then waits for it
  a_one_unit :
  assert property (@(posedge clk) disable iff (!check_on) $onehot0(
      {sch_reg_desc_req, sch_reg_tctl_req, sch_reg_queue_req, sch_reg_stat_req}
  ) && !((sch_reg_desc_req || sch_reg_tctl_req || sch_reg_queue_req || sch_reg_stat_req) &&
         sch_reg_global_decode))
  else $error("sch_reg_slave: two targets for one access");
  a_unit_wait :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_reg_desc_req || sch_reg_tctl_req || sch_reg_queue_req || sch_reg_stat_req) |->
      state == ST_WAIT)
  else $error("sch_reg_slave: unit request outside the wait state");

endmodule

// Strobes of the global registers
module sch_reg_global_checker (
    input logic clk,
    input logic rst_n,
    input logic sch_reg_errlog_pop,
    input logic sch_reg_errlog_ovf_clear,
    input logic [1:0] sch_reg_fau_ecc_inject,
    input logic [63:0] sch_reg_resize_clear,
    input logic [15:0] sch_reg_cpl_event_irq
);

  logic reset_seen;
  logic check_on;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign check_on = rst_n && reset_seen;

  // Write strobes last one cycle
  a_pulses :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_reg_errlog_pop || sch_reg_errlog_ovf_clear || sch_reg_fau_ecc_inject != 2'b00 ||
       sch_reg_resize_clear != 64'd0) |=> !sch_reg_errlog_pop && !sch_reg_errlog_ovf_clear &&
      sch_reg_fau_ecc_inject == 2'b00 && sch_reg_resize_clear == 64'd0)
  else $error("sch_reg_global: write strobe held for two cycles");

  // Events go to at most two queues
  a_event_queues :
  assert property (@(posedge clk) disable iff (!check_on) $countones(
      sch_reg_cpl_event_irq
  ) <= 2)
  else $error("sch_reg_global: event interrupt on more than two queues");

endmodule

bind sch_reg_slave sch_reg_slave_checker u_sch_reg_slave_checker (.*);
bind sch_reg_global sch_reg_global_checker u_sch_reg_global_checker (.*);
