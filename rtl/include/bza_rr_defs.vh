// Bzura-RR codes

// Result status
localparam [1:0] BZA_RR_RETRY_OK = 2'd0;
localparam [1:0] BZA_RR_SOFT_OK = 2'd1;
localparam [1:0] BZA_RR_UNCORRECTABLE = 2'd2;
localparam [1:0] BZA_RR_READ_FAIL = 2'd3;

// Request flags
localparam integer BZA_RR_FLAG_NO_SOFT = 0;
localparam integer BZA_RR_FLAG_NO_HISTORY_UPDATE = 1;

// Read status on the last beat
localparam BZA_RR_RD_PASS = 1'b0;
localparam BZA_RR_RD_FAIL = 1'b1;

// Error log codes
localparam [4:0] BZA_RR_ERR_STRAY = 5'd1;
localparam [4:0] BZA_RR_ERR_LENGTH = 5'd2;
localparam [4:0] BZA_RR_ERR_READ_FAIL = 5'd3;
localparam [4:0] BZA_RR_ERR_UNCORRECTABLE = 5'd4;

// Posterior bank owners
localparam [1:0] BZA_RR_OWN_FREE = 2'd0;
localparam [1:0] BZA_RR_OWN_LOAD = 2'd1;
localparam [1:0] BZA_RR_OWN_DEC = 2'd2;
localparam [1:0] BZA_RR_OWN_OUT = 2'd3;

// Identification
localparam [31:0] BZA_RR_ID = 32'hB2A7_7201;
