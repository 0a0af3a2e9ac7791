// Completion unit FIFO
module sch_cpl_fifo #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 2,  // power of two
    parameter integer PTR_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH)
) (
    input wire clk,
    input wire rst_n,

    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,

    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data
);

  reg  [WIDTH-1:0] entries                      [0:DEPTH-1];
  reg  [PTR_W-1:0] wr_ptr;
  reg  [PTR_W-1:0] rd_ptr;
  reg  [  PTR_W:0] count;

  wire             push = in_valid && in_ready;
  wire             pop = out_valid && out_ready;

  // Ready follows the registered count only, so it never waits on the pop
  assign in_ready  = (count != DEPTH[PTR_W:0]);
  assign out_valid = (count != {(PTR_W + 1) {1'b0}});
  assign out_data  = entries[rd_ptr];

  // Store pushed data
  always @(posedge clk) begin
    if (push) begin
      entries[wr_ptr] <= in_data;
    end
  end

  // Advance the pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {PTR_W{1'b0}};
      rd_ptr <= {PTR_W{1'b0}};
      count  <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      if (pop) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      count <= count + {{PTR_W{1'b0}}, push} - {{PTR_W{1'b0}}, pop};
    end
  end

endmodule
