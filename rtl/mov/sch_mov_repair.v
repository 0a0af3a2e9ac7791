// Move log repair
module sch_mov_repair (
    clk,
    rst_n,
    sch_ctx_mov_repair_valid,
    sch_mov_ctx_repair_ready,
    sch_ctx_mov_repair_table,
    sch_ctx_mov_repair_mode,
    sch_ctx_mov_repair_base,
    sch_mov_ctx_repair_done_valid,
    sch_mov_ctx_repair_done_table,
    logbase,
    touched,
    sch_mov_mem_rd_valid,
    sch_mem_mov_rd_ready,
    sch_mov_mem_rd_addr,
    sch_mov_mem_rd_tag,
    rdrsp_valid,
    rdrsp_data,
    rdrsp_err,
    want_fau,
    fau_grant,
    fau_op,
    fau_table,
    fau_line0,
    fau_line1,
    fau_slot0,
    fau_slot1,
    fau_wide,
    fau_cmp,
    fau_rsp_valid,
    fau_rsp_status,
    fau_rsp_last,
    fau_rsp_data,
    want_wr,
    wr_grant,
    wr_line,
    wrack_valid,
    want_err,
    err_grant,
    err_code,
    err_info,
    active
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_regs.vh"
  `include "sch_mov_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire sch_ctx_mov_repair_valid;
  output reg sch_mov_ctx_repair_ready;
  input wire [SCH_TABLE_W-1:0] sch_ctx_mov_repair_table;
  input wire sch_ctx_mov_repair_mode;
  input wire [SCH_LINE_W-1:0] sch_ctx_mov_repair_base;
  output reg sch_mov_ctx_repair_done_valid;
  output reg [SCH_TABLE_W-1:0] sch_mov_ctx_repair_done_table;

  input wire [SCH_LINE_W-1:0] logbase;
  input wire [SCH_MOV_SLOTS-1:0] touched;

  output reg sch_mov_mem_rd_valid;
  input wire sch_mem_mov_rd_ready;
  output wire [SCH_LINE_W-1:0] sch_mov_mem_rd_addr;
  output wire [SCH_MEM_TAG_W-1:0] sch_mov_mem_rd_tag;
  input wire rdrsp_valid;
  input wire [SCH_DATA_W-1:0] rdrsp_data;
  input wire [SCH_MEM_ERR_W-1:0] rdrsp_err;

  output wire want_fau;
  input wire fau_grant;
  output wire [SCH_EOP_W-1:0] fau_op;
  output wire [SCH_TABLE_W-1:0] fau_table;
  output wire [SCH_LINE_W-1:0] fau_line0;
  output wire [SCH_LINE_W-1:0] fau_line1;
  output wire [SCH_SLOT_IDX_W-1:0] fau_slot0;
  output wire [SCH_SLOT_IDX_W-1:0] fau_slot1;
  output wire fau_wide;
  output wire [SCH_SLOTDATA_W-1:0] fau_cmp;
  input wire fau_rsp_valid;
  input wire [SCH_FST_W-1:0] fau_rsp_status;
  input wire fau_rsp_last;
  input wire [SCH_DATA_W-1:0] fau_rsp_data;

  output wire want_wr;
  input wire wr_grant;
  output wire [SCH_MOV_SLOT_W-1:0] wr_line;
  input wire wrack_valid;

  output wire want_err;
  input wire err_grant;
  output reg [SCH_ERR_CODE_W-1:0] err_code;
  output wire [SCH_ERR_INFO_W-1:0] err_info;

  output wire active;

  localparam [SCH_MOV_LEN_W-1:0] MIN_NODES = 4'd2;
  localparam [SCH_MOV_LEN_W-1:0] MAX_NODES = 4'd9;

  reg [SCH_MOV_RSTATE_W-1:0] state;
  reg [SCH_MOV_SLOT_W-1:0] line;
  reg [SCH_MOV_LEN_W-1:0] node;
  reg [SCH_MOV_LEN_W-1:0] nodes;
  reg pair_bad;

  reg [SCH_TABLE_W-1:0] table_id;
  reg mode;
  reg [SCH_LINE_W-1:0] base;
  reg [SCH_LINE_W-1:0] log_base;
  reg [SCH_MOV_NODE_BUCKETS_W-1:0] node_bucket;
  reg [SCH_MOV_NODE_SLOTS_W-1:0] node_slot;
  reg [SCH_SLOTDATA_W-1:0] first;

  wire inline_mode = (mode == SCH_MODE_INLINE);

  // Slot content of one line
  function automatic [SCH_SLOTDATA_W-1:0] slot_content;
    input [SCH_DATA_W-1:0] data;
    input [SCH_SLOT_IDX_W-1:0] slot;
    input wide;
    begin
      if (wide) begin
        slot_content = data[SCH_INL_SLOT_W*slot[1:0]+:SCH_INL_SLOT_W];
      end else begin
        slot_content = {64'd0, data[SCH_PTR_SLOT_W*slot+:SCH_PTR_SLOT_W]};
      end
    end
  endfunction

  // Decode the log line just read
  wire log_valid = rdrsp_data[SCH_MLOG_VALID_BIT];
  wire [SCH_TABLE_W-1:0] log_table = rdrsp_data[SCH_MLOG_TABLE_LSB+:SCH_TABLE_W];
  wire [SCH_MOV_LEN_W-1:0] log_nodes = rdrsp_data[SCH_MLOG_LENGTH_LSB+:SCH_MLOG_LENGTH_W];
  wire log_ours = log_valid && (log_table == table_id) && (log_nodes >= MIN_NODES) &&
      (log_nodes <= MAX_NODES);
  reg [SCH_MOV_NODE_BUCKETS_W-1:0] log_bucket;
  reg [SCH_MOV_NODE_SLOTS_W-1:0] log_slot;
  integer index;
  always @* begin
    for (index = 0; index < SCH_MOV_NODES; index = index + 1) begin
      log_bucket[SCH_BUCKET_W*index+:SCH_BUCKET_W] =
          rdrsp_data[SCH_MLOG_NODE_LSB+SCH_MLOG_NODE_W*index+:SCH_BUCKET_W];
      log_slot[SCH_SLOT_IDX_W*index+:SCH_SLOT_IDX_W] =
          rdrsp_data[SCH_MLOG_NODE_LSB+SCH_MLOG_NODE_W*index+SCH_MLOG_NODE_SLOT_LSB+:SCH_SLOT_IDX_W];
    end
  end

  // Current pair of nodes
  wire [SCH_MOV_PAD_BUCKETS_W-1:0] bucket_pad = {
    {(SCH_MOV_PAD_BUCKETS_W - SCH_MOV_NODE_BUCKETS_W) {1'b0}}, node_bucket
  };
  wire [SCH_MOV_PAD_SLOTS_W-1:0] slot_pad = {
    {(SCH_MOV_PAD_SLOTS_W - SCH_MOV_NODE_SLOTS_W) {1'b0}}, node_slot
  };
  wire [SCH_MOV_LEN_W-1:0] next_node = node + 1'b1;
  wire [SCH_BUCKET_W-1:0] src_bucket = bucket_pad[SCH_BUCKET_W*node+:SCH_BUCKET_W];
  wire [SCH_BUCKET_W-1:0] dst_bucket = bucket_pad[SCH_BUCKET_W*next_node+:SCH_BUCKET_W];
  wire [SCH_SLOT_IDX_W-1:0] src_slot = slot_pad[SCH_SLOT_IDX_W*node+:SCH_SLOT_IDX_W];
  wire [SCH_SLOT_IDX_W-1:0] dst_slot = slot_pad[SCH_SLOT_IDX_W*next_node+:SCH_SLOT_IDX_W];

  // Compare the two copies when the second beat arrives
  wire [SCH_SLOTDATA_W-1:0] second = slot_content(fau_rsp_data, dst_slot, inline_mode);
  wire first_empty = inline_mode ? (first[63:0] == 64'd0) :
      (first[SCH_PTR_W-1:0] == {SCH_PTR_W{1'b0}});
  wire pair_ok = !pair_bad && (fau_rsp_status == SCH_FST_OK);
  wire duplicate = pair_ok && !first_empty && (first == second);
  wire last_pair = (next_node + 1'b1 == nodes);

  // Walk the log lines
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= SCH_MOV_R_IDLE;
      line <= {SCH_MOV_SLOT_W{1'b0}};
      node <= {SCH_MOV_LEN_W{1'b0}};
      nodes <= {SCH_MOV_LEN_W{1'b0}};
      pair_bad <= 1'b0;
      err_code <= SCH_ERR_FILL_SLVERR;
      sch_mov_ctx_repair_ready <= 1'b0;
      sch_mov_ctx_repair_done_valid <= 1'b0;
      sch_mov_ctx_repair_done_table <= {SCH_TABLE_W{1'b0}};
      sch_mov_mem_rd_valid <= 1'b0;
    end else begin
      sch_mov_ctx_repair_done_valid <= 1'b0;
      case (state)
        SCH_MOV_R_IDLE: begin
          if (sch_ctx_mov_repair_valid && sch_mov_ctx_repair_ready) begin
            sch_mov_ctx_repair_ready <= 1'b0;
            line <= {SCH_MOV_SLOT_W{1'b0}};
            sch_mov_mem_rd_valid <= 1'b1;
            state <= SCH_MOV_R_READ;
          end else begin
            sch_mov_ctx_repair_ready <= 1'b1;
          end
        end

        SCH_MOV_R_READ: begin
          if (sch_mem_mov_rd_ready) begin
            sch_mov_mem_rd_valid <= 1'b0;
            state <= SCH_MOV_R_READ_WAIT;
          end
        end

        SCH_MOV_R_READ_WAIT: begin
          if (rdrsp_valid) begin
            node  <= {SCH_MOV_LEN_W{1'b0}};
            nodes <= log_nodes;
            if (rdrsp_err != SCH_MEM_OK) begin
              err_code <= (rdrsp_err == SCH_MEM_POISON) ? SCH_ERR_FILL_POISON : SCH_ERR_FILL_SLVERR;
              state <= SCH_MOV_R_ERR;
            end else if (log_ours) begin
              state <= SCH_MOV_R_PAIR;
            end else begin
              state <= SCH_MOV_R_NEXT;
            end
          end
        end

        SCH_MOV_R_PAIR: begin
          if (fau_grant) begin
            pair_bad <= 1'b0;
            state <= SCH_MOV_R_PAIR_WAIT;
          end
        end

        SCH_MOV_R_PAIR_WAIT: begin
          if (fau_rsp_valid && !fau_rsp_last) begin
            pair_bad <= (fau_rsp_status != SCH_FST_OK);
          end
          if (fau_rsp_valid && fau_rsp_last) begin
            if (duplicate) begin
              state <= SCH_MOV_R_CLEAR;
            end else if (last_pair) begin
              state <= SCH_MOV_R_LOG;
            end else begin
              node  <= next_node;
              state <= SCH_MOV_R_PAIR;
            end
          end
        end

        SCH_MOV_R_CLEAR: begin
          if (fau_grant) begin
            state <= SCH_MOV_R_CLEAR_WAIT;
          end
        end

        SCH_MOV_R_CLEAR_WAIT: begin
          if (fau_rsp_valid) begin
            if (last_pair) begin
              state <= SCH_MOV_R_LOG;
            end else begin
              node  <= next_node;
              state <= SCH_MOV_R_PAIR;
            end
          end
        end

        SCH_MOV_R_LOG: begin
          if (touched[line]) begin
            state <= SCH_MOV_R_NEXT;
          end else if (wr_grant) begin
            state <= SCH_MOV_R_LOG_WAIT;
          end
        end

        SCH_MOV_R_LOG_WAIT: begin
          if (wrack_valid) begin
            state <= SCH_MOV_R_NEXT;
          end
        end

        SCH_MOV_R_ERR: begin
          if (err_grant) begin
            state <= SCH_MOV_R_NEXT;
          end
        end

        SCH_MOV_R_NEXT: begin
          if (line == {SCH_MOV_SLOT_W{1'b1}}) begin
            state <= SCH_MOV_R_DONE;
          end else begin
            line <= line + 1'b1;
            sch_mov_mem_rd_valid <= 1'b1;
            state <= SCH_MOV_R_READ;
          end
        end

        SCH_MOV_R_DONE: begin
          sch_mov_ctx_repair_done_valid <= 1'b1;
          sch_mov_ctx_repair_done_table <= table_id;
          state <= SCH_MOV_R_IDLE;
        end

        default: begin
          state <= SCH_MOV_R_IDLE;
        end
      endcase
    end
  end

  // Hold the request and the log line
  always @(posedge clk) begin
    if (sch_ctx_mov_repair_valid && sch_mov_ctx_repair_ready) begin
      table_id <= sch_ctx_mov_repair_table;
      mode <= sch_ctx_mov_repair_mode;
      base <= sch_ctx_mov_repair_base;
      log_base <= logbase;
    end
    if ((state == SCH_MOV_R_READ_WAIT) && rdrsp_valid) begin
      node_bucket <= log_bucket;
      node_slot   <= log_slot;
    end
    if ((state == SCH_MOV_R_PAIR_WAIT) && fau_rsp_valid && !fau_rsp_last) begin
      first <= slot_content(fau_rsp_data, src_slot, inline_mode);
    end
  end

  // Log line read
  // The log base is taken with the request, so that the read address comes
  // from registers of this unit only and no port of sch_reg reaches sch_mem
  // through it in one cycle.
  assign sch_mov_mem_rd_addr = log_base | {{(SCH_LINE_W - SCH_MOV_SLOT_W) {1'b0}}, line};
  assign sch_mov_mem_rd_tag  = {4'd0, line};

  // Read the node pair, then clear the copy left in node n
  wire clearing = (state == SCH_MOV_R_CLEAR);
  assign want_fau = (state == SCH_MOV_R_PAIR) || clearing;
  assign fau_op = clearing ? SCH_EOP_KCC : SCH_EOP_RD2;
  assign fau_table = table_id;
  assign fau_line0 = base | {{(SCH_LINE_W - SCH_BUCKET_W) {1'b0}}, src_bucket};
  assign fau_line1 = clearing ? fau_line0 : (base | {{(SCH_LINE_W - SCH_BUCKET_W) {1'b0}}, dst_bucket});
  assign fau_slot0 = src_slot;
  assign fau_slot1 = clearing ? src_slot : dst_slot;
  assign fau_wide = inline_mode;
  assign fau_cmp = clearing ? first : {SCH_SLOTDATA_W{1'b0}};

  // Log line invalidate and error record
  assign want_wr = (state == SCH_MOV_R_LOG) && !touched[line];
  assign wr_line = line;
  assign want_err = (state == SCH_MOV_R_ERR);
  assign err_info = {sch_mov_mem_rd_addr, 6'd0};
  assign active = (state != SCH_MOV_R_IDLE);

endmodule
