// Two-port response merge
module sch_mem_rsp_merge #(
    parameter integer WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in0_valid,
    output wire             in0_ready,
    input  wire [WIDTH-1:0] in0_data,
    input  wire             in1_valid,
    output wire             in1_ready,
    input  wire [WIDTH-1:0] in1_data,
    output reg              out_valid,
    input  wire             out_ready,
    output reg  [WIDTH-1:0] out_data
);

  reg  sch_mem_prefer1;
  wire sch_mem_load;
  wire sch_mem_take0;
  wire sch_mem_take1;

  // Alternate between the ports when both are waiting
  assign sch_mem_load = !out_valid || out_ready;
  assign sch_mem_take1 = sch_mem_load && in1_valid && (sch_mem_prefer1 || !in0_valid);
  assign sch_mem_take0 = sch_mem_load && in0_valid && !sch_mem_take1;
  assign in0_ready = sch_mem_take0;
  assign in1_ready = sch_mem_take1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid       <= 1'b0;
      sch_mem_prefer1 <= 1'b0;
    end else begin
      if (sch_mem_load) begin
        out_valid <= in0_valid || in1_valid;
      end
      if (sch_mem_take0) begin
        sch_mem_prefer1 <= 1'b1;
      end else if (sch_mem_take1) begin
        sch_mem_prefer1 <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (sch_mem_take1) begin
      out_data <= in1_data;
    end else if (sch_mem_take0) begin
      out_data <= in0_data;
    end
  end

endmodule
