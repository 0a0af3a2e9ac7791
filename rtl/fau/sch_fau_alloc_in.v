// Far-atomic unit allocation intake
module sch_fau_alloc_in #(
    parameter integer LINES    = 256,
    parameter integer SET_WAYS = 8,
    parameter integer RIDS     = 160
) (
    clk,
    rst_n,
    sch_fau_host_ureq_valid,
    sch_fau_host_ureq_src,
    sch_fau_host_ureq_rid,
    sch_fau_host_ureq_op,
    sch_fau_host_ureq_line0,
    sch_fau_host_ureq_line1,
    sch_fau_host_ureq_pair,
    sch_fau_host_ureq_off0,
    sch_fau_host_ureq_off1,
    sch_fau_host_ureq_wide,
    sch_fau_host_ureq_opa,
    sch_fau_host_ureq_opb,
    sch_fau_host_ureq_wdata,
    sch_fau_host_ureq_wstrb,
    sch_fau_host_ureq_full,
    sch_fau_alloc_host_ready,
    sch_fau_far_ureq_valid,
    sch_fau_far_ureq_src,
    sch_fau_far_ureq_rid,
    sch_fau_far_ureq_op,
    sch_fau_far_ureq_line0,
    sch_fau_far_ureq_line1,
    sch_fau_far_ureq_pair,
    sch_fau_far_ureq_off0,
    sch_fau_far_ureq_off1,
    sch_fau_far_ureq_wide,
    sch_fau_far_ureq_opa,
    sch_fau_far_ureq_opb,
    sch_fau_far_ureq_wdata,
    sch_fau_far_ureq_wstrb,
    sch_fau_far_ureq_full,
    sch_fau_alloc_far_ready,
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
    sch_fau_sched_rs_ren,
    sch_fau_sched_rs_rqid,
    sch_fau_alloc_rs_src,
    sch_fau_alloc_rs_rid,
    sch_fau_alloc_rs_op,
    sch_fau_alloc_rs_line0,
    sch_fau_alloc_rs_line1,
    sch_fau_alloc_rs_pair,
    sch_fau_alloc_rs_off0,
    sch_fau_alloc_rs_off1,
    sch_fau_alloc_rs_wide,
    sch_fau_alloc_rs_opa,
    sch_fau_alloc_rs_opb,
    sch_fau_alloc_rs_wdata,
    sch_fau_alloc_rs_wstrb,
    sch_fau_sched_rqfree0_valid,
    sch_fau_sched_rqfree0_rqid,
    sch_fau_sched_rqfree1_valid,
    sch_fau_sched_rqfree1_rqid,
    sch_fau_maint_sweep_valid,
    sch_fau_maint_sweep_set,
    sch_fau_maint_sweep_base,
    sch_fau_maint_sweep_mask,
    sch_fau_alloc_sweep_ready,
    sch_fau_a2_fail,
    sch_fau_a2_commit,
    sch_fau_a2_src,
    sch_fau_a2_slot,
    sch_fau_a1_valid,
    sch_fau_a1_sweep,
    sch_fau_a1_src,
    sch_fau_a1_slot,
    sch_fau_a1_rqid,
    sch_fau_a1_op,
    sch_fau_a1_line0,
    sch_fau_a1_line1,
    sch_fau_a1_pair,
    sch_fau_a1_full,
    sch_fau_a1_host,
    sch_fau_a1_mask,
    sch_fau_a1_kill,
    sch_fau_accept_fire,
    sch_fau_accept_slot
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"

  localparam integer SET_W = $clog2(LINES / SET_WAYS);
  localparam integer RQID_W = $clog2(RIDS);
  localparam integer SOURCES = 3;
  localparam integer SLOT_DEPTH = 4;
  localparam integer RING_SOURCES = 2;
  localparam integer SOURCE_SLOTS = RING_SOURCES * SLOT_DEPTH;
  localparam integer ENG_SLOT_W = 3;
  localparam integer SLOT_W = 2;
  localparam integer FREE_W = $clog2(RIDS + 1);
  localparam integer SWEEP_WAIT_MAX = 7;
  localparam integer STORE_W = 2 + SCH_FAU_RID_W + SCH_UOP_W + 2 * SCH_LINE_W + 1 + 3 + 3 + 1 +
      2 * SCH_SLOTDATA_W + SCH_DATA_W + SCH_STRB_W;

  input wire clk;
  input wire rst_n;

  // Unified requests
  input wire sch_fau_host_ureq_valid;
  input wire [1:0] sch_fau_host_ureq_src;
  input wire [SCH_FAU_RID_W-1:0] sch_fau_host_ureq_rid;
  input wire [SCH_UOP_W-1:0] sch_fau_host_ureq_op;
  input wire [SCH_LINE_W-1:0] sch_fau_host_ureq_line0;
  input wire [SCH_LINE_W-1:0] sch_fau_host_ureq_line1;
  input wire sch_fau_host_ureq_pair;
  input wire [2:0] sch_fau_host_ureq_off0;
  input wire [2:0] sch_fau_host_ureq_off1;
  input wire sch_fau_host_ureq_wide;
  input wire [SCH_SLOTDATA_W-1:0] sch_fau_host_ureq_opa;
  input wire [SCH_SLOTDATA_W-1:0] sch_fau_host_ureq_opb;
  input wire [SCH_DATA_W-1:0] sch_fau_host_ureq_wdata;
  input wire [SCH_STRB_W-1:0] sch_fau_host_ureq_wstrb;
  input wire sch_fau_host_ureq_full;
  output wire sch_fau_alloc_host_ready;

  input wire sch_fau_far_ureq_valid;
  input wire [1:0] sch_fau_far_ureq_src;
  input wire [SCH_FAU_RID_W-1:0] sch_fau_far_ureq_rid;
  input wire [SCH_UOP_W-1:0] sch_fau_far_ureq_op;
  input wire [SCH_LINE_W-1:0] sch_fau_far_ureq_line0;
  input wire [SCH_LINE_W-1:0] sch_fau_far_ureq_line1;
  input wire sch_fau_far_ureq_pair;
  input wire [2:0] sch_fau_far_ureq_off0;
  input wire [2:0] sch_fau_far_ureq_off1;
  input wire sch_fau_far_ureq_wide;
  input wire [SCH_SLOTDATA_W-1:0] sch_fau_far_ureq_opa;
  input wire [SCH_SLOTDATA_W-1:0] sch_fau_far_ureq_opb;
  input wire [SCH_DATA_W-1:0] sch_fau_far_ureq_wdata;
  input wire [SCH_STRB_W-1:0] sch_fau_far_ureq_wstrb;
  input wire sch_fau_far_ureq_full;
  output wire sch_fau_alloc_far_ready;

  input wire sch_fau_eng_ureq_valid;
  input wire [1:0] sch_fau_eng_ureq_src;
  input wire [SCH_FAU_RID_W-1:0] sch_fau_eng_ureq_rid;
  input wire [SCH_UOP_W-1:0] sch_fau_eng_ureq_op;
  input wire [SCH_LINE_W-1:0] sch_fau_eng_ureq_line0;
  input wire [SCH_LINE_W-1:0] sch_fau_eng_ureq_line1;
  input wire sch_fau_eng_ureq_pair;
  input wire [2:0] sch_fau_eng_ureq_off0;
  input wire [2:0] sch_fau_eng_ureq_off1;
  input wire sch_fau_eng_ureq_wide;
  input wire [SCH_SLOTDATA_W-1:0] sch_fau_eng_ureq_opa;
  input wire [SCH_SLOTDATA_W-1:0] sch_fau_eng_ureq_opb;
  input wire [SCH_DATA_W-1:0] sch_fau_eng_ureq_wdata;
  input wire [SCH_STRB_W-1:0] sch_fau_eng_ureq_wstrb;
  input wire sch_fau_eng_ureq_full;
  output wire sch_fau_alloc_eng_ready;

  // Request store read port
  input wire sch_fau_sched_rs_ren;
  input wire [RQID_W-1:0] sch_fau_sched_rs_rqid;
  output wire [1:0] sch_fau_alloc_rs_src;
  output wire [SCH_FAU_RID_W-1:0] sch_fau_alloc_rs_rid;
  output wire [SCH_UOP_W-1:0] sch_fau_alloc_rs_op;
  output wire [SCH_LINE_W-1:0] sch_fau_alloc_rs_line0;
  output wire [SCH_LINE_W-1:0] sch_fau_alloc_rs_line1;
  output wire sch_fau_alloc_rs_pair;
  output wire [2:0] sch_fau_alloc_rs_off0;
  output wire [2:0] sch_fau_alloc_rs_off1;
  output wire sch_fau_alloc_rs_wide;
  output wire [SCH_SLOTDATA_W-1:0] sch_fau_alloc_rs_opa;
  output wire [SCH_SLOTDATA_W-1:0] sch_fau_alloc_rs_opb;
  output wire [SCH_DATA_W-1:0] sch_fau_alloc_rs_wdata;
  output wire [SCH_STRB_W-1:0] sch_fau_alloc_rs_wstrb;

  // Request ids returned by the scheduler
  input wire sch_fau_sched_rqfree0_valid;
  input wire [RQID_W-1:0] sch_fau_sched_rqfree0_rqid;
  input wire sch_fau_sched_rqfree1_valid;
  input wire [RQID_W-1:0] sch_fau_sched_rqfree1_rqid;

  // Maintenance sweep
  input wire sch_fau_maint_sweep_valid;
  input wire [SET_W-1:0] sch_fau_maint_sweep_set;
  input wire [SCH_LINE_W-1:0] sch_fau_maint_sweep_base;
  input wire [SCH_LINE_W-1:0] sch_fau_maint_sweep_mask;
  output wire sch_fau_alloc_sweep_ready;

  // Commit outcome of the request in the second lookup stage
  input wire sch_fau_a2_fail;
  input wire sch_fau_a2_commit;
  input wire [1:0] sch_fau_a2_src;
  input wire [ENG_SLOT_W-1:0] sch_fau_a2_slot;

  // Request picked for the tag lookup
  output reg sch_fau_a1_valid;
  output reg sch_fau_a1_sweep;
  output reg [1:0] sch_fau_a1_src;
  output reg [ENG_SLOT_W-1:0] sch_fau_a1_slot;
  output reg [RQID_W-1:0] sch_fau_a1_rqid;
  output reg [SCH_UOP_W-1:0] sch_fau_a1_op;
  output reg [SCH_LINE_W-1:0] sch_fau_a1_line0;
  output reg [SCH_LINE_W-1:0] sch_fau_a1_line1;
  output reg sch_fau_a1_pair;
  output reg sch_fau_a1_full;
  output reg sch_fau_a1_host;
  output reg [SCH_LINE_W-1:0] sch_fau_a1_mask;
  output wire sch_fau_a1_kill;

  // Request accepted into a waiting slot
  output wire sch_fau_accept_fire;
  output wire [SCH_FAU_WAIT_SLOT_W-1:0] sch_fau_accept_slot;

  integer k;

  // Source after base by step, modulo three
  function [1:0] next_source;
    input [1:0] base;
    input [1:0] step;
    reg [2:0] total;
    begin
      total = {1'b0, base} + {1'b0, step};
      next_source = (total >= 3'd3) ? (total[1:0] - 2'd3) : total[1:0];
    end
  endfunction

  wire a2_eng = sch_fau_a2_src == SCH_FAU_SRC_ENG;

  // Source requests as packed words
  wire [SOURCES-1:0] src_valid = {
    sch_fau_eng_ureq_valid, sch_fau_far_ureq_valid, sch_fau_host_ureq_valid
  };
  wire [STORE_W:0] host_word = {
    sch_fau_host_ureq_full,
    sch_fau_host_ureq_src,
    sch_fau_host_ureq_rid,
    sch_fau_host_ureq_op,
    sch_fau_host_ureq_line0,
    sch_fau_host_ureq_line1,
    sch_fau_host_ureq_pair,
    sch_fau_host_ureq_off0,
    sch_fau_host_ureq_off1,
    sch_fau_host_ureq_wide,
    sch_fau_host_ureq_opa,
    sch_fau_host_ureq_opb,
    sch_fau_host_ureq_wdata,
    sch_fau_host_ureq_wstrb
  };
  wire [STORE_W:0] far_word = {
    sch_fau_far_ureq_full,
    sch_fau_far_ureq_src,
    sch_fau_far_ureq_rid,
    sch_fau_far_ureq_op,
    sch_fau_far_ureq_line0,
    sch_fau_far_ureq_line1,
    sch_fau_far_ureq_pair,
    sch_fau_far_ureq_off0,
    sch_fau_far_ureq_off1,
    sch_fau_far_ureq_wide,
    sch_fau_far_ureq_opa,
    sch_fau_far_ureq_opb,
    sch_fau_far_ureq_wdata,
    sch_fau_far_ureq_wstrb
  };
  wire [STORE_W:0] eng_word = {
    sch_fau_eng_ureq_full,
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
    sch_fau_eng_ureq_wstrb
  };

  // Request id free list
  // The list is a ring of RIDS entries, which need not be a power of two, so
  // its pointers wrap by compare and the fill level is a counter of its own.
  reg [RQID_W-1:0] free_list[0:RIDS-1];
  reg [RQID_W-1:0] free_rd;
  reg [RQID_W-1:0] free_wr;
  reg [RQID_W-1:0] free_head;
  reg [FREE_W-1:0] free_count;
  wire free_any;

  function [RQID_W-1:0] free_next;
    input [RQID_W-1:0] index;
    begin
      if (index == RIDS[RQID_W-1:0] - 1'b1) begin
        free_next = {RQID_W{1'b0}};
      end else begin
        free_next = index + 1'b1;
      end
    end
  endfunction

  assign free_any = free_count != {FREE_W{1'b0}};

  // Host and far control slots, committed in order
  reg [RQID_W-1:0] slot_rqid[0:SOURCE_SLOTS-1];
  reg [SCH_UOP_W-1:0] slot_op[0:SOURCE_SLOTS-1];
  reg [SCH_LINE_W-1:0] slot_line0[0:SOURCE_SLOTS-1];
  reg [SCH_LINE_W-1:0] slot_line1[0:SOURCE_SLOTS-1];
  reg [SOURCE_SLOTS-1:0] slot_pair;
  reg [SOURCE_SLOTS-1:0] slot_full;
  reg [SOURCE_SLOTS-1:0] slot_host;
  reg [SLOT_W:0] slot_wr[0:RING_SOURCES-1];
  reg [SLOT_W:0] slot_head[0:RING_SOURCES-1];
  reg [SLOT_W:0] slot_issue[0:RING_SOURCES-1];


  // Accept stage arbitration
  reg running;
  reg [1:0] accept_last;
  reg [SOURCES-1:0] accept_grant;
  reg [1:0] accept_src;
  reg [1:0] rr_index;
  wire [3:0] accept_ok;

  // Engine request pool
  wire pool_full;
  wire [ENG_SLOT_W-1:0] eng_free_slot;
  wire pool_ready;
  wire [ENG_SLOT_W-1:0] eng_pick_slot;
  wire [RQID_W-1:0] pool_pick_rqid;
  wire [SCH_UOP_W-1:0] pool_pick_op;
  wire [SCH_LINE_W-1:0] pool_pick_line0;
  wire [SCH_LINE_W-1:0] pool_pick_line1;
  wire pool_pick_pair;
  wire pool_pick_full;
  wire pool_dep_now;
  wire pool_dep_late;
  wire pool_dep_drop;
  reg [ENG_SLOT_W-1:0] fail_slot_q;
  reg [ENG_SLOT_W-1:0] drop_slot_q;

  genvar gs;
  generate
    for (gs = 0; gs < RING_SOURCES; gs = gs + 1) begin : gen_accept_ok
      assign accept_ok[gs] = running && src_valid[gs] && free_any &&
          ((slot_wr[gs] - slot_head[gs]) != SLOT_DEPTH[SLOT_W:0]);
    end
  endgenerate

  assign accept_ok[SCH_FAU_SRC_ENG] = running && src_valid[SCH_FAU_SRC_ENG] && free_any &&
      !pool_full;
  assign accept_ok[3] = 1'b0;

  always @(*) begin
    accept_grant = {SOURCES{1'b0}};
    accept_src   = 2'd0;
    for (k = SOURCES; k >= 1; k = k - 1) begin
      rr_index = next_source(accept_last, k[1:0]);
      if (accept_ok[rr_index]) begin
        accept_grant = {SOURCES{1'b0}};
        accept_grant[rr_index] = 1'b1;
        accept_src = rr_index;
      end
    end
  end

  assign sch_fau_alloc_host_ready = accept_grant[0];
  assign sch_fau_alloc_far_ready  = accept_grant[1];
  assign sch_fau_alloc_eng_ready  = accept_grant[2];

  wire accept_fire = |accept_grant;
  wire [RQID_W-1:0] accept_rqid = free_head;
  reg [STORE_W:0] accept_word;

  always @(*) begin
    case (accept_src)
      2'd1: accept_word = far_word;
      2'd2: accept_word = eng_word;
      default: accept_word = host_word;
    endcase
  end

  // Store the operands at acceptance
  wire [STORE_W-1:0] store_wdata = accept_word[STORE_W-1:0];
  wire accept_full = accept_word[STORE_W];
  wire [1:0] accept_from = store_wdata[STORE_W-1-:2];
  wire [SCH_UOP_W-1:0] accept_op = store_wdata[STORE_W-3-SCH_FAU_RID_W-:SCH_UOP_W];
  wire [SCH_LINE_W-1:0] accept_line0 = store_wdata[STORE_W-3-SCH_FAU_RID_W-SCH_UOP_W-:SCH_LINE_W];
  wire [SCH_LINE_W-1:0] accept_line1 =
      store_wdata[STORE_W-3-SCH_FAU_RID_W-SCH_UOP_W-SCH_LINE_W-:SCH_LINE_W];
  wire accept_pair = store_wdata[STORE_W-1-2-SCH_FAU_RID_W-SCH_UOP_W-2*SCH_LINE_W];
  wire accept_host = ((accept_from == SCH_FAU_SRC_HOST) || (accept_from == SCH_FAU_SRC_FAR)) &&
      !accept_pair && (accept_op != SCH_UOP_READ2);
  wire [STORE_W-1:0] store_rdata;

  sch_ram_1r1w #(
      .DEPTH(RIDS),
      .WIDTH(STORE_W)
  ) u_store (
      .clk  (clk),
      .ren  (sch_fau_sched_rs_ren),
      .raddr(sch_fau_sched_rs_rqid),
      .rdata(store_rdata),
      .wen  (accept_fire),
      .waddr(accept_rqid),
      .wdata(store_wdata)
  );

  assign {sch_fau_alloc_rs_src,
          sch_fau_alloc_rs_rid,
          sch_fau_alloc_rs_op,
          sch_fau_alloc_rs_line0,
          sch_fau_alloc_rs_line1,
          sch_fau_alloc_rs_pair,
          sch_fau_alloc_rs_off0,
          sch_fau_alloc_rs_off1,
          sch_fau_alloc_rs_wide,
          sch_fau_alloc_rs_opa,
          sch_fau_alloc_rs_opb,
          sch_fau_alloc_rs_wdata,
          sch_fau_alloc_rs_wstrb} = store_rdata;



  // Pick the next request for lookup
  reg [1:0] pick_last;
  reg [3:0] pick_ok;
  reg [1:0] pick_src;
  reg [1:0] rr_pick;
  reg pick_any;
  reg [3:0] sweep_wait;
  wire pick_sweep;

  always @(*) begin
    pick_ok = 4'd0;
    for (k = 0; k < RING_SOURCES; k = k + 1) begin
      pick_ok[k] = slot_issue[k] != slot_wr[k];
    end
    pick_ok[SCH_FAU_SRC_ENG] = pool_ready;
    pick_any = |pick_ok;
    pick_src = 2'd0;
    for (k = SOURCES; k >= 1; k = k - 1) begin
      rr_pick = next_source(pick_last, k[1:0]);
      if (pick_ok[rr_pick]) begin
        pick_src = rr_pick;
      end
    end
  end

  assign sch_fau_alloc_sweep_ready = !pick_any || (sweep_wait == SWEEP_WAIT_MAX[3:0]);
  assign pick_sweep = sch_fau_maint_sweep_valid && sch_fau_alloc_sweep_ready;
  wire pick_fire = pick_any && !pick_sweep;
  wire pick_eng = pick_src == SCH_FAU_SRC_ENG;
  wire [SLOT_W:0] pick_index = {pick_src[0], slot_issue[pick_src[0]][SLOT_W-1:0]};
  wire accept_eng = accept_src == SCH_FAU_SRC_ENG;
  wire [SLOT_W:0] accept_index = {accept_src[0], slot_wr[accept_src[0]][SLOT_W-1:0]};

  // Accept and pick bookkeeping
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      accept_last <= 2'd0;
      pick_last <= 2'd0;
      sweep_wait <= 4'd0;
      for (k = 0; k < RING_SOURCES; k = k + 1) begin
        slot_wr[k] <= {(SLOT_W + 1) {1'b0}};
        slot_head[k] <= {(SLOT_W + 1) {1'b0}};
        slot_issue[k] <= {(SLOT_W + 1) {1'b0}};
      end
      slot_pair <= {(SOURCE_SLOTS) {1'b0}};
      slot_full <= {(SOURCE_SLOTS) {1'b0}};
      slot_host <= {(SOURCE_SLOTS) {1'b0}};
    end else begin
      running <= 1'b1;
      if (accept_fire && !accept_eng) begin
        slot_wr[accept_src[0]] <= slot_wr[accept_src[0]] + 1'b1;
        slot_pair[accept_index] <= accept_pair;
        slot_full[accept_index] <= accept_full;
        slot_host[accept_index] <= accept_host;
      end
      if (accept_fire) begin
        accept_last <= accept_src;
      end

      if (pick_fire) begin
        pick_last <= pick_src;
      end
      if (pick_fire && !pick_eng) begin
        slot_issue[pick_src[0]] <= slot_issue[pick_src[0]] + 1'b1;
      end

      if (sch_fau_a2_fail && !a2_eng) begin
        slot_issue[sch_fau_a2_src[0]] <= slot_head[sch_fau_a2_src[0]];
      end
      if (sch_fau_a2_commit && !a2_eng) begin
        slot_head[sch_fau_a2_src[0]] <= slot_head[sch_fau_a2_src[0]] + 1'b1;
      end

      if (sch_fau_maint_sweep_valid && !pick_sweep) begin
        sweep_wait <= sweep_wait + 4'd1;
      end else begin
        sweep_wait <= 4'd0;
      end
    end
  end

  // Slot payloads need no reset
  always @(posedge clk) begin
    if (accept_fire && !accept_eng) begin
      slot_rqid[accept_index] <= accept_rqid;
      slot_op[accept_index] <= accept_op;
      slot_line0[accept_index] <= accept_line0;
      slot_line1[accept_index] <= accept_line1;
    end
  end

  // Pool of waiting engine requests
  sch_fau_alloc_pool #(
      .RIDS(RIDS)
  ) u_pool (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .sch_fau_eng_ureq_line0   (sch_fau_eng_ureq_line0),
      .sch_fau_eng_ureq_line1   (sch_fau_eng_ureq_line1),
      .sch_fau_eng_ureq_pair    (sch_fau_eng_ureq_pair),
      .sch_fau_pool_accept      (accept_fire && accept_eng),
      .sch_fau_pool_accept_rqid (accept_rqid),
      .sch_fau_pool_accept_op   (accept_op),
      .sch_fau_pool_accept_line0(accept_line0),
      .sch_fau_pool_accept_line1(accept_line1),
      .sch_fau_pool_accept_pair (accept_pair),
      .sch_fau_pool_accept_full (accept_full),
      .sch_fau_pool_full        (pool_full),
      .sch_fau_pool_free_slot   (eng_free_slot),
      .sch_fau_pool_pick        (pick_fire && pick_eng),
      .sch_fau_pool_ready       (pool_ready),
      .sch_fau_pool_pick_slot   (eng_pick_slot),
      .sch_fau_pool_pick_rqid   (pool_pick_rqid),
      .sch_fau_pool_pick_op     (pool_pick_op),
      .sch_fau_pool_pick_line0  (pool_pick_line0),
      .sch_fau_pool_pick_line1  (pool_pick_line1),
      .sch_fau_pool_pick_pair   (pool_pick_pair),
      .sch_fau_pool_pick_full   (pool_pick_full),
      .sch_fau_pool_kill        (sch_fau_a1_kill && (sch_fau_a1_src == SCH_FAU_SRC_ENG)),
      .sch_fau_pool_fail        (sch_fau_a2_fail && a2_eng),
      .sch_fau_pool_done        (sch_fau_a2_commit && a2_eng),
      .sch_fau_a1_slot          (sch_fau_a1_slot),
      .sch_fau_a2_slot          (sch_fau_a2_slot),
      .sch_fau_pool_late_slot   (fail_slot_q),
      .sch_fau_pool_drop_slot   (drop_slot_q),
      .sch_fau_pool_dep_now     (pool_dep_now),
      .sch_fau_pool_dep_late    (pool_dep_late),
      .sch_fau_pool_dep_drop    (pool_dep_drop)
  );

  // Read the free list through a view of every request ID code
  // The pointers never pass RIDS-1, but where RIDS is not a power of two an
  // indexed read past the end gives X, which the equivalence proof cannot
  // rule out. The codes past the last entry therefore read zero.
  localparam integer FREE_CODES = 1 << RQID_W;
  wire [RQID_W-1:0] free_view[0:FREE_CODES-1];

  genvar gf;
  generate
    for (gf = 0; gf < FREE_CODES; gf = gf + 1) begin : gen_free_code
      if (gf < RIDS) begin : gen_used
        assign free_view[gf] = free_list[gf];
      end else begin : gen_unused
        assign free_view[gf] = {RQID_W{1'b0}};
      end
    end
  endgenerate

  // Read the head of the free list a cycle ahead
  // Both candidates for the next head are read from registered pointers, with
  // this cycle's returns bypassed, so acceptance only drives the final select.
  wire [RQID_W-1:0] free_index0 = free_rd;
  wire [RQID_W-1:0] free_index1 = free_next(free_rd);
  wire [RQID_W-1:0] free_wr_index0 = free_wr;
  wire [RQID_W-1:0] free_wr_step = free_next(free_wr);
  wire [RQID_W-1:0] free_wr_index1 = sch_fau_sched_rqfree0_valid ? free_wr_step : free_wr;
  wire [RQID_W-1:0] free_stay =
      (sch_fau_sched_rqfree0_valid && (free_wr_index0 == free_index0)) ?
      sch_fau_sched_rqfree0_rqid :
      (sch_fau_sched_rqfree1_valid && (free_wr_index1 == free_index0)) ?
      sch_fau_sched_rqfree1_rqid : free_view[free_index0];
  wire [RQID_W-1:0] free_step =
      (sch_fau_sched_rqfree0_valid && (free_wr_index0 == free_index1)) ?
      sch_fau_sched_rqfree0_rqid :
      (sch_fau_sched_rqfree1_valid && (free_wr_index1 == free_index1)) ?
      sch_fau_sched_rqfree1_rqid : free_view[free_index1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_head <= {RQID_W{1'b0}};
    end else begin
      free_head <= accept_fire ? free_step : free_stay;
    end
  end

  // Free list pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_rd <= {RQID_W{1'b0}};
      free_wr <= {RQID_W{1'b0}};
      free_count <= RIDS[FREE_W-1:0];
      for (k = 0; k < RIDS; k = k + 1) begin
        free_list[k] <= k[RQID_W-1:0];
      end
    end else begin
      if (accept_fire) begin
        free_rd <= free_index1;
      end
      if (sch_fau_sched_rqfree0_valid) begin
        free_list[free_wr_index0] <= sch_fau_sched_rqfree0_rqid;
      end
      if (sch_fau_sched_rqfree1_valid) begin
        free_list[free_wr_index1] <= sch_fau_sched_rqfree1_rqid;
      end
      if (sch_fau_sched_rqfree1_valid) begin
        free_wr <= free_next(free_wr_index1);
      end else if (sch_fau_sched_rqfree0_valid) begin
        free_wr <= free_wr_step;
      end
      free_count <= free_count + {{(FREE_W - 1) {1'b0}}, sch_fau_sched_rqfree0_valid} +
          {{(FREE_W - 1) {1'b0}}, sch_fau_sched_rqfree1_valid} -
          {{(FREE_W - 1) {1'b0}}, accept_fire};
    end
  end

  // Lookup stage registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_a1_valid <= 1'b0;
      sch_fau_a1_sweep <= 1'b0;
      sch_fau_a1_src <= 2'd0;
      sch_fau_a1_slot <= {ENG_SLOT_W{1'b0}};
      sch_fau_a1_rqid <= {RQID_W{1'b0}};
      sch_fau_a1_op <= {SCH_UOP_W{1'b0}};
      sch_fau_a1_line0 <= {SCH_LINE_W{1'b0}};
      sch_fau_a1_line1 <= {SCH_LINE_W{1'b0}};
      sch_fau_a1_pair <= 1'b0;
      sch_fau_a1_full <= 1'b0;
      sch_fau_a1_host <= 1'b0;
      sch_fau_a1_mask <= {SCH_LINE_W{1'b0}};
    end else begin
      sch_fau_a1_valid <= pick_fire || pick_sweep;
      sch_fau_a1_sweep <= pick_sweep;
      if (pick_sweep) begin
        sch_fau_a1_src   <= 2'd0;
        sch_fau_a1_line0 <= {{(SCH_LINE_W - SET_W) {1'b0}}, sch_fau_maint_sweep_set};
        sch_fau_a1_line1 <= sch_fau_maint_sweep_base;
        sch_fau_a1_mask  <= sch_fau_maint_sweep_mask;
        sch_fau_a1_pair  <= 1'b0;
        sch_fau_a1_full  <= 1'b0;
        sch_fau_a1_host  <= 1'b0;
      end else if (pick_fire) begin
        sch_fau_a1_src  <= pick_src;
        sch_fau_a1_slot <= pick_eng ? eng_pick_slot : pick_index;
        if (pick_eng) begin
          sch_fau_a1_rqid  <= pool_pick_rqid;
          sch_fau_a1_op    <= pool_pick_op;
          sch_fau_a1_line0 <= pool_pick_line0;
          sch_fau_a1_line1 <= pool_pick_line1;
          sch_fau_a1_pair  <= pool_pick_pair;
          sch_fau_a1_full  <= pool_pick_full;
          sch_fau_a1_host  <= 1'b0;
        end else begin
          sch_fau_a1_rqid  <= slot_rqid[pick_index];
          sch_fau_a1_op    <= slot_op[pick_index];
          sch_fau_a1_line0 <= slot_line0[pick_index];
          sch_fau_a1_line1 <= slot_line1[pick_index];
          sch_fau_a1_pair  <= slot_pair[pick_index];
          sch_fau_a1_full  <= slot_full[pick_index];
          sch_fau_a1_host  <= slot_host[pick_index];
        end
      end
    end
  end

  // Remember the last failure for the lookup picked in its cycle
  // An engine lookup dropped in the first stage counts too, because a request
  // that waits on it may have been picked in the same cycle.
  reg fail_q;
  reg [1:0] fail_src_q;
  reg drop_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_q <= 1'b0;
      fail_src_q <= 2'd0;
      fail_slot_q <= {ENG_SLOT_W{1'b0}};
      drop_q <= 1'b0;
      drop_slot_q <= {ENG_SLOT_W{1'b0}};
    end else begin
      fail_q <= sch_fau_a2_fail;
      fail_src_q <= sch_fau_a2_src;
      fail_slot_q <= sch_fau_a2_slot;
      drop_q <= sch_fau_a1_kill && (sch_fau_a1_src == SCH_FAU_SRC_ENG);
      drop_slot_q <= sch_fau_a1_slot;
    end
  end

  // Drop a lookup that must follow a request failing ahead of it
  // The pick does not wait for the commit result, so a request picked in the
  // cycle its source failed is dropped here one cycle later.
  wire kill_now = sch_fau_a2_fail && (sch_fau_a2_src == sch_fau_a1_src) &&
      ((sch_fau_a1_src != SCH_FAU_SRC_ENG) || pool_dep_now);
  wire kill_late = fail_q && (fail_src_q == sch_fau_a1_src) &&
      ((sch_fau_a1_src != SCH_FAU_SRC_ENG) || pool_dep_late);
  wire kill_drop = drop_q && (sch_fau_a1_src == SCH_FAU_SRC_ENG) && pool_dep_drop;

  assign sch_fau_a1_kill = sch_fau_a1_valid && !sch_fau_a1_sweep &&
      (kill_now || kill_late || kill_drop);

  assign sch_fau_accept_fire = accept_fire;
  assign sch_fau_accept_slot = accept_eng ? {1'b1, eng_free_slot} : {1'b0, accept_index};

endmodule
