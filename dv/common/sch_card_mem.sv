// Card memory with two controller ports
module sch_card_mem
  import sch_dv_pkg::*;
#(
    parameter int IL_BIT = 0
) (
    input logic clk,
    input logic rst_n,

    input logic [7:0] m0_axi_awid,
    input logic [47:0] m0_axi_awaddr,
    input logic [7:0] m0_axi_awlen,
    input logic [2:0] m0_axi_awsize,
    input logic [1:0] m0_axi_awburst,
    input logic m0_axi_awvalid,
    output logic m0_axi_awready,
    input logic [511:0] m0_axi_wdata,
    input logic [63:0] m0_axi_wstrb,
    input logic m0_axi_wlast,
    input logic m0_axi_wvalid,
    output logic m0_axi_wready,
    output logic [7:0] m0_axi_bid,
    output logic [1:0] m0_axi_bresp,
    output logic m0_axi_bvalid,
    input logic m0_axi_bready,
    input logic [7:0] m0_axi_arid,
    input logic [47:0] m0_axi_araddr,
    input logic [7:0] m0_axi_arlen,
    input logic [2:0] m0_axi_arsize,
    input logic [1:0] m0_axi_arburst,
    input logic m0_axi_arvalid,
    output logic m0_axi_arready,
    output logic [7:0] m0_axi_rid,
    output logic [511:0] m0_axi_rdata,
    output logic [1:0] m0_axi_rresp,
    output logic m0_axi_rlast,
    output logic m0_axi_ruser,
    output logic m0_axi_rvalid,
    input logic m0_axi_rready,
    input logic [7:0] m1_axi_awid,
    input logic [47:0] m1_axi_awaddr,
    input logic [7:0] m1_axi_awlen,
    input logic [2:0] m1_axi_awsize,
    input logic [1:0] m1_axi_awburst,
    input logic m1_axi_awvalid,
    output logic m1_axi_awready,
    input logic [511:0] m1_axi_wdata,
    input logic [63:0] m1_axi_wstrb,
    input logic m1_axi_wlast,
    input logic m1_axi_wvalid,
    output logic m1_axi_wready,
    output logic [7:0] m1_axi_bid,
    output logic [1:0] m1_axi_bresp,
    output logic m1_axi_bvalid,
    input logic m1_axi_bready,
    input logic [7:0] m1_axi_arid,
    input logic [47:0] m1_axi_araddr,
    input logic [7:0] m1_axi_arlen,
    input logic [2:0] m1_axi_arsize,
    input logic [1:0] m1_axi_arburst,
    input logic m1_axi_arvalid,
    output logic m1_axi_arready,
    output logic [7:0] m1_axi_rid,
    output logic [511:0] m1_axi_rdata,
    output logic [1:0] m1_axi_rresp,
    output logic m1_axi_rlast,
    output logic m1_axi_ruser,
    output logic m1_axi_rvalid,
    input logic m1_axi_rready
);

  sch_line_store store = new();

  // Hand the store to both ports before the first edge
  initial begin
    u_port0.store = store;
    u_port1.store = store;
  end

  sch_axi_mem_port #(
      .PORT  (0),
      .IL_BIT(IL_BIT)
  ) u_port0 (
      .clk(clk),
      .rst_n(rst_n),
      .axi_awid(m0_axi_awid),
      .axi_awaddr(m0_axi_awaddr),
      .axi_awlen(m0_axi_awlen),
      .axi_awsize(m0_axi_awsize),
      .axi_awburst(m0_axi_awburst),
      .axi_awvalid(m0_axi_awvalid),
      .axi_awready(m0_axi_awready),
      .axi_wdata(m0_axi_wdata),
      .axi_wstrb(m0_axi_wstrb),
      .axi_wlast(m0_axi_wlast),
      .axi_wvalid(m0_axi_wvalid),
      .axi_wready(m0_axi_wready),
      .axi_bid(m0_axi_bid),
      .axi_bresp(m0_axi_bresp),
      .axi_bvalid(m0_axi_bvalid),
      .axi_bready(m0_axi_bready),
      .axi_arid(m0_axi_arid),
      .axi_araddr(m0_axi_araddr),
      .axi_arlen(m0_axi_arlen),
      .axi_arsize(m0_axi_arsize),
      .axi_arburst(m0_axi_arburst),
      .axi_arvalid(m0_axi_arvalid),
      .axi_arready(m0_axi_arready),
      .axi_rid(m0_axi_rid),
      .axi_rdata(m0_axi_rdata),
      .axi_rresp(m0_axi_rresp),
      .axi_rlast(m0_axi_rlast),
      .axi_ruser(m0_axi_ruser),
      .axi_rvalid(m0_axi_rvalid),
      .axi_rready(m0_axi_rready)
  );

  sch_axi_mem_port #(
      .PORT  (1),
      .IL_BIT(IL_BIT)
  ) u_port1 (
      .clk(clk),
      .rst_n(rst_n),
      .axi_awid(m1_axi_awid),
      .axi_awaddr(m1_axi_awaddr),
      .axi_awlen(m1_axi_awlen),
      .axi_awsize(m1_axi_awsize),
      .axi_awburst(m1_axi_awburst),
      .axi_awvalid(m1_axi_awvalid),
      .axi_awready(m1_axi_awready),
      .axi_wdata(m1_axi_wdata),
      .axi_wstrb(m1_axi_wstrb),
      .axi_wlast(m1_axi_wlast),
      .axi_wvalid(m1_axi_wvalid),
      .axi_wready(m1_axi_wready),
      .axi_bid(m1_axi_bid),
      .axi_bresp(m1_axi_bresp),
      .axi_bvalid(m1_axi_bvalid),
      .axi_bready(m1_axi_bready),
      .axi_arid(m1_axi_arid),
      .axi_araddr(m1_axi_araddr),
      .axi_arlen(m1_axi_arlen),
      .axi_arsize(m1_axi_arsize),
      .axi_arburst(m1_axi_arburst),
      .axi_arvalid(m1_axi_arvalid),
      .axi_arready(m1_axi_arready),
      .axi_rid(m1_axi_rid),
      .axi_rdata(m1_axi_rdata),
      .axi_rresp(m1_axi_rresp),
      .axi_rlast(m1_axi_rlast),
      .axi_ruser(m1_axi_ruser),
      .axi_rvalid(m1_axi_rvalid),
      .axi_rready(m1_axi_rready)
  );

  // Backdoor access
  task automatic backdoor_write(line_addr_t line, line_data_t data);
    store.lines[line] = data;
  endtask

  task automatic backdoor_read(line_addr_t line, output line_data_t data);
    data = store.read(line);
  endtask

  function automatic line_data_t peek(line_addr_t line);
    return store.read(line);
  endfunction

  function automatic bit written(line_addr_t line);
    return store.lines.exists(line);
  endfunction

  function automatic int port_of(line_addr_t line);
    return int'(line[IL_BIT]);
  endfunction

  // Port settings, for one port or both (port -1)
  task automatic set_latency(int unsigned min_cycles, int unsigned max_cycles, int port = -1);
    if (port != 1) u_port0.set_latency(min_cycles, max_cycles);
    if (port != 0) u_port1.set_latency(min_cycles, max_cycles);
  endtask

  task automatic set_reorder(bit enable, int port = -1);
    if (port != 1) u_port0.set_reorder(enable);
    if (port != 0) u_port1.set_reorder(enable);
  endtask

  task automatic set_backpressure(int unsigned ar_pct, int unsigned aw_pct, int unsigned w_pct,
                                  int port = -1);
    if (port != 1) u_port0.set_backpressure(ar_pct, aw_pct, w_pct);
    if (port != 0) u_port1.set_backpressure(ar_pct, aw_pct, w_pct);
  endtask

  // Error injection by card line, counted per line
  task automatic inject_rd_slverr(line_addr_t line, int unsigned count = 1);
    store.rd_slverr_left[line] = count;
  endtask

  task automatic inject_wr_slverr(line_addr_t line, int unsigned count = 1);
    store.wr_slverr_left[line] = count;
  endtask

  task automatic inject_poison(line_addr_t line, int unsigned count = 1);
    store.poison_left[line] = count;
  endtask

  // The next 'count' writes served on a line change the store and are
  // answered SLVERR all the same, as a controller may do. A pending plain
  // SLVERR of the line is taken first.
  task automatic inject_wr_slverr_applied(line_addr_t line, int unsigned count = 1);
    store.wr_applied_left[line] = count;
  endtask

  // Let 'after' more writes of a line through, then answer the next 'count'
  // SLVERR without changing the store. A pending inject_wr_slverr count of
  // the line is taken first.
  task automatic fail_writes(line_addr_t line, int unsigned count, int unsigned after = 0);
    store.wr_fail_after[line] = after;
    store.wr_fail_left[line]  = count;
  endtask

  function automatic int fail_writes_left(line_addr_t line);
    if (!store.wr_fail_left.exists(line)) return 0;
    return int'(store.wr_fail_left[line]);
  endfunction

  // Responses that answer no transaction: R beats (is_write 0) or B
  // responses (is_write 1) on one port, each with an ID that has nothing open
  // when it reaches the channel
  task automatic send_stray(int port, bit is_write, int count = 1);
    if (port == 0) u_port0.send_stray(is_write, count);
    else u_port1.send_stray(is_write, count);
  endtask

  function automatic int strays_taken(int port, bit is_write);
    if (port == 0) return is_write ? u_port0.stray_b_sent : u_port0.stray_r_sent;
    return is_write ? u_port1.stray_b_sent : u_port1.stray_r_sent;
  endfunction

  // Error injection by rate, in parts per million of transactions
  task automatic set_error_rates(int unsigned rd_slverr_ppm, int unsigned wr_slverr_ppm,
                                 int unsigned poison_ppm);
    store.rd_slverr_ppm = rd_slverr_ppm;
    store.wr_slverr_ppm = wr_slverr_ppm;
    store.poison_ppm = poison_ppm;
  endtask

  // Applied write SLVERRs by rate, drawn for writes that took no plain SLVERR
  task automatic set_wr_slverr_applied_rate(int unsigned ppm);
    store.wr_applied_ppm = ppm;
  endtask

  task automatic clear_errors();
    store.clear_errors();
  endtask

  // Open a range of lines to errors by rate. Once a range is open, lines
  // outside every open range take none.
  task automatic set_rate_lines(line_addr_t first, int unsigned count);
    for (int unsigned i = 0; i < count; i++) store.rate_line[first+line_addr_t'(i)] = 1;
  endtask

  // Keep a write error by rate off the write that follows one on its line
  task automatic set_rate_spaced(bit enable);
    store.rate_spaced = enable;
  endtask

  // Errors given on one line since clear_errors, write SLVERRs applied or not
  function automatic void errors_on(line_addr_t line, output int unsigned rd_slverr,
                                    output int unsigned wr_slverr, output int unsigned poison);
    rd_slverr = store.rd_slverr_on.exists(line) ? store.rd_slverr_on[line] : 0;
    wr_slverr = store.wr_slverr_on.exists(line) ? store.wr_slverr_on[line] : 0;
    poison = store.poison_on.exists(line) ? store.poison_on[line] : 0;
  endfunction

  // Lines that have taken any error since clear_errors
  function automatic void error_lines(ref line_addr_t found[$]);
    bit seen[line_addr_t];
    found.delete();
    foreach (store.rd_slverr_on[line]) seen[line] = 1;
    foreach (store.wr_slverr_on[line]) seen[line] = 1;
    foreach (store.poison_on[line]) seen[line] = 1;
    foreach (seen[line]) found.push_back(line);
  endfunction

  task automatic get_error_counts(output longint unsigned rd_slverr,
                                  output longint unsigned wr_slverr,
                                  output longint unsigned poison);
    rd_slverr = store.rd_slverr_count;
    wr_slverr = store.wr_slverr_count;
    poison = store.poison_count;
  endtask

  // Write SLVERRs given for writes that were applied (also in wr_slverr above)
  function automatic longint unsigned applied_slverr_count();
    return store.wr_applied_count;
  endfunction

  // Hold the responses to a line's reads or writes until released. A hold takes
  // the next 'count' transactions (0 for every one), and a write only when its
  // data matches 'match' under 'mask'.
  function automatic void hold_reads(line_addr_t line, int count = 0);
    if (port_of(line) == 0) u_port0.hold(0, line, count, '0, '0);
    else u_port1.hold(0, line, count, '0, '0);
  endfunction

  function automatic void hold_writes(line_addr_t line, int count = 0, line_data_t mask = '0,
                                      line_data_t match = '0);
    if (port_of(line) == 0) u_port0.hold(1, line, count, mask, match);
    else u_port1.hold(1, line, count, mask, match);
  endfunction

  function automatic int held_reads(line_addr_t line);
    return port_of(line) == 0 ? u_port0.held(0, line) : u_port1.held(0, line);
  endfunction

  function automatic int held_writes(line_addr_t line);
    return port_of(line) == 0 ? u_port0.held(1, line) : u_port1.held(1, line);
  endfunction

  function automatic void release_reads(line_addr_t line);
    if (port_of(line) == 0) u_port0.release_held(0, line);
    else u_port1.release_held(0, line);
  endfunction

  function automatic void release_writes(line_addr_t line);
    if (port_of(line) == 0) u_port0.release_held(1, line);
    else u_port1.release_held(1, line);
  endfunction

  function automatic void end_holds();
    u_port0.end_holds();
    u_port1.end_holds();
  endfunction

  // Statistics
  task automatic reset_stats();
    u_port0.reset_stats();
    u_port1.reset_stats();
  endtask

  task automatic get_stats(int port, output longint transfers, output longint cycles,
                           output int rd_inflight_max, output int wr_inflight_max);
    if (port == 0) begin
      transfers = u_port0.stat_transfers;
      cycles = u_port0.stat_cycles;
      rd_inflight_max = u_port0.rd_inflight_max;
      wr_inflight_max = u_port0.wr_inflight_max;
    end else begin
      transfers = u_port1.stat_transfers;
      cycles = u_port1.stat_cycles;
      rd_inflight_max = u_port1.rd_inflight_max;
      wr_inflight_max = u_port1.wr_inflight_max;
    end
  endtask

  task automatic get_latency_seen(int port, output longint min_cycles, output longint max_cycles);
    if (port == 0) begin
      min_cycles = u_port0.latency_seen_min;
      max_cycles = u_port0.latency_seen_max;
    end else begin
      min_cycles = u_port1.latency_seen_min;
      max_cycles = u_port1.latency_seen_max;
    end
  endtask

  // Per-line log of the values written through the ports
  task automatic set_write_log(bit enable);
    store.log_writes = enable;
    if (!enable) store.write_log.delete();
  endtask

  function automatic int write_log_size(line_addr_t line);
    if (!store.write_log.exists(line)) return 0;
    return store.write_log[line].size();
  endfunction

  function automatic line_data_t write_log_entry(line_addr_t line, int index);
    return store.write_log[line][index];
  endfunction

  // Text dump for the offline checker
  task automatic dump(string path, output int count);
    count = store.dump(path);
  endtask

endmodule
