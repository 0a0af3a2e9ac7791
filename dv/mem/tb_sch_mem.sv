// Memory interface unit testbench
module tb;
  import sch_dv_pkg::*;
  import sch_mem_ref_pkg::*;
  import sch_elastic_pkg::*;

  parameter int IL_BIT = 0;

  logic clk = 1'b0;
  logic rst_n;

  always #2 clk = ~clk;

  // Read clients
  logic         sch_fau_mem_rd_valid;
  logic         sch_mem_fau_rd_ready;
  logic [ 41:0] sch_fau_mem_rd_addr;
  logic [  7:0] sch_fau_mem_rd_tag;
  logic         sch_mem_fau_rdrsp_valid;
  logic         sch_fau_mem_rdrsp_ready;
  logic [  7:0] sch_mem_fau_rdrsp_tag;
  logic [511:0] sch_mem_fau_rdrsp_data;
  logic [  1:0] sch_mem_fau_rdrsp_err;

  logic         sch_qm_mem_rd_valid;
  logic         sch_mem_qm_rd_ready;
  logic [ 41:0] sch_qm_mem_rd_addr;
  logic [  7:0] sch_qm_mem_rd_tag;
  logic         sch_mem_qm_rdrsp_valid;
  logic         sch_qm_mem_rdrsp_ready;
  logic [  7:0] sch_mem_qm_rdrsp_tag;
  logic [511:0] sch_mem_qm_rdrsp_data;
  logic [  1:0] sch_mem_qm_rdrsp_err;

  logic         sch_cmp_mem_rd_valid;
  logic         sch_mem_cmp_rd_ready;
  logic [ 41:0] sch_cmp_mem_rd_addr;
  logic [  7:0] sch_cmp_mem_rd_tag;
  logic         sch_mem_cmp_rdrsp_valid;
  logic         sch_cmp_mem_rdrsp_ready;
  logic [  7:0] sch_mem_cmp_rdrsp_tag;
  logic [511:0] sch_mem_cmp_rdrsp_data;
  logic [  1:0] sch_mem_cmp_rdrsp_err;

  // Write clients
  logic         sch_fau_mem_wr_valid;
  logic         sch_mem_fau_wr_ready;
  logic [ 41:0] sch_fau_mem_wr_addr;
  logic [511:0] sch_fau_mem_wr_data;
  logic [ 63:0] sch_fau_mem_wr_strb;
  logic [  7:0] sch_fau_mem_wr_tag;
  logic         sch_mem_fau_wrrsp_valid;
  logic         sch_fau_mem_wrrsp_ready;
  logic [  7:0] sch_mem_fau_wrrsp_tag;
  logic [  1:0] sch_mem_fau_wrrsp_err;

  logic         sch_cpl_mem_wr_valid;
  logic         sch_mem_cpl_wr_ready;
  logic [ 41:0] sch_cpl_mem_wr_addr;
  logic [511:0] sch_cpl_mem_wr_data;
  logic [ 63:0] sch_cpl_mem_wr_strb;
  logic [  7:0] sch_cpl_mem_wr_tag;
  logic         sch_mem_cpl_wrrsp_valid;
  logic         sch_cpl_mem_wrrsp_ready;
  logic [  7:0] sch_mem_cpl_wrrsp_tag;
  logic [  1:0] sch_mem_cpl_wrrsp_err;

  logic         sch_mov_mem_wr_valid;
  logic         sch_mem_mov_wr_ready;
  logic [ 41:0] sch_mov_mem_wr_addr;
  logic [511:0] sch_mov_mem_wr_data;
  logic [ 63:0] sch_mov_mem_wr_strb;
  logic [  7:0] sch_mov_mem_wr_tag;
  logic         sch_mem_mov_wrrsp_valid;
  logic         sch_mov_mem_wrrsp_ready;
  logic [  7:0] sch_mem_mov_wrrsp_tag;
  logic [  1:0] sch_mem_mov_wrrsp_err;

  // Memory ports
  logic [  7:0] m0_axi_awid;
  logic [ 47:0] m0_axi_awaddr;
  logic [  7:0] m0_axi_awlen;
  logic [  2:0] m0_axi_awsize;
  logic [  1:0] m0_axi_awburst;
  logic         m0_axi_awvalid;
  logic         m0_axi_awready;
  logic [511:0] m0_axi_wdata;
  logic [ 63:0] m0_axi_wstrb;
  logic         m0_axi_wlast;
  logic         m0_axi_wvalid;
  logic         m0_axi_wready;
  logic [  7:0] m0_axi_bid;
  logic [  1:0] m0_axi_bresp;
  logic         m0_axi_bvalid;
  logic         m0_axi_bready;
  logic [  7:0] m0_axi_arid;
  logic [ 47:0] m0_axi_araddr;
  logic [  7:0] m0_axi_arlen;
  logic [  2:0] m0_axi_arsize;
  logic [  1:0] m0_axi_arburst;
  logic         m0_axi_arvalid;
  logic         m0_axi_arready;
  logic [  7:0] m0_axi_rid;
  logic [511:0] m0_axi_rdata;
  logic [  1:0] m0_axi_rresp;
  logic         m0_axi_rlast;
  logic         m0_axi_ruser;
  logic         m0_axi_rvalid;
  logic         m0_axi_rready;

  logic [  7:0] m1_axi_awid;
  logic [ 47:0] m1_axi_awaddr;
  logic [  7:0] m1_axi_awlen;
  logic [  2:0] m1_axi_awsize;
  logic [  1:0] m1_axi_awburst;
  logic         m1_axi_awvalid;
  logic         m1_axi_awready;
  logic [511:0] m1_axi_wdata;
  logic [ 63:0] m1_axi_wstrb;
  logic         m1_axi_wlast;
  logic         m1_axi_wvalid;
  logic         m1_axi_wready;
  logic [  7:0] m1_axi_bid;
  logic [  1:0] m1_axi_bresp;
  logic         m1_axi_bvalid;
  logic         m1_axi_bready;
  logic [  7:0] m1_axi_arid;
  logic [ 47:0] m1_axi_araddr;
  logic [  7:0] m1_axi_arlen;
  logic [  2:0] m1_axi_arsize;
  logic [  1:0] m1_axi_arburst;
  logic         m1_axi_arvalid;
  logic         m1_axi_arready;
  logic [  7:0] m1_axi_rid;
  logic [511:0] m1_axi_rdata;
  logic [  1:0] m1_axi_rresp;
  logic         m1_axi_rlast;
  logic         m1_axi_ruser;
  logic         m1_axi_rvalid;
  logic         m1_axi_rready;

  logic         sch_mov_mem_rd_valid;
  logic         sch_mem_mov_rd_ready;
  logic [ 41:0] sch_mov_mem_rd_addr;
  logic [  7:0] sch_mov_mem_rd_tag;
  logic         sch_mem_mov_rdrsp_valid;
  logic         sch_mov_mem_rdrsp_ready;
  logic [  7:0] sch_mem_mov_rdrsp_tag;
  logic [511:0] sch_mem_mov_rdrsp_data;
  logic [  1:0] sch_mem_mov_rdrsp_err;

  // Error log output
  logic         sch_mem_reg_err_valid;
  logic [  7:0] sch_mem_reg_err_code;
  logic [ 47:0] sch_mem_reg_err_info;

  sch_mem #(
      .IL_BIT(IL_BIT)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sch_fau_mem_rd_valid   (sch_fau_mem_rd_valid),
      .sch_mem_fau_rd_ready   (sch_mem_fau_rd_ready),
      .sch_fau_mem_rd_addr    (sch_fau_mem_rd_addr),
      .sch_fau_mem_rd_tag     (sch_fau_mem_rd_tag),
      .sch_mem_fau_rdrsp_valid(sch_mem_fau_rdrsp_valid),
      .sch_fau_mem_rdrsp_ready(sch_fau_mem_rdrsp_ready),
      .sch_mem_fau_rdrsp_tag  (sch_mem_fau_rdrsp_tag),
      .sch_mem_fau_rdrsp_data (sch_mem_fau_rdrsp_data),
      .sch_mem_fau_rdrsp_err  (sch_mem_fau_rdrsp_err),
      .sch_qm_mem_rd_valid    (sch_qm_mem_rd_valid),
      .sch_mem_qm_rd_ready    (sch_mem_qm_rd_ready),
      .sch_qm_mem_rd_addr     (sch_qm_mem_rd_addr),
      .sch_qm_mem_rd_tag      (sch_qm_mem_rd_tag),
      .sch_mem_qm_rdrsp_valid (sch_mem_qm_rdrsp_valid),
      .sch_qm_mem_rdrsp_ready (sch_qm_mem_rdrsp_ready),
      .sch_mem_qm_rdrsp_tag   (sch_mem_qm_rdrsp_tag),
      .sch_mem_qm_rdrsp_data  (sch_mem_qm_rdrsp_data),
      .sch_mem_qm_rdrsp_err   (sch_mem_qm_rdrsp_err),
      .sch_cmp_mem_rd_valid   (sch_cmp_mem_rd_valid),
      .sch_mem_cmp_rd_ready   (sch_mem_cmp_rd_ready),
      .sch_cmp_mem_rd_addr    (sch_cmp_mem_rd_addr),
      .sch_cmp_mem_rd_tag     (sch_cmp_mem_rd_tag),
      .sch_mem_cmp_rdrsp_valid(sch_mem_cmp_rdrsp_valid),
      .sch_cmp_mem_rdrsp_ready(sch_cmp_mem_rdrsp_ready),
      .sch_mem_cmp_rdrsp_tag  (sch_mem_cmp_rdrsp_tag),
      .sch_mem_cmp_rdrsp_data (sch_mem_cmp_rdrsp_data),
      .sch_mem_cmp_rdrsp_err  (sch_mem_cmp_rdrsp_err),
      .sch_fau_mem_wr_valid   (sch_fau_mem_wr_valid),
      .sch_mem_fau_wr_ready   (sch_mem_fau_wr_ready),
      .sch_fau_mem_wr_addr    (sch_fau_mem_wr_addr),
      .sch_fau_mem_wr_data    (sch_fau_mem_wr_data),
      .sch_fau_mem_wr_strb    (sch_fau_mem_wr_strb),
      .sch_fau_mem_wr_tag     (sch_fau_mem_wr_tag),
      .sch_mem_fau_wrrsp_valid(sch_mem_fau_wrrsp_valid),
      .sch_fau_mem_wrrsp_ready(sch_fau_mem_wrrsp_ready),
      .sch_mem_fau_wrrsp_tag  (sch_mem_fau_wrrsp_tag),
      .sch_mem_fau_wrrsp_err  (sch_mem_fau_wrrsp_err),
      .sch_cpl_mem_wr_valid   (sch_cpl_mem_wr_valid),
      .sch_mem_cpl_wr_ready   (sch_mem_cpl_wr_ready),
      .sch_cpl_mem_wr_addr    (sch_cpl_mem_wr_addr),
      .sch_cpl_mem_wr_data    (sch_cpl_mem_wr_data),
      .sch_cpl_mem_wr_strb    (sch_cpl_mem_wr_strb),
      .sch_cpl_mem_wr_tag     (sch_cpl_mem_wr_tag),
      .sch_mem_cpl_wrrsp_valid(sch_mem_cpl_wrrsp_valid),
      .sch_cpl_mem_wrrsp_ready(sch_cpl_mem_wrrsp_ready),
      .sch_mem_cpl_wrrsp_tag  (sch_mem_cpl_wrrsp_tag),
      .sch_mem_cpl_wrrsp_err  (sch_mem_cpl_wrrsp_err),
      .sch_mov_mem_rd_valid   (sch_mov_mem_rd_valid),
      .sch_mem_mov_rd_ready   (sch_mem_mov_rd_ready),
      .sch_mov_mem_rd_addr    (sch_mov_mem_rd_addr),
      .sch_mov_mem_rd_tag     (sch_mov_mem_rd_tag),
      .sch_mem_mov_rdrsp_valid(sch_mem_mov_rdrsp_valid),
      .sch_mov_mem_rdrsp_ready(sch_mov_mem_rdrsp_ready),
      .sch_mem_mov_rdrsp_tag  (sch_mem_mov_rdrsp_tag),
      .sch_mem_mov_rdrsp_data (sch_mem_mov_rdrsp_data),
      .sch_mem_mov_rdrsp_err  (sch_mem_mov_rdrsp_err),
      .sch_mov_mem_wr_valid   (sch_mov_mem_wr_valid),
      .sch_mem_mov_wr_ready   (sch_mem_mov_wr_ready),
      .sch_mov_mem_wr_addr    (sch_mov_mem_wr_addr),
      .sch_mov_mem_wr_data    (sch_mov_mem_wr_data),
      .sch_mov_mem_wr_strb    (sch_mov_mem_wr_strb),
      .sch_mov_mem_wr_tag     (sch_mov_mem_wr_tag),
      .sch_mem_mov_wrrsp_valid(sch_mem_mov_wrrsp_valid),
      .sch_mov_mem_wrrsp_ready(sch_mov_mem_wrrsp_ready),
      .sch_mem_mov_wrrsp_tag  (sch_mem_mov_wrrsp_tag),
      .sch_mem_mov_wrrsp_err  (sch_mem_mov_wrrsp_err),
      .sch_mem_reg_err_valid  (sch_mem_reg_err_valid),
      .sch_mem_reg_err_code   (sch_mem_reg_err_code),
      .sch_mem_reg_err_info   (sch_mem_reg_err_info),
      .m0_axi_awid            (m0_axi_awid),
      .m0_axi_awaddr          (m0_axi_awaddr),
      .m0_axi_awlen           (m0_axi_awlen),
      .m0_axi_awsize          (m0_axi_awsize),
      .m0_axi_awburst         (m0_axi_awburst),
      .m0_axi_awvalid         (m0_axi_awvalid),
      .m0_axi_awready         (m0_axi_awready),
      .m0_axi_wdata           (m0_axi_wdata),
      .m0_axi_wstrb           (m0_axi_wstrb),
      .m0_axi_wlast           (m0_axi_wlast),
      .m0_axi_wvalid          (m0_axi_wvalid),
      .m0_axi_wready          (m0_axi_wready),
      .m0_axi_bid             (m0_axi_bid),
      .m0_axi_bresp           (m0_axi_bresp),
      .m0_axi_bvalid          (m0_axi_bvalid),
      .m0_axi_bready          (m0_axi_bready),
      .m0_axi_arid            (m0_axi_arid),
      .m0_axi_araddr          (m0_axi_araddr),
      .m0_axi_arlen           (m0_axi_arlen),
      .m0_axi_arsize          (m0_axi_arsize),
      .m0_axi_arburst         (m0_axi_arburst),
      .m0_axi_arvalid         (m0_axi_arvalid),
      .m0_axi_arready         (m0_axi_arready),
      .m0_axi_rid             (m0_axi_rid),
      .m0_axi_rdata           (m0_axi_rdata),
      .m0_axi_rresp           (m0_axi_rresp),
      .m0_axi_rlast           (m0_axi_rlast),
      .m0_axi_ruser           (m0_axi_ruser),
      .m0_axi_rvalid          (m0_axi_rvalid),
      .m0_axi_rready          (m0_axi_rready),
      .m1_axi_awid            (m1_axi_awid),
      .m1_axi_awaddr          (m1_axi_awaddr),
      .m1_axi_awlen           (m1_axi_awlen),
      .m1_axi_awsize          (m1_axi_awsize),
      .m1_axi_awburst         (m1_axi_awburst),
      .m1_axi_awvalid         (m1_axi_awvalid),
      .m1_axi_awready         (m1_axi_awready),
      .m1_axi_wdata           (m1_axi_wdata),
      .m1_axi_wstrb           (m1_axi_wstrb),
      .m1_axi_wlast           (m1_axi_wlast),
      .m1_axi_wvalid          (m1_axi_wvalid),
      .m1_axi_wready          (m1_axi_wready),
      .m1_axi_bid             (m1_axi_bid),
      .m1_axi_bresp           (m1_axi_bresp),
      .m1_axi_bvalid          (m1_axi_bvalid),
      .m1_axi_bready          (m1_axi_bready),
      .m1_axi_arid            (m1_axi_arid),
      .m1_axi_araddr          (m1_axi_araddr),
      .m1_axi_arlen           (m1_axi_arlen),
      .m1_axi_arsize          (m1_axi_arsize),
      .m1_axi_arburst         (m1_axi_arburst),
      .m1_axi_arvalid         (m1_axi_arvalid),
      .m1_axi_arready         (m1_axi_arready),
      .m1_axi_rid             (m1_axi_rid),
      .m1_axi_rdata           (m1_axi_rdata),
      .m1_axi_rresp           (m1_axi_rresp),
      .m1_axi_rlast           (m1_axi_rlast),
      .m1_axi_ruser           (m1_axi_ruser),
      .m1_axi_rvalid          (m1_axi_rvalid),
      .m1_axi_rready          (m1_axi_rready)
  );

  sch_card_mem #(
      .IL_BIT(IL_BIT)
  ) u_mem (
      .clk           (clk),
      .rst_n         (rst_n),
      .m0_axi_awid   (m0_axi_awid),
      .m0_axi_awaddr (m0_axi_awaddr),
      .m0_axi_awlen  (m0_axi_awlen),
      .m0_axi_awsize (m0_axi_awsize),
      .m0_axi_awburst(m0_axi_awburst),
      .m0_axi_awvalid(m0_axi_awvalid),
      .m0_axi_awready(m0_axi_awready),
      .m0_axi_wdata  (m0_axi_wdata),
      .m0_axi_wstrb  (m0_axi_wstrb),
      .m0_axi_wlast  (m0_axi_wlast),
      .m0_axi_wvalid (m0_axi_wvalid),
      .m0_axi_wready (m0_axi_wready),
      .m0_axi_bid    (m0_axi_bid),
      .m0_axi_bresp  (m0_axi_bresp),
      .m0_axi_bvalid (m0_axi_bvalid),
      .m0_axi_bready (m0_axi_bready),
      .m0_axi_arid   (m0_axi_arid),
      .m0_axi_araddr (m0_axi_araddr),
      .m0_axi_arlen  (m0_axi_arlen),
      .m0_axi_arsize (m0_axi_arsize),
      .m0_axi_arburst(m0_axi_arburst),
      .m0_axi_arvalid(m0_axi_arvalid),
      .m0_axi_arready(m0_axi_arready),
      .m0_axi_rid    (m0_axi_rid),
      .m0_axi_rdata  (m0_axi_rdata),
      .m0_axi_rresp  (m0_axi_rresp),
      .m0_axi_rlast  (m0_axi_rlast),
      .m0_axi_ruser  (m0_axi_ruser),
      .m0_axi_rvalid (m0_axi_rvalid),
      .m0_axi_rready (m0_axi_rready),
      .m1_axi_awid   (m1_axi_awid),
      .m1_axi_awaddr (m1_axi_awaddr),
      .m1_axi_awlen  (m1_axi_awlen),
      .m1_axi_awsize (m1_axi_awsize),
      .m1_axi_awburst(m1_axi_awburst),
      .m1_axi_awvalid(m1_axi_awvalid),
      .m1_axi_awready(m1_axi_awready),
      .m1_axi_wdata  (m1_axi_wdata),
      .m1_axi_wstrb  (m1_axi_wstrb),
      .m1_axi_wlast  (m1_axi_wlast),
      .m1_axi_wvalid (m1_axi_wvalid),
      .m1_axi_wready (m1_axi_wready),
      .m1_axi_bid    (m1_axi_bid),
      .m1_axi_bresp  (m1_axi_bresp),
      .m1_axi_bvalid (m1_axi_bvalid),
      .m1_axi_bready (m1_axi_bready),
      .m1_axi_arid   (m1_axi_arid),
      .m1_axi_araddr (m1_axi_araddr),
      .m1_axi_arlen  (m1_axi_arlen),
      .m1_axi_arsize (m1_axi_arsize),
      .m1_axi_arburst(m1_axi_arburst),
      .m1_axi_arvalid(m1_axi_arvalid),
      .m1_axi_arready(m1_axi_arready),
      .m1_axi_rid    (m1_axi_rid),
      .m1_axi_rdata  (m1_axi_rdata),
      .m1_axi_rresp  (m1_axi_rresp),
      .m1_axi_rlast  (m1_axi_rlast),
      .m1_axi_ruser  (m1_axi_ruser),
      .m1_axi_rvalid (m1_axi_rvalid),
      .m1_axi_rready (m1_axi_rready)
  );

  sch_mem_rd_client #(
      .NAME("fau read")
  ) u_rd_fau (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(sch_fau_mem_rd_valid),
      .req_ready(sch_mem_fau_rd_ready),
      .req_addr (sch_fau_mem_rd_addr),
      .req_tag  (sch_fau_mem_rd_tag),
      .rsp_valid(sch_mem_fau_rdrsp_valid),
      .rsp_ready(sch_fau_mem_rdrsp_ready),
      .rsp_tag  (sch_mem_fau_rdrsp_tag),
      .rsp_data (sch_mem_fau_rdrsp_data),
      .rsp_err  (sch_mem_fau_rdrsp_err)
  );

  sch_mem_rd_client #(
      .NAME("qm read")
  ) u_rd_qm (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(sch_qm_mem_rd_valid),
      .req_ready(sch_mem_qm_rd_ready),
      .req_addr (sch_qm_mem_rd_addr),
      .req_tag  (sch_qm_mem_rd_tag),
      .rsp_valid(sch_mem_qm_rdrsp_valid),
      .rsp_ready(sch_qm_mem_rdrsp_ready),
      .rsp_tag  (sch_mem_qm_rdrsp_tag),
      .rsp_data (sch_mem_qm_rdrsp_data),
      .rsp_err  (sch_mem_qm_rdrsp_err)
  );

  sch_mem_rd_client #(
      .NAME("cmp read")
  ) u_rd_cmp (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(sch_cmp_mem_rd_valid),
      .req_ready(sch_mem_cmp_rd_ready),
      .req_addr (sch_cmp_mem_rd_addr),
      .req_tag  (sch_cmp_mem_rd_tag),
      .rsp_valid(sch_mem_cmp_rdrsp_valid),
      .rsp_ready(sch_cmp_mem_rdrsp_ready),
      .rsp_tag  (sch_mem_cmp_rdrsp_tag),
      .rsp_data (sch_mem_cmp_rdrsp_data),
      .rsp_err  (sch_mem_cmp_rdrsp_err)
  );

  sch_mem_rd_client #(
      .NAME("mov read")
  ) u_rd_mov (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(sch_mov_mem_rd_valid),
      .req_ready(sch_mem_mov_rd_ready),
      .req_addr (sch_mov_mem_rd_addr),
      .req_tag  (sch_mov_mem_rd_tag),
      .rsp_valid(sch_mem_mov_rdrsp_valid),
      .rsp_ready(sch_mov_mem_rdrsp_ready),
      .rsp_tag  (sch_mem_mov_rdrsp_tag),
      .rsp_data (sch_mem_mov_rdrsp_data),
      .rsp_err  (sch_mem_mov_rdrsp_err)
  );

  sch_mem_wr_client #(
      .NAME("fau write"),
      .SEED(1)
  ) u_wr_fau (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(sch_fau_mem_wr_valid),
      .req_ready(sch_mem_fau_wr_ready),
      .req_addr (sch_fau_mem_wr_addr),
      .req_data (sch_fau_mem_wr_data),
      .req_strb (sch_fau_mem_wr_strb),
      .req_tag  (sch_fau_mem_wr_tag),
      .rsp_valid(sch_mem_fau_wrrsp_valid),
      .rsp_ready(sch_fau_mem_wrrsp_ready),
      .rsp_tag  (sch_mem_fau_wrrsp_tag),
      .rsp_err  (sch_mem_fau_wrrsp_err)
  );

  sch_mem_wr_client #(
      .NAME("cpl write"),
      .SEED(2)
  ) u_wr_cpl (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(sch_cpl_mem_wr_valid),
      .req_ready(sch_mem_cpl_wr_ready),
      .req_addr (sch_cpl_mem_wr_addr),
      .req_data (sch_cpl_mem_wr_data),
      .req_strb (sch_cpl_mem_wr_strb),
      .req_tag  (sch_cpl_mem_wr_tag),
      .rsp_valid(sch_mem_cpl_wrrsp_valid),
      .rsp_ready(sch_cpl_mem_wrrsp_ready),
      .rsp_tag  (sch_mem_cpl_wrrsp_tag),
      .rsp_err  (sch_mem_cpl_wrrsp_err)
  );

  sch_mem_wr_client #(
      .NAME("mov write"),
      .SEED(3)
  ) u_wr_mov (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(sch_mov_mem_wr_valid),
      .req_ready(sch_mem_mov_wr_ready),
      .req_addr (sch_mov_mem_wr_addr),
      .req_data (sch_mov_mem_wr_data),
      .req_strb (sch_mov_mem_wr_strb),
      .req_tag  (sch_mov_mem_wr_tag),
      .rsp_valid(sch_mem_mov_wrrsp_valid),
      .rsp_ready(sch_mov_mem_wrrsp_ready),
      .rsp_tag  (sch_mem_mov_wrrsp_tag),
      .rsp_err  (sch_mem_mov_wrrsp_err)
  );

  // Response channel monitors
  sch_elastic_mon #(
      .W   (522),
      .NAME("fau read response")
  ) u_mon_rd_fau (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (sch_mem_fau_rdrsp_valid),
      .ready  (sch_fau_mem_rdrsp_ready),
      .payload({sch_mem_fau_rdrsp_err, sch_mem_fau_rdrsp_tag, sch_mem_fau_rdrsp_data})
  );

  sch_elastic_mon #(
      .W   (522),
      .NAME("qm read response")
  ) u_mon_rd_qm (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (sch_mem_qm_rdrsp_valid),
      .ready  (sch_qm_mem_rdrsp_ready),
      .payload({sch_mem_qm_rdrsp_err, sch_mem_qm_rdrsp_tag, sch_mem_qm_rdrsp_data})
  );

  sch_elastic_mon #(
      .W   (522),
      .NAME("cmp read response")
  ) u_mon_rd_cmp (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (sch_mem_cmp_rdrsp_valid),
      .ready  (sch_cmp_mem_rdrsp_ready),
      .payload({sch_mem_cmp_rdrsp_err, sch_mem_cmp_rdrsp_tag, sch_mem_cmp_rdrsp_data})
  );

  sch_elastic_mon #(
      .W   (522),
      .NAME("mov read response")
  ) u_mon_rd_mov (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (sch_mem_mov_rdrsp_valid),
      .ready  (sch_mov_mem_rdrsp_ready),
      .payload({sch_mem_mov_rdrsp_err, sch_mem_mov_rdrsp_tag, sch_mem_mov_rdrsp_data})
  );

  sch_elastic_mon #(
      .W   (10),
      .NAME("fau write response")
  ) u_mon_wr_fau (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (sch_mem_fau_wrrsp_valid),
      .ready  (sch_fau_mem_wrrsp_ready),
      .payload({sch_mem_fau_wrrsp_err, sch_mem_fau_wrrsp_tag})
  );

  sch_elastic_mon #(
      .W   (10),
      .NAME("cpl write response")
  ) u_mon_wr_cpl (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (sch_mem_cpl_wrrsp_valid),
      .ready  (sch_cpl_mem_wrrsp_ready),
      .payload({sch_mem_cpl_wrrsp_err, sch_mem_cpl_wrrsp_tag})
  );

  sch_elastic_mon #(
      .W   (10),
      .NAME("mov write response")
  ) u_mon_wr_mov (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (sch_mem_mov_wrrsp_valid),
      .ready  (sch_mov_mem_wrrsp_ready),
      .payload({sch_mem_mov_wrrsp_err, sch_mem_mov_wrrsp_tag})
  );

  `include "tb_sch_mem_tests.svh"

endmodule
