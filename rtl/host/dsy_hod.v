// Host agent of the slice: the ownership directory and the four host channels. Requests
// enter the ordering queue as their own source, write-back channel messages issue as the
// completion class beside the MSHR repairs, and the commit stage decides every directory
// change, recall and grant, which this unit then carries out on the channels.
module dsy_hod (
    clk,
    rst_n,
    init_done,
    dir_walk_done,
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
    load_ok,
    hold,
    hold_part,
    chk_valid,
    chk_op,
    chk_admit,
    iss_rsv,
    rsp_credit,
    ms_aux_valid,
    ms_aux_op,
    ms_aux_ready,
    aux_valid,
    aux_op,
    aux_ready,
    cmt_valid,
    cmt_cls,
    cmt_src,
    cmt_done,
    cmt_reason,
    cmt_mshr,
    ev_ms_free_valid,
    ev_ms_free_idx,
    ev_wb_done_valid,
    ev_wb_done_line,
    ms_part_avail,
    wb_host_avail,
    wb_host_next,
    dir_lk_valid,
    dir_lk_line,
    dir_entries,
    dir_match,
    dir_use,
    dir_rcl,
    dir_gpend,
    dir_bad,
    dir_rr_ptr,
    dir_line_rcl,
    dir_line_rcl_shared,
    dir_line_rcl_for,
    dir_line_rcl_for_tag,
    dir_line_victim_wait,
    rcl_room,
    gnt_free_slot,
    dw_valid,
    dw_set,
    dw_way,
    dw_entry,
    rcl_push,
    rcl_to_shared,
    rcl_line,
    rcl_dir_evict,
    rcl_for_tag,
    gnt_push,
    gnt_exclusive,
    gnt_line,
    gnt_txn,
    eack_push,
    eack_line,
    eack_txn,
    vd_valid,
    vd_idx,
    vd_sector,
    vd_data,
    vd_poison,
    st_grant,
    st_recall,
    st_dir_evict
);

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  input clk;
  input rst_n;
  input init_done;
  output dir_walk_done;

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

  // Ingress source and grant space
  input [MAX_PARTS-1:0] load_ok;
  output hold;
  output [PART_W-1:0] hold_part;
  output chk_valid;
  output [OP_W-1:0] chk_op;
  input chk_admit;
  input iss_rsv;
  output [RSP_CREDIT_W-1:0] rsp_credit;

  // Completion class, shared with the MSHR repairs
  input ms_aux_valid;
  input [OP_W-1:0] ms_aux_op;
  output ms_aux_ready;
  output aux_valid;
  output [OP_W-1:0] aux_op;
  input aux_ready;

  // Commit feedback and events
  input cmt_valid;
  input [CLS_W-1:0] cmt_cls;
  input [SRC_W-1:0] cmt_src;
  input cmt_done;
  input [WAIT_W-1:0] cmt_reason;
  input [MSHR_W-1:0] cmt_mshr;
  input ev_ms_free_valid;
  input [MSHR_W-1:0] ev_ms_free_idx;
  input ev_wb_done_valid;
  input [LINE_W-1:0] ev_wb_done_line;
  input [MAX_PARTS-1:0] ms_part_avail;
  input wb_host_avail;
  input wb_host_next;

  // Directory lookup of the tag pipeline
  input dir_lk_valid;
  input [LINE_W-1:0] dir_lk_line;
  output [DIR_WAYS*DE_W-1:0] dir_entries;
  output [DIR_WAYS-1:0] dir_match;
  output [DIR_WAYS-1:0] dir_use;
  output [DIR_WAYS-1:0] dir_rcl;
  output [DIR_WAYS-1:0] dir_gpend;
  output [DIR_WAYS-1:0] dir_bad;
  output [DIR_WAY_W-1:0] dir_rr_ptr;
  output dir_line_rcl;
  output dir_line_rcl_shared;
  output dir_line_rcl_for;
  output [DIR_TAG_W-1:0] dir_line_rcl_for_tag;
  output dir_line_victim_wait;
  output rcl_room;
  output [GNT_SLOT_W-1:0] gnt_free_slot;

  // Commit-stage requests
  input dw_valid;
  input [DIR_SET_W-1:0] dw_set;
  input [DIR_WAY_W-1:0] dw_way;
  input [DE_W-1:0] dw_entry;
  input rcl_push;
  input rcl_to_shared;
  input [LINE_W-1:0] rcl_line;
  input rcl_dir_evict;
  input [DIR_TAG_W-1:0] rcl_for_tag;
  input gnt_push;
  input gnt_exclusive;
  input [LINE_W-1:0] gnt_line;
  input [HTXN_W-1:0] gnt_txn;
  input eack_push;
  input [LINE_W-1:0] eack_line;
  input [HTXN_W-1:0] eack_txn;

  // Grant line data from the data array
  input vd_valid;
  input [VIC_ID_W-1:0] vd_idx;
  input [1:0] vd_sector;
  input [SECTOR_W-1:0] vd_data;
  input [4-1:0] vd_poison;

  // Statistics
  output st_grant;
  output st_recall;
  output st_dir_evict;

  // Directory
  dsy_hod_dir #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS)
  ) u_dir (
      .clk(clk),
      .rst_n(rst_n),
      .walk_done(dir_walk_done),
      .lk_valid(dir_lk_valid),
      .lk_line(dir_lk_line),
      .wr_valid(dw_valid),
      .wr_set(dw_set),
      .wr_way(dw_way),
      .wr_entry(dw_entry),
      .view_entries(dir_entries),
      .view_match(dir_match),
      .view_use(dir_use),
      .view_rcl(dir_rcl),
      .view_gpend(dir_gpend),
      .view_bad(dir_bad)
  );

  // Directory victims rotate from one pointer for every set
  reg [DIR_WAY_W-1:0] hod_rr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hod_rr_q <= {DIR_WAY_W{1'b0}};
    end else if (rcl_push & rcl_dir_evict) begin
      hod_rr_q <= hod_rr_q + 1'b1;
    end
  end

  assign dir_rr_ptr = hod_rr_q;

  // Request channel
  dsy_hod_req #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS)
  ) u_req (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .req_valid(ho_req_valid),
      .req_ready(ho_req_ready),
      .req_op(ho_req_op),
      .req_addr(ho_req_addr),
      .req_txn(ho_req_txn),
      .load_ok(load_ok),
      .hold(hold),
      .hold_part(hold_part),
      .chk_valid(chk_valid),
      .chk_op(chk_op),
      .chk_admit(chk_admit),
      .cmt_valid(cmt_valid),
      .cmt_cls(cmt_cls),
      .cmt_src(cmt_src),
      .cmt_done(cmt_done)
  );

  // Recall channel and the record of outstanding recalls
  wire rcl_done_valid;
  wire [LINE_W-1:0] rcl_done_line;

  dsy_hod_rcl #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS)
  ) u_rcl (
      .clk(clk),
      .rst_n(rst_n),
      .push(rcl_push),
      .push_to_shared(rcl_to_shared),
      .push_line(rcl_line),
      .push_for(rcl_dir_evict),
      .push_for_tag(rcl_for_tag),
      .done_valid(rcl_done_valid),
      .done_line(rcl_done_line),
      .lk_line(dir_lk_line),
      .line_rcl(dir_line_rcl),
      .line_rcl_shared(dir_line_rcl_shared),
      .line_rcl_for(dir_line_rcl_for),
      .line_rcl_for_tag(dir_line_rcl_for_tag),
      .line_victim_wait(dir_line_victim_wait),
      .room(rcl_room),
      .rcl_valid(ho_rcl_valid),
      .rcl_ready(ho_rcl_ready),
      .rcl_op(ho_rcl_op),
      .rcl_addr(ho_rcl_addr)
  );

  // Grant channel
  wire eack_room;

  dsy_hod_gnt #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS)
  ) u_gnt (
      .clk(clk),
      .rst_n(rst_n),
      .iss_rsv(iss_rsv),
      .cmt_valid(cmt_valid),
      .cmt_cls(cmt_cls),
      .cmt_src(cmt_src),
      .rsp_credit(rsp_credit),
      .free_slot(gnt_free_slot),
      .gnt_push(gnt_push),
      .gnt_exclusive(gnt_exclusive),
      .gnt_line(gnt_line),
      .gnt_txn(gnt_txn),
      .eack_push(eack_push),
      .eack_line(eack_line),
      .eack_txn(eack_txn),
      .eack_room(eack_room),
      .vd_valid(vd_valid),
      .vd_idx(vd_idx),
      .vd_sector(vd_sector),
      .vd_data(vd_data),
      .vd_poison(vd_poison),
      .gnt_valid(ho_gnt_valid),
      .gnt_ready(ho_gnt_ready),
      .gnt_op(ho_gnt_op),
      .gnt_addr(ho_gnt_addr),
      .gnt_txn_out(ho_gnt_txn),
      .gnt_data(ho_gnt_data),
      .gnt_poison(ho_gnt_poison),
      .gnt_last(ho_gnt_last)
  );

  // Write-back channel
  wire cpl_valid;
  wire [OP_W-1:0] cpl_op;
  wire cpl_ready;

  dsy_hod_wb #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS)
  ) u_wb (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .wb_valid(ho_wb_valid),
      .wb_ready(ho_wb_ready),
      .wb_op(ho_wb_op),
      .wb_addr(ho_wb_addr),
      .wb_txn(ho_wb_txn),
      .wb_data(ho_wb_data),
      .wb_poison(ho_wb_poison),
      .wb_last(ho_wb_last),
      .eack_room(eack_room),
      .cpl_valid(cpl_valid),
      .cpl_op(cpl_op),
      .cpl_ready(cpl_ready),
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
      .rcl_done_valid(rcl_done_valid),
      .rcl_done_line(rcl_done_line)
  );

  // Completion class: the source that raised valid first keeps it until taken, because the
  // queue captures the line before it takes the operation
  reg  hod_aux_lock_q;
  reg  hod_aux_sel_q;
  wire hod_aux_sel = hod_aux_lock_q ? hod_aux_sel_q : ~ms_aux_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hod_aux_lock_q <= 1'b0;
      hod_aux_sel_q  <= 1'b0;
    end else begin
      hod_aux_lock_q <= aux_valid & ~aux_ready;
      hod_aux_sel_q  <= hod_aux_sel;
    end
  end

  assign aux_valid = hod_aux_sel ? cpl_valid : ms_aux_valid;
  assign aux_op = hod_aux_sel ? cpl_op : ms_aux_op;
  assign ms_aux_ready = aux_ready & ~hod_aux_sel;
  assign cpl_ready = aux_ready & hod_aux_sel;

  assign st_grant = gnt_push;
  assign st_recall = rcl_push;
  assign st_dir_evict = rcl_push & rcl_dir_evict;

endmodule
