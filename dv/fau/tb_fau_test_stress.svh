// Rate, starvation and resource tests

// A line in buffer set 'set', the k-th such line of the region
function automatic line_t set_line(int set, int k);
  return REGION + set + 32 * k;
endfunction

// Hot line: a CAS64 chain on one resident line from the far channel
localparam int HOT_CAS = 600;
localparam int HOT_WINDOW_FIRST = 100;
localparam int HOT_WINDOW_LAST = 400;

longint hot_latency_sum = 0;

task automatic test_hotline();
  line_t line;
  longint complete_at[HOT_CAS];
  int completed;
  int issued_count;
  longint window;
  real rate;
  sch_fau_line_history store_hist;
  sch_fau_line_history cas_hist;
  int others;
  int others_pending;
  line = REGION + 5;
  u_card_mem.set_latency(120, 120);
  u_card_mem.set_reorder(0);
  preload(line, random_line());
  cas_hist   = new(model.get(line));
  store_hist = new(model.get(line));

  $display("hotline: make the line resident");
  host_read_checked("hotline warm load", 8'd1, line);
  completed = 0;
  issued_count = 0;
  others = 0;
  others_pending = 0;

  // Issue the chain as fast as tags allow; host and engine requests join after the window
  $display("hotline: %0d CAS64, rate measured over completions %0d to %0d", HOT_CAS,
           HOT_WINDOW_FIRST, HOT_WINDOW_LAST);
  fork
    begin
      for (int n = 0; n < HOT_CAS; n++) begin
        fork
          begin
            automatic bit [63:0] old_value = model_word(line, 0);
            automatic bit [63:0] new_value = old_value + 1;
            automatic result_t r;
            automatic result_t exp;
            automatic longint issued;
            automatic longint done;
            automatic int version;
            automatic data_t next;
            next = cas_hist.latest();
            next[63:0] = new_value;
            version = cas_hist.add(next, cycle);
            far_op(SCH_FAR_CAS64, word_addr(line, 0), 0, {64'd0, old_value}, {64'd0, new_value}, r,
                   exp, issued, done);
            cas_hist.complete(version, done);
            check_far("hotline CAS64", SCH_FAR_CAS64, r, exp);
            hot_latency_sum += done - issued;
            complete_at[completed] = done;
            completed++;
          end
        join_none
        issued_count++;

        // Let this request take its tag and reach the queue before the next reads the model
        @(posedge clk);
        while (issued_count - completed >= FAR_TAGS) @(posedge clk);
      end
      while (completed != HOT_CAS) @(posedge clk);
    end
    begin
      // A host store on word 5 and an engine read every 20 cycles
      while (completed < HOT_WINDOW_LAST) @(posedge clk);
      while (completed < HOT_CAS - 20) begin
        automatic data_t data = random_line();
        automatic int version;
        wait_cycles(20);
        version = store_hist.add(merge_strb(store_hist.latest(), data, word_mask(5)), cycle);
        others_pending += 2;
        fork
          begin
            automatic logic [1:0] bresp;
            automatic logic [1:0] exp_resp;
            automatic longint issued;
            automatic longint done;
            host_write(8'd3, line, data, word_mask(5), bresp, exp_resp, issued, done);
            store_hist.complete(version, done);
            score.check(bresp === SCH_AXI_OKAY, "hotline host store BRESP");
            others_pending--;
          end
          begin
            automatic result_t r;
            automatic result_t exp;
            automatic longint  issued;
            automatic longint  done;
            eng_op(0, SCH_EOP_RD1, line, line, 0, 0, 1'b0, '0, '0, r, exp, issued, done);
            score.check(r.status == SCH_FST_OK && cas_hist.read_ok(
                        r.data0, word_mask(0), issued, done) && store_hist.read_ok(
                        r.data0, word_mask(5), issued, done),
                        "hotline engine RD1 sees a state in arrival order");
            others_pending--;
          end
        join_none
        others += 2;
      end
      while (others_pending != 0) @(posedge clk);
    end
  join

  // Measure completions between the two window marks
  window = complete_at[HOT_WINDOW_LAST-1] - complete_at[HOT_WINDOW_FIRST-1];
  rate   = real'(window) / real'(HOT_WINDOW_LAST - HOT_WINDOW_FIRST);
  $display("hotline: mean CAS64 latency %0d cycles, at most %0d far requests in flight",
           hot_latency_sum / HOT_CAS, far_inflight_max);
  $display("hotline: %0d host and engine requests checked in arrival order", others);
  $display("hotline: %0d CAS64 completed in %0d cycles, %0.2f cycles per CAS64 (bound 4.00)",
           HOT_WINDOW_LAST - HOT_WINDOW_FIRST, window, rate);
  score.check(window <= 4 * (HOT_WINDOW_LAST - HOT_WINDOW_FIRST), $sformatf(
              "hotline rate %0.2f cycles per CAS64 exceeds 4", rate));
  host_read_checked("hotline final load", 8'd1, line);
endtask

// Pair reads whose lines all map to one set, more lines than ways
task automatic test_set_pairs();
  int lines_used;
  int pending;
  longint start;
  void'($value$plusargs("set_lines=%d", lines_used));
  if (lines_used == 0) lines_used = 24;
  u_card_mem.set_latency(60, 400);
  u_card_mem.set_reorder(1);
  rsp_stall_pct = 20;
  req_gap_pct   = 10;
  for (int k = 0; k < lines_used; k++) preload(set_line(3, k), random_line());
  $display("set_pairs: %0d lines in set 3, 96 pair reads at once", lines_used);
  start   = cycle;
  pending = 0;
  for (int n = 0; n < 96; n++) begin
    pending++;
    fork
      begin
        automatic int a = $urandom_range(lines_used - 1);
        automatic int b = (a + 1 + $urandom_range(lines_used - 2)) % lines_used;
        automatic int source = $urandom_range(3);
        automatic result_t got;
        if (source == 3)
          far_checked("set_pairs READ2", SCH_FAR_READ2, addr_of(set_line(3, a)), addr_of(
                      set_line(3, b)), '0, '0, got);
        else
          eng_checked("set_pairs RD2", source, SCH_EOP_RD2, set_line(3, a), set_line(3, b), 0, 0,
                      1'b1, '0, '0, got);
        pending--;
      end
    join_none
  end
  while (!(pending == 0)) @(posedge clk);
  $display("set_pairs: all pair reads answered after %0d cycles", cycle - start);

  // Single-line CAS of every line of the set, then pairs again
  for (int k = 0; k < lines_used; k++) begin
    automatic int line_index = k;
    pending++;
    fork
      begin
        automatic result_t got;
        far_checked("set_pairs CAS64", SCH_FAR_CAS64, word_addr(set_line(3, line_index), 1), 0, {
                    64'd0, model_word(set_line(3, line_index), 1)}, 128'(line_index), got);
        pending--;
      end
    join_none
  end
  while (!(pending == 0)) @(posedge clk);
  $display("set_pairs: done after %0d cycles", cycle - start);
endtask

// Engine single-line traffic that keeps the conflict table full
bit flood_on = 0;
int flood_next = 0;

task automatic engine_flood(int client, int op, int depth);
  int inflight;
  inflight = 0;
  while (flood_on) begin
    while (!(inflight < depth || !flood_on)) @(posedge clk);
    if (!flood_on) break;
    inflight++;
    fork
      begin
        automatic line_t   line0 = REGION + 4096 + 2 * (flood_next++ % 8192);
        automatic result_t got;
        automatic result_t exp;
        automatic longint  issued;
        automatic longint  done;
        if (op == SCH_EOP_RD2)
          eng_op(client, SCH_EOP_RD2, line0, line0 + 1, 0, 0, 1'b1, '0, '0, got, exp, issued, done);
        else eng_op(client, SCH_EOP_RD1, line0, line0, 0, 0, 1'b1, '0, '0, got, exp, issued, done);
        score.check(got.lost || (got.status == SCH_FST_OK && got.data0 == exp.data0),
                    "flood read data");
        inflight--;
      end
    join_none
  end
  while (!(inflight == 0)) @(posedge clk);
endtask

// Progress bounds at a fixed memory latency L, from the specification
localparam int BOUND_L = 120;
// Pipeline cycles that a unit with fewer buffer lines adds to each bound
localparam int BOUND_FIXED = (LINES < 256) ? 64 : 0;
localparam int READ2_BOUND = 4 * BOUND_L + 512;

task automatic test_read2_starve();
  result_t got;
  result_t exp;
  longint  issued;
  longint  done;
  longint  worst;
  line_t   line;
  u_card_mem.set_latency(BOUND_L, BOUND_L);
  u_card_mem.set_reorder(1);
  worst = 0;
  $display("read2_starve: RD1 flood from ctx, bfs and mov, memory latency %0d", BOUND_L);
  flood_on = 1;
  fork
    engine_flood(0, SCH_EOP_RD1, 200);
    engine_flood(1, SCH_EOP_RD1, 200);
    engine_flood(2, SCH_EOP_RD1, 200);
    begin
      wait_cycles(2000);
      for (int n = 0; n < 8; n++) begin
        line = REGION + 64 + 2 * n;
        preload(line, random_line());
        preload(line + 1, random_line());
        far_op(SCH_FAR_READ2, addr_of(line), addr_of(line + 1), '0, '0, got, exp, issued, done);
        check_far("read2_starve READ2", SCH_FAR_READ2, got, exp);
        $display("read2_starve: READ2 %0d latency %0d cycles", n, done - issued);
        if (done - issued > worst) worst = done - issued;
        wait_cycles(100);
      end
      flood_on = 0;
    end
  join
  $display("read2_starve: at most %0d engine requests in flight", eng_inflight_max);
  $display("read2_starve: worst READ2 latency %0d cycles, bound %0d", worst, READ2_BOUND);
  score.check(worst <= READ2_BOUND, $sformatf("READ2 latency %0d over bound %0d", worst, READ2_BOUND
              ));
endtask

// A pair read and a younger load wait for ways in one set, whose lines free one at a
// time. The oldest waiting request holds the ways that free, so the pair read must
// get both of its ways before the load gets one.
localparam int CLAIM_ROUNDS = 3;
localparam int CLAIM_GAP = 400;

task automatic claim_load(logic [7:0] id, line_t line, output longint done);
  data_t data;
  logic [1:0] rresp;
  logic ruser;
  result_t exp;
  longint issued;
  host_read(id, line, data, rresp, ruser, exp, issued, done);
  check_host_read("claim_order load", data, rresp, ruser, exp);
endtask

task automatic test_claim_order();
  u_card_mem.set_latency(BOUND_L, BOUND_L);
  u_card_mem.set_reorder(1);
  for (int round = 0; round < CLAIM_ROUNDS; round++) begin
    automatic int set = 11 + round;
    automatic longint first_done;
    automatic longint pair_done;
    automatic longint late_done;
    automatic longint pinned_done[8];
    automatic result_t got;
    automatic result_t exp;
    automatic longint issued;
    for (int k = 0; k < 12; k++) preload(set_line(set, k), random_line());

    // Pin all eight ways of the set with loads whose fills are held
    $display("claim_order: round %0d, eight loads hold every way of set %0d", round, set);
    for (int k = 0; k < 8; k++) begin
      automatic int way = k;
      u_card_mem.hold_reads(set_line(set, way));
      fork
        claim_load(8'(way), set_line(set, way), pinned_done[way]);
      join_none
    end
    wait_cycles(40);

    // An older load, the pair read, then a younger load, all for new lines of the set
    $display("claim_order: load, RD2 and load of new lines wait for ways");
    fork
      claim_load(8'd8, set_line(set, 10), first_done);
      begin
        wait_cycles(20);
        eng_op(0, SCH_EOP_RD2, set_line(set, 8), set_line(set, 9), 0, 0, 1'b1, '0, '0, got, exp,
               issued, pair_done);
        check_eng("claim_order RD2", SCH_EOP_RD2, 1'b1, got, exp);
      end
      begin
        wait_cycles(40);
        claim_load(8'd9, set_line(set, 11), late_done);
      end
      begin
        for (int k = 0; k < 8; k++) begin
          wait_cycles(CLAIM_GAP);
          $display("claim_order: fill of pinned line %0d released at cycle %0d", k, cycle);
          u_card_mem.release_reads(set_line(set, k));
        end
      end
    join
    u_card_mem.end_holds();
    $display("claim_order: older load done %0d, RD2 done %0d, younger load done %0d", first_done,
             pair_done, late_done);
    score.check(first_done < pair_done, $sformatf(
                "round %0d: RD2 answered at %0d before the older load at %0d", round, pair_done,
                first_done));
    score.check(pair_done < late_done, $sformatf(
                "round %0d: younger load answered at %0d before the RD2 at %0d", round, late_done,
                pair_done));
  end
endtask

localparam int HOST_RESERVE_BOUND = 2 * BOUND_L + 256;

task automatic test_lct_full();
  longint worst;
  int pending;
  u_card_mem.set_latency(BOUND_L, BOUND_L);
  u_card_mem.set_reorder(1);
  worst = 0;
  $display("lct_full: RD2 flood from every engine client, memory latency %0d", BOUND_L);
  flood_on = 1;
  fork
    engine_flood(0, SCH_EOP_RD2, 120);
    engine_flood(1, SCH_EOP_RD2, 120);
    engine_flood(2, SCH_EOP_RD2, 120);
    begin
      wait_cycles(1500);
      pending = 0;
      for (int n = 0; n < 24; n++) begin
        pending++;
        fork
          begin
            automatic line_t line = REGION + 64 + n;
            automatic result_t got;
            automatic result_t exp;
            automatic longint issued;
            automatic longint done;
            automatic data_t data;
            automatic logic [1:0] rresp;
            automatic logic ruser;
            preload(line, random_line());
            case (n % 3)
              0: begin
                host_read(8'(n), line, data, rresp, ruser, exp, issued, done);
                check_host_read("lct_full host load", data, rresp, ruser, exp);
              end
              1: begin
                far_op(SCH_FAR_CAS64, word_addr(line, 0), 0, {64'd0, model_word(line, 0)}, 128'(n),
                       got, exp, issued, done);
                check_far("lct_full CAS64", SCH_FAR_CAS64, got, exp);
              end
              default: begin
                automatic logic [1:0] exp_resp;
                host_write(8'(n), line, random_line(), random_strb(), rresp, exp_resp, issued,
                           done);
                score.check(rresp === SCH_AXI_OKAY, "lct_full host store BRESP");
              end
            endcase
            $display("lct_full: host request %0d latency %0d cycles", n, done - issued);
            if (done - issued > worst) worst = done - issued;
            pending--;
          end
        join_none
        wait_cycles(40);
      end
      while (!(pending == 0)) @(posedge clk);
      flood_on = 0;
    end
  join
  $display("lct_full: at most %0d engine pair reads in flight", eng_inflight_max);
  $display("lct_full: worst host latency %0d cycles, bound %0d", worst, HOST_RESERVE_BOUND);
  score.check(worst <= HOST_RESERVE_BOUND, $sformatf(
              "host latency %0d over bound %0d with the table full", worst, HOST_RESERVE_BOUND));
endtask

// Eight busy lines of one set and an engine read of a ninth
localparam int PINNED_BOUND = 6 * BOUND_L + 1024;

task automatic test_set_pinned();
  bit hammer_on;
  longint worst;
  result_t got;
  result_t exp;
  longint issued;
  longint done;
  u_card_mem.set_latency(BOUND_L, BOUND_L);
  u_card_mem.set_reorder(0);
  worst = 0;
  for (int k = 0; k < 9; k++) preload(set_line(7, k), random_line());
  $display("set_pinned: eight lines of set 7 hit by CAS64 every 60 cycles");
  hammer_on = 1;
  fork
    begin
      for (int k = 0; k < 8; k++) begin
        automatic int way = k;
        fork
          begin
            automatic result_t r;
            automatic result_t e;
            automatic longint  t0;
            automatic longint  t1;
            wait_cycles(7 * way);
            while (hammer_on) begin
              fork
                begin
                  automatic result_t r2;
                  automatic result_t e2;
                  automatic longint  t2;
                  automatic longint  t3;
                  far_op(SCH_FAR_CAS64, word_addr(set_line(7, way), 0), 0, {
                         64'd0, model_word(set_line(7, way), 0)}, {
                         64'd0, model_word(set_line(7, way), 0) + 64'd1}, r2, e2, t2, t3);
                  check_far("set_pinned CAS64", SCH_FAR_CAS64, r2, e2);
                end
              join_none
              wait_cycles(60);
            end
          end
        join_none
      end
      wait_cycles(1500);
      for (int n = 0; n < 4; n++) begin
        eng_op(0, SCH_EOP_RD1, set_line(7, 8), set_line(7, 8), 0, 0, 1'b1, '0, '0, got, exp, issued,
               done);
        check_eng("set_pinned RD1 of the ninth line", SCH_EOP_RD1, 1'b1, got, exp);
        $display("set_pinned: RD1 of the ninth line took %0d cycles", done - issued);
        if (done - issued > worst) worst = done - issued;
        wait_cycles(500);
      end
      hammer_on = 0;
      wait_cycles(2000);
    end
  join
  $display("set_pinned: worst latency %0d cycles, bound %0d", worst, PINNED_BOUND);
  score.check(worst <= PINNED_BOUND, $sformatf(
              "ninth line latency %0d over bound %0d", worst, PINNED_BOUND));
endtask

// Every request ID held at once, then the free list refilled from returns
localparam int RID_LATENCY = 1500;

task automatic test_rid_all();
  int held_max;
  int bypasses;
  int pending;
  bit watching;
  u_card_mem.set_latency(RID_LATENCY, RID_LATENCY);
  for (int n = 0; n < 4; n++) preload(REGION + n, random_line());
  $display("rid_all: %0d request IDs, host loads and engine RD1 on two lines, far FAA64 on two more",
           RIDS);
  held_max = 0;
  bypasses = 0;
  pending  = 0;
  watching = 1;
  fork
    // Watch the free list
    begin
      while (watching) begin
        @(posedge clk);
        if (RIDS - int'(u_fau.u_alloc_in.free_count) > held_max)
          held_max = RIDS - int'(u_fau.u_alloc_in.free_count);
        if ((u_fau.u_alloc_in.sch_fau_sched_rqfree0_valid &&
             ((u_fau.u_alloc_in.free_wr_index0 == u_fau.u_alloc_in.free_index0) ||
              (u_fau.u_alloc_in.free_wr_index0 == u_fau.u_alloc_in.free_index1))) ||
            (u_fau.u_alloc_in.sch_fau_sched_rqfree1_valid &&
             ((u_fau.u_alloc_in.free_wr_index1 == u_fau.u_alloc_in.free_index0) ||
              (u_fau.u_alloc_in.free_wr_index1 == u_fau.u_alloc_in.free_index1))))
          bypasses++;
      end
    end

    // Offer twice what each source can hold, all behind the fills of four lines
    begin
      for (int n = 0; n < 2 * HOST_SLOTS; n++) begin
        pending++;
        fork
          begin
            automatic int index = n;
            automatic line_t line = REGION + index % 2;
            automatic data_t data;
            automatic logic [1:0] rresp;
            automatic logic ruser;
            automatic result_t exp;
            automatic longint issued;
            automatic longint done;
            host_read(8'(index), line, data, rresp, ruser, exp, issued, done);
            check_host_read("rid_all host load", data, rresp, ruser, exp);
            pending--;
          end
        join_none
      end
      for (int n = 0; n < 2 * FAR_TAGS; n++) begin
        pending++;
        fork
          begin
            automatic int index = n;
            automatic line_t line = REGION + 2 + index % 2;
            automatic result_t got;
            automatic result_t exp;
            automatic longint issued;
            automatic longint done;
            far_op(SCH_FAR_FAA64, word_addr(line, index % 8), 0, '0, 128'(index + 1), got, exp,
                   issued, done);
            check_far("rid_all FAA64", SCH_FAR_FAA64, got, exp);
            pending--;
          end
        join_none
      end
      for (int n = 0; n < ENG_RSP_BEATS; n++) begin
        pending++;
        fork
          begin
            automatic int index = n;
            automatic line_t line = REGION + index % 2;
            automatic result_t got;
            automatic result_t exp;
            automatic longint issued;
            automatic longint done;
            eng_op(index % 3, SCH_EOP_RD1, line, line, index % 4, 0, 1'b1, '0, '0, got, exp, issued,
                   done);
            score.check(got.status == SCH_FST_OK && got.data0 == exp.data0, "rid_all engine RD1");
            pending--;
          end
        join_none
      end
      while (!(pending == 0)) @(posedge clk);
      watching = 0;
    end
  join
  $display("rid_all: at most %0d of %0d request IDs held, %0d returns bypassed to the list head",
           held_max, RIDS, bypasses);
  score.check(held_max == RIDS, $sformatf("only %0d of %0d request IDs were held at once", held_max,
                                          RIDS));
  score.check(bypasses > 0, "no returned request ID was bypassed to the free list head");
endtask
