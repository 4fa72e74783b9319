// Unit testbench of the home-node ordering queue
module tb_hnq;

  localparam int CAPACITY_KIB = 1024;
  localparam int NUM_WAYS = 16;
  localparam int NUM_PORTS = 8;
  localparam int NUM_MSHRS = 128;
  parameter int NUM_PARTS = 8;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  parameter int HNQ_DEPTH = HNQ_ENTRIES;
  localparam int DEPTH = HNQ_DEPTH;
  localparam longint WATCHDOG = 4000;
  localparam longint TEST_LIMIT = 400_000;

  // Op states in the model
  localparam int M_QUEUED = 0;
  localparam int M_FLIGHT = 1;
  localparam int M_PARKED = 2;
  localparam int M_DONE = 3;

  // ---------------------------------------------------------------------------
  // DUT

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [MAX_PARTS*WEIGHT_W-1:0] cfg_ing_weight;
  logic [MNT_INTERVAL_W-1:0] cfg_mnt_interval;
  logic [MAX_PARTS*QUOTA_W-1:0] cfg_hnq_quota;
  logic [MAX_PARTS*NUM_WAYS-1:0] cfg_way_mask;
  logic adm_valid;
  logic [OP_W-1:0] adm_op;
  wire [MAX_PARTS*HNQ_CNT_W-1:0] hnq_occ;
  wire [HNQ_CNT_W-1:0] hnq_free;
  logic [NUM_SRCS*RSP_CREDIT_W-1:0] rsp_credit;
  wire [NUM_SRCS-1:0] iss_rsv;
  logic aux_valid;
  logic [OP_W-1:0] aux_op;
  wire aux_ready;
  logic mnt_valid;
  logic [OP_W-1:0] mnt_op;
  wire mnt_ready;
  logic mnt_hold_valid;
  logic [SET_W-1:0] mnt_hold_set;
  wire iss_valid;
  wire [CLS_W-1:0] iss_cls;
  wire [HNQ_W-1:0] iss_idx;
  wire [OP_W-1:0] iss_op;
  wire [(NUM_WAYS+1)*SET_W-1:0] iss_set;
  wire iss_retry;
  wire [1:0] iss_fetch_err;
  wire iss_rcl_wake;
  logic cmt_valid;
  logic [CLS_W-1:0] cmt_cls;
  logic [HNQ_W-1:0] cmt_idx;
  logic cmt_done;
  logic [WAIT_W-1:0] cmt_reason;
  logic [MSHR_W-1:0] cmt_mshr;
  logic [1:0] cmt_fetch;
  logic cmt_way_held;
  logic ev_ms_free_valid;
  logic [MSHR_W-1:0] ev_ms_free_idx;
  logic [SET_W-1:0] ev_ms_free_set;
  logic [WAY_W-1:0] ev_ms_free_way;
  logic [1:0] ev_ms_free_err;
  logic ev_wb_done_valid;
  logic [LINE_W-1:0] ev_wb_done_line;
  logic ev_rcl_done_valid;
  logic [LINE_W-1:0] ev_rcl_done_line;
  logic ev_hseq_valid;
  logic [HSEQ_W-1:0] ev_hseq_next;
  logic ev_rp_valid;
  logic [LINE_W-1:0] ev_rp_line;
  logic [MAX_PARTS-1:0] ms_part_avail;
  logic [MAX_PARTS-1:0] wb_part_avail;
  logic rcl_room;

  dsy_hnq #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS),
      .HNQ_DEPTH(HNQ_DEPTH)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_ing_weight(cfg_ing_weight),
      .cfg_hnq_quota(cfg_hnq_quota),
      .cfg_mnt_interval(cfg_mnt_interval),
      .cfg_way_mask(cfg_way_mask),
      .adm_valid(adm_valid),
      .adm_op(adm_op),
      .hnq_occ(hnq_occ),
      .hnq_free(hnq_free),
      .rsp_credit(rsp_credit),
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
      .ev_rp_valid(ev_rp_valid),
      .ev_rp_line(ev_rp_line),
      .ms_part_avail(ms_part_avail),
      .wb_part_avail(wb_part_avail),
      .rcl_room(rcl_room)
  );

  // ---------------------------------------------------------------------------
  // Test knobs

  string test_name;
  int n_ops;  // admissions in the test
  int n_lines;  // line pool
  int n_parts_used;
  int adm_pct;
  int hwr_pct;
  int aux_pct;
  int mnt_pct;
  int hold_pct;
  int set_share;
  int lat_spread;  // extra commit delay, kept in order
  // Outcome weights of a queue commit
  int w_done, w_none, w_mshr, w_wb, w_rcl, w_msres, w_wbres, w_way, w_rclf;
  // Send-backs for own ways held in flight, given only to an op whose set had another op
  // in flight when it issued, as the commit stage does
  int held_pct;
  int held_runs;
  int held_max_run;
  int rcl_mode;  // recall room: 0 always, 1 short gaps, 2 long phases without room
  int ev_near_pct;  // events scheduled 0 to 3 cycles after their send-back
  int credit_cap;
  int drain_pct;
  int msrsv_pct;
  int starve_src;  // source whose port stops draining, or -1
  longint starve_from, starve_to;
  int avail_mode;  // 0 always, 1 random toggling, 2 long low phases
  bit check_oldest;
  bit check_rate;
  bit check_share;
  bit check_bypass;
  bit check_b2b;
  longint hold_credit_until;  // client ports report no credit until then, to build a backlog
  longint reset_at;  // cycle of a reset in mid-traffic, or 0
  int weights[MAX_PARTS];
  int fetch_pct;  // WAIT_MSHR send-backs that name the op's own fetch
  int hreq_pct;  // host requests among port ops
  int rp_pct;  // line replacements per cycle
  int err_pct;  // MSHR frees that report failed halves
  bit random_masks;  // a random way mask per partition instead of all ways
  int decoy_pct;  // frees in a way waiter's set, mostly of ways its partition lacks
  int mask_chg_pm;  // way-mask changes per thousand cycles
  bit one_set;  // every line in one set, and at most one way free pending in it
  bit check_cpl_pass;  // completions issue through allocation holds
  bit check_rcl_adm;  // recall room by admission order, whatever the record order
  bit check_hold_wake;  // woken waiters of a held set give their wake-up back
  bit check_way_turn;  // woken way waiters of held sets give their ways back in turn

  // ---------------------------------------------------------------------------
  // Model of the queue

  class OpRec;
    logic [OP_W-1:0] op;
    int serial;
    longint line;
    int part;
    int src;
    bit hwr;
    int hseq;
    int state;
    int idx;
    longint adm_cyc;
    bit retried;
    bit fresh;
    int reason;
    int mshr;
    longint park_cyc;
    bit wake_ok;
    longint pred_done_cyc;
    bit woken_res;
    int wake_passed[$];
    bit woken_rcl;
    bit crowded;
    bit cpl_crowded;
    int held_run;
    bit way_woken;
    int fetch;
    bit [1:0] ferr;
    bit hreq;
    // Marks as they were before the last replacement of the line, which the queue
    // applies two cycles later
    bit [1:0] ferr_before_rp;
    longint rp_cyc;
    // Woken for a way and unable to issue, and the ops that gave their ways back since
    bit way_stuck;
    longint way_stuck_cyc;
    bit way_gave[int];
  endclass

  OpRec ops[int];  // by serial, live ops only
  int line_list[longint][$];  // admitted, not yet done, per line in age order
  int host_live[$];  // live host writes in sequence order
  longint lines_in_flight[longint];  // line -> count of ops between issue and commit
  longint line_last_done[longint];  // cycle of the last done commit of a line
  longint line_xop_until[longint];  // line blocked by a completion or maintenance op

  // Pipeline model: one entry per issued op, committed in order
  typedef struct {
    int kind;  // 0 queue, 1 aux, 2 maintenance
    int serial;
    int idx;
    longint line;
    longint due;
  } pipe_t;
  pipe_t pipe[$];
  longint last_due;

  // Lines and MSHRs busy until their event is driven
  longint mshr_busy_until[int];
  longint free_set[int];
  int free_way[int];
  longint wb_busy[longint];
  longint rcl_busy[longint];
  longint ev_ms_sched[$];  // {cycle, mshr} packed as cycle*256+mshr
  longint ev_wb_sched_cyc[$];
  longint ev_wb_sched_line[$];
  longint ev_rcl_sched_cyc[$];
  longint ev_rcl_sched_line[$];

  // Host-write sequence at the commit stage
  int hseq_expected;
  int hseq_admit;

  // Response credit per source
  int cap[NUM_SRCS];
  int reserved[NUM_SRCS];
  int pend_rsp[NUM_SRCS];
  int prev_credit[NUM_SRCS];
  longint credit_ok_since[NUM_SRCS];
  logic [NUM_SRCS-1:0] prev_rsv;

  // Statistics and progress
  longint cyc;
  longint last_progress;
  int admitted;
  int completed;
  int next_serial;
  longint issues_per_part[MAX_PARTS];
  longint issue_count;
  longint window_cycles;
  longint window_issues;
  int ev_offset_hits[4];
  int wait_seen[16];
  int dr3_woken_success;
  int starved_done;
  int others_done;
  longint mnt_last_issue;
  longint aux_wait_since;
  longint line_pool[];

  // Cycles the maintenance hold has named one set, as the monitor saw it
  localparam int HOLD_SETTLE = 32;
  int hold_run;
  logic [SET_W-1:0] hold_seen_set;
  logic [MAX_PARTS-1:0] ms_avail_seen_since_park;

  // Random helpers
  function automatic int urand(int n);
    return (n <= 1) ? 0 : int'($urandom % n);
  endfunction

  function automatic bit chance(int pct);
    return urand(100) < pct;
  endfunction

  function automatic bit is_axi_src(int s);
    return s >= NUM_PORTS;
  endfunction

  function automatic logic [OP_W-1:0] random_op(int serial, longint line, int part, int src,
                                                bit hwr, int hseq, int code);
    logic [OP_W-1:0] op;
    for (int w = 0; w < OP_W; w += 32) op[w+:32] = $urandom;
    op[OP_DATA_LO+:32] = serial;
    op[OP_LINE_LO+:LINE_W] = line[LINE_W-1:0];
    op[OP_PART_LO+:PART_W] = part[PART_W-1:0];
    op[OP_SRC_LO+:SRC_W] = src[SRC_W-1:0];
    op[OP_HWR] = hwr;
    op[OP_HSEQ_LO+:HSEQ_W] = hseq[HSEQ_W-1:0];
    op[OP_CODE_LO+:OPC_W] = code[OPC_W-1:0];
    return op;
  endfunction

  function automatic int credit_of(int s);
    if (is_axi_src(s)) return 200;
    return cap[s] - reserved[s];
  endfunction

  // ---------------------------------------------------------------------------
  // Knob defaults and per-test settings

  task automatic set_defaults();
    n_ops = 2000;
    n_lines = 24;
    n_parts_used = 4;
    adm_pct = 60;
    hwr_pct = 10;
    aux_pct = 0;
    mnt_pct = 0;
    lat_spread = 0;
    w_done = 70;
    w_none = 5;
    w_mshr = 5;
    w_wb = 5;
    w_rcl = 5;
    w_msres = 5;
    w_wbres = 5;
    w_way = 0;
    w_rclf = 0;
    held_pct = 0;
    rcl_mode = 0;
    one_set = 0;
    ev_near_pct = 50;
    credit_cap = 8;
    drain_pct = 60;
    msrsv_pct = 5;
    starve_src = -1;
    starve_from = 0;
    starve_to = 0;
    avail_mode = 1;
    check_oldest = 0;
    check_rate = 0;
    check_share = 0;
    check_bypass = 0;
    check_b2b = 0;
    hold_credit_until = 0;
    reset_at = 0;
    for (int p = 0; p < MAX_PARTS; p++) weights[p] = 16;
    fetch_pct = 0;
    err_pct = 0;
    hreq_pct = 0;
    rp_pct = 0;
    random_masks = 0;
    decoy_pct = 0;
    mask_chg_pm = 0;
    hold_pct = 0;
    set_share = 0;
    check_cpl_pass = 0;
    check_rcl_adm = 0;
    check_hold_wake = 0;
    check_way_turn = 0;
  endtask

  task automatic configure();
    set_defaults();
    case (test_name)
      "smoke": begin
        n_ops = 300;
        w_none = 0;
        w_mshr = 0;
        w_wb = 0;
        w_rcl = 0;
        w_msres = 0;
        w_wbres = 0;
        hwr_pct = 0;
        avail_mode = 0;
        check_oldest = 1;
      end
      "bypass": begin
        n_ops = 200;
        adm_pct = 8;
        hwr_pct = 0;
        w_none = 0;
        w_mshr = 0;
        w_wb = 0;
        w_rcl = 0;
        w_msres = 0;
        w_wbres = 0;
        n_lines = 1000;
        credit_cap = 64;
        drain_pct = 100;
        avail_mode = 0;
        check_bypass = 1;
      end
      "rate": begin
        n_ops = 4500;
        n_parts_used = 1;
        n_lines = 100000;
        adm_pct = 100;
        hwr_pct = 0;
        w_none = 0;
        w_mshr = 0;
        w_wb = 0;
        w_rcl = 0;
        w_msres = 0;
        w_wbres = 0;
        credit_cap = 200;
        drain_pct = 100;
        msrsv_pct = 0;
        avail_mode = 0;
        check_rate = 1;
        check_oldest = 1;
        hold_credit_until = 300;
      end
      "random": begin
        n_ops = 4000;
        aux_pct = 3;
        mnt_pct = 3;
        lat_spread = 2;
        w_way = 5;
        w_rclf = 3;
        rcl_mode = 1;
      end
      "way_one": begin
        n_ops = 3000;
        n_parts_used = 2;
        n_lines = 16;
        one_set = 1;
        w_done = 35;
        w_none = 5;
        w_mshr = 5;
        w_wb = 0;
        w_rcl = 0;
        w_msres = 0;
        w_wbres = 0;
        w_way = 55;
        ev_near_pct = 10;
        avail_mode = 0;
      end
      "wake_stall": begin
        n_ops = 3000;
        n_lines = 64;
        w_done = 40;
        w_none = 0;
        w_mshr = 0;
        w_wb = 0;
        w_rcl = 5;
        w_msres = 15;
        w_wbres = 15;
        w_way = 5;
        w_rclf = 25;
        rcl_mode = 1;
        avail_mode = 1;
        starve_src = 0;
        starve_from = 200;
        starve_to = 2600;
        credit_cap = 4;
        msrsv_pct = 10;
      end
      "rcl_full": begin
        n_ops = 3000;
        n_parts_used = 4;
        w_done = 40;
        w_none = 0;
        w_mshr = 0;
        w_wb = 0;
        w_rcl = 10;
        w_msres = 0;
        w_wbres = 0;
        w_rclf = 50;
        rcl_mode = 2;
        avail_mode = 0;
        credit_cap = 32;
        drain_pct = 100;
        msrsv_pct = 0;
      end
      // Allocations sent back for held ways in four shared sets, without stalls, so the
      // third issue at the latest is made with the set empty
      "alloc_hold": begin
        n_ops = 3000;
        n_lines = 16;
        set_share = 4;
        adm_pct = 80;
        hwr_pct = 0;
        held_pct = 70;
        w_done = 60;
        w_none = 10;
        w_mshr = 5;
        w_wb = 5;
        w_rcl = 0;
        w_msres = 5;
        w_wbres = 5;
        w_way = 10;
        avail_mode = 0;
        credit_cap = 64;
        drain_pct = 100;
        msrsv_pct = 0;
      end
      // The same with completions, maintenance holds, host writes and a stalled port, over
      // enough lines and sets that the stalled port's chains and a held set leave others
      // to issue
      "alloc_hold_mix": begin
        n_ops = 3000;
        n_lines = 64;
        set_share = 16;
        held_pct = 50;
        aux_pct = 5;
        mnt_pct = 5;
        hold_pct = 2;
        w_way = 5;
        starve_src = 0;
        starve_from = 300;
        starve_to = 1800;
        credit_cap = 4;
        msrsv_pct = 10;
      end
      // Allocation holds in four shared sets under a stream of completions of the same
      // lines. Completions must not wait for a hold, and a retry under the hold may go back
      // for held ways only with a completion of its set ahead of it.
      "alloc_hold_cpl": begin
        n_ops = 2500;
        n_lines = 16;
        set_share = 4;
        adm_pct = 80;
        hwr_pct = 0;
        held_pct = 70;
        aux_pct = 40;
        w_done = 60;
        w_none = 10;
        w_mshr = 5;
        w_wb = 5;
        w_rcl = 0;
        w_msres = 5;
        w_wbres = 5;
        w_way = 10;
        avail_mode = 0;
        credit_cap = 64;
        drain_pct = 100;
        msrsv_pct = 0;
        check_cpl_pass = 1;
      end
      // Recall-room waiters whose record order differs from their admission order
      "rcl_adm_order": begin
        n_ops = 1000;
        n_parts_used = NUM_PARTS;
        n_lines = 200;
        hwr_pct = 0;
        lat_spread = 3;
        w_done = 25;
        w_none = 10;
        w_mshr = 5;
        w_wb = 0;
        w_rcl = 5;
        w_msres = 0;
        w_wbres = 0;
        w_rclf = 55;
        rcl_mode = 2;
        ev_near_pct = 20;
        avail_mode = 0;
        credit_cap = 32;
        drain_pct = 100;
        msrsv_pct = 0;
        check_rcl_adm = 1;
      end
      // Resource and recall-room waiters in sets that maintenance walks and allocations
      // hold, with the resources free, so a woken waiter of a held set must pass its
      // wake-up on
      "wake_hold": begin
        n_ops = 3000;
        n_lines = 32;
        set_share = 8;
        hwr_pct = 0;
        w_done = 35;
        w_none = 0;
        w_mshr = 0;
        w_wb = 0;
        w_rcl = 5;
        w_msres = 20;
        w_wbres = 20;
        w_rclf = 20;
        held_pct = 40;
        rcl_mode = 1;
        mnt_pct = 3;
        hold_pct = 20;
        avail_mode = 1;
        credit_cap = 64;
        drain_pct = 100;
        msrsv_pct = 0;
        check_hold_wake = 1;
      end
      // Way waiters of two sets under long maintenance holds, with ways of the held set
      // freed during the hold, so that several woken waiters of one held set cannot issue
      // at once and must take turns giving their ways back
      "way_hold": begin
        n_ops = 3000;
        n_lines = 24;
        set_share = 2;
        hwr_pct = 0;
        w_done = 45;
        w_none = 0;
        w_mshr = 0;
        w_wb = 0;
        w_rcl = 0;
        w_msres = 0;
        w_wbres = 0;
        w_way = 55;
        ev_near_pct = 10;
        decoy_pct = 25;
        hold_pct = 4;
        avail_mode = 0;
        credit_cap = 64;
        drain_pct = 100;
        msrsv_pct = 0;
        check_way_turn = 1;
      end
      // Recall-room waiters of eight partitions, woken oldest first
      "rcl_order": begin
        n_ops = 3000;
        n_parts_used = NUM_PARTS;
        hwr_pct = 0;
        w_done = 30;
        w_none = 0;
        w_mshr = 0;
        w_wb = 0;
        w_rcl = 5;
        w_msres = 0;
        w_wbres = 0;
        w_rclf = 65;
        rcl_mode = 2;
        avail_mode = 0;
        credit_cap = 32;
        drain_pct = 100;
        msrsv_pct = 0;
      end
      "same_line": begin
        n_ops = 2500;
        n_lines = 3;
        adm_pct = 80;
        aux_pct = 2;
        lat_spread = 1;
      end
      "event_offsets": begin
        n_ops = 3000;
        n_lines = 16;
        w_done = 40;
        w_none = 5;
        w_mshr = 20;
        w_wb = 15;
        w_rcl = 15;
        w_msres = 0;
        w_wbres = 0;
        w_way = 15;
        ev_near_pct = 90;
        avail_mode = 0;
        check_oldest = 1;
      end
      "host_order": begin
        n_ops = 3000;
        n_lines = 40;
        hwr_pct = 70;
        w_done = 60;
        ev_near_pct = 60;
      end
      "host_b2b": begin
        n_lines = 100000;
        hwr_pct = 100;
        adm_pct = 100;
        n_ops = 900;
        n_parts_used = 2;
        w_none = 0;
        w_mshr = 0;
        w_wb = 0;
        w_rcl = 0;
        w_msres = 0;
        w_wbres = 0;
        avail_mode = 0;
        check_b2b = 1;
      end
      "res_dr3": begin
        n_ops = 3000;
        n_lines = 64;
        w_done = 50;
        w_none = 0;
        w_mshr = 0;
        w_wb = 0;
        w_rcl = 0;
        w_msres = 25;
        w_wbres = 25;
        avail_mode = 2;
        hwr_pct = 0;
        credit_cap = 64;
        drain_pct = 100;
        check_oldest = 1;
      end
      "credit_starve": begin
        n_ops = 3000;
        n_lines = 200;
        starve_src = 0;
        starve_from = 200;
        starve_to = 3000;
        credit_cap = 4;
        msrsv_pct = 10;
        check_oldest = 1;
      end
      "reset_mid": begin
        n_ops = 2500;
        aux_pct = 3;
        mnt_pct = 3;
        reset_at = 1500;
      end
      "aux_mnt": begin
        n_ops = 2500;
        n_lines = 6;
        aux_pct = 25;
        mnt_pct = 25;
        lat_spread = 2;
      end
      "wfq_share": begin
        n_ops = 5000;
        n_parts_used = 4;
        n_lines = 100000;
        adm_pct = 100;
        hwr_pct = 0;
        w_none = 0;
        w_mshr = 0;
        w_wb = 0;
        w_rcl = 0;
        w_msres = 0;
        w_wbres = 0;
        credit_cap = 200;
        drain_pct = 100;
        msrsv_pct = 0;
        avail_mode = 0;
        weights[0] = 4;
        weights[1] = 2;
        weights[2] = 1;
        weights[3] = 1;
        check_share = 1;
        check_oldest = 1;
        hold_credit_until = 300;
      end
      "fetch_err": begin
        n_ops = 3000;
        n_lines = 16;
        w_done = 40;
        w_mshr = 40;
        fetch_pct = 60;
        err_pct = 40;
        hreq_pct = 40;
        rp_pct = 10;
        ev_near_pct = 70;
        aux_pct = 3;
      end
      // Maintenance set holds over lines that share four sets
      "set_hold": begin
        n_ops = 3000;
        aux_pct = 5;
        mnt_pct = 10;
        hold_pct = 4;
        set_share = 4;
      end
      "way_wake": begin
        n_ops = 3000;
        n_lines = 12;
        w_done = 50;
        w_mshr = 10;
        w_way = 30;
        random_masks = 1;
        decoy_pct = 30;
        mask_chg_pm = 3;
        fetch_pct = 30;
        err_pct = 20;
        ev_near_pct = 70;
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Checks at issue

  task automatic fail(string msg);
    $fatal(1, "cycle %0d: %s", cyc, msg);
  endtask

  task automatic check_issue_queue();
    int   serial;
    OpRec r;
    serial = int'(iss_op[OP_DATA_LO+:32]);
    if (!ops.exists(serial)) fail($sformatf("issue of unknown or finished op %0d", serial));
    r = ops[serial];
    if (iss_op !== r.op) fail($sformatf("payload of op %0d corrupted", serial));
    if (r.state == M_FLIGHT) fail($sformatf("op %0d issued twice", serial));
    // A woken way waiter that cannot issue gives its way back, and the pass may reach any
    // way waiter of the set
    if (r.state == M_PARKED && !r.wake_ok && r.reason == WAIT_WAY) begin
      foreach (ops[s]) begin
        if (s != serial && ops[s].state == M_PARKED && ops[s].reason == WAIT_WAY && ops[s].wake_ok &&
            (ops[s].line % NUM_SETS) == (r.line % NUM_SETS))
          r.wake_ok = 1;
      end
    end
    if (r.state == M_PARKED && !r.wake_ok)
      fail($sformatf("op %0d issued while parked on reason %0d", serial, r.reason));
    if (iss_retry !== r.retried) fail($sformatf("op %0d iss_retry %0b", serial, iss_retry));
    if (iss_fetch_err !== r.ferr && !(cyc - r.rp_cyc <= 2 && iss_fetch_err === r.ferr_before_rp))
      fail($sformatf("op %0d iss_fetch_err %b, model %b", serial, iss_fetch_err, r.ferr));
    if (r.ferr != 0) ferr_issues++;
    if (r.hreq && r.ferr == 0 && r.ferr_before_rp != 0 && cyc - r.rp_cyc > 2) ferr_cleared++;

    // Queue index stays with the op and is unique among live ops
    if (r.idx < 0) begin
      foreach (ops[s]) begin
        if (s != serial && ops[s].idx == int'(iss_idx))
          fail($sformatf("index %0d of op %0d already held by op %0d", iss_idx, serial, s));
      end
      r.idx = int'(iss_idx);
    end else if (r.idx != int'(iss_idx)) begin
      fail($sformatf("op %0d changed index %0d -> %0d", serial, r.idx, iss_idx));
    end

    // Nothing of a set that has been held for a while
    if (hold_run >= HOLD_SETTLE && SET_W'(r.line) == hold_seen_set)
      fail($sformatf("op %0d of held set %0h issued %0d cycles into the hold", serial,
                     hold_seen_set, hold_run));

    // Same-line order and one op of a line in flight
    if (line_list[r.line][0] != serial)
      fail($sformatf(
           "op %0d of line %0h issued before older op %0d", serial, r.line, line_list[r.line][0]));
    if (lines_in_flight.exists(r.line) && lines_in_flight[r.line] > 0)
      fail($sformatf("op %0d: line %0h already in flight", serial, r.line));

    // Host writes in sequence order
    if (r.hwr) begin
      foreach (host_live[h]) begin
        OpRec o = ops[host_live[h]];
        // A younger write may still leave in the two cycles after an older one is sent
        // back, and the commit stage then sends it back too
        if (o.hseq < r.hseq && o.state != M_FLIGHT && !(o.state == M_PARKED && o.park_cyc >= cyc - 2))
          fail($sformatf("host write %0d issued before %0d", r.hseq, o.hseq));
      end
    end

    // Response space
    for (int s = 0; s < NUM_SRCS; s++) begin
      if (iss_rsv[s] !== (s == r.src)) fail($sformatf("iss_rsv %b for source %0d", iss_rsv, r.src));
    end

    // One woken resource waiter per partition and resource, the oldest one
    if (r.state == M_PARKED && (r.reason == WAIT_MSHR_RES || r.reason == WAIT_WBB_RES)) begin
      foreach (ops[s]) begin
        OpRec o = ops[s];
        if (s != serial && o.part == r.part && o.woken_res && o.reason == r.reason && o.state == M_FLIGHT)
          fail($sformatf("two woken waiters in partition %0d", r.part));
        if (s != serial && o.part == r.part && o.state == M_PARKED && o.reason == r.reason &&
            o.adm_cyc < r.adm_cyc && o.park_cyc < r.park_cyc && credit_cap >= 32 &&
            !held_lately(o.line) && !line_blocked(o.line) && !(s inside {r.wake_passed}))
          fail($sformatf("waiter %0d woken ahead of older waiter %0d", serial, s));
      end
      r.woken_res = 1;
      res_stall[r.part][(r.reason == WAIT_MSHR_RES) ? 0 : 1] = 0;
      hold_stall[r.part][(r.reason == WAIT_MSHR_RES) ? 0 : 1] = 0;
    end else begin
      r.woken_res = 0;
    end

    r.way_woken = (r.state == M_PARKED && r.reason == WAIT_WAY);
    if (r.way_woken) way_woken_issues++;

    // One woken recall-room waiter at a time over all partitions, the oldest by admission
    // where every waiter can issue, and its issue marked for the commit stage
    if (iss_rcl_wake !== (r.state == M_PARKED && r.reason == WAIT_RCL_FULL))
      fail($sformatf("op %0d iss_rcl_wake %0b, parked on reason %0d", serial, iss_rcl_wake,
                     (r.state == M_PARKED) ? r.reason : -1));
    if (r.state == M_PARKED && r.reason == WAIT_RCL_FULL) begin
      foreach (ops[s]) begin
        OpRec o = ops[s];
        // By admission, not by record: an older op parked well before this wake-up with
        // space at its port goes first, whenever it met the full record
        if (check_rcl_adm && s != serial && o.state == M_PARKED && o.reason == WAIT_RCL_FULL &&
            o.adm_cyc < r.adm_cyc && o.park_cyc + 6 < cyc && has_space(o.src))
          fail($sformatf("recall-room waiter %0d woken ahead of waiter %0d admitted before it",
                         serial, s));
        if (s != serial && o.state == M_PARKED && o.reason == WAIT_RCL_FULL &&
            o.adm_cyc > r.adm_cyc && o.park_cyc < r.park_cyc)
          rcl_adm_reorder++;
        if (s != serial && o.woken_rcl && o.state == M_FLIGHT)
          fail($sformatf("recall-room waiters %0d and %0d woken together", s, serial));
        if (s != serial && o.state == M_PARKED && o.reason == WAIT_RCL_FULL && !o.hwr &&
            o.adm_cyc < r.adm_cyc && o.park_cyc < r.park_cyc && credit_cap >= 32 &&
            aux_pct == 0 && mnt_pct == 0)
          fail($sformatf("recall-room waiter %0d of partition %0d woken ahead of older waiter %0d of partition %0d",
                         serial, r.part, s, o.part));
      end
      r.woken_rcl = 1;
      rcl_woken_issues++;
      rcl_stall = 0;
      hold_stall_rcl = 0;
    end else begin
      r.woken_rcl = 0;
    end

    // Oldest ready first within the partition, where the model can tell
    if (check_oldest) begin
      foreach (ops[s]) begin
        OpRec o = ops[s];
        if (o.part == r.part && o.adm_cyc < r.adm_cyc && o.fresh && !o.hwr &&
            o.state == M_QUEUED && line_list[o.line][0] == s &&
            o.adm_cyc + 3 < cyc && o.pred_done_cyc + 4 < cyc && credit_ok_since[o.src] + 4 < cyc &&
            !(line_xop_until.exists(
                o.line
            ) && line_xop_until[o.line] + 4 >= cyc))
          fail($sformatf("op %0d issued ahead of older ready op %0d", serial, s));
      end
    end

    r.crowded = 0;
    r.cpl_crowded = 0;
    foreach (pipe[k]) begin
      if (SET_W'(pipe[k].line) == SET_W'(r.line)) begin
        r.crowded = 1;
        if (pipe[k].kind == 1) r.cpl_crowded = 1;
      end
    end

    r.state = M_FLIGHT;
    r.fresh = 0;
    lines_in_flight[r.line] = 1;
    issues_per_part[r.part]++;
    pipe_push(0, serial, int'(iss_idx), r.line);
  endtask

  task automatic check_issue_xop(int kind);
    longint line = longint'(iss_op[OP_LINE_LO+:LINE_W]);
    if (lines_in_flight.exists(line) && lines_in_flight[line] > 0)
      fail($sformatf("class %0d op of line %0h issued while the line is in flight", kind, line));
    if (iss_rsv !== '0) fail("iss_rsv raised for a completion or maintenance op");
    lines_in_flight[line] = 1;
    line_xop_until[line]  = cyc + 100000;
    if (kind == 2 && hold_run >= HOLD_SETTLE) begin
      foreach (ops[s]) begin
        if (ops[s].state == M_FLIGHT && SET_W'(ops[s].line) == hold_seen_set)
          fail($sformatf("maintenance op issued while op %0d of held set %0h is in flight", s,
                         hold_seen_set));
      end
    end
    if (kind == 2) begin
      if (mnt_last_issue >= 0 && cyc - mnt_last_issue < cfg_mnt_interval)
        fail($sformatf("maintenance %0d cycles after the last one", cyc - mnt_last_issue));
      mnt_last_issue = cyc;
    end
    pipe_push(kind, -1, int'(iss_idx), line);
  endtask

  task automatic pipe_push(int kind, int serial, int idx, longint line);
    pipe_t  e;
    longint due = cyc + 4 + urand(lat_spread + 1);
    if (due <= last_due) due = last_due + 1;
    last_due = due;
    e.kind = kind;
    e.serial = serial;
    e.idx = idx;
    e.line = line;
    e.due = due;
    pipe.push_back(e);
  endtask

  // ---------------------------------------------------------------------------
  // Monitor: everything seen in the cycle that ends at this edge

  bit aux_issue_due, mnt_issue_due;
  logic [OP_W-1:0] aux_op_taken, mnt_op_taken;

  always @(posedge clk) begin
    if (rst_n) begin
      monitor_cycle();
    end
  end

  task automatic monitor_cycle();
    // Credit rule: an issue in this cycle needs credit minus reservation of the last
    // cycle to be at least 2
    for (int s = 0; s < NUM_SRCS; s++) begin
      if (iss_rsv[s]) begin
        if (prev_credit[s] - (prev_rsv[s] ? 1 : 0) < 2)
          fail($sformatf("source %0d issued with credit %0d", s, prev_credit[s]));
      end
    end

    // Issue
    if (iss_valid) begin
      issue_count++;
      window_issues++;
      last_progress = cyc;
      case (iss_cls)
        CLS_QUEUE: check_issue_queue();
        CLS_AUX:   check_issue_xop(1);
        CLS_MAINT: check_issue_xop(2);
        default:   fail("bad issue class");
      endcase
    end else if (iss_rsv !== '0) begin
      fail("iss_rsv without an issue");
    end

    // Handshakes of completion and maintenance ops
    if (aux_ready && !aux_valid) fail("aux_ready without aux_valid");
    if (mnt_ready && !mnt_valid) fail("mnt_ready without mnt_valid");
    if (aux_issue_due && !(iss_valid && iss_cls == CLS_AUX && iss_op === aux_op_taken))
      fail("completion op taken but not issued the next cycle");
    if (mnt_issue_due && !(iss_valid && iss_cls == CLS_MAINT && iss_op === mnt_op_taken))
      fail("maintenance op taken but not issued the next cycle");
    aux_issue_due = aux_valid && aux_ready;
    mnt_issue_due = mnt_valid && mnt_ready;
    if (aux_issue_due) aux_op_taken = aux_op;
    if (mnt_issue_due) mnt_op_taken = mnt_op;

    // Occupancy counts
    check_counts();

    // Commit feedback driven in this cycle
    if (cmt_valid) model_commit();
    for (int p = 0; p < MAX_PARTS; p++) way_mask[p] = cfg_way_mask[p*NUM_WAYS+:NUM_WAYS];

    // Events driven in this cycle
    if (ev_rp_valid) model_replace(longint'(ev_rp_line));
    if (ev_ms_free_valid) model_event(WAIT_MSHR, longint'(ev_ms_free_idx));
    if (ev_ms_free_valid) model_event(WAIT_WAY, longint'(ev_ms_free_set));
    if (ev_ms_free_valid) way_frees++;
    if (ev_wb_done_valid) model_event(WAIT_WB, longint'(ev_wb_done_line));
    if (ev_rcl_done_valid) model_event(WAIT_RECALL, longint'(ev_rcl_done_line));
    if (ev_hseq_valid) model_event(WAIT_HSEQ, longint'(ev_hseq_next));
    model_mask_change();
    if (res_parked > 0) model_avail();
    model_rcl_room();
    model_res_stall();
    if (mnt_hold_valid) set_held_cyc[longint'(mnt_hold_set)] = cyc;
    if (u_dut.hnq_ah_valid_q) set_held_cyc[longint'(u_dut.hnq_ah_set_q)] = cyc;
    if (check_hold_wake) model_hold_wake();
    model_way_turn();
    if (check_cpl_pass) model_cpl_pass();
    model_res_wake();

    // Admission
    if (adm_valid) model_admit();

    stream_checks();

    // Credit bookkeeping for the next cycle's rule
    for (int s = 0; s < NUM_SRCS; s++) begin
      prev_credit[s] = int'(rsp_credit[s*RSP_CREDIT_W+:RSP_CREDIT_W]);
      if (prev_credit[s] < 3) credit_ok_since[s] = TEST_LIMIT;
      else if (credit_ok_since[s] == TEST_LIMIT) credit_ok_since[s] = cyc;
      if (iss_rsv[s] && !is_axi_src(s)) reserved[s]++;
    end
    prev_rsv = iss_rsv;
    if (mnt_hold_valid && hold_run > 0 && mnt_hold_set == hold_seen_set) hold_run++;
    else hold_run = mnt_hold_valid ? 1 : 0;
    hold_seen_set = mnt_hold_set;
    if (cyc - last_progress > WATCHDOG && ops.num() > 0)
      fail($sformatf("watchdog: no issue for %0d cycles with %0d ops live", WATCHDOG, ops.num()));
    cyc++;
    window_cycles++;
  endtask

  task automatic model_admit();
    OpRec r = new();
    r.op = adm_op;
    r.serial = int'(adm_op[OP_DATA_LO+:32]);
    r.line = longint'(adm_op[OP_LINE_LO+:LINE_W]);
    r.part = int'(adm_op[OP_PART_LO+:PART_W]);
    r.src = int'(adm_op[OP_SRC_LO+:SRC_W]);
    r.hwr = adm_op[OP_HWR];
    r.hseq = pending_hseq;
    r.state = M_QUEUED;
    r.idx = -1;
    r.adm_cyc = cyc;
    r.retried = 0;
    r.fresh = 1;
    r.wake_ok = 0;
    r.woken_res = 0;
    r.fetch = 0;
    r.ferr = 0;
    r.hreq = (r.op[OP_CODE_LO+:OPC_W] == OPC_HOST_RS) || (r.op[OP_CODE_LO+:OPC_W] == OPC_HOST_RU);
    r.ferr_before_rp = 0;
    r.rp_cyc = -100;
    r.pred_done_cyc = (line_last_done.exists(r.line)) ? line_last_done[r.line] : -100;
    ops[r.serial] = r;
    line_list[r.line].push_back(r.serial);
    if (r.hwr) host_live.push_back(r.serial);
    admitted++;
    adm_part_cnt[r.part]++;
  endtask

  int pending_hseq;

  // The pipeline commit driven in this cycle
  task automatic model_commit();
    pipe_t e;
    if (pipe.size() == 0) fail("commit with nothing in flight");
    e = pipe.pop_front();
    lines_in_flight[e.line] = 0;
    line_free_cyc[e.line] = cyc;
    if (e.kind != 0) begin
      line_xop_until[e.line] = cyc;
      return;
    end
    begin
      OpRec r = ops[e.serial];
      if (cmt_done) begin
        int q[$];
        r.state = M_DONE;
        q = line_list[r.line];
        if (q[0] != e.serial) fail($sformatf("op %0d committed ahead of its line", e.serial));
        void'(line_list[r.line].pop_front());
        line_last_done[r.line] = cyc;
        if (line_list[r.line].size() > 0) ops[line_list[r.line][0]].pred_done_cyc = cyc;
        done_part_cnt[r.part]++;
        if (r.hwr) begin
          if (host_live[0] != e.serial) fail("host write committed out of order");
          void'(host_live.pop_front());
        end
        if (r.woken_res && cmt_done) dr3_woken_success++;
        if (r.way_woken) way_pass(r);
        if (starve_src >= 0 && cyc >= starve_from + 100 && cyc < starve_to) begin
          if (r.src == starve_src) starved_done++;
          else others_done++;
        end
        ops.delete(e.serial);
        completed++;
        last_progress = cyc;
      end else begin
        // Send-backs for held ways in a row: the third issue at the latest is made under
        // the set hold, with nothing else of the set in flight
        if (cmt_way_held) begin
          r.held_run++;
          held_runs++;
          if (r.held_run > held_max_run) held_max_run = r.held_run;
          // A completion of the set ahead of the retry under the hold allows one more
          if (r.held_run > 2 && starve_src < 0 && mnt_pct == 0 && hwr_pct == 0 &&
              (aux_pct == 0 || !r.cpl_crowded))
            fail($sformatf("op %0d sent back for held ways %0d times in a row", e.serial, r.held_run));
          if (r.held_run > 2) held_cpl_extra++;
        end else begin
          r.held_run = 0;
        end
        r.state = M_PARKED;
        r.retried = 1;
        r.reason = int'(cmt_reason);
        r.mshr = int'(cmt_mshr);
        r.fetch = int'(cmt_fetch);
        r.park_cyc = cyc;
        r.wake_ok = (cmt_reason == WAIT_NONE);
        r.woken_res = 0;
        r.woken_rcl = 0;
        if (cmt_reason == WAIT_MSHR_RES || cmt_reason == WAIT_WBB_RES) res_parked++;
        if (cmt_reason == WAIT_WAY && r.way_woken) way_reparks++;
        if (cmt_reason == WAIT_WAY && way_pass_cyc.exists(r.line % NUM_SETS) &&
            way_pass_cyc[r.line%NUM_SETS] >= cyc - 1)
          r.wake_ok = 1;
        if (cmt_reason != WAIT_WAY && r.way_woken) way_pass(r);
        // A mask change may have taken the passed way out of the mask, so the pass goes on
        if (cmt_reason == WAIT_WAY && r.way_woken && random_masks) way_pass(r);
        if (cmt_reason == WAIT_WAY) begin
          int n = 0;
          foreach (ops[s]) if (ops[s].state == M_PARKED && ops[s].reason == WAIT_WAY) n++;
          if (n > way_parked_max) way_parked_max = n;
        end
        wait_seen[cmt_reason]++;
      end
    end
  endtask

  // An event seen in this cycle wakes the ops parked on it, including one sent back now
  task automatic model_event(int kind, longint key);
    foreach (ops[s]) begin
      OpRec r = ops[s];
      if (r.state == M_PARKED && r.reason == kind && !r.wake_ok) begin
        case (kind)
          WAIT_MSHR:
          if (r.mshr == key) begin
            r.wake_ok = 1;
            // A failed half that the op fetched itself marks its next issue
            r.ferr |= 2'(int'(ev_ms_free_err) & r.fetch);
          end
          WAIT_WB: if (r.line == key) r.wake_ok = 1;
          // A recall event wakes every recall waiter of its directory set
          WAIT_RECALL: if (r.line[DIR_SET_W-1:0] == key[DIR_SET_W-1:0]) r.wake_ok = 1;
          WAIT_HSEQ: if ((r.hseq % 256) == key) r.wake_ok = 1;
          // Only a free of a way that the op's partition may allocate in
          WAIT_WAY:
          if ((r.line % NUM_SETS) == key && way_mask[r.part][ev_ms_free_way]) r.wake_ok = 1;
          default: ;
        endcase
        if (r.wake_ok && cyc - r.park_cyc < 4) ev_offset_hits[cyc-r.park_cyc]++;
      end
    end
  endtask

  // A way-mask change wakes every way waiter of its partition
  logic [NUM_WAYS-1:0] way_mask[MAX_PARTS];
  logic [NUM_WAYS-1:0] way_mask_prev[MAX_PARTS];
  int ferr_issues;
  int ferr_cleared;

  // A replacement of a line clears the marks of its host requests
  task automatic model_replace(longint line);
    foreach (ops[s]) begin
      OpRec r = ops[s];
      if (r.hreq && r.line == line) begin
        r.ferr_before_rp = r.ferr;
        r.rp_cyc = cyc;
        r.ferr = 0;
      end
    end
  endtask
  int decoys_sent;
  int mask_changes;
  task automatic model_mask_change();
    for (int p = 0; p < MAX_PARTS; p++) begin
      way_mask[p] = cfg_way_mask[p*NUM_WAYS+:NUM_WAYS];
      if (way_mask[p] != way_mask_prev[p]) begin
        foreach (ops[s]) begin
          OpRec r = ops[s];
          if (r.state == M_PARKED && r.reason == WAIT_WAY && r.part == p) r.wake_ok = 1;
        end
      end
      way_mask_prev[p] = way_mask[p];
    end
  endtask

  function automatic logic [NUM_WAYS-1:0] random_mask();
    logic [NUM_WAYS-1:0] m;
    do m = NUM_WAYS'($urandom) & NUM_WAYS'($urandom); while (m == '0);
    return m;
  endfunction

  // A random way of the mask, or any way when it has none
  function automatic int way_in(logic [NUM_WAYS-1:0] m);
    int w;
    if (m == '0) return urand(NUM_WAYS);
    do w = urand(NUM_WAYS); while (!m[w]);
    return w;
  endfunction

  // Recall room is a level: every recall-room waiter may go once room has been seen. A
  // waiter parked with room seen for a long time and no woken waiter issued means a lost
  // wake-up.
  int rcl_woken_issues;
  longint rcl_stall;
  task automatic model_rcl_room();
    bit waiting = 0;
    foreach (ops[s]) begin
      OpRec r = ops[s];
      if (r.state == M_PARKED && r.reason == WAIT_RCL_FULL) begin
        if (has_space(r.src)) waiting = 1;
        if (rcl_room) r.wake_ok = 1;
      end
    end
    if (waiting && rcl_room) rcl_stall++;
    else rcl_stall = 0;
    if (rcl_stall > 400) fail("recall-room waiters parked for 400 cycles with room");
  endtask

  // A waiter of a port without response space cannot take a wake-up, so it is left out
  // of the stall counts
  function automatic bit has_space(int s);
    return is_axi_src(s) || prev_credit[s] >= 3;
  endfunction

  // The same for the resource waiters of each partition: one of them with response space
  // parked for 400 cycles while its resource is free, with no woken waiter issued, means
  // the wake-up is stuck
  longint res_stall[MAX_PARTS][2];
  task automatic model_res_stall();
    for (int p = 0; p < MAX_PARTS; p++) begin
      for (int k = 0; k < 2; k++) begin
        bit waiting = 0;
        bit avail = (k == 0) ? ms_part_avail[p] : wb_part_avail[p];
        foreach (ops[s]) begin
          OpRec r = ops[s];
          if (r.state == M_PARKED && r.part == p && has_space(r.src) &&
              r.reason == ((k == 0) ? WAIT_MSHR_RES : WAIT_WBB_RES))
            waiting = 1;
        end
        if (waiting && avail) res_stall[p][k]++;
        else res_stall[p][k] = 0;
        if (res_stall[p][k] > 400)
          fail($sformatf("partition %0d resource %0d waiters parked for 400 cycles while free", p, k));
      end
    end
  endtask

  // Waiters outside held sets must not wait for a hold: one that can issue, parked while
  // its resource is free, sees a woken waiter of its kind issue within HOLD_WAKE_LIMIT
  // cycles, whatever the waiters of held sets do
  localparam int HOLD_WAKE_LIMIT = 40;
  int hold_stall[MAX_PARTS][2];
  int hold_stall_rcl;
  int hold_contended;
  int hold_gives;
  int held_cpl_extra;
  int rcl_adm_reorder;

  function automatic bit set_held(longint line);
    return (mnt_hold_valid && SET_W'(line) == mnt_hold_set) ||
        (u_dut.hnq_ah_valid_q && SET_W'(line) == u_dut.hnq_ah_set_q);
  endfunction

  // Held now or in the last few cycles, when a wake-up being issued now was decided
  longint set_held_cyc[longint];
  function automatic bit held_lately(longint line);
    longint set = longint'(SET_W'(line));
    return set_held_cyc.exists(set) && set_held_cyc[set] + 6 >= cyc;
  endfunction

  function automatic bit line_blocked(longint line);
    return (lines_in_flight.exists(line) && lines_in_flight[line] > 0) ||
        (line_xop_until.exists(line) && line_xop_until[line] + 4 >= cyc);
  endfunction

  // Older waiters that could not issue when a resource waiter was woken. The wake-up may
  // wait many cycles for its partition's issue slot, so the older waiters are judged at the
  // wake-up and not at the issue.
  task automatic model_res_wake();
    for (int k = 0; k < DEPTH; k++) begin
      if (u_dut.hnq_vld_q[k] && (u_dut.hnq_ms_wake_oh[k] || u_dut.hnq_wb_wake_oh[k])) begin
        foreach (ops[s]) begin
          OpRec r = ops[s];
          if (r.state == M_PARKED && r.idx == int'(u_dut.hnq_id_q[k])) begin
            r.wake_passed.delete();
            foreach (ops[t]) begin
              if (t != s && ops[t].state == M_PARKED && ops[t].part == r.part &&
                  ops[t].reason == r.reason &&
                  (held_lately(ops[t].line) || line_blocked(ops[t].line)))
                r.wake_passed.push_back(t);
            end
          end
        end
      end
    end
  endtask

  // A wake-up held by a waiter outside the held sets is not stuck behind a hold, even when
  // that waiter waits long for its partition's issue slot behind older ready entries
  function automatic bit woken_outside_hold(int part, int reason);
    for (int k = 0; k < DEPTH; k++) begin
      bit woken = (reason == WAIT_MSHR_RES) ? u_dut.pos_woken_ms[k] :
          (reason == WAIT_WBB_RES) ? u_dut.pos_woken_wb[k] : u_dut.pos_woken_rcl[k];
      if (woken && (part < 0 || int'(u_dut.hnq_part_q[k]) == part) &&
          !set_held(longint'(u_dut.hnq_line_q[k*LINE_W+:LINE_W])))
        return 1;
    end
    return 0;
  endfunction

  task automatic model_hold_wake();
    bit free_rcl = 0;
    bit held_rcl = 0;
    for (int p = 0; p < MAX_PARTS; p++) begin
      for (int k = 0; k < 2; k++) begin
        int reason = (k == 0) ? WAIT_MSHR_RES : WAIT_WBB_RES;
        bit avail = (k == 0) ? ms_part_avail[p] : wb_part_avail[p];
        bit free_waiter = 0;
        bit held_waiter = 0;
        foreach (ops[s]) begin
          OpRec r = ops[s];
          if (r.state == M_PARKED && r.part == p && r.reason == reason && has_space(r.src)) begin
            if (set_held(r.line)) held_waiter = 1;
            else if (!line_blocked(r.line)) free_waiter = 1;
          end
        end
        if (free_waiter && held_waiter && avail) hold_contended++;
        if (free_waiter && avail && !woken_outside_hold(p, reason)) hold_stall[p][k]++;
        else hold_stall[p][k] = 0;
        if (hold_stall[p][k] > HOLD_WAKE_LIMIT)
          fail($sformatf("partition %0d resource %0d: a waiter outside held sets not woken for %0d cycles",
                         p, k, HOLD_WAKE_LIMIT));
      end
    end
    foreach (ops[s]) begin
      OpRec r = ops[s];
      if (r.state == M_PARKED && r.reason == WAIT_RCL_FULL && has_space(r.src)) begin
        if (set_held(r.line)) held_rcl = 1;
        else if (!line_blocked(r.line)) free_rcl = 1;
      end
    end
    if (free_rcl && held_rcl && rcl_room) hold_contended++;
    if (free_rcl && rcl_room && !woken_outside_hold(-1, WAIT_RCL_FULL)) hold_stall_rcl++;
    else hold_stall_rcl = 0;
    if (hold_stall_rcl > HOLD_WAKE_LIMIT)
      fail($sformatf("a recall-room waiter outside held sets not woken for %0d cycles",
                     HOLD_WAKE_LIMIT));
    // Wake-ups given back because the waiter's set is held
    for (int k = 0; k < DEPTH; k++) begin
      if ((u_dut.hnq_lose_ms[k] || u_dut.hnq_lose_wb[k] || u_dut.hnq_lose_rcl[k]) &&
          (u_dut.pos_ah_block[k] || (|u_dut.hnq_blk_q[k])))
        hold_gives++;
    end
  endtask

  // Woken way waiters that cannot issue give their ways back one a cycle in turn, so none
  // gives back twice while another stays woken and unable to issue. The give-backs and the
  // waiters come from the queue, and the ops are followed by serial.
  int way_turn_gives;
  int way_turn_crowded;
  longint way_turn_longest;
  task automatic model_way_turn();
    int by_idx[int];
    int stuck[$];
    int giver = -1;
    int held_stuck[longint];
    bit crowded = 0;
    foreach (ops[s]) if (ops[s].idx >= 0) by_idx[ops[s].idx] = s;
    for (int k = 0; k < DEPTH; k++) begin
      int id = int'(u_dut.hnq_id_q[k]);
      if (!u_dut.hnq_vld_q[k] || !by_idx.exists(id)) continue;
      if (u_dut.pos_woken_way[k] && !u_dut.pos_ready[k]) stuck.push_back(by_idx[id]);
      if (u_dut.hnq_lose_way_oh[k]) giver = by_idx[id];
    end
    if (giver >= 0) way_turn_gives++;
    foreach (ops[s]) if (!(s inside {stuck})) ops[s].way_stuck = 0;
    foreach (stuck[i]) begin
      OpRec r = ops[stuck[i]];
      if (!r.way_stuck) begin
        r.way_stuck = 1;
        r.way_stuck_cyc = cyc;
        r.way_gave.delete();
      end
      if (cyc - r.way_stuck_cyc + 1 > way_turn_longest) way_turn_longest = cyc - r.way_stuck_cyc + 1;
      if (giver >= 0 && r.way_gave.exists(giver))
        fail($sformatf("woken way waiter %0d passed over by op %0d giving its way back twice",
                       stuck[i], giver));
      if (giver >= 0) r.way_gave[giver] = 1;
      if (set_held(r.line)) begin
        longint set = longint'(SET_W'(r.line));
        held_stuck[set] = held_stuck.exists(set) ? held_stuck[set] + 1 : 1;
        if (held_stuck[set] >= 3) crowded = 1;
      end
    end
    if (crowded) way_turn_crowded++;
  endtask

  // A completion whose line is idle is taken within CPL_WAIT_LIMIT cycles, also while an
  // allocation holds its set
  localparam int CPL_WAIT_LIMIT = 6;
  int cpl_wait_run;
  int cpl_in_hold;
  longint line_free_cyc[longint];
  task automatic model_cpl_pass();
    longint line = longint'(aux_op[OP_LINE_LO+:LINE_W]);
    bit busy = (lines_in_flight.exists(line) && lines_in_flight[line] > 0) ||
        (line_free_cyc.exists(line) && line_free_cyc[line] + 3 >= cyc);
    if (aux_valid && !aux_ready && !busy) cpl_wait_run++;
    else cpl_wait_run = 0;
    if (cpl_wait_run > CPL_WAIT_LIMIT)
      fail($sformatf("completion of line %0h not taken for %0d cycles with its line idle", line,
                     CPL_WAIT_LIMIT));
    if (iss_valid && iss_cls == CLS_AUX && u_dut.hnq_ah_valid_q &&
        iss_op[OP_LINE_LO+:SET_W] == u_dut.hnq_ah_set_q)
      cpl_in_hold++;
  endtask

  // A free wakes one way waiter, and a woken waiter that parks on WAIT_WAY again ends the
  // wake-up, so such re-parks never outnumber the frees
  int way_frees;
  int way_woken_issues;
  int way_reparks;
  int way_parked_max;

  // A woken way waiter that leaves without parking on WAIT_WAY again passes its way on. The
  // queue applies the pass a cycle after the commit, so it also reaches a waiter sent back
  // in the next cycle.
  longint way_pass_cyc[longint];
  task automatic way_pass(OpRec w);
    way_pass_cyc[w.line % NUM_SETS] = cyc;
    foreach (ops[s]) begin
      OpRec r = ops[s];
      if (r.state == M_PARKED && r.reason == WAIT_WAY && (r.line % NUM_SETS) == (w.line % NUM_SETS))
        r.wake_ok = 1;
    end
  endtask

  int res_parked;
  task automatic model_avail();
    foreach (ops[s]) begin
      OpRec r = ops[s];
      if (r.state == M_PARKED && !r.wake_ok) begin
        if ((ms_part_avail[r.part] && r.reason == WAIT_MSHR_RES) ||
            (wb_part_avail[r.part] && r.reason == WAIT_WBB_RES)) begin
          r.wake_ok = 1;
          res_parked--;
        end
      end
    end
  endtask

  // Admissions are counted from the next cycle and done commits from two cycles after
  // their cmt_valid
  int adm_part_cnt  [MAX_PARTS];
  int done_part_cnt [MAX_PARTS];
  int done_part_prev[MAX_PARTS];
  task automatic check_counts();
    int total = 0;
    for (int p = 0; p < MAX_PARTS; p++) begin
      // Recall waiters in the pool are not counted against the partition
      int want = adm_part_cnt[p] - done_part_prev[p];
      int pooled = int'(u_dut.u_count.hnq_pool_part_q[p]);
      if (pooled > ((8 + 4 * p) / 4 > 1 ? (8 + 4 * p) / 4 : 1))
        fail($sformatf("partition %0d holds %0d pool entries, above its share", p, pooled));
      if (int'(hnq_occ[p*HNQ_CNT_W+:HNQ_CNT_W]) + pooled != want)
        fail($sformatf("hnq_occ[%0d] %0d plus pool %0d, model %0d", p,
                       hnq_occ[p*HNQ_CNT_W+:HNQ_CNT_W], pooled, want));
      total += want;
      done_part_prev[p] = done_part_cnt[p];
    end
    if (int'(hnq_free) != DEPTH - total)
      fail($sformatf("hnq_free %0d, model %0d", hnq_free, DEPTH - total));
  endtask

  // ---------------------------------------------------------------------------
  // Driver: inputs of the current cycle, set at the falling edge

  longint ev_cycle;

  task automatic drive_cycle();
    longint t = cyc;  // the cycle being driven
    // Defaults
    adm_valid <= 1'b0;
    cmt_valid <= 1'b0;
    cmt_done <= 1'b0;
    cmt_reason <= WAIT_NONE;
    cmt_cls <= CLS_QUEUE;
    cmt_idx <= '0;
    cmt_mshr <= '0;
    cmt_fetch <= 2'b00;
    cmt_way_held <= 1'b0;
    ev_ms_free_valid <= 1'b0;
    ev_ms_free_err <= 2'b00;
    ev_rp_valid <= 1'b0;
    ev_wb_done_valid <= 1'b0;
    ev_rcl_done_valid <= 1'b0;
    ev_hseq_valid <= 1'b0;

    drive_commit(t);
    drive_events(t);
    drive_admit(t);
    drive_aux_mnt(t);
    drive_hold(t);
    drive_avail(t);
    drive_credit(t);
  endtask

  // Commit of the oldest op in the pipeline when it is due
  task automatic drive_commit(longint t);
    pipe_t e;
    if (pipe.size() == 0 || pipe[0].due > t) return;
    e = pipe[0];
    cmt_valid <= 1'b1;
    cmt_idx   <= e.idx[HNQ_W-1:0];
    if (e.kind != 0) begin
      cmt_cls  <= (e.kind == 1) ? CLS_AUX : CLS_MAINT;
      cmt_done <= 1'b1;
      return;
    end
    begin
      OpRec r = ops[e.serial];
      int   pick;
      int   total;
      cmt_cls <= CLS_QUEUE;
      if (r.hwr && r.hseq != hseq_expected) begin
        cmt_reason <= WAIT_HSEQ;
        return;
      end
      if (check_b2b && r.hseq == 0 && !r.retried) begin
        // Hold the first host write long enough for the rest to pile up
        mshr_busy_until[0] = 1;
        ev_ms_sched.push_back((t + 600) * 256);
        cmt_reason <= WAIT_MSHR;
        cmt_mshr   <= '0;
        return;
      end
      if (r.crowded && chance(held_pct)) begin
        cmt_reason   <= WAIT_NONE;
        cmt_way_held <= 1'b1;
        release_credit(r.src);
        return;
      end
      total = w_done + w_none + w_mshr + w_wb + w_rcl + w_msres + w_wbres + w_way + w_rclf;
      pick  = urand(total);
      // A resource waiter that was woken mostly succeeds, sometimes without the resource
      if (r.retried && (r.reason == WAIT_MSHR_RES || r.reason == WAIT_WBB_RES) && chance(70))
        pick = 0;
      // A woken recall-room waiter needs its recall again
      if (r.retried && r.reason == WAIT_RCL_FULL && chance(80))
        pick = w_done + w_none + w_mshr + w_wb + w_rcl + w_way;
      if (pick < w_done) begin
        commit_done(r, t);
        return;
      end
      pick -= w_done;
      if (pick < w_none) begin
        cmt_reason <= WAIT_NONE;
        release_credit(r.src);
        return;
      end
      pick -= w_none;
      if (pick < w_mshr) begin
        int m = urand(16);
        if (!mshr_busy_until.exists(m)) begin
          mshr_busy_until[m] = 1;
          schedule_ms_free(m, t);
        end
        cmt_reason <= WAIT_MSHR;
        cmt_mshr   <= m[MSHR_W-1:0];
        if (chance(fetch_pct)) cmt_fetch <= 2'(1 + urand(3));
        release_credit(r.src);
        return;
      end
      pick -= w_mshr;
      if (pick < w_wb) begin
        if (!wb_busy.exists(r.line)) begin
          wb_busy[r.line] = 1;
          ev_wb_sched_cyc.push_back(t + event_delay());
          ev_wb_sched_line.push_back(r.line);
        end
        cmt_reason <= WAIT_WB;
        release_credit(r.src);
        return;
      end
      pick -= w_wb;
      if (pick < w_rcl) begin
        if (!rcl_busy.exists(r.line)) begin
          rcl_busy[r.line] = 1;
          ev_rcl_sched_cyc.push_back(t + event_delay());
          ev_rcl_sched_line.push_back(r.line);
        end
        cmt_reason <= WAIT_RECALL;
        release_credit(r.src);
        return;
      end
      pick -= w_rcl;
      if (pick < w_way) begin
        // An idle MSHR above the ones used for WAIT_MSHR frees with the op's set
        int m = -1;
        bit pending = 0;
        for (int k = 16; k < 32; k++) if (mshr_busy_until.exists(k)) pending = 1;
        for (int k = 16; k < 32 && m < 0; k++) if (!mshr_busy_until.exists(k)) m = k;
        if (one_set && pending) begin
          // The set's one pending free will wake a waiter
          cmt_reason <= WAIT_WAY;
        end else if (m >= 0) begin
          mshr_busy_until[m] = 1;
          free_set[m] = r.line % NUM_SETS;
          free_way[m] = way_in(way_mask[r.part]);
          schedule_ms_free(m, t);
          cmt_reason <= WAIT_WAY;
        end else begin
          cmt_reason <= WAIT_NONE;
        end
        release_credit(r.src);
        return;
      end
      pick -= w_way;
      if (pick < w_rclf) begin
        // Needs a new recall: parks without room, and a retry with room takes it
        if (!rcl_room) begin
          cmt_reason <= WAIT_RCL_FULL;
          release_credit(r.src);
        end else begin
          commit_done(r, t);
          if (rcl_mode != 0 && chance(30)) rcl_low_until = t + 5 + urand(40);
        end
        return;
      end
      pick -= w_rclf;
      if (pick < w_msres) begin
        if (ms_part_avail[r.part]) begin
          // The miss takes the partition's last MSHR
          commit_done(r, t);
          if (avail_mode != 0 && chance(40)) ms_low_until[r.part] = t + 5 + urand(60);
          return;
        end
        cmt_reason <= WAIT_MSHR_RES;
        release_credit(r.src);
        return;
      end
      if (wb_part_avail[r.part]) begin
        commit_done(r, t);
        if (avail_mode != 0 && chance(40)) wb_low_until[r.part] = t + 5 + urand(60);
        return;
      end
      cmt_reason <= WAIT_WBB_RES;
      release_credit(r.src);
    end
  endtask

  task automatic commit_done(OpRec r, longint t);
    cmt_done <= 1'b1;
    if (!is_axi_src(r.src)) pend_rsp[r.src]++;
    if (r.hwr) begin
      hseq_expected++;
      ev_hseq_valid <= 1'b1;
      ev_hseq_next  <= hseq_expected[HSEQ_W-1:0];
    end
  endtask

  task automatic release_credit(int s);
    if (!is_axi_src(s)) reserved[s]--;
  endtask

  function automatic longint event_delay();
    if (chance(ev_near_pct)) return longint'(urand(4));
    return longint'(4 + urand(40));
  endfunction

  task automatic schedule_ms_free(int m, longint t);
    ev_ms_sched.push_back((t + event_delay()) * 256 + m);
  endtask

  // At most one event of each kind per cycle, the earliest due
  task automatic drive_events(longint t);
    int best;
    best = -1;
    foreach (ev_ms_sched[k]) begin
      if (ev_ms_sched[k] / 256 <= t && (best < 0 || ev_ms_sched[k] < ev_ms_sched[best])) best = k;
    end
    if (best >= 0) begin
      int m = int'(ev_ms_sched[best] % 256);
      ev_ms_sched.delete(best);
      ev_ms_free_valid <= 1'b1;
      ev_ms_free_idx   <= m[MSHR_W-1:0];
      ev_ms_free_set   <= free_set.exists(m) ? SET_W'(free_set[m]) : SET_W'(urand(NUM_SETS));
      ev_ms_free_way   <= free_way.exists(m) ? WAY_W'(free_way[m]) : WAY_W'(urand(NUM_WAYS));
      if (chance(err_pct)) ev_ms_free_err <= 2'(1 + urand(3));
      free_set.delete(m);
      free_way.delete(m);
      mshr_busy_until.delete(m);
    end else if (chance(decoy_pct)) begin
      // A free of an MSHR that no op waits on, in the set of a way waiter, mostly of a
      // way that the waiter's partition cannot allocate in
      int picks[$];
      foreach (ops[s]) if (ops[s].state == M_PARKED && ops[s].reason == WAIT_WAY) picks.push_back(s);
      if (check_way_turn && mnt_hold_valid) begin
        ev_ms_free_valid <= 1'b1;
        ev_ms_free_idx   <= MSHR_W'(64 + urand(64));
        ev_ms_free_set   <= mnt_hold_set;
        ev_ms_free_way   <= WAY_W'(urand(NUM_WAYS));
        decoys_sent++;
      end else if (picks.size() > 0) begin
        OpRec r = ops[picks[urand(picks.size())]];
        logic [NUM_WAYS-1:0] m = way_mask[r.part];
        ev_ms_free_valid <= 1'b1;
        ev_ms_free_idx   <= MSHR_W'(64 + urand(64));
        ev_ms_free_set   <= SET_W'(r.line % NUM_SETS);
        ev_ms_free_way   <= WAY_W'((chance(80) && m != '1) ? way_in(~m) : urand(NUM_WAYS));
        decoys_sent++;
      end
    end
    // Replacement of a line, mostly one that a host request with a failed fetch waits on
    if (chance(rp_pct)) begin
      int picks[$];
      foreach (ops[s]) if (ops[s].hreq && ops[s].ferr != 0) picks.push_back(s);
      ev_rp_valid <= 1'b1;
      ev_rp_line <= (picks.size() > 0 && chance(70)) ? LINE_W'(ops[picks[urand(picks.size())]].line) :
          LINE_W'(line_pool[urand(n_lines)]);
    end
    if (random_masks && urand(1000) < mask_chg_pm) begin
      int p = urand(n_parts_used);
      cfg_way_mask[p*NUM_WAYS+:NUM_WAYS] <= random_mask();
      mask_changes++;
    end
    best = -1;
    foreach (ev_wb_sched_cyc[k]) begin
      if (ev_wb_sched_cyc[k] <= t && best < 0) best = k;
    end
    if (best >= 0) begin
      ev_wb_done_valid <= 1'b1;
      ev_wb_done_line  <= ev_wb_sched_line[best][LINE_W-1:0];
      wb_busy.delete(ev_wb_sched_line[best]);
      ev_wb_sched_cyc.delete(best);
      ev_wb_sched_line.delete(best);
    end
    best = -1;
    foreach (ev_rcl_sched_cyc[k]) begin
      if (ev_rcl_sched_cyc[k] <= t && best < 0) best = k;
    end
    if (best >= 0) begin
      ev_rcl_done_valid <= 1'b1;
      ev_rcl_done_line  <= ev_rcl_sched_line[best][LINE_W-1:0];
      rcl_busy.delete(ev_rcl_sched_line[best]);
      ev_rcl_sched_cyc.delete(best);
      ev_rcl_sched_line.delete(best);
    end
  endtask

  function automatic int src_live(int src);
    int n = 0;
    foreach (ops[s]) if (ops[s].src == src) n++;
    return n;
  endfunction

  // Admission, as the ingress would: only into a free entry
  int part_live[MAX_PARTS];
  task automatic drive_admit(longint t);
    int part, src, code, serial;
    bit hwr;
    longint line;
    if (admitted >= n_ops) return;
    if (int'(hnq_free) < 1) return;
    if (!force_adm && !chance(adm_pct)) return;
    if (force_adm) first_serial = next_serial;
    force_adm = 0;
    if (check_share || check_rate) begin
      // Keep every partition backlogged: fill the emptiest one
      int best = 0;
      for (int p = 0; p < MAX_PARTS; p++) part_live[p] = 0;
      foreach (ops[s]) part_live[ops[s].part]++;
      for (int p = 1; p < n_parts_used; p++) if (part_live[p] < part_live[best]) best = p;
      part = best;
    end else begin
      part = urand(n_parts_used);
    end
    hwr = chance(hwr_pct);
    if (hwr) begin
      src  = SRC_HIO;
      code = OPC_WRITE;
    end else begin
      src = (starve_src >= 0 && chance(30)) ? starve_src : urand(NUM_SRCS - 1);
      // A port holds a bounded number of requests outstanding
      if (src == starve_src && src_live(src) >= 16) src = (src + 1) % (NUM_SRCS - 1);
      code = urand(3);
      if (chance(hreq_pct)) code = chance(50) ? OPC_HOST_RS : OPC_HOST_RU;
    end
    // A stalled port works on lines of its own
    if (check_rate || check_share || check_b2b || check_bypass) begin
      line = longint'(next_serial) * 7 + 1;
    end else if (starve_src >= 0 && src == starve_src) begin
      line = line_pool[urand(20)];
    end else if (starve_src >= 0) begin
      line = line_pool[20+urand(n_lines-20)];
    end else begin
      line = line_pool[urand(n_lines)];
    end
    serial = next_serial++;
    pending_hseq = hwr ? hseq_admit : 0;
    adm_valid <= 1'b1;
    adm_op <= random_op(serial, line, part, src, hwr, pending_hseq, code);
    if (hwr) hseq_admit++;
  endtask

  // Completion and maintenance requests, held until taken
  longint aux_serial;
  task automatic drive_aux_mnt(longint t);
    if (aux_issue_due) aux_valid <= 1'b0;
    if (mnt_issue_due) mnt_valid <= 1'b0;
    if ((!aux_valid || aux_issue_due) && admitted < n_ops && chance(aux_pct)) begin
      aux_valid <= 1'b1;
      aux_op <= random_op(-1, line_pool[urand(n_lines)], 0, SRC_REPAIR, 0, 0, OPC_REPAIR);
    end
    if ((!mnt_valid || mnt_issue_due) && admitted < n_ops && chance(mnt_pct)) begin
      mnt_valid <= 1'b1;
      mnt_op <= random_op(-2, line_pool[urand(n_lines)], 0, SRC_REPAIR, 0, 0, OPC_MAINT);
    end
  endtask

  // Set hold of the maintenance engine, low for at least a cycle between two holds
  longint hold_until;
  task automatic drive_hold(longint t);
    if (mnt_hold_valid && t >= hold_until) begin
      mnt_hold_valid <= 1'b0;
    end else if (!mnt_hold_valid && admitted < n_ops && chance(hold_pct)) begin
      logic [SET_W-1:0] set = SET_W'(line_pool[urand(n_lines)]);
      // Aim some holds at the set of a waiter that has just been woken
      if (check_hold_wake && chance(70)) begin
        for (int k = 0; k < DEPTH; k++) begin
          if (u_dut.pos_woken_ms[k] || u_dut.pos_woken_wb[k] || u_dut.pos_woken_rcl[k])
            set = u_dut.hnq_line_q[k*LINE_W+:SET_W];
        end
      end
      // Or at the set of a way waiter
      if (check_way_turn && chance(80)) begin
        foreach (ops[s]) begin
          if (ops[s].state == M_PARKED && ops[s].reason == WAIT_WAY) set = SET_W'(ops[s].line);
        end
      end
      mnt_hold_valid <= 1'b1;
      mnt_hold_set <= set;
      hold_until = t + 20 + urand(check_hold_wake ? 40 : 300);
      if (check_way_turn) hold_until = t + 100 + urand(200);
      // The engine offers the step of the held set with the hold
      if (!mnt_valid || mnt_issue_due) begin
        mnt_valid <= 1'b1;
        mnt_op <= random_op(-2, longint'(set), 0, SRC_REPAIR, 0, 0, OPC_MAINT);
      end
    end
  endtask

  // Resource availability per partition
  longint ms_low_until[MAX_PARTS];
  longint wb_low_until[MAX_PARTS];
  task automatic drive_avail(longint t);
    logic [MAX_PARTS-1:0] ms, wb;
    for (int p = 0; p < MAX_PARTS; p++) begin
      bit draining = admitted >= n_ops;
      case (avail_mode)
        0: begin
          ms[p] = 1'b1;
          wb[p] = 1'b1;
        end
        1: begin
          ms[p] = draining || (t >= ms_low_until[p]);
          wb[p] = draining || (t >= wb_low_until[p]);
          if (!draining && chance(1)) ms_low_until[p] = t + urand(30);
          if (!draining && chance(1)) wb_low_until[p] = t + urand(30);
        end
        default: begin
          // Long phases at zero with waiters piling up, then back
          ms[p] = draining || (((t / 700) % 2) == 1 && t >= ms_low_until[p]);
          wb[p] = draining || (((t / 500) % 2) == 1 && t >= wb_low_until[p]);
        end
      endcase
    end
    ms_part_avail <= ms;
    wb_part_avail <= wb;
    case (rcl_mode)
      0: rcl_room <= 1'b1;
      1: begin
        rcl_room <= (admitted >= n_ops) || (t >= rcl_low_until);
        if (admitted < n_ops && chance(1)) rcl_low_until = t + urand(40);
      end
      default: rcl_room <= (admitted >= n_ops) || (((t / 600) % 2) == 1 && t >= rcl_low_until);
    endcase
  endtask

  longint rcl_low_until;

  // Ports drain their responses, and the MSHR file takes credit now and then
  task automatic drive_credit(longint t);
    logic [NUM_SRCS*RSP_CREDIT_W-1:0] credit;
    for (int s = 0; s < NUM_PORTS; s++) begin
      bit stalled = (s == starve_src) && t >= starve_from && t < starve_to && admitted < n_ops;
      if (pend_rsp[s] > 0 && !stalled && chance(drain_pct)) begin
        pend_rsp[s]--;
        reserved[s]--;
      end
      if (chance(msrsv_pct) && (cap[s] - reserved[s]) - (iss_rsv[s] ? 1 : 0) >= 1 && !stalled) begin
        reserved[s]++;
        pend_rsp[s]++;
      end
    end
    for (int s = 0; s < NUM_SRCS; s++) begin
      credit[s*RSP_CREDIT_W+:RSP_CREDIT_W] = RSP_CREDIT_W'(credit_of(s));
      if (credit_of(s) < 0) fail($sformatf("source %0d credit below zero", s));
      if (t < hold_credit_until && !is_axi_src(s)) credit[s*RSP_CREDIT_W+:RSP_CREDIT_W] = '0;
    end
    rsp_credit <= credit;
  endtask

  always @(negedge clk) begin
    if (rst_n) drive_cycle();
  end

  // ---------------------------------------------------------------------------
  // Test-specific checks on the issue stream

  longint last_adm_cyc;
  int bypass_checked;
  longint b2b_runs, b2b_gaps;
  bit b2b_on;
  longint prev_iss_cyc;
  task automatic stream_checks();
    begin
      // The first chunk after a reset goes straight through the empty queue
      if (first_serial >= 0 && adm_valid && int'(adm_op[OP_DATA_LO+:32]) == first_serial)
        first_adm_cyc = cyc;
      else if (first_serial >= 0 && cyc == first_adm_cyc + 1) begin
        if (!(iss_valid && iss_cls == CLS_QUEUE && int'(iss_op[OP_DATA_LO+:32]) == first_serial))
          fail("first chunk after reset not issued the next cycle");
        $display("first chunk after reset issued at cycle %0d", cyc);
        first_serial = -1;
      end
      // An idle queue issues a chunk the cycle after its admission
      if (check_bypass && iss_valid && iss_cls == CLS_QUEUE) begin
        if (cyc != last_adm_cyc + 1 && !iss_retry)
          fail($sformatf("bypass: issue %0d cycles after admission", cyc - last_adm_cyc));
        bypass_checked++;
      end
      if (check_bypass && adm_valid) last_adm_cyc = cyc;
      // Once the held host write has gone and the queued ones follow, count the
      // cycles without an issue while plenty are waiting
      if (check_b2b && iss_valid && iss_cls == CLS_QUEUE && iss_op[OP_HSEQ_LO+:HSEQ_W] == 8)
        b2b_on = 1;
      if (check_b2b && b2b_on && ops.num() > 16) begin
        b2b_runs++;
        if (!iss_valid) b2b_gaps++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset in mid-traffic: everything in the queue and in flight is dropped

  bit force_adm;
  int first_serial = -1;
  longint first_adm_cyc;
  task automatic model_reset();
    ops.delete();
    line_list.delete();
    host_live.delete();
    lines_in_flight.delete();
    line_last_done.delete();
    line_xop_until.delete();
    pipe.delete();
    mshr_busy_until.delete();
    free_set.delete();
    free_way.delete();
    wb_busy.delete();
    rcl_busy.delete();
    ev_ms_sched.delete();
    ev_wb_sched_cyc.delete();
    ev_wb_sched_line.delete();
    ev_rcl_sched_cyc.delete();
    ev_rcl_sched_line.delete();
    hseq_expected = 0;
    hseq_admit = 0;
    res_parked = 0;
    aux_issue_due = 0;
    mnt_issue_due = 0;
    mnt_last_issue = -1;
    last_due = cyc;
    admitted = 0;
    completed = 0;
    for (int s = 0; s < NUM_SRCS; s++) begin
      reserved[s] = 0;
      pend_rsp[s] = 0;
      credit_ok_since[s] = TEST_LIMIT;
    end
    prev_rsv = '0;
    for (int p = 0; p < MAX_PARTS; p++) begin
      adm_part_cnt[p]   = 0;
      done_part_cnt[p]  = 0;
      done_part_prev[p] = 0;
      ms_low_until[p]   = 0;
      wb_low_until[p]   = 0;
    end
    rcl_low_until = 0;
    rcl_stall = 0;
    for (int p = 0; p < MAX_PARTS; p++) begin
      res_stall[p][0] = 0;
      res_stall[p][1] = 0;
    end
  endtask

  task automatic reset_in_traffic();
    wait (cyc == reset_at);
    @(negedge clk);
    rst_n = 1'b0;
    adm_valid = 1'b0;
    cmt_valid = 1'b0;
    aux_valid = 1'b0;
    mnt_valid = 1'b0;
    ev_ms_free_valid = 1'b0;
    ev_ms_free_err = 2'b00;
    cmt_fetch = 2'b00;
    ev_wb_done_valid = 1'b0;
    ev_rcl_done_valid = 1'b0;
    ev_hseq_valid = 1'b0;
    ev_rp_valid = 1'b0;
    model_reset();
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    force_adm = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Main

  task automatic final_checks();
    if (completed != admitted) fail($sformatf("%0d admitted, %0d completed", admitted, completed));
    if (ops.num() != 0) fail("ops left in the model");
    if (pipe.size() != 0) fail("ops left in the pipeline");
    if (int'(hnq_free) != DEPTH) fail($sformatf("hnq_free %0d after drain", hnq_free));
    for (int p = 0; p < MAX_PARTS; p++) begin
      if (hnq_occ[p*HNQ_CNT_W+:HNQ_CNT_W] != 0)
        fail($sformatf("hnq_occ[%0d] not zero after drain", p));
    end
    if (check_bypass && bypass_checked < n_ops / 2) fail("bypass: too few checked issues");
    if (starve_src >= 0) begin
      // A port that stops draining holds back only its own requests
      $display("while source %0d was stalled: %0d of its ops done, %0d of others", starve_src,
               starved_done, others_done);
      if (others_done < 500)
        fail($sformatf(
             "other sources stalled behind a port without response space (%0d, %0d)",
             others_done,
             starved_done
             ));
      if (starved_done > credit_cap + 2) fail("stalled source kept issuing without response space");
    end
    if (check_b2b) begin
      $display("host_b2b: %0d cycles measured, %0d without an issue", b2b_runs, b2b_gaps);
      if (b2b_runs < 200) fail("host_b2b: backlog too short to measure");
      if (b2b_gaps * 10 > b2b_runs) fail("host writes did not issue back to back");
    end
  endtask

  longint share_start_issue[MAX_PARTS];
  task automatic run_share_window();
    longint got[MAX_PARTS];
    longint total = 0;
    int wsum = 0;
    // Measure once the queue is backlogged
    repeat (400) @(posedge clk);
    for (int p = 0; p < MAX_PARTS; p++) share_start_issue[p] = issues_per_part[p];
    window_cycles = 0;
    window_issues = 0;
    repeat (4000) @(posedge clk);
    for (int p = 0; p < n_parts_used; p++) begin
      got[p] = issues_per_part[p] - share_start_issue[p];
      total += got[p];
      wsum += weights[p];
    end
    if (check_rate || check_share) begin
      $display("issue rate %0d / %0d cycles", window_issues, window_cycles);
      if (window_issues * 100 < window_cycles * 95) fail("issue rate below 0.95 per cycle");
    end
    if (check_share) begin
      for (int p = 0; p < n_parts_used; p++) begin
        real share = real'(got[p]) / real'(total);
        real want = real'(weights[p]) / real'(wsum);
        $display("partition %0d: share %0.4f, weight share %0.4f", p, share, want);
        if (share > want + 0.02 || share < want - 0.02) fail("share outside 2%");
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    configure();
    if (n_parts_used > NUM_PARTS) n_parts_used = NUM_PARTS;
    line_pool = new[n_lines];
    foreach (line_pool[k]) line_pool[k] = {$urandom, $urandom} & ((64'd1 << LINE_W) - 1);
    if (one_set) foreach (line_pool[k]) line_pool[k] = (line_pool[k] << SET_W) | 5;
    if (set_share > 0)
      foreach (line_pool[k]) line_pool[k][SET_W-1:0] = SET_W'(k % set_share);
    for (int p = 0; p < MAX_PARTS; p++) begin
      cfg_ing_weight[p*WEIGHT_W+:WEIGHT_W] = WEIGHT_W'(weights[p]);
      ms_low_until[p] = 0;
      wb_low_until[p] = 0;
    end
    cfg_mnt_interval = 16'd6;
    for (int p = 0; p < MAX_PARTS; p++) cfg_hnq_quota[p*QUOTA_W+:QUOTA_W] = QUOTA_W'(8 + 4 * p);
    for (int p = 0; p < MAX_PARTS; p++) begin
      way_mask[p] = random_masks ? random_mask() : '1;
      way_mask_prev[p] = way_mask[p];
      cfg_way_mask[p*NUM_WAYS+:NUM_WAYS] = way_mask[p];
    end
    for (int s = 0; s < NUM_SRCS; s++) begin
      cap[s] = (s < NUM_PORTS) ? credit_cap : 200;
      reserved[s] = 0;
      pend_rsp[s] = 0;
      prev_credit[s] = cap[s];
      credit_ok_since[s] = TEST_LIMIT;
    end
    prev_rsv = '0;
    adm_valid = 1'b0;
    adm_op = '0;
    aux_valid = 1'b0;
    aux_op = '0;
    mnt_valid = 1'b0;
    mnt_op = '0;
    mnt_hold_valid = 1'b0;
    mnt_hold_set = '0;
    hold_run = 0;
    hold_seen_set = '0;
    cmt_valid = 1'b0;
    cmt_cls = CLS_QUEUE;
    cmt_idx = '0;
    cmt_done = 1'b0;
    cmt_reason = WAIT_NONE;
    cmt_mshr = '0;
    cmt_fetch = 2'b00;
    ev_ms_free_valid = 1'b0;
    ev_ms_free_idx = '0;
    ev_ms_free_set = '0;
    ev_ms_free_way = '0;
    ev_ms_free_err = 2'b00;
    ev_wb_done_valid = 1'b0;
    ev_wb_done_line = '0;
    ev_rcl_done_valid = 1'b0;
    ev_rcl_done_line = '0;
    ev_hseq_valid = 1'b0;
    ev_rp_valid = 1'b0;
    ev_hseq_next = '0;
    ms_part_avail = '1;
    wb_part_avail = '1;
    rcl_room = 1'b1;
    rcl_low_until = 0;
    for (int s = 0; s < NUM_SRCS; s++)
    rsp_credit[s*RSP_CREDIT_W+:RSP_CREDIT_W] = RSP_CREDIT_W'(cap[s]);
    cyc = 0;
    last_progress = 0;
    last_due = 0;
    mnt_last_issue = -1;
    hseq_expected = 0;
    hseq_admit = 0;
    next_serial = 0;
    prev_iss_cyc = -10;
    first_adm_cyc = -10;
    last_adm_cyc = -10;

    repeat (3) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    if (reset_at > 0)
      fork
        reset_in_traffic();
      join_none
    if (check_share || check_rate) run_share_window();
    while (completed < n_ops || admitted < n_ops) begin
      @(posedge clk);
      if (cyc > TEST_LIMIT) fail("test did not finish");
    end
    repeat (20) @(posedge clk);
    final_checks();
    $display("waits seen: none %0d mshr %0d recall %0d wb %0d hseq %0d msres %0d wbres %0d way %0d",
             wait_seen[WAIT_NONE], wait_seen[WAIT_MSHR], wait_seen[WAIT_RECALL], wait_seen[WAIT_WB],
             wait_seen[WAIT_HSEQ], wait_seen[WAIT_MSHR_RES], wait_seen[WAIT_WBB_RES],
             wait_seen[WAIT_WAY]);
    $display("recall-room waits %0d, woken issues %0d", wait_seen[WAIT_RCL_FULL], rcl_woken_issues);
    $display("way frees %0d, woken way waiters issued %0d, parked again on WAIT_WAY %0d, most parked %0d",
             way_frees, way_woken_issues, way_reparks, way_parked_max);
    if (one_set) begin
      if (way_reparks > way_frees) fail("more way waiters parked again than ways were freed");
      if (way_parked_max < 4 || way_reparks < 100) fail("way_one: too few waiters to measure");
    end
    if (w_rclf > 0 && (wait_seen[WAIT_RCL_FULL] == 0 || rcl_woken_issues == 0))
      fail("no recall-room wait was parked and woken");
    $display("send-backs for held ways %0d, most in a row %0d", held_runs, held_max_run);
    if (held_pct > 0 && held_max_run < 2) fail("no op was sent back for held ways twice in a row");
    if (check_cpl_pass) begin
      $display("completions issued in a set held for an allocation %0d, send-backs for held ways past two %0d",
               cpl_in_hold, held_cpl_extra);
      if (cpl_in_hold < 20) fail("too few completions met an allocation hold");
    end
    if (check_rcl_adm) begin
      $display("younger waiters recorded first, summed over recall-room wake-ups: %0d", rcl_adm_reorder);
      if (rcl_adm_reorder < 10) fail("too few waiters recorded out of admission order");
    end
    if (check_way_turn) begin
      $display("way give-backs %0d, cycles with three or more woken way waiters of a held set unable to issue %0d, longest such wait %0d cycles",
               way_turn_gives, way_turn_crowded, way_turn_longest);
      if (way_turn_crowded < 200) fail("too few cycles with three woken way waiters of a held set");
    end
    if (check_hold_wake) begin
      $display("cycles with waiters of one resource in held and free sets %0d, wake-ups given back for a hold %0d",
               hold_contended, hold_gives);
      if (hold_contended < 50 || hold_gives < 10) fail("too few woken waiters met a hold");
    end
    $display("event offsets after send-back: +0 %0d, +1 %0d, +2 %0d, +3 %0d", ev_offset_hits[0],
             ev_offset_hits[1], ev_offset_hits[2], ev_offset_hits[3]);
    $display("woken resource waiters that committed: %0d", dr3_woken_success);
    $display("issues after a failed own fetch: %0d, decoy frees: %0d, mask changes: %0d",
             ferr_issues, decoys_sent, mask_changes);
    if (fetch_pct > 0 && err_pct > 0 && ferr_issues < 20) fail("too few issues after a failed fetch");
    $display("host request issues with a mark cleared by a replacement: %0d", ferr_cleared);
    if (rp_pct > 0 && ferr_cleared < 5) fail("too few marks cleared by a replacement");
    if (decoy_pct > 0 && decoys_sent < 50) fail("too few decoy frees");
    if (mask_chg_pm > 0 && mask_changes < 3) fail("too few way-mask changes");
    $display("PASS %s: %0d ops in %0d cycles", test_name, completed, cyc);
    $finish;
  end

endmodule
