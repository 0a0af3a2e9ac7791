// Resets after a move step whose last write failed, and the log clear in flight

typedef enum int {
  STEP_RESTORE,
  STEP_SOURCE,
  STEP_DEST
} step_fail_e;

// Wait until the memory model has served a number of write SLVERRs, applied
// ones included
task automatic step_wait_slverr(longint unsigned count, output bit seen);
  longint unsigned rd_slverr;
  longint unsigned wr_slverr;
  longint unsigned poison;
  int waited;
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
    u_mem.get_error_counts(rd_slverr, wr_slverr, poison);
  end while (wr_slverr < count && waited < 40000);
  seen = wr_slverr >= count;
endtask

// Cut one step after its last write failed, while the next write of that line
// waits in the memory model, then reset, enable and check the table
task automatic step_fail_case(string name, step_fail_e kind, bit delete_victim);
  string what[3];
  sch_case_key key;
  sch_case_key victim;
  sch_case_key spares[$];
  int route[$];
  int source_bucket;
  int dest_bucket;
  int bucket;
  int slot;
  int copies;
  int waited;
  line_addr_t source;
  line_addr_t destination;
  line_addr_t failed;
  longint unsigned rd_slverr;
  longint unsigned wr_slverr;
  longint unsigned poison;
  bit [63:0] value;
  bit [31:0] insert_id;
  bit [31:0] delete_id;
  bit deleted;
  bit seen;
  what = '{
      "the copying write applied and answered SLVERR, the restoring write not applied",
      "the clears and the revert's source write applied and answered SLVERR",
      "the clears applied and answered SLVERR, the revert's destination write not applied"
  };
  path_chain_setup(name, 2, key, spares, route);
  source_bucket = route[route.size()-2];
  dest_bucket = route[route.size()-1];
  source = path_bucket_line(0, source_bucket);
  destination = path_bucket_line(0, dest_bucket);
  victim = null;
  for (int s = 0; s < 4; s++) begin
    if (path_images[0].other_bucket(source_bucket, s) == dest_bucket)
      victim = path_images[0].key_at(source_bucket, s);
  end
  if (victim == null) begin
    dv_error("no key of the first step's source can move to its destination");
    path_end(name);
    return;
  end
  $display("  %s (key %0h)", what[int'(kind)], victim.key[63:0]);

  // Fail the step's writes in the chosen order
  u_mem.get_error_counts(rd_slverr, wr_slverr, poison);
  case (kind)
    STEP_RESTORE: u_mem.inject_wr_slverr_applied(destination, 1);
    STEP_SOURCE: u_mem.inject_wr_slverr_applied(source, 2 + REVERT_REWRITES);
    default: u_mem.inject_wr_slverr_applied(source, 1 + REVERT_REWRITES);
  endcase
  submit_forced(0, OP_INSERT, key, key.value, st(ST_MEM_ERROR), insert_id);
  ring(0);
  case (kind)
    STEP_RESTORE: begin
      step_wait_slverr(wr_slverr + 1, seen);
      u_mem.inject_wr_slverr(destination, 1);
      step_wait_slverr(wr_slverr + 2, seen);
      failed = destination;
    end
    STEP_SOURCE: begin
      step_wait_slverr(wr_slverr + 2 + REVERT_REWRITES, seen);
      failed = source;
    end
    default: begin
      step_wait_slverr(wr_slverr + 1 + REVERT_REWRITES, seen);
      u_mem.inject_wr_slverr(destination, 1);
      step_wait_slverr(wr_slverr + 2 + REVERT_REWRITES, seen);
      failed = destination;
    end
  endcase
  if (!seen) dv_error("the step's failing writes were not all served");

  // Hold the next write of the failed line, whatever sends it
  u_mem.hold_writes(failed, 1);
  copies = path_copies(0, victim, bucket, slot, value);
  $display("  last write of line %0h failed, key in %0d slots of card memory", failed, copies);

  // A delete of the moving key must wait for the step
  deleted = 0;
  if (delete_victim) begin
    submit(1, OP_DELETE, 0, victim.length, victim.key, 0, 0, delete_id);
    ring(1);
  end
  waited = 0;
  while (waited < 3000) begin
    @(posedge clk);
    waited++;
  end
  if (delete_victim) begin
    deleted = !pending.exists(delete_id);
    if (deleted) $display("  delete completed with %s", status_name(last_status[delete_id]));
    else $display("  delete still waiting for the step");
  end
  $display("  insert %s, %0d held writes of the failed line",
           pending.exists(insert_id) ? "still waiting" : "completed", u_mem.held_writes(failed));

  // Cut with the write held, then enable with the log as the reset left it
  path_cut();
  models[0].entries.delete(sch_table_model::name(8, key.key));
  if (delete_victim && !deleted) begin
    models[0].entries[sch_table_model::name(victim.length, victim.key)] = victim.value;
    models[0].length_of[sch_table_model::name(victim.length, victim.key)] = victim.length;
    models[0].key_of[sch_table_model::name(victim.length, victim.key)] = victim.key;
  end
  table_repaired[0] = 0;
  setup_block_keep_log();
  enable_table(0, 8, 256, 2);
  copies = path_copies(0, victim, bucket, slot, value);
  $display("  after the repair the key is in %0d slots", copies);
  if (copies != (deleted ? 0 : 1))
    dv_error($sformatf("%0d copies of the key after the reset, expected %0d", copies,
                       deleted ? 0 : 1));
  path_end(name);
endtask

task automatic test_step_fail_reset();
  step_fail_case("step_fail_restore_delete", STEP_RESTORE, 1);
  step_fail_case("step_fail_source", STEP_SOURCE, 0);
  step_fail_case("step_fail_dest", STEP_DEST, 0);
endtask

// The write that clears a path's log line counts in flight
task automatic test_log_clear_held();
  sch_case_key key;
  sch_case_key spares[$];
  int route[$];
  line_data_t clear_mask;
  line_addr_t log0;
  bit [31:0] status;
  bit [31:0] id;
  bit [1:0] resp;
  bit seen;
  bit ok;
  path_chain_setup("log_clear_held", 2, key, spares, route);
  log0 = line_of(MOVE_LOG_BASE);
  clear_mask = '0;
  clear_mask[0] = 1'b1;
  u_mem.hold_writes(log0, 1, clear_mask, '0);
  submit(0, OP_INSERT, 0, key.length, key.key, key.value, 0, id);
  ring(0);
  path_wait_held(log0, 40000, seen);
  if (!seen) dv_error("no clear of move log line 0");

  // Disable the table with only the clear outstanding
  repeat (200) @(posedge clk);
  if (!pending.exists(id)) dv_error("the insert completed before its log clear was acknowledged");
  u_reg.write_expect(tctl(0, SCH_REG_TCTL_CTRL), 32'h0);
  u_reg.read(tctl(0, SCH_REG_TCTL_STATUS), status, resp);
  $display("  clear held: INFLIGHT %0d",
           status[SCH_REG_TSTATUS_INFLIGHT_LSB+:SCH_REG_TSTATUS_INFLIGHT_W]);
  if (status[SCH_REG_TSTATUS_INFLIGHT_LSB+:SCH_REG_TSTATUS_INFLIGHT_W] != 1)
    dv_error($sformatf("table 0 status %08h with the clear held, expected one in flight", status));
  log_base_refused("with the log clear held");

  // Let the clear land
  u_mem.release_writes(log0);
  wait_idle(20000, ok);
  wait_table_empty(0);
  $display("  MOVE_LOG_BASE write after the clear");
  u_reg.write_expect(SCH_REG_MOVE_LOG_BASE_LO, MOVE_LOG_BASE[31:0] + 32'h400);
  u_reg.read_expect(SCH_REG_MOVE_LOG_BASE_LO, MOVE_LOG_BASE[31:0] + 32'h400);
  u_reg.write_expect(SCH_REG_MOVE_LOG_BASE_LO, MOVE_LOG_BASE[31:0]);
  path_end("log_clear_held");
endtask
