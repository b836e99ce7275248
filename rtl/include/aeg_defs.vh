// every module includes the whole set and uses a few of them
/* verilator lint_off UNUSEDPARAM */

// addresses
localparam AEG_PA_W = 48;
localparam AEG_LINE_W = 42;
localparam AEG_REGION_W = 36;
localparam AEG_LIDX_W = 6;
localparam AEG_LINES = 64;
localparam AEG_DATA_W = 512;
localparam AEG_HALF_W = 256;

// filter geometry
localparam AEG_BANK_W = 2;
localparam AEG_BANKS = 4;
localparam AEG_SET_W = 8;
localparam AEG_SETS = 256;
localparam AEG_WAY_W = 3;
localparam AEG_WAYS = 8;
localparam AEG_TAG_W = 26;
localparam AEG_SHR_W = 3;
localparam AEG_RST_W = 2;

// line address fields, bit positions within a 42-bit line address
localparam AEG_LA_LIDX_LSB = 0;
localparam AEG_LA_BANK_LSB = 6;
localparam AEG_LA_SET_LSB = 8;
localparam AEG_LA_TAG_LSB = 16;

// filter entry: {state, sharers, presence, tag}
localparam AEG_ENT_TAG_LSB = 0;
localparam AEG_ENT_PRES_LSB = 26;
localparam AEG_ENT_SHR_LSB = 90;
localparam AEG_ENT_ST_LSB = 93;
localparam AEG_ENT_W = 95;
localparam AEG_ROW_W = 768;
localparam AEG_ROW_PTR_LSB = 760;
localparam AEG_MACRO_W = 256;
localparam AEG_MACROS_PER_BANK = 3;

// region states
localparam [1:0] AEG_RS_INV = 2'd0;
localparam [1:0] AEG_RS_UNK = 2'd1;
localparam [1:0] AEG_RS_SHD = 2'd2;
localparam [1:0] AEG_RS_PRV = 2'd3;

// line states
localparam [1:0] AEG_ST_I = 2'd0;
localparam [1:0] AEG_ST_S = 2'd1;
localparam [1:0] AEG_ST_E = 2'd2;
localparam [1:0] AEG_ST_M = 2'd3;

// sockets and links
localparam AEG_SOCK_W = 2;
localparam AEG_SOCKS = 4;
localparam AEG_PORTS = 3;
localparam AEG_FLIT_W = 256;

// trackers
localparam AEG_RQT_N = 96;
localparam AEG_RQT_W = 7;
localparam AEG_RQT_WB_RSV = 8;
localparam AEG_RQT_BIV_RSV = 4;
localparam AEG_RQT_ROWS = 128;
localparam AEG_HOM_N = 64;
localparam AEG_HOM_W = 6;
localparam AEG_HOM_RD_N = 48;
localparam AEG_HOM_WB_N = 16;
localparam AEG_BLT_N = 64;
localparam AEG_SNP_N = 48;
localparam AEG_SNP_W = 6;
localparam AEG_BIV_N = 4;
localparam AEG_BIV_W = 2;

// receive queue sizes, one set per remote socket
localparam AEG_CRD_RD = 16;
localparam AEG_CRD_WB = 8;
localparam AEG_CRD_SNP = 16;
localparam AEG_CRD_W = 5;

// local request queue, one per class
localparam AEG_LOCAL_REQ_DEPTH = 5;
localparam AEG_LOCAL_REQ_W = 3;

// timers
localparam AEG_INIT_CYCLES = 256;
localparam AEG_PARK_TIMEOUT = 256;
localparam AEG_STARVE_LIMIT = 16;

// llc port opcodes
localparam AEG_LLC_RD_SHARED = 1'b0;
localparam AEG_LLC_RD_OWN = 1'b1;
localparam AEG_LLC_EVICT_CLEAN = 1'b0;
localparam AEG_LLC_WB_DIRTY = 1'b1;
localparam [1:0] AEG_LLC_SNP_SHARED = 2'd0;
localparam [1:0] AEG_LLC_SNP_INV = 2'd1;
localparam [1:0] AEG_LLC_BACK_INV = 2'd2;
localparam AEG_LLC_TAG_W = 9;

// memory port
localparam AEG_MEM_TAG_W = 6;

// message opcodes
localparam AEG_OPC_W = 4;
localparam [3:0] AEG_MSG_RD_SHARED = 4'd0;
localparam [3:0] AEG_MSG_RD_OWN = 4'd1;
localparam [3:0] AEG_MSG_WB_REQ = 4'd2;
localparam [3:0] AEG_MSG_SNP_SHARED = 4'd3;
localparam [3:0] AEG_MSG_SNP_INV = 4'd4;
localparam [3:0] AEG_MSG_SNP_RSP = 4'd5;
localparam [3:0] AEG_MSG_COMP_ACK = 4'd6;
localparam [3:0] AEG_MSG_WB_GO = 4'd7;
localparam [3:0] AEG_MSG_COMP_DATA = 4'd9;
localparam [3:0] AEG_MSG_SNP_DATA = 4'd10;
localparam [3:0] AEG_MSG_WB_DATA = 4'd11;

// message slot
localparam AEG_MSG_W = 80;
localparam AEG_MSG_VLD = 0;
localparam AEG_MSG_OPC_LSB = 1;
localparam AEG_MSG_ADDR_LSB = 5;
localparam AEG_MSG_RID_LSB = 47;
localparam AEG_MSG_HID_LSB = 54;
localparam AEG_MSG_SOC_LSB = 60;
localparam AEG_MSG_SET_LSB = 62;
localparam AEG_MSG_ST_LSB = 66;
localparam AEG_MSG_FLG = 68;
localparam AEG_MSG_RSVD_LSB = 69;

// flits
localparam [1:0] AEG_FLIT_HDR = 2'd1;
localparam [1:0] AEG_FLIT_INIT = 2'd2;
localparam AEG_FLIT_TYPE_LSB = 0;
localparam AEG_FLIT_SLOT0_LSB = 2;
localparam AEG_FLIT_SLOT1_LSB = 82;
localparam AEG_FLIT_SLOT2_LSB = 162;
localparam AEG_FLIT_CRD_RD_LSB = 242;
localparam AEG_FLIT_CRD_WB_LSB = 245;
localparam AEG_FLIT_CRD_SNP_LSB = 248;
localparam AEG_FLIT_CRD_RET_W = 3;
localparam AEG_FLIT_INIT_RD_LSB = 2;
localparam AEG_FLIT_INIT_WB_LSB = 7;
localparam AEG_FLIT_INIT_SNP_LSB = 12;
localparam AEG_FLIT_INIT_SOC_LSB = 17;

// filter ops
localparam AEG_OPT_W = 4;
localparam [3:0] AEG_OP_NONE = 4'd0;
localparam [3:0] AEG_OP_RD_SHARED = 4'd1;
localparam [3:0] AEG_OP_RD_OWN = 4'd2;
localparam [3:0] AEG_OP_EVICT_CLEAN = 4'd3;
localparam [3:0] AEG_OP_WB_DIRTY = 4'd4;
localparam [3:0] AEG_OP_MERGE = 4'd5;
localparam [3:0] AEG_OP_SNP_SHARED = 4'd6;
localparam [3:0] AEG_OP_SNP_INV = 4'd7;
localparam [3:0] AEG_OP_SWP_WAY = 4'd8;
localparam [3:0] AEG_OP_SWP_DEPART = 4'd9;
localparam [3:0] AEG_OP_SWP_FLUSH = 4'd10;
localparam [3:0] AEG_OP_INIT = 4'd15;

// filter op record
localparam AEG_OP_TYPE_LSB = 0;
localparam AEG_OP_ADDR_LSB = 4;
localparam AEG_OP_ID_LSB = 46;
localparam AEG_OP_SOC_LSB = 53;
localparam AEG_OP_MSET_LSB = 55;
localparam AEG_OP_MPRES_LSB = 59;
localparam AEG_OP_MOBS_LSB = 63;
localparam AEG_OP_W = 67;

// apb registers
localparam AEG_APB_AW = 12;
localparam [11:0] AEG_REG_ID = 12'h000;
localparam [11:0] AEG_REG_HOME = 12'h004;
localparam [11:0] AEG_REG_MODE_SHADOW = 12'h008;
localparam [11:0] AEG_REG_MODE_ACTIVE = 12'h00C;
localparam [11:0] AEG_REG_APPLY = 12'h010;
localparam [11:0] AEG_REG_STATUS = 12'h014;
localparam [11:0] AEG_REG_REQ_EN = 12'h018;
localparam [11:0] AEG_REG_LEAVE = 12'h01C;
localparam [11:0] AEG_REG_ERR_STATUS = 12'h020;
localparam [11:0] AEG_REG_ERR_INFO = 12'h024;
localparam [11:0] AEG_REG_IRQ_EN = 12'h028;
localparam [11:0] AEG_REG_LINK_STATUS = 12'h02C;
localparam [11:0] AEG_REG_CNT_BASE = 12'h100;
localparam [31:0] AEG_ID_VALUE = 32'hAE65_0100;

// error codes
localparam AEG_ERR_W = 4;
localparam AEG_ERR_FLIT = 0;
localparam AEG_ERR_CREDIT = 1;
localparam AEG_ERR_UNEXPECTED = 2;
localparam AEG_ERR_PROTOCOL = 3;

/* verilator lint_on UNUSEDPARAM */
