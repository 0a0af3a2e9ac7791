// Far-atomic unit, memory and engine request definitions
//
// Included inside module bodies after sch_defs.vh; localparams only.

// Memory client port
localparam integer SCH_MEM_TAG_W = 8;
localparam integer SCH_MEM_ERR_W = 2;
localparam [1:0] SCH_MEM_OK = 2'd0;
localparam [1:0] SCH_MEM_SLVERR = 2'd1;
localparam [1:0] SCH_MEM_POISON = 2'd2;
localparam integer SCH_MEM_RD_PER_PORT = 128;
localparam integer SCH_MEM_WR_PER_PORT = 64;
localparam integer SCH_MEM_AXI_ID_W = 8;
localparam integer SCH_MEM_CLIENT_W = 2;

// AXI4 beat shape fields
localparam integer SCH_AXI_LEN_W = 8;
localparam integer SCH_AXI_SIZE_W = 3;
localparam integer SCH_AXI_BURST_W = 2;

// Host AXI4 slave
localparam integer SCH_HOST_ID_W = 8;
localparam integer SCH_AXI_RESP_W = 2;
localparam [1:0] SCH_AXI_OKAY = 2'b00;
localparam [1:0] SCH_AXI_SLVERR = 2'b10;

// Far-atomic channel
localparam integer SCH_FAR_TAG_W = 6;
localparam integer SCH_FAR_TAGS = 64;
localparam integer SCH_FAR_OP_W = 3;
localparam [2:0] SCH_FAR_CAS64 = 3'd0;
localparam [2:0] SCH_FAR_CAS128 = 3'd1;
localparam [2:0] SCH_FAR_FAA64 = 3'd2;
localparam [2:0] SCH_FAR_SWAP64 = 3'd3;
localparam [2:0] SCH_FAR_READ2 = 3'd4;

// Result status shared by the far-atomic channel and engine responses
localparam integer SCH_FST_W = 3;
localparam [2:0] SCH_FST_OK = 3'd0;
localparam [2:0] SCH_FST_CMP_FAIL = 3'd1;
localparam [2:0] SCH_FST_MEM_ERROR = 3'd2;
localparam [2:0] SCH_FST_POISONED = 3'd3;
localparam [2:0] SCH_FST_BAD_REQUEST = 3'd4;

// Engine request opcodes
localparam integer SCH_EOP_W = 3;
localparam [2:0] SCH_EOP_RD1 = 3'd0;
localparam [2:0] SCH_EOP_RD2 = 3'd1;
localparam [2:0] SCH_EOP_CAS = 3'd2;
localparam [2:0] SCH_EOP_KCU = 3'd3;
localparam [2:0] SCH_EOP_KCC = 3'd4;
localparam [2:0] SCH_EOP_MOVE = 3'd5;

localparam integer SCH_ETAG_W = 8;
localparam integer SCH_SLOTDATA_W = 128;

// Engine MOVE response data: a line of the step could not be written
localparam integer SCH_MOVE_RSP_LOST_BIT = 0;

// Engine request clients
localparam [1:0] SCH_ECL_CTX = 2'd0;
localparam [1:0] SCH_ECL_BFS = 2'd1;
localparam [1:0] SCH_ECL_MOV = 2'd2;

// Sizes of sch_fau at its parameter defaults, for the units that depend on them
localparam integer SCH_FAU_LCT_ENTRIES = 128;
localparam integer SCH_FAU_HOST_RESERVE = 16;
localparam integer SCH_FAU_LINES = 256;
localparam integer SCH_FAU_RMW_GAP = 4;
localparam integer SCH_FAU_CLEAR_RETRIES = 3;

// Table maintenance requests from sch_reg
localparam integer SCH_MNT_OP_W = 2;
localparam [1:0] SCH_MNT_FLUSH = 2'd0;
localparam [1:0] SCH_MNT_INVALIDATE = 2'd1;
localparam [1:0] SCH_MNT_CLAIM = 2'd2;
localparam integer SCH_ECC_INJECT_W = 2;

// Regions that the engine writes outside the serialization point
localparam integer SCH_QLOG2_W = 5;
localparam integer SCH_SQ_ENTRY_LINES_LOG2 = 1;
localparam integer SCH_CQ_ENTRIES_LINE_LOG2 = 2;
localparam integer SCH_STASH_LINES_LOG2 = 3;
localparam integer SCH_STASH_BASE_W = SCH_LINE_W - SCH_STASH_LINES_LOG2;
localparam integer SCH_MOVE_LOG_LINES_LOG2 = 4;
