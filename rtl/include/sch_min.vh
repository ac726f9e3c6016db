// Mirror receiver fields and encodings
// Each unit uses only some of these constants
/* verilator lint_off UNUSEDPARAM */

// Shadow directory entry, tag on top. Every entry of a set that has lost an entry to an
// uncorrectable error carries the lost bit, until the next clear walk.
localparam SHD_VALID_BIT = 0;
localparam SHD_OWNED_BIT = 1;
localparam SHD_OWNER_LSB = 2;
localparam SHD_LOST_BIT = SHD_OWNER_LSB + AGENT_W;
localparam SHD_TAG_LSB = SHD_LOST_BIT + 1;

// Source lists: the 32 agents and the partner home
localparam MIN_SOURCES = AGENTS + 1;
localparam MIN_SRC_W = 6;
localparam [MIN_SRC_W-1:0] MIN_SRC_PARTNER = AGENTS;
localparam MIN_DESC_W = 6;

// Stream queue index and mirror reads open at once
localparam MIN_STREAM_W = 5;
localparam MIN_READS = 4;
localparam MIN_READ_W = 2;

// A held copy can wait at most for the records the home may queue and send ahead of its own
localparam MIN_STALE_AGE = MIRROR_WINDOW + MOUT_QUEUE;
localparam MIN_AGE_W = 6;

// Stream queue entry
localparam REC_OPC_LSB = 0;
localparam REC_XID_LSB = REC_OPC_LSB + SNP_OPC_W;
localparam REC_LINE_LSB = REC_XID_LSB + XID_W;
localparam REC_OWNER_LSB = REC_LINE_LSB + LINE_ADDR_W;
localparam REC_SET_LSB = REC_OWNER_LSB + AGENT_W;
localparam REC_WAY_LSB = REC_SET_LSB + SF_SET_W_MAX;
localparam REC_NODE_LSB = REC_WAY_LSB + WAY_W;
localparam REC_TXN_LSB = REC_NODE_LSB + NODE_W;
localparam REC_W = REC_TXN_LSB + TXN_W;
/* verilator lint_on UNUSEDPARAM */
