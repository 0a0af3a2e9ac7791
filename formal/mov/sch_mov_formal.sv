// sch_mov proof harness
module sch_mov_formal (
    input wire clk,

    // Free inputs, the tracked slot held constant below
    input wire [127:0] key_slot,
    input wire         path_valid,
    input wire [  6:0] path_ctx,
    input wire [127:0] path_new,
    input wire         path_found,
    input wire [  3:0] path_length,
    input wire [269:0] path_bucket,
    input wire [ 26:0] path_slot,
    input wire         fau_req_ready_in,
    input wire         fau_rsp_go,
    input wire [  1:0] fau_rsp_fault,
    input wire         fau_rsp_lost,
    input wire         hash_req_ready_in,
    input wire         hash_rsp_go,
    input wire         lock_req_ready,
    input wire         lock_rsp_valid,
    input wire [  2:0] lock_rsp_mslot,
    input wire         lock_rsp_granted,
    input wire         done_ready,
    input wire         wr_ready_in,
    input wire         wr_rsp_go,
    input wire         wr_rsp_fail,
    input wire         host_write,
    input wire [  1:0] host_bucket,
    input wire [  1:0] host_slot,
    input wire [127:0] host_data
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_regs.vh"
  `include "sch_mov_defs.vh"

  // Four inline buckets of four slots at line addresses 0 to 3
  localparam integer BUCKETS = 4;
  localparam integer SLOTS = 4;
  localparam integer CELLS = BUCKETS * SLOTS;
  localparam integer MAX_LENGTH = 3;
  localparam integer MAX_PATHS = 2;
  localparam [41:0] LOG_BASE = 42'h100;


  // Abstract cuckoo hash of an inline key: bucket pair from the low key bits
  function [1:0] primary_of;
    input [63:0] key;
    begin
      primary_of = key[1:0];
    end
  endfunction

  function [1:0] alternate_of;
    input [63:0] key;
    begin
      alternate_of = (key[3:2] == key[1:0]) ? (key[1:0] ^ 2'd1) : key[3:2];
    end
  endfunction

  function [29:0] other_of;
    input [63:0] key;
    input [29:0] bucket;
    begin
      if (bucket == {28'd0, primary_of(key)}) begin
        other_of = {28'd0, alternate_of(key)};
      end else begin
        other_of = {28'd0, primary_of(key)};
      end
    end
  endfunction

  // Reset in the first two cycles only
  reg [1:0] start;
  wire      first = !start[1];
  wire      rst_n = start[1];
  initial start = 2'b00;

  always @(posedge clk) begin
    start <= {start[0], 1'b1};
  end

  // Abstract memory, free at the start
  reg  [127:0] table_slot[0:CELLS-1];
  wire [ 63:0] key = key_slot[63:0];

  // Design ports
  wire         path_ready;
  wire         fau_req_valid;
  wire         fau_req_ready;
  wire [  2:0] fau_req_op;
  wire [  7:0] fau_req_tag;
  wire [  5:0] fau_req_table;
  wire [ 41:0] fau_req_line0;
  wire [ 41:0] fau_req_line1;
  wire [  2:0] fau_req_slot0;
  wire [  2:0] fau_req_slot1;
  wire         fau_req_wide;
  wire [127:0] fau_req_cmp;
  wire [127:0] fau_req_new;
  reg          fau_rsp_valid;
  wire         fau_rsp_ready;
  reg  [  7:0] fau_rsp_tag;
  reg  [  2:0] fau_rsp_status;
  reg          fau_rsp_applied;
  reg  [511:0] fau_rsp_data;
  wire         hash_req_valid;
  wire         hash_req_ready;
  wire [  7:0] hash_req_tag;
  wire         hash_req_mode;
  wire [  4:0] hash_req_log2;
  wire [ 31:0] hash_req_seed1;
  wire [ 31:0] hash_req_seed2;
  wire [ 29:0] hash_req_bucket;
  wire [511:0] hash_req_line;
  wire         hash_rsp_valid;
  wire         hash_rsp_ready;
  wire [239:0] hash_rsp_other;
  wire         lock_req_valid;
  wire [  2:0] lock_req_mslot;
  wire [  5:0] lock_req_table;
  wire [ 29:0] lock_req_bucket;
  wire [ 15:0] lock_req_tag;
  wire         unlock_valid;
  wire [  2:0] unlock_mslot;
  wire         done_valid;
  wire [  6:0] done_ctx;
  wire [  2:0] done_status;
  wire [  3:0] done_kicks;
  wire         repair_ready;
  wire         repair_done_valid;
  wire [  5:0] repair_done_table;
  wire         rd_valid;
  wire [ 41:0] rd_addr;
  wire [  7:0] rd_tag;
  wire         rdrsp_ready;
  wire         wr_valid;
  wire         wr_ready;
  wire [ 41:0] wr_addr;
  wire [511:0] wr_data;
  wire [ 63:0] wr_strb;
  wire [  7:0] wr_tag;
  wire         wrrsp_valid;
  wire         wrrsp_ready;
  wire         err_valid;
  wire [  7:0] err_code;
  wire [ 47:0] err_info;

  // Pending requests of the abstract units
  reg          fau_pend;
  reg  [  2:0] fau_op;
  reg  [  7:0] fau_tag;
  reg  [  3:0] fau_src;
  reg  [  3:0] fau_dst;
  reg  [127:0] fau_cmp;
  reg  [127:0] fau_new;
  reg          hash_pend;
  reg  [  7:0] hash_tag;
  reg  [511:0] hash_line;
  reg  [ 29:0] hash_bucket;
  reg          wr_pend;
  reg  [  7:0] wr_tag_held;
  reg  [  7:0] lock_pend;
  reg  [  2:0] paths;

  assign fau_req_ready  = fau_req_ready_in && !fau_pend;
  assign hash_req_ready = hash_req_ready_in && !hash_pend;
  assign wr_ready       = wr_ready_in && !wr_pend;
  assign hash_rsp_valid = hash_pend && hash_rsp_go;
  assign wrrsp_valid    = wr_pend && wr_rsp_go;

  sch_mov dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .sch_bfs_mov_path_valid       (path_valid),
      .sch_mov_bfs_path_ready       (path_ready),
      .sch_bfs_mov_path_ctx         (path_ctx),
      .sch_bfs_mov_path_table       (6'd5),
      .sch_bfs_mov_path_mode        (SCH_MODE_INLINE),
      .sch_bfs_mov_path_log2        (5'd2),
      .sch_bfs_mov_path_base        (42'd0),
      .sch_bfs_mov_path_seed1       (32'd1),
      .sch_bfs_mov_path_seed2       (32'd2),
      .sch_bfs_mov_path_kick        (4'd8),
      .sch_bfs_mov_path_budget      (9'd256),
      .sch_bfs_mov_path_bucket1     (30'd0),
      .sch_bfs_mov_path_bucket2     (30'd0),
      .sch_bfs_mov_path_new         (path_new),
      .sch_bfs_mov_path_keytag      (16'd0),
      .sch_bfs_mov_path_found       (path_found),
      .sch_bfs_mov_path_length      (path_length),
      .sch_bfs_mov_path_bucket      (path_bucket),
      .sch_bfs_mov_path_slot        (path_slot),
      .sch_mov_fau_req_valid        (fau_req_valid),
      .sch_fau_mov_req_ready        (fau_req_ready),
      .sch_mov_fau_req_op           (fau_req_op),
      .sch_mov_fau_req_tag          (fau_req_tag),
      .sch_mov_fau_req_table        (fau_req_table),
      .sch_mov_fau_req_line0        (fau_req_line0),
      .sch_mov_fau_req_line1        (fau_req_line1),
      .sch_mov_fau_req_slot0        (fau_req_slot0),
      .sch_mov_fau_req_slot1        (fau_req_slot1),
      .sch_mov_fau_req_wide         (fau_req_wide),
      .sch_mov_fau_req_cmp          (fau_req_cmp),
      .sch_mov_fau_req_new          (fau_req_new),
      .sch_fau_mov_rsp_valid        (fau_rsp_valid),
      .sch_mov_fau_rsp_ready        (fau_rsp_ready),
      .sch_fau_mov_rsp_tag          (fau_rsp_tag),
      .sch_fau_mov_rsp_status       (fau_rsp_status),
      .sch_fau_mov_rsp_applied      (fau_rsp_applied),
      .sch_fau_mov_rsp_last         (1'b1),
      .sch_fau_mov_rsp_data         (fau_rsp_data),
      .sch_mov_hash_req_valid       (hash_req_valid),
      .sch_hash_mov_req_ready       (hash_req_ready),
      .sch_mov_hash_req_tag         (hash_req_tag),
      .sch_mov_hash_req_mode        (hash_req_mode),
      .sch_mov_hash_req_log2        (hash_req_log2),
      .sch_mov_hash_req_seed1       (hash_req_seed1),
      .sch_mov_hash_req_seed2       (hash_req_seed2),
      .sch_mov_hash_req_bucket      (hash_req_bucket),
      .sch_mov_hash_req_line        (hash_req_line),
      .sch_hash_mov_rsp_valid       (hash_rsp_valid),
      .sch_mov_hash_rsp_ready       (hash_rsp_ready),
      .sch_hash_rsp_tag             (hash_tag),
      .sch_hash_rsp_other           (hash_rsp_other),
      .sch_hash_rsp_slot_tag        (128'd0),
      .sch_mov_ctx_lock_valid       (lock_req_valid),
      .sch_ctx_mov_lock_ready       (lock_req_ready),
      .sch_mov_ctx_lock_mslot       (lock_req_mslot),
      .sch_mov_ctx_lock_table       (lock_req_table),
      .sch_mov_ctx_lock_bucket      (lock_req_bucket),
      .sch_mov_ctx_lock_tag         (lock_req_tag),
      .sch_ctx_mov_lock_valid       (lock_rsp_valid),
      .sch_ctx_mov_lock_mslot       (lock_rsp_mslot),
      .sch_ctx_mov_lock_granted     (lock_rsp_granted),
      .sch_mov_ctx_unlock_valid     (unlock_valid),
      .sch_mov_ctx_unlock_mslot     (unlock_mslot),
      .sch_mov_ctx_done_valid       (done_valid),
      .sch_ctx_mov_done_ready       (done_ready),
      .sch_mov_ctx_done_ctx         (done_ctx),
      .sch_mov_ctx_done_status      (done_status),
      .sch_mov_ctx_done_kicks       (done_kicks),
      .sch_ctx_mov_repair_valid     (1'b0),
      .sch_mov_ctx_repair_ready     (repair_ready),
      .sch_ctx_mov_repair_table     (6'd0),
      .sch_ctx_mov_repair_mode      (1'b0),
      .sch_ctx_mov_repair_base      (42'd0),
      .sch_mov_ctx_repair_done_valid(repair_done_valid),
      .sch_mov_ctx_repair_done_table(repair_done_table),
      .sch_mov_mem_rd_valid         (rd_valid),
      .sch_mem_mov_rd_ready         (1'b0),
      .sch_mov_mem_rd_addr          (rd_addr),
      .sch_mov_mem_rd_tag           (rd_tag),
      .sch_mem_mov_rdrsp_valid      (1'b0),
      .sch_mov_mem_rdrsp_ready      (rdrsp_ready),
      .sch_mem_mov_rdrsp_tag        (8'd0),
      .sch_mem_mov_rdrsp_data       (512'd0),
      .sch_mem_mov_rdrsp_err        (2'd0),
      .sch_mov_mem_wr_valid         (wr_valid),
      .sch_mem_mov_wr_ready         (wr_ready),
      .sch_mov_mem_wr_addr          (wr_addr),
      .sch_mov_mem_wr_data          (wr_data),
      .sch_mov_mem_wr_strb          (wr_strb),
      .sch_mov_mem_wr_tag           (wr_tag),
      .sch_mem_mov_wrrsp_valid      (wrrsp_valid),
      .sch_mov_mem_wrrsp_ready      (wrrsp_ready),
      .sch_mem_mov_wrrsp_tag        (wr_tag_held),
      .sch_mem_mov_wrrsp_err        (wr_rsp_fail ? SCH_MEM_SLVERR : SCH_MEM_OK),
      .sch_reg_mov_logbase          (LOG_BASE),
      .sch_mov_reg_err_valid        (err_valid),
      .sch_mov_reg_err_code         (err_code),
      .sch_mov_reg_err_info         (err_info)
  );

  // Answer a request as one atomic step, with a memory error free to occur
  wire         fau_fire = fau_req_valid && fau_req_ready;
  wire         rsp_fire = fau_pend && fau_rsp_go && fau_rsp_ready;
  wire [127:0] src_content = table_slot[fau_src];
  wire [127:0] dst_content = table_slot[fau_dst];
  reg          write_src;
  reg  [127:0] src_next;
  reg          write_dst;
  reg  [127:0] dst_next;

  always @(*) begin
    fau_rsp_valid   = rsp_fire;
    fau_rsp_tag     = fau_tag;
    fau_rsp_status  = SCH_FST_OK;
    fau_rsp_applied = 1'b0;
    fau_rsp_data    = 512'd0;
    write_src       = 1'b0;
    src_next        = src_content;
    write_dst       = 1'b0;
    dst_next        = dst_content;
    if (fau_rsp_fault == 2'd1) begin
      fau_rsp_status = SCH_FST_MEM_ERROR;
      fau_rsp_data[SCH_MOVE_RSP_LOST_BIT] = fau_rsp_lost && (fau_op == SCH_EOP_MOVE);
    end else if (fau_rsp_fault == 2'd2) begin
      fau_rsp_status = SCH_FST_POISONED;
    end else begin
      case (fau_op)
        SCH_EOP_RD1: begin
          for (int n = 0; n < SLOTS; n = n + 1) begin
            fau_rsp_data[128*n+:128] = table_slot[{fau_src[3:2], n[1:0]}];
          end
        end
        SCH_EOP_CAS: begin
          fau_rsp_data[127:0] = src_content;
          if (src_content == fau_cmp) begin
            fau_rsp_applied = 1'b1;
            write_src = 1'b1;
            src_next = fau_new;
          end else begin
            fau_rsp_status = SCH_FST_CMP_FAIL;
          end
        end
        default: begin
          if ((src_content == fau_cmp) && (dst_content[63:0] == 64'd0) && (fau_src != fau_dst)) begin
            fau_rsp_applied = 1'b1;
            write_dst = 1'b1;
            dst_next = src_content;
            write_src = 1'b1;
            src_next = 128'd0;
          end else begin
            fau_rsp_status = SCH_FST_CMP_FAIL;
          end
        end
      endcase
    end
  end

  // Hash every slot position of the request line
  genvar position;
  generate
    for (position = 0; position < SLOTS; position = position + 1) begin : g_hash
      wire [63:0] slot_key = hash_line[128*position+:64];
      assign hash_rsp_other[30*position+:30] = other_of(slot_key, hash_bucket);
    end
  endgenerate

  assign hash_rsp_other[239:30*SLOTS] = {(240 - 30 * SLOTS) {1'b0}};

  // Track the abstract units
  always @(posedge clk) begin
    if (!rst_n) begin
      fau_pend  <= 1'b0;
      hash_pend <= 1'b0;
      wr_pend   <= 1'b0;
      lock_pend <= 8'd0;
      paths     <= 3'd0;
    end else begin
      if (fau_fire) begin
        fau_pend <= 1'b1;
        fau_op   <= fau_req_op;
        fau_tag  <= fau_req_tag;
        fau_src  <= {fau_req_line0[1:0], fau_req_slot0[1:0]};
        fau_dst  <= {fau_req_line1[1:0], fau_req_slot1[1:0]};
        fau_cmp  <= fau_req_cmp;
        fau_new  <= fau_req_new;
      end else if (rsp_fire) begin
        fau_pend <= 1'b0;
      end
      if (hash_req_valid && hash_req_ready) begin
        hash_pend   <= 1'b1;
        hash_tag    <= hash_req_tag;
        hash_line   <= hash_req_line;
        hash_bucket <= hash_req_bucket;
      end else if (hash_rsp_valid && hash_rsp_ready) begin
        hash_pend <= 1'b0;
      end
      if (wr_valid && wr_ready) begin
        wr_pend     <= 1'b1;
        wr_tag_held <= wr_tag;
      end else if (wrrsp_valid && wrrsp_ready) begin
        wr_pend <= 1'b0;
      end
      lock_pend <= (lock_pend | ((lock_req_valid && lock_req_ready) ? (8'd1 << lock_req_mslot) : 8'd0)) &
          ~(lock_rsp_valid ? (8'd1 << lock_rsp_mslot) : 8'd0);
      paths <= paths + {2'd0, path_valid && path_ready} - {2'd0, done_valid && done_ready};
    end
  end

  // Update the abstract memory
  always @(posedge clk) begin
    if (rsp_fire && write_dst) begin
      table_slot[fau_dst] <= dst_next;
    end
    if (rsp_fire && write_src) begin
      table_slot[fau_src] <= src_next;
    end
    if (host_write) begin
      table_slot[{host_bucket, host_slot}] <= host_data;
    end
  end

  // Count the slots that hold the tracked key
  reg [4:0] copies;
  reg       misplaced;
  reg       altered;

  always @(*) begin
    copies = 5'd0;
    misplaced = 1'b0;
    altered = 1'b0;
    for (int c = 0; c < CELLS; c = c + 1) begin
      if (table_slot[c][63:0] == key) begin
        copies = copies + 5'd1;
        if ((c[3:2] != primary_of(key)) && (c[3:2] != alternate_of(key))) begin
          misplaced = 1'b1;
        end
        if (table_slot[c] != key_slot) begin
          altered = 1'b1;
        end
      end
    end
  end

  // Environment
  reg [127:0] key_slot_last;

  always @(posedge clk) begin
    key_slot_last <= key_slot;
    if (!first) begin
      assume (key_slot == key_slot_last);
    end
  end

  // Keep slot contents to key bits 7:0 and value bits 71:64, which is enough
  // to tell every key and value apart and keeps the solver fast
  localparam [127:0] NARROW = {56'd0, 8'hff, 56'd0, 8'hff};

  always @(*) begin
    assume (key != 64'd0);
    assume ((key_slot & ~NARROW) == 128'd0);
    if (first) begin
      assume (copies == 5'd1 && !misplaced && !altered);
      assume (!host_write);
      for (int c = 0; c < CELLS; c = c + 1) begin
        assume ((table_slot[c] & ~NARROW) == 128'd0);
      end
    end

    // Paths name four buckets and four slots, and never insert the tracked key
    if (path_valid) begin
      assume (path_length <= MAX_LENGTH);
      assume (paths < MAX_PATHS || path_ready == 1'b0);
      assume (path_new[63:0] != key && path_new[63:0] != 64'd0);
      assume ((path_new & ~NARROW) == 128'd0);
      for (int n = 0; n < 9; n = n + 1) begin
        if (n <= MAX_LENGTH) begin
          assume (path_bucket[30*n+:30] < BUCKETS);
          assume (path_slot[3*n+:3] < SLOTS);
        end else begin
          assume (path_bucket[30*n+:30] == 30'd0);
          assume (path_slot[3*n+:3] == 3'd0);
        end
      end
    end

    // Other writers leave the tracked key alone and keep off a line being answered
    if (host_write) begin
      assume (host_data[63:0] != key);
      assume ((host_data & ~NARROW) == 128'd0);
      assume (table_slot[{host_bucket, host_slot}][63:0] != key);
      assume (!rsp_fire);
    end

    if (lock_rsp_valid) begin
      assume (lock_pend[lock_rsp_mslot]);
    end

`ifdef QUICK_PATH
    // Let every neighbour answer at once and without a fault, so the cover
    // task reaches a whole path in few solver steps
    assume (fau_req_ready_in && hash_req_ready_in && lock_req_ready && wr_ready_in);
    assume (fau_rsp_go && hash_rsp_go && wr_rsp_go && done_ready);
    assume (fau_rsp_fault == 2'd0 && !wr_rsp_fail && !host_write);
    assume (lock_rsp_valid == (lock_pend != 8'd0) && lock_rsp_granted);
    if (path_valid) begin
      assume (path_found && path_length <= 4'd1);
    end
`endif
  end

  // Hold the path while it waits
  reg          path_stall;
  reg  [438:0] path_last;

  always @(posedge clk) begin
    path_stall <= rst_n && path_valid && !path_ready;
    path_last  <= {path_ctx, path_new, path_found, path_length, path_bucket, path_slot};
  end

  always @(*) begin
    if (rst_n && path_stall) begin
      assume (path_valid && {path_ctx, path_new, path_found, path_length, path_bucket,
                             path_slot} == path_last);
    end
  end

  // Requests stay inside the four buckets of the table
  always @(posedge clk) begin
    if (rst_n && fau_req_valid) begin
      assert (fau_req_op == SCH_EOP_RD1 || fau_req_op == SCH_EOP_CAS ||
              fau_req_op == SCH_EOP_MOVE);
      assert (fau_req_wide);
      assert (fau_req_line0 < BUCKETS && fau_req_slot0 < SLOTS);
      assert (fau_req_op != SCH_EOP_MOVE || (fau_req_line1 < BUCKETS && fau_req_slot1 < SLOTS));
    end
  end

  // The tracked key is never absent, stays in its buckets and rests in one slot
  always @(posedge clk) begin
    if (rst_n) begin
      assert (copies != 5'd0);
      assert (!misplaced);
      assert (!altered);
      if (!fau_pend) begin
        assert (copies == 5'd1);
      end
    end
  end

  // Induction helpers. The abstract engine applies a move in one step, so the
  // key is never in two slots, and every request that could write the tracked
  // key is checked from the path slot that builds it to the engine that
  // applies it.
  function automatic is_pair_move;
    input [63:0] tracked;
    input [2:0] op;
    input [127:0] cmp;
    input [41:0] line0;
    input [41:0] line1;
    begin
      is_pair_move = (op != SCH_EOP_MOVE) || (cmp[63:0] != tracked) ||
          (line1 == {12'd0, other_of(tracked, line0[29:0])});
    end
  endfunction

  function automatic is_safe_cas;
    input [63:0] tracked;
    input [2:0] op;
    input [127:0] cmp;
    input [127:0] new_content;
    begin
      is_safe_cas = (op != SCH_EOP_CAS) ||
          ((cmp == 128'd0) && (new_content[63:0] != tracked) && ((new_content & ~NARROW) == 128'd0));
    end
  endfunction

  always @(posedge clk) begin
    assert (start != 2'b10);
    if (rst_n) begin
      assert (copies <= 5'd1);
      assert (dut.u_repair.state == SCH_MOV_R_IDLE);
      if (fau_req_valid) begin
        assert (!fau_req_tag[SCH_MOV_TAG_REPAIR_BIT]);
        assert (is_pair_move(key, fau_req_op, fau_req_cmp, fau_req_line0, fau_req_line1));
        assert (is_safe_cas(key, fau_req_op, fau_req_cmp, fau_req_new));
      end
      if (fau_pend) begin
        assert (fau_op == SCH_EOP_RD1 || fau_op == SCH_EOP_CAS || fau_op == SCH_EOP_MOVE);
        assert (is_pair_move(key, fau_op, fau_cmp, {40'd0, fau_src[3:2]}, {40'd0, fau_dst[3:2]}));
        assert (is_safe_cas(key, fau_op, fau_cmp, fau_new));
      end
      if (hash_req_valid) begin
        assert (hash_req_tag[7:SCH_MOV_SLOT_W] == 0);
      end
      if (hash_pend) begin
        assert (hash_tag[7:SCH_MOV_SLOT_W] == 0);
      end
      if (hash_req_valid && hash_pend) begin
        assert (hash_req_tag != hash_tag);
      end
    end
  end

  genvar path;
  generate
    for (path = 0; path < SCH_MOV_SLOTS; path = path + 1) begin : g_path
      wire [  3:0] state = dut.g_slot[path].u_slot.state;
      wire [  3:0] remaining = dut.g_slot[path].u_slot.remaining;
      wire [ 29:0] src_bucket = dut.g_slot[path].u_slot.src_bucket;
      wire [  2:0] src_slot = dut.g_slot[path].u_slot.src_slot;
      wire [ 29:0] dst_bucket = dut.g_slot[path].u_slot.dst_bucket;
      wire [  2:0] dst_slot = dut.g_slot[path].u_slot.dst_slot;
      wire [127:0] victim = dut.g_slot[path].u_slot.victim;
      wire [127:0] new_content = dut.g_slot[path].u_slot.new_content;
      wire [269:0] node_bucket = dut.g_slot[path].u_slot.node_bucket;
      wire [ 26:0] node_slot = dut.g_slot[path].u_slot.node_slot;
      wire [ 41:0] base = dut.g_slot[path].u_slot.base;
      wire         mode = dut.g_slot[path].u_slot.mode;
      wire         checked = (state == SCH_MOV_S_LOCK) || (state == SCH_MOV_S_LOCK_WAIT) ||
          (state == SCH_MOV_S_OP);

      always @(posedge clk) begin
        if (rst_n && state != SCH_MOV_S_IDLE) begin
          assert (base == 42'd0 && mode == SCH_MODE_INLINE);
          assert (src_bucket < BUCKETS && src_slot < SLOTS);
          assert (dst_bucket < BUCKETS && dst_slot < SLOTS);
          for (int n = 0; n < SCH_MOV_NODES; n = n + 1) begin
            assert (node_bucket[30*n+:30] < BUCKETS && node_slot[3*n+:3] < SLOTS);
          end
          assert (new_content[63:0] != key && (new_content & ~NARROW) == 128'd0);
          if (checked && remaining != 4'd0) begin
            assert (is_pair_move(key, SCH_EOP_MOVE, victim, {12'd0, src_bucket}, {12'd0, dst_bucket}));
          end
        end
        if (rst_n && hash_req_valid && hash_req_tag[3:0] == path) begin
          assert (state == SCH_MOV_S_HASH_WAIT && hash_req_bucket == src_bucket);
          assert (hash_req_line[128*src_slot[1:0]+:64] == victim[63:0]);
        end
        if (rst_n && hash_pend && hash_tag[3:0] == path) begin
          assert (state == SCH_MOV_S_HASH_WAIT && hash_bucket == src_bucket);
          assert (hash_line[128*src_slot[1:0]+:64] == victim[63:0]);
        end
      end
    end
  endgenerate

  // Answer a path taken while both slots are parked, two cycles on when the
  // result port is free, and take no path into a slot that is not idle
  wire       all_parked = &dut.slot_parked;
  wire       done_free = !done_valid || done_ready;
  reg        bypass_taken;
  reg        bypass_due;
  reg  [6:0] bypass_ctx;
  reg  [6:0] bypass_due_ctx;
  reg  [2:0] bypass_status;
  reg  [2:0] bypass_due_status;

  always @(posedge clk) begin
    if (!rst_n) begin
      bypass_taken <= 1'b0;
      bypass_due   <= 1'b0;
    end else begin
      bypass_taken <= path_valid && path_ready && all_parked;
      bypass_due   <= bypass_taken && done_free;
    end
    bypass_ctx <= path_ctx;
    bypass_status <= path_found ? SCH_MOV_MEM_ERROR : SCH_MOV_NO_PATH;
    bypass_due_ctx <= bypass_ctx;
    bypass_due_status <= bypass_status;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (path_ready && dut.slot_idle == 0) begin
        assert (all_parked && !dut.sch_mov_bypass_valid);
      end
      if (path_valid && path_ready && all_parked) begin
        assert (dut.start == 0);
      end
      if (bypass_taken) begin
        assert (dut.sch_mov_bypass_valid && dut.sch_mov_bypass_ctx == bypass_ctx &&
                dut.sch_mov_bypass_status == bypass_status);
      end
      if (bypass_due) begin
        assert (done_valid && done_ctx == bypass_due_ctx && done_status == bypass_due_status &&
                done_kicks == 4'd0);
      end
    end
  end

  // Reach a move of the tracked key and a finished path
  always @(posedge clk) begin
    if (rst_n) begin
      cover (rsp_fire && fau_op == SCH_EOP_MOVE && write_dst && src_content[63:0] == key);
      cover (done_valid && done_ready && done_status == SCH_MOV_DONE);
    end
  end

endmodule
