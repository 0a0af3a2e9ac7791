// Context unit flop FIFO
module sch_ctx_fifo #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 4,
    parameter integer PTR_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    output wire             out_valid,
    input  wire             pop,
    output wire [WIDTH-1:0] out_data,
    output reg  [  PTR_W:0] count
);

  reg [WIDTH-1:0] sch_ctx_fifo_mem[0:DEPTH-1];
  reg [PTR_W-1:0] sch_ctx_fifo_wr_ptr;
  reg [PTR_W-1:0] sch_ctx_fifo_rd_ptr;

  wire do_push;
  wire do_pop;

  assign do_pop = pop && (count != {(PTR_W + 1) {1'b0}});
  assign do_push = push;
  assign out_valid = (count != {(PTR_W + 1) {1'b0}});
  assign out_data = sch_ctx_fifo_mem[sch_ctx_fifo_rd_ptr];

  // Move the pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_ctx_fifo_wr_ptr <= {PTR_W{1'b0}};
      sch_ctx_fifo_rd_ptr <= {PTR_W{1'b0}};
      count <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (do_push) begin
        sch_ctx_fifo_wr_ptr <= sch_ctx_fifo_wr_ptr + 1'b1;
      end
      if (do_pop) begin
        sch_ctx_fifo_rd_ptr <= sch_ctx_fifo_rd_ptr + 1'b1;
      end
      count <= count + {{PTR_W{1'b0}}, do_push} - {{PTR_W{1'b0}}, do_pop};
    end
  end

  // Store the entries
  always @(posedge clk) begin
    if (do_push) begin
      sch_ctx_fifo_mem[sch_ctx_fifo_wr_ptr] <= push_data;
    end
  end

endmodule
