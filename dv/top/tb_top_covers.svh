// Bench cover points

// Declare every point at time zero, so that a point never hit is still printed
int cover_hits[string];

// Completed slots per queue since the last reset, and fenced commands sent
// behind open ones
bit cover_slot_seen[int][int];
bit cover_fence_open[bit [31:0]];

// Commands by ID, with their key word and the cycle sent, and the cycles
// at which a move step of a key began and ended
bit [63:0] cover_cmd_key[bit [31:0]];
int cover_cmd_length[bit [31:0]];
longint cover_cmd_sent[bit [31:0]];
longint cover_key_moved_at[bit [63:0]];
longint cover_key_move_end[bit [63:0]];

function automatic void cover_hit(string name);
  if (!cover_hits.exists(name)) dv_error($sformatf("cover point %s is not declared", name));
  else cover_hits[name]++;
endfunction

// Count a checked completion
function automatic void cover_completion(int queue, bit [31:0] id, int number, bit [7:0] op,
                                         bit [7:0] status, bit [3:0] kicks, bit [15:0] slot);
  string mode;
  string name;
  if (status == ST_INVALID_COMMAND) cover_hit("cmd.INVALID_COMMAND");
  else if (status == ST_FETCH_ERROR) cover_hit("cmd.FETCH_ERROR");
  else if (number >= 0 && number < TABLES) begin
    mode = setups[number].mode ? "pointer" : "inline";
    if (status inside {ST_MEM_ERROR, ST_POISONED, ST_TABLE_DISABLED, ST_INVALID_KEY})
      name = {"cmd.", mode, ".any.", status_name(status)};
    else if (op inside {OP_LOOKUP, OP_INSERT, OP_UPSERT, OP_DELETE})
      name = {"cmd.", mode, ".", op_name(op), ".", status_name(status)};
    if (cover_hits.exists(name)) cover_hits[name]++;
    else if (name != "") $display("  outcome %s has no cover point", name);
  end
  if (status == ST_INSERTED && kicks <= 8) cover_hit($sformatf("cmd.kicks.%0d", kicks));

  // Key lengths and table sizes of commands that reached their buckets
  if (number >= 0 && number < TABLES && cover_cmd_length.exists(id) &&
      !(status inside {ST_INVALID_COMMAND, ST_INVALID_KEY, ST_TABLE_DISABLED, ST_FETCH_ERROR})) begin
    cover_hit({"hash.length.", cover_length_class(setups[number].mode, cover_cmd_length[id])});
    cover_hit({"hash.log2.", cover_log2_class(setups[number].log2)});
    if (status == ST_INSERTED && kicks != 0 && models[number] != null &&
        int'(kicks) == models[number].kick_limit)
      cover_hit("search.kick_limit");
  end
  cover_cmd_length.delete(id);

  // A delete of a key whose move step was in flight at some time between the
  // delete's sending and its completion
  if (op == OP_DELETE && cover_cmd_key.exists(id) &&
      cover_key_moved_at.exists(cover_cmd_key[id])) begin
    longint moved_at;
    longint moved_end;
    moved_at  = cover_key_moved_at[cover_cmd_key[id]];
    moved_end = cover_key_move_end[cover_cmd_key[id]];
    if (moved_end < moved_at || moved_end >= cover_cmd_sent[id]) cover_hit("corner.delete_moving");
  end
  cover_cmd_key.delete(id);
  cover_cmd_sent.delete(id);

  // A slot completed twice since reset means the SQ ring wrapped
  if (cover_slot_seen.exists(queue) && cover_slot_seen[queue].exists(int'(slot)))
    cover_hit("queue.sq_wrap");
  cover_slot_seen[queue][int'(slot)] = 1;
  if (cover_fence_open.exists(id)) begin
    cover_hit("queue.fence_behind_open");
    cover_fence_open.delete(id);
  end
endfunction

function automatic string cover_length_class(bit mode, int length);
  if (!mode) return "inline";
  if (length == 1) return "1";
  if (length <= 8) return "2_8";
  if (length <= 16) return "9_16";
  if (length <= 32) return "17_32";
  if (length < 64) return "33_63";
  return "64";
endfunction

function automatic string cover_log2_class(int log2);
  if (log2 == 4) return "4";
  if (log2 <= 10) return "5_10";
  return "11_up";
endfunction

function automatic string far_op_name(bit [2:0] op);
  case (op)
    FAR_CAS64:  return "CAS64";
    FAR_CAS128: return "CAS128";
    FAR_FAA64:  return "FAA64";
    FAR_SWAP64: return "SWAP64";
    FAR_READ2:  return "READ2";
    default:    return "bad_opcode";
  endcase
endfunction

function automatic string far_status_name(bit [2:0] status);
  case (status)
    FAR_OK:          return "OK";
    FAR_CMP_FAIL:    return "CMP_FAIL";
    FAR_MEM_ERROR:   return "MEM_ERROR";
    FAR_POISONED:    return "POISONED";
    FAR_BAD_REQUEST: return "BAD_REQUEST";
    default:         return "other";
  endcase
endfunction

function automatic string error_code_name(bit [7:0] code);
  case (code)
    8'h01:   return "FILL_SLVERR";
    8'h02:   return "FILL_POISON";
    8'h03:   return "WRITE_SLVERR";
    8'h04:   return "LINE_LOST";
    8'h05:   return "ECC_UNCORR";
    8'h06:   return "FAR_TAG_REUSE";
    8'h07:   return "HOST_BAD_SHAPE";
    8'h08:   return "FETCH_SLVERR";
    8'h09:   return "FETCH_POISON";
    8'h0A:   return "CQ_SLVERR";
    8'h0B:   return "RECORD_ERROR";
    8'h0C:   return "MOVE_CLEAR_LOST";
    8'h0D:   return "MEM_STRAY";
    8'h0E:   return "STASH_READ";
    8'h0F:   return "SEARCH_READ";
    8'h10:   return "HOST_REGION";
    default: return "";
  endcase
endfunction

// Count an error log record read through the registers
function automatic void cover_error_record(bit [63:0] record);
  string name;
  name = error_code_name(record[55:48]);
  if (name != "") cover_hit({"error.", name});
endfunction

function automatic string op_name(bit [7:0] op);
  case (op)
    OP_LOOKUP: return "LOOKUP";
    OP_INSERT: return "INSERT";
    OP_UPSERT: return "UPSERT";
    OP_DELETE: return "DELETE";
    default:   return "other";
  endcase
endfunction

function automatic string reg_block(bit [15:0] addr);
  if (addr < SCH_REG_TDESC_BASE) return "global";
  if (addr < SCH_REG_TCTL_BASE) return "table_desc";
  if (addr < SCH_REG_QUEUE_BASE) return "table_ctl";
  if (addr < SCH_REG_STAT_BASE) return "queue";
  if (addr < SCH_REG_STAT_BASE + SCH_REG_STAT_STRIDE * 16'(64)) return "stats";
  return "unmapped";
endfunction

// Declare the points
initial begin
  string modes[2];
  string lookups[2];
  string inserts[4];
  string upserts[5];
  string deletes[3];
  string errors[4];
  string blocks[6];
  string lengths[7];
  string sizes[3];
  string far_ops[5];
  string far_statuses[4];
  modes   = '{"inline", "pointer"};
  lookups = '{"FOUND", "NOT_FOUND"};
  inserts = '{"EXISTS", "INSERTED", "INSERTED_STASH", "TABLE_FULL"};
  upserts = '{"UPDATED", "INSERTED", "INSERTED_STASH", "TABLE_FULL", "CONFLICT"};
  deletes = '{"DELETED", "NOT_FOUND", "CONFLICT"};
  errors  = '{"MEM_ERROR", "POISONED", "TABLE_DISABLED", "INVALID_KEY"};
  blocks  = '{"global", "table_desc", "table_ctl", "queue", "stats", "unmapped"};

  // Commands and statuses per table mode, and path lengths
  foreach (modes[m]) begin
    foreach (lookups[i]) cover_hits[{"cmd.", modes[m], ".LOOKUP.", lookups[i]}] = 0;
    foreach (inserts[i]) cover_hits[{"cmd.", modes[m], ".INSERT.", inserts[i]}] = 0;
    foreach (upserts[i]) cover_hits[{"cmd.", modes[m], ".UPSERT.", upserts[i]}] = 0;
    foreach (deletes[i]) cover_hits[{"cmd.", modes[m], ".DELETE.", deletes[i]}] = 0;
    foreach (errors[i]) cover_hits[{"cmd.", modes[m], ".any.", errors[i]}] = 0;
  end
  cover_hits["cmd.INVALID_COMMAND"] = 0;
  cover_hits["cmd.FETCH_ERROR"] = 0;
  for (int k = 0; k <= 8; k++) cover_hits[$sformatf("cmd.kicks.%0d", k)] = 0;

  // Key lengths and table sizes
  lengths = '{"inline", "1", "2_8", "9_16", "17_32", "33_63", "64"};
  sizes   = '{"4", "5_10", "11_up"};
  foreach (lengths[i]) cover_hits[{"hash.length.", lengths[i]}] = 0;
  foreach (sizes[i]) cover_hits[{"hash.log2.", sizes[i]}] = 0;

  // Path search and the move log
  cover_hits["search.kick_limit"] = 0;
  cover_hits["search.paths_in_one_table"] = 0;
  cover_hits["search.log_full"] = 0;

  // Far operations by status
  far_ops = '{"CAS64", "CAS128", "FAA64", "SWAP64", "READ2"};
  far_statuses = '{"OK", "MEM_ERROR", "POISONED", "BAD_REQUEST"};
  foreach (far_ops[o]) foreach (far_statuses[t]) cover_hits[{"far.", far_ops[o], ".", far_statuses[t]}] = 0;
  cover_hits["far.CAS64.CMP_FAIL"] = 0;
  cover_hits["far.CAS128.CMP_FAIL"] = 0;
  cover_hits["far.bad_opcode.BAD_REQUEST"] = 0;
  cover_hits["far.read2_one_line"] = 0;
  cover_hits["far.tag_reuse_offered"] = 0;
  cover_hits["far.rsp_space_full"] = 0;

  // Host channel and the serialization point
  cover_hits["host.w_before_aw"] = 0;
  cover_hits["host.open_32"] = 0;
  cover_hits["host.store_beside_far"] = 0;

  // Error log records read
  for (int code = 1; code <= 16; code++) cover_hits[{"error.", error_code_name(8'(code))}] = 0;

  // Command fetches
  for (int n = 1; n <= 4; n++) cover_hits[$sformatf("fetch.commands.%0d", n)] = 0;

  // Table enable, repair and disable
  cover_hits["table.status.ready"] = 0;
  cover_hits["table.status.stash_error"] = 0;
  cover_hits["table.repair.log_line"] = 0;
  cover_hits["table.repair.copy_cleared"] = 0;
  cover_hits["table.disable.commands_open"] = 0;

  // Region claims
  cover_hits["claim.lost_busy_merge"] = 0;
  cover_hits["claim.after_held_responses"] = 0;

  // Queues
  cover_hits["queue.sq_wrap"] = 0;
  cover_hits["queue.cq_wrap"] = 0;
  cover_hits["queue.fence_behind_open"] = 0;
  cover_hits["queue.cq_line_full"] = 0;
  cover_hits["queue.cq_line_partial"] = 0;

  // Register accesses by kind, response and block
  cover_hits["reg.read.OKAY"] = 0;
  cover_hits["reg.read.SLVERR"] = 0;
  cover_hits["reg.write.OKAY"] = 0;
  cover_hits["reg.write.SLVERR"] = 0;
  cover_hits["reg.write.partial_strobe"] = 0;
  foreach (blocks[b]) begin
    cover_hits[{"reg.read.", blocks[b]}] = 0;
    cover_hits[{"reg.write.", blocks[b]}] = 0;
  end

  // Resets in mid-traffic
  cover_hits["reset.commands_open"] = 0;
  cover_hits["reset.host_load_open"] = 0;
  cover_hits["reset.host_store_open"] = 0;
  cover_hits["reset.far_open"] = 0;
  cover_hits["reset.reg_access_open"] = 0;
  cover_hits["reset.mem_read_open"] = 0;
  cover_hits["reset.mem_write_open"] = 0;
  cover_hits["reset.load_after_open"] = 0;
  cover_hits["reset.store_after_open"] = 0;
  cover_hits["reset.far_after_open"] = 0;

  // Corner cases of the requirements seen at the top level. A conflict table
  // full while host atomics wait is a cover property of sch_fau.
  cover_hits["corner.host_cas_mid_path"] = 0;
  cover_hits["corner.delete_moving"] = 0;
  cover_hits["corner.move_clear_slverr"] = 0;
end

// Register accesses at the slave port, by the address taken
bit [15:0] cover_reg_waddr;
bit [15:0] cover_reg_raddr;
bit [3:0] cover_reg_wstrb;
bit [31:0] cover_reg_wdata;

// A disable of a table with commands of it still pending
function automatic void cover_table_write(bit [15:0] addr, bit [31:0] data);
  int number;
  if (addr < SCH_REG_TCTL_BASE || addr >= SCH_REG_QUEUE_BASE ||
      addr[3:0] != SCH_REG_TCTL_CTRL[3:0] || data[0])
    return;
  number = int'((addr - SCH_REG_TCTL_BASE) / SCH_REG_TCTL_STRIDE);
  foreach (pending[id]) begin
    if (pending[id].table_number == number) begin
      cover_hit("table.disable.commands_open");
      return;
    end
  end
endfunction

always @(posedge clk) begin
  if (rst_n) begin
    if (s_axil_awvalid && s_axil_awready) cover_reg_waddr <= s_axil_awaddr;
    if (s_axil_wvalid && s_axil_wready) begin
      cover_reg_wstrb <= s_axil_wstrb;
      cover_reg_wdata <= s_axil_wdata;
    end
    if (s_axil_arvalid && s_axil_arready) cover_reg_raddr <= s_axil_araddr;
    if (s_axil_bvalid && s_axil_bready) begin
      cover_hit(s_axil_bresp == 2'b00 ? "reg.write.OKAY" : "reg.write.SLVERR");
      cover_hit({"reg.write.", reg_block(cover_reg_waddr)});
      if (cover_reg_wstrb != 4'hF) cover_hit("reg.write.partial_strobe");
      if (s_axil_bresp == 2'b00) cover_table_write(cover_reg_waddr, cover_reg_wdata);
    end
    if (s_axil_rvalid && s_axil_rready) begin
      cover_hit(s_axil_rresp == 2'b00 ? "reg.read.OKAY" : "reg.read.SLVERR");
      cover_hit({"reg.read.", reg_block(cover_reg_raddr)});
      if (cover_reg_raddr >= SCH_REG_TCTL_BASE && cover_reg_raddr < SCH_REG_QUEUE_BASE &&
          cover_reg_raddr[3:0] == SCH_REG_TCTL_STATUS[3:0] &&
          s_axil_rresp == 2'b00) begin
        if (s_axil_rdata[SCH_REG_TSTATUS_READY]) cover_hit("table.status.ready");
        if (s_axil_rdata[SCH_REG_TSTATUS_STASH_ERROR]) cover_hit("table.status.stash_error");
      end
    end
  end
end

// CQ line writes of the completion writer, four entries or fewer
`ifndef TB_TOP_GATES
always @(posedge clk) begin
  if (rst_n && u_dut.sch_cpl_mem_wr_valid && u_dut.sch_mem_cpl_wr_ready)
    cover_hit(&u_dut.sch_cpl_mem_wr_strb ? "queue.cq_line_full" : "queue.cq_line_partial");
end
`endif

// Move steps between the mover and sch_fau, by tag
localparam bit [2:0] COVER_STEP_MOVE = 3'd5;
bit [41:0] cover_step_source[bit [7:0]];
bit [63:0] cover_step_key[bit [7:0]];

// Host CAS lines applied while a path is held, cleared when every mover slot
// is idle
bit [2:0] cover_far_op[bit [5:0]];
bit [41:0] cover_far_line[bit [5:0]];
bit cover_cas_line[bit [41:0]];


// Follow the step wires inside sch_top. The gate netlist renames the wires
// between units, so the gate-level run leaves out the points that probe them.
`ifndef TB_TOP_GATES
always @(posedge clk) begin
  if (!rst_n) begin
    foreach (cover_step_key[tag]) cover_key_move_end[cover_step_key[tag]] = cycle;
    cover_step_key.delete();
    cover_step_source.delete();
    cover_cas_line.delete();
  end else begin
    if (&u_dut.u_mov.slot_idle) cover_cas_line.delete();
    if (far_req_valid && far_req_ready) begin
      cover_far_op[far_req_tag] = far_req_op;
      cover_far_line[far_req_tag] = far_req_addr0[47:6];
    end
    if (far_rsp_valid && far_rsp_ready && far_rsp_last && far_rsp_applied &&
        cover_far_op[far_rsp_tag] inside {FAR_CAS64, FAR_CAS128} && !(&u_dut.u_mov.slot_idle))
      cover_cas_line[cover_far_line[far_rsp_tag]] = 1;
    if (u_dut.sch_mov_fau_req_valid && u_dut.sch_fau_mov_req_ready &&
        u_dut.sch_mov_fau_req_op == COVER_STEP_MOVE) begin
      if (u_dut.sch_mov_fau_req_line0 != u_dut.sch_mov_fau_req_line1)
        cover_step_source[u_dut.sch_mov_fau_req_tag] = u_dut.sch_mov_fau_req_line0;
      cover_step_key[u_dut.sch_mov_fau_req_tag] = u_dut.sch_mov_fau_req_cmp[63:0];
      cover_key_moved_at[u_dut.sch_mov_fau_req_cmp[63:0]] = cycle;
      cover_key_move_end[u_dut.sch_mov_fau_req_cmp[63:0]] = -1;
      if (cover_cas_line.exists(u_dut.sch_mov_fau_req_line0) ||
          cover_cas_line.exists(u_dut.sch_mov_fau_req_line1))
        cover_hit("corner.host_cas_mid_path");
    end
    if (u_dut.sch_fau_mov_rsp_valid && u_dut.sch_mov_fau_rsp_ready && u_dut.sch_fau_mov_rsp_last) begin
      cover_step_source.delete(u_dut.sch_fau_mov_rsp_tag);
      if (cover_step_key.exists(u_dut.sch_fau_mov_rsp_tag)) begin
        cover_key_move_end[cover_step_key[u_dut.sch_fau_mov_rsp_tag]] = cycle;
        cover_step_key.delete(u_dut.sch_fau_mov_rsp_tag);
      end
    end
  end
end
`endif

// Card lines of the writes in flight, by port and ID
bit [41:0] cover_write_line[2][bit [7:0]][$];
always @(posedge clk) begin
  if (!rst_n) begin
    cover_write_line[0].delete();
    cover_write_line[1].delete();
  end else begin
    if (m0_axi_awvalid && m0_axi_awready)
      cover_write_line[0][m0_axi_awid].push_back(card_line(0, m0_axi_awaddr));
    if (m1_axi_awvalid && m1_axi_awready)
      cover_write_line[1][m1_axi_awid].push_back(card_line(1, m1_axi_awaddr));
  end
end

function automatic void cover_write_answer(int port, bit [7:0] id, bit [1:0] resp);
  bit [41:0] line;
  if (!cover_write_line[port].exists(id) || cover_write_line[port][id].size() == 0) return;
  line = cover_write_line[port][id].pop_front();
  if (resp == 2'b10)
    foreach (cover_step_source[tag])
      if (cover_step_source[tag] == line) cover_hit("corner.move_clear_slverr");
endfunction

// A write SLVERR on the source line of a move step in flight is the failed
// clearing write, because the step writes its source only to clear it. Each
// answered write then drops its line.
always @(posedge clk) begin
  if (rst_n) begin
    if (m0_axi_bvalid && m0_axi_bready) cover_write_answer(0, m0_axi_bid, m0_axi_bresp);
    if (m1_axi_bvalid && m1_axi_bready) cover_write_answer(1, m1_axi_bid, m1_axi_bresp);
  end
end

// Memory transactions open at the ports
int cover_mem_reads_open = 0;
int cover_mem_writes_open = 0;
always @(posedge clk) begin
  if (!rst_n) begin
    cover_mem_reads_open  <= 0;
    cover_mem_writes_open <= 0;
  end else begin
    cover_mem_reads_open <= cover_mem_reads_open + int'(m0_axi_arvalid && m0_axi_arready) +
        int'(m1_axi_arvalid && m1_axi_arready) - int'(m0_axi_rvalid && m0_axi_rready) -
        int'(m1_axi_rvalid && m1_axi_rready);
    cover_mem_writes_open <= cover_mem_writes_open + int'(m0_axi_awvalid && m0_axi_awready) +
        int'(m1_axi_awvalid && m1_axi_awready) - int'(m0_axi_bvalid && m0_axi_bready) -
        int'(m1_axi_bvalid && m1_axi_bready);
  end
end

// Host and far requests accepted and not yet answered
int cover_loads_open = 0;
int cover_stores_open = 0;
int cover_far_open = 0;
int cover_aw_taken = 0;
int cover_w_taken = 0;
bit [2:0] cover_far_req_op[bit [5:0]];
bit [41:0] cover_far_req_line[bit [5:0]][2];
bit cover_far_busy[bit [5:0]];
bit cover_far_reuse_seen = 0;
int cover_far_stall = 0;
bit [41:0] cover_store_line[bit [7:0]][$];
int cover_store_open_line[bit [41:0]];

function automatic void cover_far_answer(bit [5:0] tag, bit [2:0] status, bit last);
  bit [2:0] op;
  if (!cover_far_req_op.exists(tag)) return;
  op = cover_far_req_op[tag];
  if (op > FAR_READ2) begin
    if (status == FAR_BAD_REQUEST) cover_hit("far.bad_opcode.BAD_REQUEST");
  end else if (cover_hits.exists({"far.", far_op_name(op), ".", far_status_name(status)})) begin
    cover_hit({"far.", far_op_name(op), ".", far_status_name(status)});
  end
  if (op == FAR_READ2 && last && status == FAR_OK &&
      cover_far_req_line[tag][0] == cover_far_req_line[tag][1])
    cover_hit("far.read2_one_line");
  if (last) begin
    cover_far_busy.delete(tag);
    cover_far_req_op.delete(tag);
  end
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    cover_loads_open <= 0;
    cover_stores_open <= 0;
    cover_far_open <= 0;
    cover_aw_taken = 0;
    cover_w_taken = 0;
    cover_far_req_op.delete();
    cover_far_busy.delete();
    cover_far_stall = 0;
    cover_store_line.delete();
    cover_store_open_line.delete();
  end else begin
    cover_loads_open <= cover_loads_open + int'(s_axi_arvalid && s_axi_arready) -
        int'(s_axi_rvalid && s_axi_rready && s_axi_rlast);
    cover_stores_open <= cover_stores_open + int'(s_axi_awvalid && s_axi_awready) -
        int'(s_axi_bvalid && s_axi_bready);
    cover_far_open <= cover_far_open + int'(far_req_valid && far_req_ready) -
        int'(far_rsp_valid && far_rsp_ready && far_rsp_last);
    if (cover_loads_open + cover_stores_open == 32) cover_hit("host.open_32");

    // W beats ahead of their AW
    if (s_axi_wvalid && s_axi_wready && s_axi_wlast && !(s_axi_awvalid && s_axi_awready) &&
        cover_w_taken >= cover_aw_taken)
      cover_hit("host.w_before_aw");
    if (s_axi_awvalid && s_axi_awready) cover_aw_taken++;
    if (s_axi_wvalid && s_axi_wready && s_axi_wlast) cover_w_taken++;

    // Store and far request open on one line
    if (s_axi_bvalid && s_axi_bready && cover_store_line.exists(s_axi_bid) &&
        cover_store_line[s_axi_bid].size() != 0) begin
      bit [41:0] line;
      line = cover_store_line[s_axi_bid].pop_front();
      cover_store_open_line[line]--;
      if (cover_store_open_line[line] == 0) cover_store_open_line.delete(line);
    end
    if (s_axi_awvalid && s_axi_awready) begin
      bit [41:0] line;
      line = s_axi_awaddr[47:6];
      cover_store_line[s_axi_awid].push_back(line);
      if (cover_store_open_line.exists(line)) cover_store_open_line[line]++;
      else cover_store_open_line[line] = 1;
      foreach (cover_far_busy[tag])
        if (cover_far_req_line[tag][0] == line) cover_hit("host.store_beside_far");
    end

    // Far requests by opcode and status
    if (far_rsp_valid && far_rsp_ready) cover_far_answer(far_rsp_tag, far_rsp_status, far_rsp_last);
    if (far_req_valid && cover_far_busy.exists(far_req_tag) && !cover_far_reuse_seen) begin
      cover_hit("far.tag_reuse_offered");
      cover_far_reuse_seen = 1;
    end
    if (far_req_valid && far_req_ready) begin
      cover_far_reuse_seen = 0;
      cover_far_req_op[far_req_tag] = far_req_op;
      cover_far_req_line[far_req_tag][0] = far_req_addr0[47:6];
      cover_far_req_line[far_req_tag][1] = far_req_addr1[47:6];
      cover_far_busy[far_req_tag] = 1;
      if (cover_store_open_line.exists(far_req_addr0[47:6])) cover_hit("host.store_beside_far");
    end

    // A far request with a free tag held off while responses wait. Count it
    // once it has waited 64 cycles.
    if (far_req_valid && !far_req_ready && far_rsp_valid && !far_rsp_ready &&
        !cover_far_busy.exists(far_req_tag) && cover_far_busy.size() < 64)
      cover_far_stall++;
    else cover_far_stall = 0;
    if (cover_far_stall == 64) cover_hit("far.rsp_space_full");
  end
end

// Move log lines in use, from the writes at the memory ports
int cover_log_table[bit [41:0]];

function automatic void cover_log_write(bit [41:0] line, bit [511:0] data);
  int per_table[int];
  if (data[0]) cover_log_table[line] = int'(data[13:8]);
  else cover_log_table.delete(line);
  foreach (cover_log_table[l]) begin
    if (per_table.exists(cover_log_table[l])) per_table[cover_log_table[l]]++;
    else per_table[cover_log_table[l]] = 1;
  end
  foreach (per_table[t]) if (per_table[t] >= 2) cover_hit("search.paths_in_one_table");
  if (cover_log_table.size() == PATH_LOG_LINES) cover_hit("search.log_full");
endfunction

// A fetch is taken as a run of consecutive SQ line reads of one queue with
// no gap over FETCH_GAP cycles. A longer run holds several fetches.
localparam int FETCH_GAP = 8;
int cover_fetch_lines[QUEUES];
bit [41:0] cover_fetch_next[QUEUES];
longint cover_fetch_last[QUEUES];

function automatic void cover_fetch_close(int queue);
  if (cover_fetch_lines[queue] != 0 && cover_fetch_lines[queue] % 2 == 0 &&
      cover_fetch_lines[queue] <= 8)
    cover_hit($sformatf("fetch.commands.%0d", cover_fetch_lines[queue] / 2));
  cover_fetch_lines[queue] = 0;
endfunction

function automatic void cover_fetch_read(bit [41:0] line);
  bit [41:0] first;
  int queue;
  first = line_of(SQ_BASE);
  if (line < first || line >= first + 42'(QUEUES) * 42'(SQ_STRIDE >> 6)) return;
  queue = int'((line - first) / 42'(SQ_STRIDE >> 6));
  if (cover_fetch_lines[queue] != 0 && line == cover_fetch_next[queue]) cover_fetch_lines[queue]++;
  else begin
    cover_fetch_close(queue);
    cover_fetch_lines[queue] = 1;
  end
  cover_fetch_next[queue] = line + 1;
  cover_fetch_last[queue] = cycle;
endfunction

// Reads of one fetch reach the two ports in either order, so the lines of a
// cycle are sorted before they are taken
always @(posedge clk) begin
  if (!rst_n) begin
    for (int q = 0; q < QUEUES; q++) cover_fetch_lines[q] = 0;
  end else begin
    bit [41:0] lines[$];
    lines.delete();
    if (m0_axi_arvalid && m0_axi_arready) lines.push_back(card_line(0, m0_axi_araddr));
    if (m1_axi_arvalid && m1_axi_arready) lines.push_back(card_line(1, m1_axi_araddr));
    lines.sort();
    foreach (lines[i]) cover_fetch_read(lines[i]);
    for (int q = 0; q < QUEUES; q++)
      if (cover_fetch_lines[q] != 0 && cycle - cover_fetch_last[q] > FETCH_GAP) cover_fetch_close(q);
  end
end

// What was open at the last clock edge before a reset began, after the
// first reset of the run. The edge before is taken because the drivers drop
// their state as the reset begins.
int cover_unrung[QUEUES];
bit [6:0] cover_open;
bit [2:0] cover_cut = '0;
bit cover_reset_done = 0;
bit cover_in_reset = 0;

always @(posedge clk) begin
  int open;
  open = 0;
  for (int q = 0; q < QUEUES; q++) if (outstanding[q] > cover_unrung[q]) open++;
  cover_open <= {
    open != 0,
    cover_loads_open != 0,
    cover_stores_open != 0,
    cover_far_open != 0,
    u_reg.busy,
    cover_mem_reads_open != 0,
    cover_mem_writes_open != 0
  };

  // An access on a port whose request was cut, in the first cycle after reset
  if (!rst_n) cover_in_reset = 1;
  else if (cover_in_reset) begin
    cover_in_reset = 0;
    if (cover_cut[2] && s_axi_arvalid) cover_hit("reset.load_after_open");
    if (cover_cut[1] && (s_axi_awvalid || s_axi_wvalid)) cover_hit("reset.store_after_open");
    if (cover_cut[0] && far_req_valid) cover_hit("reset.far_after_open");
    cover_cut = '0;
  end
end

always @(negedge rst_n) begin
  if (cover_reset_done) begin
    if (cover_open[6]) cover_hit("reset.commands_open");
    if (cover_open[5]) cover_hit("reset.host_load_open");
    if (cover_open[4]) cover_hit("reset.host_store_open");
    if (cover_open[3]) cover_hit("reset.far_open");
    if (cover_open[2]) cover_hit("reset.reg_access_open");
    if (cover_open[1]) cover_hit("reset.mem_read_open");
    if (cover_open[0]) cover_hit("reset.mem_write_open");
    cover_cut = cover_open[5:3];
  end
  cover_reset_done = 1;
  cover_slot_seen.delete();
  cover_fence_open.delete();
  cover_log_table.delete();
end

// Print every point at the end of the run, for the coverage report
final begin
  foreach (cover_hits[name]) $display("cover %s %0d", name, cover_hits[name]);
end
