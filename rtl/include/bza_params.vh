// Bzura-AWC sizes and widths

// Command and range
localparam integer BZA_LPN_W = 32;
localparam integer BZA_PPA_W = 32;
localparam integer BZA_HTAG_W = 16;
localparam integer BZA_COUNT_W = 6;
localparam integer BZA_CHUNK_MUS = 32;
localparam integer BZA_MU_OFF_W = 5;
localparam integer BZA_CHUNK_W = BZA_LPN_W - BZA_MU_OFF_W;
localparam integer BZA_LANES = 4;
localparam integer BZA_GROUPS = 8;
localparam integer BZA_GROUP_W = 3;
localparam integer BZA_ROW_BITS = BZA_LANES * BZA_PPA_W;

// Slots and shadow map
localparam integer BZA_SLOTS = 64;
localparam integer BZA_SLOT_W = 6;
localparam integer BZA_ROWS = 512;
localparam integer BZA_ROW_W = 9;
localparam integer BZA_ROWCNT_W = 10;
localparam integer BZA_PTAG_W = 11;
localparam integer BZA_ROWLIST_W = BZA_GROUPS * BZA_ROW_W;

// Range lock tables
localparam integer BZA_RLOCKS = 8;
localparam integer BZA_RLOCK_W = 3;
localparam integer BZA_READ_RETRY = 4;
localparam integer BZA_WINDOWS = 8;
localparam integer BZA_WIN_W = 3;

// Journal
localparam integer BZA_SEQ_W = 64;
localparam integer BZA_RING_BEATS = 16384;
localparam integer BZA_RING_OFF_W = 14;
localparam integer BZA_REC_LEN_W = 12;
localparam integer BZA_APPLY_BACKLOG = 16;
localparam integer BZA_RETIRE_DEPTH = 8;
localparam integer BZA_GC_QUEUE_DEPTH = 4;
localparam integer BZA_SUMMARY_RESERVE = 2 + BZA_GROUPS * BZA_SLOTS + (BZA_RETIRE_DEPTH + 3) / 4 + (BZA_GC_QUEUE_DEPTH + 3) / 4;

// Apply engine
localparam integer BZA_HISTORY = 8;
localparam integer BZA_HIST_W = 3;

// GC port
localparam integer BZA_GC_TAG_W = 8;

// Program tracker
localparam integer BZA_RETRY_W = 4;
localparam integer BZA_RETRY_DEFAULT = 3;

// Power-loss controller
localparam integer BZA_DEBOUNCE_W = 8;
localparam integer BZA_DEBOUNCE_DEFAULT = 32;

// AXI4 master
localparam integer BZA_AXI_ADDR_W = 40;
localparam integer BZA_AXI_DATA_W = 128;
localparam integer BZA_AXI_STRB_W = 16;
localparam integer BZA_AXI_ID_W = 4;
localparam integer BZA_AXI_IDS = 16;
localparam integer BZA_AXI_LEN_W = 8;
localparam integer BZA_AXI_WR_OUTSTANDING = 16;
localparam integer BZA_RTAG_W = 4;

// APB4 slave
localparam integer BZA_APB_ADDR_W = 12;
localparam integer BZA_APB_DATA_W = 32;
