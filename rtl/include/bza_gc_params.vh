// Bzura-GC sizes and widths

// Addresses
localparam integer BZA_GC_PPA_W = 32;
localparam integer BZA_GC_LPN_W = 32;
localparam integer BZA_GC_SB_W = 12;
localparam integer BZA_GC_OFF_W = 20;
localparam integer BZA_GC_SBS = 4096;
localparam integer BZA_GC_PAGES_W = 21;

// Shards
localparam integer BZA_GC_SHARDS = 4;
localparam integer BZA_GC_SHARD_W = 2;
localparam integer BZA_GC_SEQ_W = 64;

// Valid-count table
localparam integer BZA_GC_STATE_W = 3;
localparam integer BZA_GC_CNT_W = 22;
localparam integer BZA_GC_ENTRY_W = BZA_GC_STATE_W + BZA_GC_CNT_W;
localparam integer BZA_GC_LANES = 4;
localparam integer BZA_GC_LANE_W = 2;
localparam integer BZA_GC_ROW_BITS = BZA_GC_LANES * BZA_GC_ENTRY_W;
localparam integer BZA_GC_REL_DEPTH = 8;
localparam integer BZA_GC_BAD_DEPTH = 16;
localparam integer BZA_GC_FREE_CNT_W = 13;

// Table requests
localparam integer BZA_GC_OP_W = 3;
localparam integer BZA_GC_ARG_W = 32;

// Victims and erase
localparam integer BZA_GC_VSLOTS = 2;
localparam integer BZA_GC_ERASE_WAIT = 4;
localparam integer BZA_GC_SETTLE_W = 16;
localparam integer BZA_GC_RESCAN_W = 4;

// Scanner
localparam integer BZA_GC_SUM_BURSTS = 4;
localparam integer BZA_GC_SUM_SLOT_W = 2;
localparam integer BZA_GC_SUM_BEATS = 8;
localparam integer BZA_GC_FILTERS = 12;
localparam integer BZA_GC_FLT_SLOT_W = 4;

// Mover
localparam integer BZA_GC_INFLIGHT = 256;
localparam integer BZA_GC_RTAG_W = 8;
localparam integer BZA_GC_INFLIGHT_W = 9;
localparam integer BZA_GC_RETRY_W = 4;

// Flash port
localparam integer BZA_GC_FTAG_W = 9;
localparam integer BZA_GC_FOP_W = 2;
localparam integer BZA_GC_FSTAT_W = 2;

// Error log and counters
localparam integer BZA_GC_ERR_W = 5;
localparam integer BZA_GC_INFO_W = 32;

// AXI4 read master
localparam integer BZA_GC_AXI_ADDR_W = 40;
localparam integer BZA_GC_AXI_DATA_W = 128;
localparam integer BZA_GC_AXI_ID_W = 4;
localparam integer BZA_GC_AXI_LEN_W = 8;

// APB4 slave and power fail
localparam integer BZA_GC_APB_ADDR_W = 12;
localparam integer BZA_GC_APB_DATA_W = 32;
localparam integer BZA_GC_DEBOUNCE_W = 8;
localparam integer BZA_GC_DEBOUNCE_DEFAULT = 32;
