// Mixed random traffic with errors and claims

localparam int MIX_STREAMS = 4;
localparam int MIX_OWNED = 4;
localparam int MIX_LINES = MIX_STREAMS * MIX_OWNED;
localparam int MIX_COUNTER = MIX_LINES;
localparam bit [47:0] MIX_HOST_BASE = SCRATCH + 48'h0001_0000;
localparam int MIX_CLAIM_QUEUE = 15;
localparam int MIX_TABLE_INLINE = 3;
localparam int MIX_TABLE_POINTER = 4;
localparam int MIX_BACKLOG = 32;

// Host lines: every value a line may have held, and the oldest one still possible
line_data_t mix_history[int][$];
int mix_floor[int];

// Key states: each key may be in any of its listed states
bit mix_present[string][$];
bit [63:0] mix_value[string][$];
sch_case_key mix_key_of[string];
string mix_names[$];
bit mix_busy[string];
int mix_changes[string];
bit mix_stashed[string];

// Commands in flight
string mix_cmd_key[bit [31:0]];
bit [63:0] mix_cmd_value[bit [31:0]];
bit [7:0] mix_cmd_op[bit [31:0]];
int mix_cmd_errors[bit [31:0]];
int mix_inserts_open[TABLES];
int mix_log_seen;

// Records the log must hold, and every record read
bit [47:0] mix_shape_addrs[$];
bit [47:0] mix_region_addrs[$];
bit [63:0] mix_records[$];

// Counter word that every stream adds to
bit [63:0] mix_counter_start;
bit [63:0] mix_counter_olds[$];
bit [63:0] mix_counter_adds[$];
bit [63:0] mix_counter_sum;

bit mix_stop;
bit mix_claim_busy;
int mix_claims_left;
int mix_running;
bit mix_record_lines[line_addr_t];
int mix_counts[string];

function automatic void mix_count(string what);
  mix_counts[what] = mix_counts.exists(what) ? mix_counts[what] + 1 : 1;
endfunction

function automatic bit [47:0] mix_line_addr(int index);
  return MIX_HOST_BASE + 48'(64 * index);
endfunction

// Errors given so far on the lines that a table's commands use
function automatic int mix_table_errors(int number);
  line_addr_t found[$];
  int total;
  u_mem.error_lines(found);
  total = 0;
  foreach (found[i]) begin
    line_addr_t line;
    int unsigned rd;
    int unsigned wr;
    int unsigned poison;
    bit mine;
    line = found[i];
    mine = (line >= line_of(setups[number].base) &&
            line < line_of(setups[number].base) + line_addr_t'(1 << setups[number].log2)) ||
        (line >= line_of(setups[number].stash) && line < line_of(setups[number].stash) + 8) ||
        (line >= line_of(MOVE_LOG_BASE) && line < line_of(MOVE_LOG_BASE) + 16) ||
        (setups[number].mode == 1 && mix_record_lines.exists(line));
    if (!mine) continue;
    u_mem.errors_on(line, rd, wr, poison);
    total += int'(rd + wr + poison);
  end
  return total;
endfunction

// Outcome of one command from one key state with a given status, and the
// result the status carries (zero where it carries none)
function automatic void mix_outcome(bit [7:0] op, bit present, bit [63:0] value,
                                    bit [63:0] fresh, bit [7:0] status, output bit possible,
                                    output bit check_result, output bit [63:0] result,
                                    output bit next_present, output bit [63:0] next_value);
  possible = 0;
  check_result = 1;
  result = status inside {ST_FOUND, ST_EXISTS, ST_UPDATED, ST_DELETED} ? value : 64'h0;
  next_present = present;
  next_value = value;
  case (op)
    OP_LOOKUP: begin
      possible = present ? status == ST_FOUND : status == ST_NOT_FOUND;
    end
    OP_INSERT: begin
      if (present) begin
        possible = status == ST_EXISTS;
      end else if (status inside {ST_INSERTED, ST_INSERTED_STASH}) begin
        possible = 1;
        next_present = 1;
        next_value = fresh;
      end else possible = status == ST_TABLE_FULL;
    end
    OP_UPSERT: begin
      if (present && status == ST_UPDATED) begin
        possible = 1;
        next_value = fresh;
      end else if (!present && status inside {ST_INSERTED, ST_INSERTED_STASH}) begin
        possible = 1;
        next_present = 1;
        next_value = fresh;
      end else possible = !present && status == ST_TABLE_FULL;
    end
    OP_DELETE: begin
      if (present) begin
        possible = status == ST_DELETED;
        next_present = 0;
      end else possible = status == ST_NOT_FOUND;
    end
    default: ;
  endcase
endfunction

// Statuses that a command may complete with, from every state its key may be in
function automatic status_set_t mix_allowed(string k, bit [7:0] op, int number);
  status_set_t allowed;
  bit states[$];
  allowed = st(ST_MEM_ERROR) | st(ST_POISONED);
  states = mix_present[k];
  foreach (states[i]) begin
    case (op)
      OP_LOOKUP: allowed |= states[i] ? st(ST_FOUND) : st(ST_NOT_FOUND);
      OP_INSERT: allowed |= states[i] ? st(ST_EXISTS) : st(ST_INSERTED) | st(ST_INSERTED_STASH);
      OP_UPSERT: allowed |= states[i] ? st(ST_UPDATED) : st(ST_INSERTED) | st(ST_INSERTED_STASH);
      default: allowed |= states[i] ? st(ST_DELETED) : st(ST_NOT_FOUND);
    endcase
  end
  // MEM_ERROR and POISONED can follow any error given on the table's lines
  // (Errors). TABLE_FULL needs every stash entry in use, which only stashed
  // keys, uncertain keys and inserts in flight can fill.
  if ((op == OP_INSERT || op == OP_UPSERT) && (allowed & st(ST_INSERTED)) != 0) begin
    int could;
    could = mix_inserts_open[number];
    foreach (mix_stashed[name]) if (mix_key_of[name].table_number == number) could++;
    foreach (mix_present[name]) begin
      if (mix_present[name].size() > 1 && !mix_stashed.exists(name) &&
          mix_key_of[name].table_number == number)
        could++;
    end
    if (could >= 32) allowed |= st(ST_TABLE_FULL);
  end
  return allowed;
endfunction

// Send one command for a key that has none in flight
task automatic mix_submit(int queue, sch_case_key key, bit [7:0] op);
  sch_table_model model;
  bit [63:0] value;
  bit [31:0] id;
  string k;
  int number;
  number = key.table_number;
  k = sch_table_model::name(key.length, key.key);
  new_value(key, op == OP_UPSERT || (op == OP_INSERT && $urandom_range(1)), value);
  if (setups[number].mode == 1) value = {16'h0, value[47:0]};
  model = models[number];
  models[number] = null;
  mix_busy[k] = 1;
  mix_changes[k]++;
  submit(queue, op, number, key.length, key.key, value, 0, id);
  models[number] = model;
  pending[id].key = k;
  pending[id].allowed = mix_allowed(k, op, number);
  pending[id].check_result = 0;
  pending[id].kick_limit = 8;
  mix_cmd_key[id] = k;
  mix_cmd_value[id] = value;
  mix_cmd_op[id] = op;
  mix_cmd_errors[id] = mix_table_errors(number);
  if (op == OP_INSERT || op == OP_UPSERT) mix_inserts_open[number]++;
endtask

// Take one completion: check its result, narrow the key's states and free the key
function automatic void mix_complete(bit [31:0] id);
  string k;
  bit [7:0] status;
  bit [7:0] op;
  bit [63:0] result;
  bit next_present[$];
  bit [63:0] next_value[$];
  bit states[$];
  bit [63:0] values[$];
  bit result_ok;
  int number;
  k = mix_cmd_key[id];
  status = last_status[id];
  result = last_result[id];
  op = mix_cmd_op[id];
  states = mix_present[k];
  values = mix_value[k];
  number = mix_key_of[k].table_number;
  if (op == OP_INSERT || op == OP_UPSERT) mix_inserts_open[number]--;

  // An error status needs an error given on a line of the table meanwhile
  if (status == ST_MEM_ERROR || status == ST_POISONED) begin
    mix_count("command error status");
    if (mix_table_errors(number) <= mix_cmd_errors[id])
      dv_error($sformatf("id 0x%0h key %s: %s with no memory error given on table %0d", id, k,
                         status_name(status), number));
    if (result != 0)
      dv_error($sformatf("id 0x%0h key %s: %s with result %0h", id, k, status_name(status), result));
    // A failed command made its final change or left its key as it was, and
    // its status does not say which (Errors)
    foreach (states[i]) begin
      bit possible;
      bit check_result;
      bit [63:0] expected;
      bit present;
      bit [63:0] value;
      next_present.push_back(states[i]);
      next_value.push_back(values[i]);
      mix_outcome(op, states[i], values[i], mix_cmd_value[id],
                  states[i] ? (op == OP_LOOKUP ? ST_FOUND : op == OP_INSERT ? ST_EXISTS :
                               op == OP_UPSERT ? ST_UPDATED : ST_DELETED) :
                      (op == OP_LOOKUP || op == OP_DELETE ? ST_NOT_FOUND : ST_INSERTED),
                  possible, check_result, expected, present, value);
      if (present != states[i] || value != values[i]) begin
        next_present.push_back(present);
        next_value.push_back(value);
      end
    end
    // The change may have gone to the stash
    if (op == OP_INSERT || op == OP_UPSERT) mix_stashed[k] = 1;
  end else begin
    result_ok = 0;
    foreach (states[i]) begin
      bit possible;
      bit check_result;
      bit [63:0] expected;
      bit present;
      bit [63:0] value;
      mix_outcome(op, states[i], values[i], mix_cmd_value[id], status, possible,
                  check_result, expected, present, value);
      if (!possible || (check_result && expected != result)) continue;
      result_ok = 1;
      next_present.push_back(present);
      next_value.push_back(value);
    end
    if (!result_ok) begin
      dv_error($sformatf("id 0x%0h op %0d key %s: %s result %0h fits no state of the key", id, op,
                         k, status_name(status), result));
      next_present = states;
      next_value = values;
    end
    if (status == ST_INSERTED_STASH) mix_stashed[k] = 1;
    if (status == ST_DELETED) mix_stashed.delete(k);
  end

  // Keep each state once
  mix_present[k].delete();
  mix_value[k].delete();
  foreach (next_present[i]) begin
    bit seen;
    seen = 0;
    for (int j = 0; j < mix_present[k].size(); j++) begin
      if (mix_present[k][j] == next_present[i] &&
          (!next_present[i] || mix_value[k][j] == next_value[i]))
        seen = 1;
    end
    if (seen) continue;
    mix_present[k].push_back(next_present[i]);
    mix_value[k].push_back(next_present[i] ? next_value[i] : 64'h0);
  end
  if (mix_present[k].size() > 1) mix_count("uncertain key");
  mix_count({"status ", status_name(status)});
  if (status == ST_INSERTED && last_kicks[id] != 0) mix_count($sformatf("kicks %0d", last_kicks[id]));
  mix_cmd_key.delete(id);
  mix_cmd_value.delete(id);
  mix_cmd_errors.delete(id);
  mix_cmd_op.delete(id);
  mix_changes[k]++;
  mix_busy.delete(k);
endfunction

// Follow the completion log
task automatic mix_watch();
  while (!mix_stop || mix_cmd_key.size() != 0) begin
    @(posedge clk);
    while (mix_log_seen < completion_log.size()) begin
      bit [31:0] id;
      id = completion_log[mix_log_seen];
      mix_log_seen++;
      if (mix_cmd_key.exists(id)) mix_complete(id);
    end
  end
endtask

// Pop the error log now and then, so that it never fills
task automatic mix_drain_log(ref bit stop);
  bit [63:0] records[$];
  while (!stop) begin
    repeat (400) @(posedge clk);
    read_errlog(records);
    foreach (records[i]) mix_records.push_back(records[i]);
  end
endtask

// Check a load of a host line against every value the line may have held
// since the load was sent. Requests of different channels in flight together
// arrive in any order (Ordering and outcomes, Same line), but a load sent
// after a response sees that request's effect.
function automatic void mix_check_line(string what, int index, int floor, line_data_t data);
  for (int i = floor; i < mix_history[index].size(); i++) if (mix_history[index][i] == data) return;
  dv_error($sformatf("%s of host line %0d: %0h was never the line's content", what, index, data));
endfunction

// Outcome of a host load on a line that the block serves
function automatic bit mix_load_status_ok(bit [1:0] resp, bit poison);
  return (resp == 2'b00) || (resp == 2'b10 && !poison);
endfunction

function automatic void mix_set_line(int index, line_data_t data);
  mix_history[index].push_back(data);
  mix_floor[index] = mix_history[index].size() - 1;
endfunction

// Read an owned line until a load succeeds, and take the value among the candidates
task automatic mix_resolve(int stream, int index, line_data_t candidates[$]);
  bit [511:0] data;
  bit [1:0] resp;
  bit poison;
  for (int attempt = 0; attempt < 50; attempt++) begin
    u_host.load(mix_line_addr(index), 8'(8'h80 + stream), data, resp, poison);
    if (!mix_load_status_ok(resp, poison))
      dv_error($sformatf("load of host line %0d: RRESP %0d RUSER %0d", index, resp, poison));
    if (resp != 0 || poison) continue;
    foreach (candidates[i]) begin
      if (data == candidates[i]) begin
        mix_set_line(index, data);
        return;
      end
    end
    dv_error($sformatf("host line %0d holds %0h, neither the store applied nor not", index, data));
    mix_set_line(index, data);
    return;
  end
  dv_error($sformatf("host line %0d: 50 loads failed", index));
endtask

// One request of a stream on a line it owns, which only it changes
task automatic mix_owner_op(int stream);
  int index;
  line_data_t old;
  bit [511:0] data;
  bit [63:0] strb;
  bit [1:0] resp;
  bit poison;
  far_beat_t beats[$];
  bit [47:0] addr;
  index = stream * MIX_OWNED + $urandom_range(MIX_OWNED - 1);
  old = mix_history[index][mix_floor[index]];
  case ($urandom_range(7))
    0, 1: begin
      line_data_t merged;
      line_data_t candidates[$];
      int kind;
      for (int w = 0; w < 16; w++) data[32*w+:32] = $urandom;
      kind = $urandom_range(3);
      strb = kind == 0 ? '1 : kind == 1 ? 64'h0 : {$urandom, $urandom};
      merged = old;
      for (int b = 0; b < 64; b++) if (strb[b]) merged[8*b+:8] = data[8*b+:8];
      mix_history[index].push_back(merged);
      u_host.store(mix_line_addr(index), 8'(8'h80 + stream), data, strb, resp, 0, 6,
                   $urandom_range(3) == 0 ? $urandom_range(4, 1) : 0);
      mix_count(strb == '1 ? "store full" : strb == 0 ? "store empty" : "store partial");
      if (resp == 2'b00 || (resp == 2'b10 && strb == '1)) begin
        // A full-line store is applied whatever its fill gave
        mix_floor[index] = mix_history[index].size() - 1;
      end else if (resp == 2'b10) begin
        // A partial store answered SLVERR was applied if its write failed and
        // not if its fill failed (Host AXI4 slave, Responses)
        mix_count("store partial SLVERR");
        candidates.push_back(old);
        candidates.push_back(merged);
        mix_resolve(stream, index, candidates);
      end else begin
        dv_error($sformatf("store to host line %0d: BRESP %0d", index, resp));
      end
    end
    2, 3: begin
      bit [2:0] op;
      bit [127:0] cmp;
      bit [127:0] swp;
      bit [127:0] word;
      bit [127:0] want;
      line_data_t next;
      int width;
      op = 3'($urandom_range(3));
      width = op == FAR_CAS128 ? 128 : 64;
      addr = mix_line_addr(index) + 48'(op == FAR_CAS128 ? 16 * $urandom_range(3) : 8 * $urandom_range(7));
      word = width == 128 ? old[8*addr[5:0]+:128] : 128'(old[8*addr[5:0]+:64]);
      swp = {$urandom, $urandom, $urandom, $urandom};
      cmp = $urandom_range(1) ? word : {$urandom, $urandom, $urandom, $urandom};
      if (width == 64) begin
        swp[127:64] = '0;
        cmp[127:64] = '0;
      end
      case (op)
        FAR_FAA64: want = 128'(word[63:0] + swp[63:0]);
        FAR_SWAP64: want = swp;
        default: want = cmp == word ? swp : word;
      endcase
      // Let readers see the new value from the moment the request is sent
      next = old;
      if (width == 128) next[8*addr[5:0]+:128] = want;
      else next[8*addr[5:0]+:64] = want[63:0];
      mix_history[index].push_back(next);
      u_host.far(6'(stream), op, addr, '0, cmp, swp, beats);
      mix_count($sformatf("far op %0d", op));
      if (beats.size() != 1 || !beats[0].last) begin
        dv_error($sformatf("far op %0d on %0h: %0d beats", op, addr, beats.size()));
      end else begin
        bit changes;
        changes = !(op inside {FAR_CAS64, FAR_CAS128}) || cmp == word;
        case (beats[0].status)
          FAR_OK, FAR_CMP_FAIL: begin
            if (beats[0].status == FAR_CMP_FAIL ? changes || beats[0].applied :
                !changes || !beats[0].applied)
              dv_error($sformatf("far op %0d on %0h: status %0d applied %0d, compare %s", op, addr,
                                 beats[0].status, beats[0].applied,
                                 cmp == word ? "equal" : "different"));
          end
          FAR_MEM_ERROR: begin
            mix_count($sformatf("far MEM_ERROR applied %0d", beats[0].applied));
            if (beats[0].applied && !changes)
              dv_error($sformatf("far op %0d on %0h: MEM_ERROR applied without a change", op, addr));
          end
          FAR_POISONED: begin
            mix_count("far POISONED");
            if (beats[0].applied) dv_error($sformatf("far op %0d on %0h: POISONED applied", op, addr));
          end
          default:
            dv_error($sformatf("far op %0d on %0h: status %0d", op, addr, beats[0].status));
        endcase
        // Data is the old word unless the fill failed or the line is poisoned
        if (!(beats[0].status == FAR_POISONED || (beats[0].status == FAR_MEM_ERROR &&
                                                  !beats[0].applied))) begin
          if (beats[0].data != 512'(width == 128 ? word : 128'(word[63:0])))
            dv_error($sformatf("far op %0d on %0h: data %0h, expected %0h", op, addr,
                               beats[0].data[127:0], word));
        end
        mix_set_line(index, beats[0].applied ? next : old);
      end
    end
    default: begin
      u_host.load(mix_line_addr(index), 8'(8'h80 + stream), data, resp, poison);
      mix_count("load owned");
      if (!mix_load_status_ok(resp, poison))
        dv_error($sformatf("load of host line %0d: RRESP %0d RUSER %0d", index, resp, poison));
      else if (resp == 0 && !poison && data != old)
        dv_error($sformatf("load of owned host line %0d: %0h, expected %0h", index, data, old));
    end
  endcase
endtask

// A load or READ2 of host lines that other streams change
task automatic mix_reader_op(int stream);
  int first;
  int second;
  int floor[2];
  bit [511:0] data;
  bit [1:0] resp;
  bit poison;
  far_beat_t beats[$];
  first = $urandom_range(MIX_LINES - 1);
  second = $urandom_range(3) == 0 ? first : $urandom_range(MIX_LINES - 1);
  floor[0] = mix_floor[first];
  floor[1] = mix_floor[second];
  if ($urandom_range(1)) begin
    u_host.load(mix_line_addr(first), 8'(8'h80 + stream), data, resp, poison);
    mix_count("load shared");
    if (!mix_load_status_ok(resp, poison))
      dv_error($sformatf("load of host line %0d: RRESP %0d RUSER %0d", first, resp, poison));
    else if (resp == 0 && !poison) mix_check_line("load", first, floor[0], data);
  end else begin
    u_host.far(6'(stream), FAR_READ2, mix_line_addr(first), mix_line_addr(second), '0, '0, beats);
    mix_count("READ2 host lines");
    if (beats.size() != 2 || beats[0].last || !beats[1].last) begin
      dv_error($sformatf("READ2 of host lines %0d and %0d: %0d beats", first, second, beats.size()));
      return;
    end
    for (int b = 0; b < 2; b++) begin
      if (beats[b].applied) dv_error("READ2 beat with applied set");
      if (beats[b].status == FAR_OK)
        mix_check_line("READ2", b == 0 ? first : second, floor[b], beats[b].data);
      else if (!(beats[b].status inside {FAR_MEM_ERROR, FAR_POISONED}))
        dv_error($sformatf("READ2 of host lines: beat %0d status %0d", b, beats[b].status));
    end
  end
endtask

// FAA64 on the word that every stream adds to
task automatic mix_counter_op(int stream);
  bit [63:0] add;
  far_beat_t beats[$];
  add = {$urandom, $urandom} | 64'h1;
  u_host.far(6'(8 + stream), FAR_FAA64, mix_line_addr(MIX_COUNTER), '0, '0, 128'(add), beats);
  mix_count("FAA64 shared word");
  if (beats.size() != 1 || !beats[0].last) begin
    dv_error($sformatf("FAA64 of the shared word: %0d beats", beats.size()));
    return;
  end
  if (beats[0].status == FAR_OK || (beats[0].status == FAR_MEM_ERROR && beats[0].applied)) begin
    if (!beats[0].applied) dv_error("FAA64 OK without applied");
    if (beats[0].data[511:64] != 0) dv_error("FAA64 data above the old word not zero");
    mix_counter_olds.push_back(beats[0].data[63:0]);
    mix_counter_adds.push_back(add);
    mix_counter_sum += add;
  end else if (!(beats[0].status inside {FAR_MEM_ERROR, FAR_POISONED}) || beats[0].applied) begin
    dv_error($sformatf("FAA64 of the shared word: status %0d applied %0d", beats[0].status,
                       beats[0].applied));
  end
endtask

// Requests on table lines that change no slot
task automatic mix_table_op(int stream);
  sch_case_key key;
  string k;
  bit [47:0] addr;
  far_beat_t beats[$];
  bit [511:0] data;
  bit [1:0] resp;
  bit poison;
  int number;
  k = mix_names[$urandom_range(mix_names.size() - 1)];
  key = mix_key_of[k];
  number = key.table_number;
  addr = path_slot_addr(number, $urandom_range((1 << setups[number].log2) - 1),
                        $urandom_range(setups[number].mode ? 7 : 3));
  case ($urandom_range(5))
    0, 1: begin
      int changes;
      bit steady;
      int copies;
      bit [63:0] held;
      changes = mix_changes[k];
      steady = !mix_busy.exists(k) && mix_present[k].size() == 1;
      u_host.far(6'(16 + stream), FAR_READ2, path_slot_addr(number, key.primary, 0),
                 path_slot_addr(number, key.alternate, 0), '0, '0, beats);
      mix_count("READ2 key pair");
      steady &= mix_changes[k] == changes && !mix_busy.exists(k);
      if (beats.size() != 2 || beats[0].last || !beats[1].last) begin
        dv_error($sformatf("READ2 of key %s: %0d beats", k, beats.size()));
        return;
      end
      if (beats[0].status != FAR_OK || beats[1].status != FAR_OK) return;
      copies = 0;
      held = '0;
      for (int b = 0; b < (key.primary == key.alternate ? 1 : 2); b++) begin
        for (int s = 0; s < (setups[number].mode ? 8 : 4); s++) begin
          if (setups[number].mode == 0 && beats[b].data[128*s+:64] == key.key[63:0]) begin
            copies++;
            held = beats[b].data[128*s+64+:64];
          end
          if (setups[number].mode == 1 && beats[b].data[64*s+48+:16] == key.tag &&
              mix_present[k].size() == 1 && mix_present[k][0] &&
              beats[b].data[64*s+:48] == mix_value[k][0][47:0]) begin
            copies++;
            held = {16'h0, beats[b].data[64*s+:48]};
          end
        end
      end
      // READ2 sees both buckets at one moment, so a moving key is never
      // missed nor seen twice (Ordering and outcomes, Same line)
      if (copies > 1) dv_error($sformatf("READ2 of key %s: %0d copies", k, copies));
      if (steady && !mix_stashed.exists(k) && mix_present[k][0]) begin
        if (copies != 1)
          dv_error($sformatf("READ2 of resident key %s: %0d copies", k, copies));
        else if (copies == 1 && held != mix_value[k][0])
          dv_error($sformatf("READ2 of key %s: value %0h, expected %0h", k, held, mix_value[k][0]));
        else mix_count("READ2 key pair checked");
      end
      if (steady && !mix_present[k][0] && setups[number].mode == 0 && copies != 0)
        dv_error($sformatf("READ2 of absent key %s: %0d copies", k, copies));
    end
    2: begin
      u_host.far(6'(16 + stream), FAR_FAA64, {addr[47:3], 3'h0}, '0, '0, '0, beats);
      mix_count("FAA64 zero on table");
      if (beats.size() != 1 || !beats[0].last)
        dv_error($sformatf("FAA64 of zero on %0h: %0d beats", addr, beats.size()));
      else if (!((beats[0].status inside {FAR_OK} && beats[0].applied) ||
                 beats[0].status == FAR_MEM_ERROR ||
                 (beats[0].status == FAR_POISONED && !beats[0].applied)))
        dv_error($sformatf("FAA64 of zero on %0h: status %0d applied %0d", addr, beats[0].status,
                           beats[0].applied));
    end
    3: begin
      bit [127:0] guess;
      bit [2:0] op;
      op = setups[number].mode == 0 && $urandom_range(1) ? FAR_CAS128 : FAR_CAS64;
      guess = $urandom_range(1) ? '0 : {$urandom, $urandom, $urandom, $urandom};
      if (op == FAR_CAS64) guess[127:64] = '0;
      u_host.far(6'(16 + stream), op, op == FAR_CAS128 ? {addr[47:4], 4'h0} : {addr[47:3], 3'h0},
                 '0, guess, guess, beats);
      mix_count("CAS over itself on table");
      if (beats.size() != 1 || !beats[0].last)
        dv_error($sformatf("CAS of a value over itself on %0h: %0d beats", addr, beats.size()));
      else if (beats[0].status == FAR_OK || beats[0].status == FAR_CMP_FAIL ||
               (beats[0].status == FAR_MEM_ERROR && beats[0].applied)) begin
        if ((beats[0].data[127:0] == guess) != (beats[0].status != FAR_CMP_FAIL) ||
            beats[0].applied != (beats[0].status != FAR_CMP_FAIL))
          dv_error($sformatf("CAS over itself on %0h: status %0d applied %0d old %0h guess %0h",
                             addr, beats[0].status, beats[0].applied, beats[0].data[127:0], guess));
      end else if (beats[0].applied || !(beats[0].status inside {FAR_MEM_ERROR, FAR_POISONED}))
        dv_error($sformatf("CAS over itself on %0h: status %0d applied %0d", addr, beats[0].status,
                           beats[0].applied));
    end
    4: begin
      u_host.load({addr[47:6], 6'h0}, 8'(8'h88 + stream), data, resp, poison);
      mix_count("load table line");
      if (!mix_load_status_ok(resp, poison))
        dv_error($sformatf("load of table line %0h: RRESP %0d RUSER %0d", addr, resp, poison));
    end
    default: begin
      u_host.store({addr[47:6], 6'h0}, 8'(8'h88 + stream), {16{$urandom}}, '0, resp);
      mix_count("empty store to table line");
      if (resp != 2'b00 && resp != 2'b10)
        dv_error($sformatf("empty store to table line %0h: BRESP %0d", addr, resp));
    end
  endcase
endtask

// Transactions of a shape the slave refuses
task automatic mix_shape_op(int stream);
  bit [47:0] addr;
  bit [511:0] data;
  bit [1:0] resp;
  bit poison;
  bit [7:0] len;
  bit [2:0] size;
  addr = mix_line_addr($urandom_range(MIX_LINES - 1));
  len = 0;
  size = 6;
  case ($urandom_range(2))
    0: len = 8'($urandom_range(3, 1));
    1: size = 3'($urandom_range(5));
    default: addr += 48'(8 * $urandom_range(7, 1));
  endcase
  mix_shape_addrs.push_back(addr);
  if ($urandom_range(1)) begin
    u_host.load(addr, 8'(8'h80 + stream), data, resp, poison, len, size);
    mix_count("bad shape load");
    if (resp != 2'b10 || poison || data != 0)
      dv_error($sformatf("load of bad shape at %0h len %0d size %0d: RRESP %0d RUSER %0d", addr,
                         len, size, resp, poison));
  end else begin
    u_host.store(addr, 8'(8'h80 + stream), {16{$urandom}}, '1, resp, len, size);
    mix_count("bad shape store");
    if (resp != 2'b10)
      dv_error($sformatf("store of bad shape at %0h len %0d size %0d: BRESP %0d", addr, len, size,
                         resp));
  end
endtask

// Far requests answered BAD_REQUEST for their shape
task automatic mix_bad_far(int stream);
  bit [47:0] addr;
  bit [2:0] op;
  bit [47:0] second;
  far_beat_t beats[$];
  addr = mix_line_addr($urandom_range(MIX_LINES - 1));
  second = addr;
  case ($urandom_range(3))
    0: begin
      op = FAR_CAS64;
      addr += 48'($urandom_range(7, 1));
    end
    1: begin
      op = FAR_CAS128;
      addr += 48'(8 * ($urandom_range(3) * 2 + 1));
    end
    2: begin
      op = FAR_READ2;
      second += 48'(16 * $urandom_range(3, 1));
    end
    default: op = 3'($urandom_range(7, 5));
  endcase
  u_host.far(6'(24 + stream), op, addr, second, '0, '0, beats);
  mix_count("far bad request");
  if (!far_refusal_ok(beats))
    dv_error($sformatf("far op %0d at %0h, %0h: not refused with one BAD_REQUEST beat", op, addr,
                       second));
endtask

// Requests on lines the block owns: the move log and stashes always, and the
// rings of the queues that stay enabled
task automatic mix_region_op(int stream);
  bit [47:0] addr;
  bit [511:0] data;
  bit [1:0] resp;
  bit poison;
  far_beat_t beats[$];
  int kind;
  bit stash;
  int number;
  number = $urandom_range(1) ? MIX_TABLE_INLINE : MIX_TABLE_POINTER;
  kind = $urandom_range(2);
  stash = kind == 1;
  case (kind)
    0: addr = MOVE_LOG_BASE + 48'(64 * $urandom_range(15));
    1: addr = setups[number].stash + 48'(64 * $urandom_range(setups[number].mode ? 3 : 7));
    default: begin
      int queue;
      queue = $urandom_range(MIX_CLAIM_QUEUE - 1);
      addr = $urandom_range(1) ? sq_base(queue) + 48'(64 * $urandom_range(511)) :
          cq_base(queue) + 48'(64 * $urandom_range(15));
    end
  endcase
  case ($urandom_range(2))
    0: begin
      u_host.load(addr, 8'(8'h80 + stream), data, resp, poison);
      mix_count(stash ? "stash load" : "refused load");
      if (stash) begin
        // Stash loads are served like any other line
        if (!mix_load_status_ok(resp, poison))
          dv_error($sformatf("stash load at %0h: RRESP %0d RUSER %0d", addr, resp, poison));
      end else begin
        mix_region_addrs.push_back(addr);
        if (resp != 2'b10 || poison || data != 0)
          dv_error($sformatf("load of owned line %0h: RRESP %0d RUSER %0d, not refused", addr, resp,
                             poison));
      end
    end
    1: begin
      mix_region_addrs.push_back(addr);
      u_host.store(addr, 8'(8'h80 + stream), {16{$urandom}}, {$urandom, $urandom}, resp);
      mix_count("refused store");
      if (resp != 2'b10) dv_error($sformatf("store to owned line %0h: BRESP %0d", addr, resp));
    end
    default: begin
      bit [2:0] op;
      op = $urandom_range(1) ? FAR_CAS64 : FAR_READ2;
      // A READ2 of a stash line is served, so only atomics go there
      if (stash) op = FAR_SWAP64;
      u_host.far(6'(24 + stream), op, addr, addr, '0, '0, beats);
      mix_count("refused far");
      if (!far_refusal_ok(beats))
        dv_error($sformatf("far op %0d on owned line %0h: not refused with one BAD_REQUEST beat",
                           op, addr));
    end
  endcase
endtask

// One host stream: a random mix of every kind above
task automatic mix_stream(int stream, ref bit stop, ref int sent);
  while (!stop) begin
    int pick;
    pick = $urandom_range(99);
    if (pick < 28) mix_owner_op(stream);
    else if (pick < 43) mix_reader_op(stream);
    else if (pick < 51) mix_counter_op(stream);
    else if (pick < 78) mix_table_op(stream);
    else if (pick < 85) mix_shape_op(stream);
    else if (pick < 91) mix_bad_far(stream);
    else mix_region_op(stream);
    sent++;
    repeat ($urandom_range(6)) @(posedge clk);
  end
endtask

// Disable the claim queue, use its rings from the host, and enable it again
// with host loads racing the enable
task automatic mix_claim(int round);
  bit [31:0] status;
  bit [1:0] resp;
  int waited;
  bit [511:0] data;
  bit poison;
  far_beat_t beats[$];
  bit [47:0] addr;
  line_data_t expected;
  line_data_t sent;
  bit [63:0] strb;
  mix_claim_busy = 1;
  // Ring again, because a command can be written just after the first ring.
  // Then wait for the last CQ doorbell to land, because a doorbell written
  // to a disabled queue gets SLVERR (Queues, Rings and doorbells).
  do begin
    if (outstanding[MIX_CLAIM_QUEUE] != 0) ring(MIX_CLAIM_QUEUE);
    repeat (64) @(posedge clk);
    u_reg.read(qreg(MIX_CLAIM_QUEUE, SCH_REG_Q_CQ_HEAD), status, resp);
  end while (outstanding[MIX_CLAIM_QUEUE] != 0 || status[15:0] != 16'(cq_head[MIX_CLAIM_QUEUE]));
  u_reg.write_expect(qreg(MIX_CLAIM_QUEUE, SCH_REG_Q_CTRL), 32'h0);
  waited = 0;
  do begin
    repeat (8) @(posedge clk);
    waited += 8;
    u_reg.read(qreg(MIX_CLAIM_QUEUE, SCH_REG_Q_STATUS), status, resp);
  end while (!status[SCH_REG_QSTATUS_IDLE] && waited < 20000);
  if (!status[SCH_REG_QSTATUS_IDLE]) dv_error("claim queue never idle after its disable");
  queue_on[MIX_CLAIM_QUEUE] = 0;
  repeat (8) @(posedge clk);

  // Rings out of use are served like other lines
  addr = sq_base(MIX_CLAIM_QUEUE) + 48'(64 * $urandom_range(15));
  u_host.load(addr, 8'h90, data, resp, poison);
  if (resp != 0 || poison || data != u_mem.peek(line_of(addr)))
    dv_error($sformatf("load of idle SQ line %0h: RRESP %0d, data %s", addr, resp,
                       data == u_mem.peek(line_of(addr)) ? "right" : "wrong"));
  expected = u_mem.peek(line_of(addr));
  for (int w = 0; w < 16; w++) sent[32*w+:32] = $urandom;
  strb = {$urandom, $urandom};
  for (int b = 0; b < 64; b++) if (strb[b]) expected[8*b+:8] = sent[8*b+:8];
  u_host.store(addr, 8'h90, sent, strb, resp);
  if (resp != 0 || u_mem.peek(line_of(addr)) != expected)
    dv_error($sformatf("store to idle SQ line %0h: BRESP %0d, card line %s", addr, resp,
                       u_mem.peek(line_of(addr)) == expected ? "right" : "wrong"));
  u_host.far(6'd20, FAR_READ2, addr, cq_base(MIX_CLAIM_QUEUE), '0, '0, beats);
  if (beats.size() != 2 || beats[0].status != FAR_OK || beats[1].status != FAR_OK ||
      beats[0].data != expected || beats[1].data != u_mem.peek(line_of(cq_base(MIX_CLAIM_QUEUE))))
    dv_error($sformatf("READ2 of idle ring lines: %0d beats or wrong data", beats.size()));
  mix_count("claim idle ring requests");

  // Loads racing the enable are served or refused, each as a whole, because
  // a load accepted within the window of the claim's start may go either way
  // (Host AXI4 slave, Lines the block owns)
  fork
    enable_queue(MIX_CLAIM_QUEUE);
    begin
      for (int n = 0; n < 6; n++) begin
        bit [47:0] racing;
        racing = sq_base(MIX_CLAIM_QUEUE) + 48'(64 * $urandom_range(15));
        expected = u_mem.peek(line_of(racing));
        u_host.load(racing, 8'h91, data, resp, poison);
        if (resp == 2'b10 && !poison && data == 0) begin
          mix_region_addrs.push_back(racing);
          mix_count("claim racing load refused");
        end else if (resp == 0 && !poison && data == expected) begin
          mix_count("claim racing load served");
        end else begin
          dv_error($sformatf("load of SQ line %0h racing its enable: RRESP %0d RUSER %0d, data %s",
                             racing, resp, poison, data == expected ? "right" : "wrong"));
        end
        repeat ($urandom_range(20)) @(posedge clk);
      end
    end
  join

  // Rings in use are refused
  addr = cq_base(MIX_CLAIM_QUEUE) + 48'(64 * $urandom_range(15));
  mix_region_addrs.push_back(addr);
  u_host.load(addr, 8'h90, data, resp, poison);
  if (resp != 2'b10 || poison || data != 0)
    dv_error($sformatf("load of CQ line %0h after its enable: RRESP %0d, not refused", addr, resp));
  u_host.far(6'd20, FAR_CAS64, addr, '0, '0, '0, beats);
  if (!far_refusal_ok(beats)) dv_error($sformatf("CAS64 on CQ line %0h after its enable: not refused", addr));
  mix_count("claim round");
  $display("  claim round %0d done, cycle %0d", round, cycle);
  mix_claim_busy = 0;
endtask

// Check the error log against the errors given and the refusals seen
task automatic mix_check_records();
  int fill_slverr[line_addr_t];
  int fill_poison[line_addr_t];
  int writes[line_addr_t];
  int record_errors[line_addr_t];
  int search[2];
  int read_records;
  int unsigned read_given;
  line_addr_t err_lines[$];
  bit [31:0] overflow;
  bit [1:0] resp;
  search[0] = 0;
  search[1] = 0;
  read_records = 0;
  foreach (mix_records[i]) begin
    bit [3:0] unit;
    bit [7:0] code;
    bit [47:0] info;
    line_addr_t line;
    unit = mix_records[i][59:56];
    code = mix_records[i][55:48];
    info = mix_records[i][47:0];
    line = info[47:6];
    case (code)
      8'h01, 8'h02: begin
        if (!(unit inside {4'd2, 4'd8})) dv_error($sformatf("fill record from unit %0d", unit));
        if (!fill_slverr.exists(line)) begin
          fill_slverr[line] = 0;
          fill_poison[line] = 0;
        end
        if (code == 8'h01) fill_slverr[line]++;
        else fill_poison[line]++;
        read_records++;
      end
      8'h03: begin
        if (!(unit inside {4'd2, 4'd8})) dv_error($sformatf("write record from unit %0d", unit));
        writes[line] = writes.exists(line) ? writes[line] + 1 : 1;
      end
      8'h07, 8'h10: begin
        int found;
        found = -1;
        if (code == 8'h07) begin
          foreach (mix_shape_addrs[j]) if (found < 0 && mix_shape_addrs[j] == info) found = j;
          if (found >= 0) mix_shape_addrs.delete(found);
        end else begin
          foreach (mix_region_addrs[j]) if (found < 0 && mix_region_addrs[j] == info) found = j;
          if (found >= 0) mix_region_addrs.delete(found);
        end
        if (unit != 2 || found < 0)
          dv_error($sformatf("record unit %0d code %02h info %0h answers no refused request", unit,
                             code, info));
      end
      8'h0B: begin
        if (unit != 6) dv_error($sformatf("record error from unit %0d", unit));
        record_errors[line] = record_errors.exists(line) ? record_errors[line] + 1 : 1;
        read_records++;
      end
      8'h0F: begin
        if (unit != 7 || !(info[10:8] inside {3'd2, 3'd3}))
          dv_error($sformatf("search read record unit %0d info %0h", unit, info));
        else search[info[10:8]-2]++;
        read_records++;
      end
      default:
        dv_error($sformatf("unexpected record unit %0d code %02h info %0h", unit, code, info));
    endcase
  end
  foreach (mix_shape_addrs[i])
    dv_error($sformatf("no HOST_BAD_SHAPE record for %0h", mix_shape_addrs[i]));
  foreach (mix_region_addrs[i])
    dv_error($sformatf("no HOST_REGION record for %0h", mix_region_addrs[i]));

  // Every write SLVERR gives one record (Errors). A failed read gives a fill,
  // search read or record error, and a search read names no line.
  u_mem.error_lines(err_lines);
  foreach (writes[line]) begin
    bit known;
    known = 0;
    foreach (err_lines[i]) if (err_lines[i] == line) known = 1;
    if (!known) err_lines.push_back(line);
  end
  foreach (fill_slverr[line]) begin
    bit known;
    known = 0;
    foreach (err_lines[i]) if (err_lines[i] == line) known = 1;
    if (!known) err_lines.push_back(line);
  end
  read_given = 0;
  foreach (err_lines[i]) begin
    int unsigned rd;
    int unsigned wr;
    int unsigned poison;
    line_addr_t line;
    line = err_lines[i];
    u_mem.errors_on(line, rd, wr, poison);
    read_given += rd + poison;
    if ((writes.exists(line) ? writes[line] : 0) != int'(wr))
      dv_error($sformatf("line %0h: %0d WRITE_SLVERR records for %0d write SLVERRs", line,
                         writes.exists(line) ? writes[line] : 0, wr));
    if (fill_slverr.exists(line) && (fill_slverr[line] > int'(rd) || fill_poison[line] > int'(poison)))
      dv_error($sformatf("line %0h: %0d FILL_SLVERR and %0d FILL_POISON records for %0d and %0d",
                         line, fill_slverr[line], fill_poison[line], rd, poison));
    if (record_errors.exists(line) && record_errors[line] > int'(rd + poison))
      dv_error($sformatf("line %0h: %0d RECORD_ERROR records for %0d read errors", line,
                         record_errors[line], rd + poison));
    if (wr != 0) mix_count("line with write SLVERR");
    if (rd + poison != 0) mix_count("line with read error");
  end
  if (read_records < int'(read_given))
    dv_error($sformatf("%0d read error records for %0d read errors given", read_records,
                       read_given));
  u_reg.read(SCH_REG_ERRLOG_OVERFLOW, overflow, resp);
  if (overflow != 0) dv_error($sformatf("error log overflowed %0d times", overflow));
  $display("  %0d records: %0d read errors given, %0d read records, %0d search reads", 
           mix_records.size(), read_given, read_records, search[0] + search[1]);
endtask

// Final loads of the host lines and the shared word
task automatic mix_check_host_lines();
  bit [511:0] data;
  bit [1:0] resp;
  bit poison;
  bit [63:0] olds[$];
  bit [63:0] nexts[$];
  for (int index = 0; index < MIX_LINES; index++) begin
    u_host.load(mix_line_addr(index), 8'h90, data, resp, poison);
    if (resp != 0 || poison || data != mix_history[index][mix_floor[index]])
      dv_error($sformatf("final load of host line %0d: RRESP %0d, %0h, expected %0h", index, resp,
                         data, mix_history[index][mix_floor[index]]));
  end
  u_host.load(mix_line_addr(MIX_COUNTER), 8'h90, data, resp, poison);
  if (resp != 0 || poison || data[63:0] != mix_counter_start + mix_counter_sum)
    dv_error($sformatf("shared word %0h, expected %0h after %0d adds", data[63:0],
                       mix_counter_start + mix_counter_sum, mix_counter_adds.size()));

  // The adds took effect in some order, so their old values chain from the
  // start value to the final one
  olds = mix_counter_olds;
  nexts.push_back(mix_counter_start);
  foreach (mix_counter_olds[i]) nexts.push_back(mix_counter_olds[i] + mix_counter_adds[i]);
  olds.push_back(data[63:0]);
  olds.sort();
  nexts.sort();
  foreach (olds[i]) begin
    if (olds[i] != nexts[i]) begin
      dv_error("old values of the shared word's adds form no single order");
      break;
    end
  end
endtask

// Hand the key states to the table models for the dump check
function automatic void mix_write_models();
  for (int t = MIX_TABLE_INLINE; t <= MIX_TABLE_POINTER; t++) begin
    models[t].entries.delete();
    models[t].maybe.delete();
    models[t].maybe_values.delete();
  end
  foreach (mix_present[k]) begin
    sch_table_model model;
    model = models[mix_key_of[k].table_number];
    model.length_of[k] = mix_key_of[k].length;
    model.key_of[k] = mix_key_of[k].key;
    if (mix_present[k].size() == 1) begin
      if (mix_present[k][0]) model.entries[k] = mix_value[k][0];
    end else begin
      bit states[$];
      bit [63:0] values[$];
      bit [63:0] kept[$];
      states = mix_present[k];
      values = mix_value[k];
      foreach (states[i]) if (states[i]) kept.push_back(values[i]);
      model.maybe[k] = 1;
      model.maybe_values[k] = kept;
    end
  end
endfunction

// Commands on a full inline and pointer table from 16 queues, host traffic
// on table lines and host lines, memory errors by rate, and queue claims
task automatic test_mixed();
  sch_case_key keys[$];
  sch_case_key owned[QUEUES][$];
  int total;
  int claims;
  int host_sent;
  int seed;
  bit stop;
  bit log_stop;
  bit ok;
  int waited;
  longint start;
  if (!$value$plusargs("MIX_OPS=%d", total)) total = 6000;
  if (!$value$plusargs("MIX_CLAIMS=%d", claims)) claims = 3;
  if ($value$plusargs("MIX_SEED=%d", seed)) process::self().srandom(seed);
  path_start("mixed");
  mix_history.delete();
  mix_floor.delete();
  mix_present.delete();
  mix_value.delete();
  mix_key_of.delete();
  mix_names.delete();
  mix_cmd_op.delete();
  mix_busy.delete();
  mix_changes.delete();
  mix_stashed.delete();
  mix_cmd_key.delete();
  mix_cmd_value.delete();
  mix_cmd_errors.delete();
  mix_shape_addrs.delete();
  mix_region_addrs.delete();
  mix_records.delete();
  mix_counter_olds.delete();
  mix_counter_adds.delete();
  mix_counter_sum = 0;
  mix_record_lines.delete();
  mix_counts.delete();
  foreach (mix_inserts_open[t]) mix_inserts_open[t] = 0;
  mix_log_seen = completion_log.size();
  mix_stop = 0;
  mix_claim_busy = 0;

  // Tables near full, every key in one state
  path_place("stress", MIX_TABLE_INLINE);
  path_place("stress", MIX_TABLE_POINTER);
  path_group("stress", keys, MIX_TABLE_INLINE);
  begin
    sch_case_key more[$];
    path_group("stress", more, MIX_TABLE_POINTER);
    foreach (more[i]) keys.push_back(more[i]);
  end
  foreach (keys[i]) begin
    string k;
    k = sch_table_model::name(keys[i].length, keys[i].key);
    mix_key_of[k] = keys[i];
    mix_names.push_back(k);
    mix_changes[k] = 0;
    mix_present[k].push_back(models[keys[i].table_number].present(k));
    mix_value[k].push_back(models[keys[i].table_number].present(k) ?
                           models[keys[i].table_number].entries[k] : 64'h0);
    owned[i % QUEUES].push_back(keys[i]);
    if (setups[keys[i].table_number].mode == 1) mix_record_lines[keys[i].value[47:6]] = 1;
  end

  // Host lines with random content
  for (int index = 0; index <= MIX_LINES; index++) begin
    line_data_t data;
    for (int w = 0; w < 16; w++) data[32*w+:32] = $urandom;
    u_mem.backdoor_write(line_of(mix_line_addr(index)), data);
    mix_set_line(index, data);
  end
  mix_counter_start = mix_history[MIX_COUNTER][0][63:0];

  enable_table(MIX_TABLE_INLINE, 8, 64, 2);
  enable_table(MIX_TABLE_POINTER, 8, 64, 2);
  for (int q = 0; q < QUEUES; q++) enable_queue(q);

  // Errors by rate on table, stash, move log, record and host lines only, so
  // that no queue stops, and never on two writes of a line in a row, so that
  // every rewrite lands and no line is lost
  for (int t = MIX_TABLE_INLINE; t <= MIX_TABLE_POINTER; t++) begin
    u_mem.set_rate_lines(line_of(setups[t].base), 1 << setups[t].log2);
    u_mem.set_rate_lines(line_of(setups[t].stash), 8);
  end
  u_mem.set_rate_lines(line_of(MOVE_LOG_BASE), SCH_REG_MOVE_LOG_LINES);
  u_mem.set_rate_lines(line_of(MIX_HOST_BASE), MIX_LINES + 1);
  foreach (mix_record_lines[line]) u_mem.set_rate_lines(line, 1);
  u_mem.set_rate_spaced(1);
  u_mem.set_error_rates(5000, 4000, 3000);
  u_mem.set_wr_slverr_applied_rate(2000);
  u_mem.set_backpressure(10, 10, 10);

  start = cycle;
  stop = 0;
  log_stop = 0;
  host_sent = 0;
  mix_running = 0;
  fork
    mix_watch();
    mix_drain_log(log_stop);
  join_none
  for (int s = 0; s < MIX_STREAMS; s++) begin
    fork
      automatic int stream = s;
      begin
        mix_running++;
        mix_stream(stream, stop, host_sent);
        mix_running--;
      end
    join_none
  end
  mix_claims_left = claims;
  fork
    begin
      for (int round = 1; round <= claims; round++) begin
        repeat ($urandom_range(4000, 1000)) @(posedge clk);
        // The claim process rings the claim queue before it waits for it
        mix_claim_busy = 1;
        mix_claim(round);
        mix_claims_left--;
      end
    end
  join_none
  begin
    for (int n = 0; n < total || mix_claims_left != 0; n++) begin
      int q;
      int pick;
      int tries;
      bit [7:0] op;
      string k;
      q = n % QUEUES;
      if (n % 512 == 511)
        $display("  %0d of %0d commands sent, %0d host requests, cycle %0d", n + 1, total,
                 host_sent, cycle - start);
      if (q == MIX_CLAIM_QUEUE && mix_claim_busy) continue;
      // Keep each queue's backlog short, so that a claim round drains its
      // queue soon and the run stays short
      if (outstanding[q] >= MIX_BACKLOG) begin
        ring(q);
        while (outstanding[q] >= MIX_BACKLOG) @(posedge clk);
      end
      // Keep one command in flight per key, so that a failed command leaves
      // the later ones a known set of states
      tries = 0;
      do begin
        pick = $urandom_range(owned[q].size() - 1);
        k = sch_table_model::name(owned[q][pick].length, owned[q][pick].key);
        tries++;
        if (mix_busy.exists(k) && tries % 8 == 0) @(posedge clk);
      end while (mix_busy.exists(k) && tries < 200);
      if (mix_busy.exists(k)) continue;
      pick = $urandom_range(99);
      op = pick < 40 ? OP_LOOKUP : pick < 65 ? OP_INSERT : pick < 85 ? OP_UPSERT : OP_DELETE;
      // Check the claim again after every wait above, with no time passing
      // before the command is written
      if (q == MIX_CLAIM_QUEUE && mix_claim_busy) continue;
      mix_submit(q, mix_key_of[k], op);
      if (n % 64 == 63) begin
        for (int r = 0; r < QUEUES; r++) begin
          if (queue_on[r] && !(r == MIX_CLAIM_QUEUE && mix_claim_busy)) ring(r);
        end
      end
    end
    while (mix_claim_busy) @(posedge clk);
    for (int r = 0; r < QUEUES; r++) ring(r);
    wait_idle(60000, ok);
  end
  stop = 1;
  while (mix_running != 0) @(posedge clk);
  mix_stop = 1;
  repeat (2000) @(posedge clk);
  $display("  %0d commands and %0d host requests in %0d cycles", next_id - 32'h100, host_sent,
           cycle - start);

  // Quiet the memory, write every table line back and check what is left
  u_mem.set_error_rates(0, 0, 0);
  u_mem.set_wr_slverr_applied_rate(0);
  u_mem.set_backpressure(0, 0, 0);
  plan_maint(MIX_TABLE_INLINE, SCH_REG_TCTRL_INVALIDATE, 40000, waited);
  plan_maint(MIX_TABLE_POINTER, SCH_REG_TCTRL_INVALIDATE, 40000, waited);
  mix_check_host_lines();
  repeat (2000) @(posedge clk);
  log_stop = 1;
  repeat (1000) @(posedge clk);
  begin
    bit [63:0] records[$];
    read_errlog(records);
    foreach (records[i]) mix_records.push_back(records[i]);
  end
  mix_check_records();
  foreach (mix_counts[what]) $display("  count %s: %0d", what, mix_counts[what]);
  mix_write_models();
  path_end("mixed");
endtask
