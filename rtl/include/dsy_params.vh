// Sizes derived from the slice parameters; included inside every module body
// Shared tables: not every unit uses every entry
/* verilator lint_off UNUSEDPARAM */

// Addresses
localparam ADDR_W = 48;
localparam LINE_W = 41;
localparam LINE_BYTES = 128;
localparam HALF_BYTES = 64;
localparam SECTOR_BYTES = 32;

// Cache geometry
localparam NUM_SETS = (CAPACITY_KIB * 1024) / (LINE_BYTES * NUM_WAYS);
localparam SET_W = $clog2(NUM_SETS);
localparam TAG_W = LINE_W - SET_W;
localparam WAY_W = $clog2(NUM_WAYS);
localparam PLRU_W = NUM_WAYS - 1;
localparam NUM_BANKS = 8;
localparam BANK_W = 3;
localparam BANK_ROWS = NUM_SETS * NUM_WAYS / 2;
localparam BANK_ROW_W = $clog2(BANK_ROWS);

// Partitions
localparam MAX_PARTS = 8;
localparam PART_W = 3;

// Sources: client ports, then the copy engine, the host I/O port and host requests
localparam NUM_SRCS = NUM_PORTS + 3;
localparam SRC_W = 4;
localparam SRC_CE = NUM_PORTS;
localparam SRC_HIO = NUM_PORTS + 1;
localparam SRC_HREQ = NUM_PORTS + 2;

// Ordering queue, MSHRs, write-back buffer
localparam HNQ_ENTRIES = 128;
localparam HNQ_W = 7;
localparam HNQ_CNT_W = 8;
localparam MSHR_W = $clog2(NUM_MSHRS);
localparam MSHR_CNT_W = MSHR_W + 1;
localparam WBB_ENTRIES = 16;
localparam WBB_W = 4;
localparam WBB_CNT_W = 5;
localparam WBB_IFT_ENTRIES = 32;
localparam WBB_IFT_W = 5;
localparam WBB_HOST_SLOTS = 2;
localparam WBB_HOST_W = 1;

// Response bookkeeping at the ports
localparam RSP_CREDIT_W = 8;

// Victim-read destinations: write-back entries, then grant buffers
localparam VIC_ID_W = WBB_W + 1;

// Host-ownership directory and its entry: tag, state, grant unacknowledged, recall
// outstanding, recall kind, parity
localparam DIR_SETS = 2048;
localparam DIR_SET_W = 11;
localparam DIR_WAYS = 8;
localparam DIR_WAY_W = 3;
localparam DIR_TAG_W = LINE_W - DIR_SET_W;
localparam DE_STATE_LO = DIR_TAG_W;
localparam DE_GPEND = DIR_TAG_W + 2;
localparam DE_RCL = DIR_TAG_W + 3;
localparam DE_RCL_SHARED = DIR_TAG_W + 4;
localparam DE_PAR = DIR_TAG_W + 5;
localparam DE_W = DIR_TAG_W + 6;

// Host channel buffers
localparam GNT_SLOTS = 4;
localparam GNT_SLOT_W = 2;
localparam HWB_SLOTS = 4;
localparam HWB_SLOT_W = 2;
localparam RCL_DEPTH = 8;
localparam RCL_SLOTS = 16;
localparam RCL_SLOT_W = 4;
localparam HREQ_MAX = 8;
/* verilator lint_on UNUSEDPARAM */
