// Engine front-end response buffer checker
module sch_fau_eng_checker #(
    parameter int ENG_RSP_BEATS = 128,
    parameter int ADDR_W = $clog2(ENG_RSP_BEATS)
) (
    input logic       clk,
    input logic       rst_n,
    input logic       sch_fau_live,
    input logic       sch_fau_eng_ursp_ready,
    input logic       sch_fau_issue,
    input logic       sch_fau_rsp_push,
    input logic       sch_fau_ursp_last,
    input logic       sch_fau_rb_push,
    input logic [ADDR_W:0] sch_fau_rb_wr,
    input logic [ADDR_W:0] sch_fau_rb_rd,
    input logic [ADDR_W:0] sch_fau_rb_level,
    input logic [ADDR_W-1:0] sch_fau_rb_waddr,
    input logic [ADDR_W-1:0] sch_fau_rb_raddr,
    input logic       sch_fau_rb_pend,
    input logic [1:0] sch_fau_sk_count,
    input logic [ADDR_W+1:0] sch_fau_rsp_used,
    input logic       sch_fau_rsp_room
);

  // Judge nothing before reset has been seen low at a clock edge. With reset
  // low from time zero there is no falling edge, so the first edge still
  // shows the flops' start values.
  logic reset_seen;
  logic check_on;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  assign check_on = rst_n && reset_seen;

  localparam int RSP_DEPTH = ENG_RSP_BEATS;

  // Count open requests apart from the design
  logic [ADDR_W:0] open_count;
  logic [ADDR_W:0] rb_count;
  logic [ADDR_W+1:0] used_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_count <= '0;
    end else begin
      open_count <= open_count + (ADDR_W + 1)'(sch_fau_issue) -
          (ADDR_W + 1)'(sch_fau_rsp_push && sch_fau_ursp_last);
    end
  end

  assign rb_count = sch_fau_rb_wr - sch_fau_rb_rd;
  assign used_sum = (ADDR_W + 2)'(rb_count) + (ADDR_W + 2)'(sch_fau_rb_pend) +
      (ADDR_W + 2)'(sch_fau_sk_count) + {open_count, 1'b0};

  // Check the running count and room flag against the stored and open beats
  a_used_exact :
  assert property (@(posedge clk) disable iff (!check_on) sch_fau_rsp_used == used_sum)
  else
    $error("sch_fau_eng: beat count %0d, held and reserved beats %0d", sch_fau_rsp_used, used_sum);
  a_room_exact :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_rsp_room == (used_sum + 2 <= RSP_DEPTH))
  else $error("sch_fau_eng: room flag disagrees with %0d held and reserved beats", used_sum);
  a_issue_room :
  assert property (@(posedge clk) disable iff (!check_on)
      sch_fau_issue |-> (used_sum + 2 <= RSP_DEPTH))
  else $error("sch_fau_eng: request issued without room for two beats");

  // Check the buffer bounds
  // The first beat of a two-beat answer is counted both as stored and as
  // reserved, so the sum may pass the depth by one per open request.
  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!check_on) used_sum <= RSP_DEPTH + open_count)
  else $error("sch_fau_eng: response buffer holds more than it reserved");
  a_level_exact :
  assert property (@(posedge clk) disable iff (!check_on) sch_fau_rb_level == rb_count)
  else $error("sch_fau_eng: buffer level %0d, pointers hold %0d", sch_fau_rb_level, rb_count);
  a_address_copies :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_fau_rb_waddr == sch_fau_rb_wr[ADDR_W-1:0]) &&
      (sch_fau_rb_raddr == sch_fau_rb_rd[ADDR_W-1:0]))
  else $error("sch_fau_eng: buffer address copies differ from the pointers");
  a_buffer_write :
  assert property (@(posedge clk) disable iff (!check_on) sch_fau_rb_push |-> rb_count < RSP_DEPTH)
  else $error("sch_fau_eng: write to a full response buffer");
  a_skid_bound :
  assert property (@(posedge clk) disable iff (!check_on) sch_fau_sk_count <= 2'd2)
  else $error("sch_fau_eng: skid overflow");

  // Check that every last beat closes an open request
  a_open_count :
  assert property (@(posedge clk) disable iff (!check_on)
      (sch_fau_rsp_push && sch_fau_ursp_last) |-> (open_count != '0))
  else $error("sch_fau_eng: response without an open request");

  // Check that the datapath is never held by the engine
  a_ready_high :
  assert property (@(posedge clk) disable iff (!check_on) sch_fau_live |-> sch_fau_eng_ursp_ready)
  else $error("sch_fau_eng: response ready dropped");

  c_buffer_used :
  cover property (@(posedge clk) disable iff (!check_on) rb_count > RSP_DEPTH / 8);
  c_room_full :
  cover property (@(posedge clk) disable iff (!check_on) !sch_fau_rsp_room && !sch_fau_issue);

endmodule

bind sch_fau_eng sch_fau_eng_checker #(
    .ENG_RSP_BEATS(ENG_RSP_BEATS)
) u_sch_fau_eng_checker (.*);
