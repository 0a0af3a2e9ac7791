// Search unit flop FIFO
module sch_bfs_fifo #(
    parameter integer DEPTH   = 4,
    parameter integer WIDTH   = 8,
    parameter integer COUNT_W = 3
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               push,
    input  wire [  WIDTH-1:0] push_data,
    input  wire               pop,
    output wire [  WIDTH-1:0] head_data,
    output reg  [COUNT_W-1:0] count
);

  localparam integer PTR_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH);
  localparam [PTR_W-1:0] LAST_PTR = DEPTH[PTR_W-1:0] - 1'b1;

  reg [WIDTH-1:0] sch_bfs_store     [0:DEPTH-1];
  reg [PTR_W-1:0] sch_bfs_read_ptr;
  reg [PTR_W-1:0] sch_bfs_write_ptr;

  assign head_data = sch_bfs_store[sch_bfs_read_ptr];

  // Store entries without reset, since the count qualifies them
  always @(posedge clk) begin
    if (push) begin
      sch_bfs_store[sch_bfs_write_ptr] <= push_data;
    end
  end

  // Advance pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_bfs_read_ptr <= {PTR_W{1'b0}};
      sch_bfs_write_ptr <= {PTR_W{1'b0}};
      count <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        sch_bfs_write_ptr <= (sch_bfs_write_ptr == LAST_PTR) ? {PTR_W{1'b0}} :
            sch_bfs_write_ptr + 1'b1;
      end
      if (pop) begin
        sch_bfs_read_ptr <= (sch_bfs_read_ptr == LAST_PTR) ? {PTR_W{1'b0}} :
            sch_bfs_read_ptr + 1'b1;
      end
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
    end
  end

endmodule
