// sch_fau allocation proof harness
module sch_fau_alloc_formal (
    input wire clk,

    // Front-end requests
    input wire       host_go,
    input wire       host_write,
    input wire       host_full,
    input wire [2:0] host_line,
    input wire       far_go,
    input wire [2:0] far_op,
    input wire [2:0] far_line0,
    input wire [2:0] far_line1,
    input wire       eng_go,
    input wire [2:0] eng_op,
    input wire [2:0] eng_line0,
    input wire [2:0] eng_line1,

    // Scheduler
    input wire [ 7:0] busy_in,
    input wire [ 3:0] leave_go,
    input wire [11:0] leave_way_in,
    input wire [ 1:0] rqfree_go,
    input wire [ 5:0] rqfree_rqid_in
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_fau_uop.vh"

  // Sizes given to the unit by the proof script
  localparam integer LINES = 8;
  localparam integer SET_WAYS = 4;
  localparam integer LCT_ENTRIES = 4;
  localparam integer HOST_RESERVE = 2;
  localparam integer RIDS = 8;
  localparam integer GENERAL_ENTRIES = LCT_ENTRIES - HOST_RESERVE;
  localparam integer WAY_W = 3;
  localparam integer RQID_W = 3;
  localparam integer SLOTS = SCH_FAU_WAIT_SLOTS;
  localparam integer SLOT_W = SCH_FAU_WAIT_SLOT_W;
  localparam integer COUNT_W = 4;
  localparam integer USED_W = 4;

`ifdef PROGRESS
  // Scheduler service bounds assumed at the cut and the claim bound proved
  localparam integer QUEUE_BOUND = 12;
  localparam integer BUSY_BOUND = 6;
  localparam integer CLAIM_BOUND = 48;
`endif

  // Eight lines, six of them in set 0, so that one set can be fully held
  function [SCH_LINE_W-1:0] line_of;
    input [2:0] sel;
    begin
      if (sel < 3'd6) line_of = {{(SCH_LINE_W - 3) {1'b0}}, sel} << 1;
      else line_of = ({{(SCH_LINE_W - 3) {1'b0}}, sel - 3'd6} << 1) | 1;
    end
  endfunction

  // Reset in the first two cycles only
  reg [1:0] start;
  wire rst_n = start[1];
  initial start = 2'b00;

  always @(posedge clk) begin
    start <= {start[0], 1'b1};
  end

  // Front-end sources
  // cut front-end->alloc: a request holds valid and its fields until ready
  // cut front-end->alloc: src names the front-end, host requests are single-line, a pair names two lines
  // cut front-end->alloc: a single-line request names its line in both line fields

  // Host source
  wire host_ready;
  reg host_valid;
  reg [SCH_UOP_W-1:0] host_op;
  reg host_full_q;
  reg [2:0] host_sel;

  always @(posedge clk) begin
    if (!rst_n) begin
      host_valid <= 1'b0;
    end else if (!host_valid || host_ready) begin
      host_valid <= host_go;
      host_op <= host_write ? SCH_UOP_WRITE : SCH_UOP_READ;
      host_full_q <= host_write && host_full;
      host_sel <= host_line;
    end
  end

  // Far-atomic source
  wire far_ready;
  reg far_valid;
  reg [SCH_UOP_W-1:0] far_uop;
  reg [2:0] far_sel0;
  reg [2:0] far_sel1;
  wire far_two = far_uop == SCH_UOP_READ2;
  wire far_pair = far_two && far_sel0 != far_sel1;

  always @(posedge clk) begin
    if (!rst_n) begin
      far_valid <= 1'b0;
    end else if (!far_valid || far_ready) begin
      far_valid <= far_go;
      case (far_op)
        3'd0: far_uop <= SCH_UOP_CAS64;
        3'd1: far_uop <= SCH_UOP_CAS128;
        3'd2: far_uop <= SCH_UOP_FAA64;
        3'd3: far_uop <= SCH_UOP_SWAP64;
        default: far_uop <= SCH_UOP_READ2;
      endcase
      far_sel0 <= far_line0;
      far_sel1 <= far_op[2] ? far_line1 : far_line0;
    end
  end

  // Engine source
  wire eng_ready;
  reg eng_valid;
  reg [SCH_UOP_W-1:0] eng_uop;
  reg [2:0] eng_sel0;
  reg [2:0] eng_sel1;
  wire eng_two = eng_uop == SCH_UOP_RD2 || eng_uop == SCH_UOP_MOVE;
  wire eng_pair = eng_two && eng_sel0 != eng_sel1;

  always @(posedge clk) begin
    if (!rst_n) begin
      eng_valid <= 1'b0;
    end else if (!eng_valid || eng_ready) begin
      eng_valid <= eng_go;
      case (eng_op)
        3'd0: eng_uop <= SCH_UOP_RD1;
        3'd1: eng_uop <= SCH_UOP_RD2;
        3'd2: eng_uop <= SCH_UOP_CAS;
        3'd3: eng_uop <= SCH_UOP_KCU;
        3'd4: eng_uop <= SCH_UOP_KCC;
        default: eng_uop <= SCH_UOP_MOVE;
      endcase
      eng_sel0 <= eng_line0;
      eng_sel1 <= (eng_op == 3'd1 || eng_op >= 3'd5) ? eng_line1 : eng_line0;
    end
  end

  // Scheduler inputs
  wire [WAY_W-1:0] leave_way[0:3];
  assign leave_way[0] = leave_way_in[2:0];
  assign leave_way[1] = leave_way_in[5:3];
  assign leave_way[2] = leave_way_in[8:6];
  assign leave_way[3] = leave_way_in[11:9];
  wire [RQID_W-1:0] rqfree_rqid0 = rqfree_rqid_in[2:0];
  wire [RQID_W-1:0] rqfree_rqid1 = rqfree_rqid_in[5:3];

  // Allocation stage between the two parts
  wire a1_valid;
  wire a1_sweep;
  wire [1:0] a1_src;
  wire [2:0] a1_slot;
  wire [RQID_W-1:0] a1_rqid;
  wire [SCH_UOP_W-1:0] a1_op;
  wire [SCH_LINE_W-1:0] a1_line0;
  wire [SCH_LINE_W-1:0] a1_line1;
  wire a1_pair;
  wire a1_full;
  wire a1_host;
  wire [SCH_LINE_W-1:0] a1_mask;
  wire a1_kill;
  wire a2_fail;
  wire a2_commit;
  wire [1:0] a2_src;
  wire [2:0] a2_slot;
  wire accept_fire;
  wire [SLOT_W-1:0] accept_slot;

  // Allocation results to the scheduler
  wire alloc_valid;
  wire [RQID_W-1:0] alloc_rqid;
  wire alloc_pair;
  wire alloc_move;
  wire alloc_full;
  wire [WAY_W-1:0] alloc_way0;
  wire [WAY_W-1:0] alloc_way1;
  wire alloc_hit0;
  wire alloc_hit1;
  wire alloc_new0;
  wire alloc_new1;
  wire [SCH_LINE_W-1:0] alloc_line0;
  wire [SCH_LINE_W-1:0] alloc_line1;

  // The proof script gives both parts the sizes above before this file is read
  sch_fau_alloc_in u_in (
      .clk(clk),
      .rst_n(rst_n),
      .sch_fau_host_ureq_valid(host_valid),
      .sch_fau_host_ureq_src(SCH_FAU_SRC_HOST),
      .sch_fau_host_ureq_rid({SCH_FAU_RID_W{1'b0}}),
      .sch_fau_host_ureq_op(host_op),
      .sch_fau_host_ureq_line0(line_of(host_sel)),
      .sch_fau_host_ureq_line1(line_of(host_sel)),
      .sch_fau_host_ureq_pair(1'b0),
      .sch_fau_host_ureq_off0(3'd0),
      .sch_fau_host_ureq_off1(3'd0),
      .sch_fau_host_ureq_wide(1'b0),
      .sch_fau_host_ureq_opa({SCH_SLOTDATA_W{1'b0}}),
      .sch_fau_host_ureq_opb({SCH_SLOTDATA_W{1'b0}}),
      .sch_fau_host_ureq_wdata({SCH_DATA_W{1'b0}}),
      .sch_fau_host_ureq_wstrb({SCH_STRB_W{1'b0}}),
      .sch_fau_host_ureq_full(host_full_q),
      .sch_fau_alloc_host_ready(host_ready),
      .sch_fau_far_ureq_valid(far_valid),
      .sch_fau_far_ureq_src(SCH_FAU_SRC_FAR),
      .sch_fau_far_ureq_rid({SCH_FAU_RID_W{1'b0}}),
      .sch_fau_far_ureq_op(far_uop),
      .sch_fau_far_ureq_line0(line_of(far_sel0)),
      .sch_fau_far_ureq_line1(line_of(far_sel1)),
      .sch_fau_far_ureq_pair(far_pair),
      .sch_fau_far_ureq_off0(3'd0),
      .sch_fau_far_ureq_off1(3'd0),
      .sch_fau_far_ureq_wide(1'b0),
      .sch_fau_far_ureq_opa({SCH_SLOTDATA_W{1'b0}}),
      .sch_fau_far_ureq_opb({SCH_SLOTDATA_W{1'b0}}),
      .sch_fau_far_ureq_wdata({SCH_DATA_W{1'b0}}),
      .sch_fau_far_ureq_wstrb({SCH_STRB_W{1'b0}}),
      .sch_fau_far_ureq_full(1'b0),
      .sch_fau_alloc_far_ready(far_ready),
      .sch_fau_eng_ureq_valid(eng_valid),
      .sch_fau_eng_ureq_src(SCH_FAU_SRC_ENG),
      .sch_fau_eng_ureq_rid({SCH_FAU_RID_W{1'b0}}),
      .sch_fau_eng_ureq_op(eng_uop),
      .sch_fau_eng_ureq_line0(line_of(eng_sel0)),
      .sch_fau_eng_ureq_line1(line_of(eng_sel1)),
      .sch_fau_eng_ureq_pair(eng_pair),
      .sch_fau_eng_ureq_off0(3'd0),
      .sch_fau_eng_ureq_off1(3'd0),
      .sch_fau_eng_ureq_wide(1'b0),
      .sch_fau_eng_ureq_opa({SCH_SLOTDATA_W{1'b0}}),
      .sch_fau_eng_ureq_opb({SCH_SLOTDATA_W{1'b0}}),
      .sch_fau_eng_ureq_wdata({SCH_DATA_W{1'b0}}),
      .sch_fau_eng_ureq_wstrb({SCH_STRB_W{1'b0}}),
      .sch_fau_eng_ureq_full(1'b0),
      .sch_fau_alloc_eng_ready(eng_ready),
      .sch_fau_sched_rs_ren(1'b0),
      .sch_fau_sched_rs_rqid({RQID_W{1'b0}}),
      .sch_fau_alloc_rs_src(),
      .sch_fau_alloc_rs_rid(),
      .sch_fau_alloc_rs_op(),
      .sch_fau_alloc_rs_line0(),
      .sch_fau_alloc_rs_line1(),
      .sch_fau_alloc_rs_pair(),
      .sch_fau_alloc_rs_off0(),
      .sch_fau_alloc_rs_off1(),
      .sch_fau_alloc_rs_wide(),
      .sch_fau_alloc_rs_opa(),
      .sch_fau_alloc_rs_opb(),
      .sch_fau_alloc_rs_wdata(),
      .sch_fau_alloc_rs_wstrb(),
      .sch_fau_sched_rqfree0_valid(rqfree_go[0]),
      .sch_fau_sched_rqfree0_rqid(rqfree_rqid0),
      .sch_fau_sched_rqfree1_valid(rqfree_go[1]),
      .sch_fau_sched_rqfree1_rqid(rqfree_rqid1),
      .sch_fau_maint_sweep_valid(1'b0),
      .sch_fau_maint_sweep_set(1'b0),
      .sch_fau_maint_sweep_base({SCH_LINE_W{1'b0}}),
      .sch_fau_maint_sweep_mask({SCH_LINE_W{1'b0}}),
      .sch_fau_alloc_sweep_ready(),
      .sch_fau_a2_fail(a2_fail),
      .sch_fau_a2_commit(a2_commit),
      .sch_fau_a2_src(a2_src),
      .sch_fau_a2_slot(a2_slot),
      .sch_fau_a1_valid(a1_valid),
      .sch_fau_a1_sweep(a1_sweep),
      .sch_fau_a1_src(a1_src),
      .sch_fau_a1_slot(a1_slot),
      .sch_fau_a1_rqid(a1_rqid),
      .sch_fau_a1_op(a1_op),
      .sch_fau_a1_line0(a1_line0),
      .sch_fau_a1_line1(a1_line1),
      .sch_fau_a1_pair(a1_pair),
      .sch_fau_a1_full(a1_full),
      .sch_fau_a1_host(a1_host),
      .sch_fau_a1_mask(a1_mask),
      .sch_fau_a1_kill(a1_kill),
      .sch_fau_accept_fire(accept_fire),
      .sch_fau_accept_slot(accept_slot)
  );

  sch_fau_alloc u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .sch_fau_a1_valid(a1_valid),
      .sch_fau_a1_sweep(a1_sweep),
      .sch_fau_a1_src(a1_src),
      .sch_fau_a1_slot(a1_slot),
      .sch_fau_a1_rqid(a1_rqid),
      .sch_fau_a1_op(a1_op),
      .sch_fau_a1_line0(a1_line0),
      .sch_fau_a1_line1(a1_line1),
      .sch_fau_a1_pair(a1_pair),
      .sch_fau_a1_full(a1_full),
      .sch_fau_a1_host(a1_host),
      .sch_fau_a1_mask(a1_mask),
      .sch_fau_a1_kill(a1_kill),
      .sch_fau_a2_fail(a2_fail),
      .sch_fau_a2_commit(a2_commit),
      .sch_fau_a2_src(a2_src),
      .sch_fau_a2_slot(a2_slot),
      .sch_fau_accept_fire(accept_fire),
      .sch_fau_accept_slot(accept_slot),
      .sch_fau_alloc_valid(alloc_valid),
      .sch_fau_alloc_rqid(alloc_rqid),
      .sch_fau_alloc_pair(alloc_pair),
      .sch_fau_alloc_move(alloc_move),
      .sch_fau_alloc_full(alloc_full),
      .sch_fau_alloc_way0(alloc_way0),
      .sch_fau_alloc_way1(alloc_way1),
      .sch_fau_alloc_hit0(alloc_hit0),
      .sch_fau_alloc_hit1(alloc_hit1),
      .sch_fau_alloc_new0(alloc_new0),
      .sch_fau_alloc_new1(alloc_new1),
      .sch_fau_alloc_line0(alloc_line0),
      .sch_fau_alloc_line1(alloc_line1),
      .sch_fau_sched_tag_way({WAY_W{1'b0}}),
      .sch_fau_alloc_tag_line(),
      .sch_fau_sched_busy(busy_in),
      .sch_fau_sched_issue_leave0_valid(leave_go[0]),
      .sch_fau_sched_issue_leave0_way(leave_way[0]),
      .sch_fau_sched_issue_leave1_valid(leave_go[1]),
      .sch_fau_sched_issue_leave1_way(leave_way[1]),
      .sch_fau_sched_release_leave0_valid(leave_go[2]),
      .sch_fau_sched_release_leave0_way(leave_way[2]),
      .sch_fau_sched_release_leave1_valid(leave_go[3]),
      .sch_fau_sched_release_leave1_way(leave_way[3]),
      .sch_fau_alloc_inval_busy()
  );

  // State inside the parts, tied to their nets by the proof script after
  // flattening, because the parts are read by the Verilog frontend
  wire probe_a2_valid;
  wire probe_a2_sweep;
  wire [RQID_W-1:0] probe_a2_rqid;
  wire [SCH_UOP_W-1:0] probe_a2_op;
  wire [SCH_LINE_W-1:0] probe_a2_line0;
  wire [SCH_LINE_W-1:0] probe_a2_line1;
  wire probe_a2_pair;
  wire probe_a2_host;
  wire [1:0] probe_need_entries;
  wire probe_last_valid;
  wire [WAY_W-1:0] probe_last_way0;
  wire [WAY_W-1:0] probe_last_way1;
  wire probe_last_new0;
  wire probe_last_new1;
  wire probe_last_pair;
  wire [SCH_LINE_W-1:0] probe_last_line0;
  wire [SCH_LINE_W-1:0] probe_last_line1;
  wire probe_claim_valid;
  wire [SLOT_W-1:0] probe_claim_slot;
  wire probe_claim_host;
  wire [1:0] probe_claim_entries;
  wire [LINES-1:0] probe_tag_valid;
  wire [LINES-1:0] probe_drain;
  wire [LINES-1:0] probe_entry;
  wire [LINES*COUNT_W-1:0] probe_count;
  wire [LINES-1:0] probe_count_pending;
  wire [USED_W:0] probe_used_base;
  wire [1:0] probe_used_add;
  wire [USED_W:0] probe_used_bound;
  wire [2:0] probe_freed;
  wire probe_tw_valid0;
  wire probe_tw_valid1;
  wire [WAY_W-1:0] probe_tw_way0;
  wire [WAY_W-1:0] probe_tw_way1;
  wire [SCH_LINE_W-1:0] probe_tw_line0;
  wire [SCH_LINE_W-1:0] probe_tw_line1;
  wire [LINES*SCH_LINE_W-1:0] probe_bank;
  wire [SLOTS*SLOTS-1:0] probe_older;
  wire [RIDS*RQID_W-1:0] probe_free_list;
  wire [RQID_W-1:0] probe_free_rd;
  wire [RQID_W-1:0] probe_free_wr;
  wire [RQID_W-1:0] probe_free_head;
  wire [RQID_W:0] probe_free_count;
  wire [2*3-1:0] probe_slot_wr;
  wire [2*3-1:0] probe_slot_head;
  wire [2*3-1:0] probe_slot_issue;
  wire [8*SCH_LINE_W-1:0] probe_slot_line0;
  wire [8*SCH_LINE_W-1:0] probe_slot_line1;
  wire [7:0] probe_slot_pair;
  wire [7:0] probe_slot_host;
  wire [8*RQID_W-1:0] probe_slot_rqid;
  wire [8*SCH_UOP_W-1:0] probe_slot_op;
  wire [7:0] probe_eng_used;
  wire [7:0] probe_eng_flight;
  wire [7:0] probe_eng_pair;
  wire [64-1:0] probe_eng_older;
  wire [64-1:0] probe_eng_dep;
  wire [8*SCH_LINE_W-1:0] probe_eng_line0;
  wire [8*SCH_LINE_W-1:0] probe_eng_line1;
  wire [8*RQID_W-1:0] probe_eng_rqid;
  wire [8*SCH_UOP_W-1:0] probe_eng_op;
  wire [8*3-1:0] probe_eng_wait;
  wire probe_fail_q;
  wire [1:0] probe_fail_src_q;
  wire [2:0] probe_fail_slot_q;
  wire probe_drop_q;
  wire [2:0] probe_drop_slot_q;
  wire probe_running;
  wire [1:0] probe_accept_last;
  wire [1:0] probe_pick_last;
  wire probe_a2_elder;
  wire [SET_WAYS-1:0] probe_a2_hitvec0;
  wire [SET_WAYS-1:0] probe_a2_hitvec1;
  wire [3:0] probe_a2_eq;
  wire [3:0] probe_a2_prior_eq;
  wire probe_prior_valid;
  wire [WAY_W-1:0] probe_prior_way0;
  wire [WAY_W-1:0] probe_prior_way1;
  wire probe_prior_new0;
  wire probe_prior_new1;
  wire probe_prior_pair;
  wire [3:0] probe_gone_valid;
  wire [4*WAY_W-1:0] probe_gone_way;

  genvar gw;

  // Ones in an eight-bit vector
  function [3:0] ones8;
    input [7:0] bits;
    integer b;
    begin
      ones8 = 4'd0;
      for (b = 0; b < 8; b = b + 1) ones8 = ones8 + {3'd0, bits[b]};
    end
  endfunction

  // Reference: queue length of each way as the scheduler holds it
  reg [COUNT_W-1:0] ref_queue[0:LINES-1];
  reg [2:0] leaves_of[0:LINES-1];
  integer w;
  integer v;
  integer n;

  always @(*) begin
    for (w = 0; w < LINES; w = w + 1) begin
      leaves_of[w] = 3'd0;
      for (n = 0; n < 4; n = n + 1) begin
        if (leave_go[n] && leave_way[n] == w) leaves_of[w] = leaves_of[w] + 3'd1;
      end
    end
  end

  wire [LINES-1:0] alloc_adds;
  generate
    for (gw = 0; gw < LINES; gw = gw + 1) begin : gen_adds
      assign alloc_adds[gw] = alloc_valid && (alloc_way0 == gw || (alloc_pair && alloc_way1 == gw));
    end
  endgenerate

  always @(posedge clk) begin
    for (w = 0; w < LINES; w = w + 1) begin
      if (!rst_n) ref_queue[w] <= {COUNT_W{1'b0}};
      else ref_queue[w] <= ref_queue[w] + {3'd0, alloc_adds[w]} - {1'b0, leaves_of[w]};
    end
  end

  // Reference: line tagged in each way, as the allocation results name it
  reg [SCH_LINE_W-1:0] ref_tag[0:LINES-1];
  reg [SCH_LINE_W-1:0] tag_now[0:LINES-1];

  always @(*) begin
    for (w = 0; w < LINES; w = w + 1) begin
      tag_now[w] = ref_tag[w];
      if (alloc_valid && !alloc_hit0 && alloc_way0 == w) tag_now[w] = alloc_line0;
      if (alloc_valid && alloc_pair && !alloc_hit1 && alloc_way1 == w) tag_now[w] = alloc_line1;
    end
  end

  always @(posedge clk) begin
    for (w = 0; w < LINES; w = w + 1) ref_tag[w] <= tag_now[w];
  end

  // Reference: request ids the scheduler holds
  reg [RIDS-1:0] ref_held;

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_held <= {RIDS{1'b0}};
    end else begin
      if (alloc_valid) ref_held[alloc_rqid] <= 1'b1;
      if (rqfree_go[0]) ref_held[rqfree_rqid0] <= 1'b0;
      if (rqfree_go[1]) ref_held[rqfree_rqid1] <= 1'b0;
    end
  end

  // Reference: waiting requests by slot, with their acceptance order
  reg [SLOTS-1:0] ref_used;
  reg [RQID_W-1:0] ref_rqid[0:SLOTS-1];
  reg [2:0] ref_sel0[0:SLOTS-1];
  reg [2:0] ref_sel1[0:SLOTS-1];
  reg [SLOTS-1:0] ref_pair;
  reg [SLOTS-1:0] ref_host;
  reg [SLOTS-1:0] ref_move;
  wire [SLOTS-1:0] ref_before[0:SLOTS-1];
  wire [SLOT_W-1:0] a1_wait = {a1_src[1], a1_slot};
  wire [SLOT_W-1:0] a2_wait = {a2_src[1], a2_slot};
  reg [2:0] accept_sel0;
  reg [2:0] accept_sel1;
  reg accept_pair;
  reg accept_host;
  reg accept_move;

  always @(*) begin
    if (host_ready) begin
      accept_sel0 = host_sel;
      accept_sel1 = host_sel;
      accept_pair = 1'b0;
      accept_host = 1'b1;
      accept_move = 1'b0;
    end else if (far_ready) begin
      accept_sel0 = far_sel0;
      accept_sel1 = far_sel1;
      accept_pair = far_pair;
      accept_host = !far_two;
      accept_move = 1'b0;
    end else begin
      accept_sel0 = eng_sel0;
      accept_sel1 = eng_sel1;
      accept_pair = eng_pair;
      accept_host = 1'b0;
      accept_move = eng_uop == SCH_UOP_MOVE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_used <= {SLOTS{1'b0}};
    end else begin
      if (a2_commit) ref_used[a2_wait] <= 1'b0;
      if (accept_fire) begin
        ref_used[accept_slot] <= 1'b1;
        ref_rqid[accept_slot] <= probe_free_head;
        ref_sel0[accept_slot] <= accept_sel0;
        ref_sel1[accept_slot] <= accept_sel1;
        ref_pair[accept_slot] <= accept_pair;
        ref_host[accept_slot] <= accept_host;
        ref_move[accept_slot] <= accept_move;
      end
    end
  end

  // Rows of the acceptance order: the slots accepted before each slot
  generate
    for (gw = 0; gw < SLOTS; gw = gw + 1) begin : gen_before
      reg [SLOTS-1:0] row;

      always @(posedge clk) begin
        if (accept_fire && accept_slot == gw) begin
          row <= ref_used & ~((a2_commit ? 16'd1 : 16'd0) << a2_wait);
        end else if (accept_fire) begin
          row[accept_slot] <= 1'b0;
        end
      end

      assign ref_before[gw] = row;
    end
  endgenerate

  function shares_line;
    input [SLOT_W-1:0] a;
    input [SLOT_W-1:0] b;
    begin
      shares_line = ref_sel0[a] == ref_sel0[b] || (ref_pair[b] && ref_sel0[a] == ref_sel1[b]) ||
          (ref_pair[a] && ref_sel1[a] == ref_sel0[b]) ||
          (ref_pair[a] && ref_pair[b] && ref_sel1[a] == ref_sel1[b]);
    end
  endfunction

  // Request ids in use: waiting, passed on this cycle, or held by the scheduler
  reg [RIDS-1:0] rqid_waiting;
  reg [RIDS-1:0] rqid_busy;

  always @(*) begin
    rqid_waiting = {RIDS{1'b0}};
    for (v = 0; v < SLOTS; v = v + 1) begin
      if (ref_used[v]) rqid_waiting[ref_rqid[v]] = 1'b1;
    end
    rqid_busy = rqid_waiting | ref_held;
    if (alloc_valid) rqid_busy[alloc_rqid] = 1'b1;
  end

  // Busy ways of the cycle before
  reg [LINES-1:0] busy_last;

  always @(posedge clk) begin
    if (!rst_n) busy_last <= {LINES{1'b0}};
    else busy_last <= busy_in;
  end

  // Request ids the scheduler keeps after this cycle's returns
  reg [RIDS-1:0] held_after;

  always @(*) begin
    held_after = ref_held;
    if (rqfree_go[0]) held_after[rqfree_rqid0] = 1'b0;
    if (rqfree_go[1]) held_after[rqfree_rqid1] = 1'b0;
  end

  // Scheduler rules at the cut
  always @(*) begin
    if (rst_n) begin
      for (w = 0; w < LINES; w = w + 1) begin
        // cut sched->alloc: a request leaves only a queue it is in
        assume ({1'b0, leaves_of[w]} <= ref_queue[w]);
        // cut sched->alloc: a request id comes back only after its request left every queue
        assume (ref_queue[w] - {1'b0, leaves_of[w]} <= ones8(held_after));
        // cut sched->alloc: a way becomes busy only while requests are queued on it
        if (busy_in[w] && !busy_last[w]) assume (ref_queue[w] != 0 || alloc_adds[w]);
      end
      // cut sched->alloc: a request id is returned once, after its allocation
      if (rqfree_go[0]) assume (ref_held[rqfree_rqid0]);
      if (rqfree_go[1]) assume (ref_held[rqfree_rqid1]);
      if (rqfree_go == 2'b11) assume (rqfree_rqid0 != rqfree_rqid1);
    end
  end


  wire [3:0] entries_used = ones8(probe_entry);
  wire [3:0] rqids_busy = ones8(rqid_busy);

  // Nets of the tables, unpacked
  wire [COUNT_W-1:0] count_of[0:LINES-1];
  wire [SCH_LINE_W-1:0] bank_of[0:LINES-1];
  wire [SCH_LINE_W-1:0] bank_now[0:LINES-1];
  wire [SLOTS-1:0] older_of[0:SLOTS-1];
  wire [RQID_W-1:0] free_of[0:RIDS-1];
  wire [SCH_LINE_W-1:0] slot_line0_of[0:7];
  wire [SCH_LINE_W-1:0] slot_line1_of[0:7];
  wire [RQID_W-1:0] slot_rqid_of[0:7];
  wire [SCH_UOP_W-1:0] slot_op_of[0:7];
  wire [SCH_UOP_W-1:0] eng_op_of[0:7];
  wire [7:0] eng_older_of[0:7];
  wire [7:0] eng_dep_of[0:7];
  wire [SCH_LINE_W-1:0] eng_line0_of[0:7];
  wire [SCH_LINE_W-1:0] eng_line1_of[0:7];
  wire [RQID_W-1:0] eng_rqid_of[0:7];

  generate
    for (gw = 0; gw < LINES; gw = gw + 1) begin : gen_way
      assign count_of[gw] = probe_count[gw*COUNT_W+:COUNT_W];
      assign bank_of[gw] = probe_bank[gw*SCH_LINE_W+:SCH_LINE_W];
      assign bank_now[gw] = (probe_tw_valid1 && probe_tw_way1 == gw) ? probe_tw_line1 :
          (probe_tw_valid0 && probe_tw_way0 == gw) ? probe_tw_line0 : bank_of[gw];
    end
    for (gw = 0; gw < SLOTS; gw = gw + 1) begin : gen_slot
      assign older_of[gw] = probe_older[gw*SLOTS+:SLOTS];
    end
    for (gw = 0; gw < 8; gw = gw + 1) begin : gen_eight
      assign free_of[gw] = probe_free_list[gw*RQID_W+:RQID_W];
      assign slot_line0_of[gw] = probe_slot_line0[gw*SCH_LINE_W+:SCH_LINE_W];
      assign slot_line1_of[gw] = probe_slot_line1[gw*SCH_LINE_W+:SCH_LINE_W];
      assign slot_rqid_of[gw] = probe_slot_rqid[gw*RQID_W+:RQID_W];
      assign slot_op_of[gw] = probe_slot_op[gw*SCH_UOP_W+:SCH_UOP_W];
      assign eng_op_of[gw] = probe_eng_op[gw*SCH_UOP_W+:SCH_UOP_W];
      assign eng_older_of[gw] = probe_eng_older[gw*8+:8];
      assign eng_dep_of[gw] = probe_eng_dep[gw*8+:8];
      assign eng_line0_of[gw] = probe_eng_line0[gw*SCH_LINE_W+:SCH_LINE_W];
      assign eng_line1_of[gw] = probe_eng_line1[gw*SCH_LINE_W+:SCH_LINE_W];
      assign eng_rqid_of[gw] = probe_eng_rqid[gw*RQID_W+:RQID_W];
    end
  endgenerate

  // Ring positions of the host and far slots
  wire [2:0] ring_wr[0:1];
  wire [2:0] ring_head[0:1];
  wire [2:0] ring_issue[0:1];
  assign ring_wr[0] = probe_slot_wr[2:0];
  assign ring_wr[1] = probe_slot_wr[5:3];
  assign ring_head[0] = probe_slot_head[2:0];
  assign ring_head[1] = probe_slot_head[5:3];
  assign ring_issue[0] = probe_slot_issue[2:0];
  assign ring_issue[1] = probe_slot_issue[5:3];

  // Failures and drops of the cycle before, for the lookups they drop
  reg fail_last;
  reg [1:0] fail_last_src;
  reg [2:0] fail_last_slot;
  reg drop_last;
  reg [2:0] drop_last_slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      fail_last <= 1'b0;
      drop_last <= 1'b0;
    end else begin
      fail_last <= a2_fail;
      fail_last_src <= a2_src;
      fail_last_slot <= a2_slot;
      drop_last <= a1_kill && a1_src == SCH_FAU_SRC_ENG;
      drop_last_slot <= a1_slot;
    end
  end

  // Allocation result and departures of the cycle before
  reg alloc_valid_q;
  reg [WAY_W-1:0] alloc_way0_q;
  reg [WAY_W-1:0] alloc_way1_q;
  reg alloc_hit0_q;
  reg alloc_hit1_q;
  reg alloc_pair_q;
  reg [SCH_LINE_W-1:0] alloc_line0_q;
  reg [SCH_LINE_W-1:0] alloc_line1_q;
  reg [3:0] leave_go_q;
  reg [WAY_W-1:0] leave_way_q[0:3];

  always @(posedge clk) begin : keep_last
    integer n;
    if (!rst_n) begin
      alloc_valid_q <= 1'b0;
      leave_go_q <= 4'd0;
    end else begin
      alloc_valid_q <= alloc_valid;
      leave_go_q <= leave_go;
    end
    alloc_way0_q <= alloc_way0;
    alloc_way1_q <= alloc_way1;
    alloc_hit0_q <= alloc_hit0;
    alloc_hit1_q <= alloc_hit1;
    alloc_pair_q <= alloc_pair;
    alloc_line0_q <= alloc_line0;
    alloc_line1_q <= alloc_line1;
    for (n = 0; n < 4; n = n + 1) leave_way_q[n] <= leave_way[n];
  end

  // Ways whose tag write a lookup of this cycle's commit stage did not see
  reg [LINES-1:0] fresh;

  always @(*) begin
    fresh = {LINES{1'b0}};
    if (alloc_valid && !alloc_hit0) fresh[alloc_way0] = 1'b1;
    if (alloc_valid && alloc_pair && !alloc_hit1) fresh[alloc_way1] = 1'b1;
    if (alloc_valid_q && !alloc_hit0_q) fresh[alloc_way0_q] = 1'b1;
    if (alloc_valid_q && alloc_pair_q && !alloc_hit1_q) fresh[alloc_way1_q] = 1'b1;
  end

  wire a1_late_kill = a1_valid && fail_last && fail_last_src == a1_src && a1_src != SCH_FAU_SRC_ENG;
  wire a1_ring = a1_valid && !a1_sweep && a1_src != SCH_FAU_SRC_ENG;
  wire a2_ring = probe_a2_valid && a2_src != SCH_FAU_SRC_ENG;

  // Claim expected after this cycle's outcome
  reg claim_check;
  reg claim_expect_valid;
  reg [SLOT_W-1:0] claim_expect_slot;
  wire a2_older_than_claim = ref_before[probe_claim_slot][a2_wait];
  wire a2_claimant = probe_claim_valid && probe_claim_slot == a2_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      claim_check <= 1'b0;
    end else begin
      claim_check <= 1'b1;
      claim_expect_valid <= probe_claim_valid;
      claim_expect_slot <= probe_claim_slot;
      if (a2_fail && (!probe_claim_valid || a2_claimant || a2_older_than_claim)) begin
        claim_expect_valid <= 1'b1;
        claim_expect_slot  <= a2_wait;
      end
      if (a2_commit && a2_claimant) claim_expect_valid <= 1'b0;
    end
  end

  // Free entries of each pool, from the true count of entries in use
  wire [3:0] total_free = LCT_ENTRIES - entries_used;
  wire [3:0] general_free = (entries_used >= GENERAL_ENTRIES) ? 4'd0 : GENERAL_ENTRIES - entries_used;
  wire [3:0] claim_free = probe_claim_host ? total_free : general_free;
  wire [3:0] used_after = entries_used + {2'd0, probe_need_entries};
  wire [3:0] claim_left = probe_claim_host ? LCT_ENTRIES - used_after :
      (used_after >= GENERAL_ENTRIES) ? 4'd0 : GENERAL_ENTRIES - used_after;
  wire younger_commit = a2_commit && probe_claim_valid && !a2_claimant && !a2_older_than_claim;

  always @(*) begin : check_rules
    integer w;
    integer v;
    if (rst_n) begin
      // Exclusive line ownership
      for (w = 0; w < LINES; w = w + 1) begin
        for (v = 0; v < LINES; v = v + 1) begin
          if (w < v && w / SET_WAYS == v / SET_WAYS && probe_tag_valid[w] && probe_tag_valid[v]) begin
            assert (tag_now[w] != tag_now[v]);
          end
        end
        if (probe_entry[w]) assert (probe_tag_valid[w]);
      end

      // A request joins the way of its line or tags a way of its set
      if (alloc_valid) begin
        assert (alloc_way0[2] == alloc_line0[0]);
        if (alloc_hit0) assert (probe_tag_valid[alloc_way0] && ref_tag[alloc_way0] == alloc_line0);
        if (alloc_pair) begin
          assert (alloc_way1[2] == alloc_line1[0]);
          if (alloc_hit1) assert (probe_tag_valid[alloc_way1] && ref_tag[alloc_way1] == alloc_line1);
        end
      end

      // Two-line requests take both lines in one result, one line names way0 twice
      if (alloc_valid && alloc_pair) begin
        assert (alloc_line0 != alloc_line1);
        assert (alloc_way0 != alloc_way1);
      end
      if (alloc_valid && !alloc_pair) assert (alloc_way1 == alloc_way0 && !alloc_hit1 && !alloc_new1);

      // A new line takes a way with no queue that was not busy
      if (alloc_valid && !alloc_hit0) assert (ref_queue[alloc_way0] == 0 && !busy_last[alloc_way0]);
      if (alloc_valid && alloc_pair && !alloc_hit1) begin
        assert (ref_queue[alloc_way1] == 0 && !busy_last[alloc_way1]);
      end

      // Host reserve
      assert (entries_used <= LCT_ENTRIES);
      if (a2_commit && !probe_a2_host) begin
        assert (entries_used + {2'd0, probe_need_entries} <= GENERAL_ENTRIES ||
                probe_need_entries == 2'd0);
      end
      if (a2_commit) assert (entries_used + {2'd0, probe_need_entries} <= LCT_ENTRIES);

      // Arrival order per source, and per line among engine requests
      if (a2_commit) begin
        assert (ref_used[a2_wait]);
        assert (probe_a2_rqid == ref_rqid[a2_wait]);
        assert (probe_a2_line0 == line_of(ref_sel0[a2_wait]));
        assert (probe_a2_pair == ref_pair[a2_wait]);
        if (probe_a2_pair) assert (probe_a2_line1 == line_of(ref_sel1[a2_wait]));
        assert ((probe_a2_op == SCH_UOP_MOVE) == ref_move[a2_wait]);
        for (v = 0; v < SLOTS; v = v + 1) begin
          if (ref_used[v] && ref_before[a2_wait][v]) begin
            if (a2_src == SCH_FAU_SRC_ENG) assert (v < 8 || !shares_line(a2_wait, v));
            else assert (v[3:2] != a2_wait[3:2]);
          end
        end
      end

      // Request ids handed out once
      if (accept_fire) assert (!rqid_busy[probe_free_head]);

      // Claim to the oldest request that fails, withheld from younger ones
      if (claim_check) begin
        assert (probe_claim_valid == claim_expect_valid);
        if (claim_expect_valid) assert (probe_claim_slot == claim_expect_slot);
      end
      if (probe_claim_valid) assert (ref_used[probe_claim_slot]);
      if (younger_commit) assert (claim_left >= {2'd0, probe_claim_entries});
    end
  end

  // Helper invariants for the induction
  always @(*) begin : check_helpers
    integer w;
    integer v;
    integer n;
    if (rst_n) begin
      assert (!a1_sweep && !probe_a2_sweep);
      assert (start == 2'b11);
      assert (probe_running == claim_check);
      assert (probe_accept_last != 2'd3 && probe_pick_last != 2'd3);

      // Front-end registers hold requests of their own source
      if (host_valid) begin
        assert (host_op == SCH_UOP_READ || host_op == SCH_UOP_WRITE);
        if (host_full_q) assert (host_op == SCH_UOP_WRITE);
      end
      if (far_valid) begin
        assert (far_uop == SCH_UOP_CAS64 || far_uop == SCH_UOP_CAS128 || far_uop == SCH_UOP_FAA64 ||
                far_uop == SCH_UOP_SWAP64 || far_uop == SCH_UOP_READ2);
        if (!far_two) assert (far_sel1 == far_sel0);
      end
      if (eng_valid) begin
        assert (eng_uop == SCH_UOP_RD1 || eng_uop == SCH_UOP_RD2 || eng_uop == SCH_UOP_CAS ||
                eng_uop == SCH_UOP_KCU || eng_uop == SCH_UOP_KCC || eng_uop == SCH_UOP_MOVE);
        if (!eng_two) assert (eng_sel1 == eng_sel0);
      end

      // Failures and drops of the cycle before
      assert (probe_fail_q == fail_last);
      if (fail_last) assert (probe_fail_src_q == fail_last_src && probe_fail_slot_q == fail_last_slot);
      assert (probe_drop_q == drop_last);
      if (drop_last) assert (probe_drop_slot_q == drop_last_slot);

      // Commit records of the two cycles before
      assert (probe_prior_valid == alloc_valid_q);
      if (alloc_valid_q) begin
        assert (probe_prior_way0 == alloc_way0_q && probe_prior_new0 == !alloc_hit0_q);
        assert (probe_prior_pair == alloc_pair_q);
        if (alloc_pair_q) assert (probe_prior_way1 == alloc_way1_q && probe_prior_new1 == !alloc_hit1_q);
      end
      if (alloc_valid_q) begin
        assert (ref_tag[alloc_way0_q] == alloc_line0_q && ref_queue[alloc_way0_q] != 0);
        if (alloc_pair_q) assert (ref_tag[alloc_way1_q] == alloc_line1_q && ref_queue[alloc_way1_q] != 0);
      end
      assert (probe_tw_valid0 == (alloc_valid && !alloc_hit0));
      if (probe_tw_valid0) assert (probe_tw_way0 == alloc_way0 && probe_tw_line0 == alloc_line0);
      assert (probe_tw_valid1 == (alloc_valid && alloc_pair && !alloc_hit1));
      if (probe_tw_valid1) assert (probe_tw_way1 == alloc_way1 && probe_tw_line1 == alloc_line1);
      assert (probe_gone_valid == leave_go_q);
      for (n = 0; n < 4; n = n + 1) begin
        if (leave_go_q[n]) assert (probe_gone_way[n*WAY_W+:WAY_W] == leave_way_q[n]);
      end

      // Lookup results in the commit stage against the tags and the commits
      // the lookup did not see
      if (alloc_valid) begin
        assert (probe_a2_eq[0] == (probe_a2_line0 == alloc_line0));
        assert (probe_a2_eq[1] == (alloc_pair && probe_a2_line0 == alloc_line1));
        assert (probe_a2_eq[2] == (probe_a2_pair && probe_a2_line1 == alloc_line0));
        assert (probe_a2_eq[3] == (alloc_pair && probe_a2_pair && probe_a2_line1 == alloc_line1));
      end
      assert (probe_a2_prior_eq[0] == (alloc_valid_q && probe_a2_line0 == alloc_line0_q));
      assert (probe_a2_prior_eq[1] == (alloc_valid_q && alloc_pair_q && probe_a2_line0 == alloc_line1_q));
      assert (probe_a2_prior_eq[2] == (alloc_valid_q && probe_a2_pair && probe_a2_line1 == alloc_line0_q));
      assert (probe_a2_prior_eq[3] == (alloc_valid_q && alloc_pair_q && probe_a2_pair &&
                                       probe_a2_line1 == alloc_line1_q));
      for (n = 0; n < SET_WAYS; n = n + 1) begin
        w = {probe_a2_line0[0], n[1:0]};
        if (probe_tag_valid[w] && !fresh[w]) assert (probe_a2_hitvec0[n] == (bank_of[w] == probe_a2_line0));
        w = {probe_a2_line1[0], n[1:0]};
        if (probe_tag_valid[w] && !fresh[w]) begin
          assert (probe_a2_hitvec1[n] == (probe_a2_pair && bank_of[w] == probe_a2_line1));
        end
      end

      // Engine lookups follow the older engine requests on their lines, which
      // are ahead in the commit stage or failed or were dropped in the cycle
      // before
      for (v = 8; v < SLOTS; v = v + 1) begin
        if (probe_a2_valid && a2_src == SCH_FAU_SRC_ENG && ref_used[v] && ref_before[a2_wait][v]) begin
          assert (!shares_line(a2_wait, v));
        end
        if (a1_valid && a1_src == SCH_FAU_SRC_ENG && ref_used[v] && ref_before[a1_wait][v] &&
            shares_line(a1_wait, v)) begin
          assert ((probe_a2_valid && a2_src == SCH_FAU_SRC_ENG && a2_slot == v[2:0]) ||
                  (fail_last && fail_last_src == SCH_FAU_SRC_ENG && fail_last_slot == v[2:0]) ||
                  (drop_last && drop_last_slot == v[2:0]));
        end
      end

      // Age of the request in the commit stage against the claimant
      if (probe_a2_valid && probe_claim_valid && !a2_claimant) assert (probe_a2_elder == a2_older_than_claim);
      if (probe_claim_valid) assert (probe_claim_host == ref_host[probe_claim_slot]);

      // Retry waits of the engine pool
      for (v = 0; v < 8; v = v + 1) begin
        if (!probe_eng_used[v] || probe_eng_flight[v]) assert (probe_eng_wait[v*3+:3] == 3'd0);
      end

      // Table counts against the scheduler's queues
      for (w = 0; w < LINES; w = w + 1) begin
        assert (probe_count_pending[w] == alloc_adds[w]);
        assert (count_of[w] == ref_queue[w]);
        assert (ref_queue[w] <= ones8(ref_held));
        assert (probe_entry[w] == (count_of[w] != 0 || alloc_adds[w]));
        if (probe_drain[w]) assert (probe_tag_valid[w]);
        if (!probe_tag_valid[w]) assert (!busy_last[w]);
        if (probe_tag_valid[w]) begin
          assert (bank_now[w] == tag_now[w]);
          assert (tag_now[w][0] == w[2]);
        end
      end
      assert (probe_used_base + {3'd0, probe_used_add} - {2'd0, probe_freed} == {1'b0, entries_used});
      assert (probe_used_bound == probe_used_base + {3'd0, probe_used_add});

      // Last commit record against the result it made
      assert (probe_last_valid == alloc_valid);
      if (alloc_valid) begin
        assert (probe_last_way0 == alloc_way0 && probe_last_new0 == !alloc_hit0);
        assert (probe_last_line0 == alloc_line0 && probe_last_pair == alloc_pair);
        if (alloc_pair) begin
          assert (probe_last_way1 == alloc_way1 && probe_last_new1 == !alloc_hit1);
          assert (probe_last_line1 == alloc_line1);
        end
      end

      // Age rows against the acceptance order
      for (v = 0; v < SLOTS; v = v + 1) begin
        for (w = 0; w < SLOTS; w = w + 1) begin
          if (ref_used[v] && ref_used[w] && v != w) begin
            assert (older_of[v][w] == ref_before[v][w]);
            assert (ref_before[v][w] != ref_before[w][v]);
          end
        end
        if (ref_used[v]) assert (!ref_before[v][v] && !older_of[v][v]);
        if (ref_used[v] && ref_pair[v]) assert (ref_sel0[v] != ref_sel1[v]);
      end

      // Acceptance order of the engine slots is transitive, so the pool's
      // oldest-ready search always finds one
      for (v = 8; v < SLOTS; v = v + 1) begin
        for (w = 8; w < SLOTS; w = w + 1) begin
          for (n = 8; n < SLOTS; n = n + 1) begin
            if (ref_used[v] && ref_used[w] && ref_used[n] && ref_before[v][w] && ref_before[w][n]) begin
              assert (ref_before[v][n]);
            end
          end
        end
      end

      // Host and far rings
      for (n = 0; n < 2; n = n + 1) begin
        assert (ring_wr[n] - ring_head[n] <= 3'd4);
        assert (ring_issue[n] - ring_head[n] <= ring_wr[n] - ring_head[n]);
        assert (ring_issue[n] - ring_head[n] ==
                {2'd0, a2_ring && a2_src[0] == n} +
                {2'd0, a1_ring && a1_src[0] == n && !a1_late_kill});
        for (v = 0; v < 4; v = v + 1) begin
          assert (ref_used[4*n+v] == ({1'b0, v[1:0] - ring_head[n][1:0]} < ring_wr[n] - ring_head[n]));
          if (ref_used[4*n+v]) begin
            assert (slot_line0_of[4*n+v] == line_of(ref_sel0[4*n+v]));
            assert (slot_line1_of[4*n+v] == line_of(ref_sel1[4*n+v]));
            assert (probe_slot_pair[4*n+v] == ref_pair[4*n+v]);
            assert (probe_slot_host[4*n+v] == ref_host[4*n+v]);
            assert (slot_rqid_of[4*n+v] == ref_rqid[4*n+v]);
            assert ((slot_op_of[4*n+v] == SCH_UOP_MOVE) == ref_move[4*n+v]);
            for (w = 0; w < 4; w = w + 1) begin
              if (ref_used[4*n+w] && v != w) begin
                assert (ref_before[4*n+v][4*n+w] ==
                        ({1'b0, w[1:0] - ring_head[n][1:0]} < {1'b0, v[1:0] - ring_head[n][1:0]}));
              end
            end
          end
        end
        if (a2_ring && a2_src[0] == n) assert (a2_slot == {n[0], ring_head[n][1:0]});
        if (a1_ring && a1_src[0] == n && !a1_late_kill) begin
          assert (a1_slot == {n[0], ring_head[n][1:0] + {1'b0, a2_ring && a2_src[0] == n}});
        end
      end

      // Engine pool
      for (v = 0; v < 8; v = v + 1) begin
        assert (probe_eng_used[v] == ref_used[8+v]);
        if (ref_used[8+v]) begin
          assert (eng_line0_of[v] == line_of(ref_sel0[8+v]));
          assert (probe_eng_pair[v] == ref_pair[8+v]);
          if (ref_pair[8+v]) assert (eng_line1_of[v] == line_of(ref_sel1[8+v]));
          assert (eng_rqid_of[v] == ref_rqid[8+v]);
          assert ((eng_op_of[v] == SCH_UOP_MOVE) == ref_move[8+v]);
          assert (!ref_host[8+v]);
          for (w = 0; w < 8; w = w + 1) begin
            if (ref_used[8+w] && v != w) assert (eng_older_of[v][w] == ref_before[8+v][8+w]);
            if (v == w) assert (!eng_older_of[v][w]);
            assert (eng_dep_of[v][w] == (ref_used[8+w] && v != w && ref_before[8+v][8+w] &&
                                         shares_line(8 + v, 8 + w)));
          end
        end
        assert (probe_eng_flight[v] == ((a1_valid && !a1_sweep && a1_src == SCH_FAU_SRC_ENG && a1_slot == v) ||
                                        (probe_a2_valid && a2_src == SCH_FAU_SRC_ENG && a2_slot == v)));
      end

      // Lookup stages carry a waiting request
      if (a1_valid) begin
        assert (a1_src != 2'd3);
        assert (ref_used[a1_wait]);
        assert (a1_rqid == ref_rqid[a1_wait]);
        assert (a1_line0 == line_of(ref_sel0[a1_wait]));
        assert (a1_pair == ref_pair[a1_wait]);
        assert (a1_host == ref_host[a1_wait]);
        assert ((a1_op == SCH_UOP_MOVE) == ref_move[a1_wait]);
        if (a1_pair) assert (a1_line1 == line_of(ref_sel1[a1_wait]));
      end
      if (probe_a2_valid) begin
        assert (a2_src != 2'd3);
        assert (ref_used[a2_wait]);
        assert (probe_a2_host == ref_host[a2_wait]);
        assert (probe_a2_rqid == ref_rqid[a2_wait]);
        assert (probe_a2_line0 == line_of(ref_sel0[a2_wait]));
        assert (probe_a2_pair == ref_pair[a2_wait]);
        if (probe_a2_pair) assert (probe_a2_line1 == line_of(ref_sel1[a2_wait]));
        if (a1_valid) assert (a1_wait != a2_wait);
      end

      // Request ids: free list, waiting slots and the scheduler's
      assert ({1'b0, rqids_busy} + probe_free_count == RIDS);
      assert (probe_free_wr == probe_free_rd + probe_free_count[RQID_W-1:0]);
      if (probe_free_count != 0) assert (probe_free_head == free_of[probe_free_rd]);
      for (v = 0; v < RIDS; v = v + 1) begin
        if (v < probe_free_count) begin
          assert (!rqid_busy[free_of[probe_free_rd+v[RQID_W-1:0]]]);
          for (w = 0; w < RIDS; w = w + 1) begin
            if (w < v) assert (free_of[probe_free_rd+v[RQID_W-1:0]] != free_of[probe_free_rd+w[RQID_W-1:0]]);
          end
        end
      end
      for (v = 0; v < SLOTS; v = v + 1) begin
        if (ref_used[v]) begin
          assert (!ref_held[ref_rqid[v]]);
          if (alloc_valid) assert (alloc_rqid != ref_rqid[v]);
          for (w = 0; w < SLOTS; w = w + 1) begin
            if (ref_used[w] && v < w) assert (ref_rqid[v] != ref_rqid[w]);
          end
        end
      end
      if (alloc_valid) assert (!ref_held[alloc_rqid]);

      // Claim
      if (probe_claim_valid) assert (probe_claim_entries <= 2'd2);
    end
  end

`ifdef PROGRESS
  // Cycles each way's queue has waited for a departure, and each way with no
  // queue has stayed busy
  reg [4:0] queue_idle[0:LINES-1];
  reg [4:0] busy_idle[0:LINES-1];

  always @(posedge clk) begin
    for (w = 0; w < LINES; w = w + 1) begin
      if (!rst_n || ref_queue[w] == 0 || leaves_of[w] != 0) queue_idle[w] <= 5'd0;
      else queue_idle[w] <= queue_idle[w] + 5'd1;
      if (!rst_n || !busy_in[w] || ref_queue[w] != 0 || alloc_adds[w]) busy_idle[w] <= 5'd0;
      else busy_idle[w] <= busy_idle[w] + 5'd1;
    end
  end

  always @(*) begin
    if (rst_n) begin
      for (w = 0; w < LINES; w = w + 1) begin
        // cut sched->alloc: a queue with requests loses one within QUEUE_BOUND cycles
        assume (queue_idle[w] < QUEUE_BOUND);
        // cut sched->alloc: a way with no queue stays busy for under BUSY_BOUND cycles
        assume (busy_idle[w] < BUSY_BOUND);
      end
    end
  end

  // Age of the claim held by one waiting request
  reg [7:0] claim_age;
  reg [SLOT_W-1:0] claim_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      claim_age <= 8'd0;
    end else begin
      claim_last <= probe_claim_slot;
      if (!probe_claim_valid || probe_claim_slot != claim_last) claim_age <= 8'd0;
      else claim_age <= claim_age + 8'd1;
    end
  end

  // Progress: the claimant gets its ways and entries within the bound
  always @(posedge clk) begin
    if (rst_n) assert (claim_age <= CLAIM_BOUND);
  end
`endif

  // Reachability
  always @(posedge clk) begin
    if (rst_n) begin
      cover (probe_claim_valid && probe_claim_entries == 2'd2 && entries_used == LCT_ENTRIES &&
             a2_fail && probe_a2_host && !a2_claimant && !a2_older_than_claim);
      cover (a2_commit && a2_claimant && probe_a2_pair);
      cover (a2_commit && !probe_a2_host && entries_used == GENERAL_ENTRIES - 1 &&
             probe_need_entries == 2'd1);
      cover (a2_commit && probe_a2_host && entries_used == LCT_ENTRIES - 1 &&
             probe_need_entries == 2'd1);
      cover (alloc_valid && alloc_pair && alloc_hit0 && !alloc_hit1);
      cover (|probe_drain);

      // A younger host request takes a reserve entry while a claimant outside
      // the host pool waits for ways only
      cover (younger_commit && probe_a2_host && probe_need_entries != 2'd0 && !probe_claim_host &&
             probe_claim_entries == 2'd0 && entries_used >= GENERAL_ENTRIES);

      // A younger request joins a line while the claimant has its entries
      cover (younger_commit && probe_need_entries == 2'd0 && probe_claim_entries != 2'd0);

      // A younger join fails while the claimant is short of entries
      cover (a2_fail && probe_claim_valid && !a2_claimant && !a2_older_than_claim &&
             !probe_a2_pair && probe_need_entries == 2'd0 &&
             {2'd0, probe_claim_entries} > claim_free);
    end
  end

endmodule
