// Far-atomic datapath definitions
//
// Included inside module bodies after sch_defs.vh; localparams only.

// Line code
localparam integer SCH_FAU_DP_WORDS = SCH_DATA_W / 64;
localparam integer SCH_FAU_DP_CODE_W = SCH_FAU_DP_WORDS * 72;

// Response and post queues
localparam integer SCH_FAU_DP_RSP_DEPTH = 7;
localparam integer SCH_FAU_DP_POST_DEPTH = 7;
localparam integer SCH_FAU_DP_QUEUE_COUNT_W = 3;

// Write acknowledgment table
localparam integer SCH_FAU_DP_ACKS = 64;
localparam integer SCH_FAU_DP_ACK_ID_W = 6;

// Acknowledgment kinds
localparam integer SCH_FAU_DP_AK_W = 3;
localparam [2:0] SCH_FAU_DP_AK_NORMAL = 3'd0;
localparam [2:0] SCH_FAU_DP_AK_WRBACK = 3'd1;
localparam [2:0] SCH_FAU_DP_AK_COPY = 3'd2;
localparam [2:0] SCH_FAU_DP_AK_CLEAR = 3'd3;
localparam [2:0] SCH_FAU_DP_AK_RESTORE = 3'd4;
localparam [2:0] SCH_FAU_DP_AK_REVERT = 3'd5;
localparam [2:0] SCH_FAU_DP_AK_REVERT_SRC = 3'd6;
localparam [2:0] SCH_FAU_DP_AK_STAY = 3'd7;

// Inject kinds of a move pass. A rewrite of a failed clear is a clear again.
localparam [1:0] SCH_FAU_DP_IK_CLEAR = 2'd0;
localparam [1:0] SCH_FAU_DP_IK_REVERT_SRC = 2'd1;
localparam [1:0] SCH_FAU_DP_IK_RESTORE = 2'd2;
localparam [1:0] SCH_FAU_DP_IK_REVERT = 2'd3;
