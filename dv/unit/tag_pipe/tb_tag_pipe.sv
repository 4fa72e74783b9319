// Tag pipeline unit testbench

module tb_tag_pipe;

  parameter CAPACITY_KIB = 1024;
  parameter NUM_WAYS = 16;
  parameter NUM_PORTS = 8;
  parameter NUM_MSHRS = 128;
  parameter NUM_PARTS = 8;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  localparam int TE_STATE_LO = TAG_W + PART_W;
  localparam int TE_DIRTY_LO = TE_STATE_LO + 8;
  localparam int WATCHDOG = 20000;

  // Operation states in the queue model
  localparam int ST_READY = 0;
  localparam int ST_FLIGHT = 1;
  localparam int ST_PARKED = 2;
  localparam int ST_DONE = 3;

  // Expected outcomes
  localparam int E_SB = 0;
  localparam int E_HIT = 1;
  localparam int E_MERGE = 2;
  localparam int E_ADD = 3;
  localparam int E_NEW = 4;
  localparam int E_WRITE = 5;
  localparam int E_ERROR = 6;
  localparam int E_REPAIR = 7;
  localparam int E_ATOMIC = 8;
  localparam int E_AFETCH = 9;
  localparam int E_DIRECT = 10;

  // Sector states of the reference model
  localparam int SI = 0;
  localparam int SV = 1;
  localparam int SP = 2;

  // Design under test
  logic clk;
  logic rst_n;
  logic init_done;
  logic [MAX_PARTS*NUM_WAYS-1:0] cfg_way_mask;
  logic iss_valid;
  logic [CLS_W-1:0] iss_cls;
  logic [HNQ_W-1:0] iss_idx;
  logic [OP_W-1:0] iss_op;
  wire [(NUM_WAYS+1)*SET_W-1:0] iss_set = {(NUM_WAYS + 1) {iss_op[OP_LINE_LO+:SET_W]}};
  logic iss_retry;
  logic [1:0] iss_fetch_err;
  logic rp_valid;
  logic [LINE_W-1:0] rp_line;
  logic cmt_valid;
  logic [CLS_W-1:0] cmt_cls;
  logic [HNQ_W-1:0] cmt_idx;
  logic [SRC_W-1:0] cmt_src;
  logic [RID_W-1:0] cmt_rid;
  logic cmt_done;
  logic [WAIT_W-1:0] cmt_reason;
  logic [MSHR_W-1:0] cmt_mshr;
  logic [1:0] cmt_fetch;
  logic cmt_way_held;
  logic ev_hseq_valid;
  logic [HSEQ_W-1:0] ev_hseq_next;
  logic [NUM_SRCS-1:0] cmt_rel;
  logic cm_rsp_valid;
  logic [SRC_W-1:0] cm_rsp_src;
  logic [RID_W-1:0] cm_rsp_rid;
  logic cm_rsp_err;
  logic lk_valid;
  logic [LINE_W-1:0] lk_line;
  logic lk_ms_hit;
  logic [MSHR_W-1:0] lk_ms_idx;
  logic [3:0] lk_ms_pend;
  logic [1:0] lk_ms_merge_ok;
  logic [1:0] lk_ms_full;
  logic [NUM_WAYS-1:0] lk_ms_way_lock;
  logic lk_wb_hit;
  logic dir_lk_valid;
  logic [LINE_W-1:0] dir_lk_line;
  logic ev_ms_fill_valid;
  logic [MSHR_W-1:0] ev_ms_fill_idx;
  logic ev_ms_fill_half;
  logic ev_ms_free_valid;
  logic [MSHR_W-1:0] ev_ms_free_idx;
  logic [SET_W-1:0] ev_ms_free_set;
  logic ev_wb_done_valid;
  logic [LINE_W-1:0] ev_wb_done_line;
  logic ms_free_valid;
  logic [MSHR_W-1:0] ms_free_idx;
  logic [MAX_PARTS-1:0] ms_part_avail;
  logic ma_valid;
  logic ma_new;
  logic [MSHR_W-1:0] ma_idx;
  logic [LINE_W-1:0] ma_line;
  logic [WAY_W-1:0] ma_way;
  logic [PART_W-1:0] ma_part;
  logic [3:0] ma_pend;
  logic [1:0] ma_fetch;
  logic [127:0] ma_keep;
  logic ma_rd_valid;
  logic [SRC_W-1:0] ma_rd_src;
  logic [RID_W-1:0] ma_rd_rid;
  logic ma_rd_half;
  logic wb_free_valid;
  logic [WBB_W-1:0] wb_free_idx;
  logic [MAX_PARTS-1:0] wb_part_avail;
  logic wb_host_avail;
  logic rv_host_hold;
  logic rv_host_end;
  logic rv_mnt_hold;
  logic [PART_W-1:0] rv_mnt_part;
  logic rv_mnt_end;
  logic wa_valid;
  logic [WBB_W-1:0] wa_idx;
  logic [LINE_W-1:0] wa_line;
  logic [PART_W-1:0] wa_part;
  logic [3:0] wa_sectors;
  logic [127:0] wa_strb;
  logic wa_direct;
  logic [HALF_W-1:0] wa_data;
  logic [POISON_W-1:0] wa_poison;
  logic [NUM_BANKS-1:0] da_bank_ready;
  logic dop_valid;
  logic [DOP_W-1:0] dop_kind;
  logic [SET_W-1:0] dop_set;
  logic [WAY_W-1:0] dop_way;
  logic [LINE_W-1:0] dop_line;
  logic dop_half;
  logic [63:0] dop_mask;
  logic [63:0] dop_vmask;
  logic [HALF_W-1:0] dop_data;
  logic [SRC_W-1:0] dop_src;
  logic [RID_W-1:0] dop_rid;
  logic [AOP_W-1:0] dop_aop;
  logic [ATYPE_W-1:0] dop_atype;
  logic [63:0] dop_cmp;
  logic [PART_W-1:0] dop_part;
  logic dop_vic_valid;
  logic [VIC_ID_W-1:0] dop_vic_idx;
  logic [LINE_W-1:0] dop_vic_line;
  logic [3:0] dop_vic_sectors;
  logic [127:0] dop_vic_vmask;
  logic st_slot_valid;
  logic [PART_W-1:0] st_slot_part;
  logic st_hit;
  logic st_miss;
  logic err_valid;
  logic err_uncorr;
  logic [ADDR_W-1:0] err_addr;
  logic [ERR_SYN_W-1:0] err_syn;

  dsy_tag_pipe #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .init_done(init_done),
      .cfg_way_mask(cfg_way_mask),
      .iss_valid(iss_valid),
      .iss_cls(iss_cls),
      .iss_idx(iss_idx),
      .iss_op(iss_op),
      .iss_set(iss_set),
      .iss_retry(iss_retry),
      .iss_fetch_err(iss_fetch_err),
      .iss_rcl_wake(1'b0),
      .cmt_valid(cmt_valid),
      .cmt_cls(cmt_cls),
      .cmt_idx(cmt_idx),
      .cmt_src(cmt_src),
      .cmt_rid(cmt_rid),
      .cmt_done(cmt_done),
      .cmt_reason(cmt_reason),
      .cmt_mshr(cmt_mshr),
      .rp_valid(rp_valid),
      .rp_line(rp_line),
      .cmt_fetch(cmt_fetch),
      .cmt_way_held(cmt_way_held),
      .ev_hseq_valid(ev_hseq_valid),
      .ev_hseq_next(ev_hseq_next),
      .cmt_rel(cmt_rel),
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
      .dir_entries('0),
      .dir_match('0),
      .dir_use('0),
      .dir_rcl('0),
      .dir_gpend('0),
      .dir_bad('0),
      .dir_rr_ptr('0),
      .dir_line_rcl(1'b0),
      .dir_line_rcl_shared(1'b0),
      .dir_line_rcl_for(1'b0),
      .dir_line_rcl_for_tag('0),
      .dir_line_victim_wait(1'b0),
      .rcl_room(1'b1),
      .gnt_free_slot('0),
      .dw_valid(),
      .dw_set(),
      .dw_way(),
      .dw_entry(),
      .rcl_push(),
      .rcl_to_shared(),
      .rcl_line(),
      .rcl_dir_evict(),
      .rcl_for_tag(),
      .gnt_push(),
      .gnt_exclusive(),
      .gnt_line(),
      .gnt_txn(),
      .eack_push(),
      .eack_line(),
      .eack_txn(),
      .ev_rcl_done_valid(),
      .ev_rcl_done_line(),
      .derr_valid(),
      .derr_addr(),
      .derr_syn(),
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
      // No maintenance steps here, so no write-back is charged elsewhere
      .wb_part_zero({MAX_PARTS{1'b0}}),
      .wb_host_avail(wb_host_avail),
      .wb_mnt_avail(wb_part_avail),
      .wb_rsv_mnt(1'b0),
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
      .err_valid(err_valid),
      .err_uncorr(err_uncorr),
      .err_addr(err_addr),
      .err_syn(err_syn)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Test knobs
  string test_name;
  int cyc;
  int last_commit_cyc;
  int bank_ready_pct = 100;
  int ms_lat_min = 20;
  int ms_lat_max = 40;
  int wb_lat_min = 10;
  int wb_lat_max = 30;
  int ms_max_reads = 4;
  int ms_err_pct = 0;
  int ms_quota[MAX_PARTS];
  int wb_quota[MAX_PARTS];
  logic [NUM_WAYS-1:0] way_mask[MAX_PARTS];

  // Operation records and the ordering-queue model
  typedef struct {
    logic [OPC_W-1:0] opc;
    logic [CLS_W-1:0] cls;
    logic [LINE_W-1:0] line;
    logic half;
    logic [63:0] mask;
    logic [PART_W-1:0] part;
    logic [SRC_W-1:0] src;
    logic [RID_W-1:0] rid;
    logic hwr;
    logic [HSEQ_W-1:0] hseq;
    logic [AOP_W-1:0] aop;
    logic [ATYPE_W-1:0] atype;
    logic [POISON_W-1:0] poison;
    int st;
    int reason;
    int wmshr;
    int earliest;
    int park_cyc;
    int outcome;
    logic [NUM_WAYS-1:0] lock_ans;
    int mshr_entry;
    int qidx;
    logic [1:0] fetch;
    bit [1:0] ferr;
    int none_count;
    int held_count;
    int first_issue;
    bit ah_want;
  } op_t;

  op_t ops[int];
  int order[$];
  int next_id;
  int idx_owner[HNQ_ENTRIES];
  int pipe_id[5];
  logic [HSEQ_W-1:0] hseq_exp;
  logic [HSEQ_W-1:0] hseq_alloc;

  // Statistics of the run
  int n_commit, n_sb, n_hit, n_miss, n_write, n_none, n_wait_wb, n_wait_mshr, n_err_ev;
  int n_wait_way;
  int n_direct;
  int n_half_wbb;  // host halves sent back for a write-back entry
  int n_steal;  // partition 0 allocations of an entry kept for a waiting half
  int max_half_wait;  // cycles from a half's room to its next record
  int set_free_cyc[int];
  int n_atomic, n_afetch;
  int n_ferr_commit;
  int n_exact_victim;

  function automatic void fail(string msg);
    $fatal(1, "cycle %0d: %s", cyc, msg);
  endfunction

  function automatic int add_op(logic [OPC_W-1:0] opc, logic [LINE_W-1:0] line, logic half,
                                logic [63:0] mask, int part, int src, int delay);
    op_t o;
    int  id;
    id = next_id++;
    o.qidx = -1;
    for (int q = 0; q < HNQ_ENTRIES && o.qidx < 0; q++) if (idx_owner[q] == -1) o.qidx = q;
    if (o.qidx < 0) fail("test keeps too many operations outstanding");
    idx_owner[o.qidx] = id;
    o.opc = opc;
    o.cls = CLS_QUEUE;
    o.line = line;
    o.half = half;
    o.mask = mask;
    o.part = PART_W'(part % NUM_PARTS);
    o.src = (src == SRC_CE || src == SRC_HIO || src == SRC_REPAIR || src == SRC_HCPL) ? src[SRC_W-1:0] :
        SRC_W'(src % NUM_PORTS);
    o.rid = id[RID_W-1:0];
    o.hwr = 1'b0;
    o.hseq = '0;
    if (opc == OPC_WRITE && o.src == SRC_HIO) begin
      o.hwr = 1'b1;
      o.hseq = hseq_alloc;
      hseq_alloc = hseq_alloc + 1'b1;
    end
    o.aop = AOP_W'($urandom_range(AOP_CAS));
    o.atype = ATYPE_I32;
    o.poison = '0;
    o.st = ST_READY;
    o.reason = 0;
    o.wmshr = 0;
    o.earliest = cyc + delay;
    o.park_cyc = 0;
    o.outcome = -1;
    o.lock_ans = '0;
    o.mshr_entry = -1;
    o.fetch = 2'b00;
    o.ferr = 0;
    o.none_count = 0;
    o.held_count = 0;
    o.first_issue = -1;
    o.ah_want = 0;
    ops[id] = o;
    order.push_back(id);
    return id;
  endfunction

  function automatic int add_repair(logic [LINE_W-1:0] line, int entry, logic [3:0] sectors,
                                    logic [3:0] partial, int part);
    int id;
    id = add_op(OPC_REPAIR, line, 1'b0, {56'd0, partial, sectors}, part, SRC_REPAIR, 0);
    ops[id].cls = CLS_AUX;
    ops[id].rid = entry[RID_W-1:0];
    ops[id].mshr_entry = entry;
    return id;
  endfunction

  // One half of a DirtyEvict from the host's write-back channel
  function automatic int add_cpl(logic [LINE_W-1:0] line, logic half, logic [POISON_W-1:0] poison);
    int id;
    id = add_op(OPC_COMPL, line, half, '1, 0, SRC_HCPL, 0);
    ops[id].cls = CLS_AUX;
    ops[id].aop = AOP_W'(HWB_DIRTY_EVICT);
    ops[id].poison = poison;
    return id;
  endfunction

  function automatic int outstanding();
    return order.size();
  endfunction

  function automatic bit line_in_flight(logic [LINE_W-1:0] line);
    for (int k = 0; k < 5; k++) begin
      if (pipe_id[k] >= 0 && ops[pipe_id[k]].line == line) return 1;
    end
    return 0;
  endfunction

  // Set hold of the ordering queue for an allocation sent back twice for held ways: it
  // goes to the first asking entry while no set is held, nothing else of the set issues,
  // and the holder issues once the set has left the pipeline
  int ah_op = -1;
  int ah_set = -1;

  function automatic bit set_in_flight(int set);
    for (int k = 0; k < 5; k++) begin
      if (pipe_id[k] >= 0 && int'(ops[pipe_id[k]].line[SET_W-1:0]) == set) return 1;
    end
    return 0;
  endfunction

  function automatic void ah_take();
    if (ah_op >= 0) return;
    foreach (order[k]) begin
      int id = order[k];
      if (ah_op < 0 && ops[id].ah_want && ops[id].st == ST_READY) begin
        ah_op  = id;
        ah_set = int'(ops[id].line[SET_W-1:0]);
      end
    end
  endfunction

  function automatic bit ah_blocked(int id);
    int set = int'(ops[id].line[SET_W-1:0]);
    if (ah_op >= 0 && set == ah_set && id != ah_op) return 1;
    if (ops[id].ah_want && id != ah_op) return 1;
    if (id == ah_op && set_in_flight(set)) return 1;
    return 0;
  endfunction

  // Completion class first, then the oldest ready queue entry whose line is free
  function automatic int pick_issue();
    ah_take();
    for (int pass = 0; pass < 2; pass++) begin
      for (int k = 0; k < order.size(); k++) begin
        int id = order[k];
        bit older_same;
        if (ops[id].st != ST_READY || cyc < ops[id].earliest) continue;
        if ((pass == 0) != (ops[id].cls == CLS_AUX)) continue;
        if (line_in_flight(ops[id].line)) continue;
        if (ah_blocked(id)) continue;
        older_same = 0;
        if (ops[id].cls == CLS_QUEUE) begin
          for (int j = 0; j < k; j++) begin
            if (ops[order[j]].cls == CLS_QUEUE && ops[order[j]].line == ops[id].line)
              older_same = 1;
          end
        end
        if (older_same) continue;
        return id;
      end
    end
    return -1;
  endfunction

  function automatic logic [OP_W-1:0] pack_op(int id);
    logic [OP_W-1:0] v;
    v = '0;
    v[OP_CODE_LO+:OPC_W] = ops[id].opc;
    v[OP_LINE_LO+:LINE_W] = ops[id].line;
    v[OP_HALF] = ops[id].half;
    v[OP_MASK_LO+:64] = ops[id].mask;
    v[OP_PART_LO+:PART_W] = ops[id].part;
    v[OP_SRC_LO+:SRC_W] = ops[id].src;
    v[OP_RID_LO+:RID_W] = ops[id].rid;
    v[OP_HWR] = ops[id].hwr;
    v[OP_HSEQ_LO+:HSEQ_W] = ops[id].hseq;
    v[OP_AOP_LO+:AOP_W] = ops[id].aop;
    v[OP_ATYPE_LO+:ATYPE_W] = ops[id].atype;
    if (ops[id].opc == OPC_COMPL) v[OP_HPOISON_LO+:POISON_W] = ops[id].poison;
    for (int b = 0; b < 64; b++) v[OP_DATA_LO+8*b+:8] = 8'(id + b);
    return v;
  endfunction

  // MSHR file model
  bit m_valid[NUM_MSHRS];
  logic [LINE_W-1:0] m_line[NUM_MSHRS];
  int m_way[NUM_MSHRS];
  int m_part[NUM_MSHRS];
  logic [3:0] m_pend[NUM_MSHRS];
  logic [1:0] m_fetched[NUM_MSHRS];
  logic [1:0] m_filled[NUM_MSHRS];
  int m_fill_at[NUM_MSHRS][2];
  int m_reads[NUM_MSHRS][2];
  int m_free_at[NUM_MSHRS];
  bit m_error[NUM_MSHRS];
  logic [1:0] m_err_half[NUM_MSHRS];
  // Memory errors only on this half of this line, when err_half is 0 or 1
  logic [LINE_W-1:0] err_line;
  int err_half = -1;
  logic [3:0] m_partial[NUM_MSHRS];
  logic [3:0] m_was_valid[NUM_MSHRS];
  int m_count[MAX_PARTS];

  function automatic int ms_lookup(logic [LINE_W-1:0] line);
    for (int e = 0; e < NUM_MSHRS; e++) if (m_valid[e] && m_line[e] == line) return e;
    return -1;
  endfunction

  function automatic int ms_first_free();
    for (int e = 0; e < NUM_MSHRS; e++) if (!m_valid[e]) return e;
    return -1;
  endfunction

  function automatic logic [1:0] ms_merge_ok(int e);
    logic [1:0] ok;
    // A fetch can only be added before any fill of the entry
    for (int h = 0; h < 2; h++)
    ok[h] = m_error[e] ? 1'b0 : (m_fetched[e][h] ? !m_filled[e][h] : m_filled[e] == 2'b00);
    return ok;
  endfunction

  function automatic logic [NUM_WAYS-1:0] ms_way_lock(logic [SET_W-1:0] set);
    logic [NUM_WAYS-1:0] lock = '0;
    for (int e = 0; e < NUM_MSHRS; e++)
    if (m_valid[e] && m_line[e][SET_W-1:0] == set) lock[m_way[e]] = 1'b1;
    return lock;
  endfunction

  function automatic bit ms_avail(int p);
    return ms_first_free() >= 0 && m_count[p] < ms_quota[p];
  endfunction

  // Write-back buffer model
  bit w_valid[WBB_ENTRIES];
  bit w_host[WBB_ENTRIES];
  logic [LINE_W-1:0] w_line[WBB_ENTRIES];
  int w_part[WBB_ENTRIES];
  int w_b_at[WBB_ENTRIES];
  int w_count[MAX_PARTS];
  int wb_done_cyc[logic [LINE_W-1:0]];

  function automatic bit wb_has(logic [LINE_W-1:0] line);
    for (int e = 0; e < WBB_ENTRIES; e++) if (w_valid[e] && w_line[e] == line) return 1;
    return 0;
  endfunction

  function automatic int wb_first_free();
    for (int e = 0; e < WBB_ENTRIES; e++) if (!w_valid[e]) return e;
    return -1;
  endfunction

  // A half sent back for an entry reserves the next one of partition 0 and of the buffer,
  // as the write-back buffer does on the commit stage's reservation records
  bit w_rsv_host;
  bit half_waiting;  // the last record of a half was a send-back for an entry
  int half_room_cyc;  // first cycle with room for it since then

  function automatic int wb_free_count();
    int n = 0;
    for (int e = 0; e < WBB_ENTRIES; e++) if (!w_valid[e]) n++;
    return n;
  endfunction

  function automatic bit wb_avail(int p);
    int kept = (w_rsv_host && p == 0) ? 1 : 0;
    return wb_free_count() > int'(w_rsv_host) && w_count[p] + kept < wb_quota[p];
  endfunction

  // A host half for memory also needs one of the buffer's host slots
  function automatic bit wb_host_room();
    int used = 0;
    for (int e = 0; e < WBB_ENTRIES; e++) if (w_valid[e] && w_host[e]) used++;
    return wb_first_free() >= 0 && w_count[0] < wb_quota[0] && used < WBB_HOST_SLOTS;
  endfunction

  // Reference tag state
  logic [LINE_W-1:0] r_line[NUM_SETS][NUM_WAYS];
  int r_part[NUM_SETS][NUM_WAYS];
  int r_state[NUM_SETS][NUM_WAYS][4];
  logic [127:0] r_bytes[NUM_SETS][NUM_WAYS];
  logic [3:0] r_dirty[NUM_SETS][NUM_WAYS];
  int r_corrupt[NUM_SETS][NUM_WAYS];
  logic [PLRU_W-1:0] r_plru[NUM_SETS];

  function automatic bit r_way_valid(int set, int w);
    if (r_corrupt[set][w] != 0) return 0;
    for (int s = 0; s < 4; s++) if (r_state[set][w][s] != SI) return 1;
    return 0;
  endfunction

  function automatic int r_find(logic [LINE_W-1:0] line);
    int set = int'(line[SET_W-1:0]);
    for (int w = 0; w < NUM_WAYS; w++) if (r_way_valid(set, w) && r_line[set][w] == line) return w;
    return -1;
  endfunction

  // Valid bytes of one sector
  function automatic logic [31:0] r_sec_bytes(int set, int w, int s);
    case (r_state[set][w][s])
      SV: return '1;
      SP: return r_bytes[set][w][32*s+:32];
      default: return '0;
    endcase
  endfunction

  // Tree PLRU written over way ranges: a node bit of 1 sends the victim to the upper half
  function automatic logic [PLRU_W-1:0] r_touch(logic [PLRU_W-1:0] t, int way);
    int lo = 0, hi = NUM_WAYS, node = 0;
    while (hi - lo > 1) begin
      int mid = (lo + hi) / 2;
      if (way < mid) begin
        t[node] = 1'b1;
        hi = mid;
        node = 2 * node + 1;
      end else begin
        t[node] = 1'b0;
        lo = mid;
        node = 2 * node + 2;
      end
    end
    return t;
  endfunction

  function automatic int r_plru_walk(logic [PLRU_W-1:0] t, logic [NUM_WAYS-1:0] elig);
    int lo = 0, hi = NUM_WAYS, node = 0;
    while (hi - lo > 1) begin
      int mid = (lo + hi) / 2;
      bit lower_any = 0, upper_any = 0;
      for (int w = lo; w < mid; w++) lower_any |= elig[w];
      for (int w = mid; w < hi; w++) upper_any |= elig[w];
      if (upper_any && (t[node] || !lower_any)) begin
        lo   = mid;
        node = 2 * node + 2;
      end else begin
        hi   = mid;
        node = 2 * node + 1;
      end
    end
    return lo;
  endfunction

  // Lowest eligible invalid way, else the PLRU choice, or -1 when no way is eligible
  function automatic int r_victim(int set, logic [NUM_WAYS-1:0] elig);
    if (elig == '0) return -1;
    for (int w = 0; w < NUM_WAYS; w++) if (elig[w] && !r_way_valid(set, w)) return w;
    return r_plru_walk(r_plru[set], elig);
  endfunction

  // Recent history for judging send-backs of the one-cycle windows
  typedef struct {
    int id;
    bit done;
    int way;
    bit ms_new;
  } s4_rec_t;
  s4_rec_t s4_hist[int];

  // Drive the inputs of one cycle
  logic lk_pend_valid;
  logic lk_pend_hit;
  logic [MSHR_W-1:0] lk_pend_idx;
  logic [3:0] lk_pend_pend;
  logic [1:0] lk_pend_merge;
  logic [1:0] lk_pend_full;
  logic [NUM_WAYS-1:0] lk_pend_lock;
  logic lk_pend_wb;
  int free_cand;

  task automatic drive_inputs();
    int id;
    int e;

    // Issue
    id = pick_issue();
    pipe_id[0] = id;
    iss_valid = id >= 0;
    iss_cls = '0;
    iss_idx = '0;
    iss_op = '0;
    iss_retry = 1'b0;
    iss_fetch_err = 2'b00;
    if (id >= 0) begin
      iss_cls = ops[id].cls;
      iss_idx = ops[id].qidx[HNQ_W-1:0];
      if (idx_owner[ops[id].qidx] != id) fail("queue index reused while in use");
      iss_op = pack_op(id);
      iss_retry = ops[id].park_cyc != 0;
      iss_fetch_err = ops[id].ferr;
      ops[id].st = ST_FLIGHT;
      if (ops[id].first_issue < 0) ops[id].first_issue = cyc;
    end

    // Lookup answer for the previous cycle's lookup
    lk_ms_hit = lk_pend_hit;
    lk_ms_idx = lk_pend_idx;
    lk_ms_pend = lk_pend_pend;
    lk_ms_merge_ok = lk_pend_merge;
    lk_ms_full = lk_pend_full;
    lk_ms_way_lock = lk_pend_lock;
    lk_wb_hit = lk_pend_wb;

    // One fill event per cycle
    ev_ms_fill_valid = 1'b0;
    ev_ms_fill_idx = '0;
    ev_ms_fill_half = 1'b0;
    for (e = 0; e < NUM_MSHRS && !ev_ms_fill_valid; e++) begin
      for (int h = 0; h < 2; h++) begin
        if (!ev_ms_fill_valid && m_valid[e] && !m_error[e] && m_fetched[e][h] && !m_filled[e][h] &&
            m_fill_at[e][h] <= cyc) begin
          ev_ms_fill_valid = 1'b1;
          ev_ms_fill_idx   = e[MSHR_W-1:0];
          ev_ms_fill_half  = h[0];
        end
      end
    end

    // Free candidate, pulsed only if no merge reaches it this cycle
    free_cand = -1;
    for (e = 0; e < NUM_MSHRS && free_cand < 0; e++) begin
      if (m_valid[e] && m_free_at[e] >= 0 && m_free_at[e] <= cyc) free_cand = e;
    end
    ev_ms_free_valid = 1'b0;
    ev_ms_free_idx   = '0;
    ev_ms_free_set   = '0;

    // One B per cycle
    ev_wb_done_valid = 1'b0;
    ev_wb_done_line  = '0;
    for (e = 0; e < WBB_ENTRIES && !ev_wb_done_valid; e++) begin
      if (w_valid[e] && w_b_at[e] <= cyc) begin
        ev_wb_done_valid = 1'b1;
        ev_wb_done_line  = w_line[e];
      end
    end

    // Resources
    e = ms_first_free();
    ms_free_valid = e >= 0;
    ms_free_idx = (e >= 0) ? e[MSHR_W-1:0] : '0;
    for (int p = 0; p < MAX_PARTS; p++) ms_part_avail[p] = ms_avail(p);
    e = wb_first_free();
    wb_free_valid = e >= 0;
    wb_free_idx = (e >= 0) ? e[WBB_W-1:0] : '0;
    for (int p = 0; p < MAX_PARTS; p++) wb_part_avail[p] = wb_avail(p);
    wb_host_avail = wb_host_room();
    for (int b = 0; b < NUM_BANKS; b++) da_bank_ready[b] = ($urandom_range(99) < bank_ready_pct);
    for (int p = 0; p < MAX_PARTS; p++) cfg_way_mask[p*NUM_WAYS+:NUM_WAYS] = way_mask[p];
  endtask

  // Commit stream, read through the hierarchy as the top-level monitor does
  wire cs_chk_valid = dut.cs_valid;
  wire cs_chk_sb = dut.cs_sb_valid;
  wire [WAIT_W-1:0] cs_chk_reason = dut.cs_sb_reason;
  wire [LINE_W-1:0] cs_chk_line = dut.cs_line;
  wire [OPC_W-1:0] cs_chk_opc = dut.cs_opc;
  wire [63:0] cs_chk_mask = dut.cs_mask;
  wire [SRC_W-1:0] cs_chk_src = dut.cs_src;
  wire [PART_W-1:0] cs_chk_part = dut.cs_part;
  wire cs_chk_half = dut.cs_half;
  wire [CS_OUT_W-1:0] cs_chk_outcome = dut.cs_outcome;

  // Victim-choice inputs seen in the mask-read stage, printed when a check fails
  logic [NUM_WAYS-1:0] dbg_elig[int];
  logic [NUM_WAYS-1:0] dbg_inval[int];
  logic [PLRU_W-1:0] dbg_plru[int];

  // Reference decision for the operation in commit
  typedef struct {
    int kind;
    int reason;
    int mshr;
    bit present;
    int way;
    bit exact;
    bit vic_dirty;
    bit new_ms;
    logic [NUM_BANKS-1:0] banks;
  } exp_t;

  // Outcome of an allocation by operation code
  function automatic int alloc_kind(logic [OPC_W-1:0] opc);
    if (opc == OPC_READ) return E_NEW;
    if (opc == OPC_WRITE) return E_WRITE;
    return E_AFETCH;
  endfunction

  function automatic logic [NUM_BANKS-1:0] banks_of(logic [3:0] sectors, int way, int set);
    logic [NUM_BANKS-1:0] b = '0;
    for (int s = 0; s < 4; s++) if (sectors[s]) b[2*s+((way%2)^(set%2))] = 1'b1;
    return b;
  endfunction

  function automatic logic [3:0] op_sectors(int id);
    logic [3:0] s = '0;
    s[2*ops[id].half]   = |ops[id].mask[31:0];
    s[2*ops[id].half+1] = |ops[id].mask[63:32];
    return s;
  endfunction

  // Older operations of the same set that reached commit while this one was in flight
  function automatic void older_same_set(int id, output logic [NUM_WAYS-1:0] ways,
                                         output bit unknown, output bit any);
    int set = int'(ops[id].line[SET_W-1:0]);
    ways = '0;
    unknown = 0;
    any = 0;
    for (int k = 1; k <= 4; k++) begin
      if (s4_hist.exists(cyc - k)) begin
        s4_rec_t r = s4_hist[cyc-k];
        if (r.id >= 0 && int'(ops[r.id].line[SET_W-1:0]) == set) begin
          any = 1;
          if (!r.done) unknown = 1;
          else if (r.way >= 0) ways[r.way] = 1'b1;
        end
      end
    end
  endfunction

  function automatic exp_t ref_decide(int id);
    exp_t x;
    int set = int'(ops[id].line[SET_W-1:0]);
    int h = int'(ops[id].half);
    int w = r_find(ops[id].line);
    int me = ms_lookup(ops[id].line);
    logic [3:0] need = op_sectors(id);
    logic [3:0] hsec = h ? 4'b1100 : 4'b0011;
    logic [3:0] pend = (me >= 0) ? m_pend[me] : 4'd0;
    logic [1:0] mok = (me >= 0) ? ms_merge_ok(me) : 2'b00;
    bit can_merge = (me >= 0) && mok[h] && (m_reads[me][h] < ms_max_reads);
    bit bytes_ok = 1;
    logic [NUM_WAYS-1:0] excl;
    bit unknown, any;
    x.kind = E_SB;
    x.reason = WAIT_NONE;
    x.mshr = me;
    x.present = w >= 0;
    x.way = w;
    x.exact = 1;
    x.vic_dirty = 0;
    x.new_ms = 0;
    x.banks = '0;

    if (ops[id].hwr && ops[id].hseq != hseq_exp) begin
      x.reason = WAIT_HSEQ;
      return x;
    end
    if (ops[id].cls == CLS_AUX && ops[id].opc == OPC_REPAIR) begin
      x.kind = E_REPAIR;
      return x;
    end
    if (ops[id].opc != OPC_READ && ops[id].opc != OPC_WRITE && ops[id].opc != OPC_ATOMIC &&
        ops[id].opc != OPC_COMPL) begin
      x.kind = E_ERROR;
      return x;
    end
    // An atomic whose own fetch failed is answered with an error and changes nothing
    if (ops[id].opc == OPC_ATOMIC && ops[id].ferr != 0) begin
      x.kind = E_ERROR;
      return x;
    end

    if (w >= 0) begin
      for (int s = 0; s < 4; s++) begin
        logic [31:0] have = r_sec_bytes(set, w, s);
        if (s / 2 == h && ((~have & ops[id].mask[32*(s%2)+:32]) != 0)) bytes_ok = 0;
      end
      if (ops[id].opc == OPC_READ) begin
        if ((need & pend) != 0) begin
          if (can_merge) x.kind = E_MERGE;
          else x.reason = WAIT_MSHR;
        end else if (bytes_ok) begin
          x.kind  = E_HIT;
          x.banks = banks_of(need, w, set);
        end else if (wb_has(ops[id].line)) begin
          x.reason = WAIT_WB;
        end else if (me >= 0) begin
          if (can_merge) x.kind = E_ADD;
          else x.reason = WAIT_MSHR;
        end else begin
          x.kind = E_NEW;
        end
      end else if (ops[id].opc == OPC_ATOMIC) begin
        // An atomic waits for a fill like a write, and fetches missing bytes without a read
        if ((need & pend) != 0) begin
          x.reason = WAIT_MSHR;
        end else if (bytes_ok) begin
          x.kind  = E_ATOMIC;
          x.banks = banks_of(need, w, set);
        end else if (wb_has(ops[id].line)) begin
          x.reason = WAIT_WB;
        end else if (me >= 0) begin
          if (mok[h]) x.kind = E_AFETCH;
          else x.reason = WAIT_MSHR;
        end else begin
          x.kind = E_AFETCH;
          x.new_ms = 1;
        end
      end else begin
        if ((need & pend) != 0) x.reason = WAIT_MSHR;
        else begin
          x.kind  = E_WRITE;
          x.banks = banks_of(need, w, set);
        end
      end
    end else begin
      // A write-back channel half of an absent line goes to memory, whatever the set holds
      if (me >= 0) x.reason = WAIT_MSHR;
      else if (ops[id].opc == OPC_COMPL) x.kind = E_DIRECT;
      else if (wb_has(ops[id].line)) x.reason = WAIT_WB;
      else begin
        // Victim among the partition's ways, minus MSHR locks and older operations' ways
        older_same_set(id, excl, unknown, any);
        x.exact = !unknown;
        x.way   = r_victim(set, way_mask[ops[id].part] & ~ops[id].lock_ans & ~excl);
        if (x.way < 0) begin
          logic [NUM_WAYS-1:0] own = way_mask[ops[id].part];
          // Ways that older operations of the set gave to new MSHRs after the lookup count
          // as locked too
          logic [NUM_WAYS-1:0] fresh = '0;
          for (int k = 1; k <= 3; k++) begin
            if (s4_hist.exists(cyc - k) && s4_hist[cyc-k].ms_new && s4_hist[cyc-k].id >= 0 &&
                int'(ops[s4_hist[cyc-k].id].line[SET_W-1:0]) == set)
              fresh[s4_hist[cyc-k].way] = 1'b1;
          end
          x.reason = (own != 0 && (own & ~ops[id].lock_ans & ~fresh) == 0) ? WAIT_WAY : WAIT_NONE;
        end else begin
          x.kind = alloc_kind(ops[id].opc);
          x.new_ms = (x.kind == E_AFETCH);
          x.vic_dirty = r_way_valid(set, x.way) && r_dirty[set][x.way] != 0;
          if (x.kind == E_WRITE) x.banks = banks_of(need, x.way, set);
          if (x.vic_dirty) x.banks |= banks_of(r_dirty[set][x.way], x.way, set);
        end
      end
    end
    return x;
  endfunction

  // Check one commit-feedback record and apply it to the reference
  function automatic void apply_victim(int set, int way, int id);
    if (r_way_valid(set, way) && r_dirty[set][way] != 0) begin
      logic [127:0] strb = '0;
      for (int s = 0; s < 4; s++)
      if (r_dirty[set][way][s]) strb[32*s+:32] = r_sec_bytes(set, way, s);
      if (!wa_valid || !dop_vic_valid) fail("dirty victim not written back");
      if (wa_line != r_line[set][way])
        fail($sformatf("victim line %h, expected %h", wa_line, r_line[set][way]));
      if (wa_sectors != r_dirty[set][way]) fail("victim dirty sectors differ");
      if (wa_strb != strb || dop_vic_vmask != strb) fail("victim byte strobes differ");
      if (wa_idx != wb_free_idx || dop_vic_idx != wb_free_idx) fail("write-back index differs");
      if (dop_vic_line != wa_line || dop_vic_sectors != wa_sectors) fail("victim reads differ");
      if (wa_part != ops[id].part) fail("write-back partition differs");
    end else if (wa_valid || dop_vic_valid) begin
      fail("write-back of a clean or invalid victim");
    end
    r_line[set][way] = ops[id].line;
    r_part[set][way] = ops[id].part;
    r_dirty[set][way] = '0;
    r_corrupt[set][way] = 0;
    for (int s = 0; s < 4; s++) r_state[set][way][s] = SI;
  endfunction

  // An atomic with missing bytes allocates or adds a fetch of its half, with no waiting
  // read, and parks on that MSHR
  function automatic void check_atomic_fetch(int id, exp_t x, s4_rec_t rec);
    int set = int'(ops[id].line[SET_W-1:0]);
    int h = int'(ops[id].half);
    logic [3:0] hsec = h ? 4'b1100 : 4'b0011;
    logic [127:0] keep = '0;
    logic [NUM_WAYS-1:0] excl;
    bit unknown, any;
    int way;

    n_afetch++;
    if (x.kind != E_AFETCH && !(x.exact == 0 && !x.present))
      fail($sformatf("op %0d line %h: atomic fetched, expected kind %0d reason %0d", id,
                     ops[id].line, x.kind, x.reason));
    if (cmt_reason != WAIT_MSHR || cs_chk_reason != WAIT_MSHR)
      fail("atomic fetch must wait for its MSHR");
    if (ma_rd_valid) fail("atomic fetch with a waiting read");
    way = x.present ? x.way : int'(ma_way);
    if (!x.present) begin
      if (!way_mask[ops[id].part][way]) fail("victim outside the partition's ways");
      if (ops[id].lock_ans[way]) fail("victim way is locked by an MSHR");
      older_same_set(id, excl, unknown, any);
      if (excl[way]) fail("victim way is used by an older operation in flight");
      if (x.exact && way != x.way) fail($sformatf("victim way %0d, expected %0d", way, x.way));
      apply_victim(set, way, id);
      x.new_ms = 1;
    end else if (wa_valid || dop_vic_valid) begin
      fail("write-back without an allocation");
    end
    if (ma_new != x.new_ms) fail($sformatf("atomic fetch ma_new %0d, expected %0d", ma_new, x.new_ms));
    if (x.new_ms && ma_idx != ms_free_idx) fail("new MSHR index is not the free one");
    if (!x.new_ms && ma_idx != x.mshr[MSHR_W-1:0]) fail("fetch added to another MSHR");
    if (cmt_mshr != ma_idx) fail("atomic parks on another MSHR than its fetch");
    if (cmt_fetch != (2'b01 << h)) fail($sformatf("atomic fetch names halves %b", cmt_fetch));
    ops[id].fetch = cmt_fetch;
    for (int s = 0; s < 4; s++) if (hsec[s]) keep[32*s+:32] = r_sec_bytes(set, way, s);
    if (ma_pend != hsec || ma_fetch != (2'b01 << h) || ma_keep != keep || ma_line != ops[id].line ||
        ma_way != way[WAY_W-1:0] || ma_part != ops[id].part)
      fail("atomic fetch MSHR request fields differ");
    if (dop_valid && (!dop_vic_valid || dop_kind != DOP_NONE)) fail("atomic fetch with a data-array access");
    if (cm_rsp_valid || ev_hseq_valid || st_hit || st_miss) fail("atomic fetch answered or counted");
    if (ops[id].cls == CLS_QUEUE && cmt_rel != (1 << ops[id].src))
      fail("atomic fetch must return the credit");
    for (int s = 0; s < 4; s++) if (hsec[s]) r_state[set][way][s] = SV;
    r_plru[set] = r_touch(r_plru[set], way);
    n_sb++;
    n_wait_mshr++;
    ops[id].st = ST_PARKED;
    ops[id].reason = WAIT_MSHR;
    ops[id].wmshr = cmt_mshr;
    ops[id].park_cyc = cyc;
    rec.done = 1;
    rec.way = way;
    rec.ms_new = ma_new;
    s4_hist[cyc] = rec;
  endfunction

  function automatic void check_commit();
    int id = pipe_id[4];
    int set;
    int h;
    exp_t x;
    bit justified;
    logic [NUM_WAYS-1:0] excl;
    bit unknown, any;
    int way;
    logic [3:0] need;
    s4_rec_t rec;

    if (!cmt_valid) begin
      if (id >= 0) fail("issued operation got no commit feedback");
      return;
    end
    if (id < 0) fail("commit feedback without an issue");
    if (cmt_idx != ops[id].qidx[HNQ_W-1:0] || cmt_cls != ops[id].cls)
      fail("commit feedback names another entry");
    if (cmt_src != ops[id].src || cmt_rid != ops[id].rid) fail("commit feedback source differs");
    set = int'(ops[id].line[SET_W-1:0]);
    h = int'(ops[id].half);
    need = op_sectors(id);
    x = ref_decide(id);
    rec.id = id;
    rec.done = cmt_done;
    rec.way = -1;
    rec.ms_new = 0;

    // Commit stream record
    if (cs_chk_valid != cmt_done || cs_chk_sb != !cmt_done) fail("commit stream valid bits differ");
    if (cs_chk_line != ops[id].line || cs_chk_opc != ops[id].opc || cs_chk_mask != ops[id].mask ||
        cs_chk_src != ops[id].src || cs_chk_part != ops[id].part || cs_chk_half != ops[id].half)
      fail("commit stream record differs from the operation");

    // Resource and bank checks of the reference expectation, in the order the pipeline applies them
    if ((x.kind == E_NEW || x.new_ms) && !(ms_free_valid && ms_part_avail[ops[id].part])) begin
      x.kind   = E_SB;
      x.reason = WAIT_MSHR_RES;
    end else if ((x.kind == E_NEW || x.kind == E_WRITE || x.kind == E_AFETCH) && !x.present &&
                 x.vic_dirty &&
                 !(wb_free_valid && wb_part_avail[ops[id].part])) begin
      x.kind   = E_SB;
      x.reason = WAIT_WBB_RES;
    end else if (x.kind == E_DIRECT && !(wb_free_valid && wb_host_avail)) begin
      x.kind   = E_SB;
      x.reason = WAIT_WBB_RES;
    end else if (x.kind != E_SB && (x.banks & ~da_bank_ready) != '0) begin
      x.kind   = E_SB;
      x.reason = WAIT_NONE;
    end

    // Held ways: only a send-back without a reason, of an allocation with an older
    // operation of its set in flight. The hold ends at the holder's next feedback.
    if (id == ah_op) ah_op = -1;
    ops[id].ah_want = 0;
    if (cmt_way_held) begin
      older_same_set(id, excl, unknown, any);
      if (cmt_done || cmt_reason != WAIT_NONE || ops[id].cls != CLS_QUEUE)
        fail("held ways reported without a send-back without a reason");
      if (!any) fail($sformatf("op %0d sent back for held ways with its set empty", id));
      ops[id].held_count++;
      ops[id].ah_want = ops[id].held_count >= 2;
    end

    // An atomic that fetches changes state as a miss does, then waits for its MSHR
    if (!cmt_done && ma_valid && ops[id].opc == OPC_ATOMIC) begin
      check_atomic_fetch(id, x, rec);
      return;
    end

    if (cmt_fetch != 2'b00) fail("cmt_fetch without a fetch of the operation's own");
    ops[id].fetch = 2'b00;

    if (!cmt_done) begin
      // Send-back: same as the reference, or WAIT_NONE after an event in the last window
      n_sb++;
      if (cs_chk_reason != cmt_reason) fail("commit stream reason differs");
      justified = 0;
      if (cmt_reason == WAIT_NONE) begin
        n_none++;
        ops[id].none_count++;
        older_same_set(id, excl, unknown, any);
        if (s4_hist.exists(
                cyc - 1
            ) && !s4_hist[cyc-1].done && s4_hist[cyc-1].id >= 0 &&
                ops[s4_hist[cyc-1].id].line[SET_W-1:0] == ops[id].line[SET_W-1:0])
          justified = 1;
        if (wb_done_cyc.exists(ops[id].line) && wb_done_cyc[ops[id].line] >= cyc - 2) justified = 1;
        if (x.reason == WAIT_WAY && set_free_cyc.exists(set) && set_free_cyc[set] >= cyc - 2)
          justified = 1;
        if (!x.exact && !x.present) justified = 1;
      end
      if (!x.exact && !x.present && (cmt_reason == WAIT_WBB_RES || cmt_reason == WAIT_MSHR_RES))
        justified = 1;
      if (!justified && (x.kind != E_SB || x.reason != cmt_reason)) begin
        fail($sformatf(
             "op %0d line %h opc %0d sent back with reason %0d, expected kind %0d reason %0d",
             id,
             ops[id].line,
             ops[id].opc,
             cmt_reason,
             x.kind,
             x.reason
             ));
      end
      if (cmt_reason == WAIT_MSHR) begin
        n_wait_mshr++;
        if (x.mshr < 0 || cmt_mshr != x.mshr[MSHR_W-1:0])
          fail("parked on an MSHR that does not hold the line");
      end
      if (cmt_reason == WAIT_WAY) n_wait_way++;
      if (cmt_reason == WAIT_WB) begin
        n_wait_wb++;
        if (!wb_has(ops[id].line)) fail("parked on a write-back that is not pending");
      end
      if (ma_valid || wa_valid || dop_valid || cm_rsp_valid || ev_hseq_valid)
        fail("unit request from a send-back");
      if (ops[id].cls == CLS_QUEUE && cmt_rel != (1 << ops[id].src))
        fail("send-back must return the credit");
      ops[id].st = ST_PARKED;
      ops[id].reason = cmt_reason;
      ops[id].wmshr = cmt_mshr;
      ops[id].park_cyc = cyc;
      s4_hist[cyc] = rec;
      return;
    end

    // Commit: the reference must agree
    n_commit++;
    if (x.kind == E_SB && !(x.exact == 0 && !x.present)) begin
      logic [NUM_WAYS-1:0] iv = '0;
      older_same_set(id, excl, unknown, any);
      for (int w = 0; w < NUM_WAYS; w++) iv[w] = !r_way_valid(set, w);
      $display("ref: mask %b lock %b excl %b inval %b plru %b", way_mask[ops[id].part],
               ops[id].lock_ans, excl, iv, r_plru[set]);
      $display("rtl: elig %b inval %b plru %b", dbg_elig[id], dbg_inval[id], dbg_plru[id]);
      if (x.mshr >= 0)
        $display(
            "mshr %0d reads %0d/%0d fetched %b filled %b err %0d pend %b need %b | rtl hit %0d full %b mok %b pend %b late_fill %0d ma_new %0d fetch %b",
            x.mshr,
            m_reads[x.mshr][0],
            m_reads[x.mshr][1],
            m_fetched[x.mshr],
            m_filled[x.mshr],
            m_error[x.mshr],
            m_pend[x.mshr],
            op_sectors(
                id
            ),
            dut.u_commit.tp_ms_hit_s4,
            dut.u_commit.tp_ms_full_s4,
            dut.u_commit.tp_ms_merge_ok_s4,
            dut.u_commit.tp_ms_pend_s4,
            dut.u_commit.tp_late_fill_s4,
            ma_new,
            ma_fetch
        );
    end
    if (x.kind == E_SB && !(x.exact == 0 && !x.present))
      fail($sformatf(
           "op %0d line %h opc %0d committed, expected send-back reason %0d (present %0d way %0d banks %b ready %b exact %0d rtl way %0d wa %0d)",
           id,
           ops[id].line,
           ops[id].opc,
           x.reason,
           x.present,
           x.way,
           x.banks,
           da_bank_ready,
           x.exact,
           ma_way,
           wa_valid
           ));

    way = x.way;
    if (!x.present && (x.kind == E_NEW || x.kind == E_WRITE || x.kind == E_SB)) begin
      // Allocation: check the victim, exactly when the older operations are all known
      way = (ops[id].opc == OPC_WRITE) ? int'(dop_way) : int'(ma_way);
      if (!way_mask[ops[id].part][way]) fail("victim outside the partition's ways");
      if (ops[id].lock_ans[way]) fail("victim way is locked by an MSHR");
      older_same_set(id, excl, unknown, any);
      if (excl[way]) fail("victim way is used by an older operation in flight");
      if (x.exact) begin
        n_exact_victim++;
        if (way != x.way) fail($sformatf("victim way %0d, expected %0d", way, x.way));
      end
      x.kind = alloc_kind(ops[id].opc);
      apply_victim(set, way, id);
    end else if ((wa_valid && x.kind != E_DIRECT) || dop_vic_valid) begin
      fail("write-back without an allocation");
    end
    rec.way = way;
    rec.ms_new = ma_valid && ma_new;

    case (x.kind)
      E_HIT: begin
        logic [63:0] vm = '0;
        n_hit++;
        for (int s = 0; s < 2; s++)
        if (!(x.mshr >= 0 && m_pend[x.mshr][2*h+s]))
          vm[32*s+:32] = r_sec_bytes(set, way, 2 * h + s);
        if (!dop_valid || dop_kind != DOP_READ || dop_way != way[WAY_W-1:0] || dop_set != set[SET_W-1:0])
          fail("read hit without its data-array read");
        if (dop_vmask != vm || dop_mask != ops[id].mask || dop_half != ops[id].half)
          fail("read hit masks differ");
        if (ma_valid || cm_rsp_valid) fail("read hit with a miss request or early response");
        if (!st_hit || st_miss) fail("hit statistics");
        ops[id].outcome = CS_HIT;
      end
      E_MERGE, E_ADD, E_NEW: begin
        logic [  3:0] hsec = h ? 4'b1100 : 4'b0011;
        logic [  3:0] pend = '0;
        logic [127:0] keep = '0;
        n_miss++;
        if (!ma_valid || !ma_rd_valid || ma_line != ops[id].line || ma_way != way[WAY_W-1:0])
          fail("read miss without its MSHR request");
        if (ma_rd_src != ops[id].src || ma_rd_rid != ops[id].rid || ma_rd_half != ops[id].half)
          fail("waiting read differs");
        if (ma_new != (x.kind == E_NEW))
          fail($sformatf("ma_new %0d for expected kind %0d", ma_new, x.kind));
        if (x.kind == E_NEW && ma_idx != ms_free_idx) fail("new MSHR index is not the free one");
        if (x.kind != E_NEW && ma_idx != x.mshr[MSHR_W-1:0]) fail("merge into another MSHR");
        if (x.kind != E_MERGE) begin
          pend = hsec;
          for (int s = 0; s < 4; s++) if (hsec[s]) keep[32*s+:32] = r_sec_bytes(set, way, s);
        end
        if (ma_pend != pend || ma_fetch != ((x.kind == E_MERGE) ? 2'b00 : (2'b01 << h)) || ma_keep != keep)
          fail($sformatf(
               "MSHR request fields differ: pend %b/%b fetch %b keep %h/%h",
               ma_pend,
               pend,
               ma_fetch,
               ma_keep,
               keep
               ));
        if (ma_part != ops[id].part) fail("MSHR partition differs");
        if (cmt_rel != (1 << ops[id].src))
          fail($sformatf("read miss must return the credit (rel %b src %0d)", cmt_rel, ops[id].src
               ));
        if (dop_valid && !dop_vic_valid) fail("read miss with a data-array access");
        if (dop_valid && dop_kind != DOP_NONE) fail("read miss data-array kind");
        if (!st_miss || st_hit) fail("miss statistics");
        if (cm_rsp_valid) fail("read miss with a commit response");
        for (int s = 0; s < 4; s++) if (pend[s]) r_state[set][way][s] = SV;
        ops[id].outcome = CS_MISS;
      end
      E_WRITE: begin
        logic [63:0] vm = '0;
        n_write++;
        for (int s = 0; s < 2; s++)
        if (!(x.mshr >= 0 && m_pend[x.mshr][2*h+s]))
          vm[32*s+:32] = r_sec_bytes(set, way, 2 * h + s);
        if (!dop_valid || dop_kind != DOP_WRITE || dop_way != way[WAY_W-1:0])
          fail("write without its data-array write");
        if (dop_vmask != vm || dop_mask != ops[id].mask)
          fail($sformatf("write vmask %h expected %h", dop_vmask, vm));
        if (dop_data != pack_op(id) [OP_DATA_LO+:OP_DATA_W]) fail("write data differs");
        if (ops[id].opc == OPC_COMPL) begin
          if (cm_rsp_valid) fail("write-back channel half got a write acknowledgement");
          if (dop_cmp[OP_HPOISON_LO-OP_CMP_LO+:POISON_W] != ops[id].poison)
            fail("write-back channel half lost its poison bits");
        end else if (!cm_rsp_valid || cm_rsp_err || cm_rsp_src != ops[id].src ||
                     cm_rsp_rid != ops[id].rid) begin
          fail("write acknowledgement missing");
        end
        if (ma_valid) fail("write started a fill");
        if (cmt_rel != 0) fail("write must keep its credit for the acknowledgement");
        for (int s = 0; s < 2; s++) begin
          int sec = 2 * h + s;
          logic [31:0] nb;
          if (need[sec]) begin
            nb = r_sec_bytes(set, way, sec) | ops[id].mask[32*s+:32];
            r_bytes[set][way][32*sec+:32] = nb;
            r_state[set][way][sec] = (&nb) ? SV : SP;
            r_dirty[set][way][sec] = 1'b1;
          end
        end
        if (ops[id].hwr) begin
          if (!ev_hseq_valid || ev_hseq_next != hseq_exp + 1'b1)
            fail("host write sequence event missing");
          hseq_exp = hseq_exp + 1'b1;
        end
        ops[id].outcome = CS_WRITE;
      end
      E_ATOMIC: begin
        n_atomic++;
        if (!dop_valid || dop_kind != DOP_ATOMIC || dop_way != way[WAY_W-1:0] ||
            dop_set != set[SET_W-1:0] || dop_mask != ops[id].mask || dop_half != ops[id].half)
          fail("atomic without its data-array access");
        if (dop_data != pack_op(id) [OP_DATA_LO+:OP_DATA_W] || dop_aop != ops[id].aop ||
            dop_atype != ops[id].atype)
          fail("atomic operand or operation differs");
        if (ma_valid || cm_rsp_valid || wa_valid) fail("atomic with a miss request or early response");
        if (cmt_rel != 0) fail("atomic must keep its credit for the response");
        if (st_hit || st_miss) fail("atomic counted as a read");
        for (int s = 0; s < 4; s++) if (need[s]) r_dirty[set][way][s] = 1'b1;
        ops[id].outcome = CS_ATOMIC;
      end
      E_ERROR: begin
        if (!cm_rsp_valid || !cm_rsp_err) fail("malformed operation must get an error response");
        if (ma_valid || wa_valid || dop_valid) fail("malformed operation changed state");
        if (dut.tp_tag_we_s4 || dut.tp_mask_we_s4 || st_hit || st_miss)
          fail("error commit wrote the tags or counted");
        if (ops[id].ferr != 0) n_ferr_commit++;
        ops[id].outcome = CS_ERROR;
      end
      E_DIRECT: begin
        logic [3:0] hsec = h ? 4'b1100 : 4'b0011;
        n_direct++;
        if (!wa_valid || !wa_direct || wa_idx != wb_free_idx || wa_line != ops[id].line ||
            wa_part != '0)
          fail("host half of an absent line did not take a write-back entry for memory");
        if (wa_sectors != hsec || wa_strb != (h ? {FULL_HALF, 64'd0} : {64'd0, FULL_HALF}))
          fail("host half for memory has the wrong sectors or strobes");
        if (wa_data != pack_op(id) [OP_DATA_LO+:OP_DATA_W] || wa_poison != ops[id].poison)
          fail("host half for memory has the wrong data or poison");
        if (dop_valid || dop_vic_valid || ma_valid || cm_rsp_valid || cmt_rel != 0)
          fail("host half for memory made another request");
        if (dut.tp_tag_we_s4 || dut.tp_mask_we_s4) fail("host half for memory wrote the tags");
        ops[id].outcome = CS_WRITE;
      end
      E_REPAIR: begin
        if (x.present) begin
          for (int s = 0; s < 4; s++) begin
            if (ops[id].mask[s]) begin
              r_state[set][way][s] = ops[id].mask[4+s] ? SP : SI;
              if (!ops[id].mask[4+s]) r_dirty[set][way][s] = 1'b0;
            end
          end
        end
        if (ma_valid || wa_valid || dop_valid || cm_rsp_valid) fail("repair made a request");
        ops[id].outcome = CS_REPAIR;
      end
      default: fail("commit of an unexpected kind");
    endcase

    if (x.kind != E_WRITE && ev_hseq_valid) fail("sequence event without a host write");
    if (cs_chk_outcome != ops[id].outcome[CS_OUT_W-1:0]) fail("commit stream outcome differs");
    if (x.kind == E_HIT || x.kind == E_MERGE || x.kind == E_ADD || x.kind == E_NEW || x.kind == E_WRITE ||
        x.kind == E_ATOMIC)
      r_plru[set] = r_touch(r_plru[set], way);
    // Atomics and repairs hold their line's way while in flight
    if (x.kind == E_REPAIR || x.kind == E_ERROR) rec.way = x.present ? x.way : -1;
    s4_hist[cyc] = rec;
    ops[id].st   = ST_DONE;
  endfunction


  // Tag parity events name a corrupted way of the committing operation's set
  function automatic void check_err();
    if (err_valid) begin
      int set = int'(err_addr[7+:SET_W]);
      int w = int'(err_syn[WAY_W-1:0]);
      bit exp_uncorr;
      n_err_ev++;
      if (!cmt_done || set != int'(ops[pipe_id[4]].line[SET_W-1:0]))
        fail("tag parity event outside its set");
      if (r_corrupt[set][w] == 0)
        fail($sformatf("tag parity event for a sound way %0d of set %0d", w, set));
      exp_uncorr = (r_corrupt[set][w] == 2) || (r_dirty[set][w] != 0);
      if (err_uncorr != exp_uncorr) fail("tag parity event severity differs");
    end
  endfunction

  // Update the unit models with what happened in this cycle
  task automatic update_models();
    int e;

    // Reservation records follow the records of write-back channel halves, and no step
    // runs here
    begin
      bit is_half = cmt_valid && pipe_id[4] >= 0 && ops[pipe_id[4]].opc == OPC_COMPL;
      bit hold = is_half && !cmt_done && cmt_reason == WAIT_WBB_RES;
      bit retry = is_half && !cmt_done && cmt_reason == WAIT_NONE;
      if (rv_host_hold !== hold || rv_host_end !== (is_half && !hold && !retry))
        fail($sformatf("reservation records %b%b for a record of a half %0b sent back %0b",
                       rv_host_hold, rv_host_end, is_half, hold));
      if (rv_mnt_hold || rv_mnt_end) fail("step reservation record without a step");
      if (wa_valid && !wa_direct && wa_part == '0 && half_waiting && wb_quota[0] == 1) n_steal++;
      if (is_half) begin
        if (half_waiting && half_room_cyc >= 0 && cyc - half_room_cyc > max_half_wait)
          max_half_wait = cyc - half_room_cyc;
        if (hold) n_half_wbb++;
        // A NONE record keeps the reservation and the room kept for it
        if (!(retry && half_waiting)) begin
          half_waiting  = hold;
          half_room_cyc = -1;
        end
      end else if (half_waiting && half_room_cyc < 0 && wb_host_avail) begin
        half_room_cyc = cyc;
      end
      if (rv_host_hold) w_rsv_host = 1;
      if (rv_host_end) w_rsv_host = 0;
    end

    // MSHR requests
    if (ma_valid) begin
      e = int'(ma_idx);
      if (ma_new) begin
        if (m_valid[e]) fail("new MSHR on a busy entry");
        m_valid[e] = 1;
        m_line[e] = ma_line;
        m_way[e] = int'(ma_way);
        m_part[e] = int'(ma_part);
        m_pend[e] = ma_pend;
        m_fetched[e] = ma_fetch;
        m_filled[e] = 2'b00;
        for (int h = 0; h < 2; h++) m_reads[e][h] = (ma_rd_valid && int'(ma_rd_half) == h) ? 1 : 0;
        m_free_at[e] = -1;
        m_error[e] = 0;
        m_err_half[e] = 2'b00;
        m_partial[e] = '0;
        m_was_valid[e] = '0;
        for (int s = 0; s < 4; s++) begin
          if (ma_keep[32*s+:32] != 0) m_partial[e][s] = 1'b1;
          if (ma_fetch[s/2] && ma_keep[32*s+:32] == '1) m_was_valid[e][s] = 1'b1;
        end
        for (int h = 0; h < 2; h++) m_fill_at[e][h] = cyc + $urandom_range(ms_lat_max, ms_lat_min);
        m_count[ma_part]++;
      end else begin
        if (!m_valid[e] || m_line[e] != ma_line) fail("merge into an MSHR of another line");
        if (ma_fetch != 0) begin
          for (int h = 0; h < 2; h++) begin
            if (ma_fetch[h]) begin
              if (m_fetched[e][h]) fail("second fetch of one half");
              m_fill_at[e][h] = cyc + $urandom_range(ms_lat_max, ms_lat_min);
            end
          end
          for (int s = 0; s < 4; s++) begin
            if (ma_keep[32*s+:32] != 0) m_partial[e][s] = 1'b1;
            if (ma_fetch[s/2] && ma_keep[32*s+:32] == '1) m_was_valid[e][s] = 1'b1;
          end
          m_fetched[e] |= ma_fetch;
          m_free_at[e] = -1;
        end
        m_pend[e] |= ma_pend;
        if (ma_rd_valid) m_reads[e][ma_rd_half]++;
      end
    end

    // Fill: a memory error instead sends a repair through the pipeline
    if (ev_ms_fill_valid) begin
      e = int'(ev_ms_fill_idx);
      if ((err_half < 0) ? ($urandom_range(99) < ms_err_pct && m_fetched[e] != 2'b11) :
          (m_line[e] == err_line && int'(ev_ms_fill_half) == err_half)) begin
        logic [3:0] hs = ev_ms_fill_half ? 4'b1100 : 4'b0011;
        int rid;
        m_error[e] = 1;
        m_err_half[e][ev_ms_fill_half] = 1'b1;
        // A sector that was valid before the miss stays valid
        rid = add_repair(
            m_line[e],
            e,
            m_pend[e] & hs & ~m_was_valid[e],
            m_pend[e] & hs & m_partial[e] & ~m_was_valid[e],
            m_part[e]
        );
      end else begin
        m_filled[e][ev_ms_fill_half] = 1'b1;
        if ((m_filled[e] & m_fetched[e]) == m_fetched[e]) m_free_at[e] = cyc + $urandom_range(4, 1);
      end
    end
    if (ev_ms_free_valid) begin
      e = int'(ev_ms_free_idx);
      m_valid[e] = 0;
      m_count[m_part[e]]--;
    end

    // Write-back buffer
    if (wa_valid) begin
      e = int'(wa_idx);
      if (w_valid[e]) fail("write-back entry reused");
      w_valid[e] = 1;
      w_line[e]  = wa_line;
      w_host[e]  = wa_direct;
      w_part[e]  = int'(wa_part);
      w_b_at[e]  = cyc + $urandom_range(wb_lat_max, wb_lat_min);
      w_count[wa_part]++;
    end
    if (ev_wb_done_valid) begin
      for (e = 0; e < WBB_ENTRIES; e++) begin
        if (w_valid[e] && w_line[e] == ev_wb_done_line && w_b_at[e] <= cyc) begin
          w_valid[e] = 0;
          w_count[w_part[e]]--;
          wb_done_cyc[w_line[e]] = cyc;
          break;
        end
      end
    end

    // Wake parked operations on the events of this cycle
    foreach (order[k]) begin
      int id = order[k];
      if (ops[id].st == ST_PARKED) begin
        case (ops[id].reason)
          WAIT_NONE: ops[id].st = ST_READY;
          WAIT_MSHR:
          if (ev_ms_free_valid && ev_ms_free_idx == ops[id].wmshr[MSHR_W-1:0]) begin
            ops[id].st = ST_READY;
            // The ordering queue marks an operation whose own fetch failed
            ops[id].ferr |= 2'(m_err_half[ops[id].wmshr] & ops[id].fetch);
          end
          WAIT_WB: if (ev_wb_done_valid && ev_wb_done_line == ops[id].line) ops[id].st = ST_READY;
          WAIT_HSEQ: if (ops[id].hseq == hseq_exp) ops[id].st = ST_READY;
          WAIT_MSHR_RES: if (ms_avail(ops[id].part)) ops[id].st = ST_READY;
          WAIT_WBB_RES:
          if (ops[id].opc == OPC_COMPL ? wb_host_room() : wb_avail(ops[id].part)) ops[id].st = ST_READY;
          WAIT_WAY:
          if (ev_ms_free_valid && ev_ms_free_set == ops[id].line[SET_W-1:0]) ops[id].st = ST_READY;
          default: fail("unknown wait reason");
        endcase
      end
    end

    // Repairs free their MSHR once committed
    if (cmt_valid && cmt_done && pipe_id[4] >= 0 && ops[pipe_id[4]].opc == OPC_REPAIR) begin
      e = ops[pipe_id[4]].mshr_entry;
      m_free_at[e] = cyc + 1;
    end

    // Retire committed operations from the queue model
    for (int k = order.size() - 1; k >= 0; k--) begin
      if (ops[order[k]].st == ST_DONE) begin
        idx_owner[ops[order[k]].qidx] = -1;
        order.delete(k);
      end
    end

    // Lookup answer for the next cycle, including this cycle's changes
    lk_pend_hit = 0;
    lk_pend_idx = '0;
    lk_pend_pend = '0;
    lk_pend_merge = '0;
    lk_pend_full = 0;
    lk_pend_lock = '0;
    lk_pend_wb = 0;
    if (lk_valid) begin
      int id = pipe_id[1];
      if (id < 0 || lk_line != ops[id].line)
        fail("lookup line differs from the operation in the RAM stage");
      e = ms_lookup(lk_line);
      if (e >= 0) begin
        lk_pend_hit   = 1;
        lk_pend_idx   = e[MSHR_W-1:0];
        lk_pend_pend  = m_pend[e];
        lk_pend_merge = ms_merge_ok(e);
        lk_pend_full  = {m_reads[e][1] >= ms_max_reads, m_reads[e][0] >= ms_max_reads};
      end
      lk_pend_lock = ms_way_lock(lk_line[SET_W-1:0]);
      lk_pend_wb = wb_has(lk_line);
      ops[id].lock_ans = lk_pend_lock;
      ops[id].mshr_entry = (ops[id].cls == CLS_AUX) ? ops[id].mshr_entry : e;
    end
  endtask

  // Cycle loop
  bit running;

  task automatic cycle_step();
    drive_inputs();
    #1;

    // Free event only for an entry that takes no merge in this cycle
    if (free_cand >= 0 && !(ma_valid && !ma_new && int'(ma_idx) == free_cand)) begin
      ev_ms_free_valid = 1'b1;
      ev_ms_free_idx   = free_cand[MSHR_W-1:0];
      ev_ms_free_set   = m_line[free_cand][SET_W-1:0];
      set_free_cyc[int'(m_line[free_cand][SET_W-1:0])] = cyc;
    end
    #1;

    if (pipe_id[3] >= 0) begin
      dbg_elig[pipe_id[3]]  = dut.tp_eligible_s3;
      dbg_plru[pipe_id[3]]  = dut.tp_plru_eff_s3;
      dbg_inval[pipe_id[3]] = ~dut.tp_way_valid_s3;
    end
    check_err();
    check_commit();
    update_models();
    if (cmt_valid) last_commit_cyc = cyc;
    if (cyc - last_commit_cyc > 2000 && outstanding() > 0) fail("no commit for 2000 cycles");
    for (int k = 4; k > 0; k--) pipe_id[k] = pipe_id[k-1];
    pipe_id[0] = -1;
    cyc++;
    if (cyc > WATCHDOG * 10) fail("watchdog");
  endtask

  initial begin
    running = 0;
    forever begin
      @(negedge clk);
      if (running) cycle_step();
    end
  end

  task automatic wait_idle(int max_cycles);
    int start = cyc;
    while (outstanding() > 0) begin
      @(posedge clk);
      if (cyc - start > max_cycles) fail("operations still outstanding");
    end
    repeat (6) @(posedge clk);
  endtask

  // Wait until every MSHR and write-back entry has drained
  task automatic wait_units(int max_cycles);
    int start = cyc;
    bit busy;
    do begin
      @(posedge clk);
      busy = 0;
      for (int e = 0; e < NUM_MSHRS; e++) busy |= m_valid[e];
      for (int e = 0; e < WBB_ENTRIES; e++) busy |= w_valid[e];
      if (cyc - start > max_cycles) fail("units did not drain");
    end while (busy || outstanding() > 0);
    repeat (6) @(posedge clk);
  endtask

  // Helpers for directed tests
  function automatic logic [LINE_W-1:0] mk_line(int tag, int set);
    return {tag[TAG_W-1:0], set[SET_W-1:0]};
  endfunction

  function automatic logic [63:0] sector_mask(int s_in_half);
    return s_in_half ? {32'hffff_ffff, 32'h0} : {32'h0, 32'hffff_ffff};
  endfunction

  function automatic void expect_outcome(int id, int outcome);
    if (ops[id].outcome != outcome)
      fail($sformatf(
           "op %0d line %h ended %0d, expected %0d", id, ops[id].line, ops[id].outcome, outcome));
  endfunction

  // Flip one bit of a stored tag entry
  int inj_way;
  int inj_set;
  int inj_bit;
  int inj_count;

  for (genvar gw = 0; gw < NUM_WAYS; gw++) begin : g_inj
    always @(inj_count) begin
      if (inj_count > 0 && inj_way == gw)
        dut.g_way[gw].u_tag_ram.mem[inj_set] = dut.g_way[gw].u_tag_ram.mem[inj_set] ^ (1 << inj_bit);
    end
  end

  task automatic inject(int set, int way, int bitpos, int kind);
    inj_set = set;
    inj_way = way;
    inj_bit = bitpos;
    inj_count++;
    r_corrupt[set][way] = kind;
    #1;
  endtask

  `include "tag_pipe_tests.svh"

  // Reset and test selection
  task automatic clear_models();
    ops.delete();
    order.delete();
    s4_hist.delete();
    wb_done_cyc.delete();
    hseq_exp   = '0;
    hseq_alloc = '0;
    inj_count  = 0;
    for (int k = 0; k < 5; k++) pipe_id[k] = -1;
    for (int k = 0; k < HNQ_ENTRIES; k++) idx_owner[k] = -1;
    for (int p = 0; p < MAX_PARTS; p++) begin
      m_count[p] = 0;
      w_count[p] = 0;
    end
    w_rsv_host = 0;
    half_waiting = 0;
    half_room_cyc = -1;
    for (int e = 0; e < NUM_MSHRS; e++) m_valid[e] = 0;
    for (int e = 0; e < WBB_ENTRIES; e++) w_valid[e] = 0;
    for (int s = 0; s < NUM_SETS; s++) begin
      r_plru[s] = '0;
      for (int w = 0; w < NUM_WAYS; w++) begin
        r_line[s][w] = '0;
        r_part[s][w] = 0;
        r_dirty[s][w] = '0;
        r_bytes[s][w] = '0;
        r_corrupt[s][w] = 0;
        for (int q = 0; q < 4; q++) r_state[s][w][q] = SI;
      end
    end
    lk_pend_hit = 0;
    lk_pend_idx = '0;
    lk_pend_pend = '0;
    lk_pend_merge = '0;
    lk_pend_full = 0;
    lk_pend_lock = '0;
    lk_pend_wb = 0;
    iss_valid = 0;
    iss_cls = '0;
    iss_idx = '0;
    iss_op = '0;
    iss_retry = 0;
    iss_fetch_err = 2'b00;
    err_half = -1;
    ev_ms_fill_valid = 0;
    ev_ms_fill_idx = '0;
    ev_ms_fill_half = 0;
    ev_ms_free_valid = 0;
    ev_ms_free_idx = '0;
    ev_ms_free_set = '0;
    ev_wb_done_valid = 0;
    ev_wb_done_line = '0;
    ms_free_valid = 1;
    ms_free_idx = '0;
    ms_part_avail = '1;
    wb_free_valid = 1;
    wb_free_idx = '0;
    wb_part_avail = '1;
    da_bank_ready = '1;
    lk_ms_hit = 0;
    lk_ms_idx = '0;
    lk_ms_pend = '0;
    lk_ms_merge_ok = '0;
    lk_ms_full = 0;
    lk_ms_way_lock = '0;
    lk_wb_hit = 0;
    cfg_way_mask = '1;
  endtask

  // Reset with the unit models, and issue in the first cycle that init_done is high
  task automatic reset_dut();
    running = 0;
    rst_n   = 0;
    clear_models();
    repeat (3) @(posedge clk);
    #2 rst_n = 1;
    while (!init_done) begin
      @(posedge clk);
      if (iss_valid) fail("issue during the reset walk");
    end
    running = 1;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    cyc = 0;
    last_commit_cyc = 0;
    next_id = 0;
    for (int p = 0; p < MAX_PARTS; p++) begin
      ms_quota[p] = NUM_MSHRS;
      wb_quota[p] = WBB_ENTRIES;
      way_mask[p] = '1;
    end
    running = 0;
    rst_n   = 0;
    repeat (2) @(posedge clk);
    reset_dut();

    run_test(test_name);

    $display(
        "PASS %s: commits %0d send-backs %0d hits %0d misses %0d writes %0d atomics %0d atomic fetches %0d wait_none %0d wait_wb %0d wait_mshr %0d wait_way %0d exact_victims %0d tag_errors %0d host_to_memory %0d",
        test_name, n_commit, n_sb, n_hit, n_miss, n_write, n_atomic, n_afetch, n_none, n_wait_wb,
        n_wait_mshr, n_wait_way, n_exact_victim, n_err_ev, n_direct);
    $finish;
  end

endmodule
