// Compare unit definitions
//
// Included inside sch_cmp module bodies after sch_defs.vh and
// sch_fau_defs.vh; localparams only.

// Pointer compare jobs and record fetch tags {job, bucket, slot}
localparam integer SCH_CMP_JOBS = 16;
localparam integer SCH_CMP_JOB_W = 4;
localparam integer SCH_CMP_PAIR_SLOTS = 16;
localparam integer SCH_CMP_PAIR_IDX_W = 4;
localparam integer SCH_CMP_FP_W = 4;

// Queue depths
localparam integer SCH_CMP_RES_DEPTH = 8;
localparam integer SCH_CMP_RES_COUNT_W = 4;
localparam integer SCH_CMP_FETCH_DEPTH = 4;
localparam integer SCH_CMP_FETCH_COUNT_W = 3;

// Key store row: key bytes, then the key length
localparam integer SCH_CMP_KEYROW_W = 519;
localparam integer SCH_CMP_KEYROW_LEN_LSB = 512;

// Record fetch list entry: line data, hit mask, bucket, job
localparam integer SCH_CMP_FL_MASK_LSB = 512;
localparam integer SCH_CMP_FL_BUCKET_BIT = 520;
localparam integer SCH_CMP_FL_JOB_LSB = 521;
localparam integer SCH_CMP_FL_W = 525;

// Result record, as presented on sch_cmp_ctx_rsp
localparam integer SCH_CMP_RES_FP_LSB = 0;
localparam integer SCH_CMP_RES_FREE_SLOT_LSB = 4;
localparam integer SCH_CMP_RES_FREE_BUCKET_BIT = 7;
localparam integer SCH_CMP_RES_FREE_BIT = 8;
localparam integer SCH_CMP_RES_DUP_DATA_LSB = 9;
localparam integer SCH_CMP_RES_DUP_SLOT_LSB = 137;
localparam integer SCH_CMP_RES_DUP_BUCKET_BIT = 140;
localparam integer SCH_CMP_RES_DUP_BIT = 141;
localparam integer SCH_CMP_RES_HIT_DATA_LSB = 142;
localparam integer SCH_CMP_RES_HIT_SLOT_LSB = 270;
localparam integer SCH_CMP_RES_HIT_BUCKET_BIT = 273;
localparam integer SCH_CMP_RES_HIT_BIT = 274;
localparam integer SCH_CMP_RES_STATUS_LSB = 275;
localparam integer SCH_CMP_RES_CTX_LSB = 278;
localparam integer SCH_CMP_RES_W = 285;
