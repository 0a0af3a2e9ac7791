// Schooner-CHE top-level testbench
module tb_top #(
    parameter int IL_BIT = 0
);
  import sch_dv_pkg::*;
  import sch_elastic_pkg::*;
  import sch_top_ref_pkg::*;

  localparam int QUEUES = 16;
  localparam int TABLES = 6;
  localparam bit [47:0] MOVE_LOG_BASE = 48'h0000_0008_0000;
  localparam bit [47:0] SQ_BASE = 48'h0000_0040_0000;
  localparam bit [47:0] CQ_BASE = 48'h0000_0060_0000;
  localparam bit [47:0] SQ_STRIDE = 48'h0000_0001_0000;
  localparam bit [47:0] CQ_STRIDE = 48'h0000_0000_1000;
  localparam bit [47:0] SCRATCH = 48'h0000_0070_0000;
  localparam bit [41:0] RECORD_SPARE_LINE = 42'h0000_000E_000;
  localparam int SQ_LOG2 = 8;
  localparam int CQ_LOG2 = 6;

  `include "sch_regs.vh"

  logic clk;
  // Start reset high, so that the drop at time 0 is an edge. From a random
  // low start there would be no edge, and the reset synchronizer would keep
  // its random state until the first clock edge.
  logic rst_n = 1'b1;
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

  // Register slave
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [15:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [15:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;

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

  initial clk = 0;
  always #1.25 clk = ~clk;

  // The gate-level netlist has no parameters
`ifdef TB_TOP_GATES
  `define TB_TOP_DUT_PARAMS
`else
  `define TB_TOP_DUT_PARAMS #(.IL_BIT(IL_BIT))
`endif

  sch_top `TB_TOP_DUT_PARAMS u_dut (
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

  sch_card_mem #(
      .IL_BIT(IL_BIT)
  ) u_mem (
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

  sch_top_host u_host (
      .clk(clk),
      .rst_n(rst_n),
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
      .far_rsp_data(far_rsp_data)
  );

  sch_top_reg u_reg (
      .clk(clk),
      .rst_n(rst_n),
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
      .s_axil_rresp(s_axil_rresp)
  );

  // Response channel monitors for the elastic expectations
  sch_elastic_mon #(
      .W(523),
      .NAME("far_rsp")
  ) u_mon_far (
      .clk(clk),
      .rst_n(rst_n),
      .valid(far_rsp_valid),
      .ready(far_rsp_ready),
      .payload({far_rsp_tag, far_rsp_status, far_rsp_applied, far_rsp_last, far_rsp_data})
  );

  sch_elastic_mon #(
      .W(523),
      .NAME("host_r")
  ) u_mon_r (
      .clk(clk),
      .rst_n(rst_n),
      .valid(s_axi_rvalid),
      .ready(s_axi_rready),
      .payload({s_axi_rid, s_axi_rresp, s_axi_ruser, s_axi_rdata})
  );

  sch_elastic_mon #(
      .W(10),
      .NAME("host_b")
  ) u_mon_b (
      .clk(clk),
      .rst_n(rst_n),
      .valid(s_axi_bvalid),
      .ready(s_axi_bready),
      .payload({s_axi_bid, s_axi_bresp})
  );

  // Bench state and port monitors
  int tests_passed = 0;
  int tests_failed = 0;
  int errors_at_start = 0;
  `include "tb_top_watch.svh"
  `include "tb_top_covers.svh"
  `include "tb_top_trace.svh"

  // Queue driver and test bodies. They are class methods so that Verilator
  // compiles each of them once, where it would expand a module task at every
  // call. A test file that needs a monitor of its own puts it in the watch
  // file above, because a class holds no always block.
  class tb_top_tests;
    `include "tb_top_queues.svh"
`ifndef TB_TOP_NO_QUEUE_TESTS
    `include "tb_top_tests_queue.svh"
`endif
    `include "tb_top_tests.svh"
    `include "tb_top_tests_stray.svh"
    `include "tb_top_tests_perf.svh"
    `include "tb_top_tests_params.svh"
`ifndef TB_TOP_NO_PATH_TESTS
    `include "tb_top_tests_path.svh"
    `include "tb_top_tests_path2.svh"
    `include "tb_top_tests_review.svh"
    `include "tb_top_tests_rules.svh"
    `include "tb_top_tests_plan.svh"
    `include "tb_top_tests_regions.svh"
    `include "tb_top_tests_revert.svh"
    `include "tb_top_tests_regrules.svh"
    `include "tb_top_tests_open.svh"
    `include "tb_top_tests_claim.svh"
    `include "tb_top_tests_claim2.svh"
    `include "tb_top_tests_stepfail.svh"
    `include "tb_top_tests_ports.svh"
    `include "tb_top_tests_busy.svh"
    `include "tb_top_tests_lost.svh"
    `include "tb_top_tests_landing.svh"
    `include "tb_top_tests_claim_merge.svh"
    `include "tb_top_tests_poison_lost.svh"
    `include "tb_top_tests_mixed.svh"
    `include "tb_top_tests_far_claim.svh"
    `include "tb_top_tests_log_full.svh"
    `include "tb_top_tests_parked.svh"
`endif
  endclass

  tb_top_tests tests = new();

  initial tests.run();

  // Stop a run that hangs
  initial begin
    longint limit;
    if (!$value$plusargs("MAX_CYCLES=%d", limit)) limit = 3_000_000;
    wait (cycle >= limit);
    dv_error($sformatf("run stopped at %0d cycles", limit));
    dv_summary(tests_passed, tests_failed + 1);
    $finish;
  end

endmodule
