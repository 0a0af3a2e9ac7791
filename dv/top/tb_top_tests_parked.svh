// Every move log line parked

// Refuse every write of the destination line for the whole test
localparam int PARKED_FAILS = 4000;
localparam int PARKED_WAIT = 20000;
localparam bit [7:0] PARKED_CLEAR_LOST = 8'h0C;

// Count the move log lines that card memory holds with VALID set
function automatic int parked_valid_logs();
  int count;
  count = 0;
  for (int i = 0; i < PATH_LOG_LINES; i++)
  if (u_mem.peek(open_log_line(i)) & line_data_t'(1)) count++;
  return count;
endfunction

// Send one insert and wait for it, reporting a hang
task automatic parked_insert(int queue, sch_case_key key, bit forced, bit [7:0] expected,
                             string what, output bit ok);
  bit [31:0] id;
  if (forced) submit_forced(queue, OP_INSERT, key, key.value, st(expected), id);
  else begin
    submit(queue, OP_INSERT, key.table_number, key.length, key.key, key.value, 0, id);
    pending[id].allowed = st(expected);
  end
  ring(queue);
  wait_idle(PARKED_WAIT, ok);
  if (!ok) begin
    dv_error($sformatf("%s: no completion within %0d cycles", what, PARKED_WAIT));
    return;
  end
  $display("  %s: %s with %0d kicks", what, status_name(last_status[id]), last_kicks[id]);
endtask

// Park all 16 lines with one path whose copying write fails on every try,
// then check that paths of any table are still answered, and that a
// disable and enable frees the lines
task automatic test_mover_parked();
  sch_case_key key;
  sch_case_key pointer_key;
  sch_case_key spares[$];
  sch_case_key target[$];
  sch_case_key none[$];
  sch_path_image prior;
  sch_path_image pointer_prior;
  path_verdict_e verdict;
  line_addr_t destination;
  bit [63:0] records[$];
  int route[$];
  int chain_kicks;
  int pointer_kicks;
  int lost_records;
  int log_writes;
  int lookups;
  bit ok;
  path_chain_setup("mover_parked", 2, key, spares, route);
  u_mem.set_latency(4, 12);
  prior = path_read_image(0, path_images[0]);
  destination = path_bucket_line(0, route[route.size()-1]);
  verdict = prior.verdict(key.primary, key.alternate, 8, 256, chain_kicks);
  $display("  model expects %s with %0d kicks, first copy into line %0h", verdict.name(),
           chain_kicks, destination);
  if (verdict != PATH_FOUND || chain_kicks != route.size() - 1) begin
    dv_error("the chain image gives no single path");
    path_end("mover_parked");
    return;
  end

  // Park one line per insert: the copy and the four writes that follow it fail
  u_mem.fail_writes(destination, PARKED_FAILS);
  lost_records = 0;
  for (int i = 0; i < PATH_LOG_LINES; i++) begin
    parked_insert(0, key, 1, ST_MEM_ERROR, $sformatf("insert %0d", i), ok);
    if (!ok) begin
      path_end("mover_parked");
      return;
    end
    read_errlog(records);
    lost_records += open_records(records, OPEN_UNIT_FAU, PARKED_CLEAR_LOST, {destination, 6'h0},
                                 '1);
    if (parked_valid_logs() != i + 1)
      dv_error($sformatf("%0d valid move log lines after %0d lost steps", parked_valid_logs(),
                         i + 1));
  end
  repeat (200) @(posedge clk);
  read_errlog(records);
  lost_records += open_records(records, OPEN_UNIT_FAU, PARKED_CLEAR_LOST, {destination, 6'h0}, '1);
  $display("  %0d log lines valid, %0d MOVE_CLEAR_LOST records", parked_valid_logs(),
           lost_records);
  if (lost_records != PATH_LOG_LINES)
    dv_error($sformatf("%0d MOVE_CLEAR_LOST records, expected %0d", lost_records, PATH_LOG_LINES));

  // Check that a path found now is answered MEM_ERROR with no log write
  log_writes = path_log_seen.size();
  parked_insert(1, key, 1, ST_MEM_ERROR, "insert with every line parked", ok);
  if (!ok) begin
    path_end("mover_parked");
    return;
  end
  if (path_log_seen.size() != log_writes)
    dv_error($sformatf("%0d move log writes while every line was parked",
                       path_log_seen.size() - log_writes));

  // Enable a pointer table, whose repair must leave table 0's lines parked
  path_place("pchain4", 5);
  path_group("pnew4", target);
  pointer_key = target[0];
  path_images[5].add_key(pointer_key);
  write_record(pointer_key.value[47:0], pointer_key.length, pointer_key.key);
  pointer_prior = path_read_image(5, path_images[5]);
  enable_table(5, 3, 256, 0);
  if (parked_valid_logs() != PATH_LOG_LINES)
    dv_error($sformatf("%0d valid move log lines after another table's repair",
                       parked_valid_logs()));

  // Check that a search that finds no path still sends the key to the stash
  verdict = pointer_prior.verdict(pointer_key.primary, pointer_key.alternate, 3, 256,
                                  pointer_kicks);
  if (verdict != PATH_NONE) dv_error($sformatf("pointer image gives %s", verdict.name()));
  parked_insert(2, pointer_key, 0, ST_INSERTED_STASH, "pointer insert with no path", ok);
  if (!ok) begin
    path_end("mover_parked");
    return;
  end
  path_check_stashed(5, pointer_key, 1);

  // Disable and enable table 0, whose repair frees every line
  u_mem.fail_writes(destination, 0);
  u_reg.write_expect(tctl(0, SCH_REG_TCTL_CTRL), 32'h0);
  wait_table_empty(0);
  table_repaired[0] = 0;
  enable_table(0, 8, 256, 2);
  open_no_valid_log("after the repair");
  void'(path_check_moves(0, prior, null, 0));

  // Check that the path now runs
  parked_insert(3, key, 0, ST_INSERTED, "insert after the repair", ok);
  if (!ok) begin
    path_end("mover_parked");
    return;
  end
  path_images[0] = path_check_moves(0, prior, key, chain_kicks);
  path_lookup_all(0, path_images[0], none, lookups);
  path_lookup_all(5, path_images[5], none, lookups);
  path_end("mover_parked");
endtask
