// Two-entry elastic buffer
module sch_mem_skid #(
    parameter integer WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data
);

  // The head entry drives out_data straight from a flop, so a wide fan-out
  // of the output (ID decoders of the write port) starts at a register.
  reg  [WIDTH-1:0] sch_mem_head;
  reg  [WIDTH-1:0] sch_mem_spare;
  reg  [      1:0] sch_mem_count;
  reg              sch_mem_ready_q;

  wire             sch_mem_push;
  wire             sch_mem_pop;
  wire [      1:0] sch_mem_count_next;
  wire             sch_mem_push_head;
  wire             sch_mem_push_spare;

  assign sch_mem_push = in_valid && sch_mem_ready_q;
  assign sch_mem_pop = out_valid && out_ready;
  assign sch_mem_count_next = sch_mem_count + {1'b0, sch_mem_push} - {1'b0, sch_mem_pop};

  // Pick where a pushed entry lands
  assign sch_mem_push_head = sch_mem_push &&
      ((sch_mem_count == 2'd0) || ((sch_mem_count == 2'd1) && sch_mem_pop));
  assign sch_mem_push_spare = sch_mem_push && (sch_mem_count == 2'd1) && !sch_mem_pop;

  assign in_ready = sch_mem_ready_q;
  assign out_valid = (sch_mem_count != 2'd0);
  assign out_data = sch_mem_head;

  // Occupancy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_mem_count   <= 2'd0;
      sch_mem_ready_q <= 1'b0;
    end else begin
      sch_mem_count   <= sch_mem_count_next;
      sch_mem_ready_q <= (sch_mem_count_next != 2'd2);
    end
  end

  // Entry storage
  always @(posedge clk) begin
    if (sch_mem_push_head) begin
      sch_mem_head <= in_data;
    end else if (sch_mem_pop && (sch_mem_count == 2'd2)) begin
      sch_mem_head <= sch_mem_spare;
    end
    if (sch_mem_push_spare) begin
      sch_mem_spare <= in_data;
    end
  end

endmodule
