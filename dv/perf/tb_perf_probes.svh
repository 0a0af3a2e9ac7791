// Limiter probes

localparam int CONTEXTS = 128;
localparam int COMMAND_BUFFER = 64;

longint cycle = 0;
bit probe_on = 0;

// Sums over the window, each sampled every cycle unless named otherwise
longint probe_cycles;
longint probe_samples;
longint rd_inflight;
longint rd_inflight_sum;
longint reads[4];
longint writes[3];
longint engine_stalls[3];
longint engine_requests[3];
longint ctx_used_sum;
longint lct_used_sum;
longint claim_cycles;
longint alloc_fails;
longint buffer_used_sum;

always @(posedge clk) cycle <= cycle + 1;

function automatic void probe_reset();
  probe_cycles = 0;
  probe_samples = 0;
  rd_inflight_sum = 0;
  for (int i = 0; i < 4; i++) reads[i] = 0;
  for (int i = 0; i < 3; i++) begin
    writes[i] = 0;
    engine_stalls[i] = 0;
    engine_requests[i] = 0;
  end
  ctx_used_sum = 0;
  lct_used_sum = 0;
  claim_cycles = 0;
  alloc_fails = 0;
  buffer_used_sum = 0;
endfunction

// Count memory requests by client and engine requests into the far-atomic unit
wire [3:0] read_fire = {
  u_dut.sch_mov_mem_rd_valid && u_dut.sch_mem_mov_rd_ready,
  u_dut.sch_cmp_mem_rd_valid && u_dut.sch_mem_cmp_rd_ready,
  u_dut.sch_qm_mem_rd_valid && u_dut.sch_mem_qm_rd_ready,
  u_dut.sch_fau_mem_rd_valid && u_dut.sch_mem_fau_rd_ready
};
wire [2:0] write_fire = {
  u_dut.sch_mov_mem_wr_valid && u_dut.sch_mem_mov_wr_ready,
  u_dut.sch_cpl_mem_wr_valid && u_dut.sch_mem_cpl_wr_ready,
  u_dut.sch_fau_mem_wr_valid && u_dut.sch_mem_fau_wr_ready
};
wire [2:0] engine_valid = {
  u_dut.sch_mov_fau_req_valid, u_dut.sch_bfs_fau_req_valid, u_dut.sch_ctx_fau_req_valid
};
wire [2:0] engine_ready = {
  u_dut.sch_fau_mov_req_ready, u_dut.sch_fau_bfs_req_ready, u_dut.sch_fau_ctx_req_ready
};
wire [1:0] ar_fire = {m1_axi_arvalid && m1_axi_arready, m0_axi_arvalid && m0_axi_arready};
wire [1:0] r_fire = {m1_axi_rvalid && m1_axi_rready, m0_axi_rvalid && m0_axi_rready};

always @(posedge clk) begin
  if (!rst_n) rd_inflight <= 0;
  else rd_inflight <= rd_inflight + $countones(ar_fire) - $countones(r_fire);
end

always @(posedge clk) begin
  if (probe_on) begin
    probe_cycles++;
    rd_inflight_sum += rd_inflight;
    for (int i = 0; i < 4; i++) if (read_fire[i]) reads[i]++;
    for (int i = 0; i < 3; i++) begin
      if (write_fire[i]) writes[i]++;
      if (engine_valid[i] && engine_ready[i]) engine_requests[i]++;
      if (engine_valid[i] && !engine_ready[i]) engine_stalls[i]++;
    end

    // Sample the unit occupancies every 16 cycles
    if (cycle[3:0] == 0) begin
      probe_samples++;
      ctx_used_sum += CONTEXTS - $countones(u_dut.u_ctx.u_alloc.sch_ctx_free);
      lct_used_sum += longint'(u_dut.u_fau.u_alloc.used_bound);
      buffer_used_sum += COMMAND_BUFFER - $countones(u_dut.u_qm.u_buf.sch_qm_free);
    end
    if (u_dut.u_fau.u_alloc.claim_valid) claim_cycles++;
    if (u_dut.u_fau.u_alloc.a2_fail) alloc_fails++;
  end
end

function automatic real mean(longint sum, longint count);
  return (count == 0) ? 0.0 : real'(sum) / real'(count);
endfunction

// Print what shows the limiter, for a window of completions
function automatic void probe_report(longint completions);
  longint transfers;
  longint port_cycles;
  int rd_max;
  int wr_max;
  for (int p = 0; p < 2; p++) begin
    u_mem.get_stats(p, transfers, port_cycles, rd_max, wr_max);
    $display("    port %0d: utilization %.3f (lines per cycle), %0d reads in flight at most", p,
             mean(transfers, port_cycles), rd_max);
  end
  $display("    reads in flight %.1f on average, reads per completion: fau %.2f qm %.2f cmp %.2f mov %.2f",
           mean(rd_inflight_sum, probe_cycles), mean(reads[0], completions),
           mean(reads[1], completions), mean(reads[2], completions),
           mean(reads[3], completions));
  $display("    writes per completion: fau %.2f cpl (CQ lines) %.3f mov %.2f",
           mean(writes[0], completions), mean(writes[1], completions),
           mean(writes[2], completions));
  $display("    contexts in use %.1f of %0d, conflict-table entries in use %.1f of 128",
           mean(ctx_used_sum, probe_samples), CONTEXTS, mean(lct_used_sum, probe_samples));
  $display("    command buffer %.1f of %0d, a request waiting for a way %.1f%% of cycles, %0d failed allocations",
           mean(buffer_used_sum, probe_samples), COMMAND_BUFFER,
           100.0 * mean(claim_cycles, probe_cycles), alloc_fails);
  $display("    engine requests stalled at the far-atomic unit: ctx %.1f%% bfs %.1f%% mov %.1f%% of cycles",
           100.0 * mean(engine_stalls[0], probe_cycles),
           100.0 * mean(engine_stalls[1], probe_cycles),
           100.0 * mean(engine_stalls[2], probe_cycles));
endfunction
