// APB register offsets, fields and error codes
// Each unit uses only some of these constants
/* verilator lint_off UNUSEDPARAM */

localparam [APB_ADDR_W-1:0] REG_ID = 12'h000;
localparam [APB_ADDR_W-1:0] REG_BUILD = 12'h004;
localparam [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
localparam [APB_ADDR_W-1:0] REG_STATUS = 12'h00C;
localparam [APB_ADDR_W-1:0] REG_NEARBY_MASK = 12'h010;
localparam [APB_ADDR_W-1:0] REG_PROGRESS_TIMEOUT = 12'h014;
localparam [APB_ADDR_W-1:0] REG_RSV_TIMEOUT = 12'h018;
localparam [APB_ADDR_W-1:0] REG_STARVE_BOUND = 12'h01C;
localparam [APB_ADDR_W-1:0] REG_MIRROR_TIMEOUT = 12'h020;
localparam [APB_ADDR_W-1:0] REG_ERR_THRESHOLD = 12'h024;
localparam [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h030;
localparam [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h034;
localparam [APB_ADDR_W-1:0] REG_ERRLOG_STATUS = 12'h040;
localparam [APB_ADDR_W-1:0] REG_ERRLOG_CODE = 12'h044;
localparam [APB_ADDR_W-1:0] REG_ERRLOG_ADDR_LO = 12'h048;
localparam [APB_ADDR_W-1:0] REG_ERRLOG_ADDR_HI = 12'h04C;
localparam [APB_ADDR_W-1:0] REG_ERRLOG_POP = 12'h050;
localparam [APB_ADDR_W-1:0] REG_FIRST_CODE = 12'h060;
localparam [APB_ADDR_W-1:0] REG_FIRST_ADDR_LO = 12'h064;
localparam [APB_ADDR_W-1:0] REG_FIRST_ADDR_HI = 12'h068;
localparam [APB_ADDR_W-1:0] REG_FIRST_CLEAR = 12'h06C;
localparam [APB_ADDR_W-1:0] REG_ECC_INJECT = 12'h0D0;
localparam [APB_ADDR_W-1:0] REG_ERR_COUNT_CLEAR = 12'h0FC;
localparam [APB_ADDR_W-1:0] REG_ERR_COUNT_BASE = 12'h100;

// Reset values
localparam [31:0] REG_ID_VALUE = 32'h5C1A_0001;
localparam [TIMER_W-1:0] PROGRESS_TIMEOUT_RESET = 20'd65536;
localparam [TIMER_W-1:0] RSV_TIMEOUT_RESET = 20'd1024;
localparam [TIMER_W-1:0] STARVE_BOUND_RESET = 20'd64;
localparam [TIMER_W-1:0] MIRROR_TIMEOUT_RESET = 20'd65536;

// BUILD fields
localparam BUILD_MIRROR_BIT = 0;
localparam BUILD_AMO_BIT = 1;
localparam BUILD_DCT_BIT = 2;
localparam BUILD_SET_LOG2_LSB = 4;
localparam BUILD_TRACKERS_LSB = 8;

// CTRL fields. FAILOVER_START and MIRROR_ABORT read as zero.
localparam CTRL_MIRROR_ON_BIT = 0;
localparam CTRL_FAILOVER_START_BIT = 1;
localparam CTRL_MIRROR_ABORT_BIT = 2;
localparam CTRL_FILL_EN_BIT = 3;

// STATUS fields
localparam STATUS_INIT_DONE_BIT = 0;
localparam STATUS_MIRROR_ACTIVE_BIT = 1;
localparam STATUS_MIRROR_DRAINING_BIT = 2;
localparam STATUS_FAILOVER_DRAINING_BIT = 3;
localparam STATUS_HANDED_OVER_BIT = 4;
localparam STATUS_PROMOTED_BIT = 5;
localparam STATUS_SLICE_ID_LSB = 8;
localparam STATUS_PARTNER_ID_LSB = 12;
localparam STATUS_OPEN_TRACKERS_LSB = 16;

// Interrupt status and enable bits
localparam IRQ_W = 9;
localparam IRQ_ERR_LOGGED = 0;
localparam IRQ_LOG_OVERFLOW = 1;
localparam IRQ_SF_UNCORRECTABLE = 2;
localparam IRQ_TRK_TIMEOUT = 3;
localparam IRQ_MEM_POISON = 4;
localparam IRQ_MIRROR_TIMEOUT = 5;
localparam IRQ_FAILOVER_DONE = 6;
localparam IRQ_MIRROR_OFF_DONE = 7;
localparam IRQ_FAILOVER_REFUSED = 8;

// Error log
localparam ERRLOG_DEPTH = 8;
localparam ERRLOG_STATUS_VALID_BIT = 0;
localparam ERRLOG_STATUS_OVERFLOW_BIT = 1;
localparam ERRLOG_STATUS_COUNT_LSB = 4;
localparam ERRLOG_CODE_LSB = 0;
localparam ERRLOG_NODE_LSB = 8;
localparam ERRLOG_ID_LSB = 16;
localparam ERR_COUNTERS = 32;
localparam ERR_COUNT_W = 16;

// ECC injection, applied to the entry of the next snoop filter write
localparam ECC_INJECT_ARM_BIT = 0;
localparam ECC_INJECT_DOUBLE_BIT = 1;
localparam ECC_INJECT_BIT_A_LSB = 2;
localparam ECC_INJECT_BIT_B_LSB = 9;
localparam ECC_BIT_INDEX_W = 7;

// Error codes, shared by the log, the counters and every unit's error port
localparam ERR_CODE_W = 6;
localparam [ERR_CODE_W-1:0] ERR_REQ_MALFORMED = 6'd1;
localparam [ERR_CODE_W-1:0] ERR_REQ_WRONG_SLICE = 6'd2;
localparam [ERR_CODE_W-1:0] ERR_REQ_TOO_MANY = 6'd3;
localparam [ERR_CODE_W-1:0] ERR_RSP_UNEXPECTED = 6'd4;
localparam [ERR_CODE_W-1:0] ERR_DAT_UNEXPECTED = 6'd5;
localparam [ERR_CODE_W-1:0] ERR_SNP_UNEXPECTED = 6'd6;
localparam [ERR_CODE_W-1:0] ERR_SF_CORRECTED = 6'd7;
localparam [ERR_CODE_W-1:0] ERR_SF_UNCORRECTABLE = 6'd8;
localparam [ERR_CODE_W-1:0] ERR_TRK_TIMEOUT = 6'd9;
localparam [ERR_CODE_W-1:0] ERR_RSV_TIMEOUT = 6'd10;
localparam [ERR_CODE_W-1:0] ERR_MEM_POISON = 6'd11;
localparam [ERR_CODE_W-1:0] ERR_MEM_SLVERR = 6'd12;
localparam [ERR_CODE_W-1:0] ERR_MEM_DECERR = 6'd13;
localparam [ERR_CODE_W-1:0] ERR_POISON_FORWARDED = 6'd14;
localparam [ERR_CODE_W-1:0] ERR_MIRROR_ABORT = 6'd15;
localparam [ERR_CODE_W-1:0] ERR_MIRROR_FILL_FAIL = 6'd16;
localparam [ERR_CODE_W-1:0] ERR_MEM_WRITE_ERROR = 6'd17;
localparam [ERR_CODE_W-1:0] ERR_FAILOVER_REFUSED = 6'd18;

// Error event port carried from every unit to sch_ras
localparam ERR_ID_W = 8;

// Reasons in the ID of a FAILOVER_REFUSED event
localparam [ERR_ID_W-1:0] ERR_ID_REFUSED_START = 8'd0;
localparam [ERR_ID_W-1:0] ERR_ID_REFUSED_ANSWER = 8'd1;
localparam [ERR_ID_W-1:0] ERR_ID_REFUSED_YIELD = 8'd2;
localparam ERR_EVENT_W = ERR_CODE_W + ADDR_W + NODE_W + ERR_ID_W;
localparam ERR_SRC_INGRESS = 0;
localparam ERR_SRC_PIPE = 1;
localparam ERR_SRC_SF = 2;
localparam ERR_SRC_TRK = 3;
localparam ERR_SRC_SNP = 4;
localparam ERR_SRC_MEM = 5;
localparam ERR_SRC_EGRESS = 6;
localparam ERR_SRC_MIRROR = 7;
localparam ERR_SRCS = 8;
/* verilator lint_on UNUSEDPARAM */
