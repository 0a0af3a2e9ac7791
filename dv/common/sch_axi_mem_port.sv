// Memory controller port model
module sch_axi_mem_port
  import sch_dv_pkg::*;
#(
    parameter int PORT   = 0,
    parameter int IL_BIT = 0
) (
    input logic clk,
    input logic rst_n,

    input  logic [  7:0] axi_awid,
    input  logic [ 47:0] axi_awaddr,
    input  logic [  7:0] axi_awlen,
    input  logic [  2:0] axi_awsize,
    input  logic [  1:0] axi_awburst,
    input  logic         axi_awvalid,
    output logic         axi_awready,
    input  logic [511:0] axi_wdata,
    input  logic [ 63:0] axi_wstrb,
    input  logic         axi_wlast,
    input  logic         axi_wvalid,
    output logic         axi_wready,
    output logic [  7:0] axi_bid,
    output logic [  1:0] axi_bresp,
    output logic         axi_bvalid,
    input  logic         axi_bready,
    input  logic [  7:0] axi_arid,
    input  logic [ 47:0] axi_araddr,
    input  logic [  7:0] axi_arlen,
    input  logic [  2:0] axi_arsize,
    input  logic [  1:0] axi_arburst,
    input  logic         axi_arvalid,
    output logic         axi_arready,
    output logic [  7:0] axi_rid,
    output logic [511:0] axi_rdata,
    output logic [  1:0] axi_rresp,
    output logic         axi_rlast,
    output logic         axi_ruser,
    output logic         axi_rvalid,
    input  logic         axi_rready
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [511:0] ERROR_FILL = {8{64'hDEAD_BEEF_DEAD_BEEF}};

  // Shared store, set by the parent before the first clock edge
  sch_line_store store;

  // Run-time settings
  int unsigned latency_min = 60;
  int unsigned latency_max = 400;
  bit reorder = 1;
  int unsigned ar_stall_pct = 0;
  int unsigned aw_stall_pct = 0;
  int unsigned w_stall_pct = 0;

  // Statistics
  longint cycle = 0;
  longint stat_cycles = 0;
  longint stat_transfers = 0;
  longint stat_reads = 0;
  longint stat_writes = 0;
  int rd_inflight = 0;
  int wr_inflight = 0;
  int rd_inflight_max = 0;
  int wr_inflight_max = 0;
  longint latency_seen_min = 0;
  longint latency_seen_max = 0;

  // Transactions and responses
  mem_txn_t pending[$];
  mem_rsp_t rsp_r[$];
  mem_rsp_t rsp_b[$];
  mem_txn_t aw_wait[$];
  mem_txn_t w_wait[$];
  mem_hold_t holds[2][line_addr_t];
  int issued_seq[2][256];
  int done_seq[2][256];
  longint last_due = 0;

  // Responses that answer nothing, and transactions open per ID
  int stray_r_left = 0;
  int stray_b_left = 0;
  int stray_r_sent = 0;
  int stray_b_sent = 0;
  int open_ids[2][256];

  function automatic line_addr_t card_line(logic [47:0] port_addr);
    line_addr_t port_line;
    line_addr_t low_mask;
    port_line = line_addr_t'(port_addr[47:6]);
    low_mask  = (line_addr_t'(1) << IL_BIT) - 1;
    return ((port_line >> IL_BIT) << (IL_BIT + 1)) | (line_addr_t'(PORT) << IL_BIT) |
        (port_line & low_mask);
  endfunction

  function automatic longint draw_due();
    longint due;
    due = cycle + longint'($urandom_range(latency_max, latency_min));
    if (!reorder && due < last_due) due = last_due;
    last_due = due;
    return due;
  endfunction

  function automatic bit stall(int unsigned pct);
    if (pct == 0) return 0;
    return $urandom_range(99) < pct;
  endfunction

  // Take a transaction for a hold set on its line, if its data matches
  function automatic bit take_hold(mem_txn_t txn);
    int kind;
    kind = txn.is_write ? 1 : 0;
    if (!holds[kind].exists(txn.line)) return 0;
    if (txn.is_write && (txn.data & holds[kind][txn.line].mask) != holds[kind][txn.line].match)
      return 0;
    if (holds[kind][txn.line].left == 1) holds[kind].delete(txn.line);
    else if (holds[kind][txn.line].left > 1) holds[kind][txn.line].left--;
    return 1;
  endfunction

  // Accept one transaction into the pending list
  function automatic void accept(mem_txn_t txn);
    int kind;
    kind = txn.is_write ? 1 : 0;
    txn.start = cycle;
    txn.due = draw_due();
    txn.seq = issued_seq[kind][txn.id];
    txn.held = take_hold(txn);
    issued_seq[kind][txn.id]++;
    pending.push_back(txn);
  endfunction

  // Pick the eligible transaction with the earliest due cycle
  function automatic int pick();
    int best;
    best = -1;
    foreach (pending[i]) begin
      int kind;
      kind = pending[i].is_write ? 1 : 0;
      if (!pending[i].held && pending[i].due <= cycle &&
          pending[i].seq == done_seq[kind][pending[i].id]) begin
        if (best < 0 || pending[i].due < pending[best].due) best = i;
      end
      if (!reorder) break;
    end
    return best;
  endfunction

  // Complete one transaction against the store
  function automatic void serve(mem_txn_t txn);
    mem_rsp_t rsp;
    int kind;
    kind = txn.is_write ? 1 : 0;
    done_seq[kind][txn.id]++;
    if (stat_transfers == 0 || cycle - txn.start < latency_seen_min)
      latency_seen_min = cycle - txn.start;
    if (cycle - txn.start > latency_seen_max) latency_seen_max = cycle - txn.start;
    rsp.id = txn.id;
    rsp.stray = 0;
    rsp.id_set = 1;
    rsp.poison = 0;
    rsp.resp = RESP_OKAY;
    rsp.data = '0;
    if (txn.is_write) begin
      if (store.take_wr_slverr(txn.line)) begin
        rsp.resp = RESP_SLVERR;
      end else begin
        store.write(txn.line, txn.data, txn.strb);
        // A controller that writes the line and still answers SLVERR
        if (store.take_wr_applied(txn.line)) rsp.resp = RESP_SLVERR;
      end
      rsp_b.push_back(rsp);
      stat_writes++;
    end else begin
      if (store.take_rd_slverr(txn.line)) begin
        rsp.resp = RESP_SLVERR;
        rsp.data = ERROR_FILL;
      end else begin
        rsp.data   = store.read(txn.line);
        rsp.poison = store.take_poison(txn.line);
      end
      rsp_r.push_back(rsp);
      stat_reads++;
    end
    stat_transfers++;
  endfunction

  function automatic void clear_state();
    pending.delete();
    rsp_r.delete();
    rsp_b.delete();
    aw_wait.delete();
    w_wait.delete();
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < 256; i++) begin
        issued_seq[k][i] = 0;
        done_seq[k][i]   = 0;
        open_ids[k][i]   = 0;
      end
    end
    stray_r_left = 0;
    stray_b_left = 0;
    rd_inflight = 0;
    wr_inflight = 0;
    last_due = 0;
  endfunction

  // Queue a response with no transaction behind it
  function automatic mem_rsp_t stray_rsp();
    mem_rsp_t rsp;
    rsp.id = '0;
    rsp.data = {16{32'h5752_4159}};
    rsp.resp = RESP_OKAY;
    rsp.poison = 0;
    rsp.stray = 1;
    rsp.id_set = 0;
    return rsp;
  endfunction

  // Pick an ID with nothing open, from the low 64 IDs where one is free. The
  // ID is drawn only when the response reaches the channel, because an ID
  // free when the response was queued can be in use by then.
  function automatic bit [7:0] free_id(int kind);
    bit [7:0] free[$];
    for (int i = 0; i < 64; i++) if (open_ids[kind][i] == 0) free.push_back(8'(i));
    if (free.size() == 0) for (int i = 64; i < 256; i++) if (open_ids[kind][i] == 0) free.push_back(8'(i));
    if (free.size() == 0) begin
      dv_error($sformatf("memory port %0d: no free ID for a stray response", PORT));
      return '0;
    end
    return free[$urandom_range(free.size() - 1)];
  endfunction

  // Check the single-beat shape
  function automatic void check_shape(string channel, logic [47:0] addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst);
    if (len !== 8'd0 || size !== 3'd6 || burst !== 2'b01 || addr[5:0] !== 6'd0) begin
      dv_error($sformatf(
               "memory port %0d: %s shape len %0d size %0d burst %0d addr %h",
               PORT,
               channel,
               len,
               size,
               burst,
               addr
               ));
    end
    if (addr[47] !== 1'b0) begin
      dv_error($sformatf("memory port %0d: %s address %h beyond the port range", PORT, channel, addr
               ));
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_state();
      axi_arready <= 1'b0;
      axi_awready <= 1'b0;
      axi_wready  <= 1'b0;
      axi_rvalid  <= 1'b0;
      axi_bvalid  <= 1'b0;
      axi_rid     <= '0;
      axi_rdata   <= '0;
      axi_rresp   <= '0;
      axi_rlast   <= 1'b0;
      axi_ruser   <= 1'b0;
      axi_bid     <= '0;
      axi_bresp   <= '0;
    end else begin
      mem_txn_t txn;
      int chosen;
      cycle++;
      stat_cycles++;
      if (store == null) store = new();

      // Retire responses taken this edge
      if (axi_rvalid && axi_rready) begin
        if (rsp_r[0].stray) begin
          stray_r_sent++;
        end else begin
          rd_inflight--;
          open_ids[0][rsp_r[0].id]--;
        end
        void'(rsp_r.pop_front());
      end
      if (axi_bvalid && axi_bready) begin
        if (rsp_b[0].stray) begin
          stray_b_sent++;
        end else begin
          wr_inflight--;
          open_ids[1][rsp_b[0].id]--;
        end
        void'(rsp_b.pop_front());
      end

      // Accept read addresses
      if (axi_arvalid && axi_arready) begin
        check_shape("AR", axi_araddr, axi_arlen, axi_arsize, axi_arburst);
        txn = '{default: '0};
        txn.is_write = 0;
        txn.id = axi_arid;
        txn.line = card_line(axi_araddr);
        accept(txn);
        open_ids[0][txn.id]++;
        rd_inflight++;
        if (rd_inflight > rd_inflight_max) rd_inflight_max = rd_inflight;
      end

      // Accept write addresses and data, paired in order
      if (axi_awvalid && axi_awready) begin
        check_shape("AW", axi_awaddr, axi_awlen, axi_awsize, axi_awburst);
        txn = '{default: '0};
        txn.is_write = 1;
        txn.id = axi_awid;
        txn.line = card_line(axi_awaddr);
        aw_wait.push_back(txn);
        open_ids[1][txn.id]++;
        wr_inflight++;
        if (wr_inflight > wr_inflight_max) wr_inflight_max = wr_inflight;
      end
      if (axi_wvalid && axi_wready) begin
        if (axi_wlast !== 1'b1) dv_error($sformatf("memory port %0d: W beat without WLAST", PORT));
        txn = '{default: '0};
        txn.data = axi_wdata;
        txn.strb = axi_wstrb;
        w_wait.push_back(txn);
      end
      while (aw_wait.size() != 0 && w_wait.size() != 0) begin
        txn = aw_wait.pop_front();
        txn.data = w_wait[0].data;
        txn.strb = w_wait[0].strb;
        void'(w_wait.pop_front());
        accept(txn);
      end

      // Serve one line per cycle, reads and writes together
      chosen = pick();
      if (chosen >= 0) begin
        txn = pending[chosen];
        pending.delete(chosen);
        serve(txn);
      end

      // Queue the stray responses asked for
      if (stray_r_left != 0) begin
        rsp_r.push_back(stray_rsp());
        stray_r_left--;
      end
      if (stray_b_left != 0) begin
        rsp_b.push_back(stray_rsp());
        stray_b_left--;
      end

      // Present responses
      if (rsp_r.size() != 0 && !rsp_r[0].id_set) begin
        rsp_r[0].id = free_id(0);
        rsp_r[0].id_set = 1;
      end
      if (rsp_b.size() != 0 && !rsp_b[0].id_set) begin
        rsp_b[0].id = free_id(1);
        rsp_b[0].id_set = 1;
      end
      if (rsp_r.size() != 0) begin
        axi_rvalid <= 1'b1;
        axi_rid    <= rsp_r[0].id;
        axi_rdata  <= rsp_r[0].data;
        axi_rresp  <= rsp_r[0].resp;
        axi_ruser  <= rsp_r[0].poison;
        axi_rlast  <= 1'b1;
      end else begin
        axi_rvalid <= 1'b0;
      end
      if (rsp_b.size() != 0) begin
        axi_bvalid <= 1'b1;
        axi_bid    <= rsp_b[0].id;
        axi_bresp  <= rsp_b[0].resp;
      end else begin
        axi_bvalid <= 1'b0;
      end

      // Draw request backpressure. No address is taken while a stray response
      // is on its channel, so its ID cannot come into use before it is taken.
      axi_arready <= !stall(ar_stall_pct) && !(rsp_r.size() != 0 && rsp_r[0].stray);
      axi_awready <= !stall(aw_stall_pct) && !(rsp_b.size() != 0 && rsp_b[0].stray);
      axi_wready  <= !stall(w_stall_pct);
    end
  end

  // Settings
  task automatic set_latency(int unsigned min_cycles, int unsigned max_cycles);
    if (min_cycles < 1 || max_cycles < min_cycles) begin
      dv_error($sformatf(
               "memory port %0d: bad latency range %0d to %0d", PORT, min_cycles, max_cycles));
    end else begin
      latency_min = min_cycles;
      latency_max = max_cycles;
    end
  endtask

  task automatic set_reorder(bit enable);
    reorder = enable;
  endtask

  // Send responses whose ID has nothing open, after the responses queued now
  task automatic send_stray(bit is_write, int count = 1);
    if (is_write) stray_b_left += count;
    else stray_r_left += count;
  endtask

  task automatic set_backpressure(int unsigned ar_pct, int unsigned aw_pct, int unsigned w_pct);
    ar_stall_pct = ar_pct;
    aw_stall_pct = aw_pct;
    w_stall_pct  = w_pct;
  endtask

  // Hold the next 'count' transactions of one kind to a line (0 for every one).
  // A write is taken only when its data matches 'match' under 'mask'.
  function automatic void hold(bit is_write, line_addr_t line, int count, line_data_t mask,
                               line_data_t match);
    holds[is_write][line] = '{left: count, mask: mask, match: match & mask};
  endfunction

  function automatic int held(bit is_write, line_addr_t line);
    int count;
    count = 0;
    foreach (pending[i]) if (pending[i].held && pending[i].is_write == is_write &&
                             pending[i].line == line) count++;
    return count;
  endfunction

  // Let the held transactions of a line go, keeping the hold for later ones
  function automatic void release_held(bit is_write, line_addr_t line);
    foreach (pending[i]) begin
      if (pending[i].held && pending[i].is_write == is_write && pending[i].line == line) begin
        pending[i].held = 0;
        if (pending[i].due < cycle + 1) pending[i].due = cycle + 1;
      end
    end
  endfunction

  // Drop every hold and let everything held go
  function automatic void end_holds();
    holds[0].delete();
    holds[1].delete();
    foreach (pending[i]) begin
      if (pending[i].held) begin
        pending[i].held = 0;
        if (pending[i].due < cycle + 1) pending[i].due = cycle + 1;
      end
    end
  endfunction

  task automatic reset_stats();
    stat_cycles = 0;
    stat_transfers = 0;
    stat_reads = 0;
    stat_writes = 0;
    latency_seen_min = 0;
    latency_seen_max = 0;
    rd_inflight_max = rd_inflight;
    wr_inflight_max = wr_inflight;
  endtask

  // Check the AXI valid rule on every request channel
  property p_hold(logic valid, logic ready, logic [599:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_ar_hold :
  assert property (p_hold(axi_arvalid, axi_arready, {536'd0, axi_arid, axi_araddr, axi_arlen}))
  else dv_error($sformatf("memory port %0d: AR changed before ARREADY", PORT));
  a_aw_hold :
  assert property (p_hold(axi_awvalid, axi_awready, {536'd0, axi_awid, axi_awaddr, axi_awlen}))
  else dv_error($sformatf("memory port %0d: AW changed before AWREADY", PORT));
  a_w_hold :
  assert property (p_hold(axi_wvalid, axi_wready, {axi_wdata, axi_wstrb, 23'd0, axi_wlast}))
  else dv_error($sformatf("memory port %0d: W changed before WREADY", PORT));
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {axi_arvalid, axi_awvalid, axi_wvalid, axi_rready, axi_bready}
  ))
  else dv_error($sformatf("memory port %0d: unknown handshake input", PORT));

endmodule
