// Flop FIFO for the datapath queues
module sch_fau_dp_fifo #(
    parameter integer DEPTH   = 2,
    parameter integer WIDTH   = 8,
    parameter integer COUNT_W = 2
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

  reg [WIDTH-1:0] store[0:DEPTH-1];
  reg [PTR_W-1:0] read_ptr;
  reg [PTR_W-1:0] write_ptr;

  assign head_data = store[read_ptr];

  // Store entries. The storage has no reset because count says which
  // entries are valid.
  always @(posedge clk) begin
    if (push) begin
      store[write_ptr] <= push_data;
    end
  end

  // Advance pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr <= {PTR_W{1'b0}};
      write_ptr <= {PTR_W{1'b0}};
      count <= {COUNT_W{1'b0}};
    end else begin
      if (push) begin
        write_ptr <= (write_ptr == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= (read_ptr == DEPTH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : read_ptr + 1'b1;
      end
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
    end
  end

endmodule
