// Unit testbench of the host agent: directory lookup with forwarding against a model of
// the directory, and the four host channels against their own scoreboards
module tb_hod;

  parameter int CAPACITY_KIB = 1024;
  parameter int NUM_WAYS = 16;
  parameter int NUM_PORTS = 8;
  parameter int NUM_MSHRS = 128;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Host channels
  logic ho_req_valid;
  wire ho_req_ready;
  logic ho_req_op;
  logic [ADDR_W-1:0] ho_req_addr;
  logic [HTXN_W-1:0] ho_req_txn;
  logic ho_wb_valid;
  wire ho_wb_ready;
  logic [HWB_OP_W-1:0] ho_wb_op;
  logic [ADDR_W-1:0] ho_wb_addr;
  logic [HTXN_W-1:0] ho_wb_txn;
  logic [MEM_DATA_W-1:0] ho_wb_data;
  logic [POISON_W-1:0] ho_wb_poison;
  logic ho_wb_last;
  wire ho_rcl_valid;
  logic ho_rcl_ready;
  wire ho_rcl_op;
  wire [ADDR_W-1:0] ho_rcl_addr;
  wire ho_gnt_valid;
  logic ho_gnt_ready;
  wire [HGNT_OP_W-1:0] ho_gnt_op;
  wire [ADDR_W-1:0] ho_gnt_addr;
  wire [HTXN_W-1:0] ho_gnt_txn;
  wire [MEM_DATA_W-1:0] ho_gnt_data;
  wire [POISON_W-1:0] ho_gnt_poison;
  wire ho_gnt_last;

  // Slice side
  logic init_done;
  wire dir_walk_done;
  logic [MAX_PARTS-1:0] load_ok;
  wire hold;
  wire [PART_W-1:0] hold_part;
  wire chk_valid;
  wire [OP_W-1:0] chk_op;
  logic chk_admit;
  logic iss_rsv;
  wire [RSP_CREDIT_W-1:0] rsp_credit;
  logic ms_aux_valid;
  logic [OP_W-1:0] ms_aux_op;
  wire ms_aux_ready;
  wire aux_valid;
  wire [OP_W-1:0] aux_op;
  logic aux_ready;
  logic cmt_valid;
  logic [CLS_W-1:0] cmt_cls;
  logic [SRC_W-1:0] cmt_src;
  logic cmt_done;
  logic [WAIT_W-1:0] cmt_reason;
  logic [MSHR_W-1:0] cmt_mshr;
  logic ev_ms_free_valid;
  logic [MSHR_W-1:0] ev_ms_free_idx;
  logic ev_wb_done_valid;
  logic [LINE_W-1:0] ev_wb_done_line;
  logic [MAX_PARTS-1:0] ms_part_avail;
  logic wb_host_avail;
  logic dir_lk_valid;
  logic [LINE_W-1:0] dir_lk_line;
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
  logic dw_valid;
  logic [DIR_SET_W-1:0] dw_set;
  logic [DIR_WAY_W-1:0] dw_way;
  logic [DE_W-1:0] dw_entry;
  logic rcl_push;
  logic rcl_to_shared;
  logic [LINE_W-1:0] rcl_line;
  logic rcl_dir_evict;
  logic [DIR_TAG_W-1:0] rcl_for_tag;
  logic gnt_push;
  logic gnt_exclusive;
  logic [LINE_W-1:0] gnt_line;
  logic [HTXN_W-1:0] gnt_txn;
  logic eack_push;
  logic [LINE_W-1:0] eack_line;
  logic [HTXN_W-1:0] eack_txn;
  logic vd_valid;
  logic [VIC_ID_W-1:0] vd_idx;
  logic [1:0] vd_sector;
  logic [SECTOR_W-1:0] vd_data;
  logic [3:0] vd_poison;
  wire st_grant;
  wire st_recall;
  wire st_dir_evict;

  dsy_hod #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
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
      .load_ok(load_ok),
      .hold(hold),
      .hold_part(hold_part),
      .chk_valid(chk_valid),
      .chk_op(chk_op),
      .chk_admit(chk_admit),
      .iss_rsv(iss_rsv),
      .rsp_credit(rsp_credit),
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
      .st_grant(st_grant),
      .st_recall(st_recall),
      .st_dir_evict(st_dir_evict)
  );

  string test_name;
  int cycle;
  int checks;
  int poisoned_beats;

  task automatic fail(string msg);
    $fatal(1, "FAIL %s cycle %0d: %s", test_name, cycle, msg);
  endtask

  always @(posedge clk) cycle <= cycle + 1;


  // ---------------------------------------------------------------------------
  // Directory model

  logic [DE_W-1:0] model_dir[DIR_SETS][DIR_WAYS];

  function automatic logic [DE_W-1:0] entry(logic [DIR_TAG_W-1:0] tag, logic [1:0] state,
                                           logic gpend, logic rcl, logic rshared);
    logic [DE_W-2:0] body;
    body = {rshared, rcl, gpend, state, tag};
    return {^body, body};
  endfunction

  // Lines of the few sets the test works on
  function automatic logic [LINE_W-1:0] pick_line(int nsets, int ntags);
    logic [DIR_SET_W-1:0] set;
    logic [DIR_TAG_W-1:0] tag;
    set = DIR_SET_W'(17 + 1024 * $urandom_range(0, nsets - 1));
    tag = DIR_TAG_W'($urandom_range(1, ntags));
    return {tag, set};
  endfunction

  // The view of the lookup made two cycles ago must equal the model with this cycle's write
  logic [LINE_W-1:0] lk_hist[3];
  logic lk_vhist[3];

  task automatic check_view();
    logic [LINE_W-1:0] line;
    logic [DIR_SET_W-1:0] set;
    logic [DE_W-1:0] e;
    logic use_bit;
    logic bad;
    line = lk_hist[2];
    set = line[DIR_SET_W-1:0];
    for (int w = 0; w < DIR_WAYS; w++) begin
      e = model_dir[set][w];
      bad = ^e;
      use_bit = (e[DE_STATE_LO+:2] != 2'd0) || e[DE_RCL] || e[DE_GPEND];
      if (dir_entries[w*DE_W+:DE_W] !== e)
        fail($sformatf("set %0d way %0d entry %h, model %h", set, w, dir_entries[w*DE_W+:DE_W], e));
      if (dir_bad[w] !== bad) fail($sformatf("way %0d parity flag %b", w, dir_bad[w]));
      if (dir_use[w] !== use_bit) fail($sformatf("way %0d use flag %b", w, dir_use[w]));
      if (dir_rcl[w] !== e[DE_RCL]) fail($sformatf("way %0d recall flag", w));
      if (dir_gpend[w] !== e[DE_GPEND]) fail($sformatf("way %0d grant flag", w));
      if (dir_match[w] !== (use_bit && !bad && e[DIR_TAG_W-1:0] == line[LINE_W-1:DIR_SET_W]))
        fail($sformatf("way %0d match flag %b", w, dir_match[w]));
    end
    checks++;
  endtask

  // Flip one stored bit, as a soft error would, and keep the model in step
  task automatic flip_ram(logic [DIR_SET_W-1:0] set, int way, int bitpos);
    case (way)
      0: dut.u_dir.g_way[0].u_ram.mem[set][bitpos] ^= 1'b1;
      1: dut.u_dir.g_way[1].u_ram.mem[set][bitpos] ^= 1'b1;
      2: dut.u_dir.g_way[2].u_ram.mem[set][bitpos] ^= 1'b1;
      3: dut.u_dir.g_way[3].u_ram.mem[set][bitpos] ^= 1'b1;
      4: dut.u_dir.g_way[4].u_ram.mem[set][bitpos] ^= 1'b1;
      5: dut.u_dir.g_way[5].u_ram.mem[set][bitpos] ^= 1'b1;
      6: dut.u_dir.g_way[6].u_ram.mem[set][bitpos] ^= 1'b1;
      default: dut.u_dir.g_way[7].u_ram.mem[set][bitpos] ^= 1'b1;
    endcase
    model_dir[set][way][bitpos] ^= 1'b1;
  endtask

  // Back-to-back lookups and writes to a few sets, the writes landing in every stage
  task automatic run_dir(int cycles, int nsets, int bad_pct);
    for (int s = 0; s < DIR_SETS; s++)
      for (int w = 0; w < DIR_WAYS; w++) model_dir[s][w] = '0;
    for (int i = 0; i < 3; i++) lk_vhist[i] = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      dir_lk_valid = ($urandom_range(0, 9) < 8);
      dir_lk_line = pick_line(nsets, 6);
      // Soft errors go into the RAM while no lookup or write is in flight
      if ($urandom_range(0, 99) < bad_pct) begin
        logic [LINE_W-1:0] fl;
        dir_lk_valid = 1'b0;
        dw_valid = 1'b0;
        for (int i = 0; i < 3; i++) lk_vhist[i] = 1'b0;
        @(negedge clk);
        @(negedge clk);
        fl = pick_line(nsets, 6);
        flip_ram(fl[DIR_SET_W-1:0], $urandom_range(0, DIR_WAYS - 1), $urandom_range(0, DE_W - 1));
        continue;
      end
      dw_valid = ($urandom_range(0, 9) < 6);
      if (dw_valid) begin
        logic [LINE_W-1:0] wl;
        wl = pick_line(nsets, 6);
        dw_set = wl[DIR_SET_W-1:0];
        dw_way = DIR_WAY_W'($urandom);
        dw_entry = entry(wl[LINE_W-1:DIR_SET_W], 2'($urandom_range(0, 2)), 1'($urandom),
                         1'($urandom), 1'($urandom));
        model_dir[dw_set][dw_way] = dw_entry;
      end
      lk_hist[2] = lk_hist[1];
      lk_vhist[2] = lk_vhist[1];
      lk_hist[1] = lk_hist[0];
      lk_vhist[1] = lk_vhist[0];
      lk_hist[0] = dir_lk_line;
      lk_vhist[0] = dir_lk_valid;
      #1;
      if (lk_vhist[2]) check_view();
    end
    @(negedge clk);
    dir_lk_valid = 1'b0;
    dw_valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Recall channel: every pushed recall leaves in order with its kind

  logic [LINE_W:0] rcl_expect[$];
  logic [LINE_W-1:0] used_lines[$];

  task automatic run_recalls(int count);
    int sent;
    int seen;
    sent = 0;
    seen = 0;
    while (seen < count) begin
      @(negedge clk);
      rcl_push = 1'b0;
      if (sent < count && rcl_room && $urandom_range(0, 1)) begin
        rcl_push = 1'b1;
        rcl_to_shared = 1'($urandom);
        // Lines are distinct, because none of these recalls is answered
        do rcl_line = pick_line(4, 1000);
        while (rcl_line inside {used_lines});
        used_lines.push_back(rcl_line);
        rcl_dir_evict = 1'($urandom);
        rcl_expect.push_back({rcl_to_shared, rcl_line});
        sent++;
      end
      ho_rcl_ready = ($urandom_range(0, 3) == 0);
      @(posedge clk);
      if (ho_rcl_valid && ho_rcl_ready) begin
        logic [LINE_W:0] exp;
        if (rcl_expect.size() == 0) fail("recall with none expected");
        exp = rcl_expect.pop_front();
        if ({ho_rcl_op, ho_rcl_addr[ADDR_W-1:7]} !== exp || ho_rcl_addr[6:0] != 0)
          fail($sformatf("recall %b %h, expected %h", ho_rcl_op, ho_rcl_addr, exp));
        seen++;
        checks++;
      end
    end
    @(negedge clk);
    rcl_push = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Grant channel: grants and evict acknowledgements in commit order, each grant with the
  // line read into its buffer, sectors arriving late and out of order, some words poisoned.
  // Victim sectors for the write-back buffer pass by and must be ignored.

  typedef struct {
    logic [1:0] op;
    logic [LINE_W-1:0] line;
    logic [HTXN_W-1:0] txn;
    logic [1023:0] data;
    logic [15:0] poison;
  } gnt_msg_t;

  gnt_msg_t gnt_expect[$];
  logic [1023:0] slot_data[GNT_SLOTS];
  logic [15:0] slot_poison[GNT_SLOTS];
  int slot_pending[$];
  int reserved;

  task automatic run_grants(int count);
    int pushed;
    int seen;
    int beat;
    int credit_model;
    int admitted;
    int issued;
    admitted = 0;
    issued = 0;
    pushed = 0;
    seen = 0;
    beat = 0;
    reserved = 0;
    while (seen < count) begin
      @(negedge clk);
      gnt_push = 1'b0;
      eack_push = 1'b0;
      vd_valid = 1'b0;
      iss_rsv = 1'b0;
      cmt_valid = 1'b0;

      // Data of granted lines, one sector per cycle in random order
      if (slot_pending.size() > 0 && $urandom_range(0, 1)) begin
        int k;
        int slot;
        k = $urandom_range(0, slot_pending.size() - 1);
        slot = slot_pending[k] / 4;
        vd_valid = 1'b1;
        vd_idx = {1'b1, 2'b00, 2'(slot)};
        vd_sector = 2'(slot_pending[k] % 4);
        vd_data = slot_data[slot][vd_sector*256+:256];
        vd_poison = slot_poison[slot][vd_sector*4+:4];
        slot_pending.delete(k);
      end else if ($urandom_range(0, 3) == 0) begin
        vd_valid = 1'b1;
        vd_idx = {1'b0, 4'($urandom)};
        vd_sector = 2'($urandom);
        vd_data = {8{$urandom}};
        vd_poison = 4'($urandom);
      end

      // Requests come in through the request channel and are admitted at once
      load_ok = 8'hff;
      ho_req_valid = 1'b1;
      ho_req_addr = '0;
      chk_admit = chk_valid && !chk_admit;
      if (chk_admit) admitted++;

      // A request issues with space, and commits as a grant some cycles later
      if (pushed < count) begin
        if (reserved == 0 && admitted > issued && rsp_credit >= 2 && $urandom_range(0, 1)) begin
          issued++;
          iss_rsv = 1'b1;
          reserved++;
        end else if (reserved > 0 && $urandom_range(0, 2) == 0) begin
          cmt_valid = 1'b1;
          cmt_cls = CLS_QUEUE;
          cmt_src = SRC_HREQ[SRC_W-1:0];
          cmt_done = 1'b1;
          reserved--;
          gnt_push = 1'b1;
          gnt_exclusive = 1'($urandom);
          gnt_line = pick_line(4, 1000);
          gnt_txn = HTXN_W'($urandom);
          for (int q = 0; q < 32; q++) slot_data[gnt_free_slot][q*32+:32] = $urandom;
          slot_poison[gnt_free_slot] = ($urandom_range(0, 2) == 0) ? 16'($urandom) : 16'h0000;
          for (int q = 0; q < 4; q++) slot_pending.push_back(int'(gnt_free_slot) * 4 + q);
          gnt_expect.push_back('{gnt_exclusive ? HGNT_EXCLUSIVE : HGNT_SHARED, gnt_line, gnt_txn,
                                slot_data[gnt_free_slot], slot_poison[gnt_free_slot]});
          pushed++;
        end else if (dut.u_gnt.eack_room && $urandom_range(0, 3) == 0) begin
          eack_push = 1'b1;
          eack_line = pick_line(4, 1000);
          eack_txn = HTXN_W'($urandom);
          gnt_expect.push_back('{HGNT_EVICT_ACK, eack_line, eack_txn, '0, '0});
          pushed++;
        end
      end
      ho_gnt_ready = ($urandom_range(0, 2) != 0);
      @(posedge clk);
      if (rsp_credit > GNT_SLOTS) fail("grant credit above the buffer count");
      if (ho_gnt_valid && ho_gnt_ready) begin
        gnt_msg_t exp;
        if (gnt_expect.size() == 0) fail("grant channel beat with none expected");
        exp = gnt_expect[0];
        if (ho_gnt_op !== exp.op || ho_gnt_addr !== {exp.line, 7'd0} || ho_gnt_txn !== exp.txn)
          fail($sformatf("grant channel %0d %h %h, expected %0d %h %h", ho_gnt_op, ho_gnt_addr,
                         ho_gnt_txn, exp.op, {exp.line, 7'd0}, exp.txn));
        if (exp.op == HGNT_EVICT_ACK) begin
          if (!ho_gnt_last) fail("evict acknowledgement without last");
          if (ho_gnt_data !== '0 || ho_gnt_poison !== '0) fail("evict acknowledgement with data or poison");
          void'(gnt_expect.pop_front());
          seen++;
        end else begin
          if (ho_gnt_data !== exp.data[beat*512+:512]) fail($sformatf("grant data beat %0d", beat));
          if (ho_gnt_poison !== exp.poison[beat*8+:8])
            fail($sformatf("grant poison beat %0d %b, expected %b", beat, ho_gnt_poison,
                           exp.poison[beat*8+:8]));
          if (ho_gnt_poison != 0) poisoned_beats++;
          if (ho_gnt_last !== (beat == 1)) fail("grant last on the wrong beat");
          if (beat == 1) begin
            void'(gnt_expect.pop_front());
            seen++;
          end
          beat = 1 - beat;
        end
        checks++;
      end
    end
    @(negedge clk);
    gnt_push = 1'b0;
    eack_push = 1'b0;
    vd_valid = 1'b0;
    iss_rsv = 1'b0;
    cmt_valid = 1'b0;
    ho_req_valid = 1'b0;
    chk_admit = 1'b0;
    repeat (4) @(negedge clk);
    credit_model = GNT_SLOTS;
    if (rsp_credit != credit_model) fail($sformatf("grant credit %0d after drain", rsp_credit));
  endtask

  // ---------------------------------------------------------------------------
  // Write-back channel: messages in, completion operations out in order, data messages as
  // two halves, a send-back held until its event

  typedef struct {
    logic [2:0] op;
    logic [LINE_W-1:0] line;
    logic [HTXN_W-1:0] txn;
    logic [1023:0] data;
    logic [15:0] poison;
  } wb_msg_t;

  wb_msg_t wb_expect[$];

  task automatic send_wb(wb_msg_t m);
    bit data_msg;
    data_msg = (m.op == HWB_DIRTY_EVICT) || (m.op == HWB_RECALL_ACK_DATA);
    for (int b = 0; b < (data_msg ? 2 : 1); b++) begin
      ho_wb_valid = 1'b1;
      ho_wb_op = m.op;
      ho_wb_addr = {m.line, 7'($urandom)};
      ho_wb_txn = m.txn;
      ho_wb_data = m.data[b*512+:512];
      ho_wb_poison = m.poison[b*8+:8];
      ho_wb_last = (b == (data_msg ? 1 : 0));
      do @(posedge clk); while (!ho_wb_ready);
      #1;
      ho_wb_valid = 1'b0;
      repeat ($urandom_range(0, 2)) @(posedge clk);
      #1;
    end
  endtask

  task automatic host_wb(int count);
    for (int i = 0; i < count; i++) begin
      wb_msg_t m;
      m.op = 3'($urandom_range(0, 4));
      m.line = pick_line(4, 1000);
      m.txn = HTXN_W'($urandom);
      for (int q = 0; q < 32; q++) m.data[q*32+:32] = $urandom;
      // Poison bits of a message without data are noise that must be ignored
      m.poison = ($urandom_range(0, 1) == 0) ? 16'($urandom) : 16'h0000;
      wb_expect.push_back(m);
      send_wb(m);
    end
  endtask

  // The pipeline side: take each operation, answer with a random outcome, and raise the
  // event it waits on some cycles later
  task automatic pipe_wb(int count);
    int done_msgs;
    int half;
    int lat;
    logic [WAIT_W-1:0] wait_reason;
    logic waiting;
    int wait_cycles;
    done_msgs = 0;
    half = 0;
    waiting = 1'b0;
    while (done_msgs < count) begin
      @(negedge clk);
      aux_ready = 1'b0;
      cmt_valid = 1'b0;
      ev_wb_done_valid = 1'b0;
      ev_ms_free_valid = 1'b0;
      wb_host_avail = 1'b1;
      if (waiting) begin
        if (aux_valid) fail("completion offered again before its event");
        if (wait_cycles == 0) begin
          waiting = 1'b0;
          if (wait_reason == WAIT_WB) begin
            ev_wb_done_valid = 1'b1;
            ev_wb_done_line = wb_expect[0].line;
          end else if (wait_reason == WAIT_MSHR) begin
            ev_ms_free_valid = 1'b1;
            ev_ms_free_idx = MSHR_W'(5);
          end
        end else begin
          wait_cycles--;
          if (wait_reason == WAIT_WBB_RES) wb_host_avail = 1'b0;
          // An unrelated event must not end the wait
          if (wait_reason == WAIT_WB && $urandom_range(0, 1)) begin
            ev_wb_done_valid = 1'b1;
            ev_wb_done_line = wb_expect[0].line ^ 41'h800;
          end
        end
      end else if (aux_valid && $urandom_range(0, 1)) begin
        wb_msg_t exp;
        bit data_msg;
        if (wb_expect.size() == 0) fail("completion with no message sent");
        exp = wb_expect[0];
        data_msg = (exp.op == HWB_DIRTY_EVICT) || (exp.op == HWB_RECALL_ACK_DATA);
        if (aux_op[OP_CODE_LO+:OPC_W] != OPC_COMPL || aux_op[OP_SRC_LO+:SRC_W] != SRC_HCPL ||
            aux_op[OP_LINE_LO+:LINE_W] != exp.line || aux_op[OP_AOP_LO+:HWB_OP_W] != exp.op ||
            aux_op[OP_CMP_LO+:HTXN_W] != exp.txn || aux_op[OP_PART_LO+:PART_W] != 0)
          fail($sformatf("completion op fields, message %0d line %h", exp.op, exp.line));
        if (aux_op[OP_HALF] != 1'(half)) fail("completion half out of order");
        if (aux_op[OP_MASK_LO+:64] != (data_msg ? '1 : '0)) fail("completion mask");
        if (data_msg && aux_op[OP_DATA_LO+:512] != exp.data[half*512+:512]) fail("completion data");
        if (aux_op[OP_HPOISON_LO+:POISON_W] != (data_msg ? exp.poison[half*8+:8] : 8'h00))
          fail($sformatf("completion poison %b, message %0d half %0d poison %b",
                         aux_op[OP_HPOISON_LO+:POISON_W], exp.op, half, exp.poison));
        if (data_msg && exp.poison[half*8+:8] != 0) poisoned_beats++;
        aux_ready = 1'b1;
        @(negedge clk);
        aux_ready = 1'b0;
        lat = $urandom_range(0, 4);
        repeat (lat) begin
          if (aux_valid) fail("second completion in flight");
          @(negedge clk);
        end
        cmt_valid = 1'b1;
        cmt_cls = CLS_AUX;
        cmt_src = SRC_HCPL;
        cmt_mshr = MSHR_W'(5);
        cmt_done = ($urandom_range(0, 2) != 0);
        if (cmt_done) begin
          cmt_reason = WAIT_NONE;
          if (!data_msg || half == 1) begin
            void'(wb_expect.pop_front());
            done_msgs++;
            half = 0;
          end else begin
            half = 1;
          end
        end else begin
          cmt_reason = WAIT_W'($urandom_range(0, 3) == 0 ? WAIT_NONE :
                               $urandom_range(0, 2) == 0 ? WAIT_MSHR :
                               $urandom_range(0, 1) ? WAIT_WB : WAIT_WBB_RES);
          wait_reason = cmt_reason;
          waiting = (cmt_reason != WAIT_NONE);
          if (cmt_reason == WAIT_WBB_RES) wb_host_avail = 1'b0;
          wait_cycles = $urandom_range(1, 6);
        end
        checks++;
      end
    end
    @(negedge clk);
    cmt_valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Record of outstanding recalls: a recall counts from its push to the commit of the last
  // record of its answer. The host takes recalls and answers them after a delay, at times
  // long enough to fill the record. The pipeline side takes each answer as a completion
  // and commits it, sometimes only after a send-back. Lookups of a small pool of lines are
  // checked in the mask-read stage, and the room against both limits. A directory eviction
  // names the request it was sent for, a line of the victim's set from the same pool, and
  // the lookup of that line must show that it waits for a victim.

  typedef struct {
    bit shared;
    int push_cycle;
    bit evict;
    logic [DIR_TAG_W-1:0] for_tag;
  } out_rcl_t;

  out_rcl_t rec_model[logic [LINE_W-1:0]];

  typedef struct {
    logic [LINE_W-1:0] line;
    int due;
  } answer_t;

  task automatic run_record(int count);
    logic [LINE_W:0] queued[$];
    answer_t answers[$];
    logic [LINE_W-1:0] lk_line_hist[3];
    bit lk_hist_valid[3];
    wb_msg_t sending;
    int send_beat;
    bit send_busy;
    bit pipe_taken;
    int pipe_wait;
    logic [LINE_W-1:0] pipe_line;
    logic [2:0] pipe_op;
    bit pipe_half;
    int answered;
    int pushed;
    int hold_until;
    int full_seen;
    int dont_care;
    int k;
    int evicts_pushed;
    int victim_waits;
    evicts_pushed = 0;
    victim_waits = 0;
    answered = 0;
    pushed = 0;
    send_busy = 0;
    pipe_taken = 0;
    hold_until = 0;
    full_seen = 0;
    dont_care = 0;
    k = 0;
    rec_model.delete();
    for (int i = 0; i < 3; i++) lk_hist_valid[i] = 0;
    while (answered < count) begin
      bit exp_room;
      bit commit_now;
      @(negedge clk);
      k++;
      rcl_push = 1'b0;
      cmt_valid = 1'b0;
      aux_ready = 1'b0;
      exp_room = (queued.size() < RCL_DEPTH) && (rec_model.size() < RCL_SLOTS);
      if (rcl_room !== exp_room)
        fail($sformatf("recall room %b with %0d queued and %0d outstanding", rcl_room,
                       queued.size(), rec_model.size()));
      if (rec_model.size() == RCL_SLOTS) full_seen++;

      // The host holds its answers back now and then, so the record fills up
      if (k % 400 == 100) hold_until = k + 120;

      // Pipeline side: commit a taken completion after its latency, then take the next
      commit_now = 1'b0;
      if (pipe_taken) begin
        if (pipe_wait == 0) begin
          commit_now = 1'b1;
          pipe_taken = 0;
          cmt_valid = 1'b1;
          cmt_cls = CLS_AUX;
          cmt_src = SRC_HCPL;
          cmt_mshr = '0;
          cmt_done = ($urandom_range(0, 3) != 0);
          cmt_reason = WAIT_NONE;
          if (cmt_done && (pipe_op == HWB_RECALL_ACK || pipe_half)) begin
            if (!rec_model.exists(pipe_line)) fail($sformatf("answer of %h with no recall", pipe_line));
            rec_model.delete(pipe_line);
            answered++;
            checks++;
          end
        end else begin
          pipe_wait--;
        end
      end else if (aux_valid && $urandom_range(0, 1)) begin
        aux_ready = 1'b1;
        pipe_taken = 1;
        pipe_wait = $urandom_range(0, 3);
        pipe_line = aux_op[OP_LINE_LO+:LINE_W];
        pipe_op = aux_op[OP_AOP_LO+:HWB_OP_W];
        pipe_half = aux_op[OP_HALF];
      end

      // A new recall, never for a line that has one outstanding and never in the cycle of
      // a completion's commit, as the commit stage decides one or the other
      if (!commit_now && pushed < count && exp_room && $urandom_range(0, 2) == 0) begin
        logic [LINE_W-1:0] l;
        l = pick_line(2, 24);
        if (!rec_model.exists(l)) begin
          rcl_push = 1'b1;
          rcl_line = l;
          rcl_dir_evict = 1'($urandom);
          rcl_to_shared = !rcl_dir_evict && 1'($urandom);
          rcl_for_tag = DIR_TAG_W'($urandom_range(1, 24));
          rec_model[l] = '{shared: rcl_to_shared, push_cycle: k, evict: rcl_dir_evict,
                           for_tag: rcl_for_tag};
          if (rcl_dir_evict) evicts_pushed++;
          queued.push_back({rcl_to_shared, l});
          pushed++;
        end
      end

      // Host: take recalls, and answer one at a time on the write-back channel
      ho_rcl_ready = ($urandom_range(0, 2) != 0);
      if (!send_busy && answers.size() > 0 && answers[0].due <= k && k >= hold_until) begin
        answer_t a;
        a = answers.pop_front();
        sending.op = $urandom_range(0, 1) ? HWB_RECALL_ACK_DATA : HWB_RECALL_ACK;
        sending.line = a.line;
        sending.txn = HTXN_W'($urandom);
        for (int q = 0; q < 32; q++) sending.data[q*32+:32] = $urandom;
        send_busy = 1;
        send_beat = 0;
      end
      ho_wb_valid = send_busy;
      if (send_busy) begin
        ho_wb_op = sending.op;
        ho_wb_addr = {sending.line, 7'd0};
        ho_wb_txn = sending.txn;
        ho_wb_data = sending.data[send_beat*512+:512];
        ho_wb_poison = '0;
        ho_wb_last = (sending.op == HWB_RECALL_ACK) || (send_beat == 1);
      end

      // Lookup in the RAM stage, checked two cycles later in the mask-read stage. A line
      // pushed after the compare stage is left unchecked, because the directory's own
      // forwarding shows that recall to the operation.
      dir_lk_valid = ($urandom_range(0, 4) != 0);
      dir_lk_line = pick_line(2, 24);
      lk_line_hist[2] = lk_line_hist[1];
      lk_hist_valid[2] = lk_hist_valid[1];
      lk_line_hist[1] = lk_line_hist[0];
      lk_hist_valid[1] = lk_hist_valid[0];
      lk_line_hist[0] = dir_lk_line;
      lk_hist_valid[0] = dir_lk_valid;
      #1;
      if (lk_hist_valid[2]) begin
        logic [LINE_W-1:0] l;
        l = lk_line_hist[2];
        if (rec_model.exists(l) && rec_model[l].push_cycle > k - 2) begin
          dont_care++;
        end else begin
          bit exp_hit;
          exp_hit = rec_model.exists(l);
          if (dir_line_rcl !== exp_hit || dir_line_rcl_shared !== (exp_hit && rec_model[l].shared))
            fail($sformatf("record lookup of %h gave %b %b, expected %b", l, dir_line_rcl,
                           dir_line_rcl_shared, exp_hit));
          if (dir_line_rcl_for !== (exp_hit && rec_model[l].evict) ||
              (exp_hit && rec_model[l].evict && dir_line_rcl_for_tag !== rec_model[l].for_tag))
            fail($sformatf("record lookup of %h gave request %b %h", l, dir_line_rcl_for,
                           dir_line_rcl_for_tag));
          checks++;
        end

        // The line as a request that waits for a victim. A victim pushed after the compare
        // stage is left out, as above.
        begin
          bit exp_wait = 1'b0;
          bit young = 1'b0;
          foreach (rec_model[v])
            if (rec_model[v].evict && {rec_model[v].for_tag, v[DIR_SET_W-1:0]} == l) begin
              if (rec_model[v].push_cycle > k - 2) young = 1'b1;
              else exp_wait = 1'b1;
            end
          if (!young) begin
            if (dir_line_victim_wait !== exp_wait)
              fail($sformatf("victim wait of %h is %b, expected %b", l, dir_line_victim_wait, exp_wait));
            if (exp_wait) victim_waits++;
            checks++;
          end
        end
      end

      @(posedge clk);
      if (ho_rcl_valid && ho_rcl_ready) begin
        logic [LINE_W:0] exp;
        if (queued.size() == 0) fail("recall with none expected");
        exp = queued.pop_front();
        if ({ho_rcl_op, ho_rcl_addr[ADDR_W-1:7]} !== exp || ho_rcl_addr[6:0] != 0)
          fail($sformatf("recall %b %h, expected %h", ho_rcl_op, ho_rcl_addr, exp));
        answers.push_back('{line: exp[LINE_W-1:0], due: k + $urandom_range(1, 12)});
      end
      if (send_busy && ho_wb_ready) begin
        if (ho_wb_last) send_busy = 0;
        else send_beat = 1;
      end
    end
    @(negedge clk);
    rcl_push = 1'b0;
    cmt_valid = 1'b0;
    aux_ready = 1'b0;
    ho_wb_valid = 1'b0;
    dir_lk_valid = 1'b0;
    repeat (3) @(negedge clk);
    if (rec_model.size() != 0 || !rcl_room) fail("record not empty after every answer");
    if (full_seen == 0) fail("the record never filled");
    if (victim_waits == 0) fail("no lookup found a request waiting for its victim");
    $display("record: %0d recalls answered, %0d of them directory evictions, %0d cycles with the record full, %0d lookups left unchecked, %0d victim waits seen",
             answered, evicts_pushed, full_seen, dont_care, victim_waits);
  endtask

  // ---------------------------------------------------------------------------
  // Request channel: fields of the operation, and at most HREQ_MAX requests held

  task automatic run_requests(int count);
    int loaded;
    int admitted;
    int in_queue;
    int reserved;
    bit shown;
    bit taken;
    logic [LINE_W-1:0] lines[$];
    logic ops[$];
    logic [HTXN_W-1:0] txns[$];
    loaded = 0;
    admitted = 0;
    in_queue = 0;
    reserved = 0;
    shown = 0;
    taken = 1;
    while (admitted < count) begin
      @(negedge clk);
      load_ok = ($urandom_range(0, 3) != 0) ? 8'hff : 8'h00;
      chk_admit = 1'b0;
      cmt_valid = 1'b0;
      iss_rsv = 1'b0;
      if (reserved > 0 && $urandom_range(0, 3) == 0) begin
        cmt_valid = 1'b1;
        cmt_cls = CLS_QUEUE;
        cmt_src = SRC_HREQ[SRC_W-1:0];
        cmt_done = 1'b1;
        in_queue--;
        reserved--;
      end else if (in_queue > reserved && rsp_credit >= 2 && reserved == 0) begin
        iss_rsv = 1'b1;
        reserved++;
      end

      // The ingress admits a chunk in the cycle after it was shown
      if (chk_valid && shown && $urandom_range(0, 1)) begin
        chk_admit = 1'b1;
        if (chk_op[OP_CODE_LO+:OPC_W] != (ops[0] ? OPC_HOST_RU : OPC_HOST_RS) ||
            chk_op[OP_LINE_LO+:LINE_W] != lines[0] || chk_op[OP_CMP_LO+:HTXN_W] != txns[0] ||
            chk_op[OP_SRC_LO+:SRC_W] != SRC_HREQ || chk_op[OP_PART_LO+:PART_W] != 0 ||
            chk_op[OP_SCOPE] != SCOPE_SYS || hold_part != 0 || !hold)
          fail("request operation fields");
        void'(lines.pop_front());
        void'(ops.pop_front());
        void'(txns.pop_front());
        admitted++;
        in_queue++;
        checks++;
      end
      if (taken && loaded < count) begin
        ho_req_op = 1'($urandom);
        ho_req_addr = {pick_line(4, 1000), 7'($urandom)};
        ho_req_txn = HTXN_W'($urandom);
      end
      ho_req_valid = (loaded < count);
      #1;
      shown = chk_valid && !chk_admit;
      taken = ho_req_valid && ho_req_ready;
      @(posedge clk);
      if (taken) begin
        lines.push_back(ho_req_addr[ADDR_W-1:7]);
        ops.push_back(ho_req_op);
        txns.push_back(ho_req_txn);
        loaded++;
      end
      #1;
      if (in_queue + (chk_valid ? 1 : 0) > HREQ_MAX) fail("host requests above the limit");
    end
    @(negedge clk);
    ho_req_valid = 1'b0;
    cmt_valid = 1'b0;
    chk_admit = 1'b0;
    iss_rsv = 1'b0;
  endtask

  // ---------------------------------------------------------------------------

  task automatic reset_all();
    rst_n = 1'b0;
    init_done = 1'b0;
    ho_req_valid = 1'b0;
    ho_wb_valid = 1'b0;
    ho_wb_poison = '0;
    ho_rcl_ready = 1'b1;
    ho_gnt_ready = 1'b1;
    load_ok = '0;
    chk_admit = 1'b0;
    iss_rsv = 1'b0;
    ms_aux_valid = 1'b0;
    ms_aux_op = '0;
    aux_ready = 1'b0;
    cmt_valid = 1'b0;
    cmt_cls = CLS_QUEUE;
    cmt_src = '0;
    cmt_done = 1'b0;
    cmt_reason = WAIT_NONE;
    cmt_mshr = '0;
    ev_ms_free_valid = 1'b0;
    ev_ms_free_idx = '0;
    ev_wb_done_valid = 1'b0;
    ev_wb_done_line = '0;
    ms_part_avail = 8'hff;
    wb_host_avail = 1'b1;
    dir_lk_valid = 1'b0;
    dir_lk_line = '0;
    dw_valid = 1'b0;
    dw_set = '0;
    dw_way = '0;
    dw_entry = '0;
    rcl_push = 1'b0;
    rcl_to_shared = 1'b0;
    rcl_line = '0;
    rcl_dir_evict = 1'b0;
    rcl_for_tag = '0;
    gnt_push = 1'b0;
    gnt_exclusive = 1'b0;
    gnt_line = '0;
    gnt_txn = '0;
    eack_push = 1'b0;
    eack_line = '0;
    eack_txn = '0;
    vd_valid = 1'b0;
    vd_idx = '0;
    vd_sector = '0;
    vd_data = '0;
    vd_poison = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (!dir_walk_done) begin
      if (ho_req_ready || ho_wb_ready || ho_rcl_valid || ho_gnt_valid)
        fail("host channel active during the walk");
      @(negedge clk);
    end
    init_done = 1'b1;
  endtask

  initial begin
    cycle = 0;
    checks = 0;
    poisoned_beats = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "dir_forward";
    reset_all();
    case (test_name)
      "dir_forward": run_dir(20000, 2, 0);
      "dir_one_set": run_dir(20000, 1, 0);
      "dir_parity": run_dir(10000, 2, 20);
      "recalls": run_recalls(RCL_SLOTS);
      "recall_record": run_record(600);
      "grants": run_grants(400);
      "writebacks":
      fork
        host_wb(300);
        pipe_wb(300);
      join
      "requests": run_requests(300);
      default: fail("unknown test");
    endcase
    if (checks == 0) fail("nothing was checked");
    if ((test_name == "grants" || test_name == "writebacks") && poisoned_beats == 0)
      fail("no poisoned beat was checked");
    $display("PASS %s: %0d checks, %0d cycles", test_name, checks, cycle);
    $finish;
  end

  initial begin
    #50_000_000;
    fail("watchdog");
  end

endmodule
