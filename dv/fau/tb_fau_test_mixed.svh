// Random mixed traffic on private and shared lines

// Line map of the mixed test, offsets from REGION
localparam int MIX_FAR = 0;
localparam int MIX_MOV = 16;
localparam int MIX_HOST = 32;
localparam int MIX_SHARED = 48;
localparam int MIX_CONTEND = 56;
localparam int MIX_PAIRS = 60;
localparam int MIX_LINES = 64;

// Shared line layout: far FAA on word 0, bfs CAS on word 1, host store on word 4
localparam int SH_FAA_WORD = 0;
localparam int SH_CAS_WORD = 1;
localparam int SH_HOST_WORD = 4;

sch_fau_line_history mix_host_hist[16];
sch_fau_line_history mix_faa_hist[8];
sch_fau_line_history mix_cas_hist[8];
sch_fau_line_history mix_store_hist[8];
data_t mix_shared_init[8];
bit [63:0] mix_contend_value[4];
slot_t mix_pair_key[4];
int mix_ops = 150;
bit mix_running = 0;
int mix_depth = 8;

function automatic strb_t shared_const_mask();
  return ~(word_mask(SH_FAA_WORD) | word_mask(SH_CAS_WORD) | word_mask(SH_HOST_WORD));
endfunction

// Check a snapshot of a shared line against every writer's history
function automatic void check_shared_snapshot(string what, int index, data_t seen, longint issued,
                                              longint done);
  bit ok;
  strb_t consts;
  data_t bits;
  consts = shared_const_mask();
  bits   = '0;
  for (int b = 0; b < 64; b++) if (consts[b]) bits[8*b+:8] = 8'hFF;
  ok = ((seen ^ mix_shared_init[index]) & bits) == '0;
  ok = ok && mix_faa_hist[index].read_ok(seen, word_mask(SH_FAA_WORD), issued, done);
  ok = ok && mix_cas_hist[index].read_ok(seen, word_mask(SH_CAS_WORD), issued, done);
  ok = ok && mix_store_hist[index].read_ok(seen, word_mask(SH_HOST_WORD), issued, done);
  score.check(
      ok, $sformatf(
      "%s: shared line %0d snapshot %h not a state it can have held", what, index, seen[319:0]));
endfunction

// The moving key sits in exactly one of its two slots
function automatic void check_pair_snapshot(string what, int pair, data_t line_a, data_t line_b);
  int copies;
  copies = 0;
  if (slot_get(line_a, 0, 1'b1) == mix_pair_key[pair]) copies++;
  if (slot_get(line_b, 1, 1'b1) == mix_pair_key[pair]) copies++;
  score.check(copies == 1 && slot_get(line_a, 0, 1'b1) != slot_get(line_b, 1, 1'b1), $sformatf(
              "%s: pair %0d key found %0d times", what, pair, copies));
endfunction

task automatic mix_far_agent(int agent);
  int inflight;
  inflight = 0;
  for (int n = 0; n < mix_ops; n++) begin
    while (!(inflight < mix_depth)) @(posedge clk);
    inflight++;
    fork
      begin
        automatic line_t line = REGION + MIX_FAR + 4 * agent + $urandom_range(3);
        automatic int kind = $urandom_range(9);
        automatic int word = $urandom_range(7);
        automatic logic [2:0] op;
        automatic logic [47:0] addr0 = word_addr(line, word);
        automatic logic [47:0] addr1 = '0;
        automatic logic [127:0] cmp = {$urandom(), $urandom(), $urandom(), $urandom()};
        automatic logic [127:0] swp = {$urandom(), $urandom(), $urandom(), $urandom()};
        automatic result_t got;
        case (kind)
          0, 1: begin
            op = SCH_FAR_CAS64;
            if ($urandom_range(1)) cmp[63:0] = model_word(line, word);
          end
          2: begin
            op = SCH_FAR_CAS128;
            addr0 = word_addr(line, word & 6);
            if ($urandom_range(1))
              cmp = {model_word(line, (word & 6) + 1), model_word(line, word & 6)};
          end
          3, 4: op = SCH_FAR_FAA64;
          5: op = SCH_FAR_SWAP64;
          6, 7: begin
            op = SCH_FAR_READ2;
            addr0 = addr_of(line);
            addr1 = addr_of(REGION + MIX_FAR + 4 * agent + $urandom_range(3));
          end
          8: begin
            op = SCH_FAR_CAS64;
            addr0 = addr0 + 4;
          end
          default: begin
            op = SCH_FAR_READ2;
            addr0 = addr_of(line);
            addr1 = addr_of(line) + 8;
          end
        endcase
        far_checked($sformatf("mixed far agent %0d", agent), op, addr0, addr1, cmp, swp, got);
        inflight--;
      end
    join_none
    if ($urandom_range(3) == 0) wait_cycles($urandom_range(8));
  end
  while (!(inflight == 0)) @(posedge clk);
endtask

task automatic mix_mov_agent();
  int inflight;
  inflight = 0;
  for (int n = 0; n < mix_ops; n++) begin
    while (!(inflight < mix_depth)) @(posedge clk);
    inflight++;
    fork
      begin
        automatic line_t line0 = REGION + MIX_MOV + $urandom_range(15);
        automatic line_t line1 = REGION + MIX_MOV + $urandom_range(15);
        automatic bit wide = $urandom_range(1);
        automatic int slot0 = wide ? $urandom_range(3) : $urandom_range(7);
        automatic int slot1 = wide ? $urandom_range(3) : $urandom_range(7);
        automatic logic [2:0] op = $urandom_range(5);
        automatic slot_t cmp = {$urandom(), $urandom(), $urandom(), $urandom()};
        automatic slot_t new_value = {$urandom(), $urandom(), $urandom(), $urandom()};
        automatic result_t got;
        if ($urandom_range(2) != 0) cmp = model_slot(line0, slot0, wide);
        if (op == SCH_EOP_KCU && $urandom_range(1)) cmp[127:64] = ~cmp[127:64];
        eng_checked("mixed mov agent", 2, op, line0, line1, slot0, slot1, wide, cmp, new_value,
                    got);
        inflight--;
      end
    join_none
    if ($urandom_range(3) == 0) wait_cycles($urandom_range(8));
  end
  while (!(inflight == 0)) @(posedge clk);
endtask

task automatic mix_host_agent();
  int inflight;
  inflight = 0;
  for (int n = 0; n < mix_ops; n++) begin
    while (!(inflight < mix_depth)) @(posedge clk);
    inflight++;
    fork
      begin
        automatic int index = $urandom_range(15);
        automatic line_t line = REGION + MIX_HOST + index;
        automatic data_t data = random_line();
        automatic strb_t strb = $urandom_range(3) == 0 ? '1 : random_strb();
        automatic logic [1:0] bresp;
        automatic logic [1:0] exp_resp;
        automatic logic ruser;
        automatic result_t exp;
        automatic result_t got;
        automatic longint issued;
        automatic longint done;
        automatic int version;
        automatic int reader = $urandom_range(2);
        if ($urandom_range(1)) begin
          // Writes to one line share an AXI ID, so they arrive in issue order
          version = mix_host_hist[index].add(merge_strb(mix_host_hist[index].latest(), data, strb),
                                             cycle);
          host_write(8'(index), line, data, strb, bresp, exp_resp, issued, done);
          mix_host_hist[index].complete(version, done);
          score.check(bresp === SCH_AXI_OKAY, $sformatf(
                      "mixed host store line %h BRESP %0d", line, bresp));
        end else if (reader == 0) begin
          host_read(8'($urandom_range(255)), line, data, bresp, ruser, exp, issued, done);
          score.check(bresp === SCH_AXI_OKAY && ruser === 1'b0 && mix_host_hist[index].read_ok(
                      data, '1, issued, done), $sformatf(
                      "mixed host load line %h: %h is not a state it held", line, data[127:0]));
        end else begin
          // Engine reads of host lines race the stores
          eng_op(1, SCH_EOP_RD1, line, line, 0, 0, 1'b0, '0, '0, got, exp, issued, done);
          score.check(
              got.status == SCH_FST_OK && mix_host_hist[index].read_ok(got.data0, '1, issued, done),
              $sformatf(
              "mixed bfs RD1 of host line %h: %h is not a state it held", line, got.data0[127:0]));
        end
        inflight--;
      end
    join_none
    if ($urandom_range(3) == 0) wait_cycles($urandom_range(8));
  end
  while (!(inflight == 0)) @(posedge clk);
endtask

// One sequential writer per shared word
task automatic mix_shared_writer(int index, int kind);
  line_t line;
  result_t got;
  result_t exp;
  longint issued;
  longint done;
  int version;
  bit [63:0] add;
  bit [63:0] value;
  data_t next;
  logic [1:0] bresp;
  logic [1:0] exp_resp;
  line = REGION + MIX_SHARED + index;
  for (int n = 0; n < mix_ops / 4; n++) begin
    wait_cycles($urandom_range(20));
    case (kind)
      0: begin
        add = {$urandom(), $urandom()};
        next = mix_faa_hist[index].latest();
        value = next[64*SH_FAA_WORD+:64];
        next[64*SH_FAA_WORD+:64] = value + add;
        version = mix_faa_hist[index].add(next, cycle);
        far_op(SCH_FAR_FAA64, word_addr(line, SH_FAA_WORD), 0, '0, {64'd0, add}, got, exp, issued,
               done);
        mix_faa_hist[index].complete(version, done);
        score.check(got.status == SCH_FST_OK && got.applied && got.data0[63:0] == value, $sformatf(
                    "mixed shared FAA line %0d old %h, expected %h", index, got.data0[63:0], value
                    ));
      end
      1: begin
        next = mix_cas_hist[index].latest();
        value = next[64*SH_CAS_WORD+:64];
        add = {$urandom(), $urandom()};
        next[64*SH_CAS_WORD+:64] = add;
        version = mix_cas_hist[index].add(next, cycle);
        eng_op(1, SCH_EOP_CAS, line, line, SH_CAS_WORD, 0, 1'b0, {64'd0, value}, {64'd0, add}, got,
               exp, issued, done);
        mix_cas_hist[index].complete(version, done);
        score.check(got.status == SCH_FST_OK && got.applied && got.data0[63:0] == value, $sformatf(
                    "mixed shared bfs CAS line %0d got %s old %h, expected OK old %h",
                    index,
                    status_name(
                        got.status
                    ),
                    got.data0[63:0],
                    value
                    ));
      end
      default: begin
        next = random_line();
        version = mix_store_hist[index].add(
            merge_strb(mix_store_hist[index].latest(), next, word_mask(SH_HOST_WORD)), cycle);
        host_write(8'(64 + index), line, next, word_mask(SH_HOST_WORD), bresp, exp_resp, issued,
                   done);
        mix_store_hist[index].complete(version, done);
        score.check(bresp === SCH_AXI_OKAY, $sformatf(
                    "mixed shared store line %0d BRESP %0d", index, bresp));
      end
    endcase
  end
endtask

task automatic mix_shared_reader(int reader);
  result_t got;
  result_t exp;
  longint issued;
  longint done;
  data_t data;
  logic [1:0] rresp;
  logic ruser;
  int index;
  int other;
  for (int n = 0; n < mix_ops / 2; n++) begin
    index = $urandom_range(7);
    other = $urandom_range(7);
    case (reader)
      0: begin
        host_read(8'($urandom_range(255)), REGION + MIX_SHARED + index, data, rresp, ruser, exp,
                  issued, done);
        score.check(rresp === SCH_AXI_OKAY, "mixed shared load RRESP");
        check_shared_snapshot("mixed shared host load", index, data, issued, done);
      end
      1: begin
        far_op(SCH_FAR_READ2, addr_of(REGION + MIX_SHARED + index), addr_of(
               REGION + MIX_SHARED + other), '0, '0, got, exp, issued, done);
        score.check(got.status == SCH_FST_OK && got.beats == 2, "mixed shared READ2 status");
        check_shared_snapshot("mixed shared READ2 line0", index, got.data0, issued, done);
        check_shared_snapshot("mixed shared READ2 line1", other, got.data1, issued, done);
      end
      default: begin
        eng_op(0, SCH_EOP_RD2, REGION + MIX_SHARED + index, REGION + MIX_SHARED + other, 0, 0, 1'b1,
               '0, '0, got, exp, issued, done);
        score.check(got.status == SCH_FST_OK && got.beats == 2, "mixed shared RD2 status");
        check_shared_snapshot("mixed shared RD2 line0", index, got.data0, issued, done);
        check_shared_snapshot("mixed shared RD2 line1", other, got.data1, issued, done);
      end
    endcase
    wait_cycles($urandom_range(10));
  end
endtask

// Competing CAS from two channels with the same expected value
task automatic mix_contend(int index);
  line_t line;
  bit [63:0] expect_value;
  bit [63:0] new_value[3];
  result_t got[3];
  result_t exp[3];
  longint issued[3];
  longint done[3];
  int winners;
  int winner;
  line = REGION + MIX_CONTEND + index;
  for (int round = 0; round < mix_ops / 8; round++) begin
    expect_value = mix_contend_value[index];
    for (int k = 0; k < 3; k++) new_value[k] = {$urandom(), $urandom()};
    fork
      far_op(SCH_FAR_CAS64, word_addr(line, 2), 0, {64'd0, expect_value}, {64'd0, new_value[0]},
             got[0], exp[0], issued[0], done[0]);
      far_op(SCH_FAR_CAS64, word_addr(line, 2), 0, {64'd0, expect_value}, {64'd0, new_value[1]},
             got[1], exp[1], issued[1], done[1]);
      eng_op(0, SCH_EOP_CAS, line, line, 2, 0, 1'b0, {64'd0, expect_value}, {64'd0, new_value[2]},
             got[2], exp[2], issued[2], done[2]);
    join
    winners = 0;
    winner  = 0;
    for (int k = 0; k < 3; k++) begin
      if (got[k].status == SCH_FST_OK && got[k].applied) begin
        winners++;
        winner = k;
      end
    end
    score.check(winners == 1, $sformatf(
                "mixed contention line %0d round %0d: %0d CAS succeeded", index, round, winners));
    for (int k = 0; k < 3; k++) begin
      if (k == winner) begin
        score.check(got[k].data0[63:0] == expect_value, "mixed contention winner old value");
      end else begin
        score.check(
            got[k].status == SCH_FST_CMP_FAIL && !got[k].applied &&
                    got[k].data0[63:0] == new_value[winner],
            $sformatf(
            "mixed contention loser %0d saw %h, winner wrote %h",
            k,
            got[k].data0[63:0],
            new_value[winner]
            ));
      end
    end
    mix_contend_value[index] = new_value[winner];
  end
endtask

// Ping-pong a key between two lines while both are read as a pair
task automatic mix_pair_mover(int pair);
  line_t   line_a;
  line_t   line_b;
  result_t got;
  result_t exp;
  longint  issued;
  longint  done;
  line_a = REGION + MIX_PAIRS + pair;
  line_b = line_a + 2;
  for (int n = 0; n < mix_ops / 4; n++) begin
    eng_op(2, SCH_EOP_MOVE, line_a, line_b, 0, 1, 1'b1, mix_pair_key[pair], '0, got, exp, issued,
           done);
    score.check(got.status == SCH_FST_OK && got.applied, "mixed pair move a to b");
    eng_op(2, SCH_EOP_MOVE, line_b, line_a, 1, 0, 1'b1, mix_pair_key[pair], '0, got, exp, issued,
           done);
    score.check(got.status == SCH_FST_OK && got.applied, "mixed pair move b to a");
  end
endtask

task automatic mix_pair_reader(int pair, int reader);
  line_t   line_a;
  line_t   line_b;
  result_t got;
  result_t exp;
  longint  issued;
  longint  done;
  line_a = REGION + MIX_PAIRS + pair;
  line_b = line_a + 2;
  for (int n = 0; n < mix_ops / 2; n++) begin
    if (reader == 0) begin
      far_op(SCH_FAR_READ2, addr_of(line_a), addr_of(line_b), '0, '0, got, exp, issued, done);
      check_pair_snapshot("mixed pair READ2", pair, got.data0, got.data1);
    end else begin
      eng_op(0, SCH_EOP_RD2, line_b, line_a, 0, 0, 1'b1, '0, '0, got, exp, issued, done);
      check_pair_snapshot("mixed pair RD2", pair, got.data1, got.data0);
    end
    wait_cycles($urandom_range(6));
  end
endtask

task automatic test_mixed();
  data_t  value;
  longint took;
  longint start;
  void'($value$plusargs("ops=%d", mix_ops));
  u_card_mem.set_latency(60, 400);
  u_card_mem.set_reorder(1);
  u_card_mem.set_backpressure(20, 20, 20);
  req_gap_pct   = 30;
  rsp_stall_pct = 30;

  // Fill the region and the histories
  for (int i = 0; i < MIX_LINES; i++) preload(REGION + i, random_line());
  for (int i = 0; i < 16; i++) mix_host_hist[i] = new(model.get(REGION + MIX_HOST + i));
  for (int i = 0; i < 8; i++) begin
    mix_shared_init[i] = model.get(REGION + MIX_SHARED + i);
    mix_faa_hist[i] = new(mix_shared_init[i]);
    mix_cas_hist[i] = new(mix_shared_init[i]);
    mix_store_hist[i] = new(mix_shared_init[i]);
  end
  for (int i = 0; i < 4; i++) mix_contend_value[i] = model_word(REGION + MIX_CONTEND + i, 2);
  for (int pair = 0; pair < 2; pair++) begin
    mix_pair_key[pair] = {$urandom(), $urandom(), $urandom(), $urandom() | 1};
    value = model.get(REGION + MIX_PAIRS + pair);
    preload(REGION + MIX_PAIRS + pair, slot_set(value, 0, 1'b1, mix_pair_key[pair]));
    value = model.get(REGION + MIX_PAIRS + pair + 2);
    preload(REGION + MIX_PAIRS + pair + 2, slot_set(value, 1, 1'b1, '0));
  end

  $display("mixed: %0d operations per agent, memory latency 60 to 400, backpressure on", mix_ops);
  start = cycle;
  mix_running = 1;
  fork
    begin
      fork
        mix_far_agent(0);
        mix_far_agent(1);
        mix_far_agent(2);
        mix_far_agent(3);
        mix_mov_agent();
        mix_host_agent();
        begin
          fork
            mix_shared_writer(0, 0);
            mix_shared_writer(1, 0);
            mix_shared_writer(2, 0);
            mix_shared_writer(3, 0);
            mix_shared_writer(4, 1);
            mix_shared_writer(5, 1);
            mix_shared_writer(6, 2);
            mix_shared_writer(7, 2);
            mix_shared_writer(0, 1);
            mix_shared_writer(1, 2);
            mix_shared_writer(4, 0);
            mix_shared_writer(6, 0);
          join
        end
        mix_shared_reader(0);
        mix_shared_reader(1);
        mix_shared_reader(2);
        mix_contend(0);
        mix_contend(1);
        mix_pair_mover(0);
        mix_pair_mover(1);
        mix_pair_reader(0, 0);
        mix_pair_reader(0, 1);
        mix_pair_reader(1, 0);
        mix_pair_reader(1, 1);
      join
      mix_running = 0;
    end
    while (mix_running) begin
      wait_cycles(5000);
      $display("mixed: cycle %0d, %0d checks passed, %0d failed", cycle - start, score.passed,
               score.failed);
    end
  join
  $display("mixed: traffic done after %0d cycles", cycle - start);

  // Check every line from the host side, then card memory after a flush
  req_gap_pct   = 0;
  rsp_stall_pct = 0;
  for (int i = 0; i < 16; i++) model.set(REGION + MIX_HOST + i, mix_host_hist[i].latest());
  for (int i = 0; i < 8; i++) begin
    value = mix_shared_init[i];
    value[64*SH_FAA_WORD+:64] = mix_faa_hist[i].latest() >> (64 * SH_FAA_WORD);
    value[64*SH_CAS_WORD+:64] = mix_cas_hist[i].latest() >> (64 * SH_CAS_WORD);
    value[64*SH_HOST_WORD+:64] = mix_store_hist[i].latest() >> (64 * SH_HOST_WORD);
    model.set(REGION + MIX_SHARED + i, value);
  end
  for (int i = 0; i < 4; i++) begin
    value = model.get(REGION + MIX_CONTEND + i);
    value[128+:64] = mix_contend_value[i];
    model.set(REGION + MIX_CONTEND + i, value);
  end
  for (int i = 0; i < MIX_LINES; i++) host_read_checked("mixed final load", 8'd7, REGION + i);
  maintenance(SCH_MNT_FLUSH, REGION, 42'h3F, took);
  $display("mixed: flush took %0d cycles", took);
  check_card_memory("mixed after flush", REGION, MIX_LINES);
endtask
