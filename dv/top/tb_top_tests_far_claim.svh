// Queue enables with far atomics on the rings open

localparam int FAR_CLAIM_HOLD_CYCLES = 1000;
localparam int FAR_CLAIM_LATE_CYCLES = 200;
localparam int FAR_CLAIM_WAIT_LIMIT = 5000;

// How the CAS64 and READ2 on the rings are held at the enable
localparam int FAR_CLAIM_EXECUTED = 0;
localparam int FAR_CLAIM_FILL_HELD = 1;
localparam int FAR_CLAIM_QUEUED = 2;

// Lines of one buffer set, apart from the sets of the rings, that FAA64
// requests keep busy so that a further request stalls the far channel
localparam int FAR_CLAIM_WAYS = 8;
localparam int FAR_CLAIM_SET = 5;
localparam bit [47:0] FAR_CLAIM_SET_BASE = SCRATCH + 48'h8000;
localparam bit [5:0] FAR_CLAIM_BUSY_TAG = 6'd40;

bit far_claim_watch_on;
bit [15:0] far_claim_reg;
longint far_claim_write_at;
longint far_claim_answer_at;
longint far_claim_request_at[64];
longint far_claim_response_at[64];
bit far_claim_done[64];

// Record the enable write and the far transfers, sampled between edges
task automatic far_claim_watch();
  far_claim_write_at  = -1;
  far_claim_answer_at = -1;
  for (int t = 0; t < 64; t++) begin
    far_claim_request_at[t]  = -1;
    far_claim_response_at[t] = -1;
  end
  while (far_claim_watch_on) begin
    @(negedge clk);
    if (s_axil_awvalid && s_axil_awready && s_axil_awaddr == far_claim_reg &&
        far_claim_write_at < 0)
      far_claim_write_at = cycle;
    if (s_axil_bvalid && s_axil_bready && far_claim_write_at >= 0 && far_claim_answer_at < 0)
      far_claim_answer_at = cycle;
    if (far_req_valid && far_req_ready) far_claim_request_at[far_req_tag] = cycle;
    if (far_rsp_valid && far_rsp_ready && far_rsp_last) far_claim_response_at[far_rsp_tag] = cycle;
  end
endtask

// Send a far request and keep its beats when it is answered
task automatic far_claim_post(bit [5:0] tag, bit [2:0] op, bit [47:0] addr0, bit [47:0] addr1,
                              bit [127:0] compare, bit [127:0] swap);
  far_got[tag].delete();
  far_claim_done[tag] = 0;
  fork
    begin
      far_beat_t got[$];
      u_host.far(tag, op, addr0, addr1, compare, swap, got);
      far_got[tag] = got;
      far_claim_done[tag] = 1;
    end
  join_none
endtask

task automatic far_claim_wait_accepted(string what, bit [5:0] tag);
  int waited;
  waited = 0;
  while (far_claim_request_at[tag] < 0 && waited < FAR_CLAIM_WAIT_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  if (far_claim_request_at[tag] < 0)
    dv_error($sformatf("%s: far tag %0d not accepted in %0d cycles", what, tag, FAR_CLAIM_WAIT_LIMIT
             ));
endtask

// The enable must still be waiting, and no held far response may have gone
task automatic far_claim_expect_waiting(string what, string stage, bit [5:0] tags[$]);
  repeat (FAR_CLAIM_HOLD_CYCLES) @(posedge clk);
  if (claim_answered || far_claim_answer_at >= 0)
    dv_error($sformatf("%s: enable answered while %s", what, stage));
  else
    $display("  %s: enable still waiting after %0d cycles, %s", what, FAR_CLAIM_HOLD_CYCLES, stage);
  foreach (tags[i])
    if (far_claim_response_at[tags[i]] >= 0)
      dv_error($sformatf("%s: far tag %0d answered while held", what, tags[i]));
endtask

// Check a READ2 that was executed, beat by beat
function automatic void far_claim_check_pair(string what, far_beat_t beats[$], line_data_t first,
                                             line_data_t second);
  if (beats.size() != 2) begin
    dv_error($sformatf("%s: %0d beats, expected 2", what, beats.size()));
    return;
  end
  if (beats[0].status != FAR_OK || beats[0].applied || beats[0].last || beats[0].data != first)
    dv_error($sformatf(
             "%s: beat 0 status %0d applied %0d last %0d data %s",
             what,
             beats[0].status,
             beats[0].applied,
             beats[0].last,
             beats[0].data == first ? "as expected" : "not the expected line"
             ));
  if (beats[1].status != FAR_OK || beats[1].applied || !beats[1].last || beats[1].data != second)
    dv_error($sformatf(
             "%s: beat 1 status %0d applied %0d last %0d data %s",
             what,
             beats[1].status,
             beats[1].applied,
             beats[1].last,
             beats[1].data == second ? "as expected" : "not the expected line"
             ));
endfunction

task automatic far_claim_expect_refused(string what, bit [5:0] tag, bit [2:0] op, bit [47:0] addr0,
                                        bit [47:0] addr1, bit [127:0] compare, bit [127:0] swap);
  far_beat_t beats[$];
  u_host.far(tag, op, addr0, addr1, compare, swap, beats);
  if (!far_refusal_ok(beats))
    dv_error($sformatf(
             "%s: %0d beats, first status %0d applied %0d, expected one BAD_REQUEST beat",
             what,
             beats.size(),
             beats.size() != 0 ? beats[0].status : 3'd7,
             beats.size() != 0 ? beats[0].applied : 1'b0
             ));
endtask

// Host load of a ring line after the queue is idle: card memory, not an older copy
task automatic far_claim_expect_card(string what, line_addr_t line, line_data_t older);
  bit [511:0] data;
  bit [1:0] resp;
  bit poison;
  line_data_t card;
  string seen;
  card = u_mem.peek(line);
  if (card == older)
    dv_error($sformatf("%s: the engine left the line as the far requests saw it", what));
  u_host.load({line, 6'h0}, 8'd160, data, resp, poison);
  if (data == card) seen = "as in card memory";
  else if (data == older) seen = "the copy the far requests left";
  else seen = "neither card memory nor the old copy";
  if (resp != 2'b00 || poison || data != card)
    dv_error($sformatf("%s: load got RRESP %0d RUSER %0d, data %s", what, resp, poison, seen));
  else $display("  %s: load returned card memory", what);
endtask

function automatic line_addr_t far_claim_busy_line(int k);
  return line_of(FAR_CLAIM_SET_BASE) + line_addr_t'(FAR_CLAIM_SET + 32 * k);
endfunction

// Keep the ways of one set busy with FAA64 requests whose writes are held,
// then send one more request to the set, which waits for a way
task automatic far_claim_busy_set(string what, ref bit [5:0] tags[$], ref bit [63:0] olds[$]);
  line_data_t last;
  for (int k = 0; k <= FAR_CLAIM_WAYS; k++) begin
    line_addr_t line;
    line_data_t start;
    bit [5:0] tag;
    int waited;
    line = far_claim_busy_line(k);
    for (int w = 0; w < 16; w++) start[32*w+:32] = $urandom;
    u_mem.backdoor_write(line, start);
    tag = FAR_CLAIM_BUSY_TAG + 6'(k);
    tags.push_back(tag);
    olds.push_back(start[63:0]);
    if (k == FAR_CLAIM_WAYS) begin
      far_claim_post(tag, FAR_FAA64, {line, 6'h0}, '0, '0, 128'(k + 1));
      far_claim_wait_accepted(what, tag);
      break;
    end
    u_mem.hold_writes(line, 1);
    far_claim_post(tag, FAR_FAA64, {line, 6'h0}, '0, '0, 128'(k + 1));
    far_claim_wait_accepted(what, tag);
    waited = 0;
    while (u_mem.held_writes(
        line
    ) == 0 && waited < FAR_CLAIM_WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (u_mem.held_writes(line) == 0)
      dv_error($sformatf("%s: write of busy line %0d not held", what, k));
  end

  // The last request must not have reached its line
  repeat (FAR_CLAIM_LATE_CYCLES) @(posedge clk);
  last = u_mem.peek(far_claim_busy_line(FAR_CLAIM_WAYS));
  if (last[63:0] != olds[FAR_CLAIM_WAYS])
    dv_error($sformatf("%s: the request to the full set did not wait for a way", what));
  $display("  %s: %0d ways of set %0d busy, one more FAA64 waiting", what, FAR_CLAIM_WAYS,
           FAR_CLAIM_SET);
endtask

task automatic far_claim_release_set();
  for (int k = 0; k < FAR_CLAIM_WAYS; k++) u_mem.release_writes(far_claim_busy_line(k));
endtask

// One queue enable with a CAS64 and a READ2 on the rings of a disabled
// queue accepted before it, their responses held at the port
task automatic far_claim_case(string what, int queue, int mode, bit [5:0] first_tag,
                              sch_case_key keys[$]);
  sch_line_model model;
  line_addr_t cq_line;
  line_addr_t sq_line;
  line_addr_t bucket_line;
  line_data_t cq_start;
  line_data_t sq_start;
  bit [47:0] cas_addr;
  bit [63:0] compare;
  bit [63:0] swap;
  bit [63:0] old;
  bit [2:0] cas_status;
  bit cas_applied;
  bit [5:0] busy_tags[$];
  bit [63:0] busy_olds[$];
  bit [5:0] early_tags[$];
  bit [5:0] held_tags[$];
  bit [63:0] records[$];
  bit [31:0] status;
  bit [1:0] resp;
  int unsigned reg_timeout;
  longint last_waited;
  longint last_response;
  int waited;
  bit done;
  string held_by;
  $display("  %s: queue %0d", what, queue);
  claim_program_queue(queue);
  cq_line = line_of(cq_base(queue));
  sq_line = line_of(sq_base(queue));
  bucket_line = line_of(setups[0].base) + line_addr_t'(3);

  // Give the ring lines known data, with every CQ phase bit clear
  for (int w = 0; w < 16; w++) begin
    cq_start[32*w+:32] = $urandom;
    sq_start[32*w+:32] = $urandom;
  end
  for (int e = 0; e < 4; e++) cq_start[128*e+40] = 1'b0;
  u_mem.backdoor_write(cq_line, cq_start);
  u_mem.backdoor_write(sq_line, sq_start);
  model = new();
  model.set(cq_line, cq_start);
  model.set(sq_line, sq_start);

  // Predict the CAS64 on entry 0's result word and the READ2 behind it
  cas_addr = cq_base(queue) + 48'd8;
  compare = model.word(cas_addr);
  swap = {$urandom, $urandom};
  model.far_op(FAR_CAS64, cas_addr, compare, swap, old, cas_status, cas_applied);

  // Hold the far responses, and the fill or a way when the mode asks
  far_claim_reg = qreg(queue, SCH_REG_Q_CTRL);
  far_claim_watch_on = 1;
  fork
    far_claim_watch();
  join_none
  u_host.hold_far = 1;
  repeat (2) @(posedge clk);
  if (mode == FAR_CLAIM_FILL_HELD) u_mem.hold_reads(cq_line, 1);
  if (mode == FAR_CLAIM_QUEUED) far_claim_busy_set(what, busy_tags, busy_olds);
  early_tags = busy_tags;
  early_tags.push_back(first_tag);
  early_tags.push_back(6'(first_tag + 1));

  // Send the CAS64 and the READ2
  far_claim_post(first_tag, FAR_CAS64, cas_addr, '0, 128'(compare), 128'(swap));
  far_claim_wait_accepted(what, first_tag);
  far_claim_post(6'(first_tag + 1), FAR_READ2, {cq_line, 6'h0}, {sq_line, 6'h0}, '0, '0);
  far_claim_wait_accepted(what, 6'(first_tag + 1));
  waited = 0;
  if (mode == FAR_CLAIM_FILL_HELD) begin
    while (u_mem.held_reads(
        cq_line
    ) == 0 && waited < FAR_CLAIM_WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (u_mem.held_reads(cq_line) == 0) dv_error($sformatf("%s: CQ line fill not held", what));
  end else if (mode == FAR_CLAIM_EXECUTED) begin
    while (u_mem.peek(
        cq_line
    ) != model.lines[cq_line] && waited < FAR_CLAIM_WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (u_mem.peek(cq_line) != model.lines[cq_line])
      dv_error($sformatf("%s: CAS64 not written to card memory", what));
  end
  repeat (FAR_CLAIM_LATE_CYCLES) @(posedge clk);
  if (mode != FAR_CLAIM_EXECUTED && u_mem.peek(cq_line) != cq_start)
    dv_error($sformatf("%s: CAS64 executed before the enable", what));
  if (mode == FAR_CLAIM_EXECUTED) held_by = "CAS64 in card memory";
  else if (mode == FAR_CLAIM_FILL_HELD) held_by = "CQ line fill held";
  else held_by = "both behind the request waiting for a way";
  $display("  %s: CAS64 and READ2 accepted, %s", what, held_by);

  // Enable the queue
  reg_timeout   = u_reg.timeout;
  u_reg.timeout = 20000;
  claim_write_start(far_claim_reg);
  waited = 0;
  while (far_claim_write_at < 0 && waited < FAR_CLAIM_WAIT_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  if (far_claim_write_at < 0) dv_error($sformatf("%s: enable write not accepted", what));

  // A CAS64 on the CQ line sent well after the write is refused
  repeat (FAR_CLAIM_LATE_CYCLES) @(posedge clk);
  far_claim_post(6'(first_tag + 2), FAR_CAS64, cq_base(queue) + 48'd16, '0, '0, 128'h1);
  held_tags = early_tags;
  held_tags.push_back(6'(first_tag + 2));

  // Let the blocked requests go, then the responses
  if (mode == FAR_CLAIM_FILL_HELD) begin
    far_claim_expect_waiting(what, "the CQ line fill is held", held_tags);
    u_mem.release_reads(cq_line);
  end
  if (mode == FAR_CLAIM_QUEUED) begin
    far_claim_expect_waiting(what, "the set's writes are held", held_tags);
    far_claim_release_set();
  end
  if (mode != FAR_CLAIM_EXECUTED) begin
    waited = 0;
    while (u_mem.peek(
        cq_line
    ) != model.lines[cq_line] && waited < FAR_CLAIM_WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (u_mem.peek(cq_line) != model.lines[cq_line])
      dv_error($sformatf("%s: CAS64 not in card memory after the release", what));
    else if (claim_answered)
      $display("  %s: CAS64 reached card memory after the enable was answered", what);
  end
  far_claim_expect_waiting(what, "far responses are held", held_tags);
  u_host.hold_far = 0;
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
    done = 1;
    foreach (held_tags[i]) if (!far_claim_done[held_tags[i]]) done = 0;
  end while (!done && waited < FAR_CLAIM_WAIT_LIMIT);
  claim_write_wait(what, CLAIM_ANSWER_LIMIT + 1000);
  far_claim_watch_on = 0;
  u_reg.timeout = reg_timeout;

  // Responses as the model predicts
  foreach (busy_tags[k])
    plan_far_check($sformatf("%s: FAA64 on busy line %0d", what, k), far_got[busy_tags[k]], FAR_OK,
                   1, 1, 512'(busy_olds[k]));
  plan_far_check($sformatf("%s: CAS64 on CQ entry 0", what), far_got[first_tag], cas_status,
                 cas_applied, 1, 512'(old));
  far_claim_check_pair($sformatf("%s: READ2 of CQ and SQ line 0", what), far_got[first_tag+1],
                       model.lines[cq_line], model.lines[sq_line]);
  if (!far_refusal_ok(far_got[first_tag+2]))
    dv_error($sformatf(
             "%s: CAS64 sent after the enable write got %0d beats, status %0d",
             what,
             far_got[first_tag+2].size(),
             far_got[first_tag+2].size() != 0 ? far_got[first_tag+2][0].status : 3'd7
             ));
  if (u_mem.peek(cq_line) != model.lines[cq_line])
    dv_error($sformatf("%s: card memory CQ line 0 differs from the model after the CAS64", what));

  // The enable is answered OKAY after the earlier responses, within the drain bound
  last_waited = -1;
  foreach (early_tags[i]) begin
    if (far_claim_response_at[early_tags[i]] < 0)
      dv_error($sformatf("%s: no response of far tag %0d seen", what, early_tags[i]));
    else if (far_claim_response_at[early_tags[i]] > last_waited)
      last_waited = far_claim_response_at[early_tags[i]];
  end
  last_response = last_waited > far_claim_response_at[first_tag+2] ? last_waited :
      far_claim_response_at[first_tag+2];
  if (far_claim_answer_at < 0 || last_waited < 0)
    dv_error($sformatf("%s: enable answer or far responses not seen at the ports", what));
  else if (far_claim_answer_at <= last_waited)
    dv_error($sformatf(
             "%s: enable answered %0d cycles before the last far response was taken",
             what,
             last_waited - far_claim_answer_at
             ));
  else if (far_claim_answer_at - last_response > CLAIM_ANSWER_LIMIT)
    dv_error($sformatf(
             "%s: enable answered %0d cycles after the last far response, limit %0d",
             what,
             far_claim_answer_at - last_response,
             CLAIM_ANSWER_LIMIT
             ));
  else
    $display(
        "  %s: enable answered %0d cycles after the last far response",
        what,
        far_claim_answer_at - last_response
    );
  if (claim_resp != 2'b00) begin
    dv_error($sformatf("%s: enable got %0d, expected OKAY", what, claim_resp));
    return;
  end
  claim_queue_on(queue);

  // Far requests on the rings in use are refused
  far_claim_expect_refused($sformatf("%s: CAS64 on CQ entry 0 in use", what), 6'(first_tag + 3),
                           FAR_CAS64, cas_addr, '0, 128'(swap), 128'(~swap));
  far_claim_expect_refused($sformatf("%s: READ2 of a bucket and SQ line 0", what),
                           6'(first_tag + 4), FAR_READ2, {bucket_line, 6'h0}, {sq_line, 6'h0}, '0,
                           '0);
  far_claim_expect_refused($sformatf("%s: READ2 of CQ line 0 and a bucket", what),
                           6'(first_tag + 5), FAR_READ2, {cq_line, 6'h0}, {bucket_line, 6'h0}, '0,
                           '0);
  if (u_mem.peek(cq_line) != model.lines[cq_line])
    dv_error($sformatf("%s: a refused request changed CQ line 0", what));

  // The engine writes the CQ line, then the queue is disabled
  claim_traffic(queue, keys);
  queue_on[queue] = 0;
  u_reg.write_expect(far_claim_reg, 32'h0);
  waited = 0;
  do begin
    repeat (16) @(posedge clk);
    u_reg.read(qreg(queue, SCH_REG_Q_STATUS), status, resp);
    waited += 16;
  end while (!status[SCH_REG_QSTATUS_IDLE] && waited < 20000);
  if (!status[SCH_REG_QSTATUS_IDLE]) dv_error($sformatf("%s: queue never idle", what));
  repeat (16) @(posedge clk);

  // Host loads and a READ2 see card memory
  far_claim_expect_card($sformatf("%s: CQ line 0", what), cq_line, model.lines[cq_line]);
  far_claim_expect_card($sformatf("%s: SQ line 0", what), sq_line, model.lines[sq_line]);
  begin
    far_beat_t beats[$];
    u_host.far(6'(first_tag + 6), FAR_READ2, {cq_line, 6'h0}, {sq_line, 6'h0}, '0, '0, beats);
    far_claim_check_pair($sformatf("%s: READ2 of CQ and SQ line 0 after the queue is idle", what),
                         beats, u_mem.peek(cq_line), u_mem.peek(sq_line));
  end

  // Refused far requests leave no record, and nothing else gave one
  read_errlog(records);
  foreach (records[i])
    dv_error($sformatf(
             "%s: error log record unit %0d code %02h info %0h",
             what,
             records[i][59:56],
             records[i][55:48],
             records[i][47:0]
             ));
endtask

task automatic test_far_claim();
  sch_case_key keys[$];
  start_test("far_claim");
  keys_of("ops", 0, keys);

  // Fix the memory latency, which the answer bound assumes
  u_mem.set_latency(CLAIM_LATENCY, CLAIM_LATENCY);
  enable_table(0);
  far_claim_case("executed", 12, FAR_CLAIM_EXECUTED, 6'd1, keys);
  far_claim_case("fill held", 13, FAR_CLAIM_FILL_HELD, 6'd11, keys);
  far_claim_case("queued", 14, FAR_CLAIM_QUEUED, 6'd21, keys);
  u_mem.end_holds();
  end_test("far_claim");
endtask
