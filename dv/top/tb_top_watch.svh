// Port monitors for the queue, stash and register tests

// Memory writes at both ports, as card lines
typedef struct {
  longint cycle;
  bit [41:0] line;
  bit [63:0] strb;
} mem_write_t;

mem_write_t mem_writes[$];
bit write_watch = 0;
int cq_line_writes = 0;
bit [41:0] aw_lines[2][$];
longint aw_cycles[2][$];
bit [63:0] w_strbs[2][$];

// Far responses, and the last interrupt edges of every queue
typedef struct {
  longint cycle;
  bit [5:0] tag;
  bit [2:0] status;
  bit applied;
  bit last;
  bit [63:0] word;
} far_seen_t;

far_seen_t far_seen[$];
bit far_watch = 0;
longint irq_rise_at[QUEUES];
longint irq_fall_at[QUEUES];
logic [15:0] irq_before = '0;

function automatic bit [41:0] card_line(int port, bit [47:0] addr);
  bit [41:0] port_line;
  bit [41:0] low_mask;
  port_line = addr[47:6];
  low_mask  = (42'd1 << u_mem.IL_BIT) - 42'd1;
  return ((port_line & ~low_mask) << 1) | (42'(port) << u_mem.IL_BIT) | (port_line & low_mask);
endfunction

function automatic bit in_cq_region(bit [41:0] line);
  return line >= line_of(CQ_BASE) && line < line_of(CQ_BASE + CQ_STRIDE * QUEUES);
endfunction

// Pair AW and W of each port in order
always @(posedge clk) begin
  if (!rst_n) begin
    for (int p = 0; p < 2; p++) begin
      aw_lines[p].delete();
      aw_cycles[p].delete();
      w_strbs[p].delete();
    end
  end else begin
    if (m0_axi_awvalid && m0_axi_awready) begin
      aw_lines[0].push_back(card_line(0, m0_axi_awaddr));
      aw_cycles[0].push_back(cycle);
    end
    if (m1_axi_awvalid && m1_axi_awready) begin
      aw_lines[1].push_back(card_line(1, m1_axi_awaddr));
      aw_cycles[1].push_back(cycle);
    end
    if (m0_axi_wvalid && m0_axi_wready) w_strbs[0].push_back(m0_axi_wstrb);
    if (m1_axi_wvalid && m1_axi_wready) w_strbs[1].push_back(m1_axi_wstrb);
    for (int p = 0; p < 2; p++) begin
      while (aw_lines[p].size() != 0 && w_strbs[p].size() != 0) begin
        mem_write_t write;
        write.cycle = aw_cycles[p].pop_front();
        write.line  = aw_lines[p].pop_front();
        write.strb  = w_strbs[p].pop_front();
        if (in_cq_region(write.line)) cq_line_writes++;
        if (write_watch) mem_writes.push_back(write);
      end
    end
  end
end

always @(posedge clk) begin
  if (rst_n && far_watch && far_rsp_valid && far_rsp_ready) begin
    far_seen_t seen;
    seen.cycle = cycle;
    seen.tag = far_rsp_tag;
    seen.status = far_rsp_status;
    seen.applied = far_rsp_applied;
    seen.last = far_rsp_last;
    seen.word = far_rsp_data[63:0];
    far_seen.push_back(seen);
  end
end

always @(posedge clk) begin
  for (int q = 0; q < QUEUES; q++) begin
    if (irq[q] && !irq_before[q]) irq_rise_at[q] = cycle;
    if (!irq[q] && irq_before[q]) irq_fall_at[q] = cycle;
  end
  irq_before <= irq;
end

// Writes seen since the watch began whose line lies in [first, last]
function automatic int writes_to(bit [41:0] first, bit [41:0] last);
  int count;
  count = 0;
  foreach (mem_writes[i]) if (mem_writes[i].line >= first && mem_writes[i].line <= last) count++;
  return count;
endfunction

function automatic void start_write_watch();
  mem_writes.delete();
  write_watch = 1;
endfunction
