// Mover path slot
module sch_mov_slot (
    clk,
    rst_n,
    start,
    path_found,
    path_length,
    path_ctx,
    path_table,
    path_mode,
    path_log2,
    path_base,
    path_seed1,
    path_seed2,
    path_new,
    path_bucket,
    path_slot,
    wr_grant,
    fau_grant,
    hash_grant,
    lock_grant,
    done_grant,
    wrack_valid,
    wrack_turn,
    wrack_err,
    fau_rsp_valid,
    fau_rsp_status,
    fau_rsp_victim,
    fau_rsp_lost,
    repair_done,
    repair_table,
    hash_rsp_valid,
    hash_rsp_other,
    hash_rsp_slot_tag,
    lock_rsp_valid,
    lock_rsp_granted,
    idle,
    parked,
    want_wr,
    want_fau,
    want_hash,
    want_lock,
    want_done,
    unlock,
    holding_lock,
    logged_ack,
    wr_turn,
    wr_data,
    fau_op,
    fau_table,
    fau_line0,
    fau_line1,
    fau_slot0,
    fau_slot1,
    fau_wide,
    fau_cmp,
    fau_new,
    hash_mode,
    hash_log2,
    hash_seed1,
    hash_seed2,
    hash_bucket,
    hash_line,
    lock_bucket,
    lock_tag,
    done_ctx,
    done_status,
    done_kicks,
    length_out
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_regs.vh"
  `include "sch_mov_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire start;
  input wire path_found;
  input wire [SCH_PATH_LENGTH_W-1:0] path_length;
  input wire [SCH_CTX_W-1:0] path_ctx;
  input wire [SCH_TABLE_W-1:0] path_table;
  input wire path_mode;
  input wire [SCH_DESC_LOG2_W-1:0] path_log2;
  input wire [SCH_LINE_W-1:0] path_base;
  input wire [SCH_HASH_W-1:0] path_seed1;
  input wire [SCH_HASH_W-1:0] path_seed2;
  input wire [SCH_SLOTDATA_W-1:0] path_new;
  input wire [SCH_PATH_BUCKETS_W-1:0] path_bucket;
  input wire [SCH_PATH_SLOTS_W-1:0] path_slot;

  input wire wr_grant;
  input wire fau_grant;
  input wire hash_grant;
  input wire lock_grant;
  input wire done_grant;

  input wire wrack_valid;
  input wire wrack_turn;
  input wire [SCH_MEM_ERR_W-1:0] wrack_err;

  input wire fau_rsp_valid;
  input wire [SCH_FST_W-1:0] fau_rsp_status;
  input wire [SCH_SLOTDATA_W-1:0] fau_rsp_victim;
  input wire fau_rsp_lost;

  input wire repair_done;
  input wire [SCH_TABLE_W-1:0] repair_table;

  input wire hash_rsp_valid;
  input wire [SCH_HASH_OTHERS_W-1:0] hash_rsp_other;
  input wire [SCH_HASH_SLOT_TAGS_W-1:0] hash_rsp_slot_tag;

  input wire lock_rsp_valid;
  input wire lock_rsp_granted;

  output wire idle;
  output wire parked;
  output wire want_wr;
  output wire want_fau;
  output wire want_hash;
  output wire want_lock;
  output wire want_done;
  output wire unlock;
  output wire holding_lock;
  output wire logged_ack;

  output wire wr_turn;
  output reg [SCH_DATA_W-1:0] wr_data;

  output wire [SCH_EOP_W-1:0] fau_op;
  output wire [SCH_TABLE_W-1:0] fau_table;
  output wire [SCH_LINE_W-1:0] fau_line0;
  output wire [SCH_LINE_W-1:0] fau_line1;
  output wire [SCH_SLOT_IDX_W-1:0] fau_slot0;
  output wire [SCH_SLOT_IDX_W-1:0] fau_slot1;
  output wire fau_wide;
  output wire [SCH_SLOTDATA_W-1:0] fau_cmp;
  output wire [SCH_SLOTDATA_W-1:0] fau_new;

  output wire hash_mode;
  output wire [SCH_DESC_LOG2_W-1:0] hash_log2;
  output wire [SCH_HASH_W-1:0] hash_seed1;
  output wire [SCH_HASH_W-1:0] hash_seed2;
  output wire [SCH_BUCKET_W-1:0] hash_bucket;
  output reg [SCH_DATA_W-1:0] hash_line;

  output reg [SCH_BUCKET_W-1:0] lock_bucket;
  output reg [SCH_TAG_W-1:0] lock_tag;

  output wire [SCH_CTX_W-1:0] done_ctx;
  output wire [SCH_MOV_ST_W-1:0] done_status;
  output wire [SCH_DESC_KICK_W-1:0] done_kicks;
  output wire [SCH_MOV_LEN_W-1:0] length_out;

  reg [SCH_MOV_STATE_W-1:0] state;
  reg [SCH_MOV_LEN_W-1:0] length;
  reg [SCH_MOV_LEN_W-1:0] remaining;
  reg [SCH_MOV_LEN_W-1:0] kicks;
  reg [SCH_MOV_ST_W-1:0] status;
  reg logged;
  reg keep_log;
  reg lock_held;
  reg log_acked;
  reg turn;
  reg clear_owed;
  reg clear_turn;
  reg result_valid;
  reg [SCH_CTX_W-1:0] result_ctx;
  reg [SCH_MOV_ST_W-1:0] result_status;
  reg [SCH_MOV_LEN_W-1:0] result_kicks;

  reg [SCH_CTX_W-1:0] ctx;
  reg [SCH_TABLE_W-1:0] table_id;
  reg mode;
  reg [4:0] log2;
  reg [SCH_LINE_W-1:0] base;
  reg [SCH_HASH_W-1:0] seed1;
  reg [SCH_HASH_W-1:0] seed2;
  reg [SCH_SLOTDATA_W-1:0] new_content;
  reg [SCH_MOV_NODE_BUCKETS_W-1:0] node_bucket;
  reg [SCH_MOV_NODE_SLOTS_W-1:0] node_slot;
  reg [SCH_BUCKET_W-1:0] src_bucket;
  reg [SCH_SLOT_IDX_W-1:0] src_slot;
  reg [SCH_BUCKET_W-1:0] dst_bucket;
  reg [SCH_SLOT_IDX_W-1:0] dst_slot;
  reg [SCH_SLOTDATA_W-1:0] victim;

  wire inline_mode = (mode == SCH_MODE_INLINE);
  wire fau_rsp_ok = (fau_rsp_status == SCH_FST_OK);
  wire moving = (remaining != {SCH_MOV_LEN_W{1'b0}});

  // Map a failed engine response to a path result
  function automatic [SCH_MOV_ST_W-1:0] error_result;
    input [SCH_FST_W-1:0] fau_status;
    begin
      case (fau_status)
        SCH_FST_CMP_FAIL: error_result = SCH_MOV_ABANDONED;
        SCH_FST_POISONED: error_result = SCH_MOV_POISONED;
        default: error_result = SCH_MOV_MEM_ERROR;
      endcase
    end
  endfunction

  // Check the victim read back from its line
  wire victim_empty = inline_mode ? (fau_rsp_victim[63:0] == 64'd0) :
      (fau_rsp_victim[SCH_PTR_W-1:0] == {SCH_PTR_W{1'b0}});

  // Pick the victim's other bucket and tag from the hash result
  wire [SCH_BUCKET_W-1:0] other_bucket = hash_rsp_other[SCH_BUCKET_W*src_slot+:SCH_BUCKET_W];
  wire [SCH_TAG_W-1:0] other_tag = hash_rsp_slot_tag[SCH_TAG_W*src_slot+:SCH_TAG_W];
  wire other_matches = (other_bucket == dst_bucket);

  // Pad the node lists so that no index runs past them
  wire [SCH_MOV_PAD_BUCKETS_W-1:0] path_bucket_pad = {
    {(SCH_MOV_PAD_BUCKETS_W - SCH_MOV_NODE_BUCKETS_W) {1'b0}}, path_bucket
  };
  wire [SCH_MOV_PAD_SLOTS_W-1:0] path_slot_pad = {
    {(SCH_MOV_PAD_SLOTS_W - SCH_MOV_NODE_SLOTS_W) {1'b0}}, path_slot
  };
  wire [SCH_MOV_PAD_BUCKETS_W-1:0] node_bucket_pad = {
    {(SCH_MOV_PAD_BUCKETS_W - SCH_MOV_NODE_BUCKETS_W) {1'b0}}, node_bucket
  };
  wire [SCH_MOV_PAD_SLOTS_W-1:0] node_slot_pad = {
    {(SCH_MOV_PAD_SLOTS_W - SCH_MOV_NODE_SLOTS_W) {1'b0}}, node_slot
  };

  // Select the first step from the incoming path
  wire [SCH_MOV_LEN_W-1:0] start_src = (path_length == {SCH_MOV_LEN_W{1'b0}}) ?
      {SCH_MOV_LEN_W{1'b0}} : path_length - 1'b1;

  // Select the source of the step after the current one
  wire [SCH_MOV_LEN_W-1:0] next_src = remaining - 4'd2;

  // Tell the previous path's clear from this path's log write
  wire clear_ack = wrack_valid && clear_owed && (wrack_turn == clear_turn);
  wire path_ack = wrack_valid && !clear_ack;

  assign wr_turn = !turn;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn <= 1'b0;
      clear_owed <= 1'b0;
      clear_turn <= 1'b0;
    end else begin
      if (wr_grant) begin
        turn <= !turn;
      end

      // Free the slot once the clear is sent. The next path's log write goes to
      // the same line, which the memory unit keeps in order behind it.
      if ((state == SCH_MOV_S_END) && wr_grant) begin
        clear_owed <= 1'b1;
        clear_turn <= !turn;
      end else if (clear_ack) begin
        clear_owed <= 1'b0;
      end
    end
  end

  // Hold the result of a finished path until its log clear is acknowledged,
  // so that its command completes only after every write of the path
  wire finish = (state == SCH_MOV_S_END) && !result_valid && (!logged || wr_grant);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
    end else if (finish) begin
      result_valid <= 1'b1;
    end else if (done_grant) begin
      result_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (finish) begin
      result_ctx <= ctx;
      result_status <= status;
      result_kicks <= kicks;
    end
  end

  // Advance the path
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= SCH_MOV_S_IDLE;
      length <= {SCH_MOV_LEN_W{1'b0}};
      remaining <= {SCH_MOV_LEN_W{1'b0}};
      kicks <= {SCH_MOV_LEN_W{1'b0}};
      status <= SCH_MOV_DONE;
      logged <= 1'b0;
      keep_log <= 1'b0;
      lock_held <= 1'b0;
      log_acked <= 1'b0;
    end else begin
      case (state)
        SCH_MOV_S_IDLE: begin
          if (start) begin
            length <= path_length;
            remaining <= path_length;
            kicks <= {SCH_MOV_LEN_W{1'b0}};
            logged <= 1'b0;
            log_acked <= 1'b0;
            if (!path_found) begin
              status <= SCH_MOV_NO_PATH;
              state  <= SCH_MOV_S_END;
            end else if (path_length == {SCH_MOV_LEN_W{1'b0}}) begin
              state <= SCH_MOV_S_OP;
            end else begin
              state <= SCH_MOV_S_LOG;
            end
          end
        end

        SCH_MOV_S_LOG: begin
          if (wr_grant) begin
            logged <= 1'b1;
            state  <= SCH_MOV_S_LOG_WAIT;
          end
        end

        SCH_MOV_S_LOG_WAIT: begin
          if (path_ack) begin
            if (wrack_err == SCH_MEM_OK) begin
              log_acked <= 1'b1;
              state <= SCH_MOV_S_READ;
            end else begin
              status <= SCH_MOV_ABANDONED;
              state  <= SCH_MOV_S_END;
            end
          end
        end

        SCH_MOV_S_READ: begin
          if (fau_grant) begin
            state <= SCH_MOV_S_READ_WAIT;
          end
        end

        SCH_MOV_S_READ_WAIT: begin
          if (fau_rsp_valid) begin
            if (!fau_rsp_ok) begin
              status <= error_result(fau_rsp_status);
              state  <= SCH_MOV_S_END;
            end else if (victim_empty) begin
              status <= SCH_MOV_ABANDONED;
              state  <= SCH_MOV_S_END;
            end else begin
              state <= SCH_MOV_S_HASH;
            end
          end
        end

        SCH_MOV_S_HASH: begin
          if (hash_grant) begin
            state <= SCH_MOV_S_HASH_WAIT;
          end
        end

        SCH_MOV_S_HASH_WAIT: begin
          if (hash_rsp_valid) begin
            if (other_matches) begin
              state <= SCH_MOV_S_LOCK;
            end else begin
              status <= SCH_MOV_ABANDONED;
              state  <= SCH_MOV_S_END;
            end
          end
        end

        SCH_MOV_S_LOCK: begin
          if (lock_grant) begin
            state <= SCH_MOV_S_LOCK_WAIT;
          end
        end

        SCH_MOV_S_LOCK_WAIT: begin
          if (lock_rsp_valid) begin
            if (lock_rsp_granted) begin
              lock_held <= 1'b1;
              state <= SCH_MOV_S_OP;
            end else begin
              status <= SCH_MOV_ABANDONED;
              state  <= SCH_MOV_S_END;
            end
          end
        end

        SCH_MOV_S_OP: begin
          if (fau_grant) begin
            state <= SCH_MOV_S_OP_WAIT;
          end
        end

        // Leave the log line valid when a failed line of the step was never
        // rewritten, so that a repair still finds both copies
        SCH_MOV_S_OP_WAIT: begin
          if (fau_rsp_valid) begin
            lock_held <= 1'b0;
            if (!fau_rsp_ok) begin
              status <= error_result(fau_rsp_status);
              state  <= SCH_MOV_S_END;
              if (moving && fau_rsp_lost) begin
                logged   <= 1'b0;
                keep_log <= 1'b1;
              end
            end else if (!moving) begin
              status <= SCH_MOV_DONE;
              state  <= SCH_MOV_S_END;
            end else begin
              kicks <= kicks + 1'b1;
              remaining <= remaining - 1'b1;
              state <= (remaining == 4'd1) ? SCH_MOV_S_OP : SCH_MOV_S_READ;
            end
          end
        end

        SCH_MOV_S_END: begin
          if (finish) begin
            state <= keep_log ? SCH_MOV_S_PARK : SCH_MOV_S_IDLE;
          end
        end

        // Hold the log line until a repair of the table has read it
        SCH_MOV_S_PARK: begin
          if (repair_done && (repair_table == table_id)) begin
            keep_log <= 1'b0;
            state <= SCH_MOV_S_IDLE;
          end
        end

        default: begin
          state <= SCH_MOV_S_IDLE;
        end
      endcase
    end
  end

  // Hold the path and the current step
  always @(posedge clk) begin
    if (start && (state == SCH_MOV_S_IDLE)) begin
      ctx <= path_ctx;
      table_id <= path_table;
      mode <= path_mode;
      log2 <= path_log2;
      base <= path_base;
      seed1 <= path_seed1;
      seed2 <= path_seed2;
      new_content <= path_new;
      node_bucket <= path_bucket;
      node_slot <= path_slot;
      src_bucket <= path_bucket_pad[SCH_BUCKET_W*start_src+:SCH_BUCKET_W];
      src_slot <= path_slot_pad[SCH_SLOT_IDX_W*start_src+:SCH_SLOT_IDX_W];
      dst_bucket <= path_bucket_pad[SCH_BUCKET_W*path_length+:SCH_BUCKET_W];
      dst_slot <= path_slot_pad[SCH_SLOT_IDX_W*path_length+:SCH_SLOT_IDX_W];
    end

    if ((state == SCH_MOV_S_READ_WAIT) && fau_rsp_valid) begin
      victim <= fau_rsp_victim;
    end

    if ((state == SCH_MOV_S_HASH_WAIT) && hash_rsp_valid) begin
      lock_bucket <= (other_bucket < src_bucket) ? other_bucket : src_bucket;
      lock_tag <= other_tag;
    end

    // Step back along the path, keeping node 0 as the target of the final CAS
    if ((state == SCH_MOV_S_OP_WAIT) && fau_rsp_valid && fau_rsp_ok && (remaining > 4'd1)) begin
      dst_bucket <= src_bucket;
      dst_slot   <= src_slot;
      src_bucket <= node_bucket_pad[SCH_BUCKET_W*next_src+:SCH_BUCKET_W];
      src_slot   <= node_slot_pad[SCH_SLOT_IDX_W*next_src+:SCH_SLOT_IDX_W];
    end
  end

  // Requests
  assign idle = (state == SCH_MOV_S_IDLE);
  assign parked = (state == SCH_MOV_S_PARK);
  assign want_wr = (state == SCH_MOV_S_LOG) ||
      ((state == SCH_MOV_S_END) && logged && !result_valid);
  assign want_fau = (state == SCH_MOV_S_READ) || (state == SCH_MOV_S_OP);
  assign want_hash = (state == SCH_MOV_S_HASH);
  assign want_lock = (state == SCH_MOV_S_LOCK);
  assign want_done = result_valid && !clear_owed;
  assign unlock = (state == SCH_MOV_S_OP_WAIT) && fau_rsp_valid && lock_held;
  assign holding_lock = lock_held;
  assign logged_ack = log_acked;

  // Build the log line, or an all-zero line that ends the path
  integer node;
  always @* begin
    wr_data = {SCH_DATA_W{1'b0}};
    if (state == SCH_MOV_S_LOG) begin
      wr_data[SCH_MLOG_VALID_BIT] = 1'b1;
      wr_data[SCH_MLOG_TABLE_LSB+:SCH_TABLE_W] = table_id;
      wr_data[SCH_MLOG_LENGTH_LSB+:SCH_MLOG_LENGTH_W] = length + 1'b1;
      for (node = 0; node < SCH_MOV_NODES; node = node + 1) begin
        if (node <= length) begin
          wr_data[SCH_MLOG_NODE_LSB+SCH_MLOG_NODE_W*node+:SCH_BUCKET_W] =
              node_bucket[SCH_BUCKET_W*node+:SCH_BUCKET_W];
          wr_data[SCH_MLOG_NODE_LSB+SCH_MLOG_NODE_W*node+SCH_MLOG_NODE_SLOT_LSB+:SCH_SLOT_IDX_W] =
              node_slot[SCH_SLOT_IDX_W*node+:SCH_SLOT_IDX_W];
        end
      end
    end
  end

  // Build the RD1 of the victim, the MOVE or the final CAS
  wire is_move = (state == SCH_MOV_S_OP) && moving;
  wire is_cas = (state == SCH_MOV_S_OP) && !moving;
  assign fau_op = is_move ? SCH_EOP_MOVE : (is_cas ? SCH_EOP_CAS : SCH_EOP_RD1);
  assign fau_table = table_id;
  assign fau_line0 = base | {{(SCH_LINE_W - SCH_BUCKET_W) {1'b0}}, src_bucket};
  assign fau_line1 = is_move ? (base | {{(SCH_LINE_W - SCH_BUCKET_W) {1'b0}}, dst_bucket}) :
      fau_line0;
  assign fau_slot0 = src_slot;
  assign fau_slot1 = is_move ? dst_slot : src_slot;
  assign fau_wide = inline_mode;
  assign fau_cmp = is_move ? victim : {SCH_SLOTDATA_W{1'b0}};
  assign fau_new = is_cas ? new_content : {SCH_SLOTDATA_W{1'b0}};

  // Hash the victim alone in its slot position
  assign hash_mode = mode;
  assign hash_log2 = log2;
  assign hash_seed1 = seed1;
  assign hash_seed2 = seed2;
  assign hash_bucket = src_bucket;
  always @* begin
    hash_line = {SCH_DATA_W{1'b0}};
    if (inline_mode) begin
      hash_line[SCH_INL_SLOT_W*src_slot[1:0]+:SCH_INL_SLOT_W] = victim;
    end else begin
      hash_line[SCH_PTR_SLOT_W*src_slot+:SCH_PTR_SLOT_W] = victim[SCH_PTR_SLOT_W-1:0];
    end
  end

  // Result
  assign done_ctx = result_ctx;
  assign done_status = result_status;
  assign done_kicks = result_kicks;
  assign length_out = length;

endmodule
