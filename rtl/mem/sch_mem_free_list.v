// Free identifier list
module sch_mem_free_list #(
    parameter integer ENTRIES = 128,
    parameter integer ID_W = 7
) (
    input  wire            clk,
    input  wire            rst_n,
    output wire            avail,
    output wire [ID_W-1:0] head_id,
    input  wire            take,
    input  wire            give,
    input  wire [ID_W-1:0] give_id
);

  localparam integer COUNT_W = ID_W + 1;

  reg     [   ID_W-1:0] sch_mem_ids    [0:ENTRIES-1];
  reg     [   ID_W-1:0] sch_mem_rd_ptr;
  reg     [   ID_W-1:0] sch_mem_wr_ptr;
  reg     [COUNT_W-1:0] sch_mem_count;
  integer               i;

  assign avail   = (sch_mem_count != {COUNT_W{1'b0}});
  assign head_id = sch_mem_ids[sch_mem_rd_ptr];

  // Start full with every identifier in order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        sch_mem_ids[i] <= i[ID_W-1:0];
      end
    end else if (give) begin
      sch_mem_ids[sch_mem_wr_ptr] <= give_id;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_mem_rd_ptr <= {ID_W{1'b0}};
      sch_mem_wr_ptr <= {ID_W{1'b0}};
      sch_mem_count  <= ENTRIES[COUNT_W-1:0];
    end else begin
      if (take) begin
        sch_mem_rd_ptr <= sch_mem_rd_ptr + 1'b1;
      end
      if (give) begin
        sch_mem_wr_ptr <= sch_mem_wr_ptr + 1'b1;
      end
      sch_mem_count <= sch_mem_count + {{ID_W{1'b0}}, give} - {{ID_W{1'b0}}, take};
    end
  end

endmodule
