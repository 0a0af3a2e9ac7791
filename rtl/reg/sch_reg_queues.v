// Queue setup registers and doorbells
module sch_reg_queues (
    clk,
    rst_n,
    sch_reg_queue_req,
    sch_reg_queue_write,
    sch_reg_queue_queue,
    sch_reg_queue_index,
    sch_reg_queue_wdata,
    sch_reg_queue_done,
    sch_reg_queue_rdata,
    sch_reg_queue_slverr,
    sch_reg_q_enable,
    sch_reg_q_sqbase,
    sch_reg_q_cqbase,
    sch_reg_q_sqlog2,
    sch_reg_q_cqlog2,
    sch_reg_q_coal_count,
    sch_reg_q_coal_timer,
    sch_qm_reg_q_sqhead,
    sch_qm_reg_q_inflight,
    sch_qm_reg_q_idle,
    sch_qm_reg_q_ferr,
    sch_cpl_reg_q_cqtail,
    sch_cpl_reg_q_phase,
    sch_cpl_reg_q_idle,
    sch_cpl_reg_q_cqerr,
    sch_reg_qm_sqtail_valid,
    sch_reg_qm_sqtail_queue,
    sch_reg_qm_sqtail_value,
    sch_reg_qm_cqhead_valid,
    sch_reg_qm_cqhead_queue,
    sch_reg_qm_cqhead_value,
    sch_reg_cpl_cqhead_valid,
    sch_reg_cpl_cqhead_queue,
    sch_reg_cpl_cqhead_value,
    sch_reg_queues_idle,
    sch_reg_q_claim,
    sch_reg_claim_start,
    sch_reg_claim_sq_base,
    sch_reg_claim_sq_mask,
    sch_reg_claim_cq_base,
    sch_reg_claim_cq_mask,
    sch_reg_claim_done,
    sch_reg_claim_lost
);

  `include "sch_defs.vh"
  `include "sch_fau_defs.vh"
  `include "sch_regs.vh"

  input wire clk;
  input wire rst_n;

  // Register access
  input wire sch_reg_queue_req;
  input wire sch_reg_queue_write;
  input wire [SCH_QUEUE_W-1:0] sch_reg_queue_queue;
  input wire [SCH_REG_QUEUE_INDEX_W-1:0] sch_reg_queue_index;
  input wire [SCH_REG_DATA_W-1:0] sch_reg_queue_wdata;
  output reg sch_reg_queue_done;
  output reg [SCH_REG_DATA_W-1:0] sch_reg_queue_rdata;
  output reg sch_reg_queue_slverr;

  // Queue setup buses
  output reg [SCH_QUEUES-1:0] sch_reg_q_enable;
  output wire [SCH_QUEUES * SCH_LINE_W-1:0] sch_reg_q_sqbase;
  output wire [SCH_QUEUES * SCH_LINE_W-1:0] sch_reg_q_cqbase;
  output wire [SCH_QUEUES * SCH_QLOG2_W-1:0] sch_reg_q_sqlog2;
  output wire [SCH_QUEUES * SCH_QLOG2_W-1:0] sch_reg_q_cqlog2;
  output wire [SCH_QUEUES * SCH_REG_QCOAL_COUNT_W-1:0] sch_reg_q_coal_count;
  output wire [SCH_QUEUES * SCH_REG_QCOAL_TIMER_W-1:0] sch_reg_q_coal_timer;

  // Queue status from sch_qm and sch_cpl
  input wire [SCH_QUEUES * SCH_REG_QINDEX_W-1:0] sch_qm_reg_q_sqhead;
  input wire [SCH_QUEUES * SCH_REG_QSTATUS_INFLIGHT_W-1:0] sch_qm_reg_q_inflight;
  input wire [SCH_QUEUES-1:0] sch_qm_reg_q_idle;
  input wire [SCH_QUEUES-1:0] sch_qm_reg_q_ferr;
  input wire [SCH_QUEUES * SCH_REG_QINDEX_W-1:0] sch_cpl_reg_q_cqtail;
  input wire [SCH_QUEUES-1:0] sch_cpl_reg_q_phase;
  input wire [SCH_QUEUES-1:0] sch_cpl_reg_q_idle;
  input wire [SCH_QUEUES-1:0] sch_cpl_reg_q_cqerr;

  // Doorbells
  output reg sch_reg_qm_sqtail_valid;
  output reg [SCH_QUEUE_W-1:0] sch_reg_qm_sqtail_queue;
  output reg [SCH_REG_QINDEX_W-1:0] sch_reg_qm_sqtail_value;
  output reg sch_reg_qm_cqhead_valid;
  output reg [SCH_QUEUE_W-1:0] sch_reg_qm_cqhead_queue;
  output reg [SCH_REG_QINDEX_W-1:0] sch_reg_qm_cqhead_value;
  output reg sch_reg_cpl_cqhead_valid;
  output reg [SCH_QUEUE_W-1:0] sch_reg_cpl_cqhead_queue;
  output reg [SCH_REG_QINDEX_W-1:0] sch_reg_cpl_cqhead_value;

  output wire sch_reg_queues_idle;

  // Claim of a queue's rings while its enable waits
  output reg [SCH_QUEUES-1:0] sch_reg_q_claim;
  output wire sch_reg_claim_start;
  output wire [SCH_LINE_W-1:0] sch_reg_claim_sq_base;
  output reg [SCH_LINE_W-1:0] sch_reg_claim_sq_mask;
  output wire [SCH_LINE_W-1:0] sch_reg_claim_cq_base;
  output reg [SCH_LINE_W-1:0] sch_reg_claim_cq_mask;
  input wire sch_reg_claim_done;
  input wire sch_reg_claim_lost;

  localparam integer SQ_BASE_W = SCH_LINE_W - (SCH_REG_Q_SQ_ALIGN_BITS - 6);
  localparam integer SQ_LO_W = 32 - SCH_REG_Q_SQ_ALIGN_BITS;
  localparam integer CQ_LO_W = 32 - SCH_REG_Q_CQ_ALIGN_BITS;
  localparam integer LOG2_W = SCH_REG_QSIZE_LOG2_W;
  localparam integer INDEX_W = SCH_REG_QINDEX_W;
  localparam integer IDX_W = INDEX_W + 1;

  // Register indices within a queue block
  localparam [3:0] R_SQ_BASE_LO = 4'd0;
  localparam [3:0] R_SQ_BASE_HI = 4'd1;
  localparam [3:0] R_CQ_BASE_LO = 4'd2;
  localparam [3:0] R_CQ_BASE_HI = 4'd3;
  localparam [3:0] R_SIZE = 4'd4;
  localparam [3:0] R_CTRL = 4'd5;
  localparam [3:0] R_COAL = 4'd6;
  localparam [3:0] R_STATUS = 4'd7;
  localparam [3:0] R_SQ_TAIL = 4'd8;
  localparam [3:0] R_CQ_HEAD = 4'd9;
  localparam [3:0] R_SQ_HEAD = 4'd10;
  localparam [3:0] R_CQ_TAIL = 4'd11;

  reg [SQ_BASE_W-1:0] sq_base[0:SCH_QUEUES-1];
  reg [SCH_LINE_W-1:0] cq_base[0:SCH_QUEUES-1];
  reg [LOG2_W-1:0] sq_log2[0:SCH_QUEUES-1];
  reg [LOG2_W-1:0] cq_log2[0:SCH_QUEUES-1];
  reg [SCH_REG_QCOAL_COUNT_W-1:0] coal_count[0:SCH_QUEUES-1];
  reg [SCH_REG_QCOAL_TIMER_W-1:0] coal_timer[0:SCH_QUEUES-1];
  reg [INDEX_W-1:0] sq_tail[0:SCH_QUEUES-1];
  reg [INDEX_W-1:0] cq_head[0:SCH_QUEUES-1];
  genvar queue;

  // Setup buses
  generate
    for (queue = 0; queue < SCH_QUEUES; queue = queue + 1) begin : g_bus
      assign sch_reg_q_sqbase[queue*SCH_LINE_W+:SCH_LINE_W] = {sq_base[queue], 3'b000};
      assign sch_reg_q_cqbase[queue*SCH_LINE_W+:SCH_LINE_W] = cq_base[queue];
      assign sch_reg_q_sqlog2[queue*LOG2_W+:LOG2_W] = sq_log2[queue];
      assign sch_reg_q_cqlog2[queue*LOG2_W+:LOG2_W] = cq_log2[queue];
      assign sch_reg_q_coal_count[queue*8+:8] = coal_count[queue];
      assign sch_reg_q_coal_timer[queue*16+:16] = coal_timer[queue];
    end
  endgenerate

  assign sch_reg_queues_idle = &(sch_qm_reg_q_idle & sch_cpl_reg_q_idle);

  // Operands of the access, stage 1
  reg valid_s1;
  reg write_s1;
  reg [3:0] queue_s1;
  reg [3:0] index_s1;
  reg [31:0] wdata_s1;
  reg enabled_s1;
  reg [LOG2_W-1:0] sq_log2_s1;
  reg [LOG2_W-1:0] cq_log2_s1;
  reg [16:0] sq_base_s1;
  reg [13:0] cq_base_s1;
  reg [INDEX_W-1:0] cq_head_s1;
  reg [INDEX_W-1:0] cq_tail_s1;
  reg idle_s1;
  reg [31:0] read_s1;

  wire [3:0] q = sch_reg_queue_queue;
  wire [7:0] status_value = {
    3'd0,
    sch_cpl_reg_q_phase[q],
    sch_qm_reg_q_idle[q] && sch_cpl_reg_q_idle[q],
    sch_cpl_reg_q_cqerr[q],
    sch_qm_reg_q_ferr[q],
    sch_qm_reg_q_ferr[q] || sch_cpl_reg_q_cqerr[q]
  };

  always @* begin
    read_s1 = 32'd0;
    case (sch_reg_queue_index)
      R_SQ_BASE_LO: read_s1[31:SCH_REG_Q_SQ_ALIGN_BITS] = sq_base[q][SQ_LO_W-1:0];
      R_SQ_BASE_HI: read_s1[15:0] = sq_base[q][SQ_BASE_W-1:SQ_LO_W];
      R_CQ_BASE_LO: read_s1[31:SCH_REG_Q_CQ_ALIGN_BITS] = cq_base[q][CQ_LO_W-1:0];
      R_CQ_BASE_HI: read_s1[15:0] = cq_base[q][SCH_LINE_W-1:CQ_LO_W];
      R_SIZE: begin
        read_s1[SCH_REG_QSIZE_SQ_LOG2_LSB+:LOG2_W] = sq_log2[q];
        read_s1[SCH_REG_QSIZE_CQ_LOG2_LSB+:LOG2_W] = cq_log2[q];
      end
      R_CTRL: read_s1[SCH_REG_QCTRL_ENABLE] = sch_reg_q_enable[q];
      R_COAL: begin
        read_s1[SCH_REG_QCOAL_COUNT_LSB+:SCH_REG_QCOAL_COUNT_W] = coal_count[q];
        read_s1[SCH_REG_QCOAL_TIMER_LSB+:SCH_REG_QCOAL_TIMER_W] = coal_timer[q];
      end
      R_STATUS: begin
        read_s1[7:0] = status_value;
        read_s1[SCH_REG_QSTATUS_INFLIGHT_LSB+:SCH_REG_QSTATUS_INFLIGHT_W] =
            sch_qm_reg_q_inflight[q*8+:8];
      end
      R_SQ_TAIL: read_s1[INDEX_W-1:0] = sq_tail[q];
      R_CQ_HEAD: read_s1[INDEX_W-1:0] = cq_head[q];
      R_SQ_HEAD: read_s1[INDEX_W-1:0] = sch_qm_reg_q_sqhead[q*INDEX_W+:INDEX_W];
      R_CQ_TAIL: read_s1[INDEX_W-1:0] = sch_cpl_reg_q_cqtail[q*INDEX_W+:INDEX_W];
      default: read_s1 = 32'd0;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= sch_reg_queue_req;
    end
  end

  always @(posedge clk) begin
    if (sch_reg_queue_req) begin
      write_s1 <= sch_reg_queue_write;
      queue_s1 <= q;
      index_s1 <= sch_reg_queue_index;
      wdata_s1 <= sch_reg_queue_wdata;
      enabled_s1 <= sch_reg_q_enable[q];
      sq_log2_s1 <= sq_log2[q];
      cq_log2_s1 <= cq_log2[q];
      sq_base_s1 <= sq_base[q][16:0];
      cq_base_s1 <= cq_base[q][13:0];
      cq_head_s1 <= cq_head[q];
      cq_tail_s1 <= sch_cpl_reg_q_cqtail[q*INDEX_W+:INDEX_W];
      idle_s1 <= sch_qm_reg_q_idle[q] && sch_cpl_reg_q_idle[q];
      sch_reg_queue_rdata <= read_s1;
    end
  end

  // Ring masks and alignment, stage 2
  reg     [IDX_W-1:0] sq_size_mask;
  reg     [IDX_W-1:0] cq_size_mask;
  reg     [     16:0] sq_align_mask;
  reg     [     13:0] cq_align_mask;
  integer             bit_index;

  always @* begin
    for (bit_index = 0; bit_index < IDX_W; bit_index = bit_index + 1) begin
      sq_size_mask[bit_index] = (bit_index < sq_log2_s1);
      cq_size_mask[bit_index] = (bit_index < cq_log2_s1);
    end
    for (bit_index = 0; bit_index < 17; bit_index = bit_index + 1) begin
      sq_align_mask[bit_index] = (bit_index + 2 < {27'd0, sq_log2_s1});
    end
    for (bit_index = 0; bit_index < 14; bit_index = bit_index + 1) begin
      cq_align_mask[bit_index] = (bit_index + 2 < {27'd0, cq_log2_s1});
    end
  end

  wire sizes_ok = (sq_log2_s1 >= SCH_REG_QSIZE_LOG2_MIN[4:0]) &&
      (sq_log2_s1 <= SCH_REG_QSIZE_LOG2_MAX[4:0]) &&
      (cq_log2_s1 >= SCH_REG_QSIZE_LOG2_MIN[4:0]) &&
      (cq_log2_s1 <= SCH_REG_QSIZE_LOG2_MAX[4:0]);
  wire bases_ok = ((sq_base_s1 & sq_align_mask) == 17'd0) &&
      ((cq_base_s1 & cq_align_mask) == 14'd0);

  // Doorbell values
  wire [INDEX_W-1:0] value_s1 = wdata_s1[INDEX_W-1:0];
  wire in_sq_ring = ({1'b0, value_s1} & ~sq_size_mask) == {IDX_W{1'b0}};
  wire in_cq_ring = ({1'b0, value_s1} & ~cq_size_mask) == {IDX_W{1'b0}};
  wire [INDEX_W-1:0] head_step = (value_s1 - cq_head_s1) & cq_size_mask[INDEX_W-1:0];
  wire [INDEX_W-1:0] tail_step = (cq_tail_s1 - cq_head_s1) & cq_size_mask[INDEX_W-1:0];
  wire head_ok = in_cq_ring && (head_step <= tail_step);

  // Decide the outcome of a write
  reg refuse_s1;

  always @* begin
    refuse_s1 = 1'b0;
    if (write_s1) begin
      case (index_s1)
        R_SQ_BASE_LO, R_SQ_BASE_HI, R_CQ_BASE_LO, R_CQ_BASE_HI, R_SIZE:
        refuse_s1 = enabled_s1 || !idle_s1;
        R_CTRL:
        refuse_s1 = wdata_s1[SCH_REG_QCTRL_ENABLE] && !enabled_s1 &&
            !(sizes_ok && bases_ok && idle_s1);
        R_COAL: refuse_s1 = 1'b0;
        R_SQ_TAIL: refuse_s1 = !enabled_s1 || !in_sq_ring;
        R_CQ_HEAD: refuse_s1 = !enabled_s1 || !head_ok;
        default: refuse_s1 = 1'b1;
      endcase
    end else begin
      refuse_s1 = (index_s1 > R_CQ_TAIL);
    end
  end

  wire apply_s1 = valid_s1 && write_s1 && !refuse_s1;
  wire enable_s1 = apply_s1 && (index_s1 == R_CTRL) && wdata_s1[SCH_REG_QCTRL_ENABLE] && !enabled_s1;

  // Claim the rings before the enable takes effect, and answer the write when
  // the claim ends. The slave holds every other access meanwhile.
  reg claiming;
  reg [3:0] claim_queue;
  wire claim_end = claiming && sch_reg_claim_done;
  wire claim_ok = claim_end && !sch_reg_claim_lost;

  assign sch_reg_claim_start = enable_s1;
  assign sch_reg_claim_sq_base = {sq_base[queue_s1], 3'b000};
  assign sch_reg_claim_cq_base = cq_base[queue_s1];

  always @* begin
    for (bit_index = 0; bit_index < SCH_LINE_W; bit_index = bit_index + 1) begin
      sch_reg_claim_sq_mask[bit_index] = (bit_index < {27'd0, sq_log2_s1} + 1);
      sch_reg_claim_cq_mask[bit_index] = (bit_index + 2 < {27'd0, cq_log2_s1});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claiming <= 1'b0;
      claim_queue <= 4'd0;
      sch_reg_q_claim <= {SCH_QUEUES{1'b0}};
    end else if (enable_s1) begin
      claiming <= 1'b1;
      claim_queue <= queue_s1;
      sch_reg_q_claim[queue_s1] <= 1'b1;
    end else if (claim_end) begin
      claiming <= 1'b0;
      sch_reg_q_claim <= {SCH_QUEUES{1'b0}};
    end
  end

  // Registers of every queue
  integer queue_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_reg_q_enable <= 16'd0;
      for (queue_index = 0; queue_index < SCH_QUEUES; queue_index = queue_index + 1) begin
        sq_base[queue_index] <= {SQ_BASE_W{1'b0}};
        cq_base[queue_index] <= {SCH_LINE_W{1'b0}};
        sq_log2[queue_index] <= {LOG2_W{1'b0}};
        cq_log2[queue_index] <= {LOG2_W{1'b0}};
        coal_count[queue_index] <= {SCH_REG_QCOAL_COUNT_W{1'b0}};
        coal_timer[queue_index] <= {SCH_REG_QCOAL_TIMER_W{1'b0}};
        sq_tail[queue_index] <= {INDEX_W{1'b0}};
        cq_head[queue_index] <= {INDEX_W{1'b0}};
      end
    end else if (apply_s1) begin
      case (index_s1)
        R_SQ_BASE_LO: sq_base[queue_s1][SQ_LO_W-1:0] <= wdata_s1[31:SCH_REG_Q_SQ_ALIGN_BITS];
        R_SQ_BASE_HI: sq_base[queue_s1][SQ_BASE_W-1:SQ_LO_W] <= wdata_s1[15:0];
        R_CQ_BASE_LO: cq_base[queue_s1][CQ_LO_W-1:0] <= wdata_s1[31:SCH_REG_Q_CQ_ALIGN_BITS];
        R_CQ_BASE_HI: cq_base[queue_s1][SCH_LINE_W-1:CQ_LO_W] <= wdata_s1[15:0];
        R_SIZE: begin
          sq_log2[queue_s1] <= wdata_s1[SCH_REG_QSIZE_SQ_LOG2_LSB+:LOG2_W];
          cq_log2[queue_s1] <= wdata_s1[SCH_REG_QSIZE_CQ_LOG2_LSB+:LOG2_W];
        end
        R_CTRL: begin
          if (!enable_s1) begin
            sch_reg_q_enable[queue_s1] <= wdata_s1[SCH_REG_QCTRL_ENABLE];
          end
        end
        R_COAL: begin
          coal_count[queue_s1] <= wdata_s1[SCH_REG_QCOAL_COUNT_LSB+:SCH_REG_QCOAL_COUNT_W];
          coal_timer[queue_s1] <= wdata_s1[SCH_REG_QCOAL_TIMER_LSB+:SCH_REG_QCOAL_TIMER_W];
        end
        R_SQ_TAIL: sq_tail[queue_s1] <= value_s1;
        R_CQ_HEAD: cq_head[queue_s1] <= value_s1;
        default: ;
      endcase
    end else if (claim_ok) begin
      sch_reg_q_enable[claim_queue] <= 1'b1;
      sq_tail[claim_queue] <= {INDEX_W{1'b0}};
      cq_head[claim_queue] <= {INDEX_W{1'b0}};
    end
  end

  // Answer and ring the doorbells
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_reg_queue_done <= 1'b0;
      sch_reg_queue_slverr <= 1'b0;
      sch_reg_qm_sqtail_valid <= 1'b0;
      sch_reg_qm_cqhead_valid <= 1'b0;
      sch_reg_cpl_cqhead_valid <= 1'b0;
      sch_reg_qm_sqtail_queue <= 4'd0;
      sch_reg_qm_sqtail_value <= 16'd0;
      sch_reg_qm_cqhead_queue <= 4'd0;
      sch_reg_qm_cqhead_value <= 16'd0;
      sch_reg_cpl_cqhead_queue <= 4'd0;
      sch_reg_cpl_cqhead_value <= 16'd0;
    end else begin
      sch_reg_queue_done <= (valid_s1 && !enable_s1) || claim_end;
      if (valid_s1) begin
        sch_reg_queue_slverr <= refuse_s1;
      end else if (claim_end) begin
        sch_reg_queue_slverr <= sch_reg_claim_lost;
      end
      sch_reg_qm_sqtail_valid  <= apply_s1 && (index_s1 == R_SQ_TAIL);
      sch_reg_qm_cqhead_valid  <= apply_s1 && (index_s1 == R_CQ_HEAD);
      sch_reg_cpl_cqhead_valid <= apply_s1 && (index_s1 == R_CQ_HEAD);
      sch_reg_qm_sqtail_queue  <= queue_s1;
      sch_reg_qm_sqtail_value  <= value_s1;
      sch_reg_qm_cqhead_queue  <= queue_s1;
      sch_reg_qm_cqhead_value  <= value_s1;
      sch_reg_cpl_cqhead_queue <= queue_s1;
      sch_reg_cpl_cqhead_value <= value_s1;
    end
  end

endmodule
