// Port and register encodings of "Scilla-HN interface", written by hand from that document
#pragma once

// Parameters and ports
constexpr long long SF_WAYS = 16;
constexpr long long SLICE_NODE_BASE = 32;
constexpr long long SNP_W = 166;
constexpr long long RSP_W = 165;
constexpr long long DAT_W = 346;

// Fabric channels and credits, Data beats
constexpr long long BEATS = 2;
constexpr long long LINE_BYTES = 64;
constexpr long long WORD_W = 64;

// Flit layouts
constexpr long long ADDR_W = 52;
constexpr long long LINE_OFS_W = 6;
constexpr long long NODE_W = 6;
constexpr long long TXN_W = 8;
constexpr long long XID_W = 7;

// Flit layouts, REQ flit
constexpr long long REQ_OPC_LSB = 0;
constexpr long long REQ_OPC_W = 4;
constexpr long long REQ_SRC_LSB = 4;
constexpr long long REQ_TGT_LSB = 10;
constexpr long long REQ_TXN_LSB = 16;
constexpr long long REQ_ADDR_LSB = 24;
constexpr long long REQ_RESEND_LSB = 76;
constexpr long long REQ_RSV_TRK_LSB = 77;
constexpr long long TRK_W = 6;
constexpr long long REQ_AMO_OP_LSB = 83;
constexpr long long REQ_AMO_OP_W = 4;
constexpr long long REQ_MASK_LSB = 87;
constexpr long long MASK_W = 64;
constexpr long long REQ_OPA_LSB = 151;
constexpr long long REQ_OPB_LSB = 215;

// Flit layouts, SNP flit
constexpr long long SNP_OPC_LSB = 0;
constexpr long long SNP_OPC_W = 5;
constexpr long long SNP_SRC_LSB = 5;
constexpr long long SNP_TGT_LSB = 11;
constexpr long long SNP_VEC_LSB = 17;
constexpr long long AGENTS = 32;
constexpr long long SNP_XID_LSB = 49;
constexpr long long SNP_ADDR_LSB = 56;
constexpr long long SNP_MIRRORED_LSB = 108;
constexpr long long SNP_FWD_NODE_LSB = 109;
constexpr long long SNP_FWD_TXN_LSB = 115;
constexpr long long SNP_FWD_STATE_LSB = 123;
constexpr long long SNP_SEQ_LSB = 125;
constexpr long long SEQ_W = 6;
constexpr long long SNP_REC_OWNER_LSB = 131;
constexpr long long SNP_REC_SET_LSB = 137;
constexpr long long SF_SET_W_MAX = 11;
constexpr long long SNP_REC_WAY_LSB = 148;
constexpr long long WAY_W = 4;
constexpr long long SNP_REC_NODE_LSB = 152;
constexpr long long SNP_REC_TXN_LSB = 158;

// Flit layouts, RSP flit
constexpr long long RSP_OPC_LSB = 0;
constexpr long long RSP_OPC_W = 5;
constexpr long long RSP_SRC_LSB = 5;
constexpr long long RSP_TGT_LSB = 11;
constexpr long long RSP_TXN_LSB = 17;
constexpr long long RSP_XID_LSB = 25;
constexpr long long RSP_ADDR_LSB = 32;
constexpr long long RSP_VICTIM_SENT_LSB = 84;
constexpr long long RSP_POISON_LSB = 85;
constexpr long long RSP_ERR_LSB = 86;
constexpr long long RSP_ERR_W = 3;
constexpr long long RSP_NODE_LSB = 89;
constexpr long long RSP_CREDITS_LSB = 95;
constexpr long long CREDIT_W = 6;
constexpr long long RSP_VALUE_LSB = 101;

// Flit layouts, DAT flit
constexpr long long DAT_OPC_LSB = 0;
constexpr long long DAT_OPC_W = 5;
constexpr long long DAT_SRC_LSB = 5;
constexpr long long DAT_TGT_LSB = 11;
constexpr long long DAT_TXN_LSB = 17;
constexpr long long DAT_XID_LSB = 25;
constexpr long long DAT_ADDR_LSB = 32;
constexpr long long DAT_BEAT_LSB = 84;
constexpr long long DAT_HDR_ONLY_LSB = 85;
constexpr long long DAT_STATE_LSB = 86;
constexpr long long DAT_STATE_W = 2;
constexpr long long DAT_MIRRORED_LSB = 88;
constexpr long long DAT_POISON_LSB = 89;
constexpr long long DAT_DATA_LSB = 90;
constexpr long long DATA_W = 256;

// Flit layouts, DAT flit, DAT_STATE values
constexpr long long GRANT_I = 0;
constexpr long long GRANT_S = 1;
constexpr long long GRANT_E = 2;
constexpr long long GRANT_M = 3;

// Opcodes, REQ opcodes
constexpr long long REQ_RD_SHARED = 1;
constexpr long long REQ_RD_OWN = 2;
constexpr long long REQ_UPGRADE = 3;
constexpr long long REQ_CLEAN_EVICT = 4;
constexpr long long REQ_RD_IO = 5;
constexpr long long REQ_WR_IO = 6;
constexpr long long REQ_AMO = 7;

// Opcodes, AMO operations
constexpr long long AMO_ADD = 0;
constexpr long long AMO_AND = 1;
constexpr long long AMO_OR = 2;
constexpr long long AMO_XOR = 3;
constexpr long long AMO_SWAP = 4;
constexpr long long AMO_CAS = 5;
constexpr long long AMO_SMIN = 6;
constexpr long long AMO_SMAX = 7;
constexpr long long AMO_UMIN = 8;
constexpr long long AMO_UMAX = 9;

// Opcodes, SNP opcodes
constexpr long long SNP_INV = 1;
constexpr long long SNP_DGD = 2;
constexpr long long SNP_INV_FWD = 3;
constexpr long long SNP_DGD_FWD = 4;
constexpr long long REC_INV = 16;
constexpr long long REC_GRANT = 17;
constexpr long long REC_OWNER_SNOOP = 18;
constexpr long long REC_FILL = 19;
constexpr long long REC_FETCH = 20;
constexpr long long REC_HOME_WRITE = 21;
constexpr long long REC_STOP = 22;
constexpr long long REC_HANDOVER = 23;

// Opcodes, RSP opcodes
constexpr long long RSP_INV_ACK = 1;
constexpr long long RSP_DGD_ACK = 2;
constexpr long long RSP_COMP_ACK = 3;
constexpr long long RSP_UPGRADE_ACK = 4;
constexpr long long RSP_RETRY = 5;
constexpr long long RSP_RETRY_GRANT = 6;
constexpr long long RSP_WR_PULL = 7;
constexpr long long RSP_AMO_RESP = 8;
constexpr long long RSP_ERR_RESP = 9;
constexpr long long RSP_MIRROR_ACK = 10;
constexpr long long RSP_FILL_FAIL = 11;
constexpr long long RSP_WR_DONE = 12;
constexpr long long RSP_HANDOVER_REFUSED = 13;

// Opcodes, DAT opcodes
constexpr long long DAT_DATA_ACK = 1;
constexpr long long DAT_OWN_ACK = 2;
constexpr long long DAT_VICTIM_WB = 3;
constexpr long long DAT_INV_WB = 4;
constexpr long long DAT_DGD_WB = 5;
constexpr long long DAT_FWD_DATA = 6;
constexpr long long DAT_IO_RD_DATA = 7;
constexpr long long DAT_IO_WR_DATA = 8;
constexpr long long DAT_FILL_DATA = 9;
constexpr long long DAT_RECOVERY_DATA = 10;
constexpr long long DAT_HOME_DATA = 11;

// Request checks
constexpr long long LINE_ADDR_W = 46;

// Snoops
constexpr long long TRACKERS = 64;
constexpr long long EVICT_XID_BASE = 64;

// Agent rules
constexpr long long MAX_OPEN_PER_AGENT = 8;

// Retry
constexpr long long PARK_ENTRIES = 32;

// Meeting on one line
constexpr long long EVICT_ENTRIES = 8;

// Memory interface
constexpr long long AXI_MIRROR_BIT = 52;
constexpr long long MEM_READS = 32;
constexpr long long MEM_WRITES = 16;

// Registers, register map
constexpr long long REG_ID = 0x000;
constexpr long long REG_BUILD = 0x004;
constexpr long long REG_CTRL = 0x008;
constexpr long long REG_STATUS = 0x00C;
constexpr long long REG_NEARBY_MASK = 0x010;
constexpr long long REG_PROGRESS_TIMEOUT = 0x014;
constexpr long long REG_RSV_TIMEOUT = 0x018;
constexpr long long REG_STARVE_BOUND = 0x01C;
constexpr long long REG_MIRROR_TIMEOUT = 0x020;
constexpr long long REG_ERR_THRESHOLD = 0x024;
constexpr long long REG_IRQ_STATUS = 0x030;
constexpr long long REG_IRQ_ENABLE = 0x034;
constexpr long long REG_ERRLOG_STATUS = 0x040;
constexpr long long REG_ERRLOG_CODE = 0x044;
constexpr long long REG_ERRLOG_ADDR_LO = 0x048;
constexpr long long REG_ERRLOG_ADDR_HI = 0x04C;
constexpr long long REG_ERRLOG_POP = 0x050;
constexpr long long REG_ECC_INJECT = 0x0D0;
constexpr long long REG_ERR_COUNT_BASE = 0x100;
constexpr long long ERR_COUNTERS = 32;
constexpr long long REG_ID_VALUE = 0x5C1A0001;

// Registers, BUILD fields
constexpr long long BUILD_MIRROR_BIT = 0;
constexpr long long BUILD_AMO_BIT = 1;
constexpr long long BUILD_DCT_BIT = 2;
constexpr long long BUILD_SET_LOG2_LSB = 4;
constexpr long long BUILD_TRACKERS_LSB = 8;

// Registers, CTRL fields
constexpr long long CTRL_MIRROR_ON_BIT = 0;
constexpr long long CTRL_FAILOVER_START_BIT = 1;
constexpr long long CTRL_MIRROR_ABORT_BIT = 2;
constexpr long long CTRL_FILL_EN_BIT = 3;

// Registers, STATUS fields
constexpr long long STATUS_INIT_DONE_BIT = 0;
constexpr long long STATUS_MIRROR_ACTIVE_BIT = 1;
constexpr long long STATUS_MIRROR_DRAINING_BIT = 2;
constexpr long long STATUS_FAILOVER_DRAINING_BIT = 3;
constexpr long long STATUS_HANDED_OVER_BIT = 4;
constexpr long long STATUS_PROMOTED_BIT = 5;
constexpr long long STATUS_SLICE_ID_LSB = 8;
constexpr long long STATUS_PARTNER_ID_LSB = 12;
constexpr long long STATUS_OPEN_TRACKERS_LSB = 16;

// Registers, interrupt bits
constexpr long long IRQ_SF_UNCORRECTABLE = 2;
constexpr long long IRQ_MEM_POISON = 4;
constexpr long long IRQ_MIRROR_TIMEOUT = 5;
constexpr long long IRQ_FAILOVER_DONE = 6;
constexpr long long IRQ_MIRROR_OFF_DONE = 7;
constexpr long long IRQ_FAILOVER_REFUSED = 8;
constexpr long long IRQ_W = 9;

// Registers, Error log, ERRLOG_STATUS fields
constexpr long long ERRLOG_STATUS_VALID_BIT = 0;
constexpr long long ERRLOG_STATUS_OVERFLOW_BIT = 1;

// Registers, Error log, ERRLOG_CODE fields
constexpr long long ERRLOG_CODE_LSB = 0;
constexpr long long ERRLOG_NODE_LSB = 8;
constexpr long long ERRLOG_ID_LSB = 16;

// Registers, Error log, ECC_INJECT fields
constexpr long long ECC_INJECT_ARM_BIT = 0;
constexpr long long ECC_INJECT_DOUBLE_BIT = 1;
constexpr long long ECC_INJECT_BIT_A_LSB = 2;
constexpr long long ECC_INJECT_BIT_B_LSB = 9;

// Registers, Error log, error codes
constexpr long long ERR_REQ_MALFORMED = 1;
constexpr long long ERR_REQ_WRONG_SLICE = 2;
constexpr long long ERR_REQ_TOO_MANY = 3;
constexpr long long ERR_RSP_UNEXPECTED = 4;
constexpr long long ERR_DAT_UNEXPECTED = 5;
constexpr long long ERR_SNP_UNEXPECTED = 6;
constexpr long long ERR_SF_CORRECTED = 7;
constexpr long long ERR_SF_UNCORRECTABLE = 8;
constexpr long long ERR_TRK_TIMEOUT = 9;
constexpr long long ERR_RSV_TIMEOUT = 10;
constexpr long long ERR_MEM_POISON = 11;
constexpr long long ERR_MEM_SLVERR = 12;
constexpr long long ERR_MEM_DECERR = 13;
constexpr long long ERR_POISON_FORWARDED = 14;
constexpr long long ERR_MIRROR_ABORT = 15;
constexpr long long ERR_MIRROR_FILL_FAIL = 16;
constexpr long long ERR_FAILOVER_REFUSED = 18;

// Registers, Error log, error response codes
constexpr long long RSP_ERR_MALFORMED = 1;
constexpr long long RSP_ERR_WRONG_HOME = 2;
constexpr long long RSP_ERR_TOO_MANY = 3;
constexpr long long RSP_ERR_DISABLED = 4;

// Mirroring, Record stream
constexpr long long MIRROR_WINDOW = 32;
