// Card memory of the performance bench, a C++ model through DPI
module tb_perf_mem (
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

  int error_count = 0;

  import "DPI-C" function void tb_perf_mem_reset(input int port);
  import "DPI-C" function int tb_perf_mem_edge(
      input int port, input bit arvalid, input byte unsigned arid, input longint araddr,
      input byte unsigned arlen, input byte unsigned arsize, input byte unsigned arburst,
      input bit awvalid, input byte unsigned awid, input longint awaddr,
      input byte unsigned awlen, input byte unsigned awsize, input byte unsigned awburst,
      input bit wvalid, input bit [511:0] wdata, input longint wstrb, input bit wlast,
      input bit rready, input bit bready, output bit rvalid, output byte unsigned rid,
      output bit [511:0] rdata, output bit bvalid, output byte unsigned bid);
  import "DPI-C" function string tb_perf_mem_error();
  import "DPI-C" function void tb_perf_mem_get_stats(
      input int port, output longint transfers, output longint cycles, output int rd_max,
      output int wr_max);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_perf_mem_reset(0);
      m0_axi_arready <= 1'b0;
      m0_axi_awready <= 1'b0;
      m0_axi_wready <= 1'b0;
      m0_axi_rvalid <= 1'b0;
      m0_axi_bvalid <= 1'b0;
      m0_axi_rid <= '0;
      m0_axi_rdata <= '0;
      m0_axi_rresp <= '0;
      m0_axi_rlast <= 1'b0;
      m0_axi_ruser <= 1'b0;
      m0_axi_bid <= '0;
      m0_axi_bresp <= '0;
    end else begin
      bit rvalid;
      byte unsigned rid;
      bit [511:0] rdata;
      bit bvalid;
      byte unsigned bid;
      int errors;
      errors = tb_perf_mem_edge(0, m0_axi_arvalid, m0_axi_arid, longint'(m0_axi_araddr),
                                m0_axi_arlen, 8'(m0_axi_arsize), 8'(m0_axi_arburst),
                                m0_axi_awvalid, m0_axi_awid, longint'(m0_axi_awaddr),
                                m0_axi_awlen, 8'(m0_axi_awsize), 8'(m0_axi_awburst),
                                m0_axi_wvalid, m0_axi_wdata, longint'(m0_axi_wstrb),
                                m0_axi_wlast, m0_axi_rready, m0_axi_bready, rvalid, rid, rdata,
                                bvalid, bid);
      if (errors != 0) begin
        error_count += errors;
        $display("ERROR: %s", tb_perf_mem_error());
      end
      m0_axi_arready <= 1'b1;
      m0_axi_awready <= 1'b1;
      m0_axi_wready <= 1'b1;
      m0_axi_rvalid <= rvalid;
      m0_axi_bvalid <= bvalid;
      if (rvalid) begin
        m0_axi_rid <= rid;
        m0_axi_rdata <= rdata;
        m0_axi_rresp <= 2'b00;
        m0_axi_ruser <= 1'b0;
        m0_axi_rlast <= 1'b1;
      end
      if (bvalid) begin
        m0_axi_bid <= bid;
        m0_axi_bresp <= 2'b00;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_perf_mem_reset(1);
      m1_axi_arready <= 1'b0;
      m1_axi_awready <= 1'b0;
      m1_axi_wready <= 1'b0;
      m1_axi_rvalid <= 1'b0;
      m1_axi_bvalid <= 1'b0;
      m1_axi_rid <= '0;
      m1_axi_rdata <= '0;
      m1_axi_rresp <= '0;
      m1_axi_rlast <= 1'b0;
      m1_axi_ruser <= 1'b0;
      m1_axi_bid <= '0;
      m1_axi_bresp <= '0;
    end else begin
      bit rvalid;
      byte unsigned rid;
      bit [511:0] rdata;
      bit bvalid;
      byte unsigned bid;
      int errors;
      errors = tb_perf_mem_edge(1, m1_axi_arvalid, m1_axi_arid, longint'(m1_axi_araddr),
                                m1_axi_arlen, 8'(m1_axi_arsize), 8'(m1_axi_arburst),
                                m1_axi_awvalid, m1_axi_awid, longint'(m1_axi_awaddr),
                                m1_axi_awlen, 8'(m1_axi_awsize), 8'(m1_axi_awburst),
                                m1_axi_wvalid, m1_axi_wdata, longint'(m1_axi_wstrb),
                                m1_axi_wlast, m1_axi_rready, m1_axi_bready, rvalid, rid, rdata,
                                bvalid, bid);
      if (errors != 0) begin
        error_count += errors;
        $display("ERROR: %s", tb_perf_mem_error());
      end
      m1_axi_arready <= 1'b1;
      m1_axi_awready <= 1'b1;
      m1_axi_wready <= 1'b1;
      m1_axi_rvalid <= rvalid;
      m1_axi_bvalid <= bvalid;
      if (rvalid) begin
        m1_axi_rid <= rid;
        m1_axi_rdata <= rdata;
        m1_axi_rresp <= 2'b00;
        m1_axi_ruser <= 1'b0;
        m1_axi_rlast <= 1'b1;
      end
      if (bvalid) begin
        m1_axi_bid <= bid;
        m1_axi_bresp <= 2'b00;
      end
    end
  end

  // Statistics
  function automatic void get_stats(int port, output longint transfers, output longint cycles,
                                    output int rd_inflight_max, output int wr_inflight_max);
    tb_perf_mem_get_stats(port, transfers, cycles, rd_inflight_max, wr_inflight_max);
  endfunction

endmodule
