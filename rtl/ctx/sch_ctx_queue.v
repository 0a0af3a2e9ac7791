// Context request queue
module sch_ctx_queue #(
    parameter integer WIDTH  = 8,
    parameter integer DEPTH  = 128,
    parameter integer ADDR_W = $clog2(DEPTH)
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               push,
    input  wire [  WIDTH-1:0] push_data,
    input  wire               pop,
    output wire               head_valid,
    output wire [  WIDTH-1:0] head_data,
    output wire [   ADDR_W:0] count
);

  localparam integer HEAD_DEPTH = 4;
  localparam [2:0] HEAD_REFILL_MAX = 3'd2;

  reg  [ ADDR_W-1:0] sch_ctx_queue_wr_ptr;
  reg  [ ADDR_W-1:0] sch_ctx_queue_rd_ptr;
  reg  [   ADDR_W:0] sch_ctx_queue_stored;
  reg                sch_ctx_queue_reading;
  wire [  WIDTH-1:0] sch_ctx_queue_rdata;
  wire [        2:0] sch_ctx_queue_head_count;
  wire               sch_ctx_queue_head_full;

  // Send a push straight to the head stage while the RAM holds nothing older
  wire sch_ctx_queue_empty = (sch_ctx_queue_stored == {(ADDR_W + 1) {1'b0}});
  wire sch_ctx_queue_bypass = push && sch_ctx_queue_empty && !sch_ctx_queue_reading &&
      !sch_ctx_queue_head_full;
  wire sch_ctx_queue_store = push && !sch_ctx_queue_bypass;

  // Read ahead while the head stage has room for the read and one more.
  // The pop is left out of the test so that it does not reach the RAM
  // address, and four head entries still sustain one pop per cycle.
  wire sch_ctx_queue_read = !sch_ctx_queue_empty &&
      ((sch_ctx_queue_head_count + {2'b00, sch_ctx_queue_reading}) <= HEAD_REFILL_MAX);

  sch_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_store (
      .clk  (clk),
      .ren  (sch_ctx_queue_read),
      .raddr(sch_ctx_queue_rd_ptr),
      .rdata(sch_ctx_queue_rdata),
      .wen  (sch_ctx_queue_store),
      .waddr(sch_ctx_queue_wr_ptr),
      .wdata(push_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_ctx_queue_wr_ptr  <= {ADDR_W{1'b0}};
      sch_ctx_queue_rd_ptr  <= {ADDR_W{1'b0}};
      sch_ctx_queue_stored  <= {(ADDR_W + 1) {1'b0}};
      sch_ctx_queue_reading <= 1'b0;
    end else begin
      if (sch_ctx_queue_store) begin
        sch_ctx_queue_wr_ptr <= sch_ctx_queue_wr_ptr + 1'b1;
      end
      if (sch_ctx_queue_read) begin
        sch_ctx_queue_rd_ptr <= sch_ctx_queue_rd_ptr + 1'b1;
      end
      sch_ctx_queue_stored <= sch_ctx_queue_stored + {{ADDR_W{1'b0}}, sch_ctx_queue_store} -
          {{ADDR_W{1'b0}}, sch_ctx_queue_read};
      sch_ctx_queue_reading <= sch_ctx_queue_read;
    end
  end

  // Hold the oldest entries in flops
  sch_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(HEAD_DEPTH)
  ) u_head (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (sch_ctx_queue_reading || sch_ctx_queue_bypass),
      .push_data (sch_ctx_queue_reading ? sch_ctx_queue_rdata : push_data),
      .pop       (pop),
      .head_valid(head_valid),
      .head_data (head_data),
      .full      (sch_ctx_queue_head_full),
      .count     (sch_ctx_queue_head_count)
  );

  // Count every entry, for the dispatcher's pair-read limit
  assign count = sch_ctx_queue_stored + {{ADDR_W{1'b0}}, sch_ctx_queue_reading} +
      {{(ADDR_W - 2) {1'b0}}, sch_ctx_queue_head_count};

endmodule
