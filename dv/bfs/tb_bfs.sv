// Path search testbench
module tb_bfs;
  import sch_dv_pkg::*;

  localparam int SEARCHES = 8;
  localparam int NODES = 256;
  localparam int SET_WAYS = 8;
  localparam int HASH_LATENCY = 4;
  localparam longint TIMEOUT_CYCLES = 400000;

  typedef enum {
    EXPECT_FOUND,
    EXPECT_NONE,
    EXPECT_FREE
  } expect_kind_t;

  typedef struct {
    bit [29:0]    bucket1;
    bit [29:0]    bucket2;
    bit [3:0]     kick;
    bit [8:0]     budget;
    expect_kind_t kind;
    int           length;
  } search_item_t;

  typedef struct {
    bit [5:0]   tag;
    bit [29:0]  bucket;
    longint     due;
  } read_item_t;

  typedef struct {
    bit [7:0]   tag;
    bit [239:0] other;
    longint     due;
  } hash_item_t;

  logic clk;
  logic rst_n;

  logic         sch_ctx_bfs_req_valid;
  logic         sch_bfs_ctx_req_ready;
  logic [  6:0] sch_ctx_bfs_req_ctx;
  logic [  5:0] sch_ctx_bfs_req_table;
  logic         sch_ctx_bfs_req_mode;
  logic [  4:0] sch_ctx_bfs_req_log2;
  logic [ 41:0] sch_ctx_bfs_req_base;
  logic [ 31:0] sch_ctx_bfs_req_seed1;
  logic [ 31:0] sch_ctx_bfs_req_seed2;
  logic [  3:0] sch_ctx_bfs_req_kick;
  logic [  8:0] sch_ctx_bfs_req_budget;
  logic [ 29:0] sch_ctx_bfs_req_bucket1;
  logic [ 29:0] sch_ctx_bfs_req_bucket2;
  logic [127:0] sch_ctx_bfs_req_new;
  logic [ 15:0] sch_ctx_bfs_req_keytag;

  logic         sch_bfs_fau_req_valid;
  logic         sch_fau_bfs_req_ready;
  logic [  2:0] sch_bfs_fau_req_op;
  logic [  7:0] sch_bfs_fau_req_tag;
  logic [  5:0] sch_bfs_fau_req_table;
  logic [ 41:0] sch_bfs_fau_req_line0;
  logic [ 41:0] sch_bfs_fau_req_line1;
  logic [  2:0] sch_bfs_fau_req_slot0;
  logic [  2:0] sch_bfs_fau_req_slot1;
  logic         sch_bfs_fau_req_wide;
  logic [127:0] sch_bfs_fau_req_cmp;
  logic [127:0] sch_bfs_fau_req_new;
  logic         sch_fau_bfs_rsp_valid;
  logic         sch_bfs_fau_rsp_ready;
  logic [  7:0] sch_fau_bfs_rsp_tag;
  logic [  2:0] sch_fau_bfs_rsp_status;
  logic         sch_fau_bfs_rsp_applied;
  logic         sch_fau_bfs_rsp_last;
  logic [511:0] sch_fau_bfs_rsp_data;

  logic         sch_bfs_hash_req_valid;
  logic         sch_hash_bfs_req_ready;
  logic [  7:0] sch_bfs_hash_req_tag;
  logic         sch_bfs_hash_req_mode;
  logic [  4:0] sch_bfs_hash_req_log2;
  logic [ 31:0] sch_bfs_hash_req_seed1;
  logic [ 31:0] sch_bfs_hash_req_seed2;
  logic [ 29:0] sch_bfs_hash_req_bucket;
  logic [511:0] sch_bfs_hash_req_line;
  logic         sch_hash_bfs_rsp_valid;
  logic         sch_bfs_hash_rsp_ready;
  logic [  7:0] sch_hash_rsp_tag;
  logic [239:0] sch_hash_rsp_other;

  logic         sch_bfs_mov_path_valid;
  logic         sch_mov_bfs_path_ready;
  logic [  6:0] sch_bfs_mov_path_ctx;
  logic [  5:0] sch_bfs_mov_path_table;
  logic         sch_bfs_mov_path_mode;
  logic [  4:0] sch_bfs_mov_path_log2;
  logic [ 41:0] sch_bfs_mov_path_base;
  logic [ 31:0] sch_bfs_mov_path_seed1;
  logic [ 31:0] sch_bfs_mov_path_seed2;
  logic [  3:0] sch_bfs_mov_path_kick;
  logic [  8:0] sch_bfs_mov_path_budget;
  logic [ 29:0] sch_bfs_mov_path_bucket1;
  logic [ 29:0] sch_bfs_mov_path_bucket2;
  logic [127:0] sch_bfs_mov_path_new;
  logic [ 15:0] sch_bfs_mov_path_keytag;
  logic         sch_bfs_mov_path_found;
  logic [  3:0] sch_bfs_mov_path_length;
  logic [269:0] sch_bfs_mov_path_bucket;
  logic [ 26:0] sch_bfs_mov_path_slot;

  logic         sch_bfs_reg_err_valid;
  logic [  7:0] sch_bfs_reg_err_code;
  logic [ 47:0] sch_bfs_reg_err_info;

  sch_bfs u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .sch_ctx_bfs_req_valid   (sch_ctx_bfs_req_valid),
      .sch_bfs_ctx_req_ready   (sch_bfs_ctx_req_ready),
      .sch_ctx_bfs_req_ctx     (sch_ctx_bfs_req_ctx),
      .sch_ctx_bfs_req_table   (sch_ctx_bfs_req_table),
      .sch_ctx_bfs_req_mode    (sch_ctx_bfs_req_mode),
      .sch_ctx_bfs_req_log2    (sch_ctx_bfs_req_log2),
      .sch_ctx_bfs_req_base    (sch_ctx_bfs_req_base),
      .sch_ctx_bfs_req_seed1   (sch_ctx_bfs_req_seed1),
      .sch_ctx_bfs_req_seed2   (sch_ctx_bfs_req_seed2),
      .sch_ctx_bfs_req_kick    (sch_ctx_bfs_req_kick),
      .sch_ctx_bfs_req_budget  (sch_ctx_bfs_req_budget),
      .sch_ctx_bfs_req_bucket1 (sch_ctx_bfs_req_bucket1),
      .sch_ctx_bfs_req_bucket2 (sch_ctx_bfs_req_bucket2),
      .sch_ctx_bfs_req_new     (sch_ctx_bfs_req_new),
      .sch_ctx_bfs_req_keytag  (sch_ctx_bfs_req_keytag),
      .sch_bfs_fau_req_valid   (sch_bfs_fau_req_valid),
      .sch_fau_bfs_req_ready   (sch_fau_bfs_req_ready),
      .sch_bfs_fau_req_op      (sch_bfs_fau_req_op),
      .sch_bfs_fau_req_tag     (sch_bfs_fau_req_tag),
      .sch_bfs_fau_req_table   (sch_bfs_fau_req_table),
      .sch_bfs_fau_req_line0   (sch_bfs_fau_req_line0),
      .sch_bfs_fau_req_line1   (sch_bfs_fau_req_line1),
      .sch_bfs_fau_req_slot0   (sch_bfs_fau_req_slot0),
      .sch_bfs_fau_req_slot1   (sch_bfs_fau_req_slot1),
      .sch_bfs_fau_req_wide    (sch_bfs_fau_req_wide),
      .sch_bfs_fau_req_cmp     (sch_bfs_fau_req_cmp),
      .sch_bfs_fau_req_new     (sch_bfs_fau_req_new),
      .sch_fau_bfs_rsp_valid   (sch_fau_bfs_rsp_valid),
      .sch_bfs_fau_rsp_ready   (sch_bfs_fau_rsp_ready),
      .sch_fau_bfs_rsp_tag     (sch_fau_bfs_rsp_tag),
      .sch_fau_bfs_rsp_status  (sch_fau_bfs_rsp_status),
      .sch_fau_bfs_rsp_applied (sch_fau_bfs_rsp_applied),
      .sch_fau_bfs_rsp_last    (sch_fau_bfs_rsp_last),
      .sch_fau_bfs_rsp_data    (sch_fau_bfs_rsp_data),
      .sch_bfs_hash_req_valid  (sch_bfs_hash_req_valid),
      .sch_hash_bfs_req_ready  (sch_hash_bfs_req_ready),
      .sch_bfs_hash_req_tag    (sch_bfs_hash_req_tag),
      .sch_bfs_hash_req_mode   (sch_bfs_hash_req_mode),
      .sch_bfs_hash_req_log2   (sch_bfs_hash_req_log2),
      .sch_bfs_hash_req_seed1  (sch_bfs_hash_req_seed1),
      .sch_bfs_hash_req_seed2  (sch_bfs_hash_req_seed2),
      .sch_bfs_hash_req_bucket (sch_bfs_hash_req_bucket),
      .sch_bfs_hash_req_line   (sch_bfs_hash_req_line),
      .sch_hash_bfs_rsp_valid  (sch_hash_bfs_rsp_valid),
      .sch_bfs_hash_rsp_ready  (sch_bfs_hash_rsp_ready),
      .sch_hash_rsp_tag        (sch_hash_rsp_tag),
      .sch_hash_rsp_other      (sch_hash_rsp_other),
      .sch_bfs_mov_path_valid  (sch_bfs_mov_path_valid),
      .sch_mov_bfs_path_ready  (sch_mov_bfs_path_ready),
      .sch_bfs_mov_path_ctx    (sch_bfs_mov_path_ctx),
      .sch_bfs_mov_path_table  (sch_bfs_mov_path_table),
      .sch_bfs_mov_path_mode   (sch_bfs_mov_path_mode),
      .sch_bfs_mov_path_log2   (sch_bfs_mov_path_log2),
      .sch_bfs_mov_path_base   (sch_bfs_mov_path_base),
      .sch_bfs_mov_path_seed1  (sch_bfs_mov_path_seed1),
      .sch_bfs_mov_path_seed2  (sch_bfs_mov_path_seed2),
      .sch_bfs_mov_path_kick   (sch_bfs_mov_path_kick),
      .sch_bfs_mov_path_budget (sch_bfs_mov_path_budget),
      .sch_bfs_mov_path_bucket1(sch_bfs_mov_path_bucket1),
      .sch_bfs_mov_path_bucket2(sch_bfs_mov_path_bucket2),
      .sch_bfs_mov_path_new    (sch_bfs_mov_path_new),
      .sch_bfs_mov_path_keytag (sch_bfs_mov_path_keytag),
      .sch_bfs_mov_path_found  (sch_bfs_mov_path_found),
      .sch_bfs_mov_path_length (sch_bfs_mov_path_length),
      .sch_bfs_mov_path_bucket (sch_bfs_mov_path_bucket),
      .sch_bfs_mov_path_slot   (sch_bfs_mov_path_slot),
      .sch_bfs_reg_err_valid   (sch_bfs_reg_err_valid),
      .sch_bfs_reg_err_code    (sch_bfs_reg_err_code),
      .sch_bfs_reg_err_info    (sch_bfs_reg_err_info)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Table under test. Each slot's occupancy and other bucket are a fixed
  // function of the bucket and slot, so the reference needs no storage.
  bit         table_pointer;
  int         table_log2;
  int         table_load;
  bit  [63:0] table_seed;
  bit  [41:0] table_base;
  int         table_sets;
  bit         table_churn;
  int         read_error_pct;
  int unsigned errors_sent;
  int unsigned errors_logged;

  function automatic bit [63:0] mix(bit [63:0] value);
    value = value ^ (value >> 33);
    value = value * 64'hff51afd7ed558ccd;
    value = value ^ (value >> 33);
    value = value * 64'hc4ceb9fe1a85ec53;
    value = value ^ (value >> 33);
    return value;
  endfunction

  function automatic int slots_per_bucket();
    return table_pointer ? 8 : 4;
  endfunction

  function automatic bit [29:0] bucket_mask();
    return 30'((64'd1 << table_log2) - 1);
  endfunction

  // Confine buckets to the first few index sets when asked, so that sets fill
  function automatic bit [29:0] confine(bit [29:0] bucket);
    if (table_sets != 0) bucket[6:0] = 7'(int'(bucket[6:0]) % table_sets);
    return bucket;
  endfunction

  function automatic bit slot_full(bit [29:0] bucket, int slot, bit variant = 1'b0);
    bit [63:0] hash = mix(table_seed ^ {bucket, 3'(slot), 30'h1bd1e995, variant});
    return (hash % 1000) < 64'(table_load);
  endfunction

  function automatic bit [29:0] slot_other(bit [29:0] bucket, int slot, bit variant = 1'b0);
    bit [63:0] hash = mix(mix(table_seed ^ {bucket, 3'(slot), 30'h1b873593, variant}));
    bit [29:0] other = confine(hash[29:0] & bucket_mask());
    if (other == bucket) other = bucket ^ 30'd1;
    return other;
  endfunction

  function automatic bit bucket_has_free(bit [29:0] bucket);
    for (int slot = 0; slot < slots_per_bucket(); slot++) if (!slot_full(bucket, slot)) return 1'b1;
    return 1'b0;
  endfunction

  // Put the other bucket in the low bits of each key or pointer. A churning
  // table answers each read from one of two versions.
  function automatic bit [511:0] bucket_line(bit [29:0] bucket, bit variant);
    bit [511:0] line = '0;
    for (int slot = 0; slot < slots_per_bucket(); slot++) begin
      if (!slot_full(bucket, slot, variant)) continue;
      if (table_pointer) line[64*slot+:48] = {16'h0001, 2'b00, slot_other(bucket, slot, variant)};
      else line[128*slot+:64] = {32'h0000_0001, 2'b00, slot_other(bucket, slot, variant)};
    end
    return line;
  endfunction

  function automatic bit [239:0] line_others(bit [511:0] line, bit pointer);
    bit [239:0] other = '0;
    for (int slot = 0; slot < (pointer ? 8 : 4); slot++) begin
      other[30*slot+:30] = pointer ? line[64*slot+:30] : line[128*slot+:30];
    end
    return other;
  endfunction

  // Reference search, by the rules of the specification
  function automatic void predict(inout search_item_t item);
    bit seen[bit [29:0]];
    int set_count[int];
    bit [29:0] level[$];
    bit [29:0] next[$];
    int reads = 0;
    int nodes = 0;
    level.push_back(item.bucket1);
    level.push_back(item.bucket2);
    seen[item.bucket1] = 1'b1;
    seen[item.bucket2] = 1'b1;
    set_count[int'(item.bucket1[6:0])] = 1;
    set_count[int'(item.bucket2[6:0])] = set_count.exists(int'(item.bucket2[6:0])) ?
        set_count[int'(item.bucket2[6:0])] + 1 : 1;
    item.kind = EXPECT_NONE;
    item.length = 0;
    if (table_churn || read_error_pct != 0) begin
      item.kind = EXPECT_FREE;
      return;
    end
    for (int distance = 1; distance <= int'(item.kick); distance++) begin
      int reads_before = reads;
      int nodes_before = nodes;
      bit free_found = 1'b0;
      bit overflow = 1'b0;
      next.delete();
      foreach (level[i]) begin
        bit [29:0] kids[$];
        for (int slot = 0; slot < slots_per_bucket(); slot++) begin
          bit [29:0] other = slot_other(level[i], slot);
          bit repeat_kid = 1'b0;
          foreach (kids[k]) if (kids[k] == other) repeat_kid = 1'b1;
          if (!repeat_kid) kids.push_back(other);
        end
        nodes += kids.size();
        foreach (kids[k]) begin
          if (seen.exists(kids[k])) continue;
          seen[kids[k]] = 1'b1;
          next.push_back(kids[k]);
          set_count[int'(kids[k][6:0])] = set_count.exists(int'(kids[k][6:0])) ?
              set_count[int'(kids[k][6:0])] + 1 : 1;
          if (bucket_has_free(kids[k])) free_found = 1'b1;
        end
      end
      reads += next.size();
      if (free_found) begin
        foreach (set_count[set]) if (set_count[set] > SET_WAYS) overflow = 1'b1;
        item.length = distance;
        if (reads <= int'(item.budget) && nodes <= NODES && !overflow) item.kind = EXPECT_FOUND;
        else if (reads_before >= int'(item.budget) || nodes_before >= NODES) item.kind = EXPECT_NONE;
        else item.kind = EXPECT_FREE;
        return;
      end
      if (next.size() == 0) return;
      level = next;
    end
  endfunction

  // Test settings and results
  search_item_t live[int];
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned paths_found;
  int unsigned paths_none;
  int unsigned outcomes_free;
  int unsigned finished;
  int unsigned revisits;
  int unsigned index_full;
  int unsigned budget_drops;
  int unsigned refused;
  int unsigned fau_ready_pct;
  int unsigned path_ready_pct;
  int unsigned hash_ready_pct;

  // Count the unit's own events, for the report only
  always @(posedge clk) begin
    if (rst_n) begin
      if (sch_bfs_reg_err_valid) errors_logged++;
      if (u_dut.sch_bfs_i2_revisit) revisits++;
      if (u_dut.sch_bfs_i2_valid && u_dut.sch_bfs_i2_full) index_full++;
      if (u_dut.sch_bfs_i2_over) budget_drops++;
      if (u_dut.u_walk.sch_bfs_state == 3'd5 && u_dut.u_walk.sch_bfs_repeat) refused++;
    end
  end

  // Memory side: bucket reads answered out of order after a random delay
  read_item_t reads_pending[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_fau_bfs_req_ready <= 1'b0;
      sch_fau_bfs_rsp_valid <= 1'b0;
      reads_pending.delete();
    end else begin
      if (sch_bfs_fau_req_valid && sch_fau_bfs_req_ready) begin
        read_item_t item;
        if (sch_bfs_fau_req_line0 - table_base > 42'(bucket_mask()))
          dv_error($sformatf("bucket read outside the table: line 0x%0h", sch_bfs_fau_req_line0));
        item.tag = sch_bfs_fau_req_tag[5:0];
        item.bucket = 30'(sch_bfs_fau_req_line0 - table_base);
        item.due = cycle + 8 + $urandom_range(0, 120);
        reads_pending.push_back(item);
      end
      sch_fau_bfs_req_ready <= ($urandom_range(0, 99) < fau_ready_pct);

      if (sch_fau_bfs_rsp_valid && sch_bfs_fau_rsp_ready) sch_fau_bfs_rsp_valid <= 1'b0;
      if (!sch_fau_bfs_rsp_valid || sch_bfs_fau_rsp_ready) begin
        automatic int pick = -1;
        automatic int start = (reads_pending.size() > 0) ? $urandom_range(0, reads_pending.size() - 1) : 0;
        for (int i = 0; i < reads_pending.size(); i++) begin
          automatic int at = (start + i) % reads_pending.size();
          if (reads_pending[at].due <= cycle) begin
            pick = at;
            break;
          end
        end
        if (pick >= 0) begin
          automatic bit fail = ($urandom_range(0, 99) < read_error_pct);
          sch_fau_bfs_rsp_valid <= 1'b1;
          sch_fau_bfs_rsp_status <= fail ? 3'd2 : 3'd0;
          if (fail) errors_sent++;
          sch_fau_bfs_rsp_tag <= {2'b00, reads_pending[pick].tag};
          sch_fau_bfs_rsp_data <= bucket_line(reads_pending[pick].bucket,
                                              table_churn && ($urandom_range(0, 1) != 0));
          reads_pending.delete(pick);
        end
      end
    end
  end

  assign sch_fau_bfs_rsp_applied = 1'b0;
  assign sch_fau_bfs_rsp_last    = 1'b1;

  // Hash side: other buckets in request order after a fixed delay
  hash_item_t hashes_pending[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_hash_bfs_req_ready <= 1'b0;
      sch_hash_bfs_rsp_valid <= 1'b0;
      hashes_pending.delete();
    end else begin
      if (sch_bfs_hash_req_valid && sch_hash_bfs_req_ready) begin
        hash_item_t item;
        item.tag = sch_bfs_hash_req_tag;
        item.other = line_others(sch_bfs_hash_req_line, sch_bfs_hash_req_mode);
        item.due = cycle + HASH_LATENCY;
        hashes_pending.push_back(item);
      end
      sch_hash_bfs_req_ready <= ($urandom_range(0, 99) < hash_ready_pct);
      sch_hash_bfs_rsp_valid <= 1'b0;
      if (hashes_pending.size() > 0 && hashes_pending[0].due <= cycle) begin
        sch_hash_bfs_rsp_valid <= 1'b1;
        sch_hash_rsp_tag <= hashes_pending[0].tag;
        sch_hash_rsp_other <= hashes_pending[0].other;
        void'(hashes_pending.pop_front());
      end
    end
  end

  // Mover side: check each path against the table and the reference
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_mov_bfs_path_ready <= 1'b0;
    end else begin
      if (sch_bfs_mov_path_valid && sch_mov_bfs_path_ready) check_path();
      sch_mov_bfs_path_ready <= ($urandom_range(0, 99) < path_ready_pct);
    end
  end

  task automatic check_path();
    int ctx = int'(sch_bfs_mov_path_ctx);
    int length = int'(sch_bfs_mov_path_length);
    search_item_t item;
    if (!live.exists(ctx)) begin
      dv_error($sformatf("path for context %0d, which has no search", ctx));
      return;
    end
    item = live[ctx];
    live.delete(ctx);
    finished++;
    if (sch_bfs_mov_path_bucket1 != item.bucket1 || sch_bfs_mov_path_bucket2 != item.bucket2)
      dv_error($sformatf("context %0d: path carries other buckets than its request", ctx));

    // Outcome against the reference
    case (item.kind)
      EXPECT_FOUND: begin
        paths_found++;
        if (!sch_bfs_mov_path_found || length != item.length)
          dv_error($sformatf("context %0d: found %0d length %0d, expected a path of %0d",
                             ctx, sch_bfs_mov_path_found, length, item.length));
      end
      EXPECT_NONE: begin
        paths_none++;
        if (sch_bfs_mov_path_found)
          dv_error($sformatf("context %0d: path of %0d found where none can be", ctx, length));
      end
      default: begin
        outcomes_free++;
        if (sch_bfs_mov_path_found && !table_churn && read_error_pct == 0 &&
            length != item.length)
          dv_error($sformatf("context %0d: path of %0d, shortest is %0d", ctx, length, item.length));
      end
    endcase
    if (!sch_bfs_mov_path_found) return;

    // The path follows the table from a starting bucket to a free slot
    begin
      bit [29:0] bucket[9];
      bit [2:0] slot[9];
      for (int entry = 0; entry <= 8; entry++) begin
        bucket[entry] = sch_bfs_mov_path_bucket[30*entry+:30];
        slot[entry] = sch_bfs_mov_path_slot[3*entry+:3];
      end
      if (bucket[0] != item.bucket1 && bucket[0] != item.bucket2)
        dv_error($sformatf("context %0d: path starts at bucket 0x%0h", ctx, bucket[0]));
      for (int entry = 0; entry < length && !table_churn; entry++) begin
        if (!slot_full(bucket[entry], slot[entry]) ||
            slot_other(bucket[entry], slot[entry]) != bucket[entry+1])
          dv_error($sformatf("context %0d: step %0d from bucket 0x%0h slot %0d does not reach 0x%0h",
                             ctx, entry, bucket[entry], slot[entry], bucket[entry+1]));
      end
      if (int'(slot[length]) >= slots_per_bucket() ||
          (!table_churn && slot_full(bucket[length], slot[length])))
        dv_error($sformatf("context %0d: path ends at full slot %0d of bucket 0x%0h",
                           ctx, slot[length], bucket[length]));
      for (int entry = 0; entry <= length; entry++)
        for (int later = entry + 1; later <= length; later++)
          if (bucket[entry] == bucket[later])
            dv_error($sformatf("context %0d: path holds bucket 0x%0h twice", ctx, bucket[entry]));
    end
  endtask

  // Request side. The handshake seen at the last edge frees the request register.
  logic sch_bfs_ctx_req_ready_q;
  always @(posedge clk) sch_bfs_ctx_req_ready_q <= sch_bfs_ctx_req_ready && sch_ctx_bfs_req_valid;

  task automatic pick_full_bucket(output bit [29:0] bucket);
    do bucket = confine(30'($urandom()) & bucket_mask()); while (bucket_has_free(bucket));
  endtask

  task automatic run_searches(string name, bit pointer, int log2, int sets, bit churn, int errors,
                              int load, int count,
                              int kick_min, int kick_max, int budget_min, int budget_max);
    int sent = 0;
    int errors_before = error_count;
    longint start_cycle = cycle;
    $display("test %s: start (%s table of 2^%0d buckets, load %0d per mille, %0d searches)",
             name, pointer ? "pointer" : "inline", log2, load, count);
    table_pointer = pointer;
    table_log2 = log2;
    table_load = load;
    table_sets = sets;
    table_churn = churn;
    read_error_pct = errors;
    errors_sent = 0;
    errors_logged = 0;
    table_seed = {$urandom(), $urandom()};
    table_base = 42'h1234 << log2;
    paths_found = 0;
    paths_none = 0;
    outcomes_free = 0;
    finished = 0;
    revisits = 0;
    index_full = 0;
    budget_drops = 0;
    refused = 0;

    while (finished < count) begin
      @(negedge clk);
      if (sch_ctx_bfs_req_valid && sch_bfs_ctx_req_ready_q) begin
        sch_ctx_bfs_req_valid = 1'b0;
      end
      if (!sch_ctx_bfs_req_valid && sent < count && live.size() < 32 &&
          $urandom_range(0, 3) != 0) begin
        search_item_t item;
        int ctx;
        do ctx = $urandom_range(0, 127); while (live.exists(ctx));
        pick_full_bucket(item.bucket1);
        do pick_full_bucket(item.bucket2); while (item.bucket2 == item.bucket1);
        item.kick = 4'($urandom_range(kick_min, kick_max));
        item.budget = 9'($urandom_range(budget_min, budget_max));
        predict(item);
        live[ctx] = item;
        sent++;
        sch_ctx_bfs_req_valid = 1'b1;
        sch_ctx_bfs_req_ctx = 7'(ctx);
        sch_ctx_bfs_req_table = 6'(sent);
        sch_ctx_bfs_req_mode = pointer;
        sch_ctx_bfs_req_log2 = 5'(log2);
        sch_ctx_bfs_req_base = table_base;
        sch_ctx_bfs_req_seed1 = $urandom();
        sch_ctx_bfs_req_seed2 = $urandom();
        sch_ctx_bfs_req_kick = item.kick;
        sch_ctx_bfs_req_budget = item.budget;
        sch_ctx_bfs_req_bucket1 = item.bucket1;
        sch_ctx_bfs_req_bucket2 = item.bucket2;
        sch_ctx_bfs_req_new = {$urandom(), $urandom(), $urandom(), $urandom()};
        sch_ctx_bfs_req_keytag = 16'($urandom());
        if (sent % 100 == 0) $display("  %0d searches sent, %0d finished", sent, finished);
      end
      if (cycle - start_cycle > TIMEOUT_CYCLES) begin
        dv_error($sformatf("test %s: %0d of %0d searches unfinished after %0d cycles", name,
                           count - finished, count, TIMEOUT_CYCLES));
        break;
      end
    end
    @(negedge clk);
    sch_ctx_bfs_req_valid = 1'b0;

    // Every failed read is logged once
    repeat (4) @(negedge clk);
    if (errors_logged != errors_sent)
      dv_error($sformatf("test %s: %0d failed reads, %0d error records", name, errors_sent,
                         errors_logged));

    $display("  paths expected %0d, none expected %0d, free %0d", paths_found, paths_none,
             outcomes_free);
    $display("  revisits skipped %0d, reads with a full index set %0d, budget drops %0d, paths refused %0d",
             revisits, index_full, budget_drops, refused);
    $display("  failed reads %0d, error records %0d", errors_sent, errors_logged);
    if (error_count == errors_before) begin
      passed++;
      $display("test %s: pass", name);
    end else begin
      failed++;
      $display("test %s: fail", name);
    end
  endtask

  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "all";
    fau_ready_pct = 90;
    path_ready_pct = 70;
    hash_ready_pct = 85;
    sch_ctx_bfs_req_valid = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    if (test == "all" || test == "small") begin
      run_searches("small", 1'b0, 6, 0, 1'b0, 0, 880, 400, 8, 8, 256, 256);
      run_searches("small_pointer", 1'b1, 5, 0, 1'b0, 0, 930, 300, 8, 8, 256, 256);
    end
    if (test == "all" || test == "budget") run_searches("budget", 1'b0, 20, 0, 1'b0, 0, 985, 300, 8, 8, 16, 40);
    if (test == "all" || test == "kick") run_searches("kick", 1'b0, 12, 0, 1'b0, 0, 930, 300, 1, 3, 16, 256);
    if (test == "all" || test == "errors")
      run_searches("errors", 1'b0, 12, 0, 1'b0, 5, 930, 300, 8, 8, 16, 256);
    if (test == "all" || test == "large") run_searches("large", 1'b1, 20, 0, 1'b0, 0, 985, 200, 8, 8, 256, 256);
    if (test == "all" || test == "sets") begin
      run_searches("sets", 1'b0, 11, 2, 1'b0, 0, 900, 300, 8, 8, 256, 256);
      run_searches("one_set", 1'b0, 11, 1, 1'b0, 0, 900, 300, 8, 8, 256, 256);
      run_searches("churn", 1'b0, 11, 1, 1'b1, 0, 985, 600, 8, 8, 256, 256);
    end

    dv_summary(passed, failed);
    $finish;
  end

endmodule
