// Search parent store
module sch_bfs_store (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  7:0] sch_bfs_store_wen,
    input  wire [ 63:0] sch_bfs_store_waddr,
    input  wire [335:0] sch_bfs_store_wdata,
    input  wire         sch_bfs_store_ren,
    input  wire [  2:0] sch_bfs_store_rsearch,
    input  wire [  7:0] sch_bfs_store_rnode,
    output wire [ 41:0] sch_bfs_store_rdata
);

  `include "sch_defs.vh"
  `include "sch_bfs_defs.vh"

  reg [SCH_BFS_BANK_W-1:0] sch_bfs_rbank;
  wire [SCH_BFS_BANKS*SCH_BFS_REC_W-1:0] sch_bfs_bank_rdata;

  // Remember the bank that was read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_bfs_rbank <= {SCH_BFS_BANK_W{1'b0}};
    end else if (sch_bfs_store_ren) begin
      sch_bfs_rbank <= sch_bfs_store_rnode[SCH_BFS_BANK_W-1:0];
    end
  end

  // Bank the nodes by id bits 2:0
  genvar bank;
  generate
    for (bank = 0; bank < SCH_BFS_BANKS; bank = bank + 1) begin : g_bank
      wire bank_ren = sch_bfs_store_ren && (sch_bfs_store_rnode[SCH_BFS_BANK_W-1:0] == bank);

      sch_ram_1r1w #(
          .DEPTH(SCH_BFS_BANK_DEPTH),
          .WIDTH(SCH_BFS_REC_W)
      ) u_bank (
          .clk  (clk),
          .ren  (bank_ren),
          .raddr({sch_bfs_store_rsearch, sch_bfs_store_rnode[SCH_BFS_NODE_W-1:SCH_BFS_BANK_W]}),
          .rdata(sch_bfs_bank_rdata[bank*SCH_BFS_REC_W+:SCH_BFS_REC_W]),
          .wen  (sch_bfs_store_wen[bank]),
          .waddr(sch_bfs_store_waddr[bank*SCH_BFS_BANK_ADDR_W+:SCH_BFS_BANK_ADDR_W]),
          .wdata(sch_bfs_store_wdata[bank*SCH_BFS_REC_W+:SCH_BFS_REC_W])
      );
    end
  endgenerate

  assign sch_bfs_store_rdata = sch_bfs_bank_rdata[sch_bfs_rbank*SCH_BFS_REC_W+:SCH_BFS_REC_W];

endmodule
