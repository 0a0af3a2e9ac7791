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
  bit ar_busy = 0;
  bit aw_busy = 0;
  bit far_busy = 0;
  read_beat_t read_beats[int][$];
  bit [1:0] write_resps[int][$];
  far_beat_t far_beats[int][$];
  int unsigned timeout = 20000;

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
  end

  // Draw response backpressure each cycle
  always @(posedge clk) begin
    s_axi_bready  <= ($urandom_range(99) >= rsp_hold_pct);
    s_axi_rready  <= ($urandom_range(99) >= rsp_hold_pct);
    far_rsp_ready <= ($urandom_range(99) >= rsp_hold_pct);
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
    s_axi_awvalid = 0;
    s_axi_wvalid = 0;
    s_axi_arvalid = 0;
    far_req_valid = 0;
    ar_busy = 0;
    aw_busy = 0;
    far_busy = 0;
  endfunction

  // Issue a read and wait for every beat of it
  task automatic load(bit [47:0] addr, bit [7:0] id, output bit [511:0] data, output bit [1:0] resp,
                      output bit poison, input bit [7:0] len = 0, input bit [2:0] size = 3'd6);
    int key;
    key = int'(id);
    while (ar_busy) @(posedge clk);
    ar_busy = 1;
    s_axi_arid <= id;
    s_axi_araddr <= addr;
    s_axi_arlen <= len;
    s_axi_arsize <= size;
    s_axi_arvalid <= 1;
    do @(posedge clk); while (!(s_axi_arready && rst_n));
    s_axi_arvalid <= 0;
    ar_busy = 0;
    resp = 0;
    poison = 0;
    data = '0;
    for (int beat = 0; beat <= int'(len); beat++) begin
      int unsigned waited;
      waited = 0;
      while ((!read_beats.exists(
          key
      ) || read_beats[key].size() == 0) && waited < timeout)
      wait_response($sformatf("load id %0d", id), waited);
      if (waited >= timeout) begin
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

  // Issue a store with AW and W together and wait for its response
  task automatic store(bit [47:0] addr, bit [7:0] id, bit [511:0] data, bit [63:0] strb,
                       output bit [1:0] resp, input bit [7:0] len = 0, input bit [2:0] size = 3'd6);
    int key;
    bit aw_done;
    bit w_done;
    int beats_left;
    int unsigned waited;
    key = int'(id);
    while (aw_busy) @(posedge clk);
    aw_busy = 1;
    s_axi_awid <= id;
    s_axi_awaddr <= addr;
    s_axi_awlen <= len;
    s_axi_awsize <= size;
    s_axi_awvalid <= 1;
    s_axi_wdata <= data;
    s_axi_wstrb <= strb;
    s_axi_wlast <= (len == 0);
    s_axi_wvalid <= 1;
    aw_done = 0;
    w_done = 0;
    beats_left = int'(len) + 1;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (!rst_n) continue;
      if (!aw_done && s_axi_awready) begin
        aw_done = 1;
        s_axi_awvalid <= 0;
      end
      if (!w_done && s_axi_wready) begin
        beats_left--;
        if (beats_left == 0) begin
          w_done = 1;
          s_axi_wvalid <= 0;
        end else begin
          s_axi_wlast <= (beats_left == 1);
        end
      end
    end
    aw_busy = 0;
    waited  = 0;
    while ((!write_resps.exists(
        key
    ) || write_resps[key].size() == 0) && waited < timeout)
      wait_response($sformatf("store id %0d", id), waited);
    if (waited >= timeout) begin
      resp = 2'b11;
      return;
    end
    resp = write_resps[key].pop_front();
  endtask

  // Issue a far request and wait for its response beats
  task automatic far(bit [5:0] tag, bit [2:0] op, bit [47:0] addr0, bit [47:0] addr1,
                     bit [127:0] cmp, bit [127:0] swp, output far_beat_t beats[$]);
    int key;
    key = int'(tag);
    while (far_busy) @(posedge clk);
    far_busy = 1;
    far_req_tag <= tag;
    far_req_op <= op;
    far_req_addr0 <= addr0;
    far_req_addr1 <= addr1;
    far_req_cmp <= cmp;
    far_req_swp <= swp;
    far_req_valid <= 1;
    do @(posedge clk); while (!(far_req_ready && rst_n));
    far_req_valid <= 0;
    far_busy = 0;
    beats.delete();
    forever begin
      far_beat_t   got;
      int unsigned waited;
      waited = 0;
      while ((!far_beats.exists(
          key
      ) || far_beats[key].size() == 0) && waited < timeout)
      wait_response($sformatf("far tag %0d", tag), waited);
      if (waited >= timeout) break;
      got = far_beats[key].pop_front();
      beats.push_back(got);
      if (got.last) break;
      if (beats.size() > 2) begin
        dv_error($sformatf("far tag %0d: more than two response beats", tag));
        break;
      end
    end
  endtask

endmodule
