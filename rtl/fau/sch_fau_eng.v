// Far-atomic unit engine front-end
module sch_fau_eng #(
    parameter integer ENG_RSP_BEATS = 128
) (
    clk,
    rst_n,
    sch_ctx_fau_req_valid,
    sch_fau_ctx_req_ready,
    sch_ctx_fau_req_op,
    sch_ctx_fau_req_tag,
    sch_ctx_fau_req_table,
    sch_ctx_fau_req_line0,
    sch_ctx_fau_req_line1,
    sch_ctx_fau_req_slot0,
    sch_ctx_fau_req_slot1,
    sch_ctx_fau_req_wide,
    sch_ctx_fau_req_cmp,
    sch_ctx_fau_req_new,
    sch_bfs_fau_req_valid,
    sch_fau_bfs_req_ready,
    sch_bfs_fau_req_op,
    sch_bfs_fau_req_tag,
    sch_bfs_fau_req_table,
    sch_bfs_fau_req_line0,
    sch_bfs_fau_req_line1,
    sch_bfs_fau_req_slot0,
    sch_bfs_fau_req_slot1,
    sch_bfs_fau_req_wide,
    sch_bfs_fau_req_cmp,
    sch_bfs_fau_req_new,
    sch_mov_fau_req_valid,
    sch_fau_mov_req_ready,
    sch_mov_fau_req_op,
    sch_mov_fau_req_tag,
    sch_mov_fau_req_table,
    sch_mov_fau_req_line0,
    sch_mov_fau_req_line1,
    sch_mov_fau_req_slot0,
    sch_mov_fau_req_slot1,
    sch_mov_fau_req_wide,
    sch_mov_fau_req_cmp,
    sch_mov_fau_req_new,
    sch_fau_ctx_rsp_valid,
    sch_ctx_fau_rsp_ready,
    sch_fau_ctx_rsp_tag,
    sch_fau_ctx_rsp_status,
    sch_fau_ctx_rsp_applied,
    sch_fau_ctx_rsp_last,
    sch_fau_ctx_rsp_data,
    sch_fau_cmp_rsp_valid,
    sch_cmp_fau_rsp_ready,
    sch_fau_cmp_rsp_tag,
    sch_fau_cmp_rsp_status,
    sch_fau_cmp_rsp_applied,
    sch_fau_cmp_rsp_last,
    sch_fau_cmp_rsp_data,
    sch_fau_bfs_rsp_valid,
    sch_bfs_fau_rsp_ready,
    sch_fau_bfs_rsp_tag,
    sch_fau_bfs_rsp_status,
    sch_fau_bfs_rsp_applied,
    sch_fau_bfs_rsp_last,
    sch_fau_bfs_rsp_data,
    sch_fau_mov_rsp_valid,
    sch_mov_fau_rsp_ready,
    sch_fau_mov_rsp_tag,
    sch_fau_mov_rsp_status,
    sch_fau_mov_rsp_applied,
    sch_fau_mov_rsp_last,
    sch_fau_mov_rsp_data,
    sch_fau_eng_ureq_valid,
    sch_fau_eng_ureq_src,
    sch_fau_eng_ureq_rid,
    sch_fau_eng_ureq_op,
    sch_fau_eng_ureq_line0,
    sch_fau_eng_ureq_line1,
    sch_fau_eng_ureq_pair,
    sch_fau_eng_ureq_off0,
    sch_fau_eng_ureq_off1,
    sch_fau_eng_ureq_wide,
    sch_fau_eng_ureq_opa,
    sch_fau_eng_ureq_opb,
    sch_fau_eng_ureq_wdata,
    sch_fau_eng_ureq_wstrb,
    sch_fau_eng_ureq_full,
    sch_fau_alloc_eng_ready,
    sch_fau_ursp_valid,
    sch_fau_ursp_src,
    sch_fau_ursp_rid,
    sch_fau_ursp_status,
    sch_fau_ursp_applied,
    sch_fau_ursp_last,
    sch_fau_ursp_data,
    sch_fau_eng_ursp_ready
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"

  localparam integer CLIENTS = 3;
  localparam integer RSP_DEPTH = ENG_RSP_BEATS;
  localparam integer RSP_ADDR_W = $clog2(ENG_RSP_BEATS);
  localparam integer RSP_COUNT_W = RSP_ADDR_W + 1;
  localparam integer ROOM_LIMIT = RSP_DEPTH - 2;
  localparam integer RSP_W = SCH_FAU_RID_W + SCH_FST_W + 2 + SCH_DATA_W;
  localparam integer REQ_W = SCH_EOP_W + SCH_ETAG_W + 2 * SCH_LINE_W + 2 * SCH_SLOT_IDX_W + 1 +
      2 * SCH_SLOTDATA_W + 1;

  input wire clk;
  input wire rst_n;

  input wire sch_ctx_fau_req_valid;
  output wire sch_fau_ctx_req_ready;
  input wire [SCH_EOP_W-1:0] sch_ctx_fau_req_op;
  input wire [SCH_ETAG_W-1:0] sch_ctx_fau_req_tag;
  input wire [SCH_TABLE_W-1:0] sch_ctx_fau_req_table;
  input wire [SCH_LINE_W-1:0] sch_ctx_fau_req_line0;
  input wire [SCH_LINE_W-1:0] sch_ctx_fau_req_line1;
  input wire [SCH_SLOT_IDX_W-1:0] sch_ctx_fau_req_slot0;
  input wire [SCH_SLOT_IDX_W-1:0] sch_ctx_fau_req_slot1;
  input wire sch_ctx_fau_req_wide;
  input wire [SCH_SLOTDATA_W-1:0] sch_ctx_fau_req_cmp;
  input wire [SCH_SLOTDATA_W-1:0] sch_ctx_fau_req_new;

  input wire sch_bfs_fau_req_valid;
  output wire sch_fau_bfs_req_ready;
  input wire [SCH_EOP_W-1:0] sch_bfs_fau_req_op;
  input wire [SCH_ETAG_W-1:0] sch_bfs_fau_req_tag;
  input wire [SCH_TABLE_W-1:0] sch_bfs_fau_req_table;
  input wire [SCH_LINE_W-1:0] sch_bfs_fau_req_line0;
  input wire [SCH_LINE_W-1:0] sch_bfs_fau_req_line1;
  input wire [SCH_SLOT_IDX_W-1:0] sch_bfs_fau_req_slot0;
  input wire [SCH_SLOT_IDX_W-1:0] sch_bfs_fau_req_slot1;
  input wire sch_bfs_fau_req_wide;
  input wire [SCH_SLOTDATA_W-1:0] sch_bfs_fau_req_cmp;
  input wire [SCH_SLOTDATA_W-1:0] sch_bfs_fau_req_new;

  input wire sch_mov_fau_req_valid;
  output wire sch_fau_mov_req_ready;
  input wire [SCH_EOP_W-1:0] sch_mov_fau_req_op;
  input wire [SCH_ETAG_W-1:0] sch_mov_fau_req_tag;
  input wire [SCH_TABLE_W-1:0] sch_mov_fau_req_table;
  input wire [SCH_LINE_W-1:0] sch_mov_fau_req_line0;
  input wire [SCH_LINE_W-1:0] sch_mov_fau_req_line1;
  input wire [SCH_SLOT_IDX_W-1:0] sch_mov_fau_req_slot0;
  input wire [SCH_SLOT_IDX_W-1:0] sch_mov_fau_req_slot1;
  input wire sch_mov_fau_req_wide;
  input wire [SCH_SLOTDATA_W-1:0] sch_mov_fau_req_cmp;
  input wire [SCH_SLOTDATA_W-1:0] sch_mov_fau_req_new;

  output wire sch_fau_ctx_rsp_valid;
  input wire sch_ctx_fau_rsp_ready;
  output wire [SCH_ETAG_W-1:0] sch_fau_ctx_rsp_tag;
  output wire [SCH_FST_W-1:0] sch_fau_ctx_rsp_status;
  output wire sch_fau_ctx_rsp_applied;
  output wire sch_fau_ctx_rsp_last;
  output wire [SCH_DATA_W-1:0] sch_fau_ctx_rsp_data;

  output wire sch_fau_cmp_rsp_valid;
  input wire sch_cmp_fau_rsp_ready;
  output wire [SCH_ETAG_W-1:0] sch_fau_cmp_rsp_tag;
  output wire [SCH_FST_W-1:0] sch_fau_cmp_rsp_status;
  output wire sch_fau_cmp_rsp_applied;
  output wire sch_fau_cmp_rsp_last;
  output wire [SCH_DATA_W-1:0] sch_fau_cmp_rsp_data;

  output wire sch_fau_bfs_rsp_valid;
  input wire sch_bfs_fau_rsp_ready;
  output wire [SCH_ETAG_W-1:0] sch_fau_bfs_rsp_tag;
  output wire [SCH_FST_W-1:0] sch_fau_bfs_rsp_status;
  output wire sch_fau_bfs_rsp_applied;
  output wire sch_fau_bfs_rsp_last;
  output wire [SCH_DATA_W-1:0] sch_fau_bfs_rsp_data;

  output wire sch_fau_mov_rsp_valid;
  input wire sch_mov_fau_rsp_ready;
  output wire [SCH_ETAG_W-1:0] sch_fau_mov_rsp_tag;
  output wire [SCH_FST_W-1:0] sch_fau_mov_rsp_status;
  output wire sch_fau_mov_rsp_applied;
  output wire sch_fau_mov_rsp_last;
  output wire [SCH_DATA_W-1:0] sch_fau_mov_rsp_data;

  output reg sch_fau_eng_ureq_valid;
  output wire [1:0] sch_fau_eng_ureq_src;
  output reg [SCH_FAU_RID_W-1:0] sch_fau_eng_ureq_rid;
  output reg [SCH_UOP_W-1:0] sch_fau_eng_ureq_op;
  output reg [SCH_LINE_W-1:0] sch_fau_eng_ureq_line0;
  output reg [SCH_LINE_W-1:0] sch_fau_eng_ureq_line1;
  output reg sch_fau_eng_ureq_pair;
  output reg [2:0] sch_fau_eng_ureq_off0;
  output reg [2:0] sch_fau_eng_ureq_off1;
  output reg sch_fau_eng_ureq_wide;
  output reg [SCH_SLOTDATA_W-1:0] sch_fau_eng_ureq_opa;
  output reg [SCH_SLOTDATA_W-1:0] sch_fau_eng_ureq_opb;
  output wire [SCH_DATA_W-1:0] sch_fau_eng_ureq_wdata;
  output wire [SCH_STRB_W-1:0] sch_fau_eng_ureq_wstrb;
  output wire sch_fau_eng_ureq_full;
  input wire sch_fau_alloc_eng_ready;

  input wire sch_fau_ursp_valid;
  input wire [1:0] sch_fau_ursp_src;
  input wire [SCH_FAU_RID_W-1:0] sch_fau_ursp_rid;
  input wire [SCH_FST_W-1:0] sch_fau_ursp_status;
  input wire sch_fau_ursp_applied;
  input wire sch_fau_ursp_last;
  input wire [SCH_DATA_W-1:0] sch_fau_ursp_data;
  output wire sch_fau_eng_ursp_ready;

  // Maintenance works on line ranges, so the table field is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire sch_fau_unused = ^{sch_ctx_fau_req_table, sch_bfs_fau_req_table, sch_mov_fau_req_table};
  /* verilator lint_on UNUSEDSIGNAL */

  integer c;

  // Hold every ready low until the cycle after reset ends
  reg sch_fau_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_live <= 1'b0;
    end else begin
      sch_fau_live <= 1'b1;
    end
  end

  // Gather the client ports
  wire [CLIENTS-1:0] sch_fau_in_valid;
  wire [  REQ_W-1:0] sch_fau_in_payload[0:CLIENTS-1];
  reg  [CLIENTS-1:0] sch_fau_in_ready;

  assign sch_fau_in_valid = {sch_mov_fau_req_valid, sch_bfs_fau_req_valid, sch_ctx_fau_req_valid};
  assign sch_fau_in_payload[SCH_ECL_CTX] = {
    sch_ctx_fau_req_op,
    sch_ctx_fau_req_tag,
    sch_ctx_fau_req_line0,
    sch_ctx_fau_req_line1,
    sch_ctx_fau_req_slot0,
    sch_ctx_fau_req_slot1,
    sch_ctx_fau_req_wide,
    sch_ctx_fau_req_cmp,
    sch_ctx_fau_req_new,
    sch_ctx_fau_req_line0 != sch_ctx_fau_req_line1
  };
  assign sch_fau_in_payload[SCH_ECL_BFS] = {
    sch_bfs_fau_req_op,
    sch_bfs_fau_req_tag,
    sch_bfs_fau_req_line0,
    sch_bfs_fau_req_line1,
    sch_bfs_fau_req_slot0,
    sch_bfs_fau_req_slot1,
    sch_bfs_fau_req_wide,
    sch_bfs_fau_req_cmp,
    sch_bfs_fau_req_new,
    sch_bfs_fau_req_line0 != sch_bfs_fau_req_line1
  };
  assign sch_fau_in_payload[SCH_ECL_MOV] = {
    sch_mov_fau_req_op,
    sch_mov_fau_req_tag,
    sch_mov_fau_req_line0,
    sch_mov_fau_req_line1,
    sch_mov_fau_req_slot0,
    sch_mov_fau_req_slot1,
    sch_mov_fau_req_wide,
    sch_mov_fau_req_cmp,
    sch_mov_fau_req_new,
    sch_mov_fau_req_line0 != sch_mov_fau_req_line1
  };
  assign sch_fau_ctx_req_ready = sch_fau_in_ready[SCH_ECL_CTX];
  assign sch_fau_bfs_req_ready = sch_fau_in_ready[SCH_ECL_BFS];
  assign sch_fau_mov_req_ready = sch_fau_in_ready[SCH_ECL_MOV];

  // Two-entry queue per client
  reg [REQ_W-1:0] sch_fau_q_mem[0:2*CLIENTS-1];
  reg [CLIENTS-1:0] sch_fau_q_wptr;
  reg [CLIENTS-1:0] sch_fau_q_rptr;
  reg [1:0] sch_fau_q_count[0:CLIENTS-1];
  reg [CLIENTS-1:0] sch_fau_q_push;
  reg [CLIENTS-1:0] sch_fau_q_pop;
  reg [CLIENTS-1:0] sch_fau_q_valid;

  always @(*) begin
    for (c = 0; c < CLIENTS; c = c + 1) begin
      sch_fau_in_ready[c] = sch_fau_live & (sch_fau_q_count[c] != 2'd2);
      sch_fau_q_push[c]   = sch_fau_in_valid[c] & sch_fau_in_ready[c];
      sch_fau_q_valid[c]  = (sch_fau_q_count[c] != 2'd0);
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < CLIENTS; c = c + 1) begin
      if (sch_fau_q_push[c]) begin
        sch_fau_q_mem[2*c+{31'd0, sch_fau_q_wptr[c]}] <= sch_fau_in_payload[c];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_q_wptr <= {CLIENTS{1'b0}};
      sch_fau_q_rptr <= {CLIENTS{1'b0}};
      for (c = 0; c < CLIENTS; c = c + 1) begin
        sch_fau_q_count[c] <= 2'd0;
      end
    end else begin
      for (c = 0; c < CLIENTS; c = c + 1) begin
        if (sch_fau_q_push[c]) begin
          sch_fau_q_wptr[c] <= ~sch_fau_q_wptr[c];
        end
        if (sch_fau_q_pop[c]) begin
          sch_fau_q_rptr[c] <= ~sch_fau_q_rptr[c];
        end
        sch_fau_q_count[c] <= sch_fau_q_count[c] + {1'b0, sch_fau_q_push[c]} -
            {1'b0, sch_fau_q_pop[c]};
      end
    end
  end

  // Round robin over the queue heads
  reg [1:0] sch_fau_last_grant;
  reg [1:0] sch_fau_grant;
  wire sch_fau_ureq_free;
  wire sch_fau_issue;
  reg sch_fau_rsp_room;

  always @(*) begin
    case (sch_fau_last_grant)
      SCH_ECL_CTX:
      sch_fau_grant = sch_fau_q_valid[SCH_ECL_BFS] ? SCH_ECL_BFS :
          sch_fau_q_valid[SCH_ECL_MOV] ? SCH_ECL_MOV : SCH_ECL_CTX;
      SCH_ECL_BFS:
      sch_fau_grant = sch_fau_q_valid[SCH_ECL_MOV] ? SCH_ECL_MOV :
          sch_fau_q_valid[SCH_ECL_CTX] ? SCH_ECL_CTX : SCH_ECL_BFS;
      default:
      sch_fau_grant = sch_fau_q_valid[SCH_ECL_CTX] ? SCH_ECL_CTX :
          sch_fau_q_valid[SCH_ECL_BFS] ? SCH_ECL_BFS : SCH_ECL_MOV;
    endcase
  end

  assign sch_fau_ureq_free = ~sch_fau_eng_ureq_valid | sch_fau_alloc_eng_ready;
  assign sch_fau_issue = sch_fau_ureq_free & sch_fau_rsp_room & (|sch_fau_q_valid);

  always @(*) begin
    for (c = 0; c < CLIENTS; c = c + 1) begin
      sch_fau_q_pop[c] = sch_fau_issue & (sch_fau_grant == c[1:0]);
    end
  end

  // Decode the granted head
  reg [REQ_W-1:0] sch_fau_head;
  wire [SCH_EOP_W-1:0] sch_fau_head_op;
  wire [SCH_ETAG_W-1:0] sch_fau_head_tag;
  wire [SCH_LINE_W-1:0] sch_fau_head_line0;
  wire [SCH_LINE_W-1:0] sch_fau_head_line1;
  wire [SCH_SLOT_IDX_W-1:0] sch_fau_head_slot0;
  wire [SCH_SLOT_IDX_W-1:0] sch_fau_head_slot1;
  wire sch_fau_head_wide;
  wire [SCH_SLOTDATA_W-1:0] sch_fau_head_cmp;
  wire [SCH_SLOTDATA_W-1:0] sch_fau_head_new;
  wire sch_fau_head_distinct;
  wire sch_fau_head_two_line;
  reg [SCH_UOP_W-1:0] sch_fau_head_uop;

  always @(*) begin
    case (sch_fau_grant)
      SCH_ECL_CTX: sch_fau_head = sch_fau_q_mem[{2'd0, sch_fau_q_rptr[SCH_ECL_CTX]}];
      SCH_ECL_BFS: sch_fau_head = sch_fau_q_mem[{2'd1, sch_fau_q_rptr[SCH_ECL_BFS]}];
      default: sch_fau_head = sch_fau_q_mem[{2'd2, sch_fau_q_rptr[SCH_ECL_MOV]}];
    endcase
  end

  assign {sch_fau_head_op, sch_fau_head_tag, sch_fau_head_line0, sch_fau_head_line1,
          sch_fau_head_slot0, sch_fau_head_slot1, sch_fau_head_wide, sch_fau_head_cmp,
          sch_fau_head_new, sch_fau_head_distinct} = sch_fau_head;
  assign sch_fau_head_two_line = (sch_fau_head_op == SCH_EOP_RD2) |
      (sch_fau_head_op == SCH_EOP_MOVE);

  always @(*) begin
    case (sch_fau_head_op)
      SCH_EOP_RD2: sch_fau_head_uop = SCH_UOP_RD2;
      SCH_EOP_CAS: sch_fau_head_uop = SCH_UOP_CAS;
      SCH_EOP_KCU: sch_fau_head_uop = SCH_UOP_KCU;
      SCH_EOP_KCC: sch_fau_head_uop = SCH_UOP_KCC;
      SCH_EOP_MOVE: sch_fau_head_uop = SCH_UOP_MOVE;
      default: sch_fau_head_uop = SCH_UOP_RD1;
    endcase
  end

  // Unified request register
  assign sch_fau_eng_ureq_src   = SCH_FAU_SRC_ENG;
  assign sch_fau_eng_ureq_wdata = {SCH_DATA_W{1'b0}};
  assign sch_fau_eng_ureq_wstrb = {SCH_STRB_W{1'b0}};
  assign sch_fau_eng_ureq_full  = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_eng_ureq_valid <= 1'b0;
      sch_fau_last_grant <= SCH_ECL_MOV;
    end else if (sch_fau_issue) begin
      sch_fau_eng_ureq_valid <= 1'b1;
      sch_fau_last_grant <= sch_fau_grant;
    end else if (sch_fau_alloc_eng_ready) begin
      sch_fau_eng_ureq_valid <= 1'b0;
    end
  end

  // Single-line opcodes carry line0 in both line fields
  always @(posedge clk) begin
    if (sch_fau_issue) begin
      sch_fau_eng_ureq_rid <= {sch_fau_grant, sch_fau_head_tag};
      sch_fau_eng_ureq_op <= sch_fau_head_uop;
      sch_fau_eng_ureq_line0 <= sch_fau_head_line0;
      sch_fau_eng_ureq_line1 <= sch_fau_head_two_line ? sch_fau_head_line1 : sch_fau_head_line0;
      sch_fau_eng_ureq_pair <= sch_fau_head_two_line & sch_fau_head_distinct;
      sch_fau_eng_ureq_off0 <= sch_fau_head_slot0;
      sch_fau_eng_ureq_off1 <= sch_fau_head_slot1;
      sch_fau_eng_ureq_wide <= sch_fau_head_wide;
      sch_fau_eng_ureq_opa <= sch_fau_head_cmp;
      sch_fau_eng_ureq_opb <= sch_fau_head_new;
    end
  end

  // Remember which context tags are reads, answered on the compare port
  reg [(1<<SCH_ETAG_W)-1:0] sch_fau_ctx_read;
  wire sch_fau_ctx_issue;

  assign sch_fau_ctx_issue = sch_fau_issue & (sch_fau_grant == SCH_ECL_CTX);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_ctx_read <= {(1 << SCH_ETAG_W) {1'b0}};
    end else if (sch_fau_ctx_issue) begin
      sch_fau_ctx_read[sch_fau_head_tag] <= (sch_fau_head_op == SCH_EOP_RD1) |
          (sch_fau_head_op == SCH_EOP_RD2);
    end
  end

  // Response register shared by the four ports
  localparam integer DEST_CTX = 0;
  localparam integer DEST_CMP = 1;
  localparam integer DEST_BFS = 2;
  localparam integer DEST_MOV = 3;

  reg [3:0] sch_fau_out_valid;
  reg [SCH_ETAG_W-1:0] sch_fau_out_tag;
  reg [SCH_FST_W-1:0] sch_fau_out_status;
  reg sch_fau_out_applied;
  reg sch_fau_out_last;
  reg [SCH_DATA_W-1:0] sch_fau_out_data;
  reg [3:0] sch_fau_rsp_dest;
  wire [3:0] sch_fau_dest_ready;
  wire sch_fau_out_free;
  wire sch_fau_rsp_take;
  wire [1:0] sch_fau_rsp_client;
  wire [SCH_ETAG_W-1:0] sch_fau_rsp_tag;

  assign sch_fau_dest_ready = {
    sch_mov_fau_rsp_ready, sch_bfs_fau_rsp_ready, sch_cmp_fau_rsp_ready, sch_ctx_fau_rsp_ready
  };
  assign sch_fau_out_free = ~|(sch_fau_out_valid & ~sch_fau_dest_ready);

  // Response buffer. Every request reserves two beats when it is issued, so
  // the datapath is never held up by a client. A client that waits for its own
  // next request to be accepted would otherwise deadlock against a request
  // that waits for ways pinned by the responses it holds back.
  reg [RSP_ADDR_W:0] sch_fau_rb_wr;
  reg [RSP_ADDR_W:0] sch_fau_rb_rd;
  reg [RSP_ADDR_W:0] sch_fau_rb_level;

  // Drive the macro addresses from copies of the pointers. Every macro of the
  // buffer loads its address pins, so the increments and compares read the
  // pointers themselves, and the copies are kept because synthesis would
  // otherwise join equal registers.
  (* keep *) reg [RSP_ADDR_W-1:0] sch_fau_rb_waddr;
  (* keep *) reg [RSP_ADDR_W-1:0] sch_fau_rb_raddr;
  reg sch_fau_rb_pend;
  reg [1:0] sch_fau_sk_count;
  reg sch_fau_sk_head;
  reg [RSP_W-1:0] sch_fau_sk_mem[0:1];
  reg [RSP_COUNT_W:0] sch_fau_rsp_used;
  wire [RSP_W-1:0] sch_fau_rb_rdata;
  wire [RSP_W-1:0] sch_fau_rsp_word;
  wire [RSP_W-1:0] sch_fau_sk_word;
  wire sch_fau_rb_empty;
  wire [RSP_ADDR_W:0] sch_fau_rb_wr_next = sch_fau_rb_wr + 1'b1;
  wire [RSP_ADDR_W:0] sch_fau_rb_rd_next = sch_fau_rb_rd + 1'b1;
  wire sch_fau_rsp_push;
  wire sch_fau_rsp_direct;
  wire sch_fau_rb_push;
  wire sch_fau_rb_pop;
  wire sch_fau_sk_pop;
  wire sch_fau_sk_push;
  wire [SCH_FAU_RID_W-1:0] sch_fau_sk_rid;
  wire [SCH_FST_W-1:0] sch_fau_sk_status;
  wire sch_fau_sk_applied;
  wire sch_fau_sk_last;
  wire [SCH_DATA_W-1:0] sch_fau_sk_data;
  wire [RSP_COUNT_W:0] sch_fau_used_keep;
  wire [RSP_COUNT_W:0] sch_fau_used_up;

  assign sch_fau_eng_ursp_ready = sch_fau_live;
  assign sch_fau_rsp_push = sch_fau_ursp_valid & sch_fau_live &
      (sch_fau_ursp_src == SCH_FAU_SRC_ENG);
  assign sch_fau_rsp_word = {
    sch_fau_ursp_rid,
    sch_fau_ursp_status,
    sch_fau_ursp_applied,
    sch_fau_ursp_last,
    sch_fau_ursp_data
  };

  // Judge the buffer by a level count of its own. The pointers drive the
  // address pins of every macro, so a compare on them would sit behind that
  // load in the write enable path.
  assign sch_fau_rb_empty = (sch_fau_rb_level == {(RSP_ADDR_W + 1) {1'b0}});

  // Two-entry skid in front of the output register
  assign sch_fau_sk_pop = (sch_fau_sk_count != 2'd0) & sch_fau_out_free;
  wire [1:0] sch_fau_sk_left = sch_fau_sk_count - {1'b0, sch_fau_sk_pop};
  wire sch_fau_sk_slot = sch_fau_sk_head ^ sch_fau_sk_pop ^ (sch_fau_sk_left == 2'd1);
  assign sch_fau_rsp_direct = sch_fau_rsp_push & sch_fau_rb_empty & !sch_fau_rb_pend &
      (sch_fau_sk_left != 2'd2);
  assign sch_fau_rb_push = sch_fau_rsp_push & !sch_fau_rsp_direct;
  assign sch_fau_rb_pop = !sch_fau_rb_empty &
      (({1'b0, sch_fau_sk_count} - {2'd0, sch_fau_sk_pop} + {2'd0, sch_fau_rb_pend}) < 3'd2);
  assign sch_fau_sk_push = sch_fau_rsp_direct | sch_fau_rb_pend;

  sch_ram_1r1w #(
      .DEPTH(RSP_DEPTH),
      .WIDTH(RSP_W)
  ) u_rsp_buffer (
      .clk  (clk),
      .ren  (sch_fau_rb_pop),
      .raddr(sch_fau_rb_raddr),
      .rdata(sch_fau_rb_rdata),
      .wen  (sch_fau_rb_push),
      .waddr(sch_fau_rb_waddr),
      .wdata(sch_fau_rsp_word)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_rb_wr <= {(RSP_ADDR_W + 1) {1'b0}};
      sch_fau_rb_rd <= {(RSP_ADDR_W + 1) {1'b0}};
      sch_fau_rb_level <= {(RSP_ADDR_W + 1) {1'b0}};
      sch_fau_rb_waddr <= {RSP_ADDR_W{1'b0}};
      sch_fau_rb_raddr <= {RSP_ADDR_W{1'b0}};
      sch_fau_rb_pend <= 1'b0;
      sch_fau_sk_count <= 2'd0;
      sch_fau_sk_head <= 1'b0;
    end else begin
      if (sch_fau_rb_push) begin
        sch_fau_rb_wr <= sch_fau_rb_wr_next;
        sch_fau_rb_waddr <= sch_fau_rb_wr_next[RSP_ADDR_W-1:0];
      end
      if (sch_fau_rb_pop) begin
        sch_fau_rb_rd <= sch_fau_rb_rd_next;
        sch_fau_rb_raddr <= sch_fau_rb_rd_next[RSP_ADDR_W-1:0];
      end
      if (sch_fau_rb_push != sch_fau_rb_pop) begin
        sch_fau_rb_level <= sch_fau_rb_pop ? sch_fau_rb_level - 1'b1 : sch_fau_rb_level + 1'b1;
      end
      sch_fau_rb_pend  <= sch_fau_rb_pop;
      sch_fau_sk_count <= sch_fau_sk_count + {1'b0, sch_fau_sk_push} - {1'b0, sch_fau_sk_pop};
      if (sch_fau_sk_pop) begin
        sch_fau_sk_head <= ~sch_fau_sk_head;
      end
    end
  end

  // Count held and reserved beats in one register. A held beat counts one, an
  // open request two, and the first beat of a two-beat answer is in both. The
  // room flag is settled for either outcome of the issue, so the issue only
  // picks one and the buffer pointers stay off the request side.
  assign sch_fau_used_keep = sch_fau_rsp_used + {{RSP_COUNT_W{1'b0}}, sch_fau_rsp_push} -
      {{RSP_COUNT_W{1'b0}}, sch_fau_sk_pop} -
      {{(RSP_COUNT_W - 1) {1'b0}}, sch_fau_rsp_push & sch_fau_ursp_last, 1'b0};
  assign sch_fau_used_up = sch_fau_used_keep + {{(RSP_COUNT_W - 1) {1'b0}}, 2'd2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_rsp_used <= {(RSP_COUNT_W + 1) {1'b0}};
      sch_fau_rsp_room <= 1'b1;
    end else if (sch_fau_issue) begin
      sch_fau_rsp_used <= sch_fau_used_up;
      sch_fau_rsp_room <= (sch_fau_used_up <= ROOM_LIMIT[RSP_COUNT_W:0]);
    end else begin
      sch_fau_rsp_used <= sch_fau_used_keep;
      sch_fau_rsp_room <= (sch_fau_used_keep <= ROOM_LIMIT[RSP_COUNT_W:0]);
    end
  end

  // Skid payloads need no reset
  always @(posedge clk) begin
    if (sch_fau_sk_push) begin
      sch_fau_sk_mem[sch_fau_sk_slot] <= sch_fau_rb_pend ? sch_fau_rb_rdata : sch_fau_rsp_word;
    end
  end

  assign sch_fau_sk_word = sch_fau_sk_mem[sch_fau_sk_head];
  assign {sch_fau_sk_rid, sch_fau_sk_status, sch_fau_sk_applied, sch_fau_sk_last,
          sch_fau_sk_data} = sch_fau_sk_word;
  assign sch_fau_rsp_take = sch_fau_sk_pop;
  assign sch_fau_rsp_client = sch_fau_sk_rid[SCH_FAU_RID_W-1:SCH_ETAG_W];
  assign sch_fau_rsp_tag = sch_fau_sk_rid[SCH_ETAG_W-1:0];

  always @(*) begin
    sch_fau_rsp_dest = 4'd0;
    case (sch_fau_rsp_client)
      SCH_ECL_CTX: begin
        if (sch_fau_ctx_read[sch_fau_rsp_tag]) begin
          sch_fau_rsp_dest[DEST_CMP] = 1'b1;
        end else begin
          sch_fau_rsp_dest[DEST_CTX] = 1'b1;
        end
      end
      SCH_ECL_BFS: sch_fau_rsp_dest[DEST_BFS] = 1'b1;
      default: sch_fau_rsp_dest[DEST_MOV] = 1'b1;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_out_valid <= 4'd0;
    end else if (sch_fau_rsp_take) begin
      sch_fau_out_valid <= sch_fau_rsp_dest;
    end else if (sch_fau_out_free) begin
      sch_fau_out_valid <= 4'd0;
    end
  end

  always @(posedge clk) begin
    if (sch_fau_rsp_take) begin
      sch_fau_out_tag <= sch_fau_rsp_tag;
      sch_fau_out_status <= sch_fau_sk_status;
      sch_fau_out_applied <= sch_fau_sk_applied;
      sch_fau_out_last <= sch_fau_sk_last;
      sch_fau_out_data <= sch_fau_sk_data;
    end
  end

  assign sch_fau_ctx_rsp_valid = sch_fau_out_valid[DEST_CTX];
  assign sch_fau_ctx_rsp_tag = sch_fau_out_tag;
  assign sch_fau_ctx_rsp_status = sch_fau_out_status;
  assign sch_fau_ctx_rsp_applied = sch_fau_out_applied;
  assign sch_fau_ctx_rsp_last = sch_fau_out_last;
  assign sch_fau_ctx_rsp_data = sch_fau_out_data;

  assign sch_fau_cmp_rsp_valid = sch_fau_out_valid[DEST_CMP];
  assign sch_fau_cmp_rsp_tag = sch_fau_out_tag;
  assign sch_fau_cmp_rsp_status = sch_fau_out_status;
  assign sch_fau_cmp_rsp_applied = sch_fau_out_applied;
  assign sch_fau_cmp_rsp_last = sch_fau_out_last;
  assign sch_fau_cmp_rsp_data = sch_fau_out_data;

  assign sch_fau_bfs_rsp_valid = sch_fau_out_valid[DEST_BFS];
  assign sch_fau_bfs_rsp_tag = sch_fau_out_tag;
  assign sch_fau_bfs_rsp_status = sch_fau_out_status;
  assign sch_fau_bfs_rsp_applied = sch_fau_out_applied;
  assign sch_fau_bfs_rsp_last = sch_fau_out_last;
  assign sch_fau_bfs_rsp_data = sch_fau_out_data;

  assign sch_fau_mov_rsp_valid = sch_fau_out_valid[DEST_MOV];
  assign sch_fau_mov_rsp_tag = sch_fau_out_tag;
  assign sch_fau_mov_rsp_status = sch_fau_out_status;
  assign sch_fau_mov_rsp_applied = sch_fau_out_applied;
  assign sch_fau_mov_rsp_last = sch_fau_out_last;
  assign sch_fau_mov_rsp_data = sch_fau_out_data;

endmodule
