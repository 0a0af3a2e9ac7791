// Round-robin arbiter
module sch_mem_rr #(
    parameter integer N = 3,
    parameter integer INDEX_W = (N <= 2) ? 1 : $clog2(N)
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         advance,
    output reg  [N-1:0] grant
);

  reg     [INDEX_W-1:0] sch_mem_last;
  reg     [      N-1:0] sch_mem_above;
  reg     [      N-1:0] sch_mem_masked;
  reg     [INDEX_W-1:0] sch_mem_grant_index;
  integer               i;

  // Prefer requesters above the last winner, then wrap
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      sch_mem_above[i] = (i > sch_mem_last);
    end
    sch_mem_masked = req & sch_mem_above;
    if (|sch_mem_masked) begin
      grant = sch_mem_masked & (~sch_mem_masked + 1'b1);
    end else begin
      grant = req & (~req + 1'b1);
    end
  end

  // Encode the winner
  always @(*) begin
    sch_mem_grant_index = {INDEX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (grant[i]) begin
        sch_mem_grant_index = i[INDEX_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_mem_last <= N[INDEX_W-1:0] - 1'b1;
    end else if (advance && (|req)) begin
      sch_mem_last <= sch_mem_grant_index;
    end
  end

endmodule
