// Atomic operate stage
module sch_fau_dp_op (
    op,
    inject,
    inject_kind,
    beat,
    last,
    pair,
    err,
    pos0,
    pos1,
    wide,
    opa,
    opb,
    wdata,
    wstrb,
    line,
    window0,
    window1,
    poisoned,
    corrected,
    saved_src_ok,
    saved_src_poisoned,
    new_line,
    buf_write,
    post,
    ack_kind,
    ack_data,
    rsp,
    rsp_status,
    rsp_applied,
    rsp_data,
    release_move,
    move_alloc,
    poison_post,
    clear_poison,
    capture_src,
    src_ok
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"

  localparam integer WORDS = SCH_DATA_W / 64;

  // Internal move-step actions and write acknowledgment kinds
  localparam [1:0] IK_CLEAR = 2'd0;
  localparam [1:0] IK_REVERT_SRC = 2'd1;
  localparam [1:0] IK_RESTORE = 2'd2;
  localparam [1:0] IK_REVERT = 2'd3;
  localparam [2:0] AK_NORMAL = 3'd0;
  localparam [2:0] AK_WRBACK = 3'd1;
  localparam [2:0] AK_COPY = 3'd2;
  localparam [2:0] AK_CLEAR = 3'd3;
  localparam [2:0] AK_RESTORE = 3'd4;
  localparam [2:0] AK_REVERT = 3'd5;
  localparam [2:0] AK_REVERT_SRC = 3'd6;
  localparam [2:0] AK_STAY = 3'd7;

  input wire [SCH_UOP_W-1:0] op;
  input wire inject;
  input wire [1:0] inject_kind;
  input wire beat;
  input wire last;
  input wire pair;
  input wire [SCH_MEM_ERR_W-1:0] err;
  input wire [2:0] pos0;
  input wire [2:0] pos1;
  input wire wide;
  input wire [SCH_SLOTDATA_W-1:0] opa;
  input wire [SCH_SLOTDATA_W-1:0] opb;
  input wire [SCH_DATA_W-1:0] wdata;
  input wire [SCH_STRB_W-1:0] wstrb;
  input wire [SCH_DATA_W-1:0] line;
  input wire [SCH_SLOTDATA_W-1:0] window0;
  // Only the key or pointer half of the destination slot is examined
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SCH_SLOTDATA_W-1:0] window1;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire poisoned;
  input wire corrected;
  input wire saved_src_ok;
  input wire saved_src_poisoned;
  output wire [SCH_DATA_W-1:0] new_line;
  output reg buf_write;
  output reg post;
  output reg [2:0] ack_kind;
  output reg [SCH_SLOTDATA_W-1:0] ack_data;
  output reg rsp;
  output reg [SCH_FST_W-1:0] rsp_status;
  output reg rsp_applied;
  output reg [SCH_DATA_W-1:0] rsp_data;
  output reg release_move;
  output reg move_alloc;
  output wire poison_post;
  output reg clear_poison;
  output reg capture_src;
  output wire src_ok;

  reg slot_write;
  reg slot_alone;
  reg [2:0] slot_pos;
  reg [SCH_SLOTDATA_W-1:0] slot_value;
  reg [SCH_DATA_W-1:0] merged;
  reg [SCH_DATA_W-1:0] slot_line;
  reg [SCH_DATA_W-1:0] base_line;
  reg [2:0] low_word;
  integer i;
  integer k;

  wire full = &wstrb;
  wire [63:0] sum = window0[63:0] + opb[63:0];
  wire key_equal = (window0[63:0] == opa[63:0]);
  wire slot_equal = key_equal && (!wide || (window0[127:64] == opa[127:64]));
  wire dest_empty = wide ? (window1[63:0] == 64'd0) : (window1[SCH_PTR_W-1:0] == {SCH_PTR_W{1'b0}});
  wire move_src_ok = pair ? saved_src_ok : slot_equal;
  wire move_src_poisoned = pair && saved_src_poisoned;

  assign src_ok = slot_equal;

  // Merge host store bytes
  always @* begin
    for (i = 0; i < SCH_STRB_W; i = i + 1) begin
      merged[8*i+:8] = wstrb[i] ? wdata[8*i+:8] : line[8*i+:8];
    end
  end

  // Replace one slot
  always @* begin
    low_word  = wide ? {slot_pos[2:1], 1'b0} : slot_pos;
    slot_line = slot_alone ? {SCH_DATA_W{1'b0}} : line;
    for (k = 0; k < WORDS; k = k + 1) begin
      if (slot_write && (k[2:0] == low_word)) begin
        slot_line[64*k+:64] = slot_value[63:0];
      end
      if (slot_write && wide && (k[2:0] == {low_word[2:1], 1'b1})) begin
        slot_line[64*k+:64] = slot_value[127:64];
      end
    end
  end

  // Decide the action of this pass
  always @* begin
    slot_write = 1'b0;
    slot_alone = 1'b0;
    slot_pos = pos0;
    slot_value = opb;
    buf_write = corrected && !poisoned;
    post = 1'b0;
    ack_kind = AK_NORMAL;
    ack_data = wide ? window0 : {64'd0, window0[63:0]};
    rsp = 1'b0;
    rsp_status = SCH_FST_OK;
    rsp_applied = 1'b0;
    rsp_data = {SCH_DATA_W{1'b0}};
    release_move = 1'b0;
    move_alloc = 1'b0;
    clear_poison = 1'b0;
    capture_src = 1'b0;
    base_line = line;

    if (inject) begin
      // A pass that finds its line poisoned writes the step's slot alone,
      // from the values the step carries, and leaves the buffer as it is.
      // The write-back side sets byte strobes for that slot only.
      slot_alone = poisoned;
      case (inject_kind)
        // The clear of the source slot, and each rewrite of it after a
        // failed write: the slot is already clear in the buffer then
        IK_CLEAR: begin
          slot_write = 1'b1;
          slot_value = {SCH_SLOTDATA_W{1'b0}};
          buf_write = !poisoned;
          post = 1'b1;
          ack_kind = AK_CLEAR;
        end
        // First pass of a revert: write the source line with the victim back
        // in its slot, but keep the buffer as it is, so that the step is
        // still whole in the buffer if this write fails. A poisoned source
        // is not reverted. Its slot is cleared instead, and the step stays
        // made as after a failed revert write.
        IK_REVERT_SRC: begin
          slot_write = 1'b1;
          slot_value = poisoned ? {SCH_SLOTDATA_W{1'b0}} : opa;
          buf_write = 1'b0;
          post = 1'b1;
          ack_kind = poisoned ? AK_STAY : AK_REVERT_SRC;
        end
        IK_RESTORE: begin
          slot_write = 1'b1;
          slot_pos = pos1;
          slot_value = opb;
          buf_write = !poisoned;
          post = 1'b1;
          ack_kind = AK_RESTORE;
        end
        // Second pass of a revert, once the source write is acknowledged:
        // the victim back into the buffer's source slot, which card memory
        // already holds, then the copy cleared and its line written
        IK_REVERT: begin
          if (!beat) begin
            slot_write = !poisoned;
            slot_value = opa;
            buf_write  = !poisoned;
          end else begin
            slot_write = 1'b1;
            slot_pos = pos1;
            slot_value = opb;
            buf_write = !poisoned;
            post = 1'b1;
            ack_kind = AK_REVERT;
          end
        end
        default: begin
        end
      endcase
    end else if (err != SCH_MEM_OK) begin
      buf_write = 1'b0;
      rsp = (op != SCH_UOP_WRBACK) && (last || (op == SCH_UOP_READ2) || (op == SCH_UOP_RD2));
      rsp_status = (err == SCH_MEM_POISON) ? SCH_FST_POISONED : SCH_FST_MEM_ERROR;
      release_move = (op == SCH_UOP_MOVE) && last;
    end else begin
      case (op)
        SCH_UOP_READ, SCH_UOP_RD1, SCH_UOP_READ2, SCH_UOP_RD2: begin
          rsp = 1'b1;
          rsp_status = poisoned ? SCH_FST_POISONED : SCH_FST_OK;
          rsp_data = line;
        end
        SCH_UOP_WRITE: begin
          if (full) begin
            base_line = wdata;
            buf_write = 1'b1;
            post = 1'b1;
            clear_poison = 1'b1;
          end else if (poisoned) begin
            rsp = 1'b1;
            rsp_status = SCH_FST_POISONED;
          end else begin
            base_line = merged;
            buf_write = 1'b1;
            post = 1'b1;
          end
          ack_data = {SCH_SLOTDATA_W{1'b0}};
        end
        SCH_UOP_CAS64, SCH_UOP_CAS128, SCH_UOP_CAS, SCH_UOP_FAA64, SCH_UOP_SWAP64,
        SCH_UOP_KCU, SCH_UOP_KCC: begin
          rsp_data[SCH_SLOTDATA_W-1:0] = ack_data;
          slot_value = (op == SCH_UOP_FAA64) ? {64'd0, sum} :
                       (op == SCH_UOP_KCC) ? {SCH_SLOTDATA_W{1'b0}} :
                       wide ? opb : {64'd0, opb[63:0]};
          if (poisoned) begin
            rsp = 1'b1;
            rsp_status = SCH_FST_POISONED;
          end else if ((op == SCH_UOP_FAA64) || (op == SCH_UOP_SWAP64) ||
                       (((op == SCH_UOP_KCU) || (op == SCH_UOP_KCC)) ? key_equal : slot_equal)) begin
            slot_write = 1'b1;
            buf_write = 1'b1;
            post = 1'b1;
          end else begin
            rsp = 1'b1;
            rsp_status = SCH_FST_CMP_FAIL;
          end
        end
        SCH_UOP_MOVE: begin
          ack_data = {SCH_SLOTDATA_W{1'b0}};
          if (pair && !beat) begin
            capture_src = 1'b1;
          end else if (poisoned || move_src_poisoned) begin
            rsp = 1'b1;
            rsp_status = SCH_FST_POISONED;
            release_move = 1'b1;
          end else if (!move_src_ok || !dest_empty) begin
            rsp = 1'b1;
            rsp_status = SCH_FST_CMP_FAIL;
            release_move = 1'b1;
          end else begin
            slot_write = 1'b1;
            slot_pos = pos1;
            slot_value = opa;
            buf_write = 1'b1;
            post = 1'b1;
            ack_kind = AK_COPY;
            move_alloc = 1'b1;
          end
        end
        // Post a poisoned line with no byte strobe, so that card memory
        // keeps what it holds and the line still leaves the buffer
        SCH_UOP_WRBACK: begin
          base_line = poisoned ? {SCH_DATA_W{1'b0}} : line;
          post = 1'b1;
          ack_kind = AK_WRBACK;
        end
        default: begin
          rsp = 1'b1;
          rsp_status = SCH_FST_BAD_REQUEST;
        end
      endcase
    end
  end

  assign poison_post = poisoned && post;
  assign new_line = slot_write ? slot_line : base_line;

endmodule
