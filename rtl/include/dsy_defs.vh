// Encodings and packed formats shared by every unit; independent of the build parameters
// Shared tables: not every unit uses every entry
/* verilator lint_off UNUSEDPARAM */

// Client request opcodes
localparam REQ_OPC_W = 4;
localparam REQ_READ = 4'd0;
localparam REQ_WRITE = 4'd1;
localparam REQ_ATOMIC = 4'd2;

// Internal operation codes
localparam OPC_W = 4;
localparam OPC_READ = 4'd0;
localparam OPC_WRITE = 4'd1;
localparam OPC_ATOMIC = 4'd2;
localparam OPC_HOST_RS = 4'd3;
localparam OPC_HOST_RU = 4'd4;
localparam OPC_COMPL = 4'd5;
localparam OPC_MAINT = 4'd6;
localparam OPC_REPAIR = 4'd7;

// Atomic operations
localparam AOP_W = 4;
localparam AOP_ADD = 4'd0;
localparam AOP_SMIN = 4'd1;
localparam AOP_SMAX = 4'd2;
localparam AOP_UMIN = 4'd3;
localparam AOP_UMAX = 4'd4;
localparam AOP_AND = 4'd5;
localparam AOP_OR = 4'd6;
localparam AOP_XOR = 4'd7;
localparam AOP_XCHG = 4'd8;
localparam AOP_CAS = 4'd9;
localparam AOP_FADD = 4'd10;
localparam AOP_FMIN = 4'd11;
localparam AOP_FMAX = 4'd12;

// Atomic operand types
localparam ATYPE_W = 3;
localparam ATYPE_I32 = 3'd0;
localparam ATYPE_I64 = 3'd1;
localparam ATYPE_F32 = 3'd2;
localparam ATYPE_F16 = 3'd3;
localparam ATYPE_BF16 = 3'd4;

// Scope and memory order
localparam SCOPE_GPU = 1'b0;
localparam SCOPE_SYS = 1'b1;
localparam ORDER_W = 2;

// Response identifiers and status
localparam RID_W = 7;
localparam CID_W = 8;
localparam CTAG_W = 8;
localparam RSP_OK = 2'd0;
localparam RSP_ERR = 2'd1;
localparam RSP_POISON = 2'd2;

// Host-write sequence numbers
localparam HSEQ_W = 8;

// Packed internal operation, least significant field first
localparam OP_DATA_LO = 0;
localparam OP_DATA_W = 512;
localparam OP_CMP_LO = 512;
localparam OP_CMP_W = 64;
localparam OP_MASK_LO = 576;
localparam OP_MASK_W = 64;
localparam OP_HALF = 640;
localparam OP_LINE_LO = 641;
localparam OP_HSEQ_LO = 682;
localparam OP_HWR = 690;
localparam OP_ORDER_LO = 691;
localparam OP_SCOPE = 693;
localparam OP_PART_LO = 694;
localparam OP_RID_LO = 697;
localparam OP_SRC_LO = 704;
localparam OP_ATYPE_LO = 708;
localparam OP_AOP_LO = 711;
localparam OP_CODE_LO = 715;
localparam OP_W = 719;

// Issue classes
localparam CLS_W = 2;
localparam CLS_QUEUE = 2'd0;
localparam CLS_AUX = 2'd1;
localparam CLS_MAINT = 2'd2;

// Reasons an operation is sent back to its queue entry
localparam WAIT_W = 4;
localparam WAIT_NONE = 4'd0;
localparam WAIT_MSHR = 4'd1;
localparam WAIT_RECALL = 4'd2;
localparam WAIT_WB = 4'd3;
localparam WAIT_HSEQ = 4'd4;
localparam WAIT_MSHR_RES = 4'd5;
localparam WAIT_WBB_RES = 4'd6;
localparam WAIT_WAY = 4'd7;
localparam WAIT_RCL_FULL = 4'd8;

// Data-array operation kinds from the commit stage
localparam DOP_W = 2;
localparam DOP_NONE = 2'd0;
localparam DOP_READ = 2'd1;
localparam DOP_WRITE = 2'd2;
localparam DOP_ATOMIC = 2'd3;

// Data-array operation kinds from the MSHR file
localparam MOP_FILL = 1'b0;
localparam MOP_READ = 1'b1;

// Where a data bank sends the sector it has read
localparam BANK_DEST_NONE = 2'd0;
localparam BANK_DEST_RSP = 2'd1;
localparam BANK_DEST_VIC = 2'd2;
localparam BANK_DEST_MOP = 2'd3;

// Error event sources, one event port each at the registers
localparam NUM_ERR_SRCS = 6;
localparam ERRSRC_REQ = 0;
localparam ERRSRC_DATA = 1;
localparam ERRSRC_TAG = 2;
localparam ERRSRC_DIR = 3;
localparam ERRSRC_MEMRD = 4;
localparam ERRSRC_MEMWR = 5;
localparam ERR_SYN_W = 8;

// AXI
localparam AXI_ID_W = 8;
localparam AXI_USER_W = 4;
localparam AXI_BURST_FIXED = 2'd0;
localparam AXI_BURST_INCR = 2'd1;
localparam AXI_BURST_WRAP = 2'd2;
localparam AXI_RESP_OKAY = 2'd0;
localparam AXI_RESP_SLVERR = 2'd2;
localparam MEM_ID_W = 8;

// Host ownership channels
localparam HREQ_READ_SHARED = 1'b0;
localparam HREQ_READ_UNIQUE = 1'b1;
localparam HWB_OP_W = 3;
localparam HWB_CLEAN_EVICT = 3'd0;
localparam HWB_DIRTY_EVICT = 3'd1;
localparam HWB_RECALL_ACK = 3'd2;
localparam HWB_RECALL_ACK_DATA = 3'd3;
localparam HWB_GRANT_ACK = 3'd4;
localparam HRCL_TO_INVALID = 1'b0;
localparam HRCL_TO_SHARED = 1'b1;
localparam HGNT_OP_W = 2;
localparam HGNT_SHARED = 2'd0;
localparam HGNT_EXCLUSIVE = 2'd1;
localparam HGNT_EVICT_ACK = 2'd2;
localparam HTXN_W = 8;

// Configuration fields
localparam WEIGHT_W = 8;
localparam QUOTA_W = 8;
localparam MNT_INTERVAL_W = 16;

// Client and AXI port data
localparam BEAT_BYTES = 32;
localparam BEAT_W = 256;
localparam HALF_W = 512;
localparam SECTOR_W = 256;
localparam MEM_DATA_W = 512;
localparam POISON_W = 8;

// Commit-stream outcomes
localparam CS_OUT_W = 3;
localparam CS_HIT = 3'd0;
localparam CS_MISS = 3'd1;
localparam CS_WRITE = 3'd2;
localparam CS_ATOMIC = 3'd3;
localparam CS_ERROR = 3'd4;
localparam CS_REPAIR = 3'd5;
localparam CS_HOST = 3'd6;
localparam CS_MAINT = 3'd7;

// Source codes of maintenance steps, host write-backs and MSHR repairs
localparam SRC_MAINT = 4'd13;
localparam SRC_HCPL = 4'd14;
localparam SRC_REPAIR = 4'd15;

// Maintenance step fields: flags and way mask in OP_MASK, range bounds in OP_DATA
localparam MNT_WAYS_LO = OP_MASK_LO;
localparam MNT_SET = OP_MASK_LO + 16;
localparam MNT_PART = OP_MASK_LO + 17;
localparam MNT_RANGE = OP_MASK_LO + 18;
localparam MNT_DROP = OP_MASK_LO + 19;
localparam MNT_LO_LO = OP_DATA_LO;
localparam MNT_HI_LO = OP_DATA_LO + 64;

// Maintenance command kinds and scopes
localparam MNT_KIND_W = 2;
localparam MNT_CLEAN = 2'd0;
localparam MNT_INVALIDATE = 2'd1;
localparam MNT_CLEAN_INVALIDATE = 2'd2;
localparam MNT_SCOPE_W = 2;
localparam MNT_SCOPE_RANGE = 2'd0;
localparam MNT_SCOPE_PART = 2'd1;
localparam MNT_SCOPE_ALL = 2'd2;

// Directory entry states
localparam DST_W = 2;
localparam DST_NONE = 2'd0;
localparam DST_SHARED = 2'd1;
localparam DST_EXCL = 2'd2;
/* verilator lint_on UNUSEDPARAM */
