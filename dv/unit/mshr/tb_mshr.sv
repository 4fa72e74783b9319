// Unit testbench of the MSHR file
module tb_mshr #(
    parameter int CAPACITY_KIB = 1024,
    parameter int NUM_WAYS = 16,
    parameter int NUM_PORTS = 8,
    parameter int NUM_MSHRS = 128,
    parameter int NUM_PARTS = 8
);

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  localparam int MAX_LINES = 512;
  localparam int NUM_RIDS = 128;
  localparam int LIST_SLOTS = 4;
  localparam int COMMIT_DELAY = 3;

  // Operation kinds of the tag-pipeline model
  localparam int KIND_READ = 0;
  localparam int KIND_WRITE = 1;
  localparam int KIND_EVICT = 2;
  localparam int KIND_REPAIR = 3;
  localparam int KIND_FETCH = 4;

  // Queue-head states of a line
  localparam int HEAD_IDLE = 0;
  localparam int HEAD_WAIT_MSHR = 1;
  localparam int HEAD_WAIT_RES = 2;
  localparam int HEAD_WAIT_TIME = 3;

  logic clk;
  logic rst_n;

  // DUT ports
  logic [MAX_PARTS*QUOTA_W-1:0] cfg_ms_quota;
  logic lk_valid;
  logic [LINE_W-1:0] lk_line;
  wire lk_ms_hit;
  wire [MSHR_W-1:0] lk_ms_idx;
  wire [3:0] lk_ms_pend;
  wire [1:0] lk_ms_merge_ok;
  wire [1:0] lk_ms_full;
  wire [NUM_WAYS-1:0] lk_ms_way_lock;
  wire ms_free_valid;
  wire [MSHR_W-1:0] ms_free_idx;
  wire [MAX_PARTS-1:0] ms_part_avail;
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
  wire ev_ms_fill_valid;
  wire [MSHR_W-1:0] ev_ms_fill_idx;
  wire ev_ms_fill_half;
  wire ev_ms_free_valid;
  wire [MSHR_W-1:0] ev_ms_free_idx;
  wire [SET_W-1:0] ev_ms_free_set;
  wire [WAY_W-1:0] ev_ms_free_way;
  wire [1:0] ev_ms_free_err;
  wire rd_valid;
  logic rd_ready;
  wire [MEM_ID_W-1:0] rd_id;
  wire [LINE_W-1:0] rd_line;
  wire rd_half;
  wire [PART_W-1:0] rd_part;
  logic mr_valid;
  wire mr_ready;
  logic [MEM_ID_W-1:0] mr_id;
  logic [MEM_DATA_W-1:0] mr_data;
  logic [POISON_W-1:0] mr_poison;
  logic mr_err;
  wire mop_valid;
  logic mop_ready;
  wire mop_kind;
  wire [MSHR_W-1:0] mop_tag;
  wire [SET_W-1:0] mop_set;
  wire [WAY_W-1:0] mop_way;
  wire [LINE_W-1:0] mop_line;
  wire mop_half;
  wire [HALF_W-1:0] mop_data;
  wire [POISON_W-1:0] mop_poison;
  wire [63:0] mop_keep;
  logic mrs_valid;
  logic [MSHR_W-1:0] mrs_tag;
  logic mrs_half;
  logic [HALF_W-1:0] mrs_data;
  logic [POISON_W-1:0] mrs_poison;
  wire ms_rsp_valid;
  wire [SRC_W-1:0] ms_rsp_src;
  wire [RID_W-1:0] ms_rsp_rid;
  wire [HALF_W-1:0] ms_rsp_data;
  wire [POISON_W-1:0] ms_rsp_poison;
  wire ms_rsp_err;
  logic [NUM_SRCS*RSP_CREDIT_W-1:0] rsp_credit;
  logic [NUM_SRCS-1:0] iss_rsv;
  wire [NUM_SRCS-1:0] ms_rsv;
  wire aux_valid;
  wire [OP_W-1:0] aux_op;
  logic aux_ready;
  logic cmt_valid;
  logic [CLS_W-1:0] cmt_cls;
  logic [SRC_W-1:0] cmt_src;
  logic [RID_W-1:0] cmt_rid;
  logic cmt_done;
  wire err_valid;
  wire [ADDR_W-1:0] err_addr;

  dsy_mshr #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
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
      .rsp_credit(rsp_credit),
      .iss_rsv(iss_rsv),
      .ms_rsv(ms_rsv),
      .aux_valid(aux_valid),
      .aux_op(aux_op),
      .aux_ready(aux_ready),
      .cmt_valid(cmt_valid),
      .cmt_cls(cmt_cls),
      .cmt_src(cmt_src),
      .cmt_rid(cmt_rid),
      .cmt_done(cmt_done),
      .err_valid(err_valid),
      .err_addr(err_addr)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Test knobs
  string test_name;
  int n_ops;
  int n_lines;
  int n_sets;
  int window;
  int pct_write;
  int pct_evict;
  int pct_fetch;
  bit split_halves;
  int pct_read64;
  int pct_prefetch;
  int pct_partial;
  int mem_lat_min;
  int mem_lat_max;
  longint mem_release;
  int pct_rd_ready;
  int pct_mr_valid;
  int pct_mop_ready;
  int pct_aux_ready;
  int pct_err;
  int pct_poison;
  int pct_drain;
  int pct_iss;
  int credit_cap[NUM_SRCS];
  int quota[MAX_PARTS];
  bit quota_walk;
  bit stream;
  bit half_groups;
  int reset_at;
  longint watchdog;

  // Reference state: memory, data array and tag-pipeline view
  bit [LINE_W-1:0] line_addr[MAX_LINES];
  bit [HALF_W-1:0] mem_data[MAX_LINES][2];
  bit [POISON_W-1:0] mem_poison[MAX_LINES][2];
  bit [HALF_W-1:0] arr_data[MAX_LINES][2];
  bit [63:0] arr_valid[MAX_LINES][2];
  bit [POISON_W-1:0] arr_poison[MAX_LINES][2];
  int fill_out[MAX_LINES][2];
  int line_of_addr[bit [LINE_W-1:0]];

  // MSHR model
  bit mv[NUM_MSHRS];
  int ml[NUM_MSHRS];
  int mway[NUM_MSHRS];
  int mpart[NUM_MSHRS];
  int mlife[NUM_MSHRS];
  bit mfetch[NUM_MSHRS][2];
  bit merr[NUM_MSHRS][2];
  bit [63:0] mkeep[NUM_MSHRS][2];
  int mreaders[NUM_MSHRS][2];
  bit mrep_sent[NUM_MSHRS][2];
  bit mrep_done[NUM_MSHRS][2];
  int mrep_count[NUM_MSHRS];
  bit mreopen[NUM_MSHRS][2];
  int part_cnt[MAX_PARTS];
  int live_cnt;
  int part_prev[MAX_PARTS];
  int live_prev;
  bit exp_free_valid;
  bit alloc_prev;

  // Outstanding reads, by source and RID
  typedef struct {
    bit valid;
    int l;
    int h;
    int e;
    int life;
    bit [HALF_W-1:0] data;
    bit [POISON_W-1:0] poison;
  } reader_t;
  reader_t sb[NUM_SRCS][NUM_RIDS];
  bit rid_busy[NUM_SRCS][NUM_RIDS];
  int sb_count;

  // Operations
  typedef struct {
    int kind;
    int h;
    bit [63:0] mask;
    bit [HALF_W-1:0] data;
    int part;
    int src;
    int rid;
    int e;
  } op_t;
  op_t lq[MAX_LINES][$];
  op_t rep_q[MAX_LINES][$];
  int head_state[MAX_LINES];
  int head_idx[MAX_LINES];
  longint head_until[MAX_LINES];
  bit in_flight[MAX_LINES];
  longint next_launch[MAX_LINES];

  typedef struct {
    int l;
    op_t op;
    bit queued;
    longint lcyc;
    bit exp_hit;
    int exp_idx;
    bit [1:0] exp_full;
    bit [NUM_WAYS-1:0] exp_lock;
    bit hit;
    int idx;
    bit [3:0] pend;
    bit [1:0] mok;
    bit [1:0] full;
    bit [NUM_WAYS-1:0] lock;
  } flight_t;
  flight_t flight[$];

  // Memory and data-array models
  typedef struct {
    int id;
    int l;
    int h;
    longint due;
  } mem_rd_t;
  mem_rd_t mem_q[$];
  bit mem_busy[256];
  int mem_inflight;
  int mem_inflight_max;
  bit mr_hold;

  typedef struct {
    int tag;
    int h;
    bit [HALF_W-1:0] data;
    bit [POISON_W-1:0] poison;
    longint due;
  } mrs_t;
  mrs_t mrs_q[$];

  // Repairs accepted on aux and not yet committed, and the halves named by the one offered
  int rep_pending;
  bit aux_held;
  bit [1:0] aux_halves;

  // Port credits
  int cred[NUM_SRCS];
  bit iss_ok[NUM_SRCS];

  // Statistics
  longint cyc;
  int ops_made;
  int ops_done;
  int n_alloc;
  int n_merge;
  int n_merge_fetch;
  int n_hit;
  int n_write;
  int n_evict;
  int n_err_rsp;
  int n_repair;
  int n_rsp;
  int n_stale;
  int n_poison_rsp;
  int n_mop_read;
  int n_late_merge;
  int n_reopen_wait;
  int n_second_repair;
  longint beats_first;
  longint beats_last;
  longint beats_burst_last;
  int n_beats;
  int n_beat_stall;
  int n_err_event;
  int n_free_err;
  int n_mr_err;
  int n_full;
  int n_fetch;
  int n_fetch_full;
  int n_join_beside_full;
  int n_both_full;
  bit running;

  // Commit drive of this cycle
  bit commit_merge_valid;
  int commit_merge_e;
  bit [1:0] commit_fetch;
  int commit_fetch_e;
  bit commit_reader_valid;
  int commit_reader_e;
  int commit_reader_h;

  function automatic bit [HALF_W-1:0] bytes_to_bits(bit [63:0] m);
    bit [HALF_W-1:0] r;
    for (int b = 0; b < 64; b++) r[b*8+:8] = {8{m[b]}};
    return r;
  endfunction

  function automatic bit [HALF_W-1:0] ref_half(int l, int h);
    bit [HALF_W-1:0] v = bytes_to_bits(arr_valid[l][h]);
    return (arr_data[l][h] & v) | (mem_data[l][h] & ~v);
  endfunction

  function automatic bit [POISON_W-1:0] ref_poison(int l, int h);
    return (arr_valid[l][h] == '1) ? arr_poison[l][h] : mem_poison[l][h];
  endfunction

  function automatic int pct(int p);
    return ($urandom_range(99) < p) ? 1 : 0;
  endfunction

  function automatic int readers_of_half(int l, int h);
    int n = 0;
    for (int e = 0; e < NUM_MSHRS; e++) if (mv[e] && ml[e] == l) n += mreaders[e][h];
    return n;
  endfunction

  function automatic int set_of(int l);
    return int'(line_addr[l][SET_W-1:0]);
  endfunction

  // A read added by this cycle's commit, which events of this cycle cannot know about
  function automatic int new_reader(int e, int h);
    return (commit_reader_valid && commit_reader_e == e && commit_reader_h == h) ? 1 : 0;
  endfunction

  task automatic fail(string msg);
    $fatal(1, "tb_mshr %s cycle %0d: %s", test_name, cyc, msg);
  endtask

  task automatic configure();
    n_ops = 2000;
    n_lines = 64;
    n_sets = 16;
    window = 48;
    pct_write = 15;
    pct_evict = 8;
    pct_fetch = 0;
    split_halves = 0;
    pct_read64 = 30;
    pct_prefetch = 10;
    pct_partial = 30;
    mem_lat_min = 5;
    mem_lat_max = 60;
    mem_release = 0;
    pct_rd_ready = 80;
    pct_mr_valid = 80;
    pct_mop_ready = 75;
    pct_aux_ready = 60;
    pct_err = 0;
    pct_poison = 0;
    pct_drain = 50;
    pct_iss = 20;
    quota_walk = 0;
    stream = 0;
    half_groups = 0;
    reset_at = -1;
    watchdog = 200_000;
    for (int s = 0; s < NUM_SRCS; s++) credit_cap[s] = 16;
    for (int p = 0; p < MAX_PARTS; p++) quota[p] = (p < NUM_PARTS) ? NUM_MSHRS : 0;
    case (test_name)
      "basic": begin
        n_ops = 200;
        window = 4;
        pct_write = 0;
        pct_evict = 10;
      end
      "merge": begin
        n_ops = 3000;
        n_lines = 8;
        n_sets = 4;
        window = 64;
        pct_write = 0;
        pct_evict = 5;
        pct_prefetch = 0;
      end
      "random": begin
        n_ops = 4000;
      end
      "fetch_only": begin
        n_ops = 3000;
        n_lines = 4;
        n_sets = 4;
        window = 64;
        pct_write = 0;
        pct_evict = 10;
        pct_fetch = 15;
        split_halves = 1;
        pct_prefetch = 0;
        pct_read64 = 0;
        mem_lat_min = 100;
        mem_lat_max = 200;
      end
      "credit": begin
        n_ops = 3000;
        n_lines = 16;
        pct_write = 30;
        pct_drain = 4;
        pct_iss = 30;
        for (int s = 0; s < NUM_SRCS; s++) credit_cap[s] = (s % 3 == 0) ? 2 : 6;
      end
      "error": begin
        n_ops = 3000;
        n_lines = 24;
        pct_err = 20;
        pct_drain = 20;
      end
      "poison": begin
        n_ops = 1500;
        pct_write = 0;
        pct_partial = 0;
        pct_poison = 40;
      end
      "quota": begin
        n_ops = 4000;
        n_lines = 256;
        n_sets = 64;
        window = 160;
        pct_evict = 20;
        mem_lat_min = 40;
        mem_lat_max = 120;
        quota_walk = 1;
        for (int p = 0; p < MAX_PARTS; p++) quota[p] = (p < NUM_PARTS) ? 8 + 4 * p : 0;
      end
      "inflight": begin
        n_ops = 2 * MAX_LINES;
        n_lines = MAX_LINES;
        n_sets = NUM_SETS;
        window = 2 * MAX_LINES;
        pct_write = 0;
        pct_evict = 0;
        pct_prefetch = 0;
        pct_partial = 0;
        mem_lat_min = 400;
        mem_lat_max = 420;
        pct_rd_ready = 100;
        pct_mr_valid = 100;
        pct_mop_ready = 100;
        pct_drain = 100;
        pct_iss = 0;
        stream = 1;
        for (int s = 0; s < NUM_SRCS; s++) credit_cap[s] = 64;
      end
      "stream": begin
        n_ops = 2 * MAX_LINES;
        n_lines = MAX_LINES;
        n_sets = NUM_SETS;
        window = 2 * MAX_LINES;
        pct_write = 0;
        pct_evict = 0;
        pct_prefetch = 0;
        pct_partial = 0;
        mem_lat_min = 200;
        mem_lat_max = 200;
        pct_rd_ready = 100;
        pct_mr_valid = 100;
        pct_mop_ready = 100;
        pct_drain = 100;
        pct_iss = 0;
        stream = 1;
        for (int s = 0; s < NUM_SRCS; s++) credit_cap[s] = 64;
      end
      "half_full": begin
        n_ops = 400;
        n_lines = 8;
        n_sets = 4;
        window = 80;
        pct_partial = 0;
        mem_lat_min = 300;
        mem_lat_max = 400;
        half_groups = 1;
      end
      // Every fetch of 64 full-list groups held, then returned back to back
      "backlog", "backlog_err": begin
        n_ops = 640;
        n_lines = 64;
        n_sets = 64;
        window = 640;
        pct_partial = 0;
        mem_lat_min = 5;
        mem_lat_max = 10;
        mem_release = 1500;
        half_groups = 1;
        pct_rd_ready = 100;
        pct_mr_valid = 100;
        pct_mop_ready = 100;
        pct_drain = 100;
        pct_iss = 0;
        if (test_name == "backlog_err") pct_err = 25;
        for (int s = 0; s < NUM_SRCS; s++) credit_cap[s] = 64;
      end
      "reset": begin
        n_ops = 2500;
        pct_err = 5;
        reset_at = 3000;
      end
      // Reads of one half at a time, so that the other half's fetch often joins after
      // the repair of the first was loaded, and repairs that wait long on aux
      "error_late_half": begin
        n_ops = 3000;
        n_lines = 8;
        n_sets = 4;
        window = 48;
        pct_write = 10;
        pct_evict = 4;
        pct_prefetch = 0;
        pct_read64 = 0;
        pct_err = 50;
        pct_aux_ready = 8;
        mem_lat_min = 5;
        mem_lat_max = 30;
      end
      // Many reads and writes of few lines, so that reads join halves that closed
      // after their lookup and writes of those halves follow at once
      "late_merge_write": begin
        n_ops = 16000;
        n_lines = 16;
        n_sets = 4;
        window = 96;
        pct_write = 30;
        pct_evict = 15;
        pct_prefetch = 0;
        pct_partial = 0;
        mem_lat_min = 5;
        mem_lat_max = 40;
        pct_mop_ready = 30;
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
  endtask

  task automatic reset_models(bit keep_memory);
    exp_free_valid = 1;
    alloc_prev = 0;
    live_prev = 0;
    for (int l = 0; l < MAX_LINES; l++) begin
      for (int h = 0; h < 2; h++) begin
        if (!keep_memory) begin
          mem_data[l][h] = {16{$urandom()}} ^ {$urandom(), $urandom(), $urandom(), $urandom(),
                                                  $urandom(), $urandom(), $urandom(), $urandom(),
                                                  $urandom(), $urandom(), $urandom(), $urandom(),
                                                  $urandom(), $urandom(), $urandom(), $urandom()};
          mem_poison[l][h] = pct(pct_poison) ? POISON_W'($urandom()) : '0;
          arr_data[l][h] = {16{$urandom()}};
          arr_valid[l][h] = '0;
          // Sectors start invalid, partial or valid
          for (int k = 0; k < 2; k++) begin
            if (pct(pct_partial)) begin
              arr_valid[l][h][32*k+:32] = ($urandom_range(2) == 0) ? '1 : $urandom() & $urandom();
            end
          end
        end else begin
          arr_valid[l][h] = '0;
        end
        arr_poison[l][h] = '0;
        fill_out[l][h]   = 0;
      end
      lq[l].delete();
      rep_q[l].delete();
      head_state[l]  = HEAD_IDLE;
      in_flight[l]   = 0;
      next_launch[l] = 0;
    end
    for (int e = 0; e < NUM_MSHRS; e++) begin
      mv[e] = 0;
      mlife[e] = 0;
      mrep_count[e] = 0;
      for (int h = 0; h < 2; h++) begin
        mfetch[e][h] = 0;
        merr[e][h] = 0;
        mreaders[e][h] = 0;
        mrep_sent[e][h] = 0;
        mrep_done[e][h] = 0;
        mreopen[e][h] = 0;
      end
    end
    for (int p = 0; p < MAX_PARTS; p++) part_cnt[p] = 0;
    live_cnt = 0;
    for (int s = 0; s < NUM_SRCS; s++) begin
      for (int r = 0; r < NUM_RIDS; r++) begin
        sb[s][r].valid = 0;
        rid_busy[s][r] = 0;
      end
      cred[s]   = credit_cap[s];
      iss_ok[s] = 0;
    end
    sb_count = 0;
    flight.delete();
    mem_q.delete();
    mrs_q.delete();
    for (int i = 0; i < 256; i++) mem_busy[i] = 0;
    mem_inflight = 0;
    mr_hold = 0;
    rep_pending = 0;
    aux_held = 0;
  endtask

  task automatic make_lines();
    line_of_addr.delete();
    for (int l = 0; l < n_lines; l++) begin
      bit [LINE_W-1:0] a;
      do begin
        a = {$urandom(), $urandom()};
        a[SET_W-1:0] = stream ? SET_W'(l) : SET_W'($urandom_range(n_sets - 1));
      end while (line_of_addr.exists(
          a
      ));
      line_addr[l] = a;
      line_of_addr[a] = l;
    end
  endtask

  // Operation generator
  int stream_next;

  task automatic generate_ops();
    int outstanding = ops_made - ops_done;
    if (ops_made >= n_ops || outstanding >= window) return;
    begin
      op_t op;
      int  l;
      int  k = $urandom_range(99);
      op.part = $urandom_range(NUM_PARTS - 1);
      op.e = 0;
      op.data = {16{$urandom()}};
      if (stream) begin
        l = (stream_next / 2) % n_lines;
        op.kind = KIND_READ;
        op.h = stream_next % 2;
        op.mask = '1;
        stream_next++;
      end else if (half_groups) begin
        // Groups of ten on one line: four reads of one half, four of the other, a
        // fifth read of either half, and an evict so that the next group misses again
        int group = stream_next / 10;
        int slot = stream_next % 10;
        int first = (group + group / n_lines) % 2;
        l = group % n_lines;
        op.kind = (slot == 9) ? KIND_EVICT : KIND_READ;
        op.h = (slot < 4) ? first : (slot < 8) ? 1 - first : $urandom_range(1);
        op.mask = '1;
        stream_next++;
      end else begin
        l = $urandom_range(n_lines - 1);
        op.h = $urandom_range(1);
        if (k < pct_evict) begin
          op.kind = KIND_EVICT;
        end else if (k < pct_evict + pct_write) begin
          op.kind = KIND_WRITE;
          op.mask = pct(50) ? ({32'h0, 32'hffff_ffff} << (32 * $urandom_range(1))) :
              ({$urandom(), $urandom()} | 64'h1);
        end else if (k < pct_evict + pct_write + pct_fetch) begin
          // An atomic's operand word
          op.kind = KIND_FETCH;
          op.mask = 64'hff << (8 * $urandom_range(7));
          if (split_halves) op.h = 1;
          op.src = $urandom_range(NUM_SRCS - 1);
          op.rid = $urandom_range(NUM_RIDS - 1);
        end else begin
          op.kind = KIND_READ;
          if (split_halves) op.h = 0;
          if (pct(pct_read64)) op.mask = '1;
          else op.mask = {32'h0, 32'hffff_ffff} << (32 * $urandom_range(1));
        end
      end
      if (op.kind == KIND_READ) begin
        int tries = 0;
        do begin
          op.src = $urandom_range(NUM_SRCS - 1);
          op.rid = $urandom_range(NUM_RIDS - 1);
          tries++;
        end while (rid_busy[op.src][op.rid] && tries < 64);
        if (rid_busy[op.src][op.rid]) return;
        rid_busy[op.src][op.rid] = 1;
      end
      lq[l].push_back(op);
      ops_made++;
    end
  endtask

  // Commit of the oldest operation in the pipeline model
  task automatic commit_op(flight_t f);
    int l = f.l;
    op_t op = f.op;
    int h = op.h;
    bit [1:0] hs = (h == 0) ? 2'b01 : 2'b10;
    bit [3:0] hsec = (h == 0) ? 4'b0011 : 4'b1100;
    bit [3:0] pend_h = f.pend & hsec;
    bit need_missing = (op.mask & ~arr_valid[l][h]) != 0;
    cmt_valid = 1;
    cmt_cls   = CLS_QUEUE;
    cmt_src   = SRC_W'(op.src);
    cmt_rid   = RID_W'(op.rid);
    cmt_done  = 1;

    if (op.kind == KIND_REPAIR) begin
      cmt_cls = CLS_AUX;
      cmt_src = SRC_REPAIR;
      cmt_rid = RID_W'(op.e);
      if (!mv[op.e]) fail("repair commits for an idle entry");
      for (int hh = 0; hh < 2; hh++) begin
        if (op.mask[hh]) begin
          if (!mrep_sent[op.e][hh] || mrep_done[op.e][hh])
            fail($sformatf("repair commits for half %0d, which is not waiting for it", hh));
          mrep_done[op.e][hh] = 1;
        end
      end
      rep_pending--;
      n_repair++;
      in_flight[l]   = 0;
      next_launch[l] = cyc + 2;
      return;
    end

    in_flight[l]   = 0;
    next_launch[l] = cyc + 2;

    if (op.kind == KIND_EVICT) begin
      if (f.hit) begin
        park_mshr(l, f.idx);
        return;
      end
      for (int hh = 0; hh < 2; hh++) begin
        if (readers_of_half(l, hh) != 0 || fill_out[l][hh] != 0)
          fail("evict overtakes a waiting read or fill");
        mem_data[l][hh]   = ref_half(l, hh);
        mem_poison[l][hh] = ref_poison(l, hh);
        arr_valid[l][hh]  = '0;
        arr_poison[l][hh] = '0;
      end
      n_evict++;
      finish_head(l);
      return;
    end

    if (op.kind == KIND_WRITE) begin
      if (f.hit && pend_h != 0) begin
        if (mreopen[f.idx][h]) n_reopen_wait++;
        park_mshr(l, f.idx);
        return;
      end
      // The write must not pass an unanswered read or an unmerged fill of its half
      if (readers_of_half(l, h) != 0) fail("write commits while reads of its half still wait");
      if (fill_out[l][h] != 0) fail("write commits while the fill of its half is pending");
      begin
        bit [HALF_W-1:0] m = bytes_to_bits(op.mask);
        arr_data[l][h] = (arr_data[l][h] & ~m) | (op.data & m);
        if (arr_valid[l][h] != '1) begin
          // Bytes that were never cached come from memory first, as a fill would
          bit [HALF_W-1:0] v = bytes_to_bits(arr_valid[l][h]);
          arr_data[l][h]   = (arr_data[l][h] & (v | m)) | (mem_data[l][h] & ~(v | m));
          arr_valid[l][h]  = '1;
          arr_poison[l][h] = mem_poison[l][h];
        end
      end
      n_write++;
      finish_head(l);
      return;
    end

    // An atomic waits for a fill of its half like a write, and with bytes missing
    // fetches the half with no waiting read and waits for that MSHR
    if (op.kind == KIND_FETCH) begin
      if (f.hit && pend_h != 0) begin
        park_mshr(l, f.idx);
        return;
      end
      if (!need_missing) begin
        if (readers_of_half(l, h) != 0) fail("atomic runs while reads of its half still wait");
        if (fill_out[l][h] != 0) fail("atomic runs while the fill of its half is pending");
        finish_head(l);
        return;
      end
      if (f.hit) begin
        if (!f.mok[h]) fail("a closed half still misses bytes");
        merge_fetch(f, hs, hsec);
        return;
      end
      allocate_read(f, 0);
      return;
    end

    // Reads
    if (f.hit && pend_h != 0) begin
      if (f.full[h] || !f.mok[h]) begin
        if (f.full[h]) n_full++;
        park_mshr(l, f.idx);
        return;
      end
      // As in the commit stage, a merge that adds no fetch names no pending sectors
      merge_read(f, 2'b00, 4'b0000);
      return;
    end
    if (!need_missing) begin
      if (readers_of_half(l, h) != 0) fail("read hits while reads of its half still wait");
      if (fill_out[l][h] != 0) fail("read hits while the fill of its half is pending");
      release_rid(op.src, op.rid);
      n_hit++;
      finish_head(l);
      return;
    end
    if (f.hit) begin
      if (!f.mok[h]) fail("a closed half still misses bytes");
      if (f.full[h]) begin
        n_full++;
        park_mshr(l, f.idx);
        return;
      end
      merge_read(f, hs, hsec);
      return;
    end
    allocate_read(f, 1);
  endtask

  task automatic finish_head(int l);
    void'(lq[l].pop_front());
    head_state[l] = HEAD_IDLE;
    ops_done++;
  endtask

  task automatic park_mshr(int l, int idx);
    cmt_done = 0;
    head_state[l] = HEAD_WAIT_MSHR;
    head_idx[l] = idx;
  endtask

  task automatic release_rid(int s, int r);
    rid_busy[s][r] = 0;
  endtask

  task automatic add_reader(int e, int l, int h, op_t op);
    reader_t r;
    r.valid = 1;
    r.l = l;
    r.h = h;
    r.e = e;
    r.life = mlife[e];
    r.data = ref_half(l, h);
    r.poison = ref_poison(l, h);
    if (sb[op.src][op.rid].valid) fail("RID reused while outstanding");
    sb[op.src][op.rid] = r;
    sb_count++;
    if (mreaders[e][1-h] == LIST_SLOTS) n_join_beside_full++;
    mreaders[e][h]++;
    if (mreaders[e][h] == LIST_SLOTS && mreaders[e][1-h] == LIST_SLOTS) n_both_full++;
    commit_reader_valid = 1;
    commit_reader_e = e;
    commit_reader_h = h;
    if (mreaders[e][h] > LIST_SLOTS) fail("more waiting reads than list slots");
    ma_rd_valid = 1;
    ma_rd_src   = SRC_W'(op.src);
    ma_rd_rid   = RID_W'(op.rid);
    ma_rd_half  = h[0];
  endtask

  task automatic start_fetch(int e, int l, int h);
    commit_fetch[h] = 1;
    commit_fetch_e = e;
    mfetch[e][h] = 1;
    mkeep[e][h] = arr_valid[l][h];
    ma_keep[h*64+:64] = arr_valid[l][h];
    fill_out[l][h]++;
  endtask

  task automatic merge_read(flight_t f, bit [1:0] fetch, bit [3:0] pend);
    int  e = f.idx;
    op_t op = f.op;
    if (!mv[e] || ml[e] != f.l) fail("merge into an entry of another line");
    ma_valid = 1;
    ma_new   = 0;
    ma_idx   = MSHR_W'(e);
    ma_line  = line_addr[f.l];
    ma_way   = WAY_W'(mway[e]);
    ma_part  = PART_W'(op.part);
    ma_pend  = pend;
    ma_fetch = fetch;
    ma_keep  = '0;
    for (int hh = 0; hh < 2; hh++) if (fetch[hh]) start_fetch(e, f.l, hh);
    add_reader(e, f.l, op.h, op);
    commit_merge_valid = 1;
    commit_merge_e = e;
    n_merge++;
    if (fetch != 0) n_merge_fetch++;
    finish_head(f.l);
  endtask

  // Read fields are don't-care without ma_rd_valid, so we drive random values,
  // which often name the other half and its full list
  task automatic no_reader();
    ma_rd_valid = 0;
    ma_rd_src   = SRC_W'($urandom_range(NUM_SRCS - 1));
    ma_rd_rid   = RID_W'($urandom());
    ma_rd_half  = 1'($urandom());
  endtask

  task automatic merge_fetch(flight_t f, bit [1:0] fetch, bit [3:0] pend);
    int e = f.idx;
    if (!mv[e] || ml[e] != f.l) fail("merge into an entry of another line");
    ma_valid = 1;
    ma_new   = 0;
    ma_idx   = MSHR_W'(e);
    ma_line  = line_addr[f.l];
    ma_way   = WAY_W'(mway[e]);
    ma_part  = PART_W'(f.op.part);
    ma_pend  = pend;
    ma_fetch = fetch;
    ma_keep  = '0;
    for (int hh = 0; hh < 2; hh++) if (fetch[hh]) start_fetch(e, f.l, hh);
    no_reader();
    commit_merge_valid = 1;
    commit_merge_e = e;
    n_merge++;
    n_merge_fetch++;
    n_fetch++;
    if (mreaders[e][0] == LIST_SLOTS || mreaders[e][1] == LIST_SLOTS) n_fetch_full++;
    park_mshr(f.l, e);
  endtask

  task automatic allocate_read(flight_t f, bit with_read);
    int l = f.l;
    op_t op = f.op;
    int e;
    int way = -1;
    bit [NUM_WAYS-1:0] lock = f.lock;
    bit [1:0] fetch;
    if (!ms_free_valid || !ms_part_avail[op.part]) begin
      cmt_done = 0;
      head_state[l] = HEAD_WAIT_RES;
      return;
    end
    for (int w = 0; w < NUM_WAYS; w++) begin
      int ww = (w + $urandom_range(NUM_WAYS - 1)) % NUM_WAYS;
      if (!lock[ww]) begin
        way = ww;
        break;
      end
    end
    if (way < 0) begin
      cmt_done = 0;
      head_state[l] = HEAD_WAIT_TIME;
      head_until[l] = cyc + 8;
      return;
    end
    e = ms_free_idx;
    if (mv[e]) fail("free entry offered while in use");
    if (part_cnt[op.part] >= quota[op.part]) fail("allocation offered above the partition quota");
    mv[e] = 1;
    ml[e] = l;
    mway[e] = way;
    mpart[e] = op.part;
    mlife[e]++;
    mrep_count[e] = 0;
    for (int hh = 0; hh < 2; hh++) begin
      mfetch[e][hh] = 0;
      merr[e][hh] = 0;
      mreaders[e][hh] = 0;
      mrep_sent[e][hh] = 0;
      mrep_done[e][hh] = 0;
      mreopen[e][hh] = 0;
    end
    part_cnt[op.part]++;
    live_cnt++;
    alloc_prev = 1;
    fetch = (op.h == 0) ? 2'b01 : 2'b10;
    if (with_read && pct(pct_prefetch) && arr_valid[l][1-op.h] != '1) fetch = 2'b11;
    ma_valid = 1;
    ma_new   = 1;
    ma_idx   = MSHR_W'(e);
    ma_line  = line_addr[l];
    ma_way   = WAY_W'(way);
    ma_part  = PART_W'(op.part);
    ma_pend  = {{2{fetch[1]}}, {2{fetch[0]}}};
    ma_fetch = fetch;
    ma_keep  = '0;
    for (int hh = 0; hh < 2; hh++) if (fetch[hh]) start_fetch(e, l, hh);
    // Younger operations of the same set see the new way taken
    foreach (flight[i]) if (set_of(flight[i].l) == set_of(l)) flight[i].lock[way] = 1;
    n_alloc++;
    if (with_read) begin
      add_reader(e, l, op.h, op);
      finish_head(l);
    end else begin
      no_reader();
      n_fetch++;
      park_mshr(l, e);
    end
  endtask

  // Drive inputs for this cycle
  task automatic drive();
    // The free entry shown in this cycle was searched in the previous cycle among the
    // entries free before it, leaving out the one shown then, and is held until taken
    if (alloc_prev || !exp_free_valid)
      exp_free_valid = (NUM_MSHRS - live_prev - int'(exp_free_valid)) > 0;
    alloc_prev = 0;
    live_prev = live_cnt;
    part_prev = part_cnt;
    ma_valid = 0;
    ma_new = 0;
    ma_rd_valid = 0;
    ma_keep = '0;
    ma_pend = '0;
    ma_fetch = '0;
    cmt_valid = 0;
    cmt_done = 0;
    lk_valid = 0;
    commit_merge_valid = 0;
    commit_reader_valid = 0;
    commit_fetch = 0;

    // Quota changes under traffic
    if (quota_walk && cyc % 1500 == 700) begin
      for (int p = 0; p < NUM_PARTS; p++)
      quota[p] = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 24);
    end else if (quota_walk && cyc % 1500 == 1400) begin
      for (int p = 0; p < NUM_PARTS; p++) quota[p] = $urandom_range(4, 40);
    end
    for (int p = 0; p < MAX_PARTS; p++) cfg_ms_quota[p*QUOTA_W+:QUOTA_W] = QUOTA_W'(quota[p]);
    #1;

    // Commit
    if (flight.size() > 0 && flight[0].lcyc + COMMIT_DELAY == cyc) begin
      flight_t f = flight.pop_front();
      commit_op(f);
    end

    // Launch: repairs first, then queue heads
    begin
      int start = $urandom_range(n_lines - 1);
      int pick = -1;
      bit pick_rep = 0;
      for (int i = 0; i < n_lines && pick < 0; i++) begin
        int l = (start + i) % n_lines;
        if (!in_flight[l] && next_launch[l] <= cyc && rep_q[l].size() > 0) begin
          pick = l;
          pick_rep = 1;
        end
      end
      for (int i = 0; i < n_lines && pick < 0; i++) begin
        int l = (start + i) % n_lines;
        if (!in_flight[l] && next_launch[l] <= cyc && head_state[l] == HEAD_IDLE && lq[l].size() > 0)
          pick = l;
      end
      if (pick >= 0) begin
        flight_t f;
        f.l = pick;
        f.queued = !pick_rep;
        f.op = pick_rep ? rep_q[pick].pop_front() : lq[pick][0];
        f.lcyc = cyc;
        in_flight[pick] = 1;
        lk_valid = 1;
        lk_line = line_addr[pick];
        flight.push_back(f);
      end else begin
        lk_line = {$urandom(), $urandom()};
      end
    end

    // Memory
    rd_ready = pct(pct_rd_ready);
    if (!mr_hold) begin
      mr_valid = 0;
      if (cyc >= mem_release && pct(pct_mr_valid)) begin
        int best = -1;
        for (int i = 0; i < mem_q.size(); i++) begin
          if (mem_q[i].due <= cyc && (best < 0 || $urandom_range(3) == 0)) best = i;
        end
        if (best >= 0) begin
          mem_rd_t m = mem_q[best];
          mem_q.delete(best);
          mr_valid = 1;
          mr_id = MEM_ID_W'(m.id);
          mr_data = mem_data[m.l][m.h];
          mr_poison = mem_poison[m.l][m.h];
          mr_err = pct(pct_err);
          mr_hold = 1;
        end
      end
    end

    // Data array
    mop_ready = pct(pct_mop_ready);
    mrs_valid = 0;
    begin
      int best = -1;
      for (int i = 0; i < mrs_q.size(); i++) begin
        if (mrs_q[i].due <= cyc && (best < 0 || mrs_q[i].due < mrs_q[best].due)) best = i;
      end
      if (best >= 0) begin
        mrs_t r = mrs_q[best];
        mrs_q.delete(best);
        mrs_valid = 1;
        mrs_tag = MSHR_W'(r.tag);
        mrs_half = r.h[0];
        mrs_data = r.data;
        mrs_poison = r.poison;
      end
    end

    // Port credits and ordering-queue reservations
    for (int s = 0; s < NUM_SRCS; s++) begin
      rsp_credit[s*RSP_CREDIT_W+:RSP_CREDIT_W] = RSP_CREDIT_W'(cred[s]);
      iss_rsv[s] = iss_ok[s] && pct(pct_iss);
    end
    aux_ready = pct(pct_aux_ready);
  endtask

  // Observe the outputs of this cycle and update the models
  task automatic observe();
    bit [MAX_PARTS-1:0] exp_avail;

    // Allocation status reflects the previous cycle
    for (int p = 0; p < MAX_PARTS; p++)
      exp_avail[p] = (p < NUM_PARTS) && exp_free_valid && (part_prev[p] < quota[p]);
    if (ms_free_valid !== exp_free_valid) fail("ms_free_valid differs from the model");
    if (ms_part_avail !== exp_avail)
      fail($sformatf("ms_part_avail %b, model %b", ms_part_avail, exp_avail));
    if (ms_free_valid && mv[ms_free_idx] && !(ma_valid && ma_new && ma_idx == ms_free_idx))
      fail("free entry is in use");

    // Lookup results of the previous cycle, then events forwarded to operations in flight
    foreach (flight[i]) begin
      if (flight[i].lcyc + 1 == cyc && flight[i].queued) begin
        flight_t f = flight[i];
        if (lk_ms_hit !== f.exp_hit)
          fail($sformatf("lk_ms_hit %b, model %b", lk_ms_hit, f.exp_hit));
        if (f.exp_hit && lk_ms_idx != f.exp_idx) fail("lk_ms_idx differs from the model");
        if (lk_ms_way_lock !== f.exp_lock)
          fail($sformatf("lk_ms_way_lock %h, model %h", lk_ms_way_lock, f.exp_lock));
        if (f.exp_hit && lk_ms_full !== f.exp_full)
          fail($sformatf("lk_ms_full %b, model %b", lk_ms_full, f.exp_full));
        flight[i].hit  = lk_ms_hit;
        flight[i].idx  = lk_ms_idx;
        flight[i].pend = lk_ms_pend;
        flight[i].mok  = lk_ms_merge_ok;
        flight[i].full = lk_ms_full;
        flight[i].lock = flight[i].lock | lk_ms_way_lock;
      end
      if (cyc > flight[i].lcyc && cyc < flight[i].lcyc + COMMIT_DELAY && flight[i].hit) begin
        if (ev_ms_free_valid && ev_ms_free_idx == flight[i].idx) flight[i].hit = 0;
        if (ev_ms_fill_valid && ev_ms_fill_idx == flight[i].idx) begin
          flight[i].pend &= ev_ms_fill_half ? 4'b0011 : 4'b1100;
          flight[i].mok[ev_ms_fill_half] = 0;
        end
      end
    end

    // Events, against the state before this cycle's commit
    if (ev_ms_fill_valid) begin
      int e = ev_ms_fill_idx;
      int h = ev_ms_fill_half;
      // A read that joins in this cycle reopens the half until its next fill event
      if (new_reader(e, h) != 0) n_late_merge++;
      mreopen[e][h] = new_reader(e, h) != 0;
      if (!mv[e] || !mfetch[e][h]) fail("fill event for a half that was not fetched");
      if (merr[e][h]) fail("fill event for a half whose read failed");
      if (fill_out[ml[e]][h] != 0) fail("fill event before the fill is in the array");
      if (mreaders[e][h] - new_reader(e, h) != 0) fail("fill event while reads still wait");
    end
    if (ev_ms_free_valid) begin
      int e = ev_ms_free_idx;
      if (!mv[e]) fail("free event for an idle entry");
      if (ev_ms_free_set !== line_addr[ml[e]][SET_W-1:0]) fail("free event names another set");
      if (ev_ms_free_way !== WAY_W'(mway[e])) fail("free event names another way");
      if (ev_ms_free_err !== {merr[e][1], merr[e][0]})
        fail($sformatf(
             "free event error halves %b, model %b%b", ev_ms_free_err, merr[e][1], merr[e][0]));
      if (ev_ms_free_err != 2'b00) n_free_err++;
      if (mreaders[e][0] + mreaders[e][1] - new_reader(e, 0) - new_reader(e, 1) != 0)
        fail("entry freed with waiting reads");
      for (int h = 0; h < 2; h++)
      if (merr[e][h] && !mrep_done[e][h])
        fail($sformatf("entry freed before the repair of its half %0d committed", h));
      for (int h = 0; h < 2; h++)
      if (mfetch[e][h] && !merr[e][h] && !(commit_fetch[h] && commit_fetch_e == e) && fill_out[ml[e]][h] != 0)
        fail("entry freed before its fill");
      if (commit_merge_valid && commit_merge_e == e) begin
        n_stale++;
      end else begin
        mv[e] = 0;
        part_cnt[mpart[e]]--;
        live_cnt--;
      end
    end
    foreach (head_state[l]) begin
      if (head_state[l] == HEAD_WAIT_MSHR && ev_ms_free_valid && ev_ms_free_idx == head_idx[l])
        head_state[l] = HEAD_IDLE;
      if (head_state[l] == HEAD_WAIT_RES && ms_free_valid && ms_part_avail[lq[l][0].part])
        head_state[l] = HEAD_IDLE;
      if (head_state[l] == HEAD_WAIT_TIME && head_until[l] <= cyc) head_state[l] = HEAD_IDLE;
    end

    // Memory reads
    if (rd_valid && rd_ready) begin
      mem_rd_t m;
      int e = rd_id[MEM_ID_W-1:1];
      int h = rd_id[0];
      if (rd_id >= 2 * NUM_MSHRS) fail("read ID out of range");
      if (mem_busy[rd_id]) fail("read ID already in flight");
      if (!mv[e] || !mfetch[e][h]) fail("memory read for a half that was not fetched");
      if (rd_line != line_addr[ml[e]] || rd_half != h[0] || rd_part != mpart[e])
        fail("memory read fields differ from the entry");
      m.id  = rd_id;
      m.l   = ml[e];
      m.h   = h;
      m.due = cyc + $urandom_range(mem_lat_min, mem_lat_max);
      mem_q.push_back(m);
      mem_busy[rd_id] = 1;
      mem_inflight++;
      if (mem_inflight > mem_inflight_max) mem_inflight_max = mem_inflight;
    end
    if (mr_valid && !mr_ready) n_beat_stall++;
    if (mr_valid && mr_ready) begin
      int e = mr_id[MEM_ID_W-1:1];
      int h = mr_id[0];
      if (n_beats == 0) beats_first = cyc;
      beats_last = cyc;
      if (n_beats == 2 * n_lines - 1) beats_burst_last = cyc;
      n_beats++;
      mem_busy[mr_id] = 0;
      mem_inflight--;
      mr_hold = 0;
      if (mr_err) begin
        n_mr_err++;
        merr[e][h] = 1;
        fill_out[ml[e]][h]--;
      end
    end
    // The error address names the half whose read failed
    if (err_valid) begin
      bit known = 0;
      if (line_of_addr.exists(err_addr[ADDR_W-1:7]) && err_addr[5:0] == 0) begin
        int l = line_of_addr[err_addr[ADDR_W-1:7]];
        for (int e = 0; e < NUM_MSHRS; e++)
        if (mv[e] && ml[e] == l && merr[e][err_addr[6]]) known = 1;
      end
      if (!known) fail($sformatf("error event for %h, which is not a failed half", err_addr));
      n_err_event++;
    end

    // Data-array operations
    if (mop_valid && mop_ready) begin
      mrs_t r;
      int   e = mop_tag;
      int   h = mop_half;
      int   l = ml[e];
      if (!mv[e]) fail("data-array operation for an idle entry");
      if (mop_line != line_addr[l] || mop_set != line_addr[l][SET_W-1:0] || mop_way != mway[e])
        fail("data-array operation fields differ from the entry");
      if (mop_kind == MOP_FILL) begin
        bit [HALF_W-1:0] k = bytes_to_bits(mop_keep);
        if (fill_out[l][h] == 0) fail("fill without a memory read");
        if (mop_keep != mkeep[e][h])
          fail($sformatf("fill keep %h, model %h", mop_keep, mkeep[e][h]));
        if (mop_data != mem_data[l][h] || mop_poison != mem_poison[l][h])
          fail("fill data differ from memory");
        arr_data[l][h]   = (arr_data[l][h] & k) | (mop_data & ~k);
        arr_valid[l][h]  = '1;
        arr_poison[l][h] = mop_poison;
        fill_out[l][h]--;
      end else begin
        if (arr_valid[l][h] != '1) fail("data-array read of a half that is not filled");
        n_mop_read++;
      end
      r.tag = e;
      r.h = h;
      r.data = arr_data[l][h];
      r.poison = arr_poison[l][h];
      r.due = cyc + $urandom_range(1, 5);
      mrs_q.push_back(r);
    end

    // Repairs. An offer names every failed half of its entry not named before, and
    // one entry has one repair outstanding at a time, because its commit names
    // only the entry. A fetch that joins while the offer waits is not in it.
    if (aux_valid && !aux_held) begin
      int e = aux_op[OP_RID_LO+:MSHR_W];
      bit [3:0] restore = 0;
      bit [3:0] partial = 0;
      aux_halves = {merr[e][1] & ~mrep_sent[e][1], merr[e][0] & ~mrep_sent[e][0]};
      if (!mv[e] || aux_halves == 0) fail("repair for an entry without a failed half to repair");
      for (int h = 0; h < 2; h++)
      if (mrep_sent[e][h] && !mrep_done[e][h]) fail("second repair while one is outstanding");
      for (int h = 0; h < 2; h++) begin
        if (aux_halves[h]) begin
          for (int k = 0; k < 2; k++) begin
            bit [31:0] kept = mkeep[e][h][32*k+:32];
            restore[2*h+k] = kept != '1;
            partial[2*h+k] = kept != 0 && kept != '1;
          end
        end
      end
      if (aux_op[OP_CODE_LO+:OPC_W] != OPC_REPAIR || aux_op[OP_SRC_LO+:SRC_W] != SRC_REPAIR)
        fail("repair operation code or source wrong");
      if (aux_op[OP_LINE_LO+:LINE_W] != line_addr[ml[e]] || aux_op[OP_PART_LO+:PART_W] != mpart[e])
        fail("repair line or partition wrong");
      if (aux_op[OP_MASK_LO+:8] != {partial, restore})
        fail($sformatf("repair masks %h, model %h", aux_op[OP_MASK_LO+:8], {partial, restore}));
      if (mrep_count[e] != 0) n_second_repair++;
      mrep_count[e]++;
    end
    if (aux_valid && aux_ready) begin
      op_t op;
      int  e = aux_op[OP_RID_LO+:MSHR_W];
      for (int h = 0; h < 2; h++) if (aux_halves[h]) mrep_sent[e][h] = 1;
      rep_pending++;
      op.kind = KIND_REPAIR;
      op.e = e;
      op.src = SRC_REPAIR;
      op.rid = e;
      op.mask = {62'd0, aux_halves};
      rep_q[ml[e]].push_back(op);
    end
    aux_held = aux_valid && !aux_ready;

    // Responses
    if (ms_rsv !== (ms_rsp_valid ? (NUM_SRCS'(1) << ms_rsp_src) : '0))
      fail("ms_rsv does not match the response");
    for (int s = 0; s < NUM_SRCS; s++)
      if (ms_rsv[s] && cred[s] - iss_rsv[s] < 1) fail("response space taken without credit");
    if (ms_rsp_valid) begin
      reader_t r;
      int s = ms_rsp_src;
      int id = ms_rsp_rid;
      if (s >= NUM_SRCS) fail("response to an unknown source");
      r = sb[s][id];
      if (!r.valid) fail($sformatf("response to source %0d RID %0d that is not waiting", s, id));
      if (r.life != mlife[r.e] || !mv[r.e]) fail("response from a reused entry");
      if (ms_rsp_err !== merr[r.e][r.h])
        fail($sformatf("response error %b, model %b", ms_rsp_err, merr[r.e][r.h]));
      if (!ms_rsp_err) begin
        if (ms_rsp_data !== r.data)
          fail($sformatf("response data wrong for source %0d RID %0d", s, id));
        if (ms_rsp_poison !== r.poison) fail("response poison wrong");
        if (r.poison != 0) n_poison_rsp++;
      end else begin
        n_err_rsp++;
      end
      sb[s][id].valid = 0;
      sb_count--;
      mreaders[r.e][r.h]--;
      release_rid(s, id);
      n_rsp++;
    end
    // The ordering queue may issue next cycle when this cycle leaves two credits
    for (int s = 0; s < NUM_SRCS; s++) begin
      iss_ok[s] = cred[s] - int'(iss_rsv[s]) >= 2;
      cred[s]   = cred[s] - int'(iss_rsv[s]) - int'(ms_rsv[s]);
      if (cred[s] < 0) fail("port credit below zero");
      if (cred[s] < credit_cap[s] && pct(pct_drain)) cred[s]++;
    end

    // Expected lookup result for an operation launched this cycle
    if (flight.size() > 0 && flight[$].lcyc == cyc) begin
      int l = flight[$].l;
      flight[$].exp_hit = 0;
      flight[$].exp_idx = 0;
      flight[$].exp_full = 0;
      flight[$].exp_lock = '0;
      flight[$].lock = '0;
      flight[$].hit = 0;
      for (int e = 0; e < NUM_MSHRS; e++) begin
        if (!mv[e]) continue;
        // The commit stage's allocation of this cycle and an entry retiring now are
        // left out of the answer
        if (ma_valid && ma_new && int'(ma_idx) == e) continue;
        if (ev_ms_free_valid && int'(ev_ms_free_idx) == e) continue;
        if (ml[e] == l) begin
          flight[$].exp_hit  = 1;
          flight[$].exp_idx  = e;
          flight[$].exp_full = {mreaders[e][1] == LIST_SLOTS, mreaders[e][0] == LIST_SLOTS};
        end
        if (set_of(ml[e]) == set_of(l)) flight[$].exp_lock[mway[e]] = 1;
      end
      // The pipeline forwards the way of this cycle's allocation to the new operation
      if (ma_valid && ma_new && ma_line[SET_W-1:0] == line_addr[l][SET_W-1:0])
        flight[$].lock[ma_way] = 1;
    end
  endtask

  // Stimulus and checks
  task automatic do_reset();
    rst_n = 0;
    lk_valid = 0;
    ma_valid = 0;
    rd_ready = 0;
    mr_valid = 0;
    mop_ready = 0;
    mrs_valid = 0;
    aux_ready = 0;
    cmt_valid = 0;
    iss_rsv = '0;
    rsp_credit = '0;
    repeat (3) @(negedge clk);
    rst_n = 1;
  endtask

  bit done;

  function automatic bit idle();
    if (ops_done != ops_made || ops_made < n_ops) return 0;
    if (sb_count != 0 || live_cnt != 0 || flight.size() != 0 || rep_pending != 0) return 0;
    return 1;
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    configure();
    reset_models(0);
    make_lines();
    cyc = 0;
    stream_next = 0;
    mem_inflight_max = 0;
    {ops_made, ops_done, n_alloc, n_merge, n_merge_fetch, n_hit, n_write, n_evict} = '0;
    {n_err_rsp, n_repair, n_rsp, n_stale, n_poison_rsp, n_beats, n_mop_read, n_late_merge, n_beat_stall, n_err_event, n_mr_err, n_full} = '0;
    {n_fetch, n_fetch_full, n_join_beside_full, n_both_full, n_reopen_wait, n_second_repair} = '0;
    do_reset();
    done = 0;
    while (!done) begin
      if (cyc == reset_at) begin
        // Reset in mid-traffic: memory, data array and ports go back with the slice
        for (int s = 0; s < NUM_SRCS; s++)
        for (int r = 0; r < NUM_RIDS; r++) if (sb[s][r].valid) ops_done++;
        begin
          int queued = 0;
          for (int l = 0; l < n_lines; l++) queued += lq[l].size();
          ops_done += queued;
        end
        do_reset();
        reset_models(1);
        n_err_event = 0;
        n_mr_err = 0;
        ops_made = ops_done;
        reset_at = -1;
      end
      drive();
      #1;
      observe();
      generate_ops();
      @(negedge clk);
      cyc++;
      if (idle()) done = 1;
      if (cyc > watchdog)
        fail($sformatf(
             "watchdog: %0d of %0d operations done, %0d reads waiting, %0d entries live",
             ops_done,
             n_ops,
             sb_count,
             live_cnt
             ));
    end
    if (n_rsp == 0) fail("no read was answered");
    if (n_err_event != n_mr_err)
      fail($sformatf("%0d error events for %0d failed reads", n_err_event, n_mr_err));
    case (test_name)
      "merge":
      if (n_merge < 100 || n_merge_fetch < 10 || n_late_merge == 0 || n_full == 0)
        fail("too few merges, late merges or full lists");
      "fetch_only":
      if (n_fetch < 50 || n_fetch_full < 5)
        fail($sformatf("%0d atomic fetches, %0d beside a full list", n_fetch, n_fetch_full));
      "half_full": begin
        // Every group fills both lists and sends its fifth read back
        $display(
            "half_full: %0d groups, %0d reads joined beside a full list, %0d entries with both lists full, %0d reads sent back on a full list",
            n_ops / 10, n_join_beside_full, n_both_full, n_full);
        if (n_both_full != n_ops / 10 || n_join_beside_full != 4 * n_both_full || n_full < n_ops / 10)
          fail("a group did not fill both lists of its miss");
      end
      "credit": if (n_write < 100 || n_mop_read < 20) fail("too few writes or deferred answers");
      "error":
      if (n_repair == 0 || n_err_rsp == 0 || n_err_event == 0 || n_free_err == 0)
        fail("no memory read error was seen");
      "poison": if (n_poison_rsp == 0) fail("no poisoned response was seen");
      "stream": begin
        // Memory beats per cycle from the first beat to the last, which is paced by
        // the one lookup per cycle that the commit model offers
        real rate;
        rate = real'(n_beats - 1) / real'(beats_last - beats_first);
        $display("stream: %0d beats in %0d cycles, %0.3f per cycle", n_beats,
                 beats_last - beats_first, rate);
        if (n_beat_stall != 0) fail($sformatf("read data held back in %0d cycles", n_beat_stall));
        // The 90 % target holds for 128 entries, and a smaller build must fill every entry
        if (NUM_MSHRS >= 128 && rate < 0.9)
          fail($sformatf("memory read rate %0.3f below 0.9 beats per cycle", rate));
        if (NUM_MSHRS < 128 && mem_inflight_max != 2 * NUM_MSHRS)
          fail($sformatf("at most %0d reads in flight", mem_inflight_max));
      end
      "backlog", "backlog_err": begin
        // The answer path takes one read a cycle and every half has four, so the
        // beats outrun it. R may give way to one deferred answer between two beats,
        // which with the array always ready leaves at least one beat in two cycles,
        // less the read data buffer filling up. Fetches repeated after an error
        // come after the burst and are not counted.
        longint span;
        span = beats_burst_last - beats_first + 1;
        $display(
            "%s: %0d beats of the burst in %0d cycles, %0d cycles held back, %0d deferred answers, %0d error responses",
            test_name, 2 * n_lines, span, n_beat_stall, n_mop_read, n_err_rsp);
        if (mem_inflight_max != 2 * n_lines)
          fail($sformatf("at most %0d reads in flight", mem_inflight_max));
        if (n_mop_read == 0) fail("no fill found the answer slots taken");
        if (2 * (2 * n_lines + 4) < span) fail("read data held back behind the answers");
        if (test_name == "backlog_err" && (n_err_rsp == 0 || n_repair == 0))
          fail("no memory read error was seen");
      end
      "error_late_half":
      if (n_second_repair == 0) fail("no failed half joined an entry after its first repair");
      "late_merge_write":
      if (n_late_merge < 10 || n_reopen_wait == 0)
        fail($sformatf(
             "%0d reads joined a closing half, %0d writes waited for them",
             n_late_merge,
             n_reopen_wait
             ));
      "inflight":
      if (mem_inflight_max != 2 * NUM_MSHRS)
        fail($sformatf("at most %0d reads in flight", mem_inflight_max));
      default: ;
    endcase
    $display(
        "PASS %s: %0d cycles, %0d responses, %0d allocations, %0d merges (%0d adding a fetch), %0d hits, %0d writes, %0d evicts, %0d error responses, %0d repairs (%0d after another of the entry), %0d merges at the free event, %0d at the fill event (%0d writes waited for them), %0d full lists, %0d data-array reads, %0d reads in flight at most",
        test_name, cyc, n_rsp, n_alloc, n_merge, n_merge_fetch, n_hit, n_write, n_evict, n_err_rsp,
        n_repair, n_second_repair, n_stale, n_late_merge, n_reopen_wait, n_full, n_mop_read,
        mem_inflight_max);
    $finish;
  end

endmodule
