// Schooner-CHE performance testbench
module tb_perf
  import sch_hash_ref_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [15:0] s_axil_awaddr,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    input logic [31:0] s_axil_wdata,
    input logic [3:0] s_axil_wstrb,
    output logic s_axil_bvalid,
    output logic [1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    input logic [15:0] s_axil_araddr,
    output logic s_axil_rvalid,
    output logic [31:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp
);

  `include "sch_regs.vh"

  logic [15:0] irq;

  // Host AXI4 slave
  logic [7:0] s_axi_awid;
  logic [47:0] s_axi_awaddr;
  logic [7:0] s_axi_awlen;
  logic [2:0] s_axi_awsize;
  logic [1:0] s_axi_awburst;
  logic s_axi_awvalid;
  logic s_axi_awready;
  logic [511:0] s_axi_wdata;
  logic [63:0] s_axi_wstrb;
  logic s_axi_wlast;
  logic s_axi_wvalid;
  logic s_axi_wready;
  logic [7:0] s_axi_bid;
  logic [1:0] s_axi_bresp;
  logic s_axi_bvalid;
  logic s_axi_bready;
  logic [7:0] s_axi_arid;
  logic [47:0] s_axi_araddr;
  logic [7:0] s_axi_arlen;
  logic [2:0] s_axi_arsize;
  logic [1:0] s_axi_arburst;
  logic s_axi_arvalid;
  logic s_axi_arready;
  logic [7:0] s_axi_rid;
  logic [511:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_rlast;
  logic s_axi_ruser;
  logic s_axi_rvalid;
  logic s_axi_rready;

  // Far-atomic channel
  logic far_req_valid;
  logic far_req_ready;
  logic [5:0] far_req_tag;
  logic [2:0] far_req_op;
  logic [47:0] far_req_addr0;
  logic [47:0] far_req_addr1;
  logic [127:0] far_req_cmp;
  logic [127:0] far_req_swp;
  logic far_rsp_valid;
  logic far_rsp_ready;
  logic [5:0] far_rsp_tag;
  logic [2:0] far_rsp_status;
  logic far_rsp_applied;
  logic far_rsp_last;
  logic [511:0] far_rsp_data;

  // Register slave, driven from the C++ sequencer
  logic [2:0] s_axil_awprot;
  logic s_axil_bready;
  logic [2:0] s_axil_arprot;
  logic s_axil_rready;

  // Memory masters
  logic [7:0] m0_axi_awid;
  logic [47:0] m0_axi_awaddr;
  logic [7:0] m0_axi_awlen;
  logic [2:0] m0_axi_awsize;
  logic [1:0] m0_axi_awburst;
  logic m0_axi_awvalid;
  logic m0_axi_awready;
  logic [511:0] m0_axi_wdata;
  logic [63:0] m0_axi_wstrb;
  logic m0_axi_wlast;
  logic m0_axi_wvalid;
  logic m0_axi_wready;
  logic [7:0] m0_axi_bid;
  logic [1:0] m0_axi_bresp;
  logic m0_axi_bvalid;
  logic m0_axi_bready;
  logic [7:0] m0_axi_arid;
  logic [47:0] m0_axi_araddr;
  logic [7:0] m0_axi_arlen;
  logic [2:0] m0_axi_arsize;
  logic [1:0] m0_axi_arburst;
  logic m0_axi_arvalid;
  logic m0_axi_arready;
  logic [7:0] m0_axi_rid;
  logic [511:0] m0_axi_rdata;
  logic [1:0] m0_axi_rresp;
  logic m0_axi_rlast;
  logic m0_axi_ruser;
  logic m0_axi_rvalid;
  logic m0_axi_rready;
  logic [7:0] m1_axi_awid;
  logic [47:0] m1_axi_awaddr;
  logic [7:0] m1_axi_awlen;
  logic [2:0] m1_axi_awsize;
  logic [1:0] m1_axi_awburst;
  logic m1_axi_awvalid;
  logic m1_axi_awready;
  logic [511:0] m1_axi_wdata;
  logic [63:0] m1_axi_wstrb;
  logic m1_axi_wlast;
  logic m1_axi_wvalid;
  logic m1_axi_wready;
  logic [7:0] m1_axi_bid;
  logic [1:0] m1_axi_bresp;
  logic m1_axi_bvalid;
  logic m1_axi_bready;
  logic [7:0] m1_axi_arid;
  logic [47:0] m1_axi_araddr;
  logic [7:0] m1_axi_arlen;
  logic [2:0] m1_axi_arsize;
  logic [1:0] m1_axi_arburst;
  logic m1_axi_arvalid;
  logic m1_axi_arready;
  logic [7:0] m1_axi_rid;
  logic [511:0] m1_axi_rdata;
  logic [1:0] m1_axi_rresp;
  logic m1_axi_rlast;
  logic m1_axi_ruser;
  logic m1_axi_rvalid;
  logic m1_axi_rready;

  // Hold the host and far-atomic channels idle
  assign s_axi_awid = '0;
  assign s_axi_awaddr = '0;
  assign s_axi_awlen = '0;
  assign s_axi_awsize = 3'd6;
  assign s_axi_awburst = 2'b01;
  assign s_axi_awvalid = 1'b0;
  assign s_axi_wdata = '0;
  assign s_axi_wstrb = '0;
  assign s_axi_wlast = 1'b1;
  assign s_axi_wvalid = 1'b0;
  assign s_axi_bready = 1'b1;
  assign s_axi_arid = '0;
  assign s_axi_araddr = '0;
  assign s_axi_arlen = '0;
  assign s_axi_arsize = 3'd6;
  assign s_axi_arburst = 2'b01;
  assign s_axi_arvalid = 1'b0;
  assign s_axi_rready = 1'b1;
  assign far_req_valid = 1'b0;
  assign far_req_tag = '0;
  assign far_req_op = '0;
  assign far_req_addr0 = '0;
  assign far_req_addr1 = '0;
  assign far_req_cmp = '0;
  assign far_req_swp = '0;
  assign far_rsp_ready = 1'b1;
  assign s_axil_awprot = '0;
  assign s_axil_arprot = '0;
  assign s_axil_bready = 1'b1;
  assign s_axil_rready = 1'b1;

  sch_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .irq(irq),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_ruser(s_axi_ruser),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .far_req_valid(far_req_valid),
      .far_req_ready(far_req_ready),
      .far_req_tag(far_req_tag),
      .far_req_op(far_req_op),
      .far_req_addr0(far_req_addr0),
      .far_req_addr1(far_req_addr1),
      .far_req_cmp(far_req_cmp),
      .far_req_swp(far_req_swp),
      .far_rsp_valid(far_rsp_valid),
      .far_rsp_ready(far_rsp_ready),
      .far_rsp_tag(far_rsp_tag),
      .far_rsp_status(far_rsp_status),
      .far_rsp_applied(far_rsp_applied),
      .far_rsp_last(far_rsp_last),
      .far_rsp_data(far_rsp_data),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .m0_axi_awid(m0_axi_awid),
      .m0_axi_awaddr(m0_axi_awaddr),
      .m0_axi_awlen(m0_axi_awlen),
      .m0_axi_awsize(m0_axi_awsize),
      .m0_axi_awburst(m0_axi_awburst),
      .m0_axi_awvalid(m0_axi_awvalid),
      .m0_axi_awready(m0_axi_awready),
      .m0_axi_wdata(m0_axi_wdata),
      .m0_axi_wstrb(m0_axi_wstrb),
      .m0_axi_wlast(m0_axi_wlast),
      .m0_axi_wvalid(m0_axi_wvalid),
      .m0_axi_wready(m0_axi_wready),
      .m0_axi_bid(m0_axi_bid),
      .m0_axi_bresp(m0_axi_bresp),
      .m0_axi_bvalid(m0_axi_bvalid),
      .m0_axi_bready(m0_axi_bready),
      .m0_axi_arid(m0_axi_arid),
      .m0_axi_araddr(m0_axi_araddr),
      .m0_axi_arlen(m0_axi_arlen),
      .m0_axi_arsize(m0_axi_arsize),
      .m0_axi_arburst(m0_axi_arburst),
      .m0_axi_arvalid(m0_axi_arvalid),
      .m0_axi_arready(m0_axi_arready),
      .m0_axi_rid(m0_axi_rid),
      .m0_axi_rdata(m0_axi_rdata),
      .m0_axi_rresp(m0_axi_rresp),
      .m0_axi_rlast(m0_axi_rlast),
      .m0_axi_ruser(m0_axi_ruser),
      .m0_axi_rvalid(m0_axi_rvalid),
      .m0_axi_rready(m0_axi_rready),
      .m1_axi_awid(m1_axi_awid),
      .m1_axi_awaddr(m1_axi_awaddr),
      .m1_axi_awlen(m1_axi_awlen),
      .m1_axi_awsize(m1_axi_awsize),
      .m1_axi_awburst(m1_axi_awburst),
      .m1_axi_awvalid(m1_axi_awvalid),
      .m1_axi_awready(m1_axi_awready),
      .m1_axi_wdata(m1_axi_wdata),
      .m1_axi_wstrb(m1_axi_wstrb),
      .m1_axi_wlast(m1_axi_wlast),
      .m1_axi_wvalid(m1_axi_wvalid),
      .m1_axi_wready(m1_axi_wready),
      .m1_axi_bid(m1_axi_bid),
      .m1_axi_bresp(m1_axi_bresp),
      .m1_axi_bvalid(m1_axi_bvalid),
      .m1_axi_bready(m1_axi_bready),
      .m1_axi_arid(m1_axi_arid),
      .m1_axi_araddr(m1_axi_araddr),
      .m1_axi_arlen(m1_axi_arlen),
      .m1_axi_arsize(m1_axi_arsize),
      .m1_axi_arburst(m1_axi_arburst),
      .m1_axi_arvalid(m1_axi_arvalid),
      .m1_axi_arready(m1_axi_arready),
      .m1_axi_rid(m1_axi_rid),
      .m1_axi_rdata(m1_axi_rdata),
      .m1_axi_rresp(m1_axi_rresp),
      .m1_axi_rlast(m1_axi_rlast),
      .m1_axi_ruser(m1_axi_ruser),
      .m1_axi_rvalid(m1_axi_rvalid),
      .m1_axi_rready(m1_axi_rready)
  );

  tb_perf_mem u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .m0_axi_awid(m0_axi_awid),
      .m0_axi_awaddr(m0_axi_awaddr),
      .m0_axi_awlen(m0_axi_awlen),
      .m0_axi_awsize(m0_axi_awsize),
      .m0_axi_awburst(m0_axi_awburst),
      .m0_axi_awvalid(m0_axi_awvalid),
      .m0_axi_awready(m0_axi_awready),
      .m0_axi_wdata(m0_axi_wdata),
      .m0_axi_wstrb(m0_axi_wstrb),
      .m0_axi_wlast(m0_axi_wlast),
      .m0_axi_wvalid(m0_axi_wvalid),
      .m0_axi_wready(m0_axi_wready),
      .m0_axi_bid(m0_axi_bid),
      .m0_axi_bresp(m0_axi_bresp),
      .m0_axi_bvalid(m0_axi_bvalid),
      .m0_axi_bready(m0_axi_bready),
      .m0_axi_arid(m0_axi_arid),
      .m0_axi_araddr(m0_axi_araddr),
      .m0_axi_arlen(m0_axi_arlen),
      .m0_axi_arsize(m0_axi_arsize),
      .m0_axi_arburst(m0_axi_arburst),
      .m0_axi_arvalid(m0_axi_arvalid),
      .m0_axi_arready(m0_axi_arready),
      .m0_axi_rid(m0_axi_rid),
      .m0_axi_rdata(m0_axi_rdata),
      .m0_axi_rresp(m0_axi_rresp),
      .m0_axi_rlast(m0_axi_rlast),
      .m0_axi_ruser(m0_axi_ruser),
      .m0_axi_rvalid(m0_axi_rvalid),
      .m0_axi_rready(m0_axi_rready),
      .m1_axi_awid(m1_axi_awid),
      .m1_axi_awaddr(m1_axi_awaddr),
      .m1_axi_awlen(m1_axi_awlen),
      .m1_axi_awsize(m1_axi_awsize),
      .m1_axi_awburst(m1_axi_awburst),
      .m1_axi_awvalid(m1_axi_awvalid),
      .m1_axi_awready(m1_axi_awready),
      .m1_axi_wdata(m1_axi_wdata),
      .m1_axi_wstrb(m1_axi_wstrb),
      .m1_axi_wlast(m1_axi_wlast),
      .m1_axi_wvalid(m1_axi_wvalid),
      .m1_axi_wready(m1_axi_wready),
      .m1_axi_bid(m1_axi_bid),
      .m1_axi_bresp(m1_axi_bresp),
      .m1_axi_bvalid(m1_axi_bvalid),
      .m1_axi_bready(m1_axi_bready),
      .m1_axi_arid(m1_axi_arid),
      .m1_axi_araddr(m1_axi_araddr),
      .m1_axi_arlen(m1_axi_arlen),
      .m1_axi_arsize(m1_axi_arsize),
      .m1_axi_arburst(m1_axi_arburst),
      .m1_axi_arvalid(m1_axi_arvalid),
      .m1_axi_arready(m1_axi_arready),
      .m1_axi_rid(m1_axi_rid),
      .m1_axi_rdata(m1_axi_rdata),
      .m1_axi_rresp(m1_axi_rresp),
      .m1_axi_rlast(m1_axi_rlast),
      .m1_axi_ruser(m1_axi_ruser),
      .m1_axi_rvalid(m1_axi_rvalid),
      .m1_axi_rready(m1_axi_rready)
  );

  `include "tb_perf_probes.svh"
  `include "tb_perf_dpi.svh"

endmodule
