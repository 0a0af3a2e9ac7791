// Far-atomic unit per-way queue and line state
module sch_fau_sched_way #(
    parameter integer LINES = 256,
    parameter integer RIDS  = 160
) (
    clk,
    rst_n,
    sch_fau_alloc_valid,
    sch_fau_alloc_rqid,
    sch_fau_alloc_pair,
    sch_fau_alloc_full,
    sch_fau_alloc_way0,
    sch_fau_alloc_way1,
    sch_fau_alloc_hit0,
    sch_fau_alloc_hit1,
    sch_fau_head_set_rqid,
    sch_fau_head_check_valid,
    sch_fau_head_check_way,
    sch_fau_head_check_complete,
    sch_fau_head_check_pair,
    sch_fau_head_check_move,
    sch_fau_head_check_full,
    sch_fau_head_check_way0,
    sch_fau_head_check_way1,
    sch_fau_head_check_other,
    sch_fau_issue_valid,
    sch_fau_issue_leave,
    sch_fau_issue_rqid,
    sch_fau_issue_pair,
    sch_fau_issue_ways,
    sch_fau_issue_ways0,
    sch_fau_issue_ways1,
    sch_fau_issue_full,
    sch_fau_issue_move,
    sch_fau_wrback_valid,
    sch_fau_wrback_ways,
    sch_fau_partner_wait_set,
    sch_fau_partner_wait_ways,
    sch_fau_pick_busy,
    sch_fau_release_valid,
    sch_fau_release_rqid,
    sch_fau_release_pair,
    sch_fau_release_way0,
    sch_fau_release_way1,
    sch_fau_fill_pick_valid,
    sch_fau_fill_pick,
    sch_fau_log_pick_valid,
    sch_fau_log_pick,
    sch_fau_rdrsp_take,
    sch_fau_rdrsp_bad,
    sch_mem_fau_rdrsp_tag,
    sch_mem_fau_rdrsp_err,
    sch_fau_dp_fill_done_valid,
    sch_fau_dp_fill_done_way,
    sch_fau_dp_wrpost_valid,
    sch_fau_dp_wrpost_way,
    sch_fau_dp_wrack_valid,
    sch_fau_dp_wrack_way,
    sch_fau_dp_wrack_err,
    sch_fau_maint_flush_start,
    sch_fau_pin_set,
    sch_fau_stage_ways,
    sch_fau_queue_valid,
    sch_fau_queue_head,
    sch_fau_queue_tail,
    sch_fau_queue_tail_slot,
    sch_fau_queue_ready,
    sch_fau_queue_held,
    sch_fau_queue_head_pair,
    sch_fau_queue_head_move,
    sch_fau_queue_head_full,
    sch_fau_queue_head_way0,
    sch_fau_queue_head_way1,
    sch_fau_queue_blocked,
    sch_fau_line_ok,
    sch_fau_line_failed,
    sch_fau_line_err,
    sch_fau_line_dirty,
    sch_fau_no_writes,
    sch_fau_wrback_pend,
    sch_fau_fill_pend,
    sch_fau_log_pend,
    sch_fau_log_code,
    sch_fau_pinned,
    sch_fau_way_busy,
    sch_fau_flush_pending
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"

  localparam integer WAYS = LINES;
  localparam integer WAY_W = $clog2(LINES);
  localparam integer RQ_W = $clog2(RIDS);
  localparam integer WCOUNT_W = 8;
  localparam integer EPOCH_W = 4;
  localparam integer HEADSETS = 6;

  // Line states of a way
  localparam [2:0] WST_ABSENT = 3'd0;
  localparam [2:0] WST_FILLING = 3'd1;
  localparam [2:0] WST_RESIDENT = 3'd2;
  localparam [2:0] WST_FAILED = 3'd3;
  localparam [2:0] WST_NOFILL = 3'd4;
  localparam [2:0] WST_LOST = 3'd5;

  // Pending error-log records per way
  localparam [1:0] LOG_NONE = 2'd0;
  localparam [1:0] LOG_FILL_SLVERR = 2'd1;
  localparam [1:0] LOG_FILL_POISON = 2'd2;
  localparam [1:0] LOG_LINE_LOST = 2'd3;

  input wire clk;
  input wire rst_n;

  // Arrivals from allocation
  input wire sch_fau_alloc_valid;
  input wire [RQ_W-1:0] sch_fau_alloc_rqid;
  input wire sch_fau_alloc_pair;
  input wire sch_fau_alloc_full;
  input wire [WAY_W-1:0] sch_fau_alloc_way0;
  input wire [WAY_W-1:0] sch_fau_alloc_way1;
  input wire sch_fau_alloc_hit0;
  input wire sch_fau_alloc_hit1;

  // New heads and their checks a cycle later
  input wire [HEADSETS*RQ_W-1:0] sch_fau_head_set_rqid;
  input wire [HEADSETS-1:0] sch_fau_head_check_valid;
  input wire [HEADSETS*WAY_W-1:0] sch_fau_head_check_way;
  input wire [HEADSETS-1:0] sch_fau_head_check_complete;
  input wire [HEADSETS-1:0] sch_fau_head_check_pair;
  input wire [HEADSETS-1:0] sch_fau_head_check_move;
  input wire [HEADSETS-1:0] sch_fau_head_check_full;
  input wire [HEADSETS*WAY_W-1:0] sch_fau_head_check_way0;
  input wire [HEADSETS*WAY_W-1:0] sch_fau_head_check_way1;
  input wire [HEADSETS*WAY_W-1:0] sch_fau_head_check_other;

  // Issues from stage one, with one-hot masks of their ways
  input wire sch_fau_issue_valid;
  input wire sch_fau_issue_leave;
  input wire [RQ_W-1:0] sch_fau_issue_rqid;
  input wire sch_fau_issue_pair;
  input wire [WAYS-1:0] sch_fau_issue_ways;
  input wire [WAYS-1:0] sch_fau_issue_ways0;
  input wire [WAYS-1:0] sch_fau_issue_ways1;
  input wire sch_fau_issue_full;
  input wire sch_fau_issue_move;
  input wire sch_fau_wrback_valid;
  input wire [WAYS-1:0] sch_fau_wrback_ways;
  input wire sch_fau_partner_wait_set;
  input wire [WAYS-1:0] sch_fau_partner_wait_ways;
  input wire sch_fau_pick_busy;

  // Move releases
  input wire sch_fau_release_valid;
  input wire [RQ_W-1:0] sch_fau_release_rqid;
  input wire sch_fau_release_pair;
  input wire [WAY_W-1:0] sch_fau_release_way0;
  input wire [WAY_W-1:0] sch_fau_release_way1;

  // Fill and log picks, fill responses
  input wire sch_fau_fill_pick_valid;
  input wire [WAY_W-1:0] sch_fau_fill_pick;
  input wire sch_fau_log_pick_valid;
  input wire [WAY_W-1:0] sch_fau_log_pick;
  input wire sch_fau_rdrsp_take;
  input wire sch_fau_rdrsp_bad;
  input wire [SCH_MEM_TAG_W-1:0] sch_mem_fau_rdrsp_tag;
  input wire [SCH_MEM_ERR_W-1:0] sch_mem_fau_rdrsp_err;

  // Datapath events and flush start
  input wire sch_fau_dp_fill_done_valid;
  input wire [WAY_W-1:0] sch_fau_dp_fill_done_way;
  input wire sch_fau_dp_wrpost_valid;
  input wire [WAY_W-1:0] sch_fau_dp_wrpost_way;
  input wire sch_fau_dp_wrack_valid;
  input wire [WAY_W-1:0] sch_fau_dp_wrack_way;
  input wire sch_fau_dp_wrack_err;
  input wire sch_fau_maint_flush_start;

  // Ways issued to the datapath this cycle, and ways in the issue stages
  input wire [WAYS-1:0] sch_fau_pin_set;
  input wire [WAYS-1:0] sch_fau_stage_ways;

  // Queue state
  output wire [WAYS-1:0] sch_fau_queue_valid;
  output wire [WAYS*RQ_W-1:0] sch_fau_queue_head;
  output wire [WAYS*RQ_W-1:0] sch_fau_queue_tail;
  output wire [WAYS-1:0] sch_fau_queue_tail_slot;
  output wire [WAYS-1:0] sch_fau_queue_ready;
  output wire [WAYS-1:0] sch_fau_queue_held;
  output wire [WAYS-1:0] sch_fau_queue_head_pair;
  output wire [WAYS-1:0] sch_fau_queue_head_move;
  output wire [WAYS-1:0] sch_fau_queue_head_full;
  output wire [WAYS*WAY_W-1:0] sch_fau_queue_head_way0;
  output wire [WAYS*WAY_W-1:0] sch_fau_queue_head_way1;
  output wire [WAYS-1:0] sch_fau_queue_blocked;

  // Line, write and log state
  output wire [WAYS-1:0] sch_fau_line_ok;
  output wire [WAYS-1:0] sch_fau_line_failed;
  output wire [WAYS*SCH_MEM_ERR_W-1:0] sch_fau_line_err;
  output wire [WAYS-1:0] sch_fau_line_dirty;
  output wire [WAYS-1:0] sch_fau_no_writes;
  output wire [WAYS-1:0] sch_fau_wrback_pend;
  output wire [WAYS-1:0] sch_fau_fill_pend;
  output wire [WAYS-1:0] sch_fau_log_pend;
  output wire [WAYS*2-1:0] sch_fau_log_code;
  output wire [WAYS-1:0] sch_fau_pinned;
  output wire [WAYS-1:0] sch_fau_way_busy;
  output wire sch_fau_flush_pending;

  integer k;

  // Unpack the event buses
  reg [RQ_W-1:0] hs_rq[0:HEADSETS-1];
  reg [WAY_W-1:0] ck_way[0:HEADSETS-1];
  reg [WAY_W-1:0] ck_way0[0:HEADSETS-1];
  reg [WAY_W-1:0] ck_way1[0:HEADSETS-1];
  reg [WAY_W-1:0] ck_other[0:HEADSETS-1];
  reg [1:0] ap_valid;
  reg [WAY_W-1:0] ap_way[0:1];
  reg [1:0] ap_hit_flag;
  wire [HEADSETS-1:0] ck_valid = sch_fau_head_check_valid;
  wire [HEADSETS-1:0] ck_complete = sch_fau_head_check_complete;
  wire [HEADSETS-1:0] ck_pair = sch_fau_head_check_pair;
  wire [HEADSETS-1:0] ck_move = sch_fau_head_check_move;
  wire [HEADSETS-1:0] ck_full = sch_fau_head_check_full;

  always @(*) begin
    for (k = 0; k < HEADSETS; k = k + 1) begin
      hs_rq[k] = sch_fau_head_set_rqid[k*RQ_W+:RQ_W];
      ck_way[k] = sch_fau_head_check_way[k*WAY_W+:WAY_W];
      ck_way0[k] = sch_fau_head_check_way0[k*WAY_W+:WAY_W];
      ck_way1[k] = sch_fau_head_check_way1[k*WAY_W+:WAY_W];
      ck_other[k] = sch_fau_head_check_other[k*WAY_W+:WAY_W];
    end
    ap_valid[0] = sch_fau_alloc_valid;
    ap_valid[1] = sch_fau_alloc_valid && sch_fau_alloc_pair;
    ap_way[0] = sch_fau_alloc_way0;
    ap_way[1] = sch_fau_alloc_way1;
    ap_hit_flag[0] = sch_fau_alloc_hit0;
    ap_hit_flag[1] = sch_fau_alloc_hit1;
  end

  wire [WAYS-1:0] filling;
  // Decoded line-ok flags are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WAYS-1:0] line_state_ok;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WAYS-1:0] leaving;
  wire [WAYS-1:0] flush_left;

  // Per-way state
  genvar gw;
  generate
    for (gw = 0; gw < WAYS; gw = gw + 1) begin : gen_way
      localparam [WAY_W-1:0] ME = gw;

      reg valid_q;
      reg [RQ_W-1:0] head_q;
      reg [RQ_W-1:0] tail_q;
      reg tail_slot_q;
      reg ready_q;
      reg head_pair_q;
      reg head_move_q;
      reg head_full_q;
      reg [WAY_W-1:0] head_way0_q;
      reg [WAY_W-1:0] head_way1_q;
      reg held_q;
      reg [2:0] state_q;
      reg [SCH_MEM_ERR_W-1:0] err_q;
      reg [RQ_W-1:0] last_q;
      reg fill_q;
      reg [WCOUNT_W-1:0] writes_q;
      reg [WCOUNT_W-1:0] flush_q;
      reg dirty_q;
      reg wrback_q;
      reg [1:0] log_code_q;
      reg log_q;

      // Decode the events of this way
      reg ck_hit;
      reg ck_hit_complete;
      reg other_set;
      reg ap_hit;
      reg ap_slot;
      reg ap_new_line;
      reg [1:0] ap_here;
      integer e;
      integer h;

      always @(*) begin
        ck_hit = 1'b0;
        ck_hit_complete = 1'b0;
        other_set = 1'b0;
        for (e = 0; e < HEADSETS; e = e + 1) begin
          if (ck_valid[e] && (ck_way[e] == ME)) begin
            ck_hit = 1'b1;
            ck_hit_complete = ck_complete[e];
          end
          if (ck_valid[e] && ck_complete[e] && ck_pair[e] && (ck_other[e] == ME)) begin
            other_set = 1'b1;
          end
        end
        ap_hit = 1'b0;
        ap_slot = 1'b0;
        ap_new_line = 1'b0;
        ap_here = 2'b00;
        for (e = 0; e < 2; e = e + 1) begin
          if (ap_valid[e] && (ap_way[e] == ME)) begin
            ap_hit = 1'b1;
            ap_here[e] = 1'b1;
            ap_slot = e[0];
            ap_new_line = !ap_hit_flag[e] || (state_q == WST_ABSENT);
          end
        end
      end

      // Departures from this queue
      // The issue leaves are taken from the stage-one masks and the tail is
      // compared here, not read through the way number, because that read
      // and decode put a fan-out to every way in front of the head update.
      wire issue_last = tail_q == sch_fau_issue_rqid;
      wire release_last = tail_q == sch_fau_release_rqid;
      wire leave0 = sch_fau_issue_leave && sch_fau_issue_ways0[gw];
      wire leave1 = sch_fau_issue_leave && sch_fau_issue_pair && sch_fau_issue_ways1[gw];
      wire leave2 = sch_fau_release_valid && (sch_fau_release_way0 == ME);
      wire leave3 = sch_fau_release_valid && sch_fau_release_pair && (sch_fau_release_way1 == ME);
      wire issue_leave = leave0 || leave1;
      wire release_leave = leave2 || leave3;
      wire lv_hit = issue_leave || release_leave;
      wire lv_empty = release_leave ? release_last : (issue_leave && issue_last);

      // New heads, from a departure or an arrival at an empty queue
      wire ap_empty = !valid_q || (issue_leave && issue_last) || (release_leave && release_last);
      wire [HEADSETS-1:0] hs_here = {
        ap_here[1] && ap_empty,
        ap_here[0] && ap_empty,
        leave3 && !release_last,
        leave2 && !release_last,
        leave1 && !issue_last,
        leave0 && !issue_last
      };
      wire hs_hit = |hs_here;
      reg [RQ_W-1:0] hs_hit_rq;
      integer n;

      always @(*) begin
        hs_hit_rq = {RQ_W{1'b0}};
        for (n = 0; n < HEADSETS; n = n + 1) begin
          if (hs_here[n]) begin
            hs_hit_rq = hs_rq[n];
          end
        end
      end

      wire after_empty = lv_empty && !ap_hit;

      // Requests that wait for the fill, not counting a move already issued
      wire waiting = valid_q && !lv_empty && !(held_q && (tail_q == head_q));
      wire issue_hit = sch_fau_issue_valid && sch_fau_issue_ways[gw];
      wire run_end = issue_hit && (state_q == WST_FAILED) && !sch_fau_issue_full &&
          (last_q == sch_fau_issue_rqid);
      wire full_store = issue_hit && sch_fau_issue_full &&
          ((state_q == WST_NOFILL) || (state_q == WST_FAILED));
      wire fill_bad = sch_fau_rdrsp_take && sch_fau_rdrsp_bad && (sch_mem_fau_rdrsp_tag[WAY_W-1:0] == ME) &&
          (state_q == WST_FILLING);
      wire fill_done = sch_fau_dp_fill_done_valid && (sch_fau_dp_fill_done_way == ME) &&
          (state_q == WST_FILLING);
      wire posted = sch_fau_dp_wrpost_valid && (sch_fau_dp_wrpost_way == ME);
      wire acked = sch_fau_dp_wrack_valid && (sch_fau_dp_wrack_way == ME);
      wire [WCOUNT_W-1:0] writes_next = writes_q + {{(WCOUNT_W - 1) {1'b0}}, posted} -
          {{(WCOUNT_W - 1) {1'b0}}, acked};

      wire hold_set = issue_hit && sch_fau_issue_move;
      wire hold_clear = sch_fau_release_valid && ((sch_fau_release_way0 == ME) ||
          (sch_fau_release_pair && (sch_fau_release_way1 == ME)));
      wire held_next = hold_set || (held_q && !hold_clear);

      // A failed write-back loses the line. It stops serving requests at once
      // and leaves the buffer when no issued request can still touch it, so a
      // late write never lands after the refill reads card memory. No request
      // can leave the queue in that cycle, because the way is not in an issue
      // stage and holds no move.
      wire lost = acked && wrback_q && sch_fau_dp_wrack_err;
      wire queued = valid_q || ap_hit;
      wire lost_done = (state_q == WST_LOST) && sch_fau_no_writes[gw] && !sch_fau_pinned[gw] &&
          !sch_fau_stage_ways[gw];

      // Queue pointers
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
          head_q <= {RQ_W{1'b0}};
          tail_q <= {RQ_W{1'b0}};
          tail_slot_q <= 1'b0;
          ready_q <= 1'b0;
          head_pair_q <= 1'b0;
          head_move_q <= 1'b0;
          head_full_q <= 1'b0;
          head_way0_q <= {WAY_W{1'b0}};
          head_way1_q <= {WAY_W{1'b0}};
          held_q <= 1'b0;
        end else begin
          if (hs_hit) begin
            valid_q <= 1'b1;
            head_q  <= hs_hit_rq;
            ready_q <= 1'b0;
          end else begin
            if (lv_empty) begin
              valid_q <= 1'b0;
            end
            if (lv_hit) begin
              ready_q <= 1'b0;
            end else if (ck_hit) begin
              ready_q <= ck_hit_complete;
            end else if (other_set) begin
              ready_q <= 1'b1;
            end
          end
          // Load the head fields from the matching head set
          for (h = 0; h < HEADSETS; h = h + 1) begin
            if (ck_valid[h] && (ck_way[h] == ME)) begin
              head_pair_q <= ck_pair[h];
              head_move_q <= ck_move[h];
              head_full_q <= ck_full[h];
              head_way0_q <= ck_way0[h];
              head_way1_q <= ck_way1[h];
            end
          end
          if (ap_hit) begin
            tail_q <= sch_fau_alloc_rqid;
            tail_slot_q <= ap_slot;
          end
          held_q <= held_next;
        end
      end

      // Hold a two-line head out of the pick after it was dropped for its other
      // line, until a fill of either line ends or the head changes. A failed
      // fill of any way ends every wait, because it is rare.
      reg partner_wait_q;
      wire head_fill_end = (sch_fau_dp_fill_done_valid &&
          ((sch_fau_dp_fill_done_way == head_way0_q) || (sch_fau_dp_fill_done_way == head_way1_q))) ||
          (sch_fau_rdrsp_take && sch_fau_rdrsp_bad);
      wire partner_wait_next = !(hs_hit || lv_hit || head_fill_end) && (partner_wait_q ||
          (sch_fau_partner_wait_set && sch_fau_partner_wait_ways[gw]));
      reg blocked_q;

      // Merge the move hold and the wait into one flop, to keep the issue pick
      // as shallow as before. Waiting heads are let back in when the issue
      // stage was left empty, that is after a cycle in which the pick found
      // nothing.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          partner_wait_q <= 1'b0;
          blocked_q <= 1'b0;
        end else begin
          partner_wait_q <= partner_wait_next;
          blocked_q <= held_next || (partner_wait_next && sch_fau_pick_busy);
        end
      end

      // Line state
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q <= WST_ABSENT;
          err_q <= SCH_MEM_OK;
          last_q <= {RQ_W{1'b0}};
          fill_q <= 1'b0;
          log_q <= 1'b0;
          log_code_q <= LOG_NONE;
        end else begin
          if (sch_fau_fill_pick_valid && (sch_fau_fill_pick == ME)) begin
            fill_q <= 1'b0;
          end
          if (sch_fau_log_pick_valid && (sch_fau_log_pick == ME)) begin
            log_q <= 1'b0;
          end

          if (ap_new_line) begin
            state_q <= sch_fau_alloc_full ? WST_NOFILL : WST_FILLING;
            fill_q  <= !sch_fau_alloc_full;
            err_q   <= SCH_MEM_OK;
          end else if (full_store) begin
            state_q <= WST_RESIDENT;
          end else if (run_end) begin
            if (after_empty && !sch_fau_issue_move) begin
              state_q <= WST_ABSENT;
            end else begin
              state_q <= WST_FILLING;
              fill_q  <= 1'b1;
            end
          end else if (fill_bad) begin
            log_q <= 1'b1;
            log_code_q <= (sch_mem_fau_rdrsp_err == SCH_MEM_POISON) ? LOG_FILL_POISON :
                LOG_FILL_SLVERR;
            if (waiting) begin
              state_q <= WST_FAILED;
              err_q   <= sch_mem_fau_rdrsp_err;
              last_q  <= tail_q;
            end else if (ap_hit) begin
              fill_q <= 1'b1;
            end else begin
              state_q <= WST_ABSENT;
            end
          end else if (fill_done) begin
            state_q <= WST_RESIDENT;
          end else if (lost_done) begin
            state_q <= queued ? WST_FILLING : WST_ABSENT;
            fill_q  <= queued;
          end

          // Log the lost line and drop its data
          if (lost) begin
            state_q <= WST_LOST;
            log_q <= 1'b1;
            log_code_q <= LOG_LINE_LOST;
          end
        end
      end

      // Register the line-ok flag
      // The flag is loaded with the line-ok decode of the next state, to keep
      // the decode off the issue pick. Its terms follow the priority of the
      // line state above, and the way checker asserts that it always equals
      // the decode of the state, so a new transition there must be added here.
      reg line_ok_q;
      reg head_full_next;
      integer f;

      always @(*) begin
        head_full_next = head_full_q;
        for (f = 0; f < HEADSETS; f = f + 1) begin
          if (ck_valid[f] && (ck_way[f] == ME)) begin
            head_full_next = ck_full[f];
          end
        end
      end

      wire state_ok_next = (state_q == WST_RESIDENT) || (state_q == WST_FAILED) ||
          ((state_q == WST_NOFILL) && head_full_next);
      wire line_ok_next = !lost && (ap_new_line ? (sch_fau_alloc_full && head_full_next) :
          (full_store || (!run_end && (fill_bad ? waiting : (fill_done || state_ok_next)))));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          line_ok_q <= 1'b0;
        end else begin
          line_ok_q <= line_ok_next;
        end
      end

      // Writes in flight, flush marks and dirty lines
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          writes_q <= {WCOUNT_W{1'b0}};
          flush_q  <= {WCOUNT_W{1'b0}};
          dirty_q  <= 1'b0;
          wrback_q <= 1'b0;
        end else begin
          writes_q <= writes_next;
          if (sch_fau_maint_flush_start) begin
            flush_q <= writes_next;
          end else if (acked && (flush_q != {WCOUNT_W{1'b0}})) begin
            flush_q <= flush_q - 1'b1;
          end
          // Owe no rewrite of a line that is leaving
          if (acked) begin
            dirty_q  <= sch_fau_dp_wrack_err && !wrback_q && (state_q != WST_LOST);
            wrback_q <= 1'b0;
          end
          if (sch_fau_wrback_valid && sch_fau_wrback_ways[gw]) begin
            wrback_q <= 1'b1;
          end
        end
      end

      // Flag a way with no write in flight
      // The flag is loaded from the next count, to keep the count compare off
      // the move check of the issue pick.
      reg no_writes_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          no_writes_q <= 1'b1;
        end else begin
          no_writes_q <= writes_next == {WCOUNT_W{1'b0}};
        end
      end

      assign sch_fau_queue_valid[gw] = valid_q;
      assign sch_fau_queue_head[gw*RQ_W+:RQ_W] = head_q;
      assign sch_fau_queue_tail[gw*RQ_W+:RQ_W] = tail_q;
      assign sch_fau_queue_tail_slot[gw] = tail_slot_q;
      assign sch_fau_queue_ready[gw] = ready_q;
      assign sch_fau_queue_held[gw] = held_q;
      assign sch_fau_queue_head_pair[gw] = head_pair_q;
      assign sch_fau_queue_head_move[gw] = head_move_q;
      assign sch_fau_queue_head_full[gw] = head_full_q;
      assign sch_fau_queue_head_way0[gw*WAY_W+:WAY_W] = head_way0_q;
      assign sch_fau_queue_head_way1[gw*WAY_W+:WAY_W] = head_way1_q;
      assign sch_fau_queue_blocked[gw] = blocked_q;
      assign sch_fau_line_err[gw*SCH_MEM_ERR_W+:SCH_MEM_ERR_W] = err_q;
      assign sch_fau_fill_pend[gw] = fill_q;
      assign sch_fau_line_dirty[gw] = dirty_q;
      assign sch_fau_wrback_pend[gw] = wrback_q;
      assign sch_fau_log_code[gw*2+:2] = log_code_q;
      assign sch_fau_log_pend[gw] = log_q;
      assign sch_fau_line_ok[gw] = line_ok_q;
      assign line_state_ok[gw] = (state_q == WST_RESIDENT) || (state_q == WST_FAILED) ||
          ((state_q == WST_NOFILL) && head_full_q);
      assign sch_fau_no_writes[gw] = no_writes_q;
      assign filling[gw] = state_q == WST_FILLING;
      assign leaving[gw] = state_q == WST_LOST;
      assign sch_fau_line_failed[gw] = state_q == WST_FAILED;
      assign flush_left[gw] = flush_q != {WCOUNT_W{1'b0}};
    end
  endgenerate

  // Keep issued ways pinned for 16 to 32 cycles, until the datapath has posted their writes
  reg [WAYS-1:0] guard_new;
  reg [WAYS-1:0] guard_old;
  reg [EPOCH_W-1:0] epoch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch <= {EPOCH_W{1'b0}};
      guard_new <= {WAYS{1'b0}};
      guard_old <= {WAYS{1'b0}};
    end else begin
      epoch <= epoch + 1'b1;
      if (epoch == {EPOCH_W{1'b1}}) begin
        guard_old <= guard_new;
        guard_new <= sch_fau_pin_set;
      end else begin
        guard_new <= guard_new | sch_fau_pin_set;
      end
    end
  end

  // Summarize the ways that allocation must not evict
  assign sch_fau_pinned = guard_new | guard_old;
  assign sch_fau_way_busy = sch_fau_pinned | filling | leaving | ~sch_fau_no_writes | sch_fau_line_dirty |
      sch_fau_wrback_pend | sch_fau_log_pend | sch_fau_fill_pend | sch_fau_queue_held;
  assign sch_fau_flush_pending = |flush_left;

endmodule
