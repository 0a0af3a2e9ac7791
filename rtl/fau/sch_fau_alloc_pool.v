// Far-atomic unit engine request pool
module sch_fau_alloc_pool #(
    parameter integer RIDS = 160
) (
    clk,
    rst_n,
    sch_fau_eng_ureq_line0,
    sch_fau_eng_ureq_line1,
    sch_fau_eng_ureq_pair,
    sch_fau_pool_accept,
    sch_fau_pool_accept_rqid,
    sch_fau_pool_accept_op,
    sch_fau_pool_accept_line0,
    sch_fau_pool_accept_line1,
    sch_fau_pool_accept_pair,
    sch_fau_pool_accept_full,
    sch_fau_pool_full,
    sch_fau_pool_free_slot,
    sch_fau_pool_pick,
    sch_fau_pool_ready,
    sch_fau_pool_pick_slot,
    sch_fau_pool_pick_rqid,
    sch_fau_pool_pick_op,
    sch_fau_pool_pick_line0,
    sch_fau_pool_pick_line1,
    sch_fau_pool_pick_pair,
    sch_fau_pool_pick_full,
    sch_fau_pool_kill,
    sch_fau_pool_fail,
    sch_fau_pool_done,
    sch_fau_a1_slot,
    sch_fau_a2_slot,
    sch_fau_pool_late_slot,
    sch_fau_pool_drop_slot,
    sch_fau_pool_dep_now,
    sch_fau_pool_dep_late,
    sch_fau_pool_dep_drop
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"

  localparam integer RQID_W = $clog2(RIDS);
  localparam integer ENG_SLOTS = 8;
  localparam integer ENG_SLOT_W = 3;
  localparam integer WAIT_W = 3;
  localparam [WAIT_W-1:0] RETRY_WAIT = 3'd7;

  input wire clk;
  input wire rst_n;

  // Engine request offered to the intake
  input wire [SCH_LINE_W-1:0] sch_fau_eng_ureq_line0;
  input wire [SCH_LINE_W-1:0] sch_fau_eng_ureq_line1;
  input wire sch_fau_eng_ureq_pair;

  // Accepted engine request
  input wire sch_fau_pool_accept;
  input wire [RQID_W-1:0] sch_fau_pool_accept_rqid;
  input wire [SCH_UOP_W-1:0] sch_fau_pool_accept_op;
  input wire [SCH_LINE_W-1:0] sch_fau_pool_accept_line0;
  input wire [SCH_LINE_W-1:0] sch_fau_pool_accept_line1;
  input wire sch_fau_pool_accept_pair;
  input wire sch_fau_pool_accept_full;
  output wire sch_fau_pool_full;
  output reg [ENG_SLOT_W-1:0] sch_fau_pool_free_slot;

  // Oldest slot ready for the tag lookup
  input wire sch_fau_pool_pick;
  output wire sch_fau_pool_ready;
  output reg [ENG_SLOT_W-1:0] sch_fau_pool_pick_slot;
  output wire [RQID_W-1:0] sch_fau_pool_pick_rqid;
  output wire [SCH_UOP_W-1:0] sch_fau_pool_pick_op;
  output wire [SCH_LINE_W-1:0] sch_fau_pool_pick_line0;
  output wire [SCH_LINE_W-1:0] sch_fau_pool_pick_line1;
  output wire sch_fau_pool_pick_pair;
  output wire sch_fau_pool_pick_full;

  // Lookup outcomes of engine requests
  input wire sch_fau_pool_kill;
  input wire sch_fau_pool_fail;
  input wire sch_fau_pool_done;
  input wire [ENG_SLOT_W-1:0] sch_fau_a1_slot;
  input wire [ENG_SLOT_W-1:0] sch_fau_a2_slot;

  // Line order between the first lookup stage and a failing or dropped request
  input wire [ENG_SLOT_W-1:0] sch_fau_pool_late_slot;
  input wire [ENG_SLOT_W-1:0] sch_fau_pool_drop_slot;
  output wire sch_fau_pool_dep_now;
  output wire sch_fau_pool_dep_late;
  output wire sch_fau_pool_dep_drop;

  integer k;

  // Slots are committed in any order that keeps each line's order.
  // eng_older[i][j] is set when slot j was accepted before slot i, and
  // eng_dep[i][j] when slot j is older and shares a line with slot i.
  reg [RQID_W-1:0] eng_rqid[0:ENG_SLOTS-1];
  reg [SCH_UOP_W-1:0] eng_op[0:ENG_SLOTS-1];
  reg [SCH_LINE_W-1:0] eng_line0[0:ENG_SLOTS-1];
  reg [SCH_LINE_W-1:0] eng_line1[0:ENG_SLOTS-1];
  reg [ENG_SLOTS-1:0] eng_pair;
  reg [ENG_SLOTS-1:0] eng_full;
  reg [ENG_SLOTS-1:0] eng_used;
  reg [ENG_SLOTS-1:0] eng_flight;
  reg [ENG_SLOTS-1:0] eng_older[0:ENG_SLOTS-1];
  reg [ENG_SLOTS-1:0] eng_dep[0:ENG_SLOTS-1];
  reg [WAIT_W-1:0] eng_wait[0:ENG_SLOTS-1];
  wire [ENG_SLOT_W-1:0] eng_free_slot = sch_fau_pool_free_slot;
  wire [ENG_SLOT_W-1:0] eng_pick_slot = sch_fau_pool_pick_slot;

  // Lowest free slot
  always @(*) begin
    sch_fau_pool_free_slot = {ENG_SLOT_W{1'b0}};
    for (k = ENG_SLOTS - 1; k >= 0; k = k - 1) begin
      if (!eng_used[k]) begin
        sch_fau_pool_free_slot = k[ENG_SLOT_W-1:0];
      end
    end
  end

  assign sch_fau_pool_full = &eng_used;

  // Slots that may go to lookup: older requests on a shared line
  // must already be in flight ahead of them
  reg [ENG_SLOTS-1:0] eng_ready;
  reg [ENG_SLOTS-1:0] eng_oldest;

  always @(*) begin
    for (k = 0; k < ENG_SLOTS; k = k + 1) begin
      eng_ready[k] = eng_used[k] && !eng_flight[k] && (eng_wait[k] == 3'd0) &&
          ((eng_dep[k] & ~eng_flight) == {ENG_SLOTS{1'b0}});
    end
    for (k = 0; k < ENG_SLOTS; k = k + 1) begin
      eng_oldest[k] = eng_ready[k] && ((eng_ready & eng_older[k]) == {ENG_SLOTS{1'b0}});
    end
    sch_fau_pool_pick_slot = {ENG_SLOT_W{1'b0}};
    for (k = 0; k < ENG_SLOTS; k = k + 1) begin
      if (eng_oldest[k]) begin
        sch_fau_pool_pick_slot = k[ENG_SLOT_W-1:0];
      end
    end
  end

  assign sch_fau_pool_ready = |eng_ready;
  assign sch_fau_pool_pick_rqid = eng_rqid[eng_pick_slot];
  assign sch_fau_pool_pick_op = eng_op[eng_pick_slot];
  assign sch_fau_pool_pick_line0 = eng_line0[eng_pick_slot];
  assign sch_fau_pool_pick_line1 = eng_line1[eng_pick_slot];
  assign sch_fau_pool_pick_pair = eng_pair[eng_pick_slot];
  assign sch_fau_pool_pick_full = eng_full[eng_pick_slot];

  // Slot payloads need no reset
  always @(posedge clk) begin
    if (sch_fau_pool_accept) begin
      eng_rqid[eng_free_slot] <= sch_fau_pool_accept_rqid;
      eng_op[eng_free_slot] <= sch_fau_pool_accept_op;
      eng_line0[eng_free_slot] <= sch_fau_pool_accept_line0;
      eng_line1[eng_free_slot] <= sch_fau_pool_accept_line1;
    end
  end

  // Older engine requests that share a line with the one offered
  reg [ENG_SLOTS-1:0] eng_shared;

  always @(*) begin
    for (k = 0; k < ENG_SLOTS; k = k + 1) begin
      eng_shared[k] = eng_used[k] &&
          !(sch_fau_pool_done && (sch_fau_a2_slot == k[ENG_SLOT_W-1:0])) && (
          (sch_fau_eng_ureq_line0 == eng_line0[k]) ||
          (eng_pair[k] && (sch_fau_eng_ureq_line0 == eng_line1[k])) ||
          (sch_fau_eng_ureq_pair && (sch_fau_eng_ureq_line1 == eng_line0[k])) ||
          (sch_fau_eng_ureq_pair && eng_pair[k] && (sch_fau_eng_ureq_line1 == eng_line1[k])));
    end
  end

  // Slot state
  // A request that fails waits a few cycles before its next try, so that
  // one stuck in a crowded set does not take every lookup slot.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_used <= {ENG_SLOTS{1'b0}};
      eng_flight <= {ENG_SLOTS{1'b0}};
      eng_pair <= {ENG_SLOTS{1'b0}};
      eng_full <= {ENG_SLOTS{1'b0}};
      for (k = 0; k < ENG_SLOTS; k = k + 1) begin
        eng_older[k] <= {ENG_SLOTS{1'b0}};
        eng_dep[k] <= {ENG_SLOTS{1'b0}};
        eng_wait[k] <= 3'd0;
      end
    end else begin
      for (k = 0; k < ENG_SLOTS; k = k + 1) begin
        if (eng_wait[k] != 3'd0) begin
          eng_wait[k] <= eng_wait[k] - 3'd1;
        end
      end

      if (sch_fau_pool_accept) begin
        eng_used[eng_free_slot] <= 1'b1;
        eng_pair[eng_free_slot] <= sch_fau_pool_accept_pair;
        eng_full[eng_free_slot] <= sch_fau_pool_accept_full;
        eng_older[eng_free_slot] <= eng_used;
        eng_dep[eng_free_slot] <= eng_shared;
        eng_wait[eng_free_slot] <= 3'd0;
        for (k = 0; k < ENG_SLOTS; k = k + 1) begin
          eng_older[k][eng_free_slot] <= 1'b0;
        end
      end

      if (sch_fau_pool_pick) begin
        eng_flight[eng_pick_slot] <= 1'b1;
      end
      if (sch_fau_pool_kill) begin
        eng_flight[sch_fau_a1_slot] <= 1'b0;
      end
      if (sch_fau_pool_fail) begin
        eng_flight[sch_fau_a2_slot] <= 1'b0;
        eng_wait[sch_fau_a2_slot]   <= RETRY_WAIT;
      end
      if (sch_fau_pool_done) begin
        eng_used[sch_fau_a2_slot]   <= 1'b0;
        eng_flight[sch_fau_a2_slot] <= 1'b0;
        for (k = 0; k < ENG_SLOTS; k = k + 1) begin
          eng_dep[k][sch_fau_a2_slot] <= 1'b0;
        end
      end
    end
  end

  // Line order of the request in the first lookup stage
  wire [ENG_SLOTS-1:0] a1_dep = eng_dep[sch_fau_a1_slot];

  assign sch_fau_pool_dep_now  = a1_dep[sch_fau_a2_slot];
  assign sch_fau_pool_dep_late = a1_dep[sch_fau_pool_late_slot];
  assign sch_fau_pool_dep_drop = a1_dep[sch_fau_pool_drop_slot];

endmodule
