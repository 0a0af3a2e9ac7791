// Common flop FIFO
module sch_fifo #(
    parameter integer WIDTH   = 8,
    parameter integer DEPTH   = 4,
    parameter integer COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               push,
    input  wire [  WIDTH-1:0] push_data,
    input  wire               pop,
    output wire               head_valid,
    output wire [  WIDTH-1:0] head_data,
    output wire               full,
    output reg  [COUNT_W-1:0] count
);

  localparam integer PTR_W = (DEPTH <= 2) ? 1 : $clog2(DEPTH);
  localparam [PTR_W-1:0] LAST_PTR = DEPTH[PTR_W-1:0] - 1'b1;
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH[COUNT_W-1:0];

  reg [WIDTH-1:0] sch_fifo_store     [0:DEPTH-1];
  reg [PTR_W-1:0] sch_fifo_read_ptr;
  reg [PTR_W-1:0] sch_fifo_write_ptr;
  reg [WIDTH-1:0] sch_fifo_head;

  assign head_valid = (count != {COUNT_W{1'b0}});
  assign head_data  = sch_fifo_head;
  assign full       = (count == FULL_COUNT);

  integer entry;

  // Read the head through an AND-OR select. A depth below a power of two
  // leaves pointer codes past the last entry, and an indexed read would give
  // X there, which the equivalence proof cannot rule out.
  always @* begin
    sch_fifo_head = {WIDTH{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      sch_fifo_head = sch_fifo_head |
          (sch_fifo_store[entry] & {WIDTH{sch_fifo_read_ptr == entry[PTR_W-1:0]}});
    end
  end

  // Write entries without reset, since the count qualifies them
  always @(posedge clk) begin
    if (push) begin
      sch_fifo_store[sch_fifo_write_ptr] <= push_data;
    end
  end

  // Advance pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fifo_read_ptr  <= {PTR_W{1'b0}};
      sch_fifo_write_ptr <= {PTR_W{1'b0}};
      count              <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        sch_fifo_write_ptr <= (sch_fifo_write_ptr == LAST_PTR) ? {PTR_W{1'b0}} :
            sch_fifo_write_ptr + 1'b1;
      end
      if (pop) begin
        sch_fifo_read_ptr <= (sch_fifo_read_ptr == LAST_PTR) ? {PTR_W{1'b0}} :
            sch_fifo_read_ptr + 1'b1;
      end
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
    end
  end

endmodule
