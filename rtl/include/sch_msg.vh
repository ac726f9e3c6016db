// Fabric message opcodes and flit layouts
// Each unit uses only some of these constants
/* verilator lint_off UNUSEDPARAM */
// Every field is named by its LSB and width. Bits not named are reserved and must be zero.

// REQ flit, agent to home
localparam REQ_OPC_LSB = 0;
localparam REQ_OPC_W = 4;
localparam REQ_SRC_LSB = 4;
localparam REQ_TGT_LSB = 10;
localparam REQ_TXN_LSB = 16;
localparam REQ_ADDR_LSB = 24;
localparam REQ_RESEND_LSB = 76;
localparam REQ_RSV_TRK_LSB = 77;
localparam REQ_AMO_OP_LSB = 83;
localparam REQ_AMO_OP_W = 4;
localparam REQ_MASK_LSB = 87;
localparam REQ_OPA_LSB = 151;
localparam REQ_OPB_LSB = 215;
localparam REQ_W = 279;

localparam [REQ_OPC_W-1:0] REQ_RD_SHARED = 4'd1;
localparam [REQ_OPC_W-1:0] REQ_RD_OWN = 4'd2;
localparam [REQ_OPC_W-1:0] REQ_UPGRADE = 4'd3;
localparam [REQ_OPC_W-1:0] REQ_CLEAN_EVICT = 4'd4;
localparam [REQ_OPC_W-1:0] REQ_RD_IO = 4'd5;
localparam [REQ_OPC_W-1:0] REQ_WR_IO = 4'd6;
localparam [REQ_OPC_W-1:0] REQ_AMO = 4'd7;

// AMO operations on one aligned 64-bit word
localparam [REQ_AMO_OP_W-1:0] AMO_ADD = 4'd0;
localparam [REQ_AMO_OP_W-1:0] AMO_AND = 4'd1;
localparam [REQ_AMO_OP_W-1:0] AMO_OR = 4'd2;
localparam [REQ_AMO_OP_W-1:0] AMO_XOR = 4'd3;
localparam [REQ_AMO_OP_W-1:0] AMO_SWAP = 4'd4;
localparam [REQ_AMO_OP_W-1:0] AMO_CAS = 4'd5;
localparam [REQ_AMO_OP_W-1:0] AMO_SMIN = 4'd6;
localparam [REQ_AMO_OP_W-1:0] AMO_SMAX = 4'd7;
localparam [REQ_AMO_OP_W-1:0] AMO_UMIN = 4'd8;
localparam [REQ_AMO_OP_W-1:0] AMO_UMAX = 4'd9;

// SNP flit, home to agents (multicast by vector) and mirror records to the partner
localparam SNP_OPC_LSB = 0;
localparam SNP_OPC_W = 5;
localparam SNP_SRC_LSB = 5;
localparam SNP_TGT_LSB = 11;
localparam SNP_VEC_LSB = 17;
localparam SNP_XID_LSB = 49;
localparam SNP_ADDR_LSB = 56;
localparam SNP_MIRRORED_LSB = 108;
localparam SNP_FWD_NODE_LSB = 109;
localparam SNP_FWD_TXN_LSB = 115;
localparam SNP_FWD_STATE_LSB = 123;
localparam SNP_SEQ_LSB = 125;
localparam SNP_REC_OWNER_LSB = 131;
localparam SNP_REC_SET_LSB = 137;
localparam SNP_REC_WAY_LSB = 148;
localparam SNP_REC_NODE_LSB = 152;
localparam SNP_REC_TXN_LSB = 158;
localparam SNP_W = 166;

localparam [SNP_OPC_W-1:0] SNP_INV = 5'd1;
localparam [SNP_OPC_W-1:0] SNP_DGD = 5'd2;
localparam [SNP_OPC_W-1:0] SNP_INV_FWD = 5'd3;
localparam [SNP_OPC_W-1:0] SNP_DGD_FWD = 5'd4;
localparam [SNP_OPC_W-1:0] REC_INV = 5'd16;
localparam [SNP_OPC_W-1:0] REC_GRANT = 5'd17;
localparam [SNP_OPC_W-1:0] REC_OWNER_SNOOP = 5'd18;
localparam [SNP_OPC_W-1:0] REC_FILL = 5'd19;
localparam [SNP_OPC_W-1:0] REC_FETCH = 5'd20;
localparam [SNP_OPC_W-1:0] REC_HOME_WRITE = 5'd21;
localparam [SNP_OPC_W-1:0] REC_STOP = 5'd22;
localparam [SNP_OPC_W-1:0] REC_HANDOVER = 5'd23;

// RSP flit, both ways
localparam RSP_OPC_LSB = 0;
localparam RSP_OPC_W = 5;
localparam RSP_SRC_LSB = 5;
localparam RSP_TGT_LSB = 11;
localparam RSP_TXN_LSB = 17;
localparam RSP_XID_LSB = 25;
localparam RSP_ADDR_LSB = 32;
localparam RSP_VICTIM_SENT_LSB = 84;
localparam RSP_POISON_LSB = 85;
localparam RSP_ERR_LSB = 86;
localparam RSP_ERR_W = 3;
localparam RSP_NODE_LSB = 89;
localparam RSP_CREDITS_LSB = 95;
localparam RSP_VALUE_LSB = 101;
localparam RSP_W = 165;

localparam [RSP_OPC_W-1:0] RSP_INV_ACK = 5'd1;
localparam [RSP_OPC_W-1:0] RSP_DGD_ACK = 5'd2;
localparam [RSP_OPC_W-1:0] RSP_COMP_ACK = 5'd3;
localparam [RSP_OPC_W-1:0] RSP_UPGRADE_ACK = 5'd4;
localparam [RSP_OPC_W-1:0] RSP_RETRY = 5'd5;
localparam [RSP_OPC_W-1:0] RSP_RETRY_GRANT = 5'd6;
localparam [RSP_OPC_W-1:0] RSP_WR_PULL = 5'd7;
localparam [RSP_OPC_W-1:0] RSP_AMO_RESP = 5'd8;
localparam [RSP_OPC_W-1:0] RSP_ERR_RESP = 5'd9;
localparam [RSP_OPC_W-1:0] RSP_MIRROR_ACK = 5'd10;
localparam [RSP_OPC_W-1:0] RSP_FILL_FAIL = 5'd11;
localparam [RSP_OPC_W-1:0] RSP_WR_DONE = 5'd12;
localparam [RSP_OPC_W-1:0] RSP_HANDOVER_REFUSED = 5'd13;

localparam [RSP_ERR_W-1:0] RSP_ERR_NONE = 3'd0;
localparam [RSP_ERR_W-1:0] RSP_ERR_MALFORMED = 3'd1;
localparam [RSP_ERR_W-1:0] RSP_ERR_WRONG_HOME = 3'd2;
localparam [RSP_ERR_W-1:0] RSP_ERR_TOO_MANY = 3'd3;
localparam [RSP_ERR_W-1:0] RSP_ERR_DISABLED = 3'd4;

// DAT flit, both ways, one 256-bit beat per flit
localparam DAT_OPC_LSB = 0;
localparam DAT_OPC_W = 5;
localparam DAT_SRC_LSB = 5;
localparam DAT_TGT_LSB = 11;
localparam DAT_TXN_LSB = 17;
localparam DAT_XID_LSB = 25;
localparam DAT_ADDR_LSB = 32;
localparam DAT_BEAT_LSB = 84;
localparam DAT_HDR_ONLY_LSB = 85;
localparam DAT_STATE_LSB = 86;
localparam DAT_STATE_W = 2;
localparam DAT_MIRRORED_LSB = 88;
localparam DAT_POISON_LSB = 89;
localparam DAT_DATA_LSB = 90;
localparam DAT_W = 346;

localparam [DAT_OPC_W-1:0] DAT_DATA_ACK = 5'd1;
localparam [DAT_OPC_W-1:0] DAT_OWN_ACK = 5'd2;
localparam [DAT_OPC_W-1:0] DAT_VICTIM_WB = 5'd3;
localparam [DAT_OPC_W-1:0] DAT_INV_WB = 5'd4;
localparam [DAT_OPC_W-1:0] DAT_DGD_WB = 5'd5;
localparam [DAT_OPC_W-1:0] DAT_FWD_DATA = 5'd6;
localparam [DAT_OPC_W-1:0] DAT_IO_RD_DATA = 5'd7;
localparam [DAT_OPC_W-1:0] DAT_IO_WR_DATA = 5'd8;
localparam [DAT_OPC_W-1:0] DAT_FILL_DATA = 5'd9;
localparam [DAT_OPC_W-1:0] DAT_RECOVERY_DATA = 5'd10;
localparam [DAT_OPC_W-1:0] DAT_HOME_DATA = 5'd11;

// Line state carried by grants, forwarded data and owner writebacks
localparam [DAT_STATE_W-1:0] GRANT_I = 2'd0;
localparam [DAT_STATE_W-1:0] GRANT_S = 2'd1;
localparam [DAT_STATE_W-1:0] GRANT_E = 2'd2;
localparam [DAT_STATE_W-1:0] GRANT_M = 2'd3;
/* verilator lint_on UNUSEDPARAM */
