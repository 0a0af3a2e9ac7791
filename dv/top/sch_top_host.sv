// Host model: AXI loads and stores and far atomics
module sch_top_host (
    input logic clk,
    input logic rst_n,

    output logic [7:0] s_axi_awid,
    output logic [47:0] s_axi_awaddr,
    output logic [7:0] s_axi_awlen,
    output logic [2:0] s_axi_awsize,
    output logic [1:0] s_axi_awburst,
    output logic s_axi_awvalid,
    input logic s_axi_awready,
    output logic [511:0] s_axi_wdata,
    output logic [63:0] s_axi_wstrb,
    output logic s_axi_wlast,
    output logic s_axi_wvalid,
    input logic s_axi_wready,
    input logic [7:0] s_axi_bid,
    input logic [1:0] s_axi_bresp,
    input logic s_axi_bvalid,
    output logic s_axi_bready,
    output logic [7:0] s_axi_arid,
    output logic [47:0] s_axi_araddr,
    output logic [7:0] s_axi_arlen,
    output logic [2:0] s_axi_arsize,
    output logic [1:0] s_axi_arburst,
    output logic s_axi_arvalid,
    input logic s_axi_arready,
    input logic [7:0] s_axi_rid,
    input logic [511:0] s_axi_rdata,
    input logic [1:0] s_axi_rresp,
    input logic s_axi_rlast,
    input logic s_axi_ruser,
    input logic s_axi_rvalid,
    output logic s_axi_rready,

    output logic far_req_valid,
    input logic far_req_ready,
    output logic [5:0] far_req_tag,
    output logic [2:0] far_req_op,
    output logic [47:0] far_req_addr0,
    output logic [47:0] far_req_addr1,
    output logic [127:0] far_req_cmp,
    output logic [127:0] far_req_swp,
    input logic far_rsp_valid,
    output logic far_rsp_ready,
    input logic [5:0] far_rsp_tag,
    input logic [2:0] far_rsp_status,
    input logic far_rsp_applied,
    input logic far_rsp_last,
    input logic [511:0] far_rsp_data
);
  import sch_dv_pkg::*;
  import sch_top_ref_pkg::*;

  int unsigned rsp_hold_pct = 0;
  bit hold_b = 0;
  bit hold_r = 0;
  bit hold_far = 0;
  bit ar_busy = 0;
  bit aw_busy = 0;
  bit far_busy = 0;
  read_beat_t read_beats[int][$];
  bit [1:0] write_resps[int][$];
  far_beat_t far_beats[int][$];
  int unsigned timeout = 20000;

  // Bumped by every reset. An access task that sees it change gives up
  // quietly, because the block never answers a request cut by a reset.
  int unsigned generation = 0;

  // Drive the request ports from one process per channel. The access tasks
  // only set the next values, because Verilator inlines every task call and
  // would copy each nonblocking assignment into thousands of call sites.
  bit [7:0] next_arid;
  bit [47:0] next_araddr;
  bit [7:0] next_arlen;
  bit [2:0] next_arsize;
  bit next_arvalid;
  bit [7:0] next_awid;
  bit [47:0] next_awaddr;
  bit [7:0] next_awlen;
  bit [2:0] next_awsize;
  bit next_awvalid;
  bit [511:0] next_wdata;
  bit [63:0] next_wstrb;
  bit next_wlast;
  bit next_wvalid;
  bit [5:0] next_far_tag;
  bit [2:0] next_far_op;
  bit [47:0] next_far_addr0;
  bit [47:0] next_far_addr1;
  bit [127:0] next_far_cmp;
  bit [127:0] next_far_swp;
  bit next_far_valid;
  event drive_ar;
  event drive_aw;
  event drive_far;

  always @(drive_ar) begin
    s_axi_arid <= next_arid;
    s_axi_araddr <= next_araddr;
    s_axi_arlen <= next_arlen;
    s_axi_arsize <= next_arsize;
    s_axi_arvalid <= next_arvalid;
  end

  always @(drive_aw) begin
    s_axi_awid <= next_awid;
    s_axi_awaddr <= next_awaddr;
    s_axi_awlen <= next_awlen;
    s_axi_awsize <= next_awsize;
    s_axi_awvalid <= next_awvalid;
    s_axi_wdata <= next_wdata;
    s_axi_wstrb <= next_wstrb;
    s_axi_wlast <= next_wlast;
    s_axi_wvalid <= next_wvalid;
  end

  always @(drive_far) begin
    far_req_tag <= next_far_tag;
    far_req_op <= next_far_op;
    far_req_addr0 <= next_far_addr0;
    far_req_addr1 <= next_far_addr1;
    far_req_cmp <= next_far_cmp;
    far_req_swp <= next_far_swp;
    far_req_valid <= next_far_valid;
  end

  // Wait for a response queue to fill, or give up after the timeout
  task automatic wait_response(string what, ref int unsigned waited);
    @(posedge clk);
    waited++;
    if (waited == timeout) dv_error($sformatf("host model: no response to %s", what));
  endtask

  // Idle request channels
  initial begin
    s_axi_awvalid = 0;
    s_axi_wvalid = 0;
    s_axi_arvalid = 0;
    far_req_valid = 0;
    s_axi_awid = '0;
    s_axi_awaddr = '0;
    s_axi_awlen = '0;
    s_axi_awsize = 3'd6;
    s_axi_awburst = 2'd1;
    s_axi_wdata = '0;
    s_axi_wstrb = '0;
    s_axi_wlast = 1;
    s_axi_arid = '0;
    s_axi_araddr = '0;
    s_axi_arlen = '0;
    s_axi_arsize = 3'd6;
    s_axi_arburst = 2'd1;
    far_req_tag = '0;
    far_req_op = '0;
    far_req_addr0 = '0;
    far_req_addr1 = '0;
    far_req_cmp = '0;
    far_req_swp = '0;
    s_axi_bready = 1;
    s_axi_rready = 1;
    far_rsp_ready = 1;
    next_arid = '0;
    next_araddr = '0;
    next_arlen = '0;
    next_arsize = 3'd6;
    next_arvalid = 0;
    next_awid = '0;
    next_awaddr = '0;
    next_awlen = '0;
    next_awsize = 3'd6;
    next_awvalid = 0;
    next_wdata = '0;
    next_wstrb = '0;
    next_wlast = 1;
    next_wvalid = 0;
    next_far_tag = '0;
    next_far_op = '0;
    next_far_addr0 = '0;
    next_far_addr1 = '0;
    next_far_cmp = '0;
    next_far_swp = '0;
    next_far_valid = 0;
  end

  // Draw response backpressure each cycle, or hold a channel off
  always @(posedge clk) begin
    s_axi_bready  <= !hold_b && ($urandom_range(99) >= rsp_hold_pct);
    s_axi_rready  <= !hold_r && ($urandom_range(99) >= rsp_hold_pct);
    far_rsp_ready <= !hold_far && ($urandom_range(99) >= rsp_hold_pct);
  end

  // Collect responses by ID and tag
  always @(posedge clk) begin
    if (rst_n) begin
      if (s_axi_rvalid && s_axi_rready) begin
        read_beat_t beat;
        beat.data   = s_axi_rdata;
        beat.resp   = s_axi_rresp;
        beat.poison = s_axi_ruser;
        beat.last   = s_axi_rlast;
        read_beats[int'(s_axi_rid)].push_back(beat);
      end
      if (s_axi_bvalid && s_axi_bready) write_resps[int'(s_axi_bid)].push_back(s_axi_bresp);
      if (far_rsp_valid && far_rsp_ready) begin
        far_beat_t beat;
        beat.status = far_rsp_status;
        beat.applied = far_rsp_applied;
        beat.last = far_rsp_last;
        beat.data = far_rsp_data;
        far_beats[int'(far_rsp_tag)].push_back(beat);
      end
    end
  end

  // Forget everything in flight, after a reset
  function automatic void flush();
    read_beats.delete();
    write_resps.delete();
    far_beats.delete();
  endfunction

  // Drop request valids at once, for a reset in mid-transfer
  function automatic void abort();
    s_axi_awvalid <= 0;
    s_axi_wvalid <= 0;
    s_axi_arvalid <= 0;
    far_req_valid <= 0;
    next_awvalid = 0;
    next_wvalid = 0;
    next_arvalid = 0;
    next_far_valid = 0;
    ar_busy = 0;
    aw_busy = 0;
    far_busy = 0;
    generation++;
  endfunction

  // Access bodies as class methods, which Verilator compiles once instead of
  // expanding them at every call in the tests
  class access;
    // Issue a read and wait for every beat of it
    task automatic load(bit [47:0] addr, bit [7:0] id, output bit [511:0] data, output bit [1:0] resp,
                        output bit poison, input bit [7:0] len = 0, input bit [2:0] size = 3'd6);
      int key;
      int unsigned start;
      key = int'(id);
      while (ar_busy) @(posedge clk);
      start = generation;
      ar_busy = 1;
      next_arid = id;
      next_araddr = addr;
      next_arlen = len;
      next_arsize = size;
      next_arvalid = 1;
      ->drive_ar;
      do @(posedge clk); while (!(s_axi_arready && rst_n) && generation == start);
      resp = 0;
      poison = 0;
      data = '0;
      if (generation != start) begin
        resp = 2'b11;
        return;
      end
      next_arvalid = 0;
      ->drive_ar;
      ar_busy = 0;
      for (int beat = 0; beat <= int'(len); beat++) begin
        int unsigned waited;
        waited = 0;
        while ((!read_beats.exists(
            key
        ) || read_beats[key].size() == 0) && waited < timeout && generation == start)
        wait_response($sformatf("load id %0d", id), waited);
        if (waited >= timeout || generation != start) begin
          resp = 2'b11;
          return;
        end
        begin
          read_beat_t got;
          got = read_beats[key].pop_front();
          if (beat == 0) data = got.data;
          if (got.resp != 0) resp = got.resp;
          poison |= got.poison;
          if (got.last != (beat == int'(len)))
            dv_error($sformatf(
                     "host read id %0d: RLAST %0d on beat %0d of %0d", id, got.last, beat, len + 1));
        end
      end
    endtask

    // Send one AR and return once it is taken, leaving its beats to read_take
    task automatic read_issue(bit [47:0] addr, bit [7:0] id, bit [7:0] len, bit [2:0] size,
                              output bit accepted);
      int unsigned start;
      while (ar_busy) @(posedge clk);
      start = generation;
      ar_busy = 1;
      next_arid = id;
      next_araddr = addr;
      next_arlen = len;
      next_arsize = size;
      next_arvalid = 1;
      ->drive_ar;
      do @(posedge clk); while (!(s_axi_arready && rst_n) && generation == start);
      accepted = generation == start;
      if (!accepted) return;
      next_arvalid = 0;
      ->drive_ar;
      ar_busy = 0;
    endtask

    // Take the next beats of one read ID in arrival order, fewer on a timeout
    task automatic read_take(bit [7:0] id, int count, output read_beat_t beats[$]);
      int key;
      int unsigned start;
      key = int'(id);
      start = generation;
      beats.delete();
      while (beats.size() < count) begin
        int unsigned waited;
        waited = 0;
        while ((!read_beats.exists(
            key
        ) || read_beats[key].size() == 0) && waited < timeout && generation == start)
        wait_response($sformatf("read id %0d beat %0d", id, beats.size()), waited);
        if (waited >= timeout || generation != start) return;
        beats.push_back(read_beats[key].pop_front());
      end
    endtask

    // Issue a store and wait for its response. With w_lead above zero the
    // first W beat goes out alone, and AW follows once that beat is taken or
    // after w_lead cycles, whichever comes first.
    task automatic store(bit [47:0] addr, bit [7:0] id, bit [511:0] data, bit [63:0] strb,
                         output bit [1:0] resp, input bit [7:0] len = 0, input bit [2:0] size = 3'd6,
                         input int w_lead = 0);
      int key;
      bit aw_shown;
      bit aw_done;
      bit w_done;
      int beats_left;
      int waited_w;
      int unsigned waited;
      int unsigned start;
      key = int'(id);
      while (aw_busy) @(posedge clk);
      start = generation;
      aw_busy = 1;
      next_awid = id;
      next_awaddr = addr;
      next_awlen = len;
      next_awsize = size;
      next_awvalid = (w_lead <= 0);
      next_wdata = data;
      next_wstrb = strb;
      next_wlast = (len == 0);
      next_wvalid = 1;
      ->drive_aw;
      aw_shown = (w_lead <= 0);
      aw_done = 0;
      w_done = 0;
      waited_w = 0;
      beats_left = int'(len) + 1;
      while (!(aw_done && w_done) && generation == start) begin
        @(posedge clk);
        if (!rst_n) continue;
        if (aw_shown && !aw_done && s_axi_awready) begin
          aw_done = 1;
          next_awvalid = 0;
          ->drive_aw;
        end
        if (!w_done && s_axi_wready) begin
          beats_left--;
          if (beats_left == 0) begin
            w_done = 1;
            next_wvalid = 0;
          end else begin
            next_wlast = (beats_left == 1);
          end
          ->drive_aw;
        end

        // Show AW once the W beat is taken or the lead has passed
        waited_w++;
        if (!aw_shown && (beats_left <= int'(len) || waited_w >= w_lead)) begin
          aw_shown = 1;
          next_awvalid = 1;
          ->drive_aw;
        end
      end
      if (generation != start) begin
        resp = 2'b11;
        return;
      end
      aw_busy = 0;
      waited  = 0;
      while ((!write_resps.exists(
          key
      ) || write_resps[key].size() == 0) && waited < timeout && generation == start)
        wait_response($sformatf("store id %0d", id), waited);
      if (waited >= timeout || generation != start) begin
        resp = 2'b11;
        return;
      end
      resp = write_resps[key].pop_front();
    endtask

    // Issue a far request and wait for its response beats
    task automatic far(bit [5:0] tag, bit [2:0] op, bit [47:0] addr0, bit [47:0] addr1,
                       bit [127:0] cmp, bit [127:0] swp, output far_beat_t beats[$]);
      int key;
      int unsigned start;
      key = int'(tag);
      while (far_busy) @(posedge clk);
      start = generation;
      far_busy = 1;
      next_far_tag = tag;
      next_far_op = op;
      next_far_addr0 = addr0;
      next_far_addr1 = addr1;
      next_far_cmp = cmp;
      next_far_swp = swp;
      next_far_valid = 1;
      ->drive_far;
      do @(posedge clk); while (!(far_req_ready && rst_n) && generation == start);
      beats.delete();
      if (generation != start) return;
      next_far_valid = 0;
      ->drive_far;
      far_busy = 0;
      forever begin
        far_beat_t   got;
        int unsigned waited;
        waited = 0;
        while ((!far_beats.exists(
            key
        ) || far_beats[key].size() == 0) && waited < timeout && generation == start)
        wait_response($sformatf("far tag %0d", tag), waited);
        if (waited >= timeout || generation != start) break;
        got = far_beats[key].pop_front();
        beats.push_back(got);
        if (got.last) break;
        if (beats.size() > 2) begin
          dv_error($sformatf("far tag %0d: more than two response beats", tag));
          break;
        end
      end
    endtask
  endclass

  access bodies = new();

  task automatic load(bit [47:0] addr, bit [7:0] id, output bit [511:0] data, output bit [1:0] resp,
                      output bit poison, input bit [7:0] len = 0, input bit [2:0] size = 3'd6);
    bodies.load(addr, id, data, resp, poison, len, size);
  endtask

  task automatic read_issue(bit [47:0] addr, bit [7:0] id, bit [7:0] len, bit [2:0] size,
                            output bit accepted);
    bodies.read_issue(addr, id, len, size, accepted);
  endtask

  task automatic read_take(bit [7:0] id, int count, output read_beat_t beats[$]);
    bodies.read_take(id, count, beats);
  endtask

  task automatic store(bit [47:0] addr, bit [7:0] id, bit [511:0] data, bit [63:0] strb,
                       output bit [1:0] resp, input bit [7:0] len = 0, input bit [2:0] size = 3'd6,
                       input int w_lead = 0);
    bodies.store(addr, id, data, strb, resp, len, size, w_lead);
  endtask

  task automatic far(bit [5:0] tag, bit [2:0] op, bit [47:0] addr0, bit [47:0] addr1,
                     bit [127:0] cmp, bit [127:0] swp, output far_beat_t beats[$]);
    bodies.far(tag, op, addr0, addr1, cmp, swp, beats);
  endtask

endmodule
