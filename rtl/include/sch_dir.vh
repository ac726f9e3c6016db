// Directory entry, snoop filter row and internal id encodings
// Each unit uses only some of these constants
/* verilator lint_off UNUSEDPARAM */

// Snoop filter entry states. BROKEN marks a way lost to a double-bit error.
localparam SF_STATE_W = 2;
localparam [SF_STATE_W-1:0] SF_INVALID = 2'd0;
localparam [SF_STATE_W-1:0] SF_SHARED = 2'd1;
localparam [SF_STATE_W-1:0] SF_EXCL = 2'd2;
localparam [SF_STATE_W-1:0] SF_BROKEN = 2'd3;

// Sharer class kept with each entry so victim choice needs no popcount
localparam SF_CLASS_W = 2;
localparam [SF_CLASS_W-1:0] SF_CLASS_ONE = 2'd0;
localparam [SF_CLASS_W-1:0] SF_CLASS_TWO = 2'd1;
localparam [SF_CLASS_W-1:0] SF_CLASS_MANY = 2'd2;

// Entry payload fields, tag on top. The tag width depends on SF_SETS, so the
// entry is {tag, state, class, sharers} with the low fields at fixed positions.
localparam SF_SHARERS_LSB = 0;
localparam SF_CLASS_LSB = AGENTS;
localparam SF_STATE_LSB = AGENTS + SF_CLASS_W;
localparam SF_TAG_LSB = AGENTS + SF_CLASS_W + SF_STATE_W;

// Memory request classes, in priority order
localparam MEM_CLASS_W = 2;
localparam [MEM_CLASS_W-1:0] MEM_CLASS_HOME = 2'd0;
localparam [MEM_CLASS_W-1:0] MEM_CLASS_RECOVERY = 2'd1;
localparam [MEM_CLASS_W-1:0] MEM_CLASS_MIRROR = 2'd2;

// Memory request tags: home ids 0 to 71, mirror role tags have the top bit set
localparam MEM_TAG_W = 8;
localparam MEM_TAG_MIRROR_BIT = 7;
/* verilator lint_on UNUSEDPARAM */
