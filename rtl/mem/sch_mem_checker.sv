// sch_mem assertions
module sch_mem_checker (
    input logic clk,
    input logic rst_n,

    input logic         sch_fau_mem_rd_valid,
    input logic         sch_mem_fau_rd_ready,
    input logic [  7:0] sch_fau_mem_rd_tag,
    input logic         sch_mem_fau_rdrsp_valid,
    input logic         sch_fau_mem_rdrsp_ready,
    input logic [  7:0] sch_mem_fau_rdrsp_tag,
    input logic [511:0] sch_mem_fau_rdrsp_data,
    input logic [  1:0] sch_mem_fau_rdrsp_err,
    input logic         sch_qm_mem_rd_valid,
    input logic         sch_mem_qm_rd_ready,
    input logic [  7:0] sch_qm_mem_rd_tag,
    input logic         sch_mem_qm_rdrsp_valid,
    input logic         sch_qm_mem_rdrsp_ready,
    input logic [  7:0] sch_mem_qm_rdrsp_tag,
    input logic [511:0] sch_mem_qm_rdrsp_data,
    input logic [  1:0] sch_mem_qm_rdrsp_err,
    input logic         sch_cmp_mem_rd_valid,
    input logic         sch_mem_cmp_rd_ready,
    input logic [  7:0] sch_cmp_mem_rd_tag,
    input logic         sch_mem_cmp_rdrsp_valid,
    input logic         sch_cmp_mem_rdrsp_ready,
    input logic [  7:0] sch_mem_cmp_rdrsp_tag,
    input logic [511:0] sch_mem_cmp_rdrsp_data,
    input logic [  1:0] sch_mem_cmp_rdrsp_err,
    input logic         sch_mov_mem_rd_valid,
    input logic         sch_mem_mov_rd_ready,
    input logic [  7:0] sch_mov_mem_rd_tag,
    input logic         sch_mem_mov_rdrsp_valid,
    input logic         sch_mov_mem_rdrsp_ready,
    input logic [  7:0] sch_mem_mov_rdrsp_tag,
    input logic [511:0] sch_mem_mov_rdrsp_data,
    input logic [  1:0] sch_mem_mov_rdrsp_err,

    input logic        sch_fau_mem_wr_valid,
    input logic        sch_mem_fau_wr_ready,
    input logic [41:0] sch_fau_mem_wr_addr,
    input logic [ 7:0] sch_fau_mem_wr_tag,
    input logic        sch_mem_fau_wrrsp_valid,
    input logic        sch_fau_mem_wrrsp_ready,
    input logic [ 7:0] sch_mem_fau_wrrsp_tag,
    input logic [ 1:0] sch_mem_fau_wrrsp_err,
    input logic        sch_cpl_mem_wr_valid,
    input logic        sch_mem_cpl_wr_ready,
    input logic [41:0] sch_cpl_mem_wr_addr,
    input logic [ 7:0] sch_cpl_mem_wr_tag,
    input logic        sch_mem_cpl_wrrsp_valid,
    input logic        sch_cpl_mem_wrrsp_ready,
    input logic [ 7:0] sch_mem_cpl_wrrsp_tag,
    input logic [ 1:0] sch_mem_cpl_wrrsp_err,
    input logic        sch_mov_mem_wr_valid,
    input logic        sch_mem_mov_wr_ready,
    input logic [41:0] sch_mov_mem_wr_addr,
    input logic [ 7:0] sch_mov_mem_wr_tag,
    input logic        sch_mem_mov_wrrsp_valid,
    input logic        sch_mov_mem_wrrsp_ready,
    input logic [ 7:0] sch_mem_mov_wrrsp_tag,
    input logic [ 1:0] sch_mem_mov_wrrsp_err,

    input logic [  7:0] m0_axi_awid,
    input logic [ 47:0] m0_axi_awaddr,
    input logic [  7:0] m0_axi_awlen,
    input logic [  2:0] m0_axi_awsize,
    input logic [  1:0] m0_axi_awburst,
    input logic         m0_axi_awvalid,
    input logic         m0_axi_awready,
    input logic [511:0] m0_axi_wdata,
    input logic [ 63:0] m0_axi_wstrb,
    input logic         m0_axi_wlast,
    input logic         m0_axi_wvalid,
    input logic         m0_axi_wready,
    input logic [  7:0] m0_axi_bid,
    input logic         m0_axi_bvalid,
    input logic         m0_axi_bready,
    input logic [  7:0] m0_axi_arid,
    input logic [ 47:0] m0_axi_araddr,
    input logic [  7:0] m0_axi_arlen,
    input logic [  2:0] m0_axi_arsize,
    input logic [  1:0] m0_axi_arburst,
    input logic         m0_axi_arvalid,
    input logic         m0_axi_arready,
    input logic [  7:0] m0_axi_rid,
    input logic         m0_axi_rvalid,
    input logic         m0_axi_rready,

    input logic [  7:0] m1_axi_awid,
    input logic [ 47:0] m1_axi_awaddr,
    input logic [  7:0] m1_axi_awlen,
    input logic [  2:0] m1_axi_awsize,
    input logic [  1:0] m1_axi_awburst,
    input logic         m1_axi_awvalid,
    input logic         m1_axi_awready,
    input logic [511:0] m1_axi_wdata,
    input logic [ 63:0] m1_axi_wstrb,
    input logic         m1_axi_wlast,
    input logic         m1_axi_wvalid,
    input logic         m1_axi_wready,
    input logic [  7:0] m1_axi_bid,
    input logic         m1_axi_bvalid,
    input logic         m1_axi_bready,
    input logic [  7:0] m1_axi_arid,
    input logic [ 47:0] m1_axi_araddr,
    input logic [  7:0] m1_axi_arlen,
    input logic [  2:0] m1_axi_arsize,
    input logic [  1:0] m1_axi_arburst,
    input logic         m1_axi_arvalid,
    input logic         m1_axi_arready,
    input logic [  7:0] m1_axi_rid,
    input logic         m1_axi_rvalid,
    input logic         m1_axi_rready,

    input logic        sch_mem_reg_err_valid,
    input logic [47:0] sch_mem_reg_err_info,

    // Tracking tables inside the port engines
    input logic       rd0_issue,
    input logic [6:0] rd0_issue_id,
    input logic       rd0_retire,
    input logic [6:0] rd0_retire_id,
    input logic [7:0] rd0_free_count,
    input logic       rd1_issue,
    input logic [6:0] rd1_issue_id,
    input logic       rd1_retire,
    input logic [6:0] rd1_retire_id,
    input logic [7:0] rd1_free_count,
    input logic       wr0_issue,
    input logic [5:0] wr0_issue_slot,
    input logic [7:0] wr0_issue_id,
    input logic       wr0_retire,
    input logic [5:0] wr0_retire_slot,
    input logic [7:0] wr0_retire_id,
    input logic [6:0] wr0_free_count,
    input logic       wr1_issue,
    input logic [5:0] wr1_issue_slot,
    input logic [7:0] wr1_issue_id,
    input logic       wr1_retire,
    input logic [5:0] wr1_retire_slot,
    input logic [7:0] wr1_retire_id,
    input logic [6:0] wr1_free_count
);

  localparam int RD_IDS = 128;
  localparam int WR_SLOTS = 64;

  // Group the client handshakes
  localparam int RD_CLIENTS = 4;
  localparam int WR_CLIENTS = 3;

  logic [RD_CLIENTS-1:0] rd_req_hs;
  logic [RD_CLIENTS-1:0] rd_rsp_valid;
  logic [RD_CLIENTS-1:0] rd_rsp_ready;
  logic [RD_CLIENTS-1:0][7:0] rd_req_tag;
  logic [RD_CLIENTS-1:0][7:0] rd_rsp_tag;
  logic [WR_CLIENTS-1:0] wr_req_hs;
  logic [WR_CLIENTS-1:0] wr_rsp_valid;
  logic [WR_CLIENTS-1:0] wr_rsp_ready;
  logic [WR_CLIENTS-1:0][7:0] wr_req_tag;
  logic [WR_CLIENTS-1:0][41:0] wr_req_line;
  logic [WR_CLIENTS-1:0][7:0] wr_rsp_tag;

  assign rd_req_hs = {
    sch_mov_mem_rd_valid && sch_mem_mov_rd_ready,
    sch_cmp_mem_rd_valid && sch_mem_cmp_rd_ready,
    sch_qm_mem_rd_valid && sch_mem_qm_rd_ready,
    sch_fau_mem_rd_valid && sch_mem_fau_rd_ready
  };
  assign rd_rsp_valid = {
    sch_mem_mov_rdrsp_valid, sch_mem_cmp_rdrsp_valid, sch_mem_qm_rdrsp_valid, sch_mem_fau_rdrsp_valid
  };
  assign rd_rsp_ready = {
    sch_mov_mem_rdrsp_ready, sch_cmp_mem_rdrsp_ready, sch_qm_mem_rdrsp_ready, sch_fau_mem_rdrsp_ready
  };
  assign rd_req_tag[0] = sch_fau_mem_rd_tag;
  assign rd_req_tag[1] = sch_qm_mem_rd_tag;
  assign rd_req_tag[2] = sch_cmp_mem_rd_tag;
  assign rd_req_tag[3] = sch_mov_mem_rd_tag;
  assign rd_rsp_tag[0] = sch_mem_fau_rdrsp_tag;
  assign rd_rsp_tag[1] = sch_mem_qm_rdrsp_tag;
  assign rd_rsp_tag[2] = sch_mem_cmp_rdrsp_tag;
  assign rd_rsp_tag[3] = sch_mem_mov_rdrsp_tag;

  assign wr_req_hs = {
    sch_mov_mem_wr_valid && sch_mem_mov_wr_ready,
    sch_cpl_mem_wr_valid && sch_mem_cpl_wr_ready,
    sch_fau_mem_wr_valid && sch_mem_fau_wr_ready
  };
  assign wr_rsp_valid = {sch_mem_mov_wrrsp_valid, sch_mem_cpl_wrrsp_valid, sch_mem_fau_wrrsp_valid};
  assign wr_rsp_ready = {sch_mov_mem_wrrsp_ready, sch_cpl_mem_wrrsp_ready, sch_fau_mem_wrrsp_ready};
  assign wr_req_tag[0] = sch_fau_mem_wr_tag;
  assign wr_req_tag[1] = sch_cpl_mem_wr_tag;
  assign wr_req_tag[2] = sch_mov_mem_wr_tag;
  assign wr_req_line[0] = sch_fau_mem_wr_addr;
  assign wr_req_line[1] = sch_cpl_mem_wr_addr;
  assign wr_req_line[2] = sch_mov_mem_wr_addr;
  assign wr_rsp_tag[0] = sch_mem_fau_wrrsp_tag;
  assign wr_rsp_tag[1] = sch_mem_cpl_wrrsp_tag;
  assign wr_rsp_tag[2] = sch_mem_mov_wrrsp_tag;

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
      sch_mem_fau_rd_ready || sch_mem_qm_rd_ready || sch_mem_cmp_rd_ready ||
      sch_mem_mov_rd_ready || sch_mem_fau_wr_ready || sch_mem_cpl_wr_ready ||
      sch_mem_mov_wr_ready || (|rd_rsp_valid) || (|wr_rsp_valid) ||
      m0_axi_awvalid || m0_axi_wvalid || m0_axi_arvalid || m0_axi_bready || m0_axi_rready ||
      m1_axi_awvalid || m1_axi_wvalid || m1_axi_arvalid || m1_axi_bready || m1_axi_rready))
  else $error("sch_mem: ready or valid asserted in reset");

  // AXI master request channels hold until accepted
  a_m0_ar_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      m0_axi_arvalid && !m0_axi_arready |=> m0_axi_arvalid && $stable(
      {m0_axi_arid, m0_axi_araddr}
  ))
  else $error("sch_mem: m0 AR dropped or changed before ARREADY");
  a_m1_ar_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      m1_axi_arvalid && !m1_axi_arready |=> m1_axi_arvalid && $stable(
      {m1_axi_arid, m1_axi_araddr}
  ))
  else $error("sch_mem: m1 AR dropped or changed before ARREADY");
  a_m0_aw_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      m0_axi_awvalid && !m0_axi_awready |=> m0_axi_awvalid && $stable(
      {m0_axi_awid, m0_axi_awaddr}
  ))
  else $error("sch_mem: m0 AW dropped or changed before AWREADY");
  a_m1_aw_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      m1_axi_awvalid && !m1_axi_awready |=> m1_axi_awvalid && $stable(
      {m1_axi_awid, m1_axi_awaddr}
  ))
  else $error("sch_mem: m1 AW dropped or changed before AWREADY");
  a_m0_w_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      m0_axi_wvalid && !m0_axi_wready |=> m0_axi_wvalid && $stable(
      {m0_axi_wdata, m0_axi_wstrb}
  ))
  else $error("sch_mem: m0 W dropped or changed before WREADY");
  a_m1_w_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      m1_axi_wvalid && !m1_axi_wready |=> m1_axi_wvalid && $stable(
      {m1_axi_wdata, m1_axi_wstrb}
  ))
  else $error("sch_mem: m1 W dropped or changed before WREADY");

  // Single aligned beats only
  a_m0_ar_shape :
  assert property (@(posedge clk) disable iff (!check_on) m0_axi_arvalid |->
      m0_axi_arlen == 8'd0 && m0_axi_arsize == 3'd6 && m0_axi_arburst == 2'b01 &&
      m0_axi_araddr[5:0] == 6'd0)
  else $error("sch_mem: m0 AR shape");
  a_m1_ar_shape :
  assert property (@(posedge clk) disable iff (!check_on) m1_axi_arvalid |->
      m1_axi_arlen == 8'd0 && m1_axi_arsize == 3'd6 && m1_axi_arburst == 2'b01 &&
      m1_axi_araddr[5:0] == 6'd0)
  else $error("sch_mem: m1 AR shape");
  a_m0_aw_shape :
  assert property (@(posedge clk) disable iff (!check_on) m0_axi_awvalid |->
      m0_axi_awlen == 8'd0 && m0_axi_awsize == 3'd6 && m0_axi_awburst == 2'b01 &&
      m0_axi_awaddr[5:0] == 6'd0)
  else $error("sch_mem: m0 AW shape");
  a_m1_aw_shape :
  assert property (@(posedge clk) disable iff (!check_on) m1_axi_awvalid |->
      m1_axi_awlen == 8'd0 && m1_axi_awsize == 3'd6 && m1_axi_awburst == 2'b01 &&
      m1_axi_awaddr[5:0] == 6'd0)
  else $error("sch_mem: m1 AW shape");
  a_m0_wlast :
  assert property (@(posedge clk) disable iff (!check_on) m0_axi_wvalid |-> m0_axi_wlast)
  else $error("sch_mem: m0 WLAST low");
  a_m1_wlast :
  assert property (@(posedge clk) disable iff (!check_on) m1_axi_wvalid |-> m1_axi_wlast)
  else $error("sch_mem: m1 WLAST low");

  // Count AW and W acceptances so W is never presented ahead of its AW
  logic [7:0] m0_aw_done, m0_w_done, m1_aw_done, m1_w_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m0_aw_done <= '0;
      m0_w_done  <= '0;
      m1_aw_done <= '0;
      m1_w_done  <= '0;
    end else begin
      m0_aw_done <= m0_aw_done + 8'(m0_axi_awvalid && m0_axi_awready);
      m0_w_done  <= m0_w_done + 8'(m0_axi_wvalid && m0_axi_wready);
      m1_aw_done <= m1_aw_done + 8'(m1_axi_awvalid && m1_axi_awready);
      m1_w_done  <= m1_w_done + 8'(m1_axi_wvalid && m1_axi_wready);
    end
  end

  a_m0_w_after_aw :
  assert property (@(posedge clk) disable iff (!check_on)
      m0_axi_wvalid |-> m0_axi_awvalid || (m0_aw_done != m0_w_done))
  else $error("sch_mem: m0 W presented before its AW");
  a_m1_w_after_aw :
  assert property (@(posedge clk) disable iff (!check_on)
      m1_axi_wvalid |-> m1_axi_awvalid || (m1_aw_done != m1_w_done))
  else $error("sch_mem: m1 W presented before its AW");

  // Read IDs unique among reads in flight, as seen on the bus
  logic [255:0] m0_rid_live, m1_rid_live;
  logic m0_ar_hs, m1_ar_hs, m0_r_hs, m1_r_hs;

  assign m0_ar_hs = m0_axi_arvalid && m0_axi_arready;
  assign m1_ar_hs = m1_axi_arvalid && m1_axi_arready;
  assign m0_r_hs  = m0_axi_rvalid && m0_axi_rready;
  assign m1_r_hs  = m1_axi_rvalid && m1_axi_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m0_rid_live <= '0;
      m1_rid_live <= '0;
    end else begin
      if (m0_r_hs) m0_rid_live[m0_axi_rid] <= 1'b0;
      if (m1_r_hs) m1_rid_live[m1_axi_rid] <= 1'b0;
      if (m0_ar_hs) m0_rid_live[m0_axi_arid] <= 1'b1;
      if (m1_ar_hs) m1_rid_live[m1_axi_arid] <= 1'b1;
    end
  end

  a_m0_arid_unique :
  assert property (@(posedge clk) disable iff (!check_on) m0_ar_hs |-> !m0_rid_live[m0_axi_arid])
  else $error("sch_mem: m0 ARID %0d reused while in flight", m0_axi_arid);
  a_m1_arid_unique :
  assert property (@(posedge clk) disable iff (!check_on) m1_ar_hs |-> !m1_rid_live[m1_axi_arid])
  else $error("sch_mem: m1 ARID %0d reused while in flight", m1_axi_arid);
  // Log a stray read beat on the next edge, and nothing else as a read stray
  logic m0_r_stray, m1_r_stray;
  assign m0_r_stray = m0_r_hs && !m0_rid_live[m0_axi_rid];
  assign m1_r_stray = m1_r_hs && !m1_rid_live[m1_axi_rid];

  a_m0_rid_stray_logged :
  assert property (@(posedge clk) disable iff (!check_on)
      m0_r_stray |=> sch_mem_reg_err_valid && sch_mem_reg_err_info[0])
  else $error("sch_mem: m0 stray RID %0d not logged", $past(m0_axi_rid));
  a_m1_rid_stray_logged :
  assert property (@(posedge clk) disable iff (!check_on)
      m1_r_stray |=> sch_mem_reg_err_valid && sch_mem_reg_err_info[1])
  else $error("sch_mem: m1 stray RID %0d not logged", $past(m1_axi_rid));
  a_m0_rid_stray_only :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_mem_reg_err_valid && sch_mem_reg_err_info[0] |-> $past(m0_r_stray))
  else $error("sch_mem: m0 read stray logged with no stray beat");
  a_m1_rid_stray_only :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_mem_reg_err_valid && sch_mem_reg_err_info[1] |-> $past(m1_r_stray))
  else $error("sch_mem: m1 read stray logged with no stray beat");
  a_m0_reads_bounded :
  assert property (@(posedge clk) disable iff (!check_on) $countones(m0_rid_live) <= RD_IDS)
  else $error("sch_mem: m0 over %0d reads in flight", RD_IDS);
  a_m1_reads_bounded :
  assert property (@(posedge clk) disable iff (!check_on) $countones(m1_rid_live) <= RD_IDS)
  else $error("sch_mem: m1 over %0d reads in flight", RD_IDS);

  // Read tracking tables: issue takes an idle entry, retire frees a busy one
  logic [RD_IDS-1:0] rd0_shadow, rd1_shadow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd0_shadow <= '0;
      rd1_shadow <= '0;
    end else begin
      if (rd0_retire) rd0_shadow[rd0_retire_id] <= 1'b0;
      if (rd1_retire) rd1_shadow[rd1_retire_id] <= 1'b0;
      if (rd0_issue) rd0_shadow[rd0_issue_id] <= 1'b1;
      if (rd1_issue) rd1_shadow[rd1_issue_id] <= 1'b1;
    end
  end

  a_rd0_issue_idle :
  assert property (@(posedge clk) disable iff (!check_on) rd0_issue |-> !rd0_shadow[rd0_issue_id])
  else $error("sch_mem: port 0 read table entry %0d issued twice", rd0_issue_id);
  a_rd1_issue_idle :
  assert property (@(posedge clk) disable iff (!check_on) rd1_issue |-> !rd1_shadow[rd1_issue_id])
  else $error("sch_mem: port 1 read table entry %0d issued twice", rd1_issue_id);
  a_rd0_retire_busy :
  assert property (@(posedge clk) disable iff (!check_on) rd0_retire |-> rd0_shadow[rd0_retire_id])
  else $error("sch_mem: port 0 read table entry %0d freed while idle", rd0_retire_id);
  a_rd1_retire_busy :
  assert property (@(posedge clk) disable iff (!check_on) rd1_retire |-> rd1_shadow[rd1_retire_id])
  else $error("sch_mem: port 1 read table entry %0d freed while idle", rd1_retire_id);
  a_rd0_free_count :
  assert property (@(posedge clk) disable iff (!check_on) 32'(rd0_free_count) + $countones(
      rd0_shadow
  ) == RD_IDS)
  else $error("sch_mem: port 0 read free list out of step with the table");
  a_rd1_free_count :
  assert property (@(posedge clk) disable iff (!check_on) 32'(rd1_free_count) + $countones(
      rd1_shadow
  ) == RD_IDS)
  else $error("sch_mem: port 1 read free list out of step with the table");

  // Write tracking tables: slots, and the ID each slot was issued under
  logic [WR_SLOTS-1:0] wr0_shadow, wr1_shadow;
  logic [7:0] wr0_slot_id[WR_SLOTS];
  logic [7:0] wr1_slot_id[WR_SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr0_shadow <= '0;
      wr1_shadow <= '0;
    end else begin
      if (wr0_retire) wr0_shadow[wr0_retire_slot] <= 1'b0;
      if (wr1_retire) wr1_shadow[wr1_retire_slot] <= 1'b0;
      if (wr0_issue) wr0_shadow[wr0_issue_slot] <= 1'b1;
      if (wr1_issue) wr1_shadow[wr1_issue_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (wr0_issue) wr0_slot_id[wr0_issue_slot] <= wr0_issue_id;
    if (wr1_issue) wr1_slot_id[wr1_issue_slot] <= wr1_issue_id;
  end

  a_wr0_issue_idle :
  assert property (@(posedge clk) disable iff (!check_on) wr0_issue |-> !wr0_shadow[wr0_issue_slot])
  else $error("sch_mem: port 0 write slot %0d issued twice", wr0_issue_slot);
  a_wr1_issue_idle :
  assert property (@(posedge clk) disable iff (!check_on) wr1_issue |-> !wr1_shadow[wr1_issue_slot])
  else $error("sch_mem: port 1 write slot %0d issued twice", wr1_issue_slot);
  a_wr0_retire_busy :
  assert property (@(posedge clk) disable iff (!check_on)
      wr0_retire |-> wr0_shadow[wr0_retire_slot] && wr0_slot_id[wr0_retire_slot] == wr0_retire_id)
  else $error("sch_mem: port 0 write slot %0d freed while idle or by another ID", wr0_retire_slot);
  a_wr1_retire_busy :
  assert property (@(posedge clk) disable iff (!check_on)
      wr1_retire |-> wr1_shadow[wr1_retire_slot] && wr1_slot_id[wr1_retire_slot] == wr1_retire_id)
  else $error("sch_mem: port 1 write slot %0d freed while idle or by another ID", wr1_retire_slot);
  a_wr0_free_count :
  assert property (@(posedge clk) disable iff (!check_on) 32'(wr0_free_count) + $countones(
      wr0_shadow
  ) == WR_SLOTS)
  else $error("sch_mem: port 0 write free list out of step with the table");
  a_wr1_free_count :
  assert property (@(posedge clk) disable iff (!check_on) 32'(wr1_free_count) + $countones(
      wr1_shadow
  ) == WR_SLOTS)
  else $error("sch_mem: port 1 write free list out of step with the table");

  // Writes to one line share an AWID while any of them is in flight
  int unsigned m0_line_count[logic [47:0]];
  int unsigned m1_line_count[logic [47:0]];
  logic [7:0] m0_line_id[logic [47:0]];
  logic [7:0] m1_line_id[logic [47:0]];
  logic [47:0] m0_id_lines[256][$];
  logic [47:0] m1_id_lines[256][$];
  logic m0_awid_ok, m1_awid_ok;

  always_comb begin
    m0_awid_ok = 1'b1;
    m1_awid_ok = 1'b1;
    if (m0_line_count.exists(m0_axi_awaddr) && m0_line_count[m0_axi_awaddr] != 0)
      m0_awid_ok = (m0_line_id[m0_axi_awaddr] == m0_axi_awid);
    if (m1_line_count.exists(m1_axi_awaddr) && m1_line_count[m1_axi_awaddr] != 0)
      m1_awid_ok = (m1_line_id[m1_axi_awaddr] == m1_axi_awid);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    logic [47:0] line;
    if (!rst_n) begin
      m0_line_count.delete();
      m1_line_count.delete();
      for (int i = 0; i < 256; i++) begin
        m0_id_lines[i].delete();
        m1_id_lines[i].delete();
      end
    end else begin
      if (m0_axi_bvalid && m0_axi_bready && m0_id_lines[m0_axi_bid].size() != 0) begin
        line = m0_id_lines[m0_axi_bid].pop_front();
        m0_line_count[line] = m0_line_count[line] - 1;
      end
      if (m1_axi_bvalid && m1_axi_bready && m1_id_lines[m1_axi_bid].size() != 0) begin
        line = m1_id_lines[m1_axi_bid].pop_front();
        m1_line_count[line] = m1_line_count[line] - 1;
      end
      if (m0_axi_awvalid && m0_axi_awready) begin
        if (!m0_line_count.exists(m0_axi_awaddr)) m0_line_count[m0_axi_awaddr] = 0;
        m0_line_count[m0_axi_awaddr] = m0_line_count[m0_axi_awaddr] + 1;
        m0_line_id[m0_axi_awaddr] = m0_axi_awid;
        m0_id_lines[m0_axi_awid].push_back(m0_axi_awaddr);
      end
      if (m1_axi_awvalid && m1_axi_awready) begin
        if (!m1_line_count.exists(m1_axi_awaddr)) m1_line_count[m1_axi_awaddr] = 0;
        m1_line_count[m1_axi_awaddr] = m1_line_count[m1_axi_awaddr] + 1;
        m1_line_id[m1_axi_awaddr] = m1_axi_awid;
        m1_id_lines[m1_axi_awid].push_back(m1_axi_awaddr);
      end
    end
  end

  a_m0_line_one_id :
  assert property (@(posedge clk) disable iff (!check_on)
      m0_axi_awvalid && m0_axi_awready |-> m0_awid_ok)
  else $error("sch_mem: m0 write to a line in flight under another AWID");
  a_m1_line_one_id :
  assert property (@(posedge clk) disable iff (!check_on)
      m1_axi_awvalid && m1_axi_awready |-> m1_awid_ok)
  else $error("sch_mem: m1 write to a line in flight under another AWID");

  // Every client request answered exactly once
  logic [255:0] rd_live[RD_CLIENTS];
  logic [255:0] wr_live[WR_CLIENTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < RD_CLIENTS; c++) rd_live[c] <= '0;
      for (int c = 0; c < WR_CLIENTS; c++) wr_live[c] <= '0;
    end else begin
      for (int c = 0; c < RD_CLIENTS; c++) begin
        if (rd_rsp_valid[c] && rd_rsp_ready[c]) rd_live[c][rd_rsp_tag[c]] <= 1'b0;
        if (rd_req_hs[c]) rd_live[c][rd_req_tag[c]] <= 1'b1;
      end
      for (int c = 0; c < WR_CLIENTS; c++) begin
        if (wr_rsp_valid[c] && wr_rsp_ready[c]) wr_live[c][wr_rsp_tag[c]] <= 1'b0;
        if (wr_req_hs[c]) wr_live[c][wr_req_tag[c]] <= 1'b1;
      end
    end
  end

  // Sequence numbers of client writes, for per-line order
  logic [31:0] wr_seq[WR_CLIENTS];
  logic [31:0] wr_tag_seq[WR_CLIENTS][256];
  logic [41:0] wr_tag_line[WR_CLIENTS][256];
  logic [WR_CLIENTS-1:0] wr_order_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < WR_CLIENTS; c++) wr_seq[c] <= '0;
    end else begin
      for (int c = 0; c < WR_CLIENTS; c++) begin
        if (wr_req_hs[c]) begin
          wr_seq[c] <= wr_seq[c] + 1;
          wr_tag_seq[c][wr_req_tag[c]] <= wr_seq[c];
          wr_tag_line[c][wr_req_tag[c]] <= wr_req_line[c];
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < WR_CLIENTS; c++) begin
      wr_order_ok[c] = 1'b1;
      for (int t = 0; t < 256; t++) begin
        if (wr_live[c][t] && t != int'(wr_rsp_tag[c]) &&
            wr_tag_line[c][t] == wr_tag_line[c][wr_rsp_tag[c]] &&
            wr_tag_seq[c][t] < wr_tag_seq[c][wr_rsp_tag[c]])
          wr_order_ok[c] = 1'b0;
      end
    end
  end

  generate
    for (genvar c = 0; c < RD_CLIENTS; c++) begin : g_rd
      a_tag_free :
      assert property (@(posedge clk) disable iff (!check_on)
          rd_req_hs[c] |-> !rd_live[c][rd_req_tag[c]] ||
          (rd_rsp_valid[c] && rd_rsp_ready[c] && rd_rsp_tag[c] == rd_req_tag[c]))
      else $error("sch_mem: read client %0d reused tag %0d while in flight", c, rd_req_tag[c]);
      a_answered_once :
      assert property (@(posedge clk) disable iff (!check_on)
          rd_rsp_valid[c] |-> rd_live[c][rd_rsp_tag[c]])
      else $error("sch_mem: read client %0d answered tag %0d with no request", c, rd_rsp_tag[c]);
      a_rsp_hold :
      assert property (@(posedge clk) disable iff (!check_on)
          rd_rsp_valid[c] && !rd_rsp_ready[c] |=> rd_rsp_valid[c] && $stable(
          rd_rsp_tag[c]
      ))
      else $error("sch_mem: read client %0d response changed before ready", c);
    end
    for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_wr
      a_tag_free :
      assert property (@(posedge clk) disable iff (!check_on)
          wr_req_hs[c] |-> !wr_live[c][wr_req_tag[c]] ||
          (wr_rsp_valid[c] && wr_rsp_ready[c] && wr_rsp_tag[c] == wr_req_tag[c]))
      else $error("sch_mem: write client %0d reused tag %0d while in flight", c, wr_req_tag[c]);
      a_answered_once :
      assert property (@(posedge clk) disable iff (!check_on)
          wr_rsp_valid[c] |-> wr_live[c][wr_rsp_tag[c]])
      else $error("sch_mem: write client %0d answered tag %0d with no request", c, wr_rsp_tag[c]);
      a_line_order :
      assert property (@(posedge clk) disable iff (!check_on) wr_rsp_valid[c] |-> wr_order_ok[c])
      else
        $error(
            "sch_mem: write client %0d tag %0d answered ahead of an older write to its line",
            c,
            wr_rsp_tag[c]
        );
      a_rsp_hold :
      assert property (@(posedge clk) disable iff (!check_on)
          wr_rsp_valid[c] && !wr_rsp_ready[c] |=> wr_rsp_valid[c] && $stable(
          wr_rsp_tag[c]
      ))
      else $error("sch_mem: write client %0d response changed before ready", c);
    end
  endgenerate

  // Response payloads hold with their valid
  a_fau_rdrsp_data_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_mem_fau_rdrsp_valid && !sch_fau_mem_rdrsp_ready |=>
      $stable(
      {sch_mem_fau_rdrsp_data, sch_mem_fau_rdrsp_err}
  ))
  else $error("sch_mem: fau read data changed before ready");
  a_qm_rdrsp_data_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_mem_qm_rdrsp_valid && !sch_qm_mem_rdrsp_ready |=>
      $stable(
      {sch_mem_qm_rdrsp_data, sch_mem_qm_rdrsp_err}
  ))
  else $error("sch_mem: qm read data changed before ready");
  a_cmp_rdrsp_data_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_mem_cmp_rdrsp_valid && !sch_cmp_mem_rdrsp_ready |=>
      $stable(
      {sch_mem_cmp_rdrsp_data, sch_mem_cmp_rdrsp_err}
  ))
  else $error("sch_mem: cmp read data changed before ready");
  a_fau_wrrsp_err_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_mem_fau_wrrsp_valid && !sch_fau_mem_wrrsp_ready |=> $stable(
      sch_mem_fau_wrrsp_err
  ))
  else $error("sch_mem: fau write status changed before ready");
  a_cpl_wrrsp_err_hold :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_mem_cpl_wrrsp_valid && !sch_cpl_mem_wrrsp_ready |=> $stable(
      sch_mem_cpl_wrrsp_err
  ))
  else $error("sch_mem: cpl write status changed before ready");

endmodule

bind sch_mem sch_mem_checker u_sch_mem_checker (
    .*,
    .rd0_issue      (u_rd0.sch_mem_issue),
    .rd0_issue_id   (u_rd0.sch_mem_id_head),
    .rd0_retire     (u_rd0.sch_mem_retire),
    .rd0_retire_id  (u_rd0.sch_mem_r_index),
    .rd0_free_count (u_rd0.u_ids.sch_mem_count),
    .rd1_issue      (u_rd1.sch_mem_issue),
    .rd1_issue_id   (u_rd1.sch_mem_id_head),
    .rd1_retire     (u_rd1.sch_mem_retire),
    .rd1_retire_id  (u_rd1.sch_mem_r_index),
    .rd1_free_count (u_rd1.u_ids.sch_mem_count),
    .wr0_issue      (u_wr0.sch_mem_issue),
    .wr0_issue_slot (u_wr0.sch_mem_slot_head),
    .wr0_issue_id   ({2'b00, u_wr0.sch_mem_issue_id}),
    .wr0_retire     (u_wr0.sch_mem_retire),
    .wr0_retire_slot(u_wr0.sch_mem_b_slot),
    .wr0_retire_id  ({2'b00, u_wr0.sch_mem_b_id}),
    .wr0_free_count (u_wr0.u_slots.sch_mem_count),
    .wr1_issue      (u_wr1.sch_mem_issue),
    .wr1_issue_slot (u_wr1.sch_mem_slot_head),
    .wr1_issue_id   ({2'b00, u_wr1.sch_mem_issue_id}),
    .wr1_retire     (u_wr1.sch_mem_retire),
    .wr1_retire_slot(u_wr1.sch_mem_b_slot),
    .wr1_retire_id  ({2'b00, u_wr1.sch_mem_b_id}),
    .wr1_free_count (u_wr1.u_slots.sch_mem_count)
);
