// One-entry skid register
module sch_ctx_skid #(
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

  reg live;
  reg full;
  reg [WIDTH-1:0] held_data;

  // Take a transfer whenever the entry is empty, so the ready is a flop
  assign in_ready  = live && !full;
  assign out_valid = full || (live && in_valid);
  assign out_data  = full ? held_data : in_data;

  wire load = in_valid && in_ready && !out_ready;

  // Hold a transfer that is not taken downstream at once
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= 1'b0;
      full <= 1'b0;
    end else begin
      live <= 1'b1;
      full <= full ? !out_ready : load;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      held_data <= in_data;
    end
  end

endmodule
