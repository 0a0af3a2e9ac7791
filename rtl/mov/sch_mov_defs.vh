// Mover definitions
//
// Included inside module bodies after sch_defs.vh and sch_fau_defs.vh;
// localparams only.

// Path slots
localparam integer SCH_MOV_SLOTS = 16;
localparam integer SCH_MOV_SLOT_W = 4;
localparam integer SCH_MOV_NODES = 9;
localparam integer SCH_MOV_LEN_W = 4;
localparam integer SCH_MOV_NODE_BUCKETS_W = SCH_MOV_NODES * SCH_BUCKET_W;
localparam integer SCH_MOV_NODE_SLOTS_W = SCH_MOV_NODES * SCH_SLOT_IDX_W;

// Node lists padded to every value of a 4-bit node index
localparam integer SCH_MOV_PAD_NODES = 16;
localparam integer SCH_MOV_PAD_BUCKETS_W = SCH_MOV_PAD_NODES * SCH_BUCKET_W;
localparam integer SCH_MOV_PAD_SLOTS_W = SCH_MOV_PAD_NODES * SCH_SLOT_IDX_W;

// Request tags: bit 4 marks the repair engine, bits 3:0 the path slot or
// the move log line. Bit 5 of a slot's log write alternates from one write to
// the next, so a path's log write can follow the previous path's clear.
localparam integer SCH_MOV_TAG_REPAIR_BIT = 4;
localparam [7:0] SCH_MOV_TAG_REPAIR = 8'h10;
localparam integer SCH_MOV_TAG_TURN_BIT = 5;

// Path slot states
localparam integer SCH_MOV_STATE_W = 4;
localparam [3:0] SCH_MOV_S_IDLE = 4'd0;
localparam [3:0] SCH_MOV_S_LOG = 4'd1;
localparam [3:0] SCH_MOV_S_LOG_WAIT = 4'd2;
localparam [3:0] SCH_MOV_S_READ = 4'd3;
localparam [3:0] SCH_MOV_S_READ_WAIT = 4'd4;
localparam [3:0] SCH_MOV_S_HASH = 4'd5;
localparam [3:0] SCH_MOV_S_HASH_WAIT = 4'd6;
localparam [3:0] SCH_MOV_S_LOCK = 4'd7;
localparam [3:0] SCH_MOV_S_LOCK_WAIT = 4'd8;
localparam [3:0] SCH_MOV_S_OP = 4'd9;
localparam [3:0] SCH_MOV_S_OP_WAIT = 4'd10;
localparam [3:0] SCH_MOV_S_END = 4'd11;
localparam [3:0] SCH_MOV_S_PARK = 4'd12;

// Repair states
localparam integer SCH_MOV_RSTATE_W = 4;
localparam [3:0] SCH_MOV_R_IDLE = 4'd0;
localparam [3:0] SCH_MOV_R_READ = 4'd1;
localparam [3:0] SCH_MOV_R_READ_WAIT = 4'd2;
localparam [3:0] SCH_MOV_R_PAIR = 4'd3;
localparam [3:0] SCH_MOV_R_PAIR_WAIT = 4'd4;
localparam [3:0] SCH_MOV_R_CLEAR = 4'd5;
localparam [3:0] SCH_MOV_R_CLEAR_WAIT = 4'd6;
localparam [3:0] SCH_MOV_R_LOG = 4'd7;
localparam [3:0] SCH_MOV_R_LOG_WAIT = 4'd8;
localparam [3:0] SCH_MOV_R_ERR = 4'd9;
localparam [3:0] SCH_MOV_R_NEXT = 4'd10;
localparam [3:0] SCH_MOV_R_DONE = 4'd11;
