// Handshake trace of the unit boundaries

// Print every handshake of the units and ports with its cycle, under +TRACE,
// so that runs of two simulators can be compared line by line
bit trace_on = $test$plusargs("TRACE");

// The gate-level bench leaves the probes out, because the netlist renames the
// wires between units
`ifndef TB_TOP_GATES

always @(posedge clk) begin
  if (trace_on && rst_n) begin
    if (u_dut.sch_reg_ctx_desc_valid) $display("trace %0d reg_ctx_desc", cycle);
    if (u_dut.sch_reg_ctx_enable_valid && u_dut.sch_ctx_reg_enable_ready)
      $display("trace %0d reg_ctx_enable", cycle);
    if (u_dut.sch_reg_qm_sqtail_valid) $display("trace %0d reg_qm_sqtail", cycle);
    if (u_dut.sch_reg_qm_cqhead_valid) $display("trace %0d reg_qm_cqhead", cycle);
    if (u_dut.sch_reg_cpl_cqhead_valid) $display("trace %0d reg_cpl_cqhead", cycle);
    if (u_dut.sch_reg_fau_mnt_valid && u_dut.sch_fau_reg_mnt_ready)
      $display("trace %0d reg_fau_mnt", cycle);
    if (u_dut.sch_qm_reg_err_valid) $display("trace %0d qm_reg_err", cycle);
    if (u_dut.sch_qm_mem_rd_valid && u_dut.sch_mem_qm_rd_ready)
      $display("trace %0d qm_mem_rd %0h", cycle, u_dut.sch_qm_mem_rd_addr);
    if (u_dut.sch_qm_ctx_cmd_valid && u_dut.sch_ctx_qm_cmd_ready)
      $display("trace %0d qm_ctx_cmd %0h", cycle, u_dut.sch_qm_ctx_cmd_cmd[63:32]);
    if (u_dut.sch_qm_cpl_ferr_valid && u_dut.sch_cpl_qm_ferr_ready)
      $display("trace %0d qm_cpl_ferr", cycle);
    if (u_dut.sch_ctx_reg_desc_valid && u_dut.sch_reg_ctx_desc_ready)
      $display("trace %0d ctx_reg_desc", cycle);
    if (u_dut.sch_ctx_reg_inflight_valid) $display("trace %0d ctx_reg_inflight", cycle);
    if (u_dut.sch_ctx_reg_ready_valid) $display("trace %0d ctx_reg_ready", cycle);
    if (u_dut.sch_ctx_reg_resize_valid) $display("trace %0d ctx_reg_resize", cycle);
    if (u_dut.sch_ctx_hash_req_valid && u_dut.sch_hash_ctx_req_ready)
      $display("trace %0d ctx_hash_req %0d", cycle, u_dut.sch_ctx_hash_req_ctx);
    if (u_dut.sch_ctx_cmp_key_valid) $display("trace %0d ctx_cmp_key", cycle);
    if (u_dut.sch_ctx_cmp_setup_valid) $display("trace %0d ctx_cmp_setup", cycle);
    if (u_dut.sch_ctx_fau_req_valid && u_dut.sch_fau_ctx_req_ready)
      $display(
          "trace %0d ctx_fau_req %0h %0h %0h",
          cycle,
          u_dut.sch_ctx_fau_req_tag,
          u_dut.sch_ctx_fau_req_line0,
          u_dut.sch_ctx_fau_req_line1
      );
    if (u_dut.sch_ctx_bfs_req_valid && u_dut.sch_bfs_ctx_req_ready)
      $display("trace %0d ctx_bfs_req", cycle);
    if (u_dut.sch_ctx_mov_lock_valid) $display("trace %0d ctx_mov_lock", cycle);
    if (u_dut.sch_ctx_mov_repair_valid && u_dut.sch_mov_ctx_repair_ready)
      $display("trace %0d ctx_mov_repair", cycle);
    if (u_dut.sch_ctx_cpl_done_valid && u_dut.sch_cpl_ctx_done_ready)
      $display("trace %0d ctx_cpl_done %0h", cycle, u_dut.sch_ctx_cpl_done_cmdid);
    if (u_dut.sch_ctx_reg_err_valid) $display("trace %0d ctx_reg_err", cycle);
    if (u_dut.sch_hash_ctx_rsp_valid && u_dut.sch_ctx_hash_rsp_ready)
      $display("trace %0d hash_ctx_rsp %0d", cycle, u_dut.sch_hash_ctx_rsp_ctx);
    if (u_dut.sch_hash_bfs_rsp_valid && u_dut.sch_bfs_hash_rsp_ready)
      $display("trace %0d hash_bfs_rsp", cycle);
    if (u_dut.sch_hash_mov_rsp_valid && u_dut.sch_mov_hash_rsp_ready)
      $display("trace %0d hash_mov_rsp", cycle);
    if (u_dut.sch_cmp_ctx_rsp_valid && u_dut.sch_ctx_cmp_rsp_ready)
      $display("trace %0d cmp_ctx_rsp %0d", cycle, u_dut.sch_cmp_ctx_rsp_ctx);
    if (u_dut.sch_cmp_ctx_raw_valid) $display("trace %0d cmp_ctx_raw", cycle);
    if (u_dut.sch_cmp_mem_rd_valid && u_dut.sch_mem_cmp_rd_ready)
      $display("trace %0d cmp_mem_rd", cycle);
    if (u_dut.sch_cmp_reg_err_valid) $display("trace %0d cmp_reg_err", cycle);
    if (u_dut.sch_bfs_fau_req_valid && u_dut.sch_fau_bfs_req_ready)
      $display("trace %0d bfs_fau_req", cycle);
    if (u_dut.sch_bfs_hash_req_valid && u_dut.sch_hash_bfs_req_ready)
      $display("trace %0d bfs_hash_req", cycle);
    if (u_dut.sch_bfs_mov_path_valid && u_dut.sch_mov_bfs_path_ready)
      $display("trace %0d bfs_mov_path", cycle);
    if (u_dut.sch_bfs_reg_err_valid) $display("trace %0d bfs_reg_err", cycle);
    if (u_dut.sch_mov_fau_req_valid && u_dut.sch_fau_mov_req_ready)
      $display("trace %0d mov_fau_req", cycle);
    if (u_dut.sch_mov_hash_req_valid && u_dut.sch_hash_mov_req_ready)
      $display("trace %0d mov_hash_req", cycle);
    if (u_dut.sch_mov_ctx_lock_valid && u_dut.sch_ctx_mov_lock_ready)
      $display("trace %0d mov_ctx_lock", cycle);
    if (u_dut.sch_mov_ctx_unlock_valid) $display("trace %0d mov_ctx_unlock", cycle);
    if (u_dut.sch_mov_ctx_done_valid && u_dut.sch_ctx_mov_done_ready)
      $display("trace %0d mov_ctx_done", cycle);
    if (u_dut.sch_mov_ctx_repair_done_valid) $display("trace %0d mov_ctx_repair_done", cycle);
    if (u_dut.sch_mov_mem_rd_valid && u_dut.sch_mem_mov_rd_ready)
      $display("trace %0d mov_mem_rd", cycle);
    if (u_dut.sch_mov_mem_wr_valid && u_dut.sch_mem_mov_wr_ready)
      $display("trace %0d mov_mem_wr", cycle);
    if (u_dut.sch_mov_reg_err_valid) $display("trace %0d mov_reg_err", cycle);
    if (u_dut.sch_cpl_qm_done_valid) $display("trace %0d cpl_qm_done", cycle);
    if (u_dut.sch_cpl_reg_stat_valid) $display("trace %0d cpl_reg_stat", cycle);
    if (u_dut.sch_cpl_reg_err_valid) $display("trace %0d cpl_reg_err", cycle);
    if (u_dut.sch_cpl_mem_wr_valid && u_dut.sch_mem_cpl_wr_ready)
      $display("trace %0d cpl_mem_wr", cycle);
    if (u_dut.sch_fau_mem_rd_valid && u_dut.sch_mem_fau_rd_ready)
      $display("trace %0d fau_mem_rd %0h", cycle, u_dut.sch_fau_mem_rd_addr);
    if (u_dut.sch_fau_mem_wr_valid && u_dut.sch_mem_fau_wr_ready)
      $display("trace %0d fau_mem_wr", cycle);
    if (u_dut.sch_fau_ctx_rsp_valid && u_dut.sch_ctx_fau_rsp_ready)
      $display("trace %0d fau_ctx_rsp", cycle);
    if (u_dut.sch_fau_cmp_rsp_valid && u_dut.sch_cmp_fau_rsp_ready)
      $display(
          "trace %0d fau_cmp_rsp %0h %0d",
          cycle,
          u_dut.sch_fau_cmp_rsp_tag,
          u_dut.sch_fau_cmp_rsp_last
      );
    if (u_dut.sch_fau_bfs_rsp_valid && u_dut.sch_bfs_fau_rsp_ready)
      $display("trace %0d fau_bfs_rsp", cycle);
    if (u_dut.sch_fau_mov_rsp_valid && u_dut.sch_mov_fau_rsp_ready)
      $display("trace %0d fau_mov_rsp", cycle);
    if (u_dut.sch_fau_reg_err_valid) $display("trace %0d fau_reg_err", cycle);
    if (u_dut.sch_mem_fau_rdrsp_valid && u_dut.sch_fau_mem_rdrsp_ready)
      $display("trace %0d mem_fau_rdrsp %0h", cycle, u_dut.sch_mem_fau_rdrsp_tag);
    if (u_dut.sch_mem_qm_rdrsp_valid && u_dut.sch_qm_mem_rdrsp_ready)
      $display("trace %0d mem_qm_rdrsp %0h", cycle, u_dut.sch_mem_qm_rdrsp_tag);
    if (u_dut.sch_mem_cmp_rdrsp_valid && u_dut.sch_cmp_mem_rdrsp_ready)
      $display("trace %0d mem_cmp_rdrsp", cycle);
    if (u_dut.sch_mem_mov_rdrsp_valid && u_dut.sch_mov_mem_rdrsp_ready)
      $display("trace %0d mem_mov_rdrsp", cycle);
    if (u_dut.sch_mem_fau_wrrsp_valid && u_dut.sch_fau_mem_wrrsp_ready)
      $display("trace %0d mem_fau_wrrsp", cycle);
    if (u_dut.sch_mem_cpl_wrrsp_valid && u_dut.sch_cpl_mem_wrrsp_ready)
      $display("trace %0d mem_cpl_wrrsp", cycle);
    if (u_dut.sch_mem_mov_wrrsp_valid && u_dut.sch_mov_mem_wrrsp_ready)
      $display("trace %0d mem_mov_wrrsp", cycle);
    if (u_dut.sch_mem_reg_err_valid) $display("trace %0d mem_reg_err", cycle);
    if (m0_axi_arvalid && m0_axi_arready)
      $display("trace %0d m0_ar %0h %0h", cycle, m0_axi_arid, m0_axi_araddr);
    if (m0_axi_awvalid && m0_axi_awready)
      $display("trace %0d m0_aw %0h %0h", cycle, m0_axi_awid, m0_axi_awaddr);
    if (m0_axi_rvalid && m0_axi_rready)
      $display("trace %0d m0_r %0h %0h", cycle, m0_axi_rid, m0_axi_rresp);
    if (m0_axi_bvalid && m0_axi_bready)
      $display("trace %0d m0_b %0h %0h", cycle, m0_axi_bid, m0_axi_bresp);
    if (m1_axi_arvalid && m1_axi_arready)
      $display("trace %0d m1_ar %0h %0h", cycle, m1_axi_arid, m1_axi_araddr);
    if (m1_axi_awvalid && m1_axi_awready)
      $display("trace %0d m1_aw %0h %0h", cycle, m1_axi_awid, m1_axi_awaddr);
    if (m1_axi_rvalid && m1_axi_rready)
      $display("trace %0d m1_r %0h %0h", cycle, m1_axi_rid, m1_axi_rresp);
    if (m1_axi_bvalid && m1_axi_bready)
      $display("trace %0d m1_b %0h %0h", cycle, m1_axi_bid, m1_axi_bresp);
    if (s_axil_awvalid && s_axil_awready) $display("trace %0d axil_aw %0h", cycle, s_axil_awaddr);
    if (s_axil_wvalid && s_axil_wready) $display("trace %0d axil_w %0h", cycle, s_axil_wdata);
    if (s_axil_bvalid && s_axil_bready) $display("trace %0d axil_b %0h", cycle, s_axil_bresp);
    if (s_axil_arvalid && s_axil_arready) $display("trace %0d axil_ar %0h", cycle, s_axil_araddr);
    if (s_axil_rvalid && s_axil_rready)
      $display("trace %0d axil_r %0h %0h", cycle, s_axil_rresp, s_axil_rdata);
  end
end
`endif
