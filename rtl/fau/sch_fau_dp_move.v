// Move-step sequencer
module sch_fau_dp_move #(
    parameter integer LINES      = 256,
    parameter integer RIDS       = 160,
    parameter integer MOVE_SLOTS = 8
) (
    clk,
    rst_n,
    alloc_valid,
    alloc_src,
    alloc_rid,
    alloc_rqid,
    alloc_line0,
    alloc_line1,
    alloc_way0,
    alloc_way1,
    alloc_pos0,
    alloc_pos1,
    alloc_wide,
    alloc_pair,
    alloc_victim,
    alloc_dest,
    alloc_index,
    free_count,
    poison_valid,
    poison_index,
    ack_index,
    ack_kind,
    ack_err,
    ack_apply,
    ack_src,
    ack_rid,
    ack_rqid,
    ack_line1,
    ack_final,
    ack_status,
    ack_applied,
    ack_lost,
    inject_valid,
    inject_take,
    inject_index,
    inject_kind,
    inject_src,
    inject_rid,
    inject_rqid,
    inject_line0,
    inject_line1,
    inject_way0,
    inject_way1,
    inject_pos0,
    inject_pos1,
    inject_wide,
    inject_two,
    inject_victim,
    inject_dest
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"

  localparam integer WAY_W = $clog2(LINES);
  localparam integer RQID_W = $clog2(RIDS);
  localparam integer MOVES = MOVE_SLOTS;
  localparam integer MOVE_ID_W = $clog2(MOVE_SLOTS);
  localparam integer RETRY_W = 2;
  localparam [1:0] IK_CLEAR = 2'd0;
  localparam [1:0] IK_REVERT_SRC = 2'd1;
  localparam [1:0] IK_RESTORE = 2'd2;
  localparam [1:0] IK_REVERT = 2'd3;
  localparam [2:0] AK_COPY = 3'd2;
  localparam [2:0] AK_CLEAR = 3'd3;
  localparam [2:0] AK_RESTORE = 3'd4;
  localparam [2:0] AK_REVERT_SRC = 3'd6;
  localparam [2:0] AK_STAY = 3'd7;
  localparam integer LAST_REWRITE_COUNT = SCH_FAU_CLEAR_RETRIES - 1;
  localparam [RETRY_W-1:0] LAST_REWRITE = LAST_REWRITE_COUNT[RETRY_W-1:0];

  input wire clk;
  input wire rst_n;

  input wire alloc_valid;
  input wire [1:0] alloc_src;
  input wire [SCH_FAU_RID_W-1:0] alloc_rid;
  input wire [RQID_W-1:0] alloc_rqid;
  input wire [SCH_LINE_W-1:0] alloc_line0;
  input wire [SCH_LINE_W-1:0] alloc_line1;
  input wire [WAY_W-1:0] alloc_way0;
  input wire [WAY_W-1:0] alloc_way1;
  input wire [2:0] alloc_pos0;
  input wire [2:0] alloc_pos1;
  input wire alloc_wide;
  input wire alloc_pair;
  input wire [SCH_SLOTDATA_W-1:0] alloc_victim;
  input wire [SCH_SLOTDATA_W-1:0] alloc_dest;
  output reg [MOVE_ID_W-1:0] alloc_index;
  output reg [MOVE_ID_W:0] free_count;

  input wire poison_valid;
  input wire [MOVE_ID_W-1:0] poison_index;

  input wire [MOVE_ID_W-1:0] ack_index;
  input wire [2:0] ack_kind;
  input wire ack_err;
  input wire ack_apply;
  output wire [1:0] ack_src;
  output wire [SCH_FAU_RID_W-1:0] ack_rid;
  output wire [RQID_W-1:0] ack_rqid;
  output wire [SCH_LINE_W-1:0] ack_line1;
  output reg ack_final;
  output reg [SCH_FST_W-1:0] ack_status;
  output reg ack_applied;
  output reg ack_lost;

  output reg inject_valid;
  input wire inject_take;
  output reg [MOVE_ID_W-1:0] inject_index;
  output wire [1:0] inject_kind;
  output wire [1:0] inject_src;
  output wire [SCH_FAU_RID_W-1:0] inject_rid;
  output wire [RQID_W-1:0] inject_rqid;
  output wire [SCH_LINE_W-1:0] inject_line0;
  output wire [SCH_LINE_W-1:0] inject_line1;
  output wire [WAY_W-1:0] inject_way0;
  output wire [WAY_W-1:0] inject_way1;
  output wire [2:0] inject_pos0;
  output wire [2:0] inject_pos1;
  output wire inject_wide;
  output wire inject_two;
  output wire [SCH_SLOTDATA_W-1:0] inject_victim;
  output wire [SCH_SLOTDATA_W-1:0] inject_dest;

  reg [MOVES-1:0] busy;
  reg [MOVES-1:0] pending;
  reg [1:0] kind[0:MOVES-1];
  reg [RETRY_W-1:0] retries[0:MOVES-1];
  reg [MOVES-1:0] rewrite;
  reg [MOVES-1:0] rewrite_applied;
  reg [MOVES-1:0] rewrite_src;
  reg [MOVES-1:0] poisoned;
  reg [1:0] src[0:MOVES-1];
  reg [SCH_FAU_RID_W-1:0] rid[0:MOVES-1];
  reg [RQID_W-1:0] rqid[0:MOVES-1];
  reg [SCH_LINE_W-1:0] line0[0:MOVES-1];
  reg [SCH_LINE_W-1:0] line1[0:MOVES-1];
  reg [WAY_W-1:0] way0[0:MOVES-1];
  reg [WAY_W-1:0] way1[0:MOVES-1];
  reg [2:0] pos0[0:MOVES-1];
  reg [2:0] pos1[0:MOVES-1];
  reg wide[0:MOVES-1];
  reg [SCH_SLOTDATA_W-1:0] victim[0:MOVES-1];
  reg [SCH_SLOTDATA_W-1:0] dest[0:MOVES-1];
  reg [1:0] next_kind;
  reg next_pending;
  reg start_rewrite;
  reg start_rewrite_applied;
  reg start_rewrite_src;
  integer m;

  // Find a free context and count the free ones
  always @* begin
    alloc_index = {MOVE_ID_W{1'b0}};
    free_count  = {(MOVE_ID_W + 1) {1'b0}};
    for (m = MOVES - 1; m >= 0; m = m - 1) begin
      if (!busy[m]) begin
        alloc_index = m[MOVE_ID_W-1:0];
        free_count  = free_count + 1'b1;
      end
    end
  end

  // Pick the lowest context with a step to inject
  always @* begin
    inject_valid = 1'b0;
    inject_index = {MOVE_ID_W{1'b0}};
    for (m = MOVES - 1; m >= 0; m = m - 1) begin
      if (pending[m]) begin
        inject_valid = 1'b1;
        inject_index = m[MOVE_ID_W-1:0];
      end
    end
  end

  assign inject_kind = kind[inject_index];
  assign inject_src = src[inject_index];
  assign inject_rid = rid[inject_index];
  assign inject_rqid = rqid[inject_index];
  assign inject_line0 = line0[inject_index];
  assign inject_line1 = line1[inject_index];
  assign inject_way0 = way0[inject_index];
  assign inject_way1 = way1[inject_index];
  assign inject_pos0 = pos0[inject_index];
  assign inject_pos1 = pos1[inject_index];
  assign inject_wide = wide[inject_index];
  assign inject_two = (kind[inject_index] == IK_REVERT);
  assign inject_victim = victim[inject_index];
  assign inject_dest = dest[inject_index];

  assign ack_src = src[ack_index];
  assign ack_rid = rid[ack_index];
  assign ack_rqid = rqid[ack_index];
  assign ack_line1 = rewrite_src[ack_index] ? line0[ack_index] : line1[ack_index];

  // Choose the next step from a write acknowledgment. A failed clear is
  // written again up to SCH_FAU_CLEAR_RETRIES times (the same pass, since the
  // slot is already clear in the buffer) and then reverted. The revert first
  // writes the victim back to its source line, and only once card memory has
  // acknowledged that write does it clear the copy in the destination, so the
  // key is in card memory whatever a failed write did there. If the victim's
  // write fails, the step stays made: the key is in its destination.
  //
  // A step whose last write fails writes that line again, as it stands in the
  // buffer, up to SCH_FAU_CLEAR_RETRIES times before it answers. Card memory
  // can hold a second copy of the victim until one of these writes succeeds,
  // and the mover keeps the key lock and the log line until the answer.
  //
  // A pass on a poisoned line writes the step's slot alone and goes on in the
  // same order. A step that would answer OK answers POISONED instead.
  always @* begin
    ack_final = 1'b0;
    ack_status = SCH_FST_OK;
    ack_applied = 1'b0;
    ack_lost = 1'b0;
    next_pending = 1'b0;
    next_kind = IK_CLEAR;
    start_rewrite = 1'b0;
    start_rewrite_applied = 1'b0;
    start_rewrite_src = 1'b0;
    if (rewrite[ack_index]) begin
      if (ack_err && (retries[ack_index] != LAST_REWRITE)) begin
        next_pending = 1'b1;
        next_kind = kind[ack_index];
      end else begin
        ack_final   = 1'b1;
        ack_status  = SCH_FST_MEM_ERROR;
        ack_applied = rewrite_applied[ack_index];
        ack_lost    = ack_err;
      end
    end else begin
      case (ack_kind)
        AK_COPY: begin
          next_pending = 1'b1;
          next_kind = ack_err ? IK_RESTORE : IK_CLEAR;
        end
        AK_CLEAR: begin
          if (!ack_err) begin
            ack_final   = 1'b1;
            ack_applied = 1'b1;
          end else begin
            next_pending = 1'b1;
            next_kind = (retries[ack_index] == SCH_FAU_CLEAR_RETRIES[RETRY_W-1:0]) ? IK_REVERT_SRC : IK_CLEAR;
          end
        end
        // Rewrite the source as the buffer holds it, with the slot clear. A
        // poisoned source had its slot cleared in place of the revert.
        AK_REVERT_SRC, AK_STAY: begin
          if (!ack_err && (ack_kind == AK_STAY)) begin
            ack_final   = 1'b1;
            ack_status  = SCH_FST_MEM_ERROR;
            ack_applied = 1'b1;
          end else if (!ack_err) begin
            next_pending = 1'b1;
            next_kind = IK_REVERT;
          end else begin
            next_pending = 1'b1;
            next_kind = IK_CLEAR;
            start_rewrite = 1'b1;
            start_rewrite_applied = 1'b1;
            start_rewrite_src = 1'b1;
          end
        end
        // Restore and revert passes leave the destination whole in the buffer,
        // so the same pass serves as its rewrite
        AK_RESTORE: begin
          if (!ack_err) begin
            ack_final  = 1'b1;
            ack_status = SCH_FST_MEM_ERROR;
          end else begin
            next_pending  = 1'b1;
            next_kind     = IK_RESTORE;
            start_rewrite = 1'b1;
          end
        end
        default: begin
          if (!ack_err) begin
            ack_final  = 1'b1;
            ack_status = SCH_FST_MEM_ERROR;
          end else begin
            next_pending  = 1'b1;
            next_kind     = IK_REVERT;
            start_rewrite = 1'b1;
          end
        end
      endcase
    end
    if (poisoned[ack_index] && (ack_status == SCH_FST_OK)) begin
      ack_status = SCH_FST_POISONED;
    end
  end

  // Context state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= {MOVES{1'b0}};
      pending <= {MOVES{1'b0}};
      rewrite <= {MOVES{1'b0}};
      rewrite_applied <= {MOVES{1'b0}};
      rewrite_src <= {MOVES{1'b0}};
      poisoned <= {MOVES{1'b0}};
      for (m = 0; m < MOVES; m = m + 1) begin
        kind[m] <= IK_CLEAR;
        retries[m] <= {RETRY_W{1'b0}};
      end
    end else begin
      if (inject_take) begin
        pending[inject_index] <= 1'b0;
      end
      if (ack_apply) begin
        if (ack_final) begin
          busy[ack_index] <= 1'b0;
        end
        if (next_pending) begin
          pending[ack_index] <= 1'b1;
          kind[ack_index] <= next_kind;
          if (start_rewrite) begin
            retries[ack_index] <= {RETRY_W{1'b0}};
          end else if (rewrite[ack_index] || ((ack_kind == AK_CLEAR) && (next_kind == IK_CLEAR))) begin
            retries[ack_index] <= retries[ack_index] + 1'b1;
          end
        end
        if (start_rewrite) begin
          rewrite[ack_index] <= 1'b1;
          rewrite_applied[ack_index] <= start_rewrite_applied;
          rewrite_src[ack_index] <= start_rewrite_src;
        end
      end
      if (poison_valid) begin
        poisoned[poison_index] <= 1'b1;
      end
      if (alloc_valid) begin
        busy[alloc_index] <= 1'b1;
        retries[alloc_index] <= {RETRY_W{1'b0}};
        rewrite[alloc_index] <= 1'b0;
        rewrite_src[alloc_index] <= 1'b0;
        poisoned[alloc_index] <= 1'b0;
      end
    end
  end

  // Context payload, valid while busy
  always @(posedge clk) begin
    if (alloc_valid) begin
      src[alloc_index] <= alloc_src;
      rid[alloc_index] <= alloc_rid;
      rqid[alloc_index] <= alloc_rqid;
      line0[alloc_index] <= alloc_line0;
      line1[alloc_index] <= alloc_pair ? alloc_line1 : alloc_line0;
      way0[alloc_index] <= alloc_way0;
      way1[alloc_index] <= alloc_pair ? alloc_way1 : alloc_way0;
      pos0[alloc_index] <= alloc_pos0;
      pos1[alloc_index] <= alloc_pos1;
      wide[alloc_index] <= alloc_wide;
      victim[alloc_index] <= alloc_victim;
      dest[alloc_index] <= alloc_dest;
    end
  end

endmodule
