module dsy_l2_slice (
    clk,
    rst_n,
    cp_req_valid,
    cp_req_ready,
    cp_req_opcode,
    cp_req_size,
    cp_req_addr,
    cp_req_mask,
    cp_req_data,
    cp_req_last,
    cp_req_part,
    cp_req_scope,
    cp_req_order,
    cp_req_cid,
    cp_req_tag,
    cp_req_aop,
    cp_req_atype,
    cp_rsp_valid,
    cp_rsp_ready,
    cp_rsp_data,
    cp_rsp_status,
    cp_rsp_poison,
    cp_rsp_last,
    cp_rsp_opcode,
    cp_rsp_cid,
    cp_rsp_tag,
    cp_rsp_order,
    ce_awvalid,
    ce_awready,
    ce_awid,
    ce_awaddr,
    ce_awlen,
    ce_awsize,
    ce_awburst,
    ce_awuser,
    ce_wvalid,
    ce_wready,
    ce_wdata,
    ce_wstrb,
    ce_wlast,
    ce_bvalid,
    ce_bready,
    ce_bid,
    ce_bresp,
    ce_arvalid,
    ce_arready,
    ce_arid,
    ce_araddr,
    ce_arlen,
    ce_arsize,
    ce_arburst,
    ce_aruser,
    ce_rvalid,
    ce_rready,
    ce_rid,
    ce_rdata,
    ce_rresp,
    ce_rlast,
    hio_awvalid,
    hio_awready,
    hio_awid,
    hio_awaddr,
    hio_awlen,
    hio_awsize,
    hio_awburst,
    hio_awuser,
    hio_wvalid,
    hio_wready,
    hio_wdata,
    hio_wstrb,
    hio_wlast,
    hio_bvalid,
    hio_bready,
    hio_bid,
    hio_bresp,
    hio_arvalid,
    hio_arready,
    hio_arid,
    hio_araddr,
    hio_arlen,
    hio_arsize,
    hio_arburst,
    hio_aruser,
    hio_rvalid,
    hio_rready,
    hio_rid,
    hio_rdata,
    hio_rresp,
    hio_rlast,
    m_awvalid,
    m_awready,
    m_awid,
    m_awaddr,
    m_awlen,
    m_awsize,
    m_awburst,
    m_wvalid,
    m_wready,
    m_wdata,
    m_wstrb,
    m_wuser,
    m_wlast,
    m_bvalid,
    m_bready,
    m_bid,
    m_bresp,
    m_arvalid,
    m_arready,
    m_arid,
    m_araddr,
    m_arlen,
    m_arsize,
    m_arburst,
    m_rvalid,
    m_rready,
    m_rid,
    m_rdata,
    m_rresp,
    m_ruser,
    m_rlast,
    ho_req_valid,
    ho_req_ready,
    ho_req_op,
    ho_req_addr,
    ho_req_txn,
    ho_wb_valid,
    ho_wb_ready,
    ho_wb_op,
    ho_wb_addr,
    ho_wb_txn,
    ho_wb_data,
    ho_wb_poison,
    ho_wb_last,
    ho_rcl_valid,
    ho_rcl_ready,
    ho_rcl_op,
    ho_rcl_addr,
    ho_gnt_valid,
    ho_gnt_ready,
    ho_gnt_op,
    ho_gnt_addr,
    ho_gnt_txn,
    ho_gnt_data,
    ho_gnt_poison,
    ho_gnt_last,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;
  parameter NUM_PARTS = 8;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  // Clock and reset
  input clk;
  input rst_n;

  // Client ports, port i in slice i of each bus
  input [NUM_PORTS-1:0] cp_req_valid;
  output [NUM_PORTS*MAX_PARTS-1:0] cp_req_ready;
  input [NUM_PORTS*REQ_OPC_W-1:0] cp_req_opcode;
  input [NUM_PORTS-1:0] cp_req_size;
  input [NUM_PORTS*ADDR_W-1:0] cp_req_addr;
  input [NUM_PORTS*64-1:0] cp_req_mask;
  input [NUM_PORTS*BEAT_W-1:0] cp_req_data;
  input [NUM_PORTS-1:0] cp_req_last;
  input [NUM_PORTS*PART_W-1:0] cp_req_part;
  input [NUM_PORTS-1:0] cp_req_scope;
  input [NUM_PORTS*ORDER_W-1:0] cp_req_order;
  input [NUM_PORTS*CID_W-1:0] cp_req_cid;
  input [NUM_PORTS*CTAG_W-1:0] cp_req_tag;
  input [NUM_PORTS*AOP_W-1:0] cp_req_aop;
  input [NUM_PORTS*ATYPE_W-1:0] cp_req_atype;
  output [NUM_PORTS-1:0] cp_rsp_valid;
  input [NUM_PORTS-1:0] cp_rsp_ready;
  output [NUM_PORTS*BEAT_W-1:0] cp_rsp_data;
  output [NUM_PORTS*2-1:0] cp_rsp_status;
  output [NUM_PORTS*4-1:0] cp_rsp_poison;
  output [NUM_PORTS-1:0] cp_rsp_last;
  output [NUM_PORTS*REQ_OPC_W-1:0] cp_rsp_opcode;
  output [NUM_PORTS*CID_W-1:0] cp_rsp_cid;
  output [NUM_PORTS*CTAG_W-1:0] cp_rsp_tag;
  output [NUM_PORTS*ORDER_W-1:0] cp_rsp_order;

  // Copy-engine AXI slave
  input ce_awvalid;
  output ce_awready;
  input [AXI_ID_W-1:0] ce_awid;
  input [ADDR_W-1:0] ce_awaddr;
  input [8-1:0] ce_awlen;
  input [3-1:0] ce_awsize;
  input [2-1:0] ce_awburst;
  input [AXI_USER_W-1:0] ce_awuser;
  input ce_wvalid;
  output ce_wready;
  input [BEAT_W-1:0] ce_wdata;
  input [BEAT_BYTES-1:0] ce_wstrb;
  input ce_wlast;
  output ce_bvalid;
  input ce_bready;
  output [AXI_ID_W-1:0] ce_bid;
  output [2-1:0] ce_bresp;
  input ce_arvalid;
  output ce_arready;
  input [AXI_ID_W-1:0] ce_arid;
  input [ADDR_W-1:0] ce_araddr;
  input [8-1:0] ce_arlen;
  input [3-1:0] ce_arsize;
  input [2-1:0] ce_arburst;
  input [AXI_USER_W-1:0] ce_aruser;
  output ce_rvalid;
  input ce_rready;
  output [AXI_ID_W-1:0] ce_rid;
  output [BEAT_W-1:0] ce_rdata;
  output [2-1:0] ce_rresp;
  output ce_rlast;

  // Host I/O AXI slave
  input hio_awvalid;
  output hio_awready;
  input [AXI_ID_W-1:0] hio_awid;
  input [ADDR_W-1:0] hio_awaddr;
  input [8-1:0] hio_awlen;
  input [3-1:0] hio_awsize;
  input [2-1:0] hio_awburst;
  input [AXI_USER_W-1:0] hio_awuser;
  input hio_wvalid;
  output hio_wready;
  input [BEAT_W-1:0] hio_wdata;
  input [BEAT_BYTES-1:0] hio_wstrb;
  input hio_wlast;
  output hio_bvalid;
  input hio_bready;
  output [AXI_ID_W-1:0] hio_bid;
  output [2-1:0] hio_bresp;
  input hio_arvalid;
  output hio_arready;
  input [AXI_ID_W-1:0] hio_arid;
  input [ADDR_W-1:0] hio_araddr;
  input [8-1:0] hio_arlen;
  input [3-1:0] hio_arsize;
  input [2-1:0] hio_arburst;
  input [AXI_USER_W-1:0] hio_aruser;
  output hio_rvalid;
  input hio_rready;
  output [AXI_ID_W-1:0] hio_rid;
  output [BEAT_W-1:0] hio_rdata;
  output [2-1:0] hio_rresp;
  output hio_rlast;

  // Memory AXI master
  output m_awvalid;
  input m_awready;
  output [MEM_ID_W-1:0] m_awid;
  output [ADDR_W-1:0] m_awaddr;
  output [8-1:0] m_awlen;
  output [3-1:0] m_awsize;
  output [2-1:0] m_awburst;
  output m_wvalid;
  input m_wready;
  output [MEM_DATA_W-1:0] m_wdata;
  output [64-1:0] m_wstrb;
  output [POISON_W-1:0] m_wuser;
  output m_wlast;
  input m_bvalid;
  output m_bready;
  input [MEM_ID_W-1:0] m_bid;
  input [2-1:0] m_bresp;
  output m_arvalid;
  input m_arready;
  output [MEM_ID_W-1:0] m_arid;
  output [ADDR_W-1:0] m_araddr;
  output [8-1:0] m_arlen;
  output [3-1:0] m_arsize;
  output [2-1:0] m_arburst;
  input m_rvalid;
  output m_rready;
  input [MEM_ID_W-1:0] m_rid;
  input [MEM_DATA_W-1:0] m_rdata;
  input [2-1:0] m_rresp;
  input [POISON_W-1:0] m_ruser;
  input m_rlast;

  // Host ownership channels
  input ho_req_valid;
  output ho_req_ready;
  input ho_req_op;
  input [ADDR_W-1:0] ho_req_addr;
  input [HTXN_W-1:0] ho_req_txn;
  input ho_wb_valid;
  output ho_wb_ready;
  input [HWB_OP_W-1:0] ho_wb_op;
  input [ADDR_W-1:0] ho_wb_addr;
  input [HTXN_W-1:0] ho_wb_txn;
  input [MEM_DATA_W-1:0] ho_wb_data;
  input [POISON_W-1:0] ho_wb_poison;
  input ho_wb_last;
  output ho_rcl_valid;
  input ho_rcl_ready;
  output ho_rcl_op;
  output [ADDR_W-1:0] ho_rcl_addr;
  output ho_gnt_valid;
  input ho_gnt_ready;
  output [HGNT_OP_W-1:0] ho_gnt_op;
  output [ADDR_W-1:0] ho_gnt_addr;
  output [HTXN_W-1:0] ho_gnt_txn;
  output [MEM_DATA_W-1:0] ho_gnt_data;
  output [POISON_W-1:0] ho_gnt_poison;
  output ho_gnt_last;

  // Configuration
  input apb_psel;
  input apb_penable;
  input apb_pwrite;
  input [12-1:0] apb_paddr;
  input [32-1:0] apb_pwdata;
  output [32-1:0] apb_prdata;
  output apb_pready;
  output apb_pslverr;
  output irq;


  // Reset synchronizer
  wire rst_sync_n;

  dsy_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Configuration
  wire init_done;
  wire tp_init_done;
  wire dir_walk_done;
  wire [MAX_PARTS-1:0] cfg_part_en;
  wire [MAX_PARTS*NUM_WAYS-1:0] cfg_way_mask;
  wire [MAX_PARTS*QUOTA_W-1:0] cfg_hnq_quota;
  wire [MAX_PARTS*QUOTA_W-1:0] cfg_ms_quota;
  wire [MAX_PARTS*QUOTA_W-1:0] cfg_wb_quota;
  wire [MAX_PARTS*WEIGHT_W-1:0] cfg_ing_weight;
  wire [MAX_PARTS*WEIGHT_W-1:0] cfg_mem_weight;
  wire [MNT_INTERVAL_W-1:0] cfg_mnt_interval;

  // Port holding registers and admission
  wire [NUM_SRCS-1:0] src_hold;
  wire [NUM_SRCS*PART_W-1:0] src_hold_part;
  wire [NUM_SRCS*MAX_PARTS-1:0] src_load_ok;
  wire [NUM_SRCS-1:0] src_chk_valid;
  wire [NUM_SRCS*OP_W-1:0] src_chk_op;
  wire [NUM_SRCS-1:0] src_chk_admit;
  wire adm_valid;
  wire [OP_W-1:0] adm_op;
  wire [MAX_PARTS*HNQ_CNT_W-1:0] hnq_occ;
  wire [HNQ_CNT_W-1:0] hnq_free;

  // Response space
  wire [NUM_SRCS*RSP_CREDIT_W-1:0] src_rsp_credit;
  wire [NUM_SRCS-1:0] iss_rsv;
  wire [NUM_SRCS-1:0] ms_rsv;
  wire [NUM_SRCS-1:0] cmt_rel;

  // Internal response buses
  wire da_rsp_valid;
  wire [SRC_W-1:0] da_rsp_src;
  wire [RID_W-1:0] da_rsp_rid;
  wire [HALF_W-1:0] da_rsp_data;
  wire [POISON_W-1:0] da_rsp_poison;
  wire ms_rsp_valid;
  wire [SRC_W-1:0] ms_rsp_src;
  wire [RID_W-1:0] ms_rsp_rid;
  wire [HALF_W-1:0] ms_rsp_data;
  wire [POISON_W-1:0] ms_rsp_poison;
  wire ms_rsp_err;
  wire cm_rsp_valid;
  wire [SRC_W-1:0] cm_rsp_src;
  wire [RID_W-1:0] cm_rsp_rid;
  wire cm_rsp_err;

  // Issue and commit
  wire ms_aux_valid;
  wire [OP_W-1:0] ms_aux_op;
  wire ms_aux_ready;
  wire aux_valid;
  wire [OP_W-1:0] aux_op;
  wire aux_ready;
  wire mnt_valid;
  wire [OP_W-1:0] mnt_op;
  wire mnt_ready;
  wire mnt_hold_valid;
  wire [SET_W-1:0] mnt_hold_set;
  wire iss_valid;
  wire [CLS_W-1:0] iss_cls;
  wire [HNQ_W-1:0] iss_idx;
  wire [OP_W-1:0] iss_op;
  wire [(NUM_WAYS+1)*SET_W-1:0] iss_set;
  wire iss_retry;
  wire [1:0] iss_fetch_err;
  wire iss_rcl_wake;
  wire rp_valid;
  wire [LINE_W-1:0] rp_line;
  wire cmt_valid;
  wire [CLS_W-1:0] cmt_cls;
  wire [HNQ_W-1:0] cmt_idx;
  wire [SRC_W-1:0] cmt_src;
  wire [RID_W-1:0] cmt_rid;
  wire cmt_done;
  wire [WAIT_W-1:0] cmt_reason;
  wire [MSHR_W-1:0] cmt_mshr;
  wire [1:0] cmt_fetch;
  wire cmt_way_held;
  wire ev_hseq_valid;
  wire [HSEQ_W-1:0] ev_hseq_next;
  wire cm_mnt_more;
  wire cm_mnt_wb;
  wire cm_mnt_drop;
  wire [NUM_WAYS-1:0] cm_mnt_ways;

  // Maintenance registers and status
  wire [LINE_W-1:0] cfg_mnt_base;
  wire [31:0] cfg_mnt_lines;
  wire mnt_cmd_wr;
  wire [31:0] mnt_cmd_data;
  wire mnt_ways_wr;
  wire [PART_W-1:0] mnt_ways_part;
  wire [NUM_WAYS-1:0] mnt_ways_data;
  wire [31:0] mnt_cmd;
  wire [31:0] mnt_status;
  wire [31:0] mnt_progress;
  wire [31:0] mnt_wb_count;
  wire [31:0] mnt_drop_count;
  wire ev_mnt_done;
  wire ev_mnt_err;
  wire [WBB_IFT_ENTRIES-1:0] wb_slot_busy;
  wire [WBB_IFT_W-1:0] wb_slot_next;

  // Host agent and directory
  wire dir_lk_valid;
  wire [LINE_W-1:0] dir_lk_line;
  wire [DIR_WAYS*DE_W-1:0] dir_entries;
  wire [DIR_WAYS-1:0] dir_match;
  wire [DIR_WAYS-1:0] dir_use;
  wire [DIR_WAYS-1:0] dir_rcl;
  wire [DIR_WAYS-1:0] dir_gpend;
  wire [DIR_WAYS-1:0] dir_bad;
  wire [DIR_WAY_W-1:0] dir_rr_ptr;
  wire dir_line_rcl;
  wire dir_line_rcl_shared;
  wire dir_line_rcl_for;
  wire [DIR_TAG_W-1:0] dir_line_rcl_for_tag;
  wire dir_line_victim_wait;
  wire rcl_room;
  wire [GNT_SLOT_W-1:0] gnt_free_slot;
  wire dw_valid;
  wire [DIR_SET_W-1:0] dw_set;
  wire [DIR_WAY_W-1:0] dw_way;
  wire [DE_W-1:0] dw_entry;
  wire rcl_push;
  wire rcl_to_shared;
  wire [LINE_W-1:0] rcl_line;
  wire rcl_dir_evict;
  wire [DIR_TAG_W-1:0] rcl_for_tag;
  wire gnt_push;
  wire gnt_exclusive;
  wire [LINE_W-1:0] gnt_line;
  wire [HTXN_W-1:0] gnt_txn;
  wire eack_push;
  wire [LINE_W-1:0] eack_line;
  wire [HTXN_W-1:0] eack_txn;
  wire ev_rcl_done_valid;
  wire [LINE_W-1:0] ev_rcl_done_line;
  wire derr_valid;
  wire [ADDR_W-1:0] derr_addr;
  wire [ERR_SYN_W-1:0] derr_syn;
  wire st_dir_grant;
  wire st_dir_recall;
  wire st_dir_evict;

  // Lookups in the tag RAM stage
  wire lk_valid;
  wire [LINE_W-1:0] lk_line;
  wire lk_ms_hit;
  wire [MSHR_W-1:0] lk_ms_idx;
  wire [3:0] lk_ms_pend;
  wire [1:0] lk_ms_merge_ok;
  wire [1:0] lk_ms_full;
  wire [NUM_WAYS-1:0] lk_ms_way_lock;
  wire lk_wb_hit;

  // Unit events
  wire ev_ms_fill_valid;
  wire [MSHR_W-1:0] ev_ms_fill_idx;
  wire ev_ms_fill_half;
  wire ev_ms_free_valid;
  wire [MSHR_W-1:0] ev_ms_free_idx;
  wire [SET_W-1:0] ev_ms_free_set;
  wire [WAY_W-1:0] ev_ms_free_way;
  wire [1:0] ev_ms_free_err;
  wire ev_wb_done_valid;
  wire [LINE_W-1:0] ev_wb_done_line;

  // MSHR allocate or merge
  wire ms_free_valid;
  wire [MSHR_W-1:0] ms_free_idx;
  wire [MAX_PARTS-1:0] ms_part_avail;
  wire ma_valid;
  wire ma_new;
  wire [MSHR_W-1:0] ma_idx;
  wire [LINE_W-1:0] ma_line;
  wire [WAY_W-1:0] ma_way;
  wire [PART_W-1:0] ma_part;
  wire [3:0] ma_pend;
  wire [1:0] ma_fetch;
  wire [127:0] ma_keep;
  wire ma_rd_valid;
  wire [SRC_W-1:0] ma_rd_src;
  wire [RID_W-1:0] ma_rd_rid;
  wire ma_rd_half;

  // Write-back allocate
  wire wb_free_valid;
  wire [WBB_W-1:0] wb_free_idx;
  wire [MAX_PARTS-1:0] wb_part_avail;
  wire [MAX_PARTS-1:0] wb_part_zero;
  wire wa_valid;
  wire [WBB_W-1:0] wa_idx;
  wire [LINE_W-1:0] wa_line;
  wire [PART_W-1:0] wa_part;
  wire [3:0] wa_sectors;
  wire [127:0] wa_strb;
  wire wa_direct;
  wire [HALF_W-1:0] wa_data;
  wire [POISON_W-1:0] wa_poison;
  wire wb_host_avail;
  wire wb_host_next;
  wire [MAX_PARTS-1:0] wb_mnt_avail;
  wire wb_rsv_mnt;
  wire wb_rsv_room;
  wire rv_host_hold;
  wire rv_host_end;
  wire rv_mnt_hold;
  wire [PART_W-1:0] rv_mnt_part;
  wire rv_mnt_end;

  // Data-array operation from commit
  wire [NUM_BANKS-1:0] da_bank_ready;
  wire dop_valid;
  wire [DOP_W-1:0] dop_kind;
  wire [SET_W-1:0] dop_set;
  wire [WAY_W-1:0] dop_way;
  wire [LINE_W-1:0] dop_line;
  wire dop_half;
  wire [63:0] dop_mask;
  wire [63:0] dop_vmask;
  wire [HALF_W-1:0] dop_data;
  wire [SRC_W-1:0] dop_src;
  wire [RID_W-1:0] dop_rid;
  wire [AOP_W-1:0] dop_aop;
  wire [ATYPE_W-1:0] dop_atype;
  wire [63:0] dop_cmp;
  wire [PART_W-1:0] dop_part;
  wire dop_vic_valid;
  wire [VIC_ID_W-1:0] dop_vic_idx;
  wire [LINE_W-1:0] dop_vic_line;
  wire [3:0] dop_vic_sectors;
  wire [127:0] dop_vic_vmask;

  // Victim data
  wire vd_valid;
  wire [VIC_ID_W-1:0] vd_idx;
  wire [1:0] vd_sector;
  wire [SECTOR_W-1:0] vd_data;
  wire [3:0] vd_poison;

  // MSHR fills and reads in the data array
  wire mop_valid;
  wire mop_ready;
  wire mop_kind;
  wire [MSHR_W-1:0] mop_tag;
  wire [SET_W-1:0] mop_set;
  wire [WAY_W-1:0] mop_way;
  wire [LINE_W-1:0] mop_line;
  wire mop_half;
  wire [HALF_W-1:0] mop_data;
  wire [POISON_W-1:0] mop_poison;
  wire [63:0] mop_keep;
  wire mrs_valid;
  wire [MSHR_W-1:0] mrs_tag;
  wire mrs_half;
  wire [HALF_W-1:0] mrs_data;
  wire [POISON_W-1:0] mrs_poison;

  // Memory commands
  wire rd_valid;
  wire rd_ready;
  wire [MEM_ID_W-1:0] rd_id;
  wire [LINE_W-1:0] rd_line;
  wire rd_half;
  wire [PART_W-1:0] rd_part;
  wire mr_valid;
  wire mr_ready;
  wire [MEM_ID_W-1:0] mr_id;
  wire [MEM_DATA_W-1:0] mr_data;
  wire [POISON_W-1:0] mr_poison;
  wire mr_err;
  wire wr_valid;
  wire wr_ready;
  wire [WBB_W-1:0] wr_idx;
  wire [MEM_ID_W-1:0] wr_id;
  wire [LINE_W-1:0] wr_line;
  wire [1:0] wr_halves;
  wire [PART_W-1:0] wr_part;
  wire wd_rd_valid;
  wire [WBB_W-1:0] wd_rd_idx;
  wire wd_rd_half;
  wire [MEM_DATA_W-1:0] wd_data;
  wire [63:0] wd_strb;
  wire [POISON_W-1:0] wd_poison;
  wire wd_done_valid;
  wire [WBB_W-1:0] wd_done_idx;
  wire b_valid;
  wire [MEM_ID_W-1:0] b_id;
  wire b_err;
  wire mem_b_fire = m_bvalid & m_bready;

  // Statistics
  wire st_slot_valid;
  wire [PART_W-1:0] st_slot_part;
  wire st_hit;
  wire st_miss;
  wire st_rbeat_valid;
  wire [PART_W-1:0] st_rbeat_part;
  wire st_wbeat_valid;
  wire [PART_W-1:0] st_wbeat_part;

  // Error events
  wire [NUM_SRCS-1:0] src_err_valid;
  wire [NUM_SRCS*ADDR_W-1:0] src_err_addr;
  wire tp_err_valid;
  wire tp_err_uncorr;
  wire [ADDR_W-1:0] tp_err_addr;
  wire [ERR_SYN_W-1:0] tp_err_syn;
  wire da_err_valid;
  wire da_err_uncorr;
  wire [ADDR_W-1:0] da_err_addr;
  wire [ERR_SYN_W-1:0] da_err_syn;
  wire [BANK_W:0] da_err_corr_cnt;
  wire [BANK_W:0] da_err_uncorr_cnt;
  wire ms_err_valid;
  wire [ADDR_W-1:0] ms_err_addr;
  wire wb_err_valid;
  wire [ADDR_W-1:0] wb_err_addr;

  // Client ports
  genvar gi;
  generate
    for (gi = 0; gi < NUM_PORTS; gi = gi + 1) begin : g_client
      dsy_client_port #(
          .CAPACITY_KIB(CAPACITY_KIB),
          .NUM_WAYS(NUM_WAYS),
          .NUM_PORTS(NUM_PORTS),
          .NUM_MSHRS(NUM_MSHRS),
          .NUM_PARTS(NUM_PARTS),
          .SRC_ID(gi)
      ) u_port (
          .clk(clk),
          .rst_n(rst_sync_n),
          .init_done(init_done),
          .cfg_part_en(cfg_part_en),
          .req_valid(cp_req_valid[gi]),
          .req_ready(cp_req_ready[gi*MAX_PARTS+:MAX_PARTS]),
          .req_opcode(cp_req_opcode[gi*REQ_OPC_W+:REQ_OPC_W]),
          .req_size(cp_req_size[gi]),
          .req_addr(cp_req_addr[gi*ADDR_W+:ADDR_W]),
          .req_mask(cp_req_mask[gi*64+:64]),
          .req_data(cp_req_data[gi*BEAT_W+:BEAT_W]),
          .req_last(cp_req_last[gi]),
          .req_part(cp_req_part[gi*PART_W+:PART_W]),
          .req_scope(cp_req_scope[gi]),
          .req_order(cp_req_order[gi*ORDER_W+:ORDER_W]),
          .req_cid(cp_req_cid[gi*CID_W+:CID_W]),
          .req_tag(cp_req_tag[gi*CTAG_W+:CTAG_W]),
          .req_aop(cp_req_aop[gi*AOP_W+:AOP_W]),
          .req_atype(cp_req_atype[gi*ATYPE_W+:ATYPE_W]),
          .rsp_valid(cp_rsp_valid[gi]),
          .rsp_ready(cp_rsp_ready[gi]),
          .rsp_data(cp_rsp_data[gi*BEAT_W+:BEAT_W]),
          .rsp_status(cp_rsp_status[gi*2+:2]),
          .rsp_poison(cp_rsp_poison[gi*4+:4]),
          .rsp_last(cp_rsp_last[gi]),
          .rsp_opcode(cp_rsp_opcode[gi*REQ_OPC_W+:REQ_OPC_W]),
          .rsp_cid(cp_rsp_cid[gi*CID_W+:CID_W]),
          .rsp_tag(cp_rsp_tag[gi*CTAG_W+:CTAG_W]),
          .rsp_order(cp_rsp_order[gi*ORDER_W+:ORDER_W]),
          .load_ok(src_load_ok[gi*MAX_PARTS+:MAX_PARTS]),
          .hold(src_hold[gi]),
          .hold_part(src_hold_part[gi*PART_W+:PART_W]),
          .chk_valid(src_chk_valid[gi]),
          .chk_op(src_chk_op[gi*OP_W+:OP_W]),
          .chk_admit(src_chk_admit[gi]),
          .rsv_iss(iss_rsv[gi]),
          .rsv_mshr(ms_rsv[gi]),
          .rel_cmt(cmt_rel[gi]),
          .rsp_credit(src_rsp_credit[gi*RSP_CREDIT_W+:RSP_CREDIT_W]),
          .da_rsp_valid(da_rsp_valid),
          .da_rsp_src(da_rsp_src),
          .da_rsp_rid(da_rsp_rid),
          .da_rsp_data(da_rsp_data),
          .da_rsp_poison(da_rsp_poison),
          .ms_rsp_valid(ms_rsp_valid),
          .ms_rsp_src(ms_rsp_src),
          .ms_rsp_rid(ms_rsp_rid),
          .ms_rsp_data(ms_rsp_data),
          .ms_rsp_poison(ms_rsp_poison),
          .ms_rsp_err(ms_rsp_err),
          .cm_rsp_valid(cm_rsp_valid),
          .cm_rsp_src(cm_rsp_src),
          .cm_rsp_rid(cm_rsp_rid),
          .cm_rsp_err(cm_rsp_err),
          .err_valid(src_err_valid[gi]),
          .err_addr(src_err_addr[gi*ADDR_W+:ADDR_W])
      );
    end
  endgenerate

  // Copy-engine port
  dsy_axi_port #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS),
      .SRC_ID(SRC_CE)
  ) u_ce_port (
      .clk(clk),
      .rst_n(rst_sync_n),
      .init_done(init_done),
      .cfg_part_en(cfg_part_en),
      .s_awvalid(ce_awvalid),
      .s_awready(ce_awready),
      .s_awid(ce_awid),
      .s_awaddr(ce_awaddr),
      .s_awlen(ce_awlen),
      .s_awsize(ce_awsize),
      .s_awburst(ce_awburst),
      .s_awuser(ce_awuser),
      .s_wvalid(ce_wvalid),
      .s_wready(ce_wready),
      .s_wdata(ce_wdata),
      .s_wstrb(ce_wstrb),
      .s_wlast(ce_wlast),
      .s_bvalid(ce_bvalid),
      .s_bready(ce_bready),
      .s_bid(ce_bid),
      .s_bresp(ce_bresp),
      .s_arvalid(ce_arvalid),
      .s_arready(ce_arready),
      .s_arid(ce_arid),
      .s_araddr(ce_araddr),
      .s_arlen(ce_arlen),
      .s_arsize(ce_arsize),
      .s_arburst(ce_arburst),
      .s_aruser(ce_aruser),
      .s_rvalid(ce_rvalid),
      .s_rready(ce_rready),
      .s_rid(ce_rid),
      .s_rdata(ce_rdata),
      .s_rresp(ce_rresp),
      .s_rlast(ce_rlast),
      .load_ok(src_load_ok[SRC_CE*MAX_PARTS+:MAX_PARTS]),
      .hold(src_hold[SRC_CE]),
      .hold_part(src_hold_part[SRC_CE*PART_W+:PART_W]),
      .chk_valid(src_chk_valid[SRC_CE]),
      .chk_op(src_chk_op[SRC_CE*OP_W+:OP_W]),
      .chk_admit(src_chk_admit[SRC_CE]),
      .rsv_iss(iss_rsv[SRC_CE]),
      .rsv_mshr(ms_rsv[SRC_CE]),
      .rel_cmt(cmt_rel[SRC_CE]),
      .rsp_credit(src_rsp_credit[SRC_CE*RSP_CREDIT_W+:RSP_CREDIT_W]),
      .da_rsp_valid(da_rsp_valid),
      .da_rsp_src(da_rsp_src),
      .da_rsp_rid(da_rsp_rid),
      .da_rsp_data(da_rsp_data),
      .da_rsp_poison(da_rsp_poison),
      .ms_rsp_valid(ms_rsp_valid),
      .ms_rsp_src(ms_rsp_src),
      .ms_rsp_rid(ms_rsp_rid),
      .ms_rsp_data(ms_rsp_data),
      .ms_rsp_poison(ms_rsp_poison),
      .ms_rsp_err(ms_rsp_err),
      .cm_rsp_valid(cm_rsp_valid),
      .cm_rsp_src(cm_rsp_src),
      .cm_rsp_rid(cm_rsp_rid),
      .cm_rsp_err(cm_rsp_err),
      .err_valid(src_err_valid[SRC_CE]),
      .err_addr(src_err_addr[SRC_CE*ADDR_W+:ADDR_W])
  );

  // Host I/O port
  dsy_axi_port #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS),
      .SRC_ID(SRC_HIO)
  ) u_hio_port (
      .clk(clk),
      .rst_n(rst_sync_n),
      .init_done(init_done),
      .cfg_part_en(cfg_part_en),
      .s_awvalid(hio_awvalid),
      .s_awready(hio_awready),
      .s_awid(hio_awid),
      .s_awaddr(hio_awaddr),
      .s_awlen(hio_awlen),
      .s_awsize(hio_awsize),
      .s_awburst(hio_awburst),
      .s_awuser(hio_awuser),
      .s_wvalid(hio_wvalid),
      .s_wready(hio_wready),
      .s_wdata(hio_wdata),
      .s_wstrb(hio_wstrb),
      .s_wlast(hio_wlast),
      .s_bvalid(hio_bvalid),
      .s_bready(hio_bready),
      .s_bid(hio_bid),
      .s_bresp(hio_bresp),
      .s_arvalid(hio_arvalid),
      .s_arready(hio_arready),
      .s_arid(hio_arid),
      .s_araddr(hio_araddr),
      .s_arlen(hio_arlen),
      .s_arsize(hio_arsize),
      .s_arburst(hio_arburst),
      .s_aruser(hio_aruser),
      .s_rvalid(hio_rvalid),
      .s_rready(hio_rready),
      .s_rid(hio_rid),
      .s_rdata(hio_rdata),
      .s_rresp(hio_rresp),
      .s_rlast(hio_rlast),
      .load_ok(src_load_ok[SRC_HIO*MAX_PARTS+:MAX_PARTS]),
      .hold(src_hold[SRC_HIO]),
      .hold_part(src_hold_part[SRC_HIO*PART_W+:PART_W]),
      .chk_valid(src_chk_valid[SRC_HIO]),
      .chk_op(src_chk_op[SRC_HIO*OP_W+:OP_W]),
      .chk_admit(src_chk_admit[SRC_HIO]),
      .rsv_iss(iss_rsv[SRC_HIO]),
      .rsv_mshr(ms_rsv[SRC_HIO]),
      .rel_cmt(cmt_rel[SRC_HIO]),
      .rsp_credit(src_rsp_credit[SRC_HIO*RSP_CREDIT_W+:RSP_CREDIT_W]),
      .da_rsp_valid(da_rsp_valid),
      .da_rsp_src(da_rsp_src),
      .da_rsp_rid(da_rsp_rid),
      .da_rsp_data(da_rsp_data),
      .da_rsp_poison(da_rsp_poison),
      .ms_rsp_valid(ms_rsp_valid),
      .ms_rsp_src(ms_rsp_src),
      .ms_rsp_rid(ms_rsp_rid),
      .ms_rsp_data(ms_rsp_data),
      .ms_rsp_poison(ms_rsp_poison),
      .ms_rsp_err(ms_rsp_err),
      .cm_rsp_valid(cm_rsp_valid),
      .cm_rsp_src(cm_rsp_src),
      .cm_rsp_rid(cm_rsp_rid),
      .cm_rsp_err(cm_rsp_err),
      .err_valid(src_err_valid[SRC_HIO]),
      .err_addr(src_err_addr[SRC_HIO*ADDR_W+:ADDR_W])
  );

  // Ingress arbiter
  dsy_ingress #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS)
  ) u_ingress (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_ing_weight(cfg_ing_weight),
      .cfg_hnq_quota(cfg_hnq_quota),
      .hold(src_hold),
      .hold_part(src_hold_part),
      .load_ok(src_load_ok),
      .chk_valid(src_chk_valid),
      .chk_op(src_chk_op),
      .chk_admit(src_chk_admit),
      .hnq_occ(hnq_occ),
      .hnq_free(hnq_free),
      .adm_valid(adm_valid),
      .adm_op(adm_op)
  );

  // Home-node ordering queue
  dsy_hnq #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS)
  ) u_hnq (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_ing_weight(cfg_ing_weight),
      .cfg_hnq_quota(cfg_hnq_quota),
      .cfg_mnt_interval(cfg_mnt_interval),
      .cfg_way_mask(cfg_way_mask),
      .adm_valid(adm_valid),
      .adm_op(adm_op),
      .hnq_occ(hnq_occ),
      .hnq_free(hnq_free),
      .rsp_credit(src_rsp_credit),
      .iss_rsv(iss_rsv),
      .aux_valid(aux_valid),
      .aux_op(aux_op),
      .aux_ready(aux_ready),
      .mnt_valid(mnt_valid),
      .mnt_op(mnt_op),
      .mnt_ready(mnt_ready),
      .mnt_hold_valid(mnt_hold_valid),
      .mnt_hold_set(mnt_hold_set),
      .iss_valid(iss_valid),
      .iss_cls(iss_cls),
      .iss_idx(iss_idx),
      .iss_op(iss_op),
      .iss_set(iss_set),
      .iss_retry(iss_retry),
      .iss_fetch_err(iss_fetch_err),
      .iss_rcl_wake(iss_rcl_wake),
      .cmt_valid(cmt_valid),
      .cmt_cls(cmt_cls),
      .cmt_idx(cmt_idx),
      .cmt_done(cmt_done),
      .cmt_reason(cmt_reason),
      .cmt_mshr(cmt_mshr),
      .cmt_fetch(cmt_fetch),
      .cmt_way_held(cmt_way_held),
      .ev_ms_free_valid(ev_ms_free_valid),
      .ev_ms_free_idx(ev_ms_free_idx),
      .ev_ms_free_set(ev_ms_free_set),
      .ev_ms_free_way(ev_ms_free_way),
      .ev_ms_free_err(ev_ms_free_err),
      .ev_wb_done_valid(ev_wb_done_valid),
      .ev_wb_done_line(ev_wb_done_line),
      .ev_rcl_done_valid(ev_rcl_done_valid),
      .ev_rcl_done_line(ev_rcl_done_line),
      .ev_hseq_valid(ev_hseq_valid),
      .ev_hseq_next(ev_hseq_next),
      .ev_rp_valid(rp_valid),
      .ev_rp_line(rp_line),
      .ms_part_avail(ms_part_avail),
      .wb_part_avail(wb_part_avail),
      .rcl_room(rcl_room)
  );

  // Tag pipeline
  dsy_tag_pipe #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS)
  ) u_tag_pipe (
      .clk(clk),
      .rst_n(rst_sync_n),
      .init_done(tp_init_done),
      .cfg_way_mask(cfg_way_mask),
      .iss_valid(iss_valid),
      .iss_cls(iss_cls),
      .iss_idx(iss_idx),
      .iss_op(iss_op),
      .iss_set(iss_set),
      .iss_retry(iss_retry),
      .iss_fetch_err(iss_fetch_err),
      .iss_rcl_wake(iss_rcl_wake),
      .cmt_valid(cmt_valid),
      .cmt_cls(cmt_cls),
      .cmt_idx(cmt_idx),
      .cmt_src(cmt_src),
      .cmt_rid(cmt_rid),
      .cmt_done(cmt_done),
      .cmt_reason(cmt_reason),
      .cmt_mshr(cmt_mshr),
      .cmt_fetch(cmt_fetch),
      .cmt_way_held(cmt_way_held),
      .ev_hseq_valid(ev_hseq_valid),
      .ev_hseq_next(ev_hseq_next),
      .cmt_rel(cmt_rel),
      .mnt_more(cm_mnt_more),
      .mnt_wb(cm_mnt_wb),
      .mnt_drop(cm_mnt_drop),
      .rp_valid(rp_valid),
      .rp_line(rp_line),
      .mnt_ways(cm_mnt_ways),
      .cm_rsp_valid(cm_rsp_valid),
      .cm_rsp_src(cm_rsp_src),
      .cm_rsp_rid(cm_rsp_rid),
      .cm_rsp_err(cm_rsp_err),
      .lk_valid(lk_valid),
      .lk_line(lk_line),
      .lk_ms_hit(lk_ms_hit),
      .lk_ms_idx(lk_ms_idx),
      .lk_ms_pend(lk_ms_pend),
      .lk_ms_merge_ok(lk_ms_merge_ok),
      .lk_ms_full(lk_ms_full),
      .lk_ms_way_lock(lk_ms_way_lock),
      .lk_wb_hit(lk_wb_hit),
      .dir_lk_valid(dir_lk_valid),
      .dir_lk_line(dir_lk_line),
      .dir_entries(dir_entries),
      .dir_match(dir_match),
      .dir_use(dir_use),
      .dir_rcl(dir_rcl),
      .dir_gpend(dir_gpend),
      .dir_bad(dir_bad),
      .dir_rr_ptr(dir_rr_ptr),
      .dir_line_rcl(dir_line_rcl),
      .dir_line_rcl_shared(dir_line_rcl_shared),
      .dir_line_rcl_for(dir_line_rcl_for),
      .dir_line_rcl_for_tag(dir_line_rcl_for_tag),
      .dir_line_victim_wait(dir_line_victim_wait),
      .rcl_room(rcl_room),
      .gnt_free_slot(gnt_free_slot),
      .dw_valid(dw_valid),
      .dw_set(dw_set),
      .dw_way(dw_way),
      .dw_entry(dw_entry),
      .rcl_push(rcl_push),
      .rcl_to_shared(rcl_to_shared),
      .rcl_line(rcl_line),
      .rcl_dir_evict(rcl_dir_evict),
      .rcl_for_tag(rcl_for_tag),
      .gnt_push(gnt_push),
      .gnt_exclusive(gnt_exclusive),
      .gnt_line(gnt_line),
      .gnt_txn(gnt_txn),
      .eack_push(eack_push),
      .eack_line(eack_line),
      .eack_txn(eack_txn),
      .ev_rcl_done_valid(ev_rcl_done_valid),
      .ev_rcl_done_line(ev_rcl_done_line),
      .derr_valid(derr_valid),
      .derr_addr(derr_addr),
      .derr_syn(derr_syn),
      .ev_ms_fill_valid(ev_ms_fill_valid),
      .ev_ms_fill_idx(ev_ms_fill_idx),
      .ev_ms_fill_half(ev_ms_fill_half),
      .ev_ms_free_valid(ev_ms_free_valid),
      .ev_ms_free_idx(ev_ms_free_idx),
      .ev_ms_free_set(ev_ms_free_set),
      .ev_wb_done_valid(ev_wb_done_valid),
      .ev_wb_done_line(ev_wb_done_line),
      .ms_free_valid(ms_free_valid),
      .ms_free_idx(ms_free_idx),
      .ms_part_avail(ms_part_avail),
      .ma_valid(ma_valid),
      .ma_new(ma_new),
      .ma_idx(ma_idx),
      .ma_line(ma_line),
      .ma_way(ma_way),
      .ma_part(ma_part),
      .ma_pend(ma_pend),
      .ma_fetch(ma_fetch),
      .ma_keep(ma_keep),
      .ma_rd_valid(ma_rd_valid),
      .ma_rd_src(ma_rd_src),
      .ma_rd_rid(ma_rd_rid),
      .ma_rd_half(ma_rd_half),
      .wb_free_valid(wb_free_valid),
      .wb_free_idx(wb_free_idx),
      .wb_part_avail(wb_part_avail),
      .wb_part_zero(wb_part_zero),
      .wb_host_avail(wb_host_avail),
      .wb_mnt_avail(wb_mnt_avail),
      .wb_rsv_mnt(wb_rsv_mnt),
      .rv_host_hold(rv_host_hold),
      .rv_host_end(rv_host_end),
      .rv_mnt_hold(rv_mnt_hold),
      .rv_mnt_part(rv_mnt_part),
      .rv_mnt_end(rv_mnt_end),
      .wa_valid(wa_valid),
      .wa_idx(wa_idx),
      .wa_line(wa_line),
      .wa_part(wa_part),
      .wa_sectors(wa_sectors),
      .wa_strb(wa_strb),
      .wa_direct(wa_direct),
      .wa_data(wa_data),
      .wa_poison(wa_poison),
      .da_bank_ready(da_bank_ready),
      .dop_valid(dop_valid),
      .dop_kind(dop_kind),
      .dop_set(dop_set),
      .dop_way(dop_way),
      .dop_line(dop_line),
      .dop_half(dop_half),
      .dop_mask(dop_mask),
      .dop_vmask(dop_vmask),
      .dop_data(dop_data),
      .dop_src(dop_src),
      .dop_rid(dop_rid),
      .dop_aop(dop_aop),
      .dop_atype(dop_atype),
      .dop_cmp(dop_cmp),
      .dop_part(dop_part),
      .dop_vic_valid(dop_vic_valid),
      .dop_vic_idx(dop_vic_idx),
      .dop_vic_line(dop_vic_line),
      .dop_vic_sectors(dop_vic_sectors),
      .dop_vic_vmask(dop_vic_vmask),
      .st_slot_valid(st_slot_valid),
      .st_slot_part(st_slot_part),
      .st_hit(st_hit),
      .st_miss(st_miss),
      .err_valid(tp_err_valid),
      .err_uncorr(tp_err_uncorr),
      .err_addr(tp_err_addr),
      .err_syn(tp_err_syn)
  );

  // Data array
  dsy_data_array #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS)
  ) u_data_array (
      .clk(clk),
      .rst_n(rst_sync_n),
      .da_bank_ready(da_bank_ready),
      .dop_valid(dop_valid),
      .dop_kind(dop_kind),
      .dop_set(dop_set),
      .dop_way(dop_way),
      .dop_line(dop_line),
      .dop_half(dop_half),
      .dop_mask(dop_mask),
      .dop_vmask(dop_vmask),
      .dop_data(dop_data),
      .dop_src(dop_src),
      .dop_rid(dop_rid),
      .dop_aop(dop_aop),
      .dop_atype(dop_atype),
      .dop_cmp(dop_cmp),
      .dop_part(dop_part),
      .dop_vic_valid(dop_vic_valid),
      .dop_vic_idx(dop_vic_idx),
      .dop_vic_line(dop_vic_line),
      .dop_vic_sectors(dop_vic_sectors),
      .dop_vic_vmask(dop_vic_vmask),
      .da_rsp_valid(da_rsp_valid),
      .da_rsp_src(da_rsp_src),
      .da_rsp_rid(da_rsp_rid),
      .da_rsp_data(da_rsp_data),
      .da_rsp_poison(da_rsp_poison),
      .vd_valid(vd_valid),
      .vd_idx(vd_idx),
      .vd_sector(vd_sector),
      .vd_data(vd_data),
      .vd_poison(vd_poison),
      .mop_valid(mop_valid),
      .mop_ready(mop_ready),
      .mop_kind(mop_kind),
      .mop_tag(mop_tag),
      .mop_set(mop_set),
      .mop_way(mop_way),
      .mop_line(mop_line),
      .mop_half(mop_half),
      .mop_data(mop_data),
      .mop_poison(mop_poison),
      .mop_keep(mop_keep),
      .mrs_valid(mrs_valid),
      .mrs_tag(mrs_tag),
      .mrs_half(mrs_half),
      .mrs_data(mrs_data),
      .mrs_poison(mrs_poison),
      .err_valid(da_err_valid),
      .err_uncorr(da_err_uncorr),
      .err_addr(da_err_addr),
      .err_syn(da_err_syn),
      .err_corr_cnt(da_err_corr_cnt),
      .err_uncorr_cnt(da_err_uncorr_cnt)
  );

  // MSHR file
  dsy_mshr #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS)
  ) u_mshr (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_ms_quota(cfg_ms_quota),
      .lk_valid(lk_valid),
      .lk_line(lk_line),
      .lk_ms_hit(lk_ms_hit),
      .lk_ms_idx(lk_ms_idx),
      .lk_ms_pend(lk_ms_pend),
      .lk_ms_merge_ok(lk_ms_merge_ok),
      .lk_ms_full(lk_ms_full),
      .lk_ms_way_lock(lk_ms_way_lock),
      .ms_free_valid(ms_free_valid),
      .ms_free_idx(ms_free_idx),
      .ms_part_avail(ms_part_avail),
      .ma_valid(ma_valid),
      .ma_new(ma_new),
      .ma_idx(ma_idx),
      .ma_line(ma_line),
      .ma_way(ma_way),
      .ma_part(ma_part),
      .ma_pend(ma_pend),
      .ma_fetch(ma_fetch),
      .ma_keep(ma_keep),
      .ma_rd_valid(ma_rd_valid),
      .ma_rd_src(ma_rd_src),
      .ma_rd_rid(ma_rd_rid),
      .ma_rd_half(ma_rd_half),
      .ev_ms_fill_valid(ev_ms_fill_valid),
      .ev_ms_fill_idx(ev_ms_fill_idx),
      .ev_ms_fill_half(ev_ms_fill_half),
      .ev_ms_free_valid(ev_ms_free_valid),
      .ev_ms_free_idx(ev_ms_free_idx),
      .ev_ms_free_set(ev_ms_free_set),
      .ev_ms_free_way(ev_ms_free_way),
      .ev_ms_free_err(ev_ms_free_err),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_id(rd_id),
      .rd_line(rd_line),
      .rd_half(rd_half),
      .rd_part(rd_part),
      .mr_valid(mr_valid),
      .mr_ready(mr_ready),
      .mr_id(mr_id),
      .mr_data(mr_data),
      .mr_poison(mr_poison),
      .mr_err(mr_err),
      .mop_valid(mop_valid),
      .mop_ready(mop_ready),
      .mop_kind(mop_kind),
      .mop_tag(mop_tag),
      .mop_set(mop_set),
      .mop_way(mop_way),
      .mop_line(mop_line),
      .mop_half(mop_half),
      .mop_data(mop_data),
      .mop_poison(mop_poison),
      .mop_keep(mop_keep),
      .mrs_valid(mrs_valid),
      .mrs_tag(mrs_tag),
      .mrs_half(mrs_half),
      .mrs_data(mrs_data),
      .mrs_poison(mrs_poison),
      .ms_rsp_valid(ms_rsp_valid),
      .ms_rsp_src(ms_rsp_src),
      .ms_rsp_rid(ms_rsp_rid),
      .ms_rsp_data(ms_rsp_data),
      .ms_rsp_poison(ms_rsp_poison),
      .ms_rsp_err(ms_rsp_err),
      .rsp_credit(src_rsp_credit),
      .iss_rsv(iss_rsv),
      .ms_rsv(ms_rsv),
      .aux_valid(ms_aux_valid),
      .aux_op(ms_aux_op),
      .aux_ready(ms_aux_ready),
      .cmt_valid(cmt_valid),
      .cmt_cls(cmt_cls),
      .cmt_src(cmt_src),
      .cmt_rid(cmt_rid),
      .cmt_done(cmt_done),
      .err_valid(ms_err_valid),
      .err_addr(ms_err_addr)
  );

  // Write-back buffer
  dsy_wbb #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS)
  ) u_wbb (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_wb_quota(cfg_wb_quota),
      .lk_valid(lk_valid),
      .lk_line(lk_line),
      .lk_wb_hit(lk_wb_hit),
      .wb_free_valid(wb_free_valid),
      .wb_free_idx(wb_free_idx),
      .wb_part_avail(wb_part_avail),
      .wb_part_zero(wb_part_zero),
      .wb_host_avail(wb_host_avail),
      .wb_host_next(wb_host_next),
      .wb_mnt_avail(wb_mnt_avail),
      .wb_rsv_mnt(wb_rsv_mnt),
      .wb_rsv_room(wb_rsv_room),
      .rv_host_hold(rv_host_hold),
      .rv_host_end(rv_host_end),
      .rv_mnt_hold(rv_mnt_hold),
      .rv_mnt_part(rv_mnt_part),
      .rv_mnt_end(rv_mnt_end),
      .wa_valid(wa_valid),
      .wa_idx(wa_idx),
      .wa_line(wa_line),
      .wa_part(wa_part),
      .wa_sectors(wa_sectors),
      .wa_strb(wa_strb),
      .wa_direct(wa_direct),
      .wa_data(wa_data),
      .wa_poison(wa_poison),
      .vd_valid(vd_valid & ~vd_idx[WBB_W]),
      .vd_idx(vd_idx[WBB_W-1:0]),
      .vd_sector(vd_sector),
      .vd_data(vd_data),
      .vd_poison(vd_poison),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_idx(wr_idx),
      .wr_id(wr_id),
      .wr_line(wr_line),
      .wr_halves(wr_halves),
      .wr_part(wr_part),
      .wd_rd_valid(wd_rd_valid),
      .wd_rd_idx(wd_rd_idx),
      .wd_rd_half(wd_rd_half),
      .wd_data(wd_data),
      .wd_strb(wd_strb),
      .wd_poison(wd_poison),
      .wd_done_valid(wd_done_valid),
      .wd_done_idx(wd_done_idx),
      .b_valid(b_valid),
      .b_id(b_id),
      .b_err(b_err),
      .b_next_valid(mem_b_fire),
      .b_next_id(m_bid),
      .ev_wb_done_valid(ev_wb_done_valid),
      .ev_wb_done_line(ev_wb_done_line),
      .slot_busy(wb_slot_busy),
      .slot_next(wb_slot_next),
      .err_valid(wb_err_valid),
      .err_addr(wb_err_addr)
  );

  // Memory-port scheduler
  dsy_mem_sched #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS)
  ) u_mem_sched (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_mem_weight(cfg_mem_weight),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_id(rd_id),
      .rd_line(rd_line),
      .rd_half(rd_half),
      .rd_part(rd_part),
      .mr_valid(mr_valid),
      .mr_ready(mr_ready),
      .mr_id(mr_id),
      .mr_data(mr_data),
      .mr_poison(mr_poison),
      .mr_err(mr_err),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_idx(wr_idx),
      .wr_id(wr_id),
      .wr_line(wr_line),
      .wr_halves(wr_halves),
      .wr_part(wr_part),
      .wd_rd_valid(wd_rd_valid),
      .wd_rd_idx(wd_rd_idx),
      .wd_rd_half(wd_rd_half),
      .wd_data(wd_data),
      .wd_strb(wd_strb),
      .wd_poison(wd_poison),
      .wd_done_valid(wd_done_valid),
      .wd_done_idx(wd_done_idx),
      .b_valid(b_valid),
      .b_id(b_id),
      .b_err(b_err),
      .m_awvalid(m_awvalid),
      .m_awready(m_awready),
      .m_awid(m_awid),
      .m_awaddr(m_awaddr),
      .m_awlen(m_awlen),
      .m_awsize(m_awsize),
      .m_awburst(m_awburst),
      .m_wvalid(m_wvalid),
      .m_wready(m_wready),
      .m_wdata(m_wdata),
      .m_wstrb(m_wstrb),
      .m_wuser(m_wuser),
      .m_wlast(m_wlast),
      .m_bvalid(m_bvalid),
      .m_bready(m_bready),
      .m_bid(m_bid),
      .m_bresp(m_bresp),
      .m_arvalid(m_arvalid),
      .m_arready(m_arready),
      .m_arid(m_arid),
      .m_araddr(m_araddr),
      .m_arlen(m_arlen),
      .m_arsize(m_arsize),
      .m_arburst(m_arburst),
      .m_rvalid(m_rvalid),
      .m_rready(m_rready),
      .m_rid(m_rid),
      .m_rdata(m_rdata),
      .m_rresp(m_rresp),
      .m_ruser(m_ruser),
      .m_rlast(m_rlast),
      .st_rbeat_valid(st_rbeat_valid),
      .st_rbeat_part(st_rbeat_part),
      .st_wbeat_valid(st_wbeat_valid),
      .st_wbeat_part(st_wbeat_part)
  );

  // Malformed-request events from the ports, first port wins the address
  reg [ADDR_W-1:0] req_err_addr;
  reg [3:0] req_err_cnt;
  integer si;

  always @(*) begin
    req_err_addr = {ADDR_W{1'b0}};
    req_err_cnt  = 4'd0;
    for (si = NUM_SRCS - 1; si >= 0; si = si - 1) begin
      if (src_err_valid[si]) begin
        req_err_addr = src_err_addr[si*ADDR_W+:ADDR_W];
        req_err_cnt  = req_err_cnt + 4'd1;
      end
    end
  end

  // Registers
  dsy_regs #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_sync_n),
      .init_done(init_done),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq),
      .cfg_part_en(cfg_part_en),
      .cfg_way_mask(cfg_way_mask),
      .cfg_hnq_quota(cfg_hnq_quota),
      .cfg_ms_quota(cfg_ms_quota),
      .cfg_wb_quota(cfg_wb_quota),
      .cfg_ing_weight(cfg_ing_weight),
      .cfg_mem_weight(cfg_mem_weight),
      .cfg_mnt_interval(cfg_mnt_interval),
      .cfg_mnt_base(cfg_mnt_base),
      .cfg_mnt_lines(cfg_mnt_lines),
      .mnt_cmd_wr(mnt_cmd_wr),
      .mnt_cmd_data(mnt_cmd_data),
      .mnt_ways_wr(mnt_ways_wr),
      .mnt_ways_part(mnt_ways_part),
      .mnt_ways_data(mnt_ways_data),
      .mnt_cmd(mnt_cmd),
      .mnt_status(mnt_status),
      .mnt_progress(mnt_progress),
      .mnt_wb_count(mnt_wb_count),
      .mnt_drop_count(mnt_drop_count),
      .ev_mnt_done(ev_mnt_done),
      .ev_mnt_err(ev_mnt_err),
      .ev_err_valid({
        wb_err_valid, ms_err_valid, derr_valid, tp_err_valid, da_err_valid, |src_err_valid
      }),
      .ev_err_uncorr({1'b1, 1'b1, 1'b1, tp_err_uncorr, da_err_uncorr, 1'b0}),
      .ev_err_addr({wb_err_addr, ms_err_addr, derr_addr, tp_err_addr, da_err_addr, req_err_addr}),
      .ev_err_syn({
        {ERR_SYN_W{1'b0}}, {ERR_SYN_W{1'b0}}, derr_syn, tp_err_syn, da_err_syn, {ERR_SYN_W{1'b0}}
      }),
      .ev_req_err_cnt(req_err_cnt),
      .ev_data_corr_cnt(da_err_corr_cnt),
      .ev_data_uncorr_cnt(da_err_uncorr_cnt),
      .st_slot_valid(st_slot_valid),
      .st_slot_part(st_slot_part),
      .st_hit(st_hit),
      .st_miss(st_miss),
      .st_rbeat_valid(st_rbeat_valid),
      .st_rbeat_part(st_rbeat_part),
      .st_wbeat_valid(st_wbeat_valid),
      .st_wbeat_part(st_wbeat_part),
      .st_dir_grant(st_dir_grant),
      .st_dir_recall(st_dir_recall),
      .st_dir_evict(st_dir_evict)
  );

  // Maintenance engine
  dsy_maint #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS)
  ) u_maint (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cfg_way_mask(cfg_way_mask),
      .cfg_mnt_base(cfg_mnt_base),
      .cfg_mnt_lines(cfg_mnt_lines),
      .cmd_wr(mnt_cmd_wr),
      .cmd_data(mnt_cmd_data),
      .ways_wr(mnt_ways_wr),
      .ways_part(mnt_ways_part),
      .ways_data(mnt_ways_data),
      .mnt_valid(mnt_valid),
      .mnt_op(mnt_op),
      .mnt_ready(mnt_ready),
      .mnt_hold_valid(mnt_hold_valid),
      .mnt_hold_set(mnt_hold_set),
      .cmt_valid(cmt_valid),
      .cmt_cls(cmt_cls),
      .cmt_done(cmt_done),
      .cmt_reason(cmt_reason),
      .cmt_mshr(cmt_mshr),
      .cm_mnt_more(cm_mnt_more),
      .cm_mnt_wb(cm_mnt_wb),
      .cm_mnt_drop(cm_mnt_drop),
      .cm_mnt_ways(cm_mnt_ways),
      .ev_ms_free_valid(ev_ms_free_valid),
      .ev_ms_free_idx(ev_ms_free_idx),
      .ev_ms_free_set(ev_ms_free_set),
      .wb_slot_busy(wb_slot_busy),
      .wb_slot_next(wb_slot_next),
      .wb_rsv_room(wb_rsv_room),
      .b_valid(b_valid),
      .b_id(b_id),
      .b_err(b_err),
      .mnt_cmd(mnt_cmd),
      .mnt_status(mnt_status),
      .mnt_progress(mnt_progress),
      .mnt_wb_count(mnt_wb_count),
      .mnt_drop_count(mnt_drop_count),
      .ev_mnt_done(ev_mnt_done),
      .ev_mnt_err(ev_mnt_err)
  );

  // Host agent
  assign init_done = tp_init_done & dir_walk_done;
  assign src_err_valid[SRC_HREQ] = 1'b0;
  assign src_err_addr[SRC_HREQ*ADDR_W+:ADDR_W] = {ADDR_W{1'b0}};

  dsy_hod #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS)
  ) u_hod (
      .clk(clk),
      .rst_n(rst_sync_n),
      .init_done(init_done),
      .dir_walk_done(dir_walk_done),
      .ho_req_valid(ho_req_valid),
      .ho_req_ready(ho_req_ready),
      .ho_req_op(ho_req_op),
      .ho_req_addr(ho_req_addr),
      .ho_req_txn(ho_req_txn),
      .ho_wb_valid(ho_wb_valid),
      .ho_wb_ready(ho_wb_ready),
      .ho_wb_op(ho_wb_op),
      .ho_wb_addr(ho_wb_addr),
      .ho_wb_txn(ho_wb_txn),
      .ho_wb_data(ho_wb_data),
      .ho_wb_poison(ho_wb_poison),
      .ho_wb_last(ho_wb_last),
      .ho_rcl_valid(ho_rcl_valid),
      .ho_rcl_ready(ho_rcl_ready),
      .ho_rcl_op(ho_rcl_op),
      .ho_rcl_addr(ho_rcl_addr),
      .ho_gnt_valid(ho_gnt_valid),
      .ho_gnt_ready(ho_gnt_ready),
      .ho_gnt_op(ho_gnt_op),
      .ho_gnt_addr(ho_gnt_addr),
      .ho_gnt_txn(ho_gnt_txn),
      .ho_gnt_data(ho_gnt_data),
      .ho_gnt_poison(ho_gnt_poison),
      .ho_gnt_last(ho_gnt_last),
      .load_ok(src_load_ok[SRC_HREQ*MAX_PARTS+:MAX_PARTS]),
      .hold(src_hold[SRC_HREQ]),
      .hold_part(src_hold_part[SRC_HREQ*PART_W+:PART_W]),
      .chk_valid(src_chk_valid[SRC_HREQ]),
      .chk_op(src_chk_op[SRC_HREQ*OP_W+:OP_W]),
      .chk_admit(src_chk_admit[SRC_HREQ]),
      .iss_rsv(iss_rsv[SRC_HREQ]),
      .rsp_credit(src_rsp_credit[SRC_HREQ*RSP_CREDIT_W+:RSP_CREDIT_W]),
      .ms_aux_valid(ms_aux_valid),
      .ms_aux_op(ms_aux_op),
      .ms_aux_ready(ms_aux_ready),
      .aux_valid(aux_valid),
      .aux_op(aux_op),
      .aux_ready(aux_ready),
      .cmt_valid(cmt_valid),
      .cmt_cls(cmt_cls),
      .cmt_src(cmt_src),
      .cmt_done(cmt_done),
      .cmt_reason(cmt_reason),
      .cmt_mshr(cmt_mshr),
      .ev_ms_free_valid(ev_ms_free_valid),
      .ev_ms_free_idx(ev_ms_free_idx),
      .ev_wb_done_valid(ev_wb_done_valid),
      .ev_wb_done_line(ev_wb_done_line),
      .ms_part_avail(ms_part_avail),
      .wb_host_avail(wb_host_avail),
      .wb_host_next(wb_host_next),
      .dir_lk_valid(dir_lk_valid),
      .dir_lk_line(dir_lk_line),
      .dir_entries(dir_entries),
      .dir_match(dir_match),
      .dir_use(dir_use),
      .dir_rcl(dir_rcl),
      .dir_gpend(dir_gpend),
      .dir_bad(dir_bad),
      .dir_rr_ptr(dir_rr_ptr),
      .dir_line_rcl(dir_line_rcl),
      .dir_line_rcl_shared(dir_line_rcl_shared),
      .dir_line_rcl_for(dir_line_rcl_for),
      .dir_line_rcl_for_tag(dir_line_rcl_for_tag),
      .dir_line_victim_wait(dir_line_victim_wait),
      .rcl_room(rcl_room),
      .gnt_free_slot(gnt_free_slot),
      .dw_valid(dw_valid),
      .dw_set(dw_set),
      .dw_way(dw_way),
      .dw_entry(dw_entry),
      .rcl_push(rcl_push),
      .rcl_to_shared(rcl_to_shared),
      .rcl_line(rcl_line),
      .rcl_dir_evict(rcl_dir_evict),
      .rcl_for_tag(rcl_for_tag),
      .gnt_push(gnt_push),
      .gnt_exclusive(gnt_exclusive),
      .gnt_line(gnt_line),
      .gnt_txn(gnt_txn),
      .eack_push(eack_push),
      .eack_line(eack_line),
      .eack_txn(eack_txn),
      .vd_valid(vd_valid),
      .vd_idx(vd_idx),
      .vd_sector(vd_sector),
      .vd_data(vd_data),
      .vd_poison(vd_poison),
      .st_grant(st_dir_grant),
      .st_recall(st_dir_recall),
      .st_dir_evict(st_dir_evict)
  );

endmodule
