// Further path search tests

localparam bit [47:0] PATH_HOT_RECORDS = 48'h0000_00C0_0000;
localparam int PATH_HOT_RECORD_LINES = 4096;

// Searches over buckets that share one set of the read index
task automatic test_path_crowd();
  path_quiet_insert("path_crowd_wide", "crowd", "crowdwide", 1, 8, 256, "crowd");
  path_quiet_insert("path_crowd_narrow", "crowd", "crowdnarrow", 1, 8, 256, "crowd");
endtask

// Find the completion entry of a command in its CQ ring
function automatic bit path_cq_entry(int queue, bit [31:0] id, output bit [127:0] entry);
  for (int i = 0; i < (1 << cq_log2[queue]); i++) begin
    line_data_t data;
    data = u_mem.peek(line_of(cq_base(queue)) + 42'(i / 4));
    if (data[128*(i%4)+:32] == id) begin
      entry = data[128*(i%4)+:128];
      return 1;
    end
  end
  entry = '0;
  return 0;
endfunction

function automatic bit [63:0] path_result(int queue, bit [31:0] id);
  bit [127:0] entry;
  if (!path_cq_entry(queue, id, entry))
    dv_error($sformatf("no completion entry of id 0x%0h in CQ %0d", id, queue));
  return entry[127:64];
endfunction

// Hot-line stream state, kept in the module because forked requests fill it in
bit [63:0] path_hot_olds[$];
bit path_hot_busy[64];
int path_hot_in_flight;
int path_hot_gap;
longint path_hot_first;
longint path_hot_span;
bit path_hot_stop;

// FAA64 on one word every four cycles, each on its own tag, until stopped.
// The old values are kept in the order the channel accepted the requests. Each
// response waits for its line write, so 63 tags cover a write latency of up to
// about 250 cycles at this rate.
task automatic path_hot_stream(bit [47:0] addr, bit [63:0] addend, int tags);
  longint last;
  int sent;
  path_hot_olds.delete();
  path_hot_in_flight = 0;
  path_hot_gap = 0;

  // Make the line resident with an FAA64 of zero
  begin
    far_beat_t beats[$];
    u_host.far(6'd63, FAR_FAA64, addr, '0, '0, '0, beats);
    if (beats.size() != 1 || beats[0].status != FAR_OK)
      dv_error($sformatf("FAA64 of zero on %0h: status %0d", addr,
                         beats.size() != 0 ? beats[0].status : 3'd7));
  end
  last = cycle;
  sent = 0;
  while (!path_hot_stop) begin
    int tag;
    tag = sent % tags;
    while (path_hot_busy[tag]) @(posedge clk);
    path_hot_busy[tag] = 1;
    path_hot_olds.push_back('0);
    path_hot_in_flight++;
    fork
      automatic int t = tag;
      automatic int index = sent;
      begin
        far_beat_t beats[$];
        u_host.far(6'(t), FAR_FAA64, addr, '0, '0, {64'h0, addend}, beats);
        if (beats.size() != 1 || beats[0].status != FAR_OK || !beats[0].applied)
          dv_error($sformatf("hot FAA64 %0d on %0h: status %0d applied %0d", index, addr,
                             beats.size() != 0 ? beats[0].status : 3'd7,
                             beats.size() != 0 ? beats[0].applied : 1'b0));
        path_hot_olds[index] = beats.size() != 0 ? beats[0].data[63:0] : '0;
        path_hot_busy[t] = 0;
        path_hot_in_flight--;
      end
    join_none

    // Wait for the request to be accepted, then send the next one four cycles on
    do @(posedge clk); while (!(far_req_valid && far_req_ready && far_req_tag == 6'(tag)));
    if (sent != 0 && int'(cycle - last) > path_hot_gap) path_hot_gap = int'(cycle - last);
    if (sent == 0) path_hot_first = cycle;
    last = cycle;
    sent++;
    repeat (3) @(posedge clk);
  end
  path_hot_span = last - path_hot_first;
  while (path_hot_in_flight != 0) @(posedge clk);
endtask

// Rate the stream reached. A gap as long as a record fetch (120 cycles here)
// would let a pointer-table upsert see an unchanged slot.
function automatic void path_hot_report();
  $display("  %0d FAA64 sent, one every %0.2f cycles, longest gap %0d cycles",
           path_hot_olds.size(), real'(path_hot_span) / real'(path_hot_olds.size() - 1),
           path_hot_gap);
  if (path_hot_gap >= 100)
    dv_error($sformatf("FAA64 stream held for %0d cycles", path_hot_gap));
endfunction

// Upsert, lookups and delete of one key while the host adds to its value word
// every four cycles. On an inline table the engine compares only the key, so
// the old values seen by the host show exactly where each command took effect.
task automatic path_hot_inline();
  sch_case_key keys[$];
  sch_case_key key;
  sch_case_key none[$];
  bit [63:0] upsert_value;
  bit [63:0] upsert_result;
  bit [63:0] lookup_result;
  bit [63:0] delete_result;
  bit [63:0] leftover;
  bit [31:0] ids[4];
  bit [47:0] addr;
  far_beat_t beats[$];
  int kicks[9];
  int lookups;
  int at_upsert;
  int at_delete;
  bit ok;
  path_start("path_hot_inline");
  u_mem.set_latency(120, 120);
  path_place("chain2", 0);
  path_group("chain2", keys, 0);
  key = keys[0];
  addr = path_slot_addr(0, key.place_bucket, key.place_slot) + 48'd8;
  enable_table(0, 8, 256, 2);
  for (int q = 0; q < 4; q++) enable_queue(q);
  upsert_value = {$urandom, $urandom} | 64'h8000_0000_0000_0001;
  $display("  key %0h in bucket %0h slot %0d, value word %0h", key.key[63:0], key.place_bucket,
           key.place_slot, addr);

  // Commands on the key, with lookups of other keys on other queues
  path_hot_stop = 0;
  fork
    path_hot_stream(addr, 64'h1, 63);
    begin
      bit [31:0] id;
      repeat (200) @(posedge clk);
      submit(0, OP_UPSERT, 0, 8, key.key, upsert_value, 0, ids[0]);
      submit(0, OP_LOOKUP, 0, 8, key.key, 0, 0, ids[1]);
      submit(0, OP_DELETE, 0, 8, key.key, 0, 0, ids[2]);
      submit(0, OP_LOOKUP, 0, 8, key.key, 0, 0, ids[3]);
      for (int i = 0; i < 3; i++) pending[ids[i]].check_result = 0;
      for (int i = 1; i < 25; i++) submit(1 + i % 3, OP_LOOKUP, 0, 8, keys[i].key, 0, 0, id);
      for (int q = 0; q < 4; q++) ring(q);
      wait_idle(40000, ok);
      repeat (200) @(posedge clk);
      path_hot_stop = 1;
    end
  join
  path_hot_report();
  upsert_result = path_result(0, ids[0]);
  lookup_result = path_result(0, ids[1]);
  delete_result = path_result(0, ids[2]);

  // The old values run from the start value, then from the upsert's value, then
  // from zero once the delete cleared the slot
  at_upsert = 0;
  while (at_upsert < path_hot_olds.size() && path_hot_olds[at_upsert] == key.value + 64'(at_upsert)) at_upsert++;
  at_delete = at_upsert;
  while (at_delete < path_hot_olds.size() && path_hot_olds[at_delete] == upsert_value + 64'(at_delete - at_upsert))
    at_delete++;
  $display("  upsert after FAA64 %0d, delete after FAA64 %0d; results %0h, %0h, %0h",
           at_upsert, at_delete, upsert_result, lookup_result, delete_result);
  for (int i = at_delete; i < path_hot_olds.size(); i++) begin
    if (path_hot_olds[i] != 64'(i - at_delete)) begin
      dv_error($sformatf("FAA64 %0d returned %0h, which no order of the commands gives", i,
                         path_hot_olds[i]));
      break;
    end
  end
  if (upsert_result != key.value + 64'(at_upsert))
    dv_error($sformatf("upsert result %0h, expected %0h", upsert_result,
                       key.value + 64'(at_upsert)));
  if (delete_result != upsert_value + 64'(at_delete - at_upsert))
    dv_error($sformatf("delete result %0h, expected %0h", delete_result,
                       upsert_value + 64'(at_delete - at_upsert)));
  if (lookup_result < upsert_value || lookup_result > delete_result)
    dv_error($sformatf("lookup result %0h outside %0h to %0h", lookup_result, upsert_value,
                       delete_result));

  // The slot is empty, and the host takes back the value it added since
  u_host.far(6'd40, FAR_SWAP64, addr, '0, '0, '0, beats);
  leftover = 64'(path_hot_olds.size() - at_delete);
  path_check_far("SWAP64 of the cleared slot's value word", beats, FAR_OK, 1, leftover);
  models[0].entries.delete(sch_table_model::name(8, key.key));
  path_images[0].slot_id[key.place_bucket][key.place_slot] = '0;
  void'(path_check_moves(0, path_images[0], null, 0));
  path_lookup_all(0, path_images[0], none, lookups);
  path_no_kicks(kicks);
  path_check_stats(0, lookups + 26, 0, 1, 1, kicks, 0, 0);
  path_end("path_hot_inline");
endtask

// The same on a pointer table, where the host moves the record pointer one line
// on every four cycles. Each record line holds the key, so the slot keeps its
// key while its whole word changes, and upsert and delete run out of retries.
task automatic path_hot_pointer();
  sch_case_key keys[$];
  sch_case_key key;
  sch_case_key none[$];
  bit [63:0] pointer;
  bit [63:0] result;
  bit [63:0] spare;
  bit [31:0] ids[4];
  bit [47:0] addr;
  line_data_t data;
  int kicks[9];
  int lookups;
  int retry;
  bit ok;
  path_start("path_hot_pointer");
  u_mem.set_latency(120, 120);
  path_place("pchain4", 5);
  path_group("pchain4", keys, 5);
  key = keys[0];
  retry = 2;
  pointer = {16'h0, PATH_HOT_RECORDS[47:6], 6'(key.length - 1)};
  for (int i = 0; i < PATH_HOT_RECORD_LINES; i++)
    write_record(pointer + 64'(64 * i), key.length, key.key);
  data = u_mem.peek(path_bucket_line(5, key.place_bucket));
  data[64*key.place_slot+:64] = {key.tag, pointer[47:0]};
  u_mem.backdoor_write(path_bucket_line(5, key.place_bucket), data);
  models[5].entries[sch_table_model::name(key.length, key.key)] = pointer;
  addr = path_slot_addr(5, key.place_bucket, key.place_slot);
  enable_table(5, 8, 256, retry);
  for (int q = 0; q < 4; q++) enable_queue(q);
  spare_record(key.length, key.key, spare);
  $display("  key of %0d bytes in bucket %0h slot %0d, retry limit %0d", key.length,
           key.place_bucket, key.place_slot, retry);

  path_hot_stop = 0;
  fork
    path_hot_stream(addr, 64'd64, 63);
    begin
      repeat (200) @(posedge clk);
      submit_forced(0, OP_UPSERT, key, spare, st(ST_CONFLICT), ids[0]);
      submit_forced(0, OP_LOOKUP, key, 0, st(ST_FOUND), ids[1]);
      submit_forced(0, OP_DELETE, key, 0, st(ST_CONFLICT), ids[2]);
      ring(0);
      wait_idle(40000, ok);
      path_hot_stop = 1;
    end
  join
  path_hot_report();
  if (path_hot_olds.size() >= PATH_HOT_RECORD_LINES)
    dv_error("the stream ran past the record lines written for it");
  foreach (path_hot_olds[i]) begin
    if (path_hot_olds[i] != {key.tag, pointer[47:0]} + 64'(64 * i)) begin
      dv_error($sformatf("FAA64 %0d returned %0h, the engine changed the slot", i, path_hot_olds[i]));
      break;
    end
  end
  result = path_result(0, ids[1]);
  if (result[5:0] != pointer[5:0] || result < pointer ||
      result >= pointer + 64'(64 * path_hot_olds.size() + 64))
    dv_error($sformatf("lookup result %0h is not a pointer the slot held", result));

  // The key keeps the last pointer the host wrote
  pointer = pointer + 64'(64 * path_hot_olds.size());
  models[5].entries[sch_table_model::name(key.length, key.key)] = pointer;
  data = u_mem.peek(path_bucket_line(5, key.place_bucket));
  if (data[64*key.place_slot+:64] != {key.tag, pointer[47:0]})
    dv_error($sformatf("slot holds %0h, expected %0h", data[64*key.place_slot+:64],
                       {key.tag, pointer[47:0]}));
  submit(0, OP_LOOKUP, 5, key.length, key.key, 0, 0, ids[3]);
  ring(0);
  wait_idle(40000, ok);
  path_images[5] = path_read_image(5, path_images[5]);
  path_lookup_all(5, path_images[5], none, lookups);
  path_no_kicks(kicks);
  path_check_stats(5, lookups + 2, 0, 1, 1, kicks, 2 * retry, 0);
  path_end("path_hot_pointer");
endtask

task automatic test_path_upsert_hot();
  path_hot_inline();
  path_hot_pointer();
endtask

// Host accesses to a bucket line that card memory returns poisoned, then a
// full-line store that replaces it
task automatic test_path_poison_store();
  sch_case_key keys[$];
  sch_case_key key;
  sch_case_key none[$];
  line_addr_t line;
  line_data_t original;
  line_data_t replaced;
  bit [511:0] data;
  bit [63:0] records[$];
  bit [63:0] value;
  bit [31:0] id;
  bit [1:0] resp;
  bit poison;
  far_beat_t beats[$];
  int kicks[9];
  int lookups;
  bit ok;
  path_start("path_poison_store");
  path_place("chain2", 0);
  path_group("chain2", keys, 0);
  key = keys[0];
  line = path_bucket_line(0, key.place_bucket);
  enable_table(0, 8, 256, 2);
  for (int q = 0; q < 4; q++) enable_queue(q);
  read_errlog(records);
  original = u_mem.peek(line);
  u_mem.inject_poison(line, 1000);

  // Load, partial store, far atomic and lookup all see the poison
  u_host.load({line, 6'h0}, 8'd30, data, resp, poison);
  $display("  load: RRESP %0d RUSER %0d", resp, poison);
  if (resp != 0 || !poison) dv_error($sformatf("load: RRESP %0d RUSER %0d, expected 0 and 1", resp,
                                               poison));
  u_host.store({line, 6'h0}, 8'd31, {8{64'h5555_AAAA_5555_AAAA}}, 64'hFF << (16 * key.place_slot + 8),
               resp);
  $display("  partial store: BRESP %0d", resp);
  if (resp != 2'b10) dv_error($sformatf("partial store: BRESP %0d, expected SLVERR", resp));
  u_host.far(6'd32, FAR_FAA64, path_slot_addr(0, key.place_bucket, key.place_slot) + 48'd8, '0,
             '0, 128'h1, beats);
  if (beats.size() != 1 || beats[0].status != FAR_POISONED || beats[0].applied)
    dv_error($sformatf("FAA64: status %0d applied %0d, expected POISONED not applied",
                       beats.size() != 0 ? beats[0].status : 3'd7,
                       beats.size() != 0 ? beats[0].applied : 1'b0));
  submit_forced(0, OP_LOOKUP, key, 0, st(ST_POISONED), id);
  ring(0);
  wait_idle(40000, ok);
  if (u_mem.peek(line) != original) dv_error("card memory changed under the poison");

  // A full-line store replaces the line without reading it
  replaced = original;
  value = {$urandom, $urandom} | 64'h1;
  replaced[128*key.place_slot+64+:64] = value;
  u_host.store({line, 6'h0}, 8'd33, replaced, '1, resp);
  $display("  full-line store: BRESP %0d", resp);
  if (resp != 0) dv_error($sformatf("full-line store: BRESP %0d, expected OKAY", resp));
  if (u_mem.peek(line) != replaced) dv_error("full-line store is not in card memory");
  u_mem.clear_errors();
  u_host.load({line, 6'h0}, 8'd34, data, resp, poison);
  if (resp != 0 || poison || data != replaced)
    dv_error($sformatf("load after the full-line store: RRESP %0d RUSER %0d, data %s", resp,
                       poison, data == replaced ? "as stored" : "differs"));
  models[0].entries[sch_table_model::name(8, key.key)] = value;
  submit(0, OP_LOOKUP, 0, 8, key.key, 0, 0, id);
  ring(0);
  wait_idle(40000, ok);

  read_errlog(records);
  foreach (records[i]) $display("  error log: unit %0d code %02h info %0h", records[i][59:56],
                                records[i][55:48], records[i][47:0]);
  if (!has_record(records, 4'd2, 8'h02, {line, 6'h0}))
    dv_error("no FILL_POISON record for the poisoned line");
  path_lookup_all(0, path_images[0], none, lookups);
  path_no_kicks(kicks);
  path_check_stats(0, lookups + 2, 0, 0, 0, kicks, 0, 0);
  path_end("path_poison_store");
endtask

// SLVERR or poison on the fill of a move step's source or destination line. A
// table invalidate drops both lines while the path's log write is held, so the
// step must fill them again.
task automatic path_step_fill_case(string name, bit on_destination, bit poisoned);
  sch_case_key key;
  sch_case_key spares[$];
  sch_case_key none[$];
  sch_path_image prior;
  int route[$];
  int kicks[9];
  int lookups;
  int waited;
  line_addr_t source;
  line_addr_t destination;
  line_addr_t failing;
  bit [63:0] records[$];
  bit [31:0] id;
  bit [31:0] status;
  bit [1:0] resp;
  bit seen;
  bit ok;
  path_chain_setup(name, 2, key, spares, route);
  source = path_bucket_line(0, route[route.size()-2]);
  destination = path_bucket_line(0, route[route.size()-1]);
  failing = on_destination ? destination : source;
  $display("  %s on the fill of the %s line %0h", poisoned ? "poison" : "SLVERR",
           on_destination ? "destination" : "source", failing);
  read_errlog(records);
  prior = path_read_image(0, path_images[0]);
  path_arm_log();
  submit_forced(0, OP_INSERT, key, key.value, st(poisoned ? ST_POISONED : ST_MEM_ERROR), id);
  ring(0);
  path_wait_log(1, 40000, seen);
  if (!seen) dv_error("no path logged");

  // Drop the table's lines, then fail the next fill of one of them
  u_reg.write_expect(tctl(0, SCH_REG_TCTL_CTRL), 32'h5);
  waited = 0;
  do begin
    repeat (16) @(posedge clk);
    waited += 16;
    u_reg.read(tctl(0, SCH_REG_TCTL_CTRL), status, resp);
  end while (status[SCH_REG_TCTRL_INVALIDATE] && waited < 4000);
  $display("  invalidate %s after %0d cycles", status[SCH_REG_TCTRL_INVALIDATE] ? "still running" :
           "done", waited);
  if (status[SCH_REG_TCTRL_INVALIDATE])
    dv_error("the invalidate did not finish while the path waited for its log write");
  if (poisoned) u_mem.inject_poison(failing, 1);
  else u_mem.inject_rd_slverr(failing, 1);
  path_release_log();
  path_disarm_all();
  wait_idle(40000, ok);
  $display("  insert: %s with %0d kicks after %0d paths", status_name(last_status[id]),
           last_kicks[id], path_log_seen.size());

  // Nothing moved, the log line is closed and the fill error is recorded
  void'(path_check_moves(0, prior, null, 0));
  for (int i = 0; i < PATH_LOG_LINES; i++) begin
    line_data_t log;
    log = u_mem.peek(line_of(MOVE_LOG_BASE) + 42'(i));
    if (log[0]) dv_error($sformatf("move log line %0d still VALID", i));
  end
  read_errlog(records);
  foreach (records[i]) $display("  error log: unit %0d code %02h info %0h", records[i][59:56],
                                records[i][55:48], records[i][47:0]);
  if (!has_record(records, 4'd2, poisoned ? 8'h02 : 8'h01, {failing, 6'h0}) &&
      !has_record(records, 4'd8, poisoned ? 8'h02 : 8'h01, {failing, 6'h0}))
    dv_error($sformatf("no %s record for line %0h", poisoned ? "FILL_POISON" : "FILL_SLVERR",
                       failing));
  u_mem.clear_errors();
  path_check_stashed(0, null, 0);
  path_lookup_all(0, path_images[0], none, lookups);
  path_no_kicks(kicks);
  path_check_stats(0, lookups, 1, 0, 0, kicks, 0, 0);
  path_end(name);
endtask

task automatic test_path_step_fills();
  path_step_fill_case("path_step_fill_source_slverr", 0, 0);
  path_step_fill_case("path_step_fill_source_poison", 0, 1);
  path_step_fill_case("path_step_fill_destination_slverr", 1, 0);
  path_step_fill_case("path_step_fill_destination_poison", 1, 1);
endtask
