// Far-atomic unit request links and queue heads
module sch_fau_sched_link #(
    parameter integer LINES = 256,
    parameter integer RIDS  = 160
) (
    clk,
    rst_n,
    sch_fau_alloc_valid,
    sch_fau_alloc_rqid,
    sch_fau_alloc_pair,
    sch_fau_alloc_move,
    sch_fau_alloc_full,
    sch_fau_alloc_way0,
    sch_fau_alloc_way1,
    sch_fau_alloc_new0,
    sch_fau_alloc_new1,
    sch_fau_issue_leave,
    sch_fau_issue_rqid,
    sch_fau_issue_pair,
    sch_fau_issue_way0,
    sch_fau_issue_way1,
    sch_fau_dp_release_valid,
    sch_fau_dp_release_rqid,
    sch_fau_queue_valid,
    sch_fau_queue_tail,
    sch_fau_queue_tail_slot,
    sch_fau_release_valid,
    sch_fau_release_rqid,
    sch_fau_release_pair,
    sch_fau_release_way0,
    sch_fau_release_way1,
    sch_fau_leave_valid,
    sch_fau_leave_way,
    sch_fau_leave_tail,
    sch_fau_head_set_valid,
    sch_fau_head_set_way,
    sch_fau_head_set_rqid,
    sch_fau_head_check_valid,
    sch_fau_head_check_way,
    sch_fau_head_check_complete,
    sch_fau_head_check_pair,
    sch_fau_head_check_move,
    sch_fau_head_check_full,
    sch_fau_head_check_way0,
    sch_fau_head_check_way1,
    sch_fau_head_check_other
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"

  localparam integer WAYS = LINES;
  localparam integer WAY_W = $clog2(LINES);
  localparam integer RQ_W = $clog2(RIDS);
  localparam integer LEAVES = 4;
  localparam integer HEADSETS = 6;

  input wire clk;
  input wire rst_n;

  // Arrivals from allocation
  input wire sch_fau_alloc_valid;
  input wire [RQ_W-1:0] sch_fau_alloc_rqid;
  input wire sch_fau_alloc_pair;
  input wire sch_fau_alloc_move;
  input wire sch_fau_alloc_full;
  input wire [WAY_W-1:0] sch_fau_alloc_way0;
  input wire [WAY_W-1:0] sch_fau_alloc_way1;
  // New-entry flags are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  input wire sch_fau_alloc_new0;
  input wire sch_fau_alloc_new1;
  /* verilator lint_on UNUSEDSIGNAL */

  // Issue of a single-line request and release of a move
  input wire sch_fau_issue_leave;
  input wire [RQ_W-1:0] sch_fau_issue_rqid;
  input wire sch_fau_issue_pair;
  input wire [WAY_W-1:0] sch_fau_issue_way0;
  input wire [WAY_W-1:0] sch_fau_issue_way1;
  input wire sch_fau_dp_release_valid;
  input wire [RQ_W-1:0] sch_fau_dp_release_rqid;

  // Queue tails of the ways
  input wire [WAYS-1:0] sch_fau_queue_valid;
  input wire [WAYS*RQ_W-1:0] sch_fau_queue_tail;
  input wire [WAYS-1:0] sch_fau_queue_tail_slot;

  // Registered move releases
  output wire sch_fau_release_valid;
  output wire [RQ_W-1:0] sch_fau_release_rqid;
  output wire sch_fau_release_pair;
  output wire [WAY_W-1:0] sch_fau_release_way0;
  output wire [WAY_W-1:0] sch_fau_release_way1;

  // Departures, new heads and head checks
  output wire [LEAVES-1:0] sch_fau_leave_valid;
  output wire [LEAVES*WAY_W-1:0] sch_fau_leave_way;
  output wire [LEAVES-1:0] sch_fau_leave_tail;
  output wire [HEADSETS-1:0] sch_fau_head_set_valid;
  output wire [HEADSETS*WAY_W-1:0] sch_fau_head_set_way;
  output wire [HEADSETS*RQ_W-1:0] sch_fau_head_set_rqid;
  output wire [HEADSETS-1:0] sch_fau_head_check_valid;
  output wire [HEADSETS*WAY_W-1:0] sch_fau_head_check_way;
  output wire [HEADSETS-1:0] sch_fau_head_check_complete;
  output wire [HEADSETS-1:0] sch_fau_head_check_pair;
  output wire [HEADSETS-1:0] sch_fau_head_check_move;
  output wire [HEADSETS-1:0] sch_fau_head_check_full;
  output wire [HEADSETS*WAY_W-1:0] sch_fau_head_check_way0;
  output wire [HEADSETS*WAY_W-1:0] sch_fau_head_check_way1;
  output wire [HEADSETS*WAY_W-1:0] sch_fau_head_check_other;

  integer k;
  integer m;

  // Per-request links and flags
  reg [WAY_W-1:0] rq_way0[0:RIDS-1];
  reg [WAY_W-1:0] rq_way1[0:RIDS-1];
  reg [RQ_W:0] rq_next0[0:RIDS-1];
  reg [RQ_W:0] rq_next1[0:RIDS-1];
  reg [RIDS-1:0] rq_pair;
  reg [RIDS-1:0] rq_move;
  reg [RIDS-1:0] rq_full;
  reg [RIDS-1:0] rq_head0;
  reg [RIDS-1:0] rq_head1;

  // Read the per-request arrays through views of every request ID code
  // Request IDs never pass RIDS-1, but where RIDS is not a power of two an
  // indexed read past the end gives X, which the equivalence proof cannot
  // rule out. The codes past the last request therefore read zero.
  localparam integer RQ_CODES = 1 << RQ_W;
  wire [WAY_W-1:0] rd_way0[0:RQ_CODES-1];
  wire [WAY_W-1:0] rd_way1[0:RQ_CODES-1];
  wire [RQ_W:0] rd_next0[0:RQ_CODES-1];
  wire [RQ_W:0] rd_next1[0:RQ_CODES-1];
  wire [RQ_CODES-1:0] rd_pair;
  wire [RQ_CODES-1:0] rd_move;
  wire [RQ_CODES-1:0] rd_full;
  wire [RQ_CODES-1:0] rd_head0;
  wire [RQ_CODES-1:0] rd_head1;

  genvar gr;
  generate
    for (gr = 0; gr < RQ_CODES; gr = gr + 1) begin : gen_rq_code
      if (gr < RIDS) begin : gen_used
        assign rd_way0[gr] = rq_way0[gr];
        assign rd_way1[gr] = rq_way1[gr];
        assign rd_next0[gr] = rq_next0[gr];
        assign rd_next1[gr] = rq_next1[gr];
        assign rd_pair[gr] = rq_pair[gr];
        assign rd_move[gr] = rq_move[gr];
        assign rd_full[gr] = rq_full[gr];
        assign rd_head0[gr] = rq_head0[gr];
        assign rd_head1[gr] = rq_head1[gr];
      end else begin : gen_unused
        assign rd_way0[gr] = {WAY_W{1'b0}};
        assign rd_way1[gr] = {WAY_W{1'b0}};
        assign rd_next0[gr] = {(RQ_W + 1) {1'b0}};
        assign rd_next1[gr] = {(RQ_W + 1) {1'b0}};
        assign rd_pair[gr] = 1'b0;
        assign rd_move[gr] = 1'b0;
        assign rd_full[gr] = 1'b0;
        assign rd_head0[gr] = 1'b0;
        assign rd_head1[gr] = 1'b0;
      end
    end
  endgenerate

  // Register move releases
  reg rel_valid;
  reg [RQ_W-1:0] rel_rq;
  reg rel_pair;
  reg [WAY_W-1:0] rel_way0;
  reg [WAY_W-1:0] rel_way1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid <= 1'b0;
      rel_rq <= {RQ_W{1'b0}};
      rel_pair <= 1'b0;
      rel_way0 <= {WAY_W{1'b0}};
      rel_way1 <= {WAY_W{1'b0}};
    end else begin
      rel_valid <= sch_fau_dp_release_valid;
      rel_rq <= sch_fau_dp_release_rqid;
      rel_pair <= rd_pair[sch_fau_dp_release_rqid];
      rel_way0 <= rd_way0[sch_fau_dp_release_rqid];
      rel_way1 <= rd_way1[sch_fau_dp_release_rqid];
    end
  end

  // Queue departures: issue of a single-line request, release of a move
  reg [LEAVES-1:0] lv_valid;
  reg [WAY_W-1:0] lv_way[0:LEAVES-1];
  reg [RQ_W-1:0] lv_rq[0:LEAVES-1];
  reg [LEAVES-1:0] lv_slot;
  reg [LEAVES-1:0] lv_tail;
  reg [RQ_W:0] lv_next[0:LEAVES-1];

  always @(*) begin
    lv_valid[0] = sch_fau_issue_leave;
    lv_way[0] = sch_fau_issue_way0;
    lv_rq[0] = sch_fau_issue_rqid;
    lv_slot[0] = 1'b0;
    lv_valid[1] = sch_fau_issue_leave && sch_fau_issue_pair;
    lv_way[1] = sch_fau_issue_way1;
    lv_rq[1] = sch_fau_issue_rqid;
    lv_slot[1] = 1'b1;
    lv_valid[2] = rel_valid;
    lv_way[2] = rel_way0;
    lv_rq[2] = rel_rq;
    lv_slot[2] = 1'b0;
    lv_valid[3] = rel_valid && rel_pair;
    lv_way[3] = rel_way1;
    lv_rq[3] = rel_rq;
    lv_slot[3] = 1'b1;
    for (k = 0; k < LEAVES; k = k + 1) begin
      lv_tail[k] = sch_fau_queue_tail[lv_way[k]*RQ_W+:RQ_W] == lv_rq[k];
      lv_next[k] = lv_slot[k] ? rd_next1[lv_rq[k]] : rd_next0[lv_rq[k]];
    end
  end

  // Arrivals from allocation
  reg [1:0] ap_valid;
  reg [WAY_W-1:0] ap_way[0:1];
  reg [1:0] ap_empty;
  reg [1:0] ap_link;

  always @(*) begin
    ap_valid[0] = sch_fau_alloc_valid;
    ap_valid[1] = sch_fau_alloc_valid && sch_fau_alloc_pair;
    ap_way[0]   = sch_fau_alloc_way0;
    ap_way[1]   = sch_fau_alloc_way1;
    for (k = 0; k < 2; k = k + 1) begin
      ap_empty[k] = !sch_fau_queue_valid[ap_way[k]];
      for (m = 0; m < LEAVES; m = m + 1) begin
        if (lv_valid[m] && lv_tail[m] && (lv_way[m] == ap_way[k])) begin
          ap_empty[k] = 1'b1;
        end
      end
      ap_link[k] = ap_valid[k] && !ap_empty[k];
    end
  end

  // New queue heads
  reg [HEADSETS-1:0] hs_valid;
  reg [WAY_W-1:0] hs_way[0:HEADSETS-1];
  reg [RQ_W-1:0] hs_rq[0:HEADSETS-1];
  reg [HEADSETS-1:0] hs_slot;

  always @(*) begin
    for (k = 0; k < LEAVES; k = k + 1) begin
      hs_valid[k] = lv_valid[k] && !lv_tail[k];
      hs_way[k] = lv_way[k];
      hs_rq[k] = lv_next[k][RQ_W:1];
      hs_slot[k] = lv_next[k][0];
    end
    for (k = 0; k < 2; k = k + 1) begin
      hs_valid[LEAVES+k] = ap_valid[k] && ap_empty[k];
      hs_way[LEAVES+k] = ap_way[k];
      hs_rq[LEAVES+k] = sch_fau_alloc_rqid;
      hs_slot[LEAVES+k] = k[0];
    end
  end

  // Check new heads a cycle later, once every head flag of the cycle is stored
  reg [HEADSETS-1:0] ck_valid;
  reg [WAY_W-1:0] ck_way[0:HEADSETS-1];
  reg [RQ_W-1:0] ck_rq[0:HEADSETS-1];
  reg [HEADSETS-1:0] ck_slot;
  reg [HEADSETS-1:0] ck_pair;
  reg [HEADSETS-1:0] ck_move;
  reg [HEADSETS-1:0] ck_full;
  reg [HEADSETS-1:0] ck_complete;
  reg [WAY_W-1:0] ck_way0[0:HEADSETS-1];
  reg [WAY_W-1:0] ck_way1[0:HEADSETS-1];
  reg [WAY_W-1:0] ck_other[0:HEADSETS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck_valid <= {HEADSETS{1'b0}};
      ck_slot  <= {HEADSETS{1'b0}};
      for (k = 0; k < HEADSETS; k = k + 1) begin
        ck_way[k] <= {WAY_W{1'b0}};
        ck_rq[k]  <= {RQ_W{1'b0}};
      end
    end else begin
      ck_valid <= hs_valid;
      ck_slot  <= hs_slot;
      for (k = 0; k < HEADSETS; k = k + 1) begin
        ck_way[k] <= hs_way[k];
        ck_rq[k]  <= hs_rq[k];
      end
    end
  end

  always @(*) begin
    for (k = 0; k < HEADSETS; k = k + 1) begin
      ck_pair[k] = rd_pair[ck_rq[k]];
      ck_move[k] = rd_move[ck_rq[k]];
      ck_full[k] = rd_full[ck_rq[k]];
      ck_way0[k] = rd_way0[ck_rq[k]];
      ck_way1[k] = ck_pair[k] ? rd_way1[ck_rq[k]] : rd_way0[ck_rq[k]];
      ck_other[k] = ck_slot[k] ? ck_way0[k] : ck_way1[k];
      ck_complete[k] = !ck_pair[k] || (rd_head0[ck_rq[k]] && rd_head1[ck_rq[k]]);
    end
  end

  // Per-request arrays
  always @(posedge clk) begin
    if (sch_fau_alloc_valid) begin
      rq_way0[sch_fau_alloc_rqid] <= sch_fau_alloc_way0;
      rq_way1[sch_fau_alloc_rqid] <= sch_fau_alloc_way1;
    end
    for (k = 0; k < 2; k = k + 1) begin
      if (ap_link[k]) begin
        if (sch_fau_queue_tail_slot[ap_way[k]]) begin
          rq_next1[sch_fau_queue_tail[ap_way[k]*RQ_W+:RQ_W]] <= {sch_fau_alloc_rqid, k[0]};
        end else begin
          rq_next0[sch_fau_queue_tail[ap_way[k]*RQ_W+:RQ_W]] <= {sch_fau_alloc_rqid, k[0]};
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_pair  <= {RIDS{1'b0}};
      rq_move  <= {RIDS{1'b0}};
      rq_full  <= {RIDS{1'b0}};
      rq_head0 <= {RIDS{1'b0}};
      rq_head1 <= {RIDS{1'b0}};
    end else begin
      if (sch_fau_alloc_valid) begin
        rq_pair[sch_fau_alloc_rqid] <= sch_fau_alloc_pair;
        rq_move[sch_fau_alloc_rqid] <= sch_fau_alloc_move;
        rq_full[sch_fau_alloc_rqid] <= sch_fau_alloc_full;
      end
      if (sch_fau_issue_leave) begin
        rq_head0[sch_fau_issue_rqid] <= 1'b0;
        rq_head1[sch_fau_issue_rqid] <= 1'b0;
      end
      if (rel_valid) begin
        rq_head0[rel_rq] <= 1'b0;
        rq_head1[rel_rq] <= 1'b0;
      end
      for (k = 0; k < HEADSETS; k = k + 1) begin
        if (hs_valid[k]) begin
          if (hs_slot[k]) begin
            rq_head1[hs_rq[k]] <= 1'b1;
          end else begin
            rq_head0[hs_rq[k]] <= 1'b1;
          end
        end
      end
    end
  end

  // Flatten the event buses
  genvar gk;
  generate
    for (gk = 0; gk < HEADSETS; gk = gk + 1) begin : gen_headset
      assign sch_fau_head_set_way[gk*WAY_W+:WAY_W] = hs_way[gk];
      assign sch_fau_head_set_rqid[gk*RQ_W+:RQ_W] = hs_rq[gk];
      assign sch_fau_head_check_way[gk*WAY_W+:WAY_W] = ck_way[gk];
      assign sch_fau_head_check_way0[gk*WAY_W+:WAY_W] = ck_way0[gk];
      assign sch_fau_head_check_way1[gk*WAY_W+:WAY_W] = ck_way1[gk];
      assign sch_fau_head_check_other[gk*WAY_W+:WAY_W] = ck_other[gk];
    end
    for (gk = 0; gk < LEAVES; gk = gk + 1) begin : gen_leave
      assign sch_fau_leave_way[gk*WAY_W+:WAY_W] = lv_way[gk];
    end
  endgenerate

  assign sch_fau_head_set_valid = hs_valid;
  assign sch_fau_head_check_valid = ck_valid;
  assign sch_fau_head_check_complete = ck_complete;
  assign sch_fau_head_check_pair = ck_pair;
  assign sch_fau_head_check_move = ck_move;
  assign sch_fau_head_check_full = ck_full;
  assign sch_fau_leave_valid = lv_valid;
  assign sch_fau_leave_tail = lv_tail;
  assign sch_fau_release_valid = rel_valid;
  assign sch_fau_release_rqid = rel_rq;
  assign sch_fau_release_pair = rel_pair;
  assign sch_fau_release_way0 = rel_way0;
  assign sch_fau_release_way1 = rel_way1;

endmodule
