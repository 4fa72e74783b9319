// Unit testbench of the maintenance engine, with a model of the commit stage, the cache
// contents, the MSHRs and the write-back buffer around it
module tb_maint;

  localparam int CAPACITY_KIB = 128;
  localparam int NUM_WAYS = 8;
  localparam int NUM_PORTS = 4;
  localparam int NUM_MSHRS = 32;
  localparam int NUM_PARTS = 4;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  localparam int TAGS = 24;
  localparam int PIPE_DELAY = 5;
  localparam int REPEATS = 2;
  localparam longint WATCHDOG = 400_000;

  logic clk;
  logic rst_n;
  logic [MAX_PARTS*NUM_WAYS-1:0] cfg_way_mask;
  logic [LINE_W-1:0] cfg_mnt_base;
  logic [31:0] cfg_mnt_lines;
  logic cmd_wr;
  logic [31:0] cmd_data;
  logic ways_wr;
  logic [PART_W-1:0] ways_part;
  logic [NUM_WAYS-1:0] ways_data;
  wire mnt_valid;
  wire [OP_W-1:0] mnt_op;
  wire mnt_ready;
  wire mnt_hold_valid;
  wire [SET_W-1:0] mnt_hold_set;
  logic ready_gate;
  logic cmt_valid;
  logic [CLS_W-1:0] cmt_cls;
  logic cmt_done;
  logic [WAIT_W-1:0] cmt_reason;
  logic [MSHR_W-1:0] cmt_mshr;
  logic cm_mnt_more;
  logic cm_mnt_wb;
  logic cm_mnt_drop;
  logic [NUM_WAYS-1:0] cm_mnt_ways;
  logic ev_ms_free_valid;
  logic [MSHR_W-1:0] ev_ms_free_idx;
  logic [SET_W-1:0] ev_ms_free_set;
  logic [WBB_IFT_ENTRIES-1:0] wb_slot_busy;
  logic [WBB_IFT_W-1:0] wb_slot_next;
  logic wb_rsv_room;
  logic b_valid;
  logic [MEM_ID_W-1:0] b_id;
  logic b_err;
  wire [31:0] mnt_cmd;
  wire [31:0] mnt_status;
  wire [31:0] mnt_progress;
  wire [31:0] mnt_wb_count;
  wire [31:0] mnt_drop_count;
  wire ev_mnt_done;
  wire ev_mnt_err;

  dsy_maint #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS),
      .NUM_PARTS(NUM_PARTS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_way_mask(cfg_way_mask),
      .cfg_mnt_base(cfg_mnt_base),
      .cfg_mnt_lines(cfg_mnt_lines),
      .cmd_wr(cmd_wr),
      .cmd_data(cmd_data),
      .ways_wr(ways_wr),
      .ways_part(ways_part),
      .ways_data(ways_data),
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

  // The ordering queue takes a step only when one is offered, and a step of the held set
  // only once the traffic of that set has left the pipeline
  bit hold_drain;
  assign mnt_ready = mnt_valid & ready_gate & ~hold_drain;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Cache contents, as the commit stage would see them

  bit c_valid[NUM_SETS][NUM_WAYS];
  int c_tag[NUM_SETS][NUM_WAYS];
  int c_owner[NUM_SETS][NUM_WAYS];
  bit [3:0] c_dirty[NUM_SETS][NUM_WAYS];

  // Snapshot at the start of a command, for the expected result
  bit s_valid[NUM_SETS][NUM_WAYS];
  bit [3:0] s_dirty[NUM_SETS][NUM_WAYS];

  // Write-backs and drops done by steps, per set and way
  int wb_done_cnt[NUM_SETS][NUM_WAYS];
  int drop_done_cnt[NUM_SETS][NUM_WAYS];

  // Pending MSHRs: line per index, 0 when free
  longint ms_line[NUM_MSHRS];
  longint ms_free_at[NUM_MSHRS];

  // Write-back slots and their B responses
  bit slot_busy[WBB_IFT_ENTRIES];
  longint slot_b_at[WBB_IFT_ENTRIES];
  longint slot_alloc_at[WBB_IFT_ENTRIES];
  bit slot_maint[WBB_IFT_ENTRIES];

  longint cycle;
  int traffic_wb_pct;
  int ready_pct;
  int unknown_pct;
  int sb_pct;

  // Write-back reservation of one step, keyed by its set as the commit stage keys it. The
  // buffer keeps a table slot for it once its entry is free. With rsv_on, every other step
  // that needs an entry is sent back while the reservation is held.
  bit rsv_on;
  int rsv_set;
  int rsv_slot;
  int rsv_way;
  longint rsv_room_at;
  longint rsv_room_from;
  int rsv_room_max;
  int rsv_waits;
  int rsv_takes;
  int rsv_moves;
  int rsv_kept_none;
  int rsv_issue_wait;
  int rsv_issue_max;
  int move_pct;
  int credit_pct;
  int dirty_lower_pct;
  int lower_dirtied;
  bit rsv_bound_on;
  bit err_on_maint_b;
  bit err_seen;
  longint last_step_at;
  longint accept_at;

  // Hot sets: client writes to one set every cycle, stopped by the hold two cycles after
  // it is raised, as the ordering queue does
  bit hot_on;
  int hot_sets[$];
  longint hot_wr_at[NUM_SETS][NUM_WAYS];
  longint hot_last_wr[NUM_SETS];
  longint hold_from;
  bit [3:0] x_dirtied[NUM_SETS][NUM_WAYS];

  // Per set step in this pass: send-backs without a hold, all send-backs, commits
  int step_sb[int];
  int step_commits[int];
  int max_sb_seen;
  int max_commits_seen;
  int holds_seen;

  // Walks in the order their steps appeared, for the order tests
  bit follow_ops;
  string walk_log[$];
  bit [NUM_WAYS-1:0] walk_ways_log[$];
  string last_walk;

  // Lines that wait for an MSHR, and sets whose step waits for any MSHR of the set:
  // issuing one again before the free is an error
  longint wait_line[$];
  int wait_mshr[$];
  int wait_set[$];

  // A held set whose step must wait is given up within a few cycles
  longint release_due;
  int set_parks_seen;
  int releases_seen;

  // Send-backs without acting allowed past REPEATS, one per hold given up for room
  int step_allow[int];

  // MSHR stall test: the stalled MSHR's set, its first park, and what happened after it
  int stall_set;
  longint stall_park_at;
  int stall_issues;
  int stall_held_cycles;

  function automatic longint line_of(int set, int way);
    return longint'(c_tag[set][way]) * NUM_SETS + set;
  endfunction

  function automatic int find_way(longint line);
    int set = int'(line % NUM_SETS);
    for (int w = 0; w < NUM_WAYS; w++) if (c_valid[set][w] && line_of(set, w) == line) return w;
    return -1;
  endfunction

  function automatic int mshr_of_line(longint line);
    for (int m = 0; m < NUM_MSHRS; m++) if (ms_line[m] == line + 1) return m;
    return -1;
  endfunction

  // Distinct tags per set, so a line lives in one way only
  task automatic fill_cache();
    for (int s = 0; s < NUM_SETS; s++) begin
      bit used[TAGS];
      foreach (used[t]) used[t] = 0;
      for (int w = 0; w < NUM_WAYS; w++) begin
        int t;
        c_valid[s][w] = ($urandom_range(99) < 75);
        do t = $urandom_range(TAGS - 1); while (used[t]);
        used[t] = 1;
        c_tag[s][w] = t;
        c_owner[s][w] = $urandom_range(NUM_PARTS - 1);
        c_dirty[s][w] = c_valid[s][w] ? 4'($urandom) : 4'd0;
      end
    end
  endtask

  task automatic snapshot();
    for (int s = 0; s < NUM_SETS; s++)
      for (int w = 0; w < NUM_WAYS; w++) begin
        s_valid[s][w] = c_valid[s][w];
        s_dirty[s][w] = c_dirty[s][w];
        wb_done_cnt[s][w] = 0;
        drop_done_cnt[s][w] = 0;
        x_dirtied[s][w] = 0;
      end
  endtask

  // A few pending misses on present lines, freed later
  task automatic start_misses(int count);
    for (int k = 0; k < count; k++) begin
      int m = $urandom_range(NUM_MSHRS - 1);
      int s = $urandom_range(NUM_SETS - 1);
      int w = $urandom_range(NUM_WAYS - 1);
      if (ms_line[m] != 0 || !c_valid[s][w] || mshr_of_line(line_of(s, w)) >= 0) continue;
      ms_line[m] = line_of(s, w) + 1;
      ms_free_at[m] = cycle + 50 + $urandom_range(600);
    end
  endtask

  function automatic bit way_locked(int set, int way);
    if (!c_valid[set][way]) return 0;
    return mshr_of_line(line_of(set, way)) >= 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Write-back buffer model

  function automatic int free_slot();
    for (int i = 0; i < WBB_IFT_ENTRIES; i++) if (!slot_busy[i] && i != rsv_slot) return i;
    return -1;
  endfunction

  function automatic void take_slot(int i, bit maint);
    slot_busy[i] = 1;
    slot_alloc_at[i] = cycle;
    slot_b_at[i] = cycle + 10 + $urandom_range(150);
    slot_maint[i] = maint;
  endfunction

  // ---------------------------------------------------------------------------
  // Commit-stage model

  typedef struct {
    longint at;
    bit [OP_W-1:0] op;
    bit [NUM_WAYS-1:0] hot;
  } step_t;
  step_t pipe_q[$];

  typedef struct {
    bit done;
    bit [WAIT_W-1:0] reason;
    int mshr;
    bit more;
    bit wb;
    bit drop;
    bit [NUM_WAYS-1:0] ways;
    int slot;
    bit credit;
  } result_t;

  // Fields of the command under test, to check the steps against
  bit x_active;
  bit x_shrink;
  bit x_set_walk;
  bit x_drop;
  bit x_part_f;
  bit x_range_f;
  int x_part;
  bit [NUM_WAYS-1:0] x_ways;
  longint x_lo;
  longint x_hi;
  int line_steps[longint];
  int set_done[int];
  bit [NUM_WAYS-1:0] set_seen[int];

  function automatic bit in_scope(int s, int w);
    longint l = line_of(s, w);
    if (!x_ways[w]) return 0;
    if (x_part_f && c_owner[s][w] != x_part) return 0;
    if (x_range_f && (l < x_lo || l > x_hi)) return 0;
    return 1;
  endfunction

  function automatic result_t do_step(bit [OP_W-1:0] op, bit [NUM_WAYS-1:0] hot);
    result_t r;
    longint line = longint'(op[OP_LINE_LO+:LINE_W]);
    bit set_step = op[MNT_SET];
    int set = int'(line % NUM_SETS);
    int way = -1;
    bit [NUM_WAYS-1:0] seen = (set_step && set_seen.exists(set)) ? set_seen[set] : '0;
    bit [NUM_WAYS-1:0] op_ways = op[MNT_WAYS_LO+:NUM_WAYS];
    bit room = rsv_set == set && rsv_slot >= 0;
    // The holder's set step comes on the way it was charged for only
    bit narrow = set_step && rsv_set == set;
    bit [NUM_WAYS-1:0] narrow_ways = narrow ? (NUM_WAYS'(1) << rsv_way) : '1;
    r = '{default: 0};
    r.reason = WAIT_NONE;

    // In the order tests the walk is taken from the step itself
    if (follow_ops) begin
      x_shrink = op[OP_RID_LO];
      x_drop = op[MNT_DROP];
      x_part_f = op[MNT_PART];
      x_range_f = op[MNT_RANGE];
      x_part = int'(op[OP_PART_LO+:PART_W]);
      x_ways = op_ways | seen;
      x_set_walk = set_step;
      x_lo = x_range_f ? longint'(op[MNT_LO_LO+:LINE_W]) : 0;
      x_hi = x_range_f ? longint'(op[MNT_HI_LO+:LINE_W]) : (longint'(1) << LINE_W) - 1;
    end

    // The step must carry the command's scope
    if (op[OP_RID_LO+:RID_W] != RID_W'(x_shrink))
      $fatal(1, "step names walk %0d", op[OP_RID_LO+:RID_W]);
    if (op[OP_CODE_LO+:OPC_W] != OPC_MAINT || op[OP_SRC_LO+:SRC_W] != SRC_MAINT)
      $fatal(1, "step with code %0d source %0d", op[OP_CODE_LO+:OPC_W], op[OP_SRC_LO+:SRC_W]);
    if (set_step != x_set_walk || op[MNT_DROP] != x_drop || op[MNT_PART] != x_part_f ||
        op[MNT_RANGE] != x_range_f || op_ways != (x_ways & ~seen & narrow_ways))
      $fatal(
          1,
          "step fields differ from the command: set %b drop %b part %b range %b ways %h",
          set_step,
          op[MNT_DROP],
          op[MNT_PART],
          op[MNT_RANGE],
          op[MNT_WAYS_LO+:NUM_WAYS]
      );
    if (x_part_f && op[OP_PART_LO+:PART_W] != x_part) $fatal(1, "step partition");
    if (x_range_f && x_set_walk &&
        (longint'(op[MNT_LO_LO+:LINE_W]) != x_lo || longint'(op[MNT_HI_LO+:LINE_W]) != x_hi))
      $fatal(
          1,
          "step range %h..%h, command %h..%h",
          op[MNT_LO_LO+:LINE_W],
          op[MNT_HI_LO+:LINE_W],
          x_lo,
          x_hi
      );

    if (!set_step) begin
      int m = mshr_of_line(line);
      if (line < x_lo || line > x_hi) $fatal(1, "line step %h outside the range", line);
      if (m >= 0) begin
        r.reason = WAIT_MSHR;
        r.mshr   = m;
        return r;
      end
      if (!room && $urandom_range(99) < sb_pct) begin
        r.reason = WAIT_WBB_RES;
        return r;
      end
      way = find_way(line);
      // A write of the line still in the pipeline
      if (way >= 0 && hot[way]) return r;
      if (way >= 0 && !(x_drop || c_dirty[set][way] != 0)) way = -1;
    end else begin
      bit [NUM_WAYS-1:0] work = '0;
      bit [NUM_WAYS-1:0] unknown = '0;
      bit [NUM_WAYS-1:0] rewrite = '0;
      bit [NUM_WAYS-1:0] locked = '0;
      bit [NUM_WAYS-1:0] avail;
      if (line >= NUM_SETS) $fatal(1, "set step with a tag: %h", line);
      for (int w = 0; w < NUM_WAYS; w++) begin
        work[w] = op_ways[w] && c_valid[set][w] && in_scope(set, w) &&
            (x_drop || c_dirty[set][w] != 0);
        rewrite[w] = op_ways[w] && ($urandom_range(99) < unknown_pct || hot[w]);
        locked[w] = op_ways[w] && way_locked(set, w);
        unknown[w] = rewrite[w] || locked[w];
      end
      avail = work & ~unknown;
      for (int w = NUM_WAYS - 1; w >= 0; w--) if (avail[w]) way = w;
      if (room && way >= 0 && way != rsv_way)
        $fatal(1, "holder of set %0d acted on way %0d, not on way %0d that it was charged for",
               set, way, rsv_way);
      r.ways = op_ways & ~work & ~unknown;
      if (way >= 0) r.ways[way] = 1'b1;
      r.more = (unknown != 0) || ($countones(avail) > 1);
      // Nothing to act on: wait for an MSHR of the set when only MSHRs hold ways back
      if (way < 0 && r.more) begin
        if (rewrite == 0) r.reason = WAIT_WAY;
        return r;
      end
      if (!room && way >= 0 && c_dirty[set][way] != 0 && $urandom_range(99) < sb_pct) begin
        r.reason = WAIT_WBB_RES;
        r.mshr   = way;
        return r;
      end
    end

    // With its entry kept, the holder can still meet a bank without credit, or a line that
    // traffic gave to another owner before the hold
    if (room && $urandom_range(99) < credit_pct) begin
      r.credit = 1;
      return r;
    end

    // The step commits
    r.done = 1;
    if (way >= 0) begin
      if (c_dirty[set][way] != 0) begin
        int sl = room ? rsv_slot : free_slot();
        if (room && $urandom_range(99) < move_pct) sl = -1;
        if (sl < 0 || (rsv_on && rsv_set >= 0 && rsv_set != set)) begin
          r.done   = 0;
          r.more   = 0;
          r.reason = WAIT_WBB_RES;
          r.mshr   = set_step ? way : 0;
          return r;
        end
        take_slot(sl, 1);
        r.slot = sl;
        r.wb = 1;
        wb_done_cnt[set][way]++;
        c_dirty[set][way] = 0;
      end
      if (x_drop) begin
        c_valid[set][way] = 0;
        r.drop = 1;
        drop_done_cnt[set][way]++;
      end
    end
    if (!set_step) line_steps[line]++;
    if (set_step && !r.more && !narrow) begin
      set_done[set]++;
      set_seen.delete(set);
    end else if (set_step) begin
      set_seen[set] = seen | r.ways;
    end
    return r;
  endfunction

  // Pipeline, write-back and MSHR events, one clock at a time
  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_q.delete();
    end else begin
      int sl;
      cycle++;
      if (cycle > WATCHDOG) $fatal(1, "watchdog");

      // Step issue; a line that waits for an MSHR must not come back before the free.
      // Ways written by hot-set traffic still in the pipeline are unknown to the step.
      if (mnt_valid && mnt_ready) begin
        automatic step_t  st;
        automatic longint line = longint'(mnt_op[OP_LINE_LO+:LINE_W]);
        automatic int set = int'(line % NUM_SETS);
        automatic string walk = mnt_op[OP_RID_LO] ?
            $sformatf("W%0d", mnt_op[OP_PART_LO+:PART_W]) : "C";
        foreach (wait_line[k])
        if (wait_line[k] == line) $fatal(1, "line %h issued before its MSHR freed", line);
        if (mnt_op[MNT_SET])
          foreach (wait_set[k])
          if (wait_set[k] == set) $fatal(1, "set %0d step issued before an MSHR of it freed", set);
        if (mnt_op[MNT_SET] && set == stall_set && ms_line[0] != 0) stall_issues++;
        // The holder of the reservation issues only with its entry kept and its set held
        if (set == rsv_set) begin
          if (rsv_slot < 0)
            $fatal(1, "step of set %0d issued while it waits for its write-back entry", set);
          if (!(mnt_hold_valid && int'(mnt_hold_set) == set))
            $fatal(1, "step of set %0d issued with its entry kept but its set not held", set);
          if (rsv_room_from >= 0) begin
            if (rsv_issue_wait > rsv_issue_max) rsv_issue_max = rsv_issue_wait;
            if (rsv_bound_on && rsv_issue_wait > rsv_room_max)
              $fatal(
                  1,
                  "step of set %0d issued %0d cycles after its entry was kept",
                  set,
                  rsv_issue_wait
              );
            rsv_room_from = -1;
          end
        end
        st.at = cycle + PIPE_DELAY;
        st.op = mnt_op;
        st.hot = '0;
        for (int w = 0; w < NUM_WAYS; w++)
        st.hot[w] = hot_wr_at[set][w] >= cycle - PIPE_DELAY && hot_wr_at[set][w] < cycle;
        pipe_q.push_back(st);
        if (walk != last_walk) begin
          walk_log.push_back(walk);
          walk_ways_log.push_back('0);
        end
        walk_ways_log[$] |= mnt_op[MNT_WAYS_LO+:NUM_WAYS];
        last_walk = walk;
      end

      // The hold names a set that is busy, and stops its traffic
      if (mnt_hold_valid && !(hold_from >= 0)) begin
        hold_from = cycle;
        holds_seen++;
        if (hot_on && !(int'(mnt_hold_set) inside {hot_sets}) && int'(mnt_hold_set) != rsv_set)
          $fatal(1, "hold on set %0d, which has no traffic", mnt_hold_set);
      end
      if (!mnt_hold_valid) hold_from = -1;
      if (!mnt_hold_valid) release_due = -1;
      if (release_due >= 0 && cycle >= release_due)
        $fatal(1, "set %0d still held after its step had to wait", mnt_hold_set);
      if (mnt_hold_valid && int'(mnt_hold_set) == stall_set && stall_park_at >= 0 &&
          cycle > stall_park_at + 4 && ms_line[0] != 0)
        stall_held_cycles++;
      if (hot_on) begin
        foreach (hot_sets[k]) begin
          automatic int hs = hot_sets[k];
          automatic int w = $urandom_range(NUM_WAYS - 1);
          automatic bit [3:0] bits = 4'($urandom_range(1, 15));
          if (mnt_hold_valid && int'(mnt_hold_set) == hs && cycle >= hold_from + 2) continue;
          hot_wr_at[hs][w] = cycle;
          hot_last_wr[hs] = cycle;
          if (c_valid[hs][w]) begin
            c_dirty[hs][w] |= bits;
            x_dirtied[hs][w] |= bits;
          end
        end
      end

      // Commit of the oldest step, or an unrelated queue commit
      cmt_valid <= 0;
      cm_mnt_more <= 0;
      cm_mnt_wb <= 0;
      cm_mnt_drop <= 0;
      cm_mnt_ways <= '0;
      cmt_done <= 0;
      cmt_reason <= WAIT_NONE;
      cmt_mshr <= '0;
      cmt_cls <= CLS_QUEUE;
      sl = free_slot();
      wb_slot_next <= WBB_IFT_W'(sl < 0 ? 0 : sl);
      if (pipe_q.size() != 0 && pipe_q[0].at <= cycle) begin
        automatic step_t   st = pipe_q.pop_front();
        automatic result_t r = do_step(st.op, st.hot);
        automatic int set = int'(longint'(st.op[OP_LINE_LO+:LINE_W]) % NUM_SETS);
        automatic bit holder = set == rsv_set;
        automatic bit set_held = mnt_hold_valid && int'(mnt_hold_set) == set;

        // The reservation goes to the first step sent back for an entry while none is
        // held, and lasts until that step commits or waits for an MSHR or a way
        if (!r.done && r.reason == WAIT_WBB_RES) begin
          if (holder) begin
            if (rsv_slot < 0) $fatal(1, "holder of set %0d sent back before its entry", set);
            if (!set_held) $fatal(1, "holder of set %0d lost its hold", set);
            rsv_moves++;
            rsv_slot = -1;
            rsv_room_at = cycle + $urandom_range(200);
            if (st.op[MNT_SET] && r.mshr != rsv_way)
              $fatal(1, "holder of set %0d moved from way %0d to way %0d", set, rsv_way, r.mshr);
          end else if (rsv_set < 0) begin
            rsv_set = set;
            rsv_way = r.mshr;
            rsv_slot = -1;
            rsv_room_at = cycle + $urandom_range(200);
            rsv_takes++;
          end else begin
            rsv_waits++;
          end
        end else if (holder) begin
          if (r.done || r.reason == WAIT_WAY || r.reason == WAIT_MSHR) begin
            rsv_set  = -1;
            rsv_slot = -1;
          end else begin
            rsv_kept_none++;
          end
        end
        cmt_valid <= 1;
        cmt_cls <= CLS_MAINT;
        cmt_done <= r.done;
        cmt_reason <= r.done ? WAIT_NONE : r.reason;
        cmt_mshr <= MSHR_W'(r.mshr);
        cm_mnt_more <= r.more;
        cm_mnt_wb <= r.wb;
        if (r.wb) wb_slot_next <= WBB_IFT_W'(r.slot);
        cm_mnt_drop <= r.drop;
        cm_mnt_ways <= r.ways;
        last_step_at = cycle;
        if (!r.done && r.reason == WAIT_MSHR) begin
          wait_line.push_back(longint'(st.op[OP_LINE_LO+:LINE_W]));
          wait_mshr.push_back(r.mshr);
        end
        if (!r.done && r.reason == WAIT_WAY) begin
          set_parks_seen++;
          wait_set.push_back(set);
          if (set == stall_set && stall_park_at < 0) stall_park_at = cycle;
        end
        if (!r.done && (r.reason == WAIT_WAY || r.reason == WAIT_MSHR ||
                        (r.reason == WAIT_WBB_RES && !holder)) && set_held) begin
          release_due = cycle + 4;
          releases_seen++;
        end

        // Issues of one set step, and the bound when nothing but traffic leaves ways unknown
        if (st.op[MNT_SET]) begin
          if (!step_sb.exists(set)) begin
            step_sb[set] = 0;
            step_commits[set] = 0;
            step_allow[set] = 0;
          end
          if (!r.done && r.reason == WAIT_NONE && !set_held) step_sb[set]++;
          if (hot_on && !r.done && r.reason == WAIT_NONE && set_held && !r.credit)
            $fatal(1, "set %0d step sent back NONE under its hold", set);
          if (!r.done && r.reason == WAIT_WBB_RES && set_held && set != rsv_set) step_allow[set]++;
          if (r.done) step_commits[set]++;
          if (r.done && !r.more) begin
            if (step_sb[set] > max_sb_seen) max_sb_seen = step_sb[set];
            if (step_commits[set] > max_commits_seen) max_commits_seen = step_commits[set];
            if (hot_on && (step_sb[set] > REPEATS + step_allow[set] ||
                           step_commits[set] > NUM_WAYS))
              $fatal(1, "set %0d step: %0d send-backs and %0d commits", set, step_sb[set],
                     step_commits[set]);
            step_sb.delete(set);
            step_commits.delete(set);
            step_allow.delete(set);
          end
        end
      end else if ($urandom_range(3) == 0) begin
        cmt_valid <= 1;
        cmt_cls   <= CLS_QUEUE;
        cmt_done  <= 1;
        cm_mnt_wb <= $urandom_range(1);
      end

      // Write-backs from traffic
      if ($urandom_range(99) < traffic_wb_pct) begin
        automatic int t = free_slot();
        if (t >= 0) take_slot(t, 0);
      end

      // The entry of the holder frees, and its table slot is kept from then on. Cycles in
      // which the queue cannot take the holder do not count toward its issue bound.
      if (rsv_set >= 0 && rsv_slot < 0 && cycle >= rsv_room_at) begin
        rsv_slot = free_slot();
        if (rsv_slot >= 0) begin
          rsv_room_from  = cycle;
          rsv_issue_wait = 0;
          // A write-back channel half makes a clean line of a lower way dirty, as it can
          // under the hold
          if ($urandom_range(99) < dirty_lower_pct)
            for (int w = 0; w < rsv_way; w++)
            if (c_valid[rsv_set][w] && c_dirty[rsv_set][w] == 0) begin
              c_dirty[rsv_set][w] = 4'b0001;
              x_dirtied[rsv_set][w] |= 4'b0001;
              lower_dirtied++;
              break;
            end
        end
      end
      if (rsv_room_from >= 0 && ready_gate && !hold_drain &&
          !(mnt_hold_valid && int'(mnt_hold_set) != rsv_set))
        rsv_issue_wait++;
      wb_rsv_room <= rsv_set >= 0 && rsv_slot >= 0;

      // One B per cycle, oldest due first
      b_valid <= 0;
      b_err   <= 0;
      for (int i = 0; i < WBB_IFT_ENTRIES; i++) begin
        if (slot_busy[i] && slot_b_at[i] <= cycle) begin
          slot_busy[i] = 0;
          b_valid <= 1;
          b_id <= MEM_ID_W'(i);
          b_err <= err_on_maint_b && slot_maint[i];
          if (err_on_maint_b && slot_maint[i]) err_seen = 1;
          break;
        end
      end
      for (int i = 0; i < WBB_IFT_ENTRIES; i++) wb_slot_busy[i] <= slot_busy[i];

      // MSHR frees release the lines that wait on them
      ev_ms_free_valid <= 0;
      for (int m = 0; m < NUM_MSHRS; m++) begin
        if (ms_line[m] != 0 && ms_free_at[m] <= cycle) begin
          for (int k = wait_mshr.size() - 1; k >= 0; k--) begin
            if (wait_mshr[k] == m) begin
              wait_mshr.delete(k);
              wait_line.delete(k);
            end
          end
          for (int k = wait_set.size() - 1; k >= 0; k--)
          if (wait_set[k] == int'((ms_line[m] - 1) % NUM_SETS)) wait_set.delete(k);
          ev_ms_free_valid <= 1;
          ev_ms_free_idx   <= MSHR_W'(m);
          ev_ms_free_set   <= SET_W'((ms_line[m] - 1) % NUM_SETS);
          ms_line[m] = 0;
          break;
        end
      end

      ready_gate <= ($urandom_range(99) < ready_pct);
    end
  end

  always_comb begin
    automatic int set = int'(longint'(mnt_op[OP_LINE_LO+:LINE_W]) % NUM_SETS);
    hold_drain = mnt_valid && mnt_hold_valid && set == int'(mnt_hold_set) &&
        cycle - hot_last_wr[set] <= PIPE_DELAY;
  end

  // ---------------------------------------------------------------------------
  // Stimulus and checks

  task automatic reset_dut();
    rst_n = 0;
    cmd_wr = 0;
    cmd_data = 0;
    ways_wr = 0;
    ways_part = 0;
    ways_data = 0;
    cfg_mnt_base = 0;
    cfg_mnt_lines = 0;
    cfg_way_mask = '1;
    ready_gate = 0;
    cmt_valid = 0;
    cmt_cls = CLS_QUEUE;
    cmt_done = 0;
    cmt_reason = WAIT_NONE;
    cmt_mshr = '0;
    cm_mnt_more = 0;
    cm_mnt_wb = 0;
    cm_mnt_drop = 0;
    cm_mnt_ways = '0;
    ev_ms_free_valid = 0;
    ev_ms_free_idx = '0;
    ev_ms_free_set = '0;
    wb_slot_busy = '0;
    wb_slot_next = '0;
    wb_rsv_room = 0;
    rsv_set = -1;
    rsv_slot = -1;
    rsv_room_from = -1;
    b_valid = 0;
    b_id = '0;
    b_err = 0;
    cycle = 0;
    wait_line.delete();
    wait_mshr.delete();
    wait_set.delete();
    release_due = -1;
    step_allow.delete();
    stall_set = -1;
    stall_park_at = -1;
    stall_issues = 0;
    stall_held_cycles = 0;
    foreach (slot_busy[i]) slot_busy[i] = 0;
    foreach (ms_line[m]) ms_line[m] = 0;
    x_active = 0;
    err_seen = 0;
    hot_on = 0;
    hold_from = -1;
    foreach (hot_last_wr[st]) hot_last_wr[st] = -100;
    foreach (hot_wr_at[st, w]) hot_wr_at[st][w] = -100;
    step_sb.delete();
    step_commits.delete();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
  endtask

  task automatic write_cmd(int kind, int scope, int part, int ways, longint base,
                           int unsigned lines);
    @(negedge clk);
    cfg_mnt_base = LINE_W'(base);
    cfg_mnt_lines = lines;
    cmd_wr = 1;
    cmd_data = kind | (scope << 2) | (part << 4) | (ways << 16);
    @(negedge clk);
    cmd_wr = 0;
    accept_at = cycle;
  endtask

  // Expected walk of a command, from the register specification
  task automatic expect_cmd(int kind, int scope, int part, int ways, longint base,
                            int unsigned lines);
    longint top = (longint'(1) << LINE_W) - 1;
    longint eff = lines;
    if (base + eff - 1 > top) eff = top - base + 1;
    x_shrink = 0;
    x_drop = (kind != MNT_CLEAN);
    x_part_f = (scope == MNT_SCOPE_PART);
    x_range_f = (scope == MNT_SCOPE_RANGE);
    x_part = part;
    x_ways = (scope == MNT_SCOPE_PART && NUM_WAYS'(ways) != 0) ? NUM_WAYS'(ways) : '1;
    x_set_walk = !(scope == MNT_SCOPE_RANGE && eff <= NUM_SETS);
    x_lo = x_range_f ? base : 0;
    x_hi = x_range_f ? base + eff - 1 : top;
    line_steps.delete();
    set_done.delete();
    snapshot();
    set_seen.delete();
    x_active = 1;
  endtask

  task automatic wait_done(output longint done_at);
    longint t0 = cycle;
    while (!mnt_status[1]) begin
      @(posedge clk);
      if (cycle - t0 > 200_000) $fatal(1, "command never finished");
    end
    done_at = cycle;
  endtask

  // After DONE: the walk, the write-backs and the counters against the model
  task automatic check_result(longint done_at, bit expect_err);
    int wb = 0;
    int drop = 0;
    int steps;
    if (mnt_status[0]) $fatal(1, "BUSY and DONE together");
    for (int s = 0; s < NUM_SETS; s++) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        bit scope = s_valid[s][w] && in_scope(s, w);
        int want_wb = (scope && s_dirty[s][w] != 0) ? 1 : 0;
        int want_drop = (scope && x_drop) ? 1 : 0;
        // A line that traffic dirtied during the walk is written back if the walk came
        // after the write
        bit late = scope && s_dirty[s][w] == 0 && x_dirtied[s][w] != 0;
        if (late && wb_done_cnt[s][w] == 1) want_wb = 1;
        if (wb_done_cnt[s][w] != want_wb)
          $fatal(
              1,
              "set %0d way %0d: written back %0d times, expected %0d",
              s,
              w,
              wb_done_cnt[s][w],
              want_wb
          );
        if (drop_done_cnt[s][w] != want_drop)
          $fatal(
              1,
              "set %0d way %0d: dropped %0d times, expected %0d",
              s,
              w,
              drop_done_cnt[s][w],
              want_drop
          );
        wb += want_wb;
        drop += want_drop;
      end
    end
    if (x_set_walk) begin
      steps = NUM_SETS;
      for (int s = 0; s < NUM_SETS; s++)
      if (!set_done.exists(s) || set_done[s] != 1)
        $fatal(1, "set %0d finished %0d times", s, set_done.exists(s) ? set_done[s] : 0);
    end else begin
      steps = int'(x_hi - x_lo + 1);
      if (x_hi < x_lo) steps = 0;
      for (longint l = x_lo; l <= x_hi; l++)
      if (!line_steps.exists(l) || line_steps[l] != 1)
        $fatal(1, "line %h stepped %0d times", l, line_steps.exists(l) ? line_steps[l] : 0);
    end
    if (mnt_wb_count != wb) $fatal(1, "MNT_WB %0d, expected %0d", mnt_wb_count, wb);
    if (mnt_drop_count != drop) $fatal(1, "MNT_DROP %0d, expected %0d", mnt_drop_count, drop);
    if (mnt_progress != steps) $fatal(1, "MNT_PROGRESS %0d, expected %0d", mnt_progress, steps);
    if (mnt_status[5] != x_set_walk) $fatal(1, "SETWALK %b", mnt_status[5]);
    if (mnt_status[2] != expect_err) $fatal(1, "ERROR %b, expected %b", mnt_status[2], expect_err);

    // Done rule: every write-back outstanding when the command was accepted, or when its
    // last step committed, has its B
    foreach (slot_busy[i])
      if (slot_busy[i] && (slot_alloc_at[i] <= last_step_at || slot_alloc_at[i] <= accept_at))
        $fatal(
            1,
            "DONE at %0d while slot %0d from cycle %0d still waits for its B",
            done_at,
            i,
            slot_alloc_at[i]
        );
    x_active = 0;
    $display("command done at cycle %0d: %0d written back, %0d dropped, %0d steps", done_at, wb,
             drop, steps);
  endtask

  task automatic run_cmd(int kind, int scope, int part, int ways, longint base, int unsigned lines,
                         bit expect_err = 0);
    longint done_at;
    expect_cmd(kind, scope, part, ways, base, lines);
    write_cmd(kind, scope, part, ways, base, lines);
    @(posedge clk);
    if (!mnt_status[0] && !mnt_status[1]) $fatal(1, "command not accepted");
    wait_done(done_at);
    check_result(done_at, expect_err);
  endtask

  task automatic wait_idle();
    while (mnt_status[4] || mnt_status[0] || mnt_valid) @(posedge clk);
  endtask

  function automatic longint line_at(int tag, int set);
    return longint'(tag) * NUM_SETS + set;
  endfunction

  task automatic write_ways(int part, bit [NUM_WAYS-1:0] ways);
    @(negedge clk);
    ways_wr   = 1;
    ways_part = PART_W'(part);
    ways_data = ways;
    @(negedge clk);
    ways_wr = 0;
    cfg_way_mask[part*NUM_WAYS+:NUM_WAYS] = ways;
  endtask

  task automatic expect_walks(string want[$]);
    string seen = "";
    string exp = "";
    foreach (walk_log[k]) seen = {seen, " ", walk_log[k]};
    foreach (want[k]) exp = {exp, " ", want[k]};
    $display("walks:%s", seen);
    if (walk_log.size() < want.size()) $fatal(1, "walks%s, expected%s first", seen, exp);
    foreach (want[k]) if (walk_log[k] != want[k]) $fatal(1, "walks%s, expected%s first", seen, exp);
  endtask

  initial begin
    string test;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test)) test = "line_clean";
    follow_ops = 0;
    last_walk = "";
    max_sb_seen = 0;
    max_commits_seen = 0;
    holds_seen = 0;
    traffic_wb_pct = 5;
    ready_pct = 60;
    unknown_pct = 10;
    sb_pct = 5;
    rsv_on = 0;
    rsv_waits = 0;
    rsv_takes = 0;
    rsv_moves = 0;
    rsv_kept_none = 0;
    rsv_issue_max = 0;
    rsv_room_max = 8;
    rsv_bound_on = 0;
    move_pct = 0;
    credit_pct = 0;
    dirty_lower_pct = 0;
    lower_dirtied = 0;
    err_on_maint_b = 0;
    reset_dut();
    fill_cache();

    case (test)
      // A range of at most NUM_SETS lines is walked line by line
      "line_clean": begin
        start_misses(6);
        run_cmd(MNT_CLEAN, MNT_SCOPE_RANGE, 0, 0, line_at(3, 17), 100);
        run_cmd(MNT_CLEAN_INVALIDATE, MNT_SCOPE_RANGE, 0, 0, line_at(5, 0), NUM_SETS);
      end

      // A range invalidate over outstanding misses finishes after them
      "range_over_misses": begin
        for (int s = 0; s < 40; s++) begin
          for (int w = 0; w < NUM_WAYS; w++) begin
            if (c_valid[s][w] && c_tag[s][w] == 2) begin
              int m = s % NUM_MSHRS;
              if (ms_line[m] == 0) begin
                ms_line[m] = line_of(s, w) + 1;
                ms_free_at[m] = 200 + $urandom_range(400);
              end
            end
          end
        end
        run_cmd(MNT_INVALIDATE, MNT_SCOPE_RANGE, 0, 0, line_at(2, 0), 40);
        foreach (ms_line[m])
        if (ms_line[m] != 0 && ms_line[m] - 1 < line_at(2, 40) && ms_line[m] - 1 >= line_at(2, 0))
          $fatal(1, "done before MSHR %0d of the range freed", m);
      end

      // A larger range is walked set by set with the range compare in every step
      "range_set_walk": begin
        start_misses(8);
        run_cmd(MNT_INVALIDATE, MNT_SCOPE_RANGE, 0, 0, line_at(4, 9), 5 * NUM_SETS + 7);
        run_cmd(MNT_CLEAN, MNT_SCOPE_RANGE, 0, 0, line_at(0, 1), 3 * NUM_SETS);
      end

      // Partition scope with and without a way mask, and the whole cache
      "part_and_all": begin
        start_misses(8);
        run_cmd(MNT_CLEAN_INVALIDATE, MNT_SCOPE_PART, 1, 8'b0110_1001, 0, 0);
        run_cmd(MNT_CLEAN, MNT_SCOPE_PART, 2, 0, 0, 0);
        run_cmd(MNT_CLEAN, MNT_SCOPE_ALL, 0, 0, 0, 0);
        run_cmd(MNT_INVALIDATE, MNT_SCOPE_ALL, 0, 0, 0, 0);
      end

      // A zero-length range is a barrier for write-backs already outstanding
      "barrier": begin
        traffic_wb_pct = 60;
        repeat (200) @(posedge clk);
        run_cmd(MNT_CLEAN, MNT_SCOPE_RANGE, 0, 0, line_at(1, 1), 0);
      end

      // Commands written while one runs, and malformed commands, are refused
      "reject": begin
        longint done_at;
        expect_cmd(MNT_CLEAN, MNT_SCOPE_ALL, 0, 0, 0, 0);
        write_cmd(MNT_CLEAN, MNT_SCOPE_ALL, 0, 0, 0, 0);
        repeat (20) @(posedge clk);
        write_cmd(MNT_INVALIDATE, MNT_SCOPE_ALL, 0, 0, 0, 0);
        @(posedge clk);
        if (!mnt_status[3] || !mnt_status[0])
          $fatal(1, "second command not refused: status %h", mnt_status);
        if (mnt_cmd[1:0] != MNT_CLEAN) $fatal(1, "MNT_CMD changed by a refused write");
        wait_done(done_at);
        check_result(done_at, 0);
        if (!mnt_status[3]) $fatal(1, "REJECT cleared before the next accepted command");
        write_cmd(3, MNT_SCOPE_ALL, 0, 0, 0, 0);
        write_cmd(MNT_CLEAN, 3, 0, 0, 0, 0);
        write_cmd(MNT_CLEAN, MNT_SCOPE_PART, NUM_PARTS, 0, 0, 0);
        @(posedge clk);
        if (mnt_status[0] || !mnt_status[1])
          $fatal(1, "malformed command accepted: status %h", mnt_status);
        run_cmd(MNT_CLEAN, MNT_SCOPE_PART, 0, 0, 0, 0);
        if (mnt_status[3]) $fatal(1, "REJECT kept after an accepted command");
      end

      // Write-back errors make the command report ERROR and raise its event
      "wb_error": begin
        bit ev_err = 0;
        err_on_maint_b = 1;
        fork
          begin
            while (!ev_mnt_done) @(posedge clk);
            ev_err = ev_mnt_err;
          end
        join_none
        run_cmd(MNT_CLEAN, MNT_SCOPE_ALL, 0, 0, 0, 0, 1);
        @(posedge clk);
        @(posedge clk);
        if (!err_seen || !ev_err) $fatal(1, "error B %b, error event %b", err_seen, ev_err);
      end

      // Way-mask shrink walks, a second mask write during one, and a command behind them
      "shrink": begin
        bit [NUM_WAYS-1:0] removed = 8'b1100_0011;
        bit [NUM_WAYS-1:0] later = 8'b0001_0000;
        longint done_at;
        start_misses(6);
        x_shrink = 1;
        x_drop = 1;
        x_part_f = 1;
        x_range_f = 0;
        x_part = 2;
        x_ways = removed;
        x_set_walk = 1;
        x_lo = 0;
        x_hi = (longint'(1) << LINE_W) - 1;
        snapshot();
        line_steps.delete();
        set_done.delete();
        set_seen.delete();
        @(negedge clk);
        ways_wr   = 1;
        ways_part = 2;
        ways_data = ~removed;
        @(negedge clk);
        ways_wr = 0;
        cfg_way_mask[2*NUM_WAYS+:NUM_WAYS] = ~removed;
        @(posedge clk);
        if (!mnt_status[4]) $fatal(1, "SHRINK not set by a mask write");
        // The second write removes one more way and gives one back, while the first walk runs
        repeat (300) @(posedge clk);
        @(negedge clk);
        ways_wr   = 1;
        ways_data = ~removed & ~later | 8'b0000_0001;
        @(negedge clk);
        ways_wr = 0;
        cfg_way_mask[2*NUM_WAYS+:NUM_WAYS] = ~removed & ~later | 8'b0000_0001;
        while (set_done.size() != NUM_SETS || mnt_valid) @(posedge clk);
        // First walk covered all its ways, the second walk covers only the new one
        for (int s = 0; s < NUM_SETS; s++)
        for (int w = 0; w < NUM_WAYS; w++)
        if (s_valid[s][w] && in_scope(s, w) && c_valid[s][w])
          $fatal(1, "set %0d way %0d kept after the shrink walk", s, w);
        // A command written while the first walk drains runs before the second walk,
        // because a way-mask walk ran last
        repeat (2) @(posedge clk);
        expect_cmd(MNT_CLEAN, MNT_SCOPE_ALL, 0, 0, 0, 0);
        write_cmd(MNT_CLEAN, MNT_SCOPE_ALL, 0, 0, 0, 0);
        @(posedge clk);
        if (!mnt_status[0] || !mnt_status[4])
          $fatal(1, "command during a way-mask walk: status %h", mnt_status);
        wait_done(done_at);
        check_result(done_at, 0);
        if (!mnt_status[4]) $fatal(1, "SHRINK cleared before the second walk");
        x_shrink = 1;
        x_drop = 1;
        x_part_f = 1;
        x_range_f = 0;
        x_part = 2;
        x_ways = later;
        x_set_walk = 1;
        x_lo = 0;
        x_hi = (longint'(1) << LINE_W) - 1;
        snapshot();
        set_done.delete();
        set_seen.delete();
        while (set_done.size() != NUM_SETS) @(posedge clk);
        for (int s = 0; s < NUM_SETS; s++)
        for (int w = 0; w < NUM_WAYS; w++)
        if (s_valid[s][w] && in_scope(s, w) && c_valid[s][w])
          $fatal(1, "set %0d way %0d kept after the second walk", s, w);
        wait_idle();
        if (mnt_status[4]) $fatal(1, "SHRINK still set");
      end

      // Reset in the middle of a walk, then a command from the first cycle after it
      "reset": begin
        expect_cmd(MNT_CLEAN, MNT_SCOPE_ALL, 0, 0, 0, 0);
        write_cmd(MNT_CLEAN, MNT_SCOPE_ALL, 0, 0, 0, 0);
        repeat (500 + $urandom_range(500)) @(posedge clk);
        reset_dut();
        if (mnt_status != 0 || mnt_valid) $fatal(1, "status %h after reset", mnt_status);
        run_cmd(MNT_CLEAN_INVALIDATE, MNT_SCOPE_RANGE, 0, 0, line_at(7, 3), 64);
      end

      // Client writes to four neighbouring sets every cycle during set walks. Each set
      // step is sent back at most twice before its set is held, then finishes.
      "hot_set": begin
        unknown_pct = 0;
        sb_pct = 0;
        traffic_wb_pct = 2;
        ready_pct = 70;
        hot_sets = '{5, 6, 7, 8};
        hot_on = 1;
        run_cmd(MNT_CLEAN_INVALIDATE, MNT_SCOPE_ALL, 0, 0, 0, 0);
        fill_cache();
        run_cmd(MNT_CLEAN, MNT_SCOPE_ALL, 0, 0, 0, 0);
        fill_cache();
        run_cmd(MNT_CLEAN_INVALIDATE, MNT_SCOPE_PART, 1, 0, 0, 0);
        hot_on = 0;
        $display("holds %0d, most send-backs of one set step %0d, most commits %0d", holds_seen,
                 max_sb_seen, max_commits_seen);
        if (holds_seen == 0 || max_sb_seen != REPEATS) $fatal(1, "the hot sets were never held");
      end

      // A set step blocked only by an MSHR that stays allocated (its client does not take
      // the response) parks on the MSHRs of its set and gives the set's hold up, so the
      // traffic of the set goes on until the MSHR frees
      "mshr_stall": begin
        longint done_at;
        unknown_pct = 0;
        sb_pct = 0;
        traffic_wb_pct = 2;
        ready_pct = 70;
        stall_set = 5;
        c_valid[stall_set][3] = 1;
        c_dirty[stall_set][3] = 4'b0101;
        ms_line[0] = line_of(stall_set, 3) + 1;
        ms_free_at[0] = 30_000;
        hot_sets = '{stall_set, 6};
        hot_on = 1;
        expect_cmd(MNT_CLEAN_INVALIDATE, MNT_SCOPE_ALL, 0, 0, 0, 0);
        write_cmd(MNT_CLEAN_INVALIDATE, MNT_SCOPE_ALL, 0, 0, 0, 0);
        repeat (20_000) @(posedge clk);
        hot_on = 0;
        wait_done(done_at);
        check_result(done_at, 0);
        $display("stalled set: parked at %0d, %0d issues and %0d held cycles during the stall",
                 stall_park_at, stall_issues, stall_held_cycles);
        if (stall_park_at < 0) $fatal(1, "the step of the stalled set never parked");
        if (done_at < 30_000) $fatal(1, "done at %0d before the MSHR freed", done_at);
        if (stall_issues > NUM_WAYS + REPEATS + 1)
          $fatal(1, "%0d issues of the stalled set's step before the MSHR freed", stall_issues);
        if (stall_held_cycles != 0)
          $fatal(1, "stalled set held %0d cycles after its step parked", stall_held_cycles);
        if (hot_last_wr[stall_set] < stall_park_at + 1000)
          $fatal(1, "traffic of the stalled set stopped at %0d", hot_last_wr[stall_set]);
      end

      // A command written during a way-mask walk starts after that walk, although software
      // keeps removing ways
      "order_cmd": begin
        follow_ops = 1;
        write_ways(1, 8'b1111_1110);
        repeat (100) @(posedge clk);
        write_cmd(MNT_CLEAN, MNT_SCOPE_ALL, 0, 0, 0, 0);
        @(posedge clk);
        if (!mnt_status[0]) $fatal(1, "command refused during a way-mask walk");
        write_ways(2, 8'b1111_1101);
        for (int k = 0; k < 6; k++) begin
          repeat (150) @(posedge clk);
          write_ways(3 - k % 2, ~(8'b0000_0100 << k));
        end
        while (!mnt_status[1] || mnt_status[4]) @(posedge clk);
        expect_walks('{"W1", "C", "W2"});
      end

      // Mask writes every 2 x NUM_SETS cycles, rotating over partitions 3 to 1, while a
      // command waits behind the walk of partition 3. The running walk keeps the ways it
      // started with, the command runs next and whole, and the removed ways follow
      // lowest partition first.
      "order_rotate": begin
        follow_ops = 1;
        write_ways(3, 8'b0111_1111);
        repeat (100) @(posedge clk);
        write_cmd(MNT_CLEAN, MNT_SCOPE_ALL, 0, 0, 0, 0);
        @(posedge clk);
        if (!mnt_status[0]) $fatal(1, "command refused during a way-mask walk");
        for (int k = 0; k < 8; k++) begin
          repeat (2 * NUM_SETS) @(posedge clk);
          write_ways(3 - k % 3, ~(8'b0100_0000 >> (k / 3)) & 8'b0111_1111);
        end
        while (!mnt_status[1] || mnt_status[4]) @(posedge clk);
        expect_walks('{"W3", "C", "W1", "W2", "W3"});
        if (walk_ways_log[0] != 8'b1000_0000)
          $fatal(1, "the running walk covered ways %b, not only those it started with",
                 walk_ways_log[0]);
      end

      // A way-mask write during a command walks before the next command, and with both
      // waiting, the kind that did not run last goes first
      "order_walk": begin
        follow_ops = 1;
        write_cmd(MNT_CLEAN, MNT_SCOPE_ALL, 0, 0, 0, 0);
        repeat (100) @(posedge clk);
        write_ways(2, 8'b1110_1111);
        while (!mnt_status[1]) @(posedge clk);
        write_cmd(MNT_CLEAN_INVALIDATE, MNT_SCOPE_PART, 3, 0, 0, 0);
        @(posedge clk);
        if (!mnt_status[0]) $fatal(1, "second command refused");
        while (!mnt_status[1] || mnt_status[4]) @(posedge clk);
        @(negedge clk);
        ways_wr = 1;
        ways_part = 1;
        ways_data = 8'b0111_1111;
        cfg_mnt_base = 0;
        cfg_mnt_lines = 0;
        cmd_wr = 1;
        cmd_data = MNT_CLEAN | (MNT_SCOPE_ALL << 2);
        @(negedge clk);
        ways_wr = 0;
        cmd_wr = 0;
        cfg_way_mask[1*NUM_WAYS+:NUM_WAYS] = 8'b0111_1111;
        @(posedge clk);
        while (!mnt_status[1] || mnt_status[4] || mnt_status[0]) @(posedge clk);
        expect_walks('{"C", "W2", "C", "W1", "C"});
      end

      // Random commands back to back, with random backpressure and send-backs
      "random": begin
        repeat (8) begin
          automatic int kind = $urandom_range(2);
          automatic int scope = $urandom_range(2);
          automatic longint base = line_at($urandom_range(TAGS - 1), $urandom_range(NUM_SETS - 1));
          automatic
          int unsigned
          lines = (scope == MNT_SCOPE_RANGE) ? $urandom_range(
              3 * NUM_SETS
          ) : 0;
          ready_pct = 20 + $urandom_range(80);
          unknown_pct = $urandom_range(30);
          sb_pct = $urandom_range(20);
          traffic_wb_pct = $urandom_range(30);
          start_misses($urandom_range(10));
          run_cmd(kind, scope, $urandom_range(NUM_PARTS - 1), $urandom_range(255), base, lines);
          if ($urandom_range(1)) fill_cache();
        end
      end

      // One step holds the write-back reservation and every other step that needs an entry
      // is sent back WBB_RES until the holder's next record. With steps taken rarely, each
      // send-back is back before the next take, so a ready slot that is always picked first
      // would keep the holder from ever issuing.
      "rsv_turn": begin
        rsv_on = 1;
        repeat (4) begin
          ready_pct = 4;
          sb_pct = 0;
          unknown_pct = 0;
          traffic_wb_pct = 60;
          run_cmd(MNT_CLEAN, MNT_SCOPE_ALL, 0, 0, 0, 0);
          fill_cache();
        end
        $display("steps sent back behind the reservation %0d", rsv_waits);
        if (rsv_waits == 0) $fatal(1, "no step waited behind the reservation");
      end

      // Steps are sent back for write-back room at random while client writes hit six sets
      // in every cycle. The holder of the reservation must wait for its entry, take its
      // set hold and issue under it within a few cycles, and keep both through a bank
      // without credit and through a move of its line to another owner.
      "rsv_hold": begin
        ready_pct = 100;
        unknown_pct = 0;
        sb_pct = 30;
        traffic_wb_pct = 3;
        move_pct = 20;
        credit_pct = 20;
        dirty_lower_pct = 50;
        rsv_bound_on = 1;
        hot_sets = '{5, 6, 7, 40, 41, 100};
        hot_on = 1;
        run_cmd(MNT_CLEAN, MNT_SCOPE_ALL, 0, 0, 0, 0);
        fill_cache();
        run_cmd(MNT_CLEAN_INVALIDATE, MNT_SCOPE_RANGE, 0, 0, line_at(3, 0), NUM_SETS);
        fill_cache();
        run_cmd(MNT_CLEAN_INVALIDATE, MNT_SCOPE_ALL, 0, 0, 0, 0);
        hot_on = 0;
        $display("reservations %0d, moves %0d, NONE records kept %0d, lower ways dirtied %0d",
                 rsv_takes, rsv_moves, rsv_kept_none, lower_dirtied);
        $display("longest wait to issue %0d", rsv_issue_max);
        if (rsv_takes < 20 || rsv_moves == 0 || rsv_kept_none == 0 || lower_dirtied == 0)
          $fatal(1, "reservations, moves, kept NONE records or dirtied lower ways not reached");
      end

      default: $fatal(1, "unknown test %s", test);
    endcase

    $display("set steps parked on MSHRs %0d, holds %0d, holds given up %0d", set_parks_seen,
             holds_seen, releases_seen);
    $display("PASS %s", test);
    $finish;
  end

endmodule
