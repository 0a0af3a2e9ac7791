// Top-level reference model
package sch_top_ref_pkg;
  import sch_dv_pkg::*;

  // Opcodes and status codes
  localparam bit [7:0] OP_LOOKUP = 8'h01;
  localparam bit [7:0] OP_INSERT = 8'h02;
  localparam bit [7:0] OP_UPSERT = 8'h03;
  localparam bit [7:0] OP_DELETE = 8'h04;

  localparam bit [7:0] ST_FOUND = 8'h00;
  localparam bit [7:0] ST_NOT_FOUND = 8'h01;
  localparam bit [7:0] ST_INSERTED = 8'h02;
  localparam bit [7:0] ST_INSERTED_STASH = 8'h03;
  localparam bit [7:0] ST_EXISTS = 8'h04;
  localparam bit [7:0] ST_UPDATED = 8'h05;
  localparam bit [7:0] ST_DELETED = 8'h06;
  localparam bit [7:0] ST_TABLE_FULL = 8'h07;
  localparam bit [7:0] ST_CONFLICT = 8'h08;
  localparam bit [7:0] ST_INVALID_COMMAND = 8'h10;
  localparam bit [7:0] ST_TABLE_DISABLED = 8'h11;
  localparam bit [7:0] ST_INVALID_KEY = 8'h12;
  localparam bit [7:0] ST_MEM_ERROR = 8'h20;
  localparam bit [7:0] ST_POISONED = 8'h21;
  localparam bit [7:0] ST_FETCH_ERROR = 8'h22;

  // Far-atomic opcodes and statuses
  localparam bit [2:0] FAR_CAS64 = 3'd0;
  localparam bit [2:0] FAR_CAS128 = 3'd1;
  localparam bit [2:0] FAR_FAA64 = 3'd2;
  localparam bit [2:0] FAR_SWAP64 = 3'd3;
  localparam bit [2:0] FAR_READ2 = 3'd4;

  localparam bit [2:0] FAR_OK = 3'd0;
  localparam bit [2:0] FAR_CMP_FAIL = 3'd1;
  localparam bit [2:0] FAR_MEM_ERROR = 3'd2;
  localparam bit [2:0] FAR_POISONED = 3'd3;
  localparam bit [2:0] FAR_BAD_REQUEST = 3'd4;

  typedef bit [511:0] key_t;
  typedef bit [63:0] status_set_t;

  // Response beats seen by the host model
  typedef struct {
    bit [511:0] data;
    bit [1:0]   resp;
    bit         poison;
    bit         last;
  } read_beat_t;

  typedef struct {
    bit [2:0]   status;
    bit         applied;
    bit         last;
    bit [511:0] data;
  } far_beat_t;

  function automatic status_set_t st(bit [7:0] code);
    status_set_t set;
    set = '0;
    set[code[5:0]] = 1'b1;
    return set;
  endfunction

  function automatic string status_name(bit [7:0] code);
    case (code)
      ST_FOUND: return "FOUND";
      ST_NOT_FOUND: return "NOT_FOUND";
      ST_INSERTED: return "INSERTED";
      ST_INSERTED_STASH: return "INSERTED_STASH";
      ST_EXISTS: return "EXISTS";
      ST_UPDATED: return "UPDATED";
      ST_DELETED: return "DELETED";
      ST_TABLE_FULL: return "TABLE_FULL";
      ST_CONFLICT: return "CONFLICT";
      ST_INVALID_COMMAND: return "INVALID_COMMAND";
      ST_TABLE_DISABLED: return "TABLE_DISABLED";
      ST_INVALID_KEY: return "INVALID_KEY";
      ST_MEM_ERROR: return "MEM_ERROR";
      ST_POISONED: return "POISONED";
      ST_FETCH_ERROR: return "FETCH_ERROR";
      default: return $sformatf("0x%02h", code);
    endcase
  endfunction

  // Key of the generated case file, with its expected hashes
  class sch_case_key;
    string group;
    int table_number;
    int length;
    key_t key;
    bit [63:0] value;
    bit [29:0] primary;
    bit [29:0] alternate;
    bit [15:0] tag;
    int place_bucket;
    int place_slot;

    function new();
      place_bucket = -1;
      place_slot   = -1;
    endfunction
  endclass

  // Table setup of the case file
  typedef struct {
    bit valid;
    bit mode;
    int log2;
    bit [31:0] seed1;
    bit [31:0] seed2;
    bit [47:0] base;
    bit [47:0] stash;
  } table_setup_t;

  // Expected completion of one command
  class sch_expect;
    int queue;
    int table_number;
    bit [31:0] id;
    bit [15:0] slot;
    bit [7:0] op;
    string key;
    status_set_t allowed;
    bit check_result;
    bit [63:0] result;
    int kick_limit;
  endclass

  // Set model of one table: key to value or record pointer
  class sch_table_model;
    int number;
    bit mode;
    int kick_limit;
    bit [63:0] entries[string];
    bit [63:0] maybe_values[string][$];
    bit maybe[string];
    int length_of[string];
    key_t key_of[string];

    function new(int number, bit mode, int kick_limit);
      this.number = number;
      this.mode = mode;
      this.kick_limit = kick_limit;
    endfunction

    static function string name(int length, key_t key);
      key_t masked;
      masked = '0;
      for (int b = 0; b < length; b++) masked[8*b+:8] = key[8*b+:8];
      return $sformatf("%0d:%0h", length, masked);
    endfunction

    function bit [63:0] stored(bit [63:0] value);
      return mode ? {16'h0, value[47:0]} : value;
    endfunction

    function bit present(string name);
      return entries.exists(name);
    endfunction

    // Apply one command in its key order and give its expected completion
    function void apply(bit [7:0] op, int length, key_t key, bit [63:0] value, sch_expect exp);
      string k;
      bit [63:0] old;
      bit here;
      k = name(length, key);
      length_of[k] = length;
      key_of[k] = key;
      exp.key = k;
      exp.kick_limit = kick_limit;
      exp.check_result = 0;
      exp.result = '0;
      here = entries.exists(k);
      old = here ? entries[k] : '0;
      case (op)
        OP_LOOKUP: begin
          exp.allowed = here ? st(ST_FOUND) : st(ST_NOT_FOUND);
          exp.check_result = here;
          exp.result = old;
        end
        OP_INSERT: begin
          if (here) begin
            exp.allowed = st(ST_EXISTS);
            exp.check_result = 1;
            exp.result = old;
          end else begin
            exp.allowed = st(ST_INSERTED) | st(ST_INSERTED_STASH);
            entries[k] = stored(value);
          end
        end
        OP_UPSERT: begin
          if (here) begin
            exp.allowed = st(ST_UPDATED);
            exp.check_result = 1;
            exp.result = old;
          end else begin
            exp.allowed = st(ST_INSERTED) | st(ST_INSERTED_STASH);
          end
          entries[k] = stored(value);
        end
        OP_DELETE: begin
          if (here) begin
            exp.allowed = st(ST_DELETED);
            exp.check_result = 1;
            exp.result = old;
            entries.delete(k);
          end else begin
            exp.allowed = st(ST_NOT_FOUND);
          end
        end
        default: exp.allowed = st(ST_INVALID_COMMAND);
      endcase

      // A key cut by a reset may be present or not
      if (maybe.exists(k)) begin
        exp.check_result = 0;
        case (op)
          OP_LOOKUP: exp.allowed = st(ST_FOUND) | st(ST_NOT_FOUND);
          OP_INSERT: exp.allowed |= st(ST_EXISTS);
          OP_UPSERT: exp.allowed |= st(ST_UPDATED);
          OP_DELETE: exp.allowed = st(ST_DELETED) | st(ST_NOT_FOUND);
          default:   ;
        endcase
        if (op != OP_LOOKUP && op != OP_INSERT) begin
          maybe.delete(k);
          maybe_values.delete(k);
        end
      end
    endfunction

    // Mark a key whose command was cut by a reset: present or not
    function void make_uncertain(string k, bit [63:0] value_if_present);
      if (!maybe.exists(k)) begin
        maybe[k] = 1;
        if (entries.exists(k)) maybe_values[k].push_back(entries[k]);
      end
      maybe_values[k].push_back(stored(value_if_present));
      entries.delete(k);
    endfunction

    // Keep one value for an uncertain key, the one its cut insert carried
    function void set_maybe_value(string k, bit [63:0] value);
      maybe_values[k].delete();
      maybe_values[k].push_back(stored(value));
    endfunction

    // Write the final model for the memory checker
    function void write(int fd);
      foreach (entries[k]) begin
        $fdisplay(fd, "present %0d %0d %0h %0h", number, length_of[k], key_of[k], entries[k]);
      end
      foreach (maybe[k]) begin
        string line;
        bit [63:0] values[$];
        line   = $sformatf("maybe %0d %0d %0h", number, length_of[k], key_of[k]);
        values = maybe_values[k];
        foreach (values[i]) line = {line, $sformatf(" %0h", values[i])};
        $fdisplay(fd, "%s", line);
      end
    endfunction
  endclass

  // Line model for host accesses: the values each 64-bit word has held
  class sch_line_model;
    line_data_t lines[line_addr_t];
    bit [63:0] history[bit [47:0]][$];

    function void set(line_addr_t line, line_data_t data);
      lines[line] = data;
      for (int w = 0; w < 8; w++) begin
        history[{line, 6'(8*w)}].push_back(data[64*w+:64]);
      end
    endfunction

    function bit [63:0] word(bit [47:0] addr);
      return lines[addr[47:6]][64*addr[5:3]+:64];
    endfunction

    function void put_word(bit [47:0] addr, bit [63:0] value);
      line_data_t data;
      data = lines[addr[47:6]];
      data[64*addr[5:3]+:64] = value;
      lines[addr[47:6]] = data;
      history[addr].push_back(value);
    endfunction

    function bit was(bit [47:0] addr, bit [63:0] value);
      bit [63:0] seen[$];
      if (!history.exists(addr)) return 0;
      seen = history[addr];
      foreach (seen[i]) if (seen[i] == value) return 1;
      return 0;
    endfunction

    // Predict a far atomic on one word in channel order
    function void far_op(bit [2:0] op, bit [47:0] addr, bit [63:0] cmp, bit [63:0] swp,
                         output bit [63:0] old, output bit [2:0] status, output bit applied);
      old = word(addr);
      status = FAR_OK;
      applied = 1;
      case (op)
        FAR_CAS64: begin
          if (old == cmp) put_word(addr, swp);
          else begin
            status  = FAR_CMP_FAIL;
            applied = 0;
          end
        end
        FAR_FAA64: put_word(addr, old + swp);
        FAR_SWAP64: put_word(addr, swp);
        default: applied = 0;
      endcase
    endfunction

    function void store(line_addr_t line, line_data_t data, line_strb_t strb);
      line_data_t merged;
      merged = lines[line];
      for (int b = 0; b < 64; b++) if (strb[b]) merged[8*b+:8] = data[8*b+:8];
      lines[line] = merged;
      for (int w = 0; w < 8; w++)
      if (strb[8*w+:8] != 0) history[{line, 6'(8*w)}].push_back(merged[64*w+:64]);
    endfunction
  endclass

  // Stash entries of one table, as the dump check expects them
  class sch_stash_model;
    int number;
    bit mode;
    string holder[32];
    int length_of[32];
    key_t key_of[32];

    function new(int number, bit mode);
      this.number = number;
      this.mode   = mode;
    endfunction

    // Lowest free entry, or -1 when the stash is full
    function int lowest_free();
      for (int e = 0; e < 32; e++) if (holder[e] == "") return e;
      return -1;
    endfunction

    function int used();
      int count;
      count = 0;
      for (int e = 0; e < 32; e++) if (holder[e] != "") count++;
      return count;
    endfunction

    function int find(string name);
      for (int e = 0; e < 32; e++) if (holder[e] == name) return e;
      return -1;
    endfunction

    function void put(int entry, int length, key_t key);
      holder[entry] = sch_table_model::name(length, key);
      length_of[entry] = length;
      key_of[entry] = key;
    endfunction

    function void remove(string name);
      int entry;
      entry = find(name);
      if (entry >= 0) holder[entry] = "";
    endfunction

    // Line and slot of an entry in the table's mode
    function void place(int entry, output int line, output int slot);
      line = mode ? entry / 8 : entry / 4;
      slot = mode ? entry % 8 : entry % 4;
    endfunction

    function void write(int fd);
      for (int e = 0; e < 32; e++) begin
        if (holder[e] != "")
          $fdisplay(fd, "stash %0d %0d %0d %0h", number, e, length_of[e], key_of[e]);
      end
    endfunction
  endclass

  // Outcome of an insert on a quiet table, as the path search rules fix it
  typedef enum int {
    PATH_FOUND,
    PATH_NONE,
    PATH_FREE
  } path_verdict_e;

  // Image of one table's buckets, for the model's own path search
  class sch_path_image;
    int number;
    bit mode;
    int slots;
    int buckets;
    sch_case_key by_id[bit [63:0]];
    bit [63:0] slot_id[int][int];
    bit failed[int];

    function new(int number, bit mode, int log2);
      this.number = number;
      this.mode = mode;
      this.slots = mode ? 8 : 4;
      this.buckets = 1 << log2;
    endfunction

    // Slot word that names a key: the inline key, or the pointer without its tag
    function bit [63:0] id_of(sch_case_key key);
      return mode ? {16'h0, key.value[47:0]} : key.key[63:0];
    endfunction

    function bit [63:0] id_in(bit [511:0] data, int slot);
      return mode ? {16'h0, data[64*slot+:48]} : data[128*slot+:64];
    endfunction

    function void add_key(sch_case_key key);
      by_id[id_of(key)] = key;
    endfunction

    function void put(sch_case_key key, int bucket, int slot);
      add_key(key);
      slot_id[bucket][slot] = id_of(key);
    endfunction

    function bit [63:0] at(int bucket, int slot);
      if (!slot_id.exists(bucket) || !slot_id[bucket].exists(slot)) return '0;
      return slot_id[bucket][slot];
    endfunction

    function sch_case_key key_at(int bucket, int slot);
      bit [63:0] id;
      id = at(bucket, slot);
      if (id == 0 || !by_id.exists(id)) return null;
      return by_id[id];
    endfunction

    function int used(int bucket);
      int count;
      count = 0;
      for (int s = 0; s < slots; s++) if (at(bucket, s) != 0) count++;
      return count;
    endfunction

    // A bucket whose search read fails is read and counted, but is neither a
    // free end nor followed
    function void fail_read(int bucket);
      failed[bucket] = 1;
    endfunction

    // Other bucket of the key in a slot, -1 for an empty slot or an unknown key
    function int other_bucket(int bucket, int slot);
      sch_case_key key;
      key = key_at(bucket, slot);
      if (key == null) return -1;
      return int'(bucket) == int'(key.primary) ? int'(key.alternate) : int'(key.primary);
    endfunction

    // Take a bucket's slots from a card line
    function void load_line(int bucket, bit [511:0] data);
      for (int s = 0; s < slots; s++) slot_id[bucket][s] = id_in(data, s);
    endfunction

    // Find a key's bucket and slot, -1 when it is in no bucket
    function void locate(sch_case_key key, output int bucket, output int slot);
      bit [63:0] id;
      id = id_of(key);
      bucket = -1;
      slot = -1;
      foreach (slot_id[b, s]) begin
        if (slot_id[b][s] == id) begin
          bucket = b;
          slot = s;
        end
      end
    endfunction

    // Breadth-first search from both buckets of a new key, one distance at a
    // time. Gives the least distance of a bucket with a free slot (-1 if none
    // up to max_depth) and, per distance, the new buckets reached and the
    // nodes, each bucket counting the distinct other buckets of its slots.
    // The buckets reached are kept by distance in order.
    function void search(int first, int second, int max_depth, output int nearest,
                         output int level_size[$], output int node_size[$],
                         output int reached_order[$]);
      bit reached[int];
      int frontier[$];
      int next[$];
      nearest = -1;
      level_size.delete();
      node_size.delete();
      reached_order.delete();
      level_size.push_back(2);
      node_size.push_back(0);
      reached[first]  = 1;
      reached[second] = 1;
      reached_order.push_back(first);
      reached_order.push_back(second);
      frontier.push_back(first);
      frontier.push_back(second);
      for (int depth = 1; depth <= max_depth && nearest < 0 && frontier.size() != 0; depth++) begin
        int nodes;
        next.delete();
        nodes = 0;
        foreach (frontier[i]) begin
          bit named[int];
          if (failed.exists(frontier[i])) continue;
          for (int s = 0; s < slots; s++) begin
            int other;
            other = other_bucket(frontier[i], s);
            if (other < 0 || named.exists(other)) continue;
            named[other] = 1;
            nodes++;
            if (reached.exists(other)) continue;
            reached[other] = 1;
            next.push_back(other);
            reached_order.push_back(other);
          end
        end
        level_size.push_back(next.size());
        node_size.push_back(nodes);
        foreach (next[i]) if (used(next[i]) < slots && !failed.exists(next[i])) nearest = depth;
        frontier = next;
      end
    endfunction

    // Buckets of one shortest path to room, from a start bucket to the free end
    function void shortest_path(int first, int second, int max_depth, output int buckets_on[$]);
      int parent[int];
      int frontier[$];
      int next[$];
      int found;
      buckets_on.delete();
      parent[first] = -1;
      parent[second] = -1;
      frontier.push_back(first);
      frontier.push_back(second);
      found = -1;
      for (int depth = 1; depth <= max_depth && found < 0 && frontier.size() != 0; depth++) begin
        next.delete();
        foreach (frontier[i]) begin
          for (int s = 0; s < slots; s++) begin
            int other;
            other = other_bucket(frontier[i], s);
            if (other < 0 || parent.exists(other)) continue;
            parent[other] = frontier[i];
            next.push_back(other);
            if (found < 0 && used(other) < slots) found = other;
          end
        end
        frontier = next;
      end
      for (int b = found; b >= 0; b = parent[b]) buckets_on.push_front(b);
    endfunction

    // Outcome of an insert whose buckets are both full, on a quiet table: the
    // distance d* of the nearest room, the new buckets read up to it, the
    // nodes listed up to it (256 at most), and buckets sharing a set of the
    // read index (eight a set) decide it
    function path_verdict_e verdict(int first, int second, int kick_limit, int budget,
                                    output int kicks);
      int nearest;
      int level_size[$];
      int node_size[$];
      int reached_order[$];
      int reads;
      int nodes;
      int in_set[int];
      bit crowded;
      search(first, second, kick_limit, nearest, level_size, node_size, reached_order);
      kicks = nearest;
      if (nearest < 0) return PATH_NONE;
      reads = 0;
      nodes = 0;
      for (int d = 1; d <= nearest; d++) begin
        reads += level_size[d];
        nodes += node_size[d];
      end
      crowded = 0;
      foreach (reached_order[i]) begin
        int set;
        set = reached_order[i] & 127;
        in_set[set] = in_set.exists(set) ? in_set[set] + 1 : 1;
        if (in_set[set] >= 9) crowded = 1;
      end
      if (reads <= budget && nodes <= 256 && !crowded) return PATH_FOUND;
      if (reads - level_size[nearest] >= budget || nodes - node_size[nearest] >= 256)
        return PATH_NONE;
      return PATH_FREE;
    endfunction
  endclass

  // Outcomes of error and refusal cases

  // A far request answered BAD_REQUEST, READ2 included, gets one beat and no record
  function automatic bit far_refusal_ok(far_beat_t beats[$]);
    return beats.size() == 1 && beats[0].status == FAR_BAD_REQUEST && !beats[0].applied &&
        beats[0].last && beats[0].data == '0;
  endfunction

  // Status field of SCH_ERR_STASH_READ and SCH_ERR_SEARCH_READ
  function automatic bit [2:0] read_error_status(bit poisoned);
    return poisoned ? FAR_POISONED : FAR_MEM_ERROR;
  endfunction

  // Information of SCH_ERR_STASH_READ, and the bits of it that are fixed
  function automatic bit [47:0] stash_read_info(int number, int line, bit poisoned);
    return {26'd0, 6'(number), 5'd0, read_error_status(poisoned), 5'd0, 3'(line)};
  endfunction

  localparam bit [47:0] STASH_READ_INFO_MASK = 48'h3F_07_07;
  localparam bit [47:0] SEARCH_READ_INFO_MASK = 48'h00_07_00;

  // After SCH_ERR_LINE_LOST card memory holds the line from before the first
  // failed write or the data of one of the failed writes
  function automatic bit lost_line_ok(line_data_t older, line_data_t failed[$], line_data_t card);
    if (card == older) return 1;
    foreach (failed[i]) if (card == failed[i]) return 1;
    return 0;
  endfunction

endpackage
