// Bench state and port monitors

// Tables, keys and models
table_setup_t setups[TABLES];
sch_case_key case_keys[$];
sch_table_model models[TABLES];
bit table_used[TABLES];
bit table_repaired[TABLES];

// Queue driver state
int sq_log2[QUEUES];
int cq_log2[QUEUES];
int sq_tail[QUEUES];
int cq_head[QUEUES];
bit cq_phase[QUEUES];
int outstanding[QUEUES];
int completed[QUEUES];
bit hold_cq[QUEUES];
bit queue_on[QUEUES];
int irq_rises[QUEUES];
sch_expect pending[bit [31:0]];
bit [31:0] next_id = 32'h100;
longint cycle = 0;
longint last_progress = 0;
bit poll_on = 0;
int record_spare = 0;
bit [7:0] last_status[bit [31:0]];
bit [3:0] last_kicks[bit [31:0]];
bit [63:0] last_result[bit [31:0]];

// Stash entries expected by the dump check, and completions in CQ order
sch_stash_model stash_models[TABLES];
bit [31:0] completion_log[$];

// Keys whose values the host changes, with their value word address
bit [47:0] host_word[string];
sch_line_model lines = new();

always @(posedge clk) cycle <= cycle + 1;

// Count interrupt rises, and check irq is low in reset. The check waits for a
// second edge in reset, because flops from a random initial state are cleared
// by the first one.
bit reset_held = 0;
always @(posedge clk) begin
  for (int q = 0; q < QUEUES; q++) begin
    if (irq[q] && !rst_n && reset_held) dv_error($sformatf("irq[%0d] high in reset", q));
  end
  reset_held <= !rst_n;
end

logic [15:0] irq_last = '0;
always @(posedge clk) begin
  for (int q = 0; q < QUEUES; q++) if (irq[q] && !irq_last[q]) irq_rises[q]++;
  irq_last <= irq;
end

function automatic bit [41:0] line_of(bit [47:0] addr);
  return addr[47:6];
endfunction

function automatic bit [47:0] sq_base(int queue);
  return SQ_BASE + SQ_STRIDE * 48'(queue);
endfunction

function automatic bit [47:0] cq_base(int queue);
  return CQ_BASE + CQ_STRIDE * 48'(queue);
endfunction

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

// Path test state
localparam int PATH_IL_BIT = IL_BIT;
localparam int PATH_LOG_LINES = SCH_REG_MOVE_LOG_LINES;

sch_case_key path_keys[$];
table_setup_t path_setups[TABLES];
table_setup_t path_saved[TABLES];
bit path_loaded = 0;
sch_path_image path_images[TABLES];

// Memory port watch
line_addr_t path_aw_lines[2][$];
line_data_t path_w_data[2][$];
line_data_t path_log_seen[$];
int path_writes[line_addr_t];
int path_reads[line_addr_t];

function automatic line_addr_t path_card_line(int port, bit [47:0] addr);
  line_addr_t port_line;
  line_addr_t low_mask;
  port_line = addr[47:6];
  low_mask  = (line_addr_t'(1) << PATH_IL_BIT) - 1;
  return ((port_line >> PATH_IL_BIT) << (PATH_IL_BIT + 1)) | (line_addr_t'(port) << PATH_IL_BIT) |
      (port_line & low_mask);
endfunction

function automatic bit path_is_log(line_addr_t line);
  return line >= line_of(MOVE_LOG_BASE) && line < line_of(MOVE_LOG_BASE) + PATH_LOG_LINES;
endfunction

function automatic void path_note_write(line_addr_t line, line_data_t data);
  if (path_writes.exists(line)) path_writes[line]++;
  else path_writes[line] = 1;
  if (path_is_log(line) && data[0]) path_log_seen.push_back(data);
  if (path_is_log(line)) cover_log_write(line, data);
endfunction

function automatic void path_note_read(line_addr_t line);
  if (path_reads.exists(line)) path_reads[line]++;
  else path_reads[line] = 1;
endfunction

// Pair write addresses and data per port, as the memory model does
always @(posedge clk) begin
  if (!rst_n) begin
    for (int p = 0; p < 2; p++) begin
      path_aw_lines[p].delete();
      path_w_data[p].delete();
    end
  end else begin
    if (m0_axi_awvalid && m0_axi_awready) path_aw_lines[0].push_back(path_card_line(0, m0_axi_awaddr));
    if (m1_axi_awvalid && m1_axi_awready) path_aw_lines[1].push_back(path_card_line(1, m1_axi_awaddr));
    if (m0_axi_wvalid && m0_axi_wready) path_w_data[0].push_back(m0_axi_wdata);
    if (m1_axi_wvalid && m1_axi_wready) path_w_data[1].push_back(m1_axi_wdata);
    if (m0_axi_arvalid && m0_axi_arready) path_note_read(path_card_line(0, m0_axi_araddr));
    if (m1_axi_arvalid && m1_axi_arready) path_note_read(path_card_line(1, m1_axi_araddr));
    for (int p = 0; p < 2; p++) begin
      while (path_aw_lines[p].size() != 0 && path_w_data[p].size() != 0)
        path_note_write(path_aw_lines[p].pop_front(), path_w_data[p].pop_front());
    end
  end
end

// Plan test state
localparam bit [1:0] RESP_CODE_EXOKAY = 2'b01;
localparam bit [1:0] RESP_CODE_SLVERR = 2'b10;
localparam bit [1:0] RESP_CODE_DECERR = 2'b11;

int plan_done = 0;
int plan_accepted = 0;
int plan_loads_accepted = 0;
int plan_data_accepted = 0;
bit plan_counting = 0;

// Count host loads and stores accepted while a test asks for it
always @(posedge clk) begin
  if (plan_counting && s_axi_arvalid && s_axi_arready) begin
    plan_accepted++;
    plan_loads_accepted++;
  end
  if (plan_counting && s_axi_awvalid && s_axi_awready) plan_accepted++;
  if (plan_counting && s_axi_wvalid && s_axi_wready) plan_data_accepted++;
end

// SQ line reads at the memory ports, by slot of queue 0
bit share_watch = 0;
bit share_slot_read[int];

// Far-channel acceptance, last response beat and response beats, by tag
longint far_accepted_at[64];
longint far_answered_at[64];
far_beat_t far_got[64][$];

function automatic void share_note_read(int port, bit [47:0] addr);
  bit [41:0] line;
  bit [41:0] first;
  line  = card_line(port, addr);
  first = line_of(sq_base(0));
  if (line >= first && line < first + 42'(2 << SQ_LOG2)) share_slot_read[int'(line-first)/2] = 1;
endfunction

always @(posedge clk) begin
  if (rst_n && share_watch) begin
    if (m0_axi_arvalid && m0_axi_arready) share_note_read(0, m0_axi_araddr);
    if (m1_axi_arvalid && m1_axi_arready) share_note_read(1, m1_axi_araddr);
  end
end

always @(posedge clk) begin
  if (rst_n) begin
    if (far_req_valid && far_req_ready) far_accepted_at[far_req_tag] = cycle;
    if (far_rsp_valid && far_rsp_ready && far_rsp_last) far_answered_at[far_rsp_tag] = cycle;
  end
end

// Read IDs of both memory ports to card lines, and the cycle each watched line's data returned
bit [41:0] rules_read_line0[bit [7:0]];
bit [41:0] rules_read_line1[bit [7:0]];
longint rules_data_at[bit [41:0]];
longint rules_read_at[bit [41:0]];

always @(posedge clk) begin
  if (!rst_n) begin
    rules_read_line0.delete();
    rules_read_line1.delete();
  end else begin
    if (m0_axi_arvalid && m0_axi_arready) begin
      rules_read_line0[m0_axi_arid] = card_line(0, m0_axi_araddr);
      rules_read_at[card_line(0, m0_axi_araddr)] = cycle;
    end
    if (m1_axi_arvalid && m1_axi_arready) begin
      rules_read_line1[m1_axi_arid] = card_line(1, m1_axi_araddr);
      rules_read_at[card_line(1, m1_axi_araddr)] = cycle;
    end
    if (m0_axi_rvalid && m0_axi_rready && rules_read_line0.exists(m0_axi_rid))
      rules_data_at[rules_read_line0[m0_axi_rid]] = cycle;
    if (m1_axi_rvalid && m1_axi_rready && rules_read_line1.exists(m1_axi_rid))
      rules_data_at[rules_read_line1[m1_axi_rid]] = cycle;
  end
end
// Forces that the tests ask for. A class method cannot force a net that a
// module drives in Verilator, so these processes apply them.
bit [1:0] plan_forced_code;
bit [3:0] plan_force_on = '0;
bit far_rsp_held = 0;

always @(plan_force_on[0])
  if (plan_force_on[0]) force m0_axi_rresp = plan_forced_code;
  else release m0_axi_rresp;

always @(plan_force_on[1])
  if (plan_force_on[1]) force m1_axi_rresp = plan_forced_code;
  else release m1_axi_rresp;

always @(plan_force_on[2])
  if (plan_force_on[2]) force m0_axi_bresp = plan_forced_code;
  else release m0_axi_bresp;

always @(plan_force_on[3])
  if (plan_force_on[3]) force m1_axi_bresp = plan_forced_code;
  else release m1_axi_bresp;

always @(far_rsp_held)
  if (far_rsp_held) force u_host.far_rsp_ready = 1'b0;
  else release u_host.far_rsp_ready;

// Move-step revert watch: card memory of a step's two lines every cycle
bit revert_watch_on = 0;
int revert_watch_cycles = 0;
line_addr_t revert_watch_lines[$];
bit [63:0] revert_watch_ids[$];

// First watched key that none of the watched lines holds in card memory
function automatic bit [63:0] revert_missing();
  bit held[bit [63:0]];
  foreach (revert_watch_lines[i]) begin
    line_data_t data;
    data = u_mem.peek(revert_watch_lines[i]);
    for (int s = 0; s < path_images[0].slots; s++) held[path_images[0].id_in(data, s)] = 1;
  end
  foreach (revert_watch_ids[i]) if (!held.exists(revert_watch_ids[i])) return revert_watch_ids[i];
  return '0;
endfunction

// Watch the step's two lines in card memory while a case runs, and report
// the first key of theirs that is in neither
always @(posedge clk) begin
  if (revert_watch_on && rst_n) begin
    bit [63:0] missing;
    missing = revert_missing();
    revert_watch_cycles++;
    if (missing != 0) begin
      dv_error($sformatf("key %0h is in no slot of card memory", missing));
      revert_watch_on = 0;
    end
  end
end

// Read addresses at each memory port, while a test asks for them
bit port_watch = 0;
bit [47:0] port_reads[2][$];

always @(posedge clk) begin
  if (rst_n && port_watch) begin
    if (m0_axi_arvalid && m0_axi_arready) port_reads[0].push_back(m0_axi_araddr);
    if (m1_axi_arvalid && m1_axi_arready) port_reads[1].push_back(m1_axi_araddr);
  end
end
