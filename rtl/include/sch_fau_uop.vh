// Far-atomic unit internal request codes
//
// Included inside sch_fau submodule bodies; localparams only.

// Response ID of a front-end, wide enough for an engine client and tag
localparam integer SCH_FAU_RID_W = 10;

// Request sources, also the arrival round-robin order
localparam [1:0] SCH_FAU_SRC_HOST = 2'd0;
localparam [1:0] SCH_FAU_SRC_FAR = 2'd1;
localparam [1:0] SCH_FAU_SRC_ENG = 2'd2;

// Waiting slots of the allocation stage, numbered {src[1], slot}: host 0 to 3,
// far-atomic 4 to 7, engine 8 to 15
localparam integer SCH_FAU_WAIT_SLOTS = 16;
localparam integer SCH_FAU_WAIT_SLOT_W = 4;

// Unified request opcodes
localparam integer SCH_UOP_W = 4;
localparam [3:0] SCH_UOP_READ = 4'd0;
localparam [3:0] SCH_UOP_WRITE = 4'd1;
localparam [3:0] SCH_UOP_CAS64 = 4'd2;
localparam [3:0] SCH_UOP_CAS128 = 4'd3;
localparam [3:0] SCH_UOP_FAA64 = 4'd4;
localparam [3:0] SCH_UOP_SWAP64 = 4'd5;
localparam [3:0] SCH_UOP_READ2 = 4'd6;
localparam [3:0] SCH_UOP_RD1 = 4'd7;
localparam [3:0] SCH_UOP_RD2 = 4'd8;
localparam [3:0] SCH_UOP_CAS = 4'd9;
localparam [3:0] SCH_UOP_KCU = 4'd10;
localparam [3:0] SCH_UOP_KCC = 4'd11;
localparam [3:0] SCH_UOP_MOVE = 4'd12;
localparam [3:0] SCH_UOP_WRBACK = 4'd13;
