// Unit testbench of the write-back buffer and the memory-port scheduler together
module tb_wbb;

  parameter int CAPACITY_KIB = 1024;
  parameter int NUM_WAYS = 16;
  parameter int NUM_PORTS = 8;
  parameter int NUM_MSHRS = 128;
  parameter int NUM_PARTS = 8;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  localparam int READ_IDS = 2 * NUM_MSHRS;
  localparam longint WRITE_BASE = 64'h100_0000;
  localparam longint READ_BASE = 64'h200_0000;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Configuration
  logic [MAX_PARTS*QUOTA_W-1:0] cfg_wb_quota;
  logic [MAX_PARTS*WEIGHT_W-1:0] cfg_mem_weight;

  // Tag pipeline and data array side of the buffer
  logic lk_valid;
  logic [LINE_W-1:0] lk_line;
  wire lk_wb_hit;
  wire wb_free_valid;
  wire [WBB_W-1:0] wb_free_idx;
  wire [MAX_PARTS-1:0] wb_part_avail;
  wire [MAX_PARTS-1:0] wb_part_zero;
  wire wb_host_avail;
  wire [MAX_PARTS-1:0] wb_mnt_avail;
  wire wb_rsv_mnt;
  wire wb_rsv_room;
  wire rv_host_hold;
  wire rv_host_end;
  wire rv_mnt_hold;
  wire rv_mnt_end;
  logic [1:0] rec_kind;  // the allocation wish is a plain one, a host half or a step
  logic rec_none;  // the waiter's record is a NONE send-back, which takes nothing
  logic wa_want;
  wire wa_valid;
  wire [WBB_W-1:0] wa_idx;
  logic [LINE_W-1:0] wa_line;
  logic [PART_W-1:0] wa_part;
  logic [3:0] wa_sectors;
  logic [127:0] wa_strb;
  logic wa_direct;
  logic [HALF_W-1:0] wa_data;
  logic [POISON_W-1:0] wa_poison;
  logic vd_valid;
  logic [WBB_W-1:0] vd_idx;
  logic [1:0] vd_sector;
  logic [SECTOR_W-1:0] vd_data;
  logic [3:0] vd_poison;
  wire ev_wb_done_valid;
  wire [LINE_W-1:0] ev_wb_done_line;
  wire err_valid;
  wire [ADDR_W-1:0] err_addr;

  // Between the two units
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

  // MSHR side of the scheduler
  logic rd_valid;
  wire rd_ready;
  logic [MEM_ID_W-1:0] rd_id;
  logic [LINE_W-1:0] rd_line;
  logic rd_half;
  logic [PART_W-1:0] rd_part;
  wire mr_valid;
  logic mr_ready;
  wire [MEM_ID_W-1:0] mr_id;
  wire [MEM_DATA_W-1:0] mr_data;
  wire [POISON_W-1:0] mr_poison;
  wire mr_err;
  wire st_rbeat_valid;
  wire [PART_W-1:0] st_rbeat_part;
  wire st_wbeat_valid;
  wire [PART_W-1:0] st_wbeat_part;

  // Memory AXI
  wire m_awvalid;
  logic m_awready;
  wire [MEM_ID_W-1:0] m_awid;
  wire [ADDR_W-1:0] m_awaddr;
  wire [7:0] m_awlen;
  wire [2:0] m_awsize;
  wire [1:0] m_awburst;
  wire m_wvalid;
  logic m_wready;
  wire [MEM_DATA_W-1:0] m_wdata;
  wire [63:0] m_wstrb;
  wire [POISON_W-1:0] m_wuser;
  wire m_wlast;
  logic m_bvalid;
  wire m_bready;
  logic [MEM_ID_W-1:0] m_bid;
  logic [1:0] m_bresp;
  wire m_arvalid;
  logic m_arready;
  wire [MEM_ID_W-1:0] m_arid;
  wire [ADDR_W-1:0] m_araddr;
  wire [7:0] m_arlen;
  wire [2:0] m_arsize;
  wire [1:0] m_arburst;
  logic m_rvalid;
  wire m_rready;
  logic [MEM_ID_W-1:0] m_rid;
  logic [MEM_DATA_W-1:0] m_rdata;
  logic [1:0] m_rresp;
  logic [POISON_W-1:0] m_ruser;
  logic m_rlast;

  // The tag pipeline takes the offered entry in the cycle it decides to. A host half or a
  // step that is sent back for want of an entry reserves the next one, and keeps it through
  // NONE send-backs until a record that takes an entry.
  localparam logic [1:0] REC_PLAIN = 2'd0;
  localparam logic [1:0] REC_HOST = 2'd1;
  localparam logic [1:0] REC_STEP = 2'd2;

  assign wa_valid = wa_want && !rec_none && wb_free_valid &&
      ((wa_direct || rec_kind == REC_HOST) ? wb_host_avail :
       (rec_kind == REC_STEP && wb_rsv_mnt) ? wb_mnt_avail[wa_part] : wb_part_avail[wa_part]);
  assign wa_idx = wb_free_idx;
  assign rv_host_hold = wa_want && rec_kind == REC_HOST && !wa_valid && !rec_none;
  assign rv_host_end = wa_want && rec_kind == REC_HOST && wa_valid;
  assign rv_mnt_hold = wa_want && rec_kind == REC_STEP && !wa_valid && !rec_none;
  assign rv_mnt_end = wa_want && rec_kind == REC_STEP && wa_valid && wb_rsv_mnt;

  dsy_wbb #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS)
  ) u_wbb (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_wb_quota(cfg_wb_quota),
      .lk_valid(lk_valid),
      .lk_line(lk_line),
      .lk_wb_hit(lk_wb_hit),
      .wb_free_valid(wb_free_valid),
      .wb_free_idx(wb_free_idx),
      .wb_part_avail(wb_part_avail),
      .wb_part_zero(wb_part_zero),
      .wb_host_avail(wb_host_avail),
      .wb_host_next(),
      .wb_mnt_avail(wb_mnt_avail),
      .wb_rsv_mnt(wb_rsv_mnt),
      .wb_rsv_room(wb_rsv_room),
      .rv_host_hold(rv_host_hold),
      .rv_host_end(rv_host_end),
      .rv_mnt_hold(rv_mnt_hold),
      .rv_mnt_part(wa_part),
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
      .vd_valid(vd_valid),
      .vd_idx(vd_idx),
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
      .b_next_valid(m_bvalid && m_bready),
      .b_next_id(m_bid),
      .ev_wb_done_valid(ev_wb_done_valid),
      .ev_wb_done_line(ev_wb_done_line),
      .err_valid(err_valid),
      .err_addr(err_addr)
  );

  dsy_mem_sched #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS)
  ) u_mem_sched (
      .clk(clk),
      .rst_n(rst_n),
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

  //--------------------------------------------------------------------------
  // Test knobs
  //--------------------------------------------------------------------------
  string test_name;
  int wb_total;  // write-backs to issue
  int wb_pct;  // chance per cycle that the tag pipeline wants an entry
  int line_pool;  // distinct write-back lines
  int rd_total;  // reads to issue
  int rd_pct;
  int active_parts;
  int mem_lat_min;
  int mem_lat_max;
  int b_lat_min;
  int b_lat_max;
  int arready_pct;
  int awready_pct;
  int wready_pct;
  int mr_ready_pct;
  int b_err_pct;
  int r_err_pct;
  int poison_pct;
  int host_pct;  // chance that an allocation is a host half of partition 0 for memory
  int host_quota;  // partition 0's quota in the host tests, 0 for the default
  int quota_churn;  // change write-back quotas under traffic
  int share_cycles;  // measure memory shares over this many cycles
  int split_beats;  // even partitions write one beat, odd partitions two
  int port_pct;  // when set, the memory takes one AR or W beat a cycle at this rate
  int inflight_cycles;  // measure reads in flight over this many cycles
  int reset_at;  // reset in mid traffic at this cycle
  int rsv_test;  // a host half and a step wait for entries under a partition 0 stream
  int none_pct;  // chance that a waiter's record is a NONE send-back
  bit step_waits_room;  // the step holding the reservation records only once room is kept
  int zero_churn;  // set the last partition's quota to zero and back under traffic
  int stream_part;  // the partition of most plain write-backs in the reservation tests
  int step_part;  // the step's partition when not negative
  longint quota_changed_at;
  longint watchdog;

  //--------------------------------------------------------------------------
  // Independent model state
  //--------------------------------------------------------------------------
  typedef struct {
    longint line;
    int part;
    logic [127:0] strb;
    logic [1023:0] data;
    logic [15:0] poison;
  } wb_rec_t;

  wb_rec_t wb_recs[int];
  int wb_by_line[longint][$];  // write-backs in allocation order, not yet seen on W
  int wb_outstanding[longint];  // allocated and not yet answered by a B at the buffer
  int wb_issued;
  int wb_written;
  int wb_answered;
  int entry_part[int];
  bit entry_host[int];
  int host_used;
  int host_wait;
  int host_halves;
  int data_occ[MAX_PARTS];
  int slot_occ[MAX_PARTS];

  // Reservations as the interface specification states them, and the two waiters
  bit m_rsv_host;
  bit m_rsv_mnt;
  int m_rsv_mnt_part;
  bit m_host_first;
  bit hh_active;  // a host half is waiting
  bit hh_room_seen;  // room was kept for it since its last record
  longint hh_due;  // cycle of its next record
  bit mt_active;
  bit mt_room_seen;
  int mt_part;
  longint mt_due;
  longint mt_room_at;
  int rsv_holds;
  int rsv_nones;
  int rsv_room_zero;
  int rsv_room_foreign;
  bit rsv_wait_buffer;
  bit rsv_room_prev;
  int rsv_takes;

  typedef struct {
    longint due;
    int entry;
    int sector;
    logic [255:0] data;
    logic [3:0] poison;
  } vd_item_t;
  vd_item_t vd_q[$];

  // Memory write side
  typedef struct {
    int id;
    longint line;
    int half;
    int len;
  } aw_item_t;
  typedef struct {
    logic [511:0] data;
    logic [63:0] strb;
    logic [7:0] user;
    logic last;
  } w_item_t;
  typedef struct {
    longint due;
    int id;
    logic [1:0] resp;
  } b_item_t;
  aw_item_t aw_q[$];
  w_item_t w_q[$];
  b_item_t b_q[$];
  int mem_open_writes[longint];
  longint awid_line[int];
  int awid_seq[int];
  logic awid_err[int];
  bit b_cur;

  // Memory read side and the MSHR model
  typedef struct {
    longint line;
    int half;
    int part;
    bit issued;
  } rd_rec_t;
  typedef struct {
    longint due;
    int id;
    logic [511:0] data;
    logic [7:0] user;
    logic [1:0] resp;
  } r_item_t;
  rd_rec_t rd_recs[int];
  r_item_t r_q[$];
  int id_pool[MAX_PARTS][$];
  int rd_issued;
  int rd_answered;
  bit r_cur;
  int rr_part;

  // Measurements
  longint cycle;
  longint ar_total;
  longint r_total;
  longint share_count[MAX_PARTS];
  longint share_window;
  longint inflight_sum;
  longint inflight_min;
  longint inflight_samples;
  longint w_beats;
  longint st_wbeats;
  longint last_progress;

  // Expectations for the next cycle
  bit exp_lk_valid;
  bit exp_lk_hit;
  bit exp_ev_valid;
  longint exp_ev_line;
  bit exp_err_valid;
  longint exp_err_line;
  logic [MAX_PARTS-1:0] exp_avail;
  logic [MAX_PARTS-1:0] exp_mnt_avail;
  logic [MAX_PARTS-1:0] exp_zero;
  bit exp_host_avail;
  bit exp_st_r;
  int exp_st_r_part;
  int checks_armed;

  //--------------------------------------------------------------------------
  // Helpers
  //--------------------------------------------------------------------------
  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic logic [255:0] rand256();
    logic [255:0] v;
    for (int i = 0; i < 8; i++) v[i*32+:32] = $urandom;
    return v;
  endfunction

  // Contents of the read region, a fixed function of the address
  function automatic logic [511:0] mem_read_data(longint line, int half);
    logic [511:0] v;
    for (int i = 0; i < 16; i++) begin
      v[i*32+:32] = 32'(line * 32'h9E37_79B1) ^ 32'(half * 32'h85EB_CA6B) ^ 32'(i * 32'hC2B2_AE35);
    end
    return v;
  endfunction

  function automatic int quota_of(int p);
    return int'(cfg_wb_quota[p*QUOTA_W+:QUOTA_W]);
  endfunction

  task automatic fail(string msg);
    $fatal(1, "FAIL %s cycle %0d: %s", test_name, cycle, msg);
  endtask

  //--------------------------------------------------------------------------
  // Model reset, also used for a reset in mid traffic
  //--------------------------------------------------------------------------
  task automatic model_reset();
    wb_by_line.delete();
    wb_outstanding.delete();
    entry_part.delete();
    entry_host.delete();
    host_used = 0;
    host_wait = 0;
    m_rsv_host = 0;
    m_rsv_mnt = 0;
    m_rsv_mnt_part = 0;
    m_host_first = 0;
    hh_active = 0;
    hh_room_seen = 0;
    mt_active = 0;
    mt_room_seen = 0;
    quota_changed_at = 0;
    vd_q.delete();
    aw_q.delete();
    w_q.delete();
    b_q.delete();
    mem_open_writes.delete();
    awid_line.delete();
    awid_seq.delete();
    awid_err.delete();
    rd_recs.delete();
    r_q.delete();
    for (int p = 0; p < MAX_PARTS; p++) begin
      data_occ[p] = 0;
      slot_occ[p] = 0;
      id_pool[p].delete();
    end
    // Read IDs are shared out among the active partitions
    for (int id = 0; id < READ_IDS; id++) begin
      id_pool[id%active_parts].push_back(id);
    end
    b_cur = 0;
    r_cur = 0;
    exp_lk_valid = 0;
    exp_ev_valid = 0;
    exp_err_valid = 0;
    exp_st_r = 0;
    checks_armed = 0;
    rr_part = 0;
  endtask

  task automatic drive_idle();
    lk_valid <= 1'b0;
    lk_line <= '0;
    wa_want <= 1'b0;
    rec_kind <= REC_PLAIN;
    rec_none <= 1'b0;
    wa_line <= '0;
    wa_part <= '0;
    wa_sectors <= '0;
    wa_strb <= '0;
    wa_direct <= 1'b0;
    wa_data <= '0;
    wa_poison <= '0;
    vd_valid <= 1'b0;
    vd_idx <= '0;
    vd_sector <= '0;
    vd_data <= '0;
    vd_poison <= '0;
    rd_valid <= 1'b0;
    rd_id <= '0;
    rd_line <= '0;
    rd_half <= 1'b0;
    rd_part <= '0;
    mr_ready <= 1'b0;
    m_awready <= 1'b0;
    m_wready <= 1'b0;
    m_arready <= 1'b0;
    m_bvalid <= 1'b0;
    m_bid <= '0;
    m_bresp <= '0;
    m_rvalid <= 1'b0;
    m_rid <= '0;
    m_rdata <= '0;
    m_rresp <= '0;
    m_ruser <= '0;
    m_rlast <= 1'b0;
  endtask

  //--------------------------------------------------------------------------
  // Checks of the outputs of this cycle against last cycle's expectations
  //--------------------------------------------------------------------------
  task automatic check_outputs();
    if (checks_armed < 2) return;
    if (lk_wb_hit !== (exp_lk_valid && exp_lk_hit)) begin
      fail($sformatf("lk_wb_hit %0b, expected %0b", lk_wb_hit, exp_lk_valid && exp_lk_hit));
    end
    if (ev_wb_done_valid !== exp_ev_valid) begin
      fail($sformatf("ev_wb_done_valid %0b, expected %0b", ev_wb_done_valid, exp_ev_valid));
    end
    if (exp_ev_valid && (longint'(ev_wb_done_line) != exp_ev_line)) begin
      fail($sformatf("ev_wb_done_line %h, expected %h", ev_wb_done_line, exp_ev_line));
    end
    if (err_valid !== exp_err_valid) begin
      fail($sformatf("err_valid %0b, expected %0b", err_valid, exp_err_valid));
    end
    if (exp_err_valid && (err_addr != {exp_err_line[LINE_W-1:0], 7'b0})) begin
      fail($sformatf("err_addr %h for line %h", err_addr, exp_err_line));
    end
    if (wb_part_avail !== exp_avail) begin
      fail($sformatf("wb_part_avail %b, expected %b", wb_part_avail, exp_avail));
    end
    if (wb_part_zero !== exp_zero) begin
      fail($sformatf("wb_part_zero %b, expected %b", wb_part_zero, exp_zero));
    end
    if (wb_host_avail !== exp_host_avail) begin
      fail($sformatf("wb_host_avail %b, expected %b", wb_host_avail, exp_host_avail));
    end
    if (wb_rsv_mnt !== m_rsv_mnt) fail($sformatf("wb_rsv_mnt %b, expected %b", wb_rsv_mnt, m_rsv_mnt));
    if (wb_rsv_room !== (m_rsv_mnt && (exp_mnt_avail[m_rsv_mnt_part] || exp_zero[m_rsv_mnt_part])))
      fail($sformatf(
           "wb_rsv_room %b with the step's reservation %b in partition %0d",
           wb_rsv_room,
           m_rsv_mnt,
           m_rsv_mnt_part
           ));
    if (wb_rsv_room && exp_zero[m_rsv_mnt_part]) rsv_room_zero++;
    // Room of the step that came while its partition had room in its quota, so that the
    // buffer or its table was what it waited for
    if (wb_rsv_room && !rsv_room_prev && rsv_wait_buffer) rsv_room_foreign++;
    rsv_room_prev = wb_rsv_room;
    rsv_wait_buffer = m_rsv_mnt && !wb_rsv_room &&
        data_occ[m_rsv_mnt_part] < quota_of(m_rsv_mnt_part) &&
        slot_occ[m_rsv_mnt_part] < 2 * quota_of(m_rsv_mnt_part);
    if (m_rsv_mnt && wb_mnt_avail !== exp_mnt_avail) begin
      fail($sformatf("wb_mnt_avail %b, expected %b", wb_mnt_avail, exp_mnt_avail));
    end
    if (st_rbeat_valid !== exp_st_r) fail("st_rbeat_valid does not follow AR");
    if (exp_st_r && (int'(st_rbeat_part) != exp_st_r_part)) fail("st_rbeat_part is wrong");
  endtask

  //--------------------------------------------------------------------------
  // Buffer side: allocation, victim data, completions and lookups
  //--------------------------------------------------------------------------
  task automatic observe_buffer();
    bit b_now;
    longint b_line;
    bit ev_now;

    // Allocation
    if (wa_valid) begin
      wb_rec_t rec;
      int seq = wb_issued;
      logic [127:0] dirty;
      dirty = '0;
      for (int s = 0; s < 4; s++) if (wa_sectors[s]) dirty[s*32+:32] = wa_strb[s*32+:32];
      rec.line   = longint'(wa_line);
      rec.part   = int'(wa_part);
      rec.strb   = dirty;
      rec.poison = '0;
      for (int s = 0; s < 4; s++) begin
        vd_item_t item;
        rec.data[s*256+:256] = rand256();
        for (int w = 0; w < 4; w++) rec.poison[s*4+w] = chance(poison_pct);
        // A host half brings its data and poison with the allocation
        if (wa_direct) begin
          rec.data[s*256+:256] = wa_data[(s%2)*256+:256];
          rec.poison[s*4+:4] = wa_poison[(s%2)*4+:4];
        end
        if (wa_sectors[s] && !wa_direct) begin
          item.due = cycle + 1 + $urandom_range(6);
          item.entry = int'(wa_idx);
          item.sector = s;
          item.data = rec.data[s*256+:256];
          item.poison = rec.poison[s*4+:4];
          vd_q.push_back(item);
        end
      end
      wb_recs[seq] = rec;
      wb_by_line[rec.line].push_back(seq);
      if (!wb_outstanding.exists(rec.line)) wb_outstanding[rec.line] = 0;
      wb_outstanding[rec.line]++;
      entry_part[int'(wa_idx)] = rec.part;
      entry_host[int'(wa_idx)] = wa_direct;
      if (wa_direct) begin
        if (rec.part != 0) fail("host half outside partition 0");
        host_used++;
        host_halves++;
        if (host_used > WBB_HOST_SLOTS) fail("more host halves than host slots");
      end
      data_occ[rec.part]++;
      slot_occ[rec.part]++;
      if (data_occ[rec.part] > quota_of(rec.part) && !quota_churn && !zero_churn)
        fail("data entries above quota");
      wb_issued++;
    end

    // Data entry read out
    if (wd_done_valid) begin
      if (!entry_part.exists(int'(wd_done_idx))) fail("completion of an unknown entry");
      data_occ[entry_part[int'(wd_done_idx)]]--;
      entry_part.delete(int'(wd_done_idx));
      if (entry_host[int'(wd_done_idx)]) host_used--;
      entry_host.delete(int'(wd_done_idx));
    end

    // B at the buffer
    b_now = b_valid;
    ev_now = 0;
    exp_err_valid = 0;
    if (b_now) begin
      int id = int'(b_id);
      if (!awid_line.exists(id) || !awid_seq.exists(id))
        fail($sformatf("B for unknown AWID %0d", id));
      b_line = awid_line[id];
      wb_outstanding[b_line]--;
      slot_occ[wb_recs[awid_seq[id]].part]--;
      if (b_err !== awid_err[id]) fail("b_err does not follow BRESP");
      if (wb_outstanding[b_line] == 0) ev_now = 1;
      if (awid_err[id]) begin
        exp_err_valid = 1;
        exp_err_line  = b_line;
      end
      wb_recs.delete(awid_seq[id]);
      awid_seq.delete(id);
      wb_answered++;
    end
    exp_ev_valid = ev_now;
    exp_ev_line = b_line;

    // Lookup answered next cycle with this cycle's changes
    exp_lk_valid = lk_valid;
    exp_lk_hit = wb_outstanding.exists(longint'(lk_line)) &&
        (wb_outstanding[longint'(lk_line)] > 0);

    // Reservations after this cycle's records. A step's reservation that moves to another
    // partition counts as new.
    if (rv_host_hold) begin
      if (!m_rsv_host) m_host_first = 0;
      m_rsv_host = 1;
      rsv_holds++;
    end
    if (rv_host_end) m_rsv_host = 0;
    if (rv_mnt_hold) begin
      if (!m_rsv_mnt || m_rsv_mnt_part != int'(wa_part)) m_host_first = m_rsv_host;
      m_rsv_mnt = 1;
      m_rsv_mnt_part = int'(wa_part);
      rsv_holds++;
    end
    if (rv_mnt_end) m_rsv_mnt = 0;

    // Room per partition next cycle: every reservation of a partition and of the buffer
    // counts against users without one, and an older reservation against a holder
    begin
      int data_all = 0;
      int slot_all = 0;
      int glob_room;
      int room[MAX_PARTS];
      int host_ahead;
      int mnt_ahead;
      for (int p = 0; p < MAX_PARTS; p++) begin
        data_all += data_occ[p];
        slot_all += slot_occ[p];
      end
      glob_room = WBB_ENTRIES - data_all;
      if (WBB_IFT_ENTRIES - slot_all < glob_room) glob_room = WBB_IFT_ENTRIES - slot_all;
      host_ahead = (m_rsv_host && m_host_first) ? 1 : 0;
      mnt_ahead = (m_rsv_mnt && !host_ahead) ? 1 : 0;
      for (int p = 0; p < MAX_PARTS; p++) begin
        int extra;
        room[p] = quota_of(p) - data_occ[p];
        if (2 * quota_of(p) - slot_occ[p] < room[p]) room[p] = 2 * quota_of(p) - slot_occ[p];
        extra = ((p == 0 && m_rsv_host) ? 1 : 0) + ((m_rsv_mnt && m_rsv_mnt_part == p) ? 1 : 0);
        exp_avail[p] = (p < NUM_PARTS) && (room[p] >= 1 + extra) &&
            (glob_room >= 1 + int'(m_rsv_host) + int'(m_rsv_mnt));
        exp_mnt_avail[p] = (p < NUM_PARTS) && (room[p] >= 1 + ((p == 0) ? host_ahead : 0)) &&
            (glob_room >= 1 + host_ahead);
        exp_zero[p] = quota_of(p) == 0;
      end
      exp_host_avail = (host_used < WBB_HOST_SLOTS) &&
          (room[0] >= 1 + ((m_rsv_mnt_part == 0) ? mnt_ahead : 0)) && (glob_room >= 1 + mnt_ahead);
    end
  endtask

  // The two waiters with priority, as the write-back channel and the maintenance engine
  // issue them: a half records again a pipeline length after it sees room, and a step
  // records at every maintenance slot. Once room was kept for either, its next record
  // must take the entry.
  localparam int PIPE_LAT = 5;
  localparam int STEP_INTERVAL = 7;

  task automatic observe_waiters();
    if (wa_want && rec_none) begin
      // A NONE record keeps the reservation and the room kept for it
      rsv_nones++;
      if (rec_kind == REC_HOST) hh_due = cycle + 1;
      else mt_due = cycle + STEP_INTERVAL;
    end else if (wa_want && rec_kind == REC_HOST) begin
      if (rv_host_hold && hh_room_seen) fail("host half sent back again after room was kept for it");
      if (wa_valid) begin
        hh_active = 0;
        rsv_takes++;
      end
      hh_room_seen = 0;
      hh_due = 0;
    end else if (hh_active && m_rsv_host && wb_host_avail && !hh_room_seen) begin
      hh_room_seen = 1;
      hh_due = cycle + PIPE_LAT;
    end
    if (wa_want && rec_none) begin
    end else if (wa_want && rec_kind == REC_STEP) begin
      if (rv_mnt_hold && mt_room_seen && int'(wa_part) == m_rsv_mnt_part &&
          quota_changed_at < mt_room_at)
        fail("step sent back again after room was kept for it");
      if (wa_valid) begin
        mt_active = 0;
        rsv_takes++;
      end
      mt_room_seen = 0;
      mt_due = cycle + STEP_INTERVAL;
    end else if (mt_active && wb_rsv_mnt && wb_mnt_avail[m_rsv_mnt_part]) begin
      if (!mt_room_seen) mt_room_at = cycle;
      mt_room_seen = 1;
    end
  endtask


  // Reservation test: one record a cycle, the waiters first when they are due, and
  // otherwise a plain write-back, mostly of partition 0
  task automatic drive_reserve();
    int part;
    logic [3:0] sectors;
    if (!hh_active && chance(2)) begin
      hh_active = 1;
      hh_due = cycle + 1;
    end
    if (!mt_active && chance(2)) begin
      mt_active = 1;
      mt_part = chance(50) ? 0 : $urandom_range(active_parts - 1);
      if (step_part >= 0) mt_part = step_part;
      mt_due = cycle;
    end
    wa_direct <= 1'b0;
    wa_line <= LINE_W'(WRITE_BASE + $urandom_range(line_pool - 1));
    if (hh_active && hh_due != 0 && cycle >= hh_due) begin
      bit half = 1'($urandom);
      rec_kind <= REC_HOST;
      rec_none <= chance(none_pct);
      wa_want <= 1'b1;
      wa_direct <= 1'b1;
      wa_part <= '0;
      wa_sectors <= half ? 4'b1100 : 4'b0011;
      wa_strb <= half ? {{64{1'b1}}, 64'd0} : {64'd0, {64{1'b1}}};
      wa_data <= {rand256(), rand256()};
      wa_poison <= '0;
    end else if (mt_active && cycle >= mt_due && !(step_waits_room && m_rsv_mnt && !wb_rsv_room))
        begin
      // A set step may be charged to another partition at a later issue, and a partition
      // without a quota has its write-backs charged to partition 0
      if (step_part < 0 && chance(10)) mt_part = $urandom_range(active_parts - 1);
      rec_kind <= REC_STEP;
      rec_none <= chance(none_pct);
      wa_want <= 1'b1;
      wa_part <= (cfg_wb_quota[mt_part*QUOTA_W+:QUOTA_W] == '0) ? '0 : PART_W'(mt_part);
      wa_sectors <= 4'b1111;
      wa_strb <= '1;
    end else if (chance(wb_pct)) begin
      part = chance(70) ? stream_part : $urandom_range(active_parts - 1);
      do sectors = 4'($urandom); while (sectors == 4'd0);
      wa_want <= 1'b1;
      wa_part <= PART_W'(part);
      wa_sectors <= sectors;
      wa_strb <= '1;
    end else begin
      wa_want <= 1'b0;
    end
    // A waiter sent back now records again once room is kept for it
    if (hh_active && hh_due != 0 && cycle >= hh_due) hh_due = 0;
  endtask

  task automatic drive_buffer();
    // Allocation wish for next cycle, on a fresh partition every cycle. A host half is
    // offered again until it is taken, as the write-back channel does, and must not wait
    // for long.
    rec_kind <= REC_PLAIN;
    rec_none <= 1'b0;
    if (rsv_test && wb_issued < wb_total) begin
      drive_reserve();
    end else if (wa_want && wa_direct && !wa_valid) begin
      host_wait++;
      if (host_wait > 5000) fail("host half not taken within 5,000 cycles");
    end else if (wb_issued < wb_total && chance(wb_pct)) begin
      logic [3:0] sectors;
      logic [127:0] strb;
      int part = $urandom_range(active_parts - 1);
      bit direct = chance(host_pct);
      host_wait = 0;
      do sectors = 4'($urandom); while (sectors == 4'd0);
      if (split_beats && part % 2 == 0) begin
        sectors = chance(50) ? {2'b00, sectors[1:0] | 2'b01} : {sectors[3:2] | 2'b01, 2'b00};
      end else if (split_beats) begin
        sectors = sectors | 4'b0101;
      end
      for (int s = 0; s < 4; s++) begin
        logic [31:0] m;
        if (!sectors[s] || chance(50)) m = $urandom;
        else m = '1;
        if (sectors[s] && m == '0) m = 32'h1;
        strb[s*32+:32] = m;
      end

      // A host half of partition 0 writes all 64 bytes of its half
      if (direct) begin
        bit half = 1'($urandom);
        part = 0;
        sectors = half ? 4'b1100 : 4'b0011;
        strb = half ? {{64{1'b1}}, 64'd0} : {64'd0, {64{1'b1}}};
        wa_data <= {rand256(), rand256()};
        for (int w = 0; w < 8; w++) wa_poison[w] <= chance(poison_pct);
      end
      wa_direct <= direct;
      wa_want <= 1'b1;
      wa_part <= PART_W'(part);
      wa_line <= LINE_W'(WRITE_BASE + $urandom_range(line_pool - 1));
      wa_sectors <= sectors;
      wa_strb <= strb;
    end else begin
      host_wait = 0;
      wa_want <= 1'b0;
    end

    // One victim sector a cycle, due ones in random order
    begin
      int due_idx[$];
      for (int i = 0; i < vd_q.size(); i++) if (vd_q[i].due <= cycle) due_idx.push_back(i);
      if (due_idx.size() != 0) begin
        int k = due_idx[$urandom_range(due_idx.size()-1)];
        vd_valid <= 1'b1;
        vd_idx <= WBB_W'(vd_q[k].entry);
        vd_sector <= 2'(vd_q[k].sector);
        vd_data <= vd_q[k].data;
        vd_poison <= vd_q[k].poison;
        vd_q.delete(k);
      end else begin
        vd_valid <= 1'b0;
      end
    end

    // Lookups of lines around the write-back lines
    lk_valid <= chance(70);
    lk_line  <= LINE_W'(WRITE_BASE + $urandom_range(line_pool));

    // The last partition's quota goes to zero and back
    if (zero_churn && chance(1)) begin
      int p = active_parts - 1;
      cfg_wb_quota[p*QUOTA_W+:QUOTA_W] <= (cfg_wb_quota[p*QUOTA_W+:QUOTA_W] == '0) ? QUOTA_W'(2) : '0;
      quota_changed_at = cycle;
    end

    // Quotas change under traffic
    if (quota_churn && chance(2)) begin
      int p = $urandom_range(active_parts - 1);
      cfg_wb_quota[p*QUOTA_W+:QUOTA_W] <= QUOTA_W'($urandom_range(5));
    end
  endtask

  //--------------------------------------------------------------------------
  // Memory: writes
  //--------------------------------------------------------------------------
  task automatic match_writes();
    while (aw_q.size() != 0 && w_q.size() > aw_q[0].len) begin
      aw_item_t aw = aw_q.pop_front();
      int seq;
      wb_rec_t rec;
      logic lo_any;
      logic hi_any;
      b_item_t b;
      if (!wb_by_line.exists(aw.line) || wb_by_line[aw.line].size() == 0) begin
        fail($sformatf("write of line %h with no write-back waiting", aw.line));
      end
      seq = wb_by_line[aw.line].pop_front();
      rec = wb_recs[seq];
      lo_any = |rec.strb[63:0];
      hi_any = |rec.strb[127:64];
      if (lo_any && hi_any) begin
        if (aw.len != 1) fail("line with strobes in both halves not written as two beats");
      end else begin
        if (aw.len != 0) fail("line with strobes in one half written as two beats");
        if (aw.half != (hi_any ? 1 : 0)) fail("one-beat write addresses the wrong half");
      end
      for (int beat = 0; beat <= aw.len; beat++) begin
        w_item_t w = w_q.pop_front();
        int half = (aw.len == 1) ? beat : aw.half;
        if (w.last !== (beat == aw.len)) fail("WLAST wrong");
        if (w.strb !== rec.strb[half*64+:64]) begin
          fail($sformatf(
               "line %h half %0d strobes %h, expected %h",
               aw.line,
               half,
               w.strb,
               rec.strb[half*64+:64]
               ));
        end
        for (int byte_i = 0; byte_i < 64; byte_i++) begin
          if (w.strb[byte_i] && (w.data[byte_i*8+:8] !== rec.data[half*512+byte_i*8+:8])) begin
            fail($sformatf("line %h half %0d byte %0d data wrong", aw.line, half, byte_i));
          end
        end
        for (int word = 0; word < 8; word++) begin
          if ((|w.strb[word*8+:8]) && (w.user[word] !== rec.poison[half*8+word])) begin
            fail($sformatf("line %h half %0d word %0d poison wrong", aw.line, half, word));
          end
        end
      end
      awid_seq[aw.id] = seq;
      awid_err[aw.id] = chance(b_err_pct);
      b.due = cycle + $urandom_range(b_lat_max, b_lat_min);
      b.id = aw.id;
      b.resp = awid_err[aw.id] ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      b_q.push_back(b);
      wb_written++;
      if (share_window > 0) share_count[rec.part] += aw.len + 1;
    end
  endtask

  task automatic observe_memory_writes();
    if (m_awvalid && m_awready) begin
      aw_item_t aw;
      if (m_awsize != 3'd6 || m_awburst != AXI_BURST_INCR || m_awlen > 8'd1) fail("AW shape");
      if (m_awaddr[5:0] != 0 || (m_awlen == 8'd1 && m_awaddr[6])) fail("AW alignment");
      aw.id   = int'(m_awid);
      aw.line = longint'(m_awaddr[ADDR_W-1:7]);
      aw.half = int'(m_awaddr[6]);
      aw.len  = int'(m_awlen);
      if (mem_open_writes.exists(aw.line) && mem_open_writes[aw.line] != 0) begin
        fail($sformatf("write of line %h overtakes an earlier write with no B", aw.line));
      end
      if (awid_line.exists(aw.id) && awid_seq.exists(aw.id)) fail("AWID reused before its B");
      mem_open_writes[aw.line] = 1;
      awid_line[aw.id] = aw.line;
      aw_q.push_back(aw);
    end
    if (m_wvalid && m_wready) begin
      w_item_t w;
      w.data = m_wdata;
      w.strb = m_wstrb;
      w.user = m_wuser;
      w.last = m_wlast;
      w_q.push_back(w);
      w_beats++;
    end
    if (st_wbeat_valid) st_wbeats++;
    match_writes();

    // B handshake
    if (m_bvalid && m_bready) begin
      mem_open_writes[awid_line[int'(m_bid)]] = 0;
      b_cur = 0;
    end
  endtask

  task automatic drive_memory_writes();
    m_awready <= chance(awready_pct);
    if (port_pct > 0) begin
      // One beat a cycle for reads and writes together
      bit token = chance(port_pct);
      bit to_write = m_wvalid && (!m_arvalid || chance(50));
      m_wready  <= token && to_write;
      m_arready <= token && !to_write;
    end else begin
      m_wready <= chance(wready_pct);
    end
    if (!b_cur) begin
      int due_idx[$];
      for (int i = 0; i < b_q.size(); i++) if (b_q[i].due <= cycle) due_idx.push_back(i);
      if (due_idx.size() != 0) begin
        int k = due_idx[$urandom_range(due_idx.size()-1)];
        m_bvalid <= 1'b1;
        m_bid <= MEM_ID_W'(b_q[k].id);
        m_bresp <= b_q[k].resp;
        b_q.delete(k);
        b_cur = 1;
      end else begin
        m_bvalid <= 1'b0;
      end
    end
  endtask

  //--------------------------------------------------------------------------
  // Memory: reads, and the MSHR file that issues them
  //--------------------------------------------------------------------------
  task automatic observe_reads();
    exp_st_r = 0;
    if (rd_valid && rd_ready) begin
      rd_rec_t rec;
      rec.line = longint'(rd_line);
      rec.half = int'(rd_half);
      rec.part = int'(rd_part);
      rec.issued = 0;
      rd_recs[int'(rd_id)] = rec;
      rd_issued++;
    end
    if (m_arvalid && m_arready) begin
      int id = int'(m_arid);
      r_item_t r;
      rd_rec_t rec;
      if (m_arlen != 0 || m_arsize != 3'd6 || m_arburst != AXI_BURST_INCR || m_araddr[5:0] != 0) begin
        fail("AR shape");
      end
      if (!rd_recs.exists(id) || rd_recs[id].issued)
        fail($sformatf("AR with ARID %0d not waiting", id));
      rec = rd_recs[id];
      if (longint'(m_araddr >> 7) != rec.line || int'(m_araddr[6]) != rec.half) begin
        fail($sformatf("AR address %h for ARID %0d", m_araddr, id));
      end
      rec.issued = 1;
      rd_recs[id] = rec;
      r.due = cycle + $urandom_range(mem_lat_max, mem_lat_min);
      r.id = id;
      r.data = mem_read_data(rd_recs[id].line, rd_recs[id].half);
      r.user = chance(poison_pct) ? 8'($urandom) : 8'h00;
      r.resp = chance(r_err_pct) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      r_q.push_back(r);
      ar_total++;
      exp_st_r = 1;
      exp_st_r_part = rd_recs[id].part;
      if (share_window > 0) share_count[rd_recs[id].part]++;
    end
    if (m_rvalid && m_rready) begin
      int id = int'(m_rid);
      if (!mr_valid || mr_id !== m_rid || mr_data !== m_rdata || mr_poison !== m_ruser) begin
        fail("R not passed to the MSHR file");
      end
      if (mr_err !== (m_rresp != AXI_RESP_OKAY)) fail("mr_err does not follow RRESP");
      if (!rd_recs.exists(id) || !rd_recs[id].issued)
        fail($sformatf("R for ARID %0d not issued", id));
      if (mr_data !== mem_read_data(rd_recs[id].line, rd_recs[id].half)) fail("read data wrong");
      id_pool[rd_recs[id].part%active_parts].push_back(id);
      rd_recs.delete(id);
      r_total++;
      rd_answered++;
      r_cur = 0;
    end
    if (mr_valid !== m_rvalid) fail("mr_valid does not follow RVALID");
  endtask

  task automatic drive_reads();
    // Next read, held until taken
    if (!rd_valid || rd_ready) begin
      int pick = -1;
      if (rd_issued < rd_total && chance(rd_pct)) begin
        for (int k = 0; k < active_parts; k++) begin
          int p = (rr_part + k) % active_parts;
          if (pick < 0 && id_pool[p].size() != 0) pick = p;
        end
      end
      if (pick >= 0) begin
        int id = id_pool[pick].pop_front();
        rr_part = (pick + 1) % active_parts;
        rd_valid <= 1'b1;
        rd_id <= MEM_ID_W'(id);
        rd_line <= LINE_W'(READ_BASE + $urandom_range(1 << 20));
        rd_half <= 1'($urandom);
        rd_part <= PART_W'(pick);
      end else begin
        rd_valid <= 1'b0;
      end
    end
    mr_ready <= chance(mr_ready_pct);
    if (port_pct == 0) m_arready <= chance(arready_pct);

    // R beats, due ones in random order
    if (!r_cur) begin
      int due_idx[$];
      for (int i = 0; i < r_q.size(); i++) if (r_q[i].due <= cycle) due_idx.push_back(i);
      if (due_idx.size() != 0) begin
        int k = due_idx[(mem_lat_min==mem_lat_max)?0 : $urandom_range(due_idx.size()-1)];
        m_rvalid <= 1'b1;
        m_rid <= MEM_ID_W'(r_q[k].id);
        m_rdata <= r_q[k].data;
        m_ruser <= r_q[k].user;
        m_rresp <= r_q[k].resp;
        m_rlast <= 1'b1;
        r_q.delete(k);
        r_cur = 1;
      end else begin
        m_rvalid <= 1'b0;
      end
    end
  endtask

  //--------------------------------------------------------------------------
  // One clock edge of the whole environment
  //--------------------------------------------------------------------------
  bit running;
  bit first_access_pending;
  logic [MAX_PARTS*QUOTA_W-1:0] quota_start;
  logic [MAX_PARTS*WEIGHT_W-1:0] weight_start;

  always @(posedge clk) begin
    if (!running) begin
      drive_idle();
      cfg_wb_quota   <= quota_start;
      cfg_mem_weight <= weight_start;

      // An access is offered in the first cycle after reset ends
      if (first_access_pending) begin
        rd_valid <= 1'b1;
        rd_id <= MEM_ID_W'(id_pool[0].pop_front());
        rd_line <= LINE_W'(READ_BASE + $urandom_range(1 << 20));
        rd_half <= 1'($urandom);
        rd_part <= '0;
        first_access_pending = 0;
      end
    end else begin
      check_outputs();
      observe_waiters();
      observe_buffer();
      observe_memory_writes();
      observe_reads();

      if (inflight_cycles > 0 && cycle >= 1000 && cycle < 1000 + inflight_cycles) begin
        inflight_sum += ar_total - r_total;
        inflight_samples++;
        if (ar_total - r_total < inflight_min) inflight_min = ar_total - r_total;
      end
      if (share_window > 0) share_window--;

      drive_buffer();
      drive_memory_writes();
      drive_reads();
      if (checks_armed < 2) checks_armed++;
      cycle++;
    end
  end

  //--------------------------------------------------------------------------
  // Tests
  //--------------------------------------------------------------------------
  task automatic set_defaults();
    wb_total = 0;
    wb_pct = 30;
    line_pool = 64;
    rd_total = 0;
    rd_pct = 50;
    active_parts = 4;
    mem_lat_min = 20;
    mem_lat_max = 80;
    b_lat_min = 10;
    b_lat_max = 60;
    arready_pct = 80;
    awready_pct = 80;
    wready_pct = 80;
    mr_ready_pct = 80;
    b_err_pct = 0;
    r_err_pct = 0;
    poison_pct = 0;
    host_pct = 0;
    host_quota = 0;
    quota_churn = 0;
    share_cycles = 0;
    split_beats = 0;
    port_pct = 0;
    inflight_cycles = 0;
    reset_at = 0;
    rsv_test = 0;
    none_pct = 0;
    step_waits_room = 0;
    zero_churn = 0;
    stream_part = 0;
    step_part = -1;
    watchdog = 400_000;
  endtask

  task automatic configure(string name);
    set_defaults();
    case (name)
      "wb_basic": begin
        wb_total = 200;
        rd_total = 200;
        active_parts = 2;
      end
      "wb_same_line": begin
        // Few lines and slow, reordered B responses, so writes of one line queue up behind each other
        wb_total = 1500;
        wb_pct = 60;
        line_pool = 4;
        b_lat_min = 1;
        b_lat_max = 300;
        awready_pct = 60;
        wready_pct = 60;
        rd_total = 500;
      end
      "wb_one_line": begin
        // One line only, so new write-backs of it often meet the B of the one before
        wb_total = 1000;
        wb_pct = 6;
        line_pool = 1;
        b_lat_min = 1;
        b_lat_max = 12;
        rd_total = 200;
      end
      "wb_random": begin
        wb_total = 3000;
        wb_pct = 70;
        line_pool = 40;
        b_lat_min = 1;
        b_lat_max = 200;
        awready_pct = 50;
        wready_pct = 70;
        rd_total = 3000;
        rd_pct = 60;
        mr_ready_pct = 60;
        poison_pct = 10;
        active_parts = 8;
      end
      "wb_error": begin
        wb_total = 1500;
        wb_pct = 50;
        line_pool = 16;
        b_lat_min = 1;
        b_lat_max = 150;
        b_err_pct = 20;
        r_err_pct = 20;
        poison_pct = 20;
        rd_total = 1500;
      end
      "wb_quota": begin
        wb_total = 3000;
        wb_pct = 80;
        b_lat_min = 50;
        b_lat_max = 250;
        quota_churn = 1;
        rd_total = 500;
      end
      "rd_inflight": begin
        rd_total = 8000;
        rd_pct = 100;
        active_parts = 1;
        mem_lat_min = 200;
        mem_lat_max = 200;
        arready_pct = 100;
        mr_ready_pct = 100;
        inflight_cycles = 4000;
      end
      "mem_share": begin
        // The memory takes an AR every other cycle on average, so it is the bottleneck
        rd_total = 1_000_000;
        rd_pct = 100;
        active_parts = 4;
        mem_lat_min = 60;
        mem_lat_max = 140;
        arready_pct = 50;
        mr_ready_pct = 100;
        share_cycles = 40_000;
      end
      "mem_share_mixed": begin
        // Reads and write-backs from every partition. The memory takes one AR or W beat in
        // most cycles, and the partitions differ in beats per write.
        wb_total = 1_000_000;
        wb_pct = 100;
        rd_total = 1_000_000;
        rd_pct = 100;
        active_parts = 4;
        mem_lat_min = 60;
        mem_lat_max = 140;
        b_lat_min = 10;
        b_lat_max = 40;
        port_pct = 80;
        awready_pct = 100;
        mr_ready_pct = 100;
        split_beats = 1;
        share_cycles = 40_000;
      end
      "wb_host": begin
        // Host halves of partition 0 among victims of every partition, on few lines so
        // that they meet victims of the same line, with poison and slow B responses
        wb_total = 3000;
        wb_pct = 60;
        host_pct = 40;
        line_pool = 8;
        b_lat_min = 1;
        b_lat_max = 200;
        awready_pct = 60;
        wready_pct = 60;
        poison_pct = 20;
        rd_total = 1000;
      end
      "wb_host_tight": begin
        // Partition 0 keeps one entry, as the register rule allows, and the other
        // partitions keep the buffer busy
        wb_total = 3000;
        wb_pct = 90;
        host_pct = 30;
        host_quota = 1;
        line_pool = 16;
        b_lat_min = 20;
        b_lat_max = 250;
        awready_pct = 40;
        wready_pct = 50;
        poison_pct = 10;
        rd_total = 500;
      end
      "wb_reserve": begin
        // Partition 0 keeps one entry and streams write-backs, while a host half and a
        // maintenance step keep coming back for entries
        rsv_test = 1;
        wb_total = 3000;
        wb_pct = 95;
        host_quota = 1;
        line_pool = 16;
        b_lat_min = 5;
        b_lat_max = 80;
        wready_pct = 40;
        rd_total = 200;
      end
      "wb_rsv_room": begin
        // As wb_reserve, with NONE records of both waiters in between, a step that waits
        // for its room as the engine does, and the last partition's quota going to zero
        rsv_test = 1;
        wb_total = 3000;
        wb_pct = 95;
        host_quota = 1;
        line_pool = 16;
        b_lat_min = 5;
        b_lat_max = 80;
        wready_pct = 40;
        rd_total = 200;
        none_pct = 30;
        step_waits_room = 1;
        zero_churn = 1;
      end
      "wb_rsv_full": begin
        // Quotas summing above the buffer: partition 1 may take all 16 entries and fills
        // them, while the step waits in partition 2 with no write of its own, and W data
        // leave slowly. The step's room comes from partition 1's frees.
        rsv_test = 1;
        wb_total = 2000;
        wb_pct = 95;
        host_quota = 1;
        line_pool = 16;
        b_lat_min = 5;
        b_lat_max = 80;
        wready_pct = 15;
        rd_total = 200;
        none_pct = 20;
        step_waits_room = 1;
        stream_part = 1;
        step_part = 2;
      end
      "reset_mid": begin
        wb_total = 1500;
        wb_pct = 60;
        line_pool = 16;
        b_lat_min = 1;
        b_lat_max = 200;
        rd_total = 2000;
        reset_at = 1500 + $urandom_range(1000);
      end
      default: $fatal(1, "FAIL unknown test %s", name);
    endcase
    if (active_parts > NUM_PARTS) active_parts = NUM_PARTS;
  endtask

  // With +reset_low_at_start the first reset is already low at time zero, so the units
  // see no falling edge and clear only at the first clock edge
  bit reset_low_at_start;

  task automatic apply_reset();
    running = 0;
    if (!reset_low_at_start) begin
      rst_n = 1'b1;
      #1;
    end
    reset_low_at_start = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    model_reset();
    first_access_pending = 1;
    @(posedge clk);
    #1;
    rst_n   = 1'b1;
    running = 1;
  endtask

  function automatic bit drained();
    return wb_issued >= wb_total && wb_answered == wb_issued && vd_q.size() == 0 && rd_issued >= rd_total &&
        rd_answered == rd_issued && !rd_valid;
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "wb_basic";
    reset_low_at_start = $test$plusargs("reset_low_at_start");
    configure(test_name);
    running = 0;
    cycle = 0;
    wb_issued = 0;
    wb_written = 0;
    wb_answered = 0;
    host_halves = 0;
    rd_issued = 0;
    rd_answered = 0;
    ar_total = 0;
    r_total = 0;
    w_beats = 0;
    st_wbeats = 0;
    inflight_sum = 0;
    inflight_samples = 0;
    inflight_min = 1 << 30;
    share_window = 0;
    for (int p = 0; p < MAX_PARTS; p++) begin
      quota_start[p*QUOTA_W+:QUOTA_W] = (p < NUM_PARTS) ? QUOTA_W'(WBB_ENTRIES / active_parts) : '0;
      weight_start[p*WEIGHT_W+:WEIGHT_W] = 8'd1;
    end
    if (test_name == "mem_share" || test_name == "mem_share_mixed") begin
      weight_start[0*WEIGHT_W+:WEIGHT_W] = 8'd4;
      weight_start[1*WEIGHT_W+:WEIGHT_W] = 8'd2;

      // Write-back quotas in proportion to the weights, so no partition is held by its own quota
      quota_start[0*QUOTA_W+:QUOTA_W] = QUOTA_W'(WBB_ENTRIES / 2);
      quota_start[1*QUOTA_W+:QUOTA_W] = QUOTA_W'(WBB_ENTRIES / 4);
      quota_start[2*QUOTA_W+:QUOTA_W] = QUOTA_W'(WBB_ENTRIES / 8);
      quota_start[3*QUOTA_W+:QUOTA_W] = QUOTA_W'(WBB_ENTRIES / 8);
    end
    if (host_quota > 0) quota_start[0*QUOTA_W+:QUOTA_W] = QUOTA_W'(host_quota);
    if (test_name == "wb_rsv_full") begin
      quota_start[1*QUOTA_W+:QUOTA_W] = QUOTA_W'(WBB_ENTRIES);
      quota_start[2*QUOTA_W+:QUOTA_W] = QUOTA_W'(2);
    end
    if (rd_total == 0) rd_total = 1;
    first_access_pending = 0;
    apply_reset();

    if (share_cycles > 0) begin
      repeat (2000) @(posedge clk);
      share_window = share_cycles;
      wait (share_window == 0);
      rd_total = rd_issued;
      wb_total = wb_issued;
    end

    if (reset_at > 0) begin
      wait (cycle >= reset_at);
      @(negedge clk);
      $display("reset in mid traffic at cycle %0d, %0d write-backs and %0d reads outstanding",
               cycle, wb_issued - wb_answered, rd_issued - rd_answered);
      wb_total = wb_total - wb_issued;
      wb_issued = 0;
      wb_answered = 0;
      wb_written = 0;
      wb_recs.delete();
      rd_total = rd_total - rd_issued + 1;
      rd_issued = 0;
      rd_answered = 0;
      w_beats = 0;
      st_wbeats = 0;
      apply_reset();
    end

    // Run until everything has drained, or the watchdog fires
    last_progress = cycle;
    while (!drained()) begin
      int answered_before = wb_answered + rd_answered;
      @(posedge clk);
      if (wb_answered + rd_answered != answered_before) last_progress = cycle;
      if (cycle - last_progress > 20_000)
        fail("watchdog: no write or read answered for 20,000 cycles");
      if (cycle > watchdog) begin
        fail($sformatf(
             "watchdog: write-backs %0d/%0d/%0d/%0d, reads %0d/%0d/%0d, victim sectors %0d",
             wb_total,
             wb_issued,
             wb_written,
             wb_answered,
             rd_total,
             rd_issued,
             rd_answered,
             vd_q.size()
             ));
      end
    end
    repeat (20) @(posedge clk);

    // Final checks
    if (wb_written != wb_issued)
      fail($sformatf("%0d writes seen for %0d write-backs", wb_written, wb_issued));
    if (w_beats != st_wbeats) fail("st_wbeat pulses do not match W beats");
    foreach (wb_by_line[line]) if (wb_by_line[line].size() != 0) fail("write-back never written");
    if (rsv_test) begin
      $display("reservations taken %0d, waiters served %0d, host halves %0d", rsv_holds, rsv_takes,
               host_halves);
      if (rsv_holds < 50 || rsv_takes < 50) fail("too few waiters held a reservation");
      if (zero_churn) begin
        $display("NONE records of waiters %0d, cycles of room for a zero quota %0d", rsv_nones,
                 rsv_room_zero);
        if (rsv_nones < 50 || rsv_room_zero == 0) fail("too few NONE records or zero quotas");
      end
      if (step_part >= 0) begin
        $display("rooms of the step after a wait for the buffer or its table %0d",
                 rsv_room_foreign);
        if (rsv_room_foreign < 10) fail("too few waits for the buffer or its table");
      end
    end
    if (host_pct > 0) begin
      $display("host halves written to memory: %0d", host_halves);
      if (host_halves < wb_total * host_pct / 200) fail("too few host halves were taken");
    end
    if (inflight_cycles > 0) begin
      real avg;
      avg = real'(inflight_sum) / real'(inflight_samples);
      $display("reads in flight over %0d cycles: min %0d, mean %.1f", inflight_samples,
               inflight_min, avg);
      // Small builds have fewer read IDs than the round trip needs, so all of them must be out
      if (inflight_min < ((READ_IDS >= 256) ? 180 : READ_IDS - 8)) fail("too few reads in flight");
    end
    if (share_cycles > 0) begin
      longint total;
      int weight_sum;
      bit share_bad;
      share_bad = 0;
      total = 0;
      weight_sum = 0;
      for (int p = 0; p < active_parts; p++) begin
        total += share_count[p];
        weight_sum += int'(cfg_mem_weight[p*WEIGHT_W+:WEIGHT_W]);
      end
      $display("memory beats over %0d cycles: %0d", share_cycles, total);
      for (int p = 0; p < active_parts; p++) begin
        real share;
        real expect_share;
        share = real'(share_count[p]) / real'(total);
        expect_share = real'(cfg_mem_weight[p*WEIGHT_W+:WEIGHT_W]) / real'(weight_sum);
        $display("partition %0d: %0d beats, share %.4f, expected %.4f", p, share_count[p], share,
                 expect_share);
        if (share < expect_share * 0.98 || share > expect_share * 1.02) share_bad = 1;
      end
      if (share_bad) fail("memory share off by more than 2%");
    end
    $display("PASS %s: %0d write-backs, %0d reads, %0d cycles", test_name, wb_issued, rd_issued,
             cycle);
    $finish;
  end

endmodule
