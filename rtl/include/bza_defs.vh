// Bzura-AWC codes and record fields

// Descriptor opcodes
localparam [0:0] BZA_OP_WRITE = 1'b0;
localparam [0:0] BZA_OP_READ = 1'b1;

// Completion status
localparam [2:0] BZA_CPL_OK = 3'd0;
localparam [2:0] BZA_CPL_INVALID = 3'd1;
localparam [2:0] BZA_CPL_READ_ERROR = 3'd2;
localparam [2:0] BZA_CPL_PROGRAM_FAIL = 3'd3;

// Program completion status
localparam [0:0] BZA_PROG_PASS = 1'b0;
localparam [0:0] BZA_PROG_FAIL = 1'b1;

// Release reasons
localparam [2:0] BZA_REL_OVERWRITTEN = 3'd0;
localparam [2:0] BZA_REL_RETIRED = 3'd1;
localparam [2:0] BZA_REL_ROLLED_BACK = 3'd2;
localparam [2:0] BZA_REL_GC_SOURCE = 3'd3;
localparam [2:0] BZA_REL_GC_DROPPED = 3'd4;

// GC results
localparam [1:0] BZA_GC_LANDED = 2'd0;
localparam [1:0] BZA_GC_DROPPED = 2'd1;
localparam [1:0] BZA_GC_ERROR = 2'd2;

// Shadow entry states
localparam [1:0] BZA_ENT_FREE = 2'd0;
localparam [1:0] BZA_ENT_PROGRAMMING = 2'd1;
localparam [1:0] BZA_ENT_PROGRAMMED = 2'd2;
localparam [1:0] BZA_ENT_FAILED = 2'd3;

// Unmapped L2P entry and unused record lane
localparam [31:0] BZA_PPA_NONE = 32'hFFFF_FFFF;

// Journal record header fields (beat 0)
localparam [7:0] BZA_REC_MAGIC = 8'hA7;
localparam [1:0] BZA_REC_COMMIT = 2'd1;
localparam [1:0] BZA_REC_GC = 2'd2;
localparam [1:0] BZA_REC_RELEASE = 2'd3;
localparam integer BZA_HDR_MAGIC_LSB = 0;
localparam integer BZA_HDR_TYPE_LSB = 8;
localparam integer BZA_HDR_FLAGS_LSB = 10;
localparam integer BZA_HDR_LEN_LSB = 12;
localparam integer BZA_HDR_COUNT_LSB = 24;
localparam integer BZA_HDR_LPN_LSB = 32;
localparam integer BZA_HDR_SEQ_LSB = 64;
localparam [1:0] BZA_FLAG_SUMMARY = 2'b01;

// RELEASE record section counts (header bits 63:32)
localparam integer BZA_HDR_NRETIRED_LSB = 32;
localparam integer BZA_HDR_NROLLED_LSB = 36;
localparam integer BZA_HDR_NGCDROP_LSB = 48;

// Range-lock read lock classes
localparam [0:0] BZA_RL_HOST = 1'b0;
localparam [0:0] BZA_RL_PREFETCH = 1'b1;

// AXI write IDs and responses
localparam [3:0] BZA_AXI_ID_JOURNAL = 4'd0;
localparam [3:0] BZA_AXI_ID_L2P = 4'd1;
localparam [3:0] BZA_AXI_ID_REPLAY = 4'd2;
localparam [1:0] BZA_AXI_OKAY = 2'b00;
localparam [1:0] BZA_AXI_SLVERR = 2'b10;
localparam [1:0] BZA_AXI_DECERR = 2'b11;
