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

  reg  [WIDTH-1:0] sch_mem_entry0;
  reg  [WIDTH-1:0] sch_mem_entry1;
  reg              sch_mem_wr_ptr;
  reg              sch_mem_rd_ptr;
  reg  [      1:0] sch_mem_count;
  reg              sch_mem_ready_q;

  wire             sch_mem_push;
  wire             sch_mem_pop;
  wire [      1:0] sch_mem_count_next;

  assign sch_mem_push = in_valid && sch_mem_ready_q;
  assign sch_mem_pop = out_valid && out_ready;
  assign sch_mem_count_next = sch_mem_count + {1'b0, sch_mem_push} - {1'b0, sch_mem_pop};

  assign in_ready = sch_mem_ready_q;
  assign out_valid = (sch_mem_count != 2'd0);
  assign out_data = sch_mem_rd_ptr ? sch_mem_entry1 : sch_mem_entry0;

  // Pointers and occupancy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_mem_wr_ptr  <= 1'b0;
      sch_mem_rd_ptr  <= 1'b0;
      sch_mem_count   <= 2'd0;
      sch_mem_ready_q <= 1'b0;
    end else begin
      if (sch_mem_push) begin
        sch_mem_wr_ptr <= ~sch_mem_wr_ptr;
      end
      if (sch_mem_pop) begin
        sch_mem_rd_ptr <= ~sch_mem_rd_ptr;
      end
      sch_mem_count   <= sch_mem_count_next;
      sch_mem_ready_q <= (sch_mem_count_next != 2'd2);
    end
  end

  // Entry storage
  always @(posedge clk) begin
    if (sch_mem_push && !sch_mem_wr_ptr) begin
      sch_mem_entry0 <= in_data;
    end
    if (sch_mem_push && sch_mem_wr_ptr) begin
      sch_mem_entry1 <= in_data;
    end
  end

endmodule
