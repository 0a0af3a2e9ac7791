// Round-robin arbiter
module sch_qm_rr #(
    parameter integer N = 16,
    parameter integer INDEX_W = (N <= 2) ? 1 : $clog2(N)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [      N-1:0] req,
    input  wire               advance,
    output reg  [INDEX_W-1:0] grant_index
);

  reg     [INDEX_W-1:0] sch_qm_last;
  reg     [      N-1:0] sch_qm_above;
  reg     [      N-1:0] sch_qm_masked;
  reg     [      N-1:0] sch_qm_grant;
  integer               i;

  // Prefer requesters above the last winner, then wrap
  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      sch_qm_above[i] = (i > sch_qm_last);
    end
    sch_qm_masked = req & sch_qm_above;
    if (|sch_qm_masked) begin
      sch_qm_grant = sch_qm_masked & (~sch_qm_masked + 1'b1);
    end else begin
      sch_qm_grant = req & (~req + 1'b1);
    end
  end

  // Encode the winner
  always @(*) begin
    grant_index = {INDEX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (sch_qm_grant[i]) begin
        grant_index = i[INDEX_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_qm_last <= N[INDEX_W-1:0] - 1'b1;
    end else if (advance && (|req)) begin
      sch_qm_last <= grant_index;
    end
  end

endmodule
