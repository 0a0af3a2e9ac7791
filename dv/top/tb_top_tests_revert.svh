// Move-step revert tests

typedef enum int {
  REVERT_COPY,
  REVERT_CLEARS,
  REVERT_SOURCE,
  REVERT_SOURCE_PLAIN,
  REVERT_DEST
} revert_case_e;

// Rewrites of a failed clearing write before the revert (specification)
localparam int REVERT_REWRITES = 3;

// Wait until the memory model has given a number of applied write SLVERRs
task automatic revert_wait_applied(longint unsigned count, output bit seen);
  int waited;
  waited = 0;
  while (u_mem.applied_slverr_count() < count && waited < 40000) begin
    @(posedge clk);
    waited++;
  end
  seen = u_mem.applied_slverr_count() >= count;
endtask

task automatic revert_case(string name, revert_case_e kind);
  string what[5];
  sch_case_key key;
  sch_case_key victim;
  sch_case_key spares[$];
  sch_case_key none[$];
  int route[$];
  int kicks[9];
  int lookups;
  int source_bucket;
  int dest_bucket;
  int bucket;
  int slot;
  int copies;
  int moved;
  int source_writes;
  line_addr_t source;
  line_addr_t destination;
  longint unsigned applied_at_start;
  bit [63:0] records[$];
  bit [63:0] value;
  bit [63:0] new_value;
  bit [31:0] id;
  bit [31:0] insert_id;
  bit seen;
  bit ok;
  string only;
  if ($value$plusargs("REVERT_ONLY=%s", only) && only != name) return;
  what = '{
      "the copying write applied and answered SLVERR",
      "the clearing write and its three rewrites applied and answered SLVERR",
      "the clearing write, its rewrites and the revert's source write applied and answered SLVERR",
      "the clearing write and its rewrites applied and answered SLVERR, the revert's source write not applied",
      "the clearing write and its rewrites, and the revert's destination write, applied and answered SLVERR"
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
  $display("  %s (key %0h, source line %0h, destination line %0h)", what[int'(kind)],
           victim.key[63:0], source, destination);

  // The keys of the step's two lines are watched in those lines
  revert_watch_lines.delete();
  revert_watch_lines.push_back(source);
  revert_watch_lines.push_back(destination);
  revert_watch_ids.delete();
  for (int s = 0; s < path_images[0].slots; s++) begin
    if (path_images[0].at(source_bucket, s) != 0)
      revert_watch_ids.push_back(path_images[0].at(source_bucket, s));
    if (path_images[0].at(dest_bucket, s) != 0)
      revert_watch_ids.push_back(path_images[0].at(dest_bucket, s));
  end
  revert_watch_cycles = 0;
  revert_watch_on = 1;

  applied_at_start = u_mem.applied_slverr_count();
  case (kind)
    REVERT_COPY: u_mem.inject_wr_slverr_applied(destination, 1);
    REVERT_SOURCE: u_mem.inject_wr_slverr_applied(source, 2 + REVERT_REWRITES);
    default: u_mem.inject_wr_slverr_applied(source, 1 + REVERT_REWRITES);
  endcase
  submit_forced(0, OP_INSERT, key, key.value, st(ST_MEM_ERROR), insert_id);
  ring(0);

  // The later failures, once every clear has been served
  if (kind == REVERT_SOURCE_PLAIN || kind == REVERT_DEST) begin
    revert_wait_applied(applied_at_start + 1 + REVERT_REWRITES, seen);
    if (!seen) dv_error("the clearing writes were not all served");
    if (kind == REVERT_SOURCE_PLAIN) u_mem.inject_wr_slverr(source, 1);
    else u_mem.inject_wr_slverr_applied(destination, 1);
  end
  wait_idle(40000, ok);

  // Let the rewrite of a line whose last write failed land
  repeat (1500) @(posedge clk);
  revert_watch_on = 0;
  if (!ok) begin
    path_end(name);
    return;
  end
  $display("  insert: %s, card memory watched for %0d cycles", status_name(last_status[insert_id]),
           revert_watch_cycles);
  if (u_mem.applied_slverr_count() - applied_at_start !=
      (kind == REVERT_COPY ? 1 : kind == REVERT_SOURCE ? 2 + REVERT_REWRITES :
       kind == REVERT_DEST ? 2 + REVERT_REWRITES : 1 + REVERT_REWRITES))
    dv_error($sformatf("%0d applied SLVERRs given", u_mem.applied_slverr_count() - applied_at_start));
  source_writes = path_writes.exists(source) ? path_writes[source] : 0;
  $display("  %0d writes of the source line, %0d of the destination line", source_writes,
           path_writes.exists(destination) ? path_writes[destination] : 0);

  // The step is made only when the revert could not write the source line
  moved = (kind == REVERT_SOURCE || kind == REVERT_SOURCE_PLAIN) ? 1 : 0;
  path_images[0] = path_check_moves(0, path_images[0], null, moved);
  copies = path_copies(0, victim, bucket, slot, value);
  if (copies != 1 || bucket != (moved ? dest_bucket : source_bucket))
    dv_error($sformatf("the key is in %0d slots, the last in bucket %0h; expected bucket %0h",
                       copies, bucket, moved ? dest_bucket : source_bucket));

  // The error log names the failed writes
  read_errlog(records);
  foreach (records[i]) $display("  error log: unit %0d code %02h info %0h", records[i][59:56],
                                records[i][55:48], records[i][47:0]);
  case (kind)
    REVERT_COPY:
    if (!has_record(records, 4'd2, 8'h03, {destination, 6'h0}))
      dv_error("no WRITE_SLVERR record for the copying write");
    // The step writes the destination again before it answers, and that
    // rewrite lands, so no line is lost
    REVERT_DEST: begin
      if (!has_record(records, 4'd2, 8'h03, {destination, 6'h0}))
        dv_error("no WRITE_SLVERR record for the destination line");
      if (has_record(records, 4'd2, 8'h0C, {destination, 6'h0}))
        dv_error("MOVE_CLEAR_LOST recorded although the destination's rewrite landed");
    end
    default:
    if (!has_record(records, 4'd2, 8'h03, {source, 6'h0}))
      dv_error("no WRITE_SLVERR record for the source line");
  endcase
  foreach (records[i]) begin
    if (records[i][55:48] == 8'h04)
      dv_error($sformatf("line lost: %0h", records[i][47:0]));
  end

  // Every key where the model has it, then every write op on the moved key,
  // and the new key inserted after all
  path_lookup_all(0, path_images[0], none, lookups);
  new_value = {$urandom, $urandom} | 64'h1;
  submit(0, OP_LOOKUP, 0, victim.length, victim.key, 0, 0, id);
  submit(0, OP_UPSERT, 0, victim.length, victim.key, new_value, 0, id);
  submit(0, OP_LOOKUP, 0, victim.length, victim.key, 0, 0, id);
  submit(0, OP_INSERT, 0, victim.length, victim.key, victim.value, 0, id);
  submit(0, OP_DELETE, 0, victim.length, victim.key, 0, 0, id);
  submit(0, OP_LOOKUP, 0, victim.length, victim.key, 0, 0, id);
  submit(0, OP_DELETE, 0, victim.length, victim.key, 0, 0, id);
  submit(1, OP_INSERT, 0, key.length, key.key, key.value, 0, id);
  ring(0);
  ring(1);
  wait_idle(40000, ok);
  $display("  new key insert after the error: %s with %0d kicks", status_name(last_status[id]),
           last_kicks[id]);
  copies = path_copies(0, victim, bucket, slot, value);
  if (copies != 0) dv_error($sformatf("the deleted key is in %0d slots", copies));
  path_images[0] = path_read_image(0, path_images[0]);
  path_lookup_all(0, path_images[0], none, lookups);
  for (int n = 0; n < 9; n++) kicks[n] = -1;
  path_check_stats(0, 2 * lookups + 3, 3, 1, 2, kicks, -1, -1);
  path_end(name);
endtask

task automatic test_path_move_revert();
  revert_case("revert_copy_applied", REVERT_COPY);
  revert_case("revert_clears_applied", REVERT_CLEARS);
  revert_case("revert_source_applied", REVERT_SOURCE);
  revert_case("revert_source_not_applied", REVERT_SOURCE_PLAIN);
  revert_case("revert_dest_applied", REVERT_DEST);
endtask
