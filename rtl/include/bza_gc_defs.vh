// Bzura-GC codes

// Superblock states
localparam [2:0] BZA_GC_ABSENT = 3'd0;
localparam [2:0] BZA_GC_FREE = 3'd1;
localparam [2:0] BZA_GC_OPEN = 3'd2;
localparam [2:0] BZA_GC_SEALED = 3'd3;
localparam [2:0] BZA_GC_VICTIM = 3'd4;
localparam [2:0] BZA_GC_ERASING = 3'd5;
localparam [2:0] BZA_GC_STUCK = 3'd6;
localparam [2:0] BZA_GC_BAD = 3'd7;

// Table request operations
localparam [2:0] BZA_GC_OP_READ = 3'd0;
localparam [2:0] BZA_GC_OP_SET = 3'd1;
localparam [2:0] BZA_GC_OP_WRITE = 3'd2;
localparam [2:0] BZA_GC_OP_ADD = 3'd3;
localparam [2:0] BZA_GC_OP_RETIRE = 3'd4;

// Expected-state masks, one bit per state
localparam [7:0] BZA_GC_ANY_STATE = 8'hFF;

// Release reasons, as at the Bzura-AWC release port
localparam [2:0] BZA_GC_REL_OVERWRITTEN = 3'd0;
localparam [2:0] BZA_GC_REL_RETIRED = 3'd1;
localparam [2:0] BZA_GC_REL_ROLLED_BACK = 3'd2;
localparam [2:0] BZA_GC_REL_GC_SOURCE = 3'd3;
localparam [2:0] BZA_GC_REL_GC_DROPPED = 3'd4;

// Remap answers, as at the Bzura-AWC GC port
localparam [1:0] BZA_GC_LANDED = 2'd0;
localparam [1:0] BZA_GC_DROPPED = 2'd1;
localparam [1:0] BZA_GC_ERROR = 2'd2;

// Flash operations and completion status
localparam [1:0] BZA_GC_FOP_LOAD_P2L = 2'd0;
localparam [1:0] BZA_GC_FOP_COPY = 2'd1;
localparam [1:0] BZA_GC_FOP_ERASE = 2'd2;
localparam [1:0] BZA_GC_FST_PASS = 2'd0;
localparam [1:0] BZA_GC_FST_READ_FAIL = 2'd1;
localparam [1:0] BZA_GC_FST_PROGRAM_FAIL = 2'd2;
localparam [1:0] BZA_GC_FST_ERASE_FAIL = 2'd3;

// Flash tags
// A COPY carries its in-flight entry in the low bits with bit 8 clear.
localparam [8:0] BZA_GC_FTAG_LOAD_P2L = 9'h100;
localparam [8:0] BZA_GC_FTAG_ERASE = 9'h101;

// Unmapped L2P entry and empty summary entry
localparam [31:0] BZA_GC_NONE = 32'hFFFF_FFFF;

// AXI read IDs
// Summary bursts use IDs 0 to 3 and filter reads IDs 4 to 15.
localparam [3:0] BZA_GC_FLT_ID_BASE = 4'd4;
localparam [1:0] BZA_GC_AXI_OKAY = 2'b00;

// Error log codes
localparam [4:0] BZA_GC_E_COUNT_LIMIT = 5'd1;
localparam [4:0] BZA_GC_E_RELEASE_STATE = 5'd2;
localparam [4:0] BZA_GC_E_SEAL_STATE = 5'd3;
localparam [4:0] BZA_GC_E_FREE_REFUSED = 5'd4;
localparam [4:0] BZA_GC_E_WRITE_REFUSED = 5'd5;
localparam [4:0] BZA_GC_E_FREE_FIFO_FULL = 5'd6;
localparam [4:0] BZA_GC_E_UNKNOWN_FTAG = 5'd7;
localparam [4:0] BZA_GC_E_UNKNOWN_RTAG = 5'd8;
localparam [4:0] BZA_GC_E_REMAP_ERROR = 5'd9;
localparam [4:0] BZA_GC_E_COPY_READ_FAIL = 5'd10;
localparam [4:0] BZA_GC_E_COPY_RETRY = 5'd11;
localparam [4:0] BZA_GC_E_P2L_FAIL = 5'd12;
localparam [4:0] BZA_GC_E_AXI_READ = 5'd13;
localparam [4:0] BZA_GC_E_STUCK = 5'd14;
localparam [4:0] BZA_GC_E_ERASE_FAIL = 5'd15;
