// Bzura-RR sizes and widths

// Code
localparam integer BZA_RR_Z = 64;
localparam integer BZA_RR_Z_W = 6;
localparam integer BZA_RR_LAYERS = 16;
localparam integer BZA_RR_LAYER_W = 4;
localparam integer BZA_RR_COLS = 144;
localparam integer BZA_RR_COL_W = 8;
localparam integer BZA_RR_INFO_COLS = 128;
localparam integer BZA_RR_ROW_MAX = 32;
localparam integer BZA_RR_POS_W = 5;

// Codeword beats
localparam integer BZA_RR_DATA_W = 128;
localparam integer BZA_RR_BEATS = 72;
localparam integer BZA_RR_USER_BEATS = 64;
localparam integer BZA_RR_BEAT_W = 7;
localparam integer BZA_RR_USER_BEAT_W = 6;

// Jobs and tags
localparam integer BZA_RR_JOBS = 16;
localparam integer BZA_RR_JOB_W = 4;
localparam integer BZA_RR_READ_W = 3;
localparam integer BZA_RR_TAG_W = 7;
localparam integer BZA_RR_JOB_CNT_W = 5;

// Request and command fields
localparam integer BZA_RR_HOST_TAG_W = 16;
localparam integer BZA_RR_ADDR_W = 48;
localparam integer BZA_RR_DIE_W = 6;
localparam integer BZA_RR_PAGE_W = 2;
localparam integer BZA_RR_PAGES = 4;
localparam integer BZA_RR_FLAGS_W = 2;
localparam integer BZA_RR_OFS_W = 8;
localparam integer BZA_RR_OFFSETS_W = 32;

// Retry walk
localparam integer BZA_RR_STEPS = 16;
localparam integer BZA_RR_STEP_W = 4;
localparam integer BZA_RR_STEPS_W = 5;
localparam integer BZA_RR_RETRY_MAX_W = 4;
localparam integer BZA_RR_SOFT_W = 3;
localparam integer BZA_RR_DELTA_W = 7;
localparam integer BZA_RR_DELTAS_W = 21;
localparam integer BZA_RR_HIST_ENTRIES = 256;
localparam integer BZA_RR_HIST_W = 8;

// Fixed point
localparam integer BZA_RR_LLR_W = 5;
localparam integer BZA_RR_LLR_ROW_W = 40;
localparam integer BZA_RR_APP_W = 8;
localparam integer BZA_RR_MAG_W = 4;
localparam integer BZA_RR_COUNT_W = 3;
localparam integer BZA_RR_HARD_MAG_W = 4;
localparam integer BZA_RR_OFFSET_W = 2;
localparam integer BZA_RR_ITER_W = 5;
localparam integer BZA_RR_SYND_W = 11;
localparam integer BZA_RR_CORR_W = 14;
localparam integer BZA_RR_READS_W = 5;

// Sense buffer rows
localparam integer BZA_RR_ROW_BITS = 384;
localparam integer BZA_RR_SENSE_BANKS = 4;

// Posterior banks
localparam integer BZA_RR_BANKS = 2;
localparam integer BZA_RR_COL_BITS = 512;
localparam integer BZA_RR_BEAT_LLR_BITS = 1024;

// Decoder memories and state slots
localparam integer BZA_RR_POST_DEPTH = 128;
localparam integer BZA_RR_POST_ADDR_W = 7;
localparam integer BZA_RR_VALUE_DEPTH = 64;
localparam integer BZA_RR_VALUE_ADDR_W = 6;
localparam integer BZA_RR_STATE_ROWS = 4;
localparam integer BZA_RR_STATE_ROW_W = 2;
localparam integer BZA_RR_STATE_SLOT_W = 2;

// Error log and counters
localparam integer BZA_RR_ERR_W = 5;
localparam integer BZA_RR_INFO_W = 32;
