// Unit testbench of the commit-stage directory decision: random directory sets and
// operations against a reference written from the interface specification
module tb_tag_host;

  parameter int CAPACITY_KIB = 1024;
  parameter int NUM_WAYS = 16;
  parameter int NUM_PORTS = 8;
  parameter int NUM_MSHRS = 128;

  `include "dsy_params.vh"
  `include "dsy_defs.vh"

  logic is_chunk;
  logic is_hreq;
  logic is_cpl;
  logic hreq_fetch;
  logic [OPC_W-1:0] opc;
  logic scope;
  logic [LINE_W-1:0] line;
  logic half;
  logic [HWB_OP_W-1:0] cpl_op;
  logic [DIR_WAYS*DE_W-1:0] dir_entries;
  logic [DIR_WAYS-1:0] dir_match;
  logic [DIR_WAYS-1:0] dir_use;
  logic [DIR_WAYS-1:0] dir_rcl;
  logic [DIR_WAYS-1:0] dir_gpend;
  logic [DIR_WAYS-1:0] dir_bad;
  logic [DIR_WAY_W-1:0] dir_rr_ptr;
  logic line_rcl;
  logic line_rcl_shared;
  logic line_rcl_for;
  logic [DIR_TAG_W-1:0] line_rcl_for_tag;
  logic line_victim_wait;
  logic rcl_room;
  wire wait_host;
  wire [WAIT_W-1:0] wait_reason;
  wire wait_write;
  wire wait_recall;
  wire wait_error;
  wire commit_write;
  wire [DIR_WAY_W-1:0] wr_way;
  wire [DE_W-1:0] wr_entry;
  wire rcl_to_shared;
  wire [LINE_W-1:0] rcl_line;
  wire rcl_dir_evict;
  wire [DIR_WAY_W-1:0] err_way;
  wire gnt_exclusive;
  wire cpl_last;
  wire cpl_evict;

  dsy_tag_host #(
      .CAPACITY_KIB(CAPACITY_KIB),
      .NUM_WAYS(NUM_WAYS),
      .NUM_PORTS(NUM_PORTS),
      .NUM_MSHRS(NUM_MSHRS)
  ) dut (
      .is_chunk(is_chunk),
      .is_hreq(is_hreq),
      .is_cpl(is_cpl),
      .hreq_fetch(hreq_fetch),
      .opc(opc),
      .scope(scope),
      .line(line),
      .half(half),
      .cpl_op(cpl_op),
      .dir_entries(dir_entries),
      .dir_match(dir_match),
      .dir_use(dir_use),
      .dir_rcl(dir_rcl),
      .dir_gpend(dir_gpend),
      .dir_bad(dir_bad),
      .dir_rr_ptr(dir_rr_ptr),
      .line_rcl(line_rcl),
      .line_rcl_shared(line_rcl_shared),
      .line_rcl_for(line_rcl_for),
      .line_rcl_for_tag(line_rcl_for_tag),
      .line_victim_wait(line_victim_wait),
      .rcl_room(rcl_room),
      .wait_host(wait_host),
      .wait_reason(wait_reason),
      .wait_write(wait_write),
      .wait_recall(wait_recall),
      .wait_error(wait_error),
      .commit_write(commit_write),
      .wr_way(wr_way),
      .wr_entry(wr_entry),
      .rcl_to_shared(rcl_to_shared),
      .rcl_line(rcl_line),
      .rcl_dir_evict(rcl_dir_evict),
      .err_way(err_way),
      .gnt_exclusive(gnt_exclusive),
      .cpl_last(cpl_last),
      .cpl_evict(cpl_evict)
  );

  string test_name;
  int checks;
  int seen_recall;
  int seen_evict;
  int seen_gack_wait;
  int seen_parity;
  int seen_grant;
  int seen_rebuild;
  int seen_record_wait;
  int seen_room_full;
  int seen_pend_take;
  int seen_pend_keep;
  int seen_pend_grant;
  int seen_victim_wait;
  int seen_victim_parity;
  int seen_handoff;

  // Decoded entry of the reference
  typedef struct {
    logic [DIR_TAG_W-1:0] tag;
    int state;
    bit gpend;
    bit rcl;
    bit rshared;
    bit bad;
  } ent_t;

  ent_t set_model[DIR_WAYS];

  function automatic logic [DE_W-1:0] pack(ent_t e);
    logic [DE_W-2:0] body;
    body = {e.rshared, e.rcl, e.gpend, 2'(e.state), e.tag};
    return {(^body) ^ e.bad, body};
  endfunction

  function automatic bit in_use(ent_t e);
    return e.state != 0 || e.rcl || e.gpend;
  endfunction

  // Taken by a request that fetches its line, before the grant
  function automatic bit pending(ent_t e);
    return e.state == 0 && e.gpend && !e.rcl;
  endfunction

  task automatic fail(string msg);
    $fatal(1, "FAIL %s: %s (op chunk %b hreq %b cpl %b opc %0d scope %b cpl_op %0d half %b)",
           test_name, msg, is_chunk, is_hreq, is_cpl, opc, scope, cpl_op, half);
  endtask

  // One random case: a set of entries around the line, and an operation
  task automatic one_case(int bad_pct);
    logic [DIR_TAG_W-1:0] mytag;
    int own;
    mytag = DIR_TAG_W'($urandom_range(1, 6));
    line = {mytag, DIR_SET_W'($urandom)};
    own = -1;
    for (int w = 0; w < DIR_WAYS; w++) begin
      ent_t e;
      e.state = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, 2);
      e.rcl = ($urandom_range(0, 4) == 0);
      e.rshared = e.rcl && $urandom_range(0, 1);
      e.gpend = (e.state != 0) && ($urandom_range(0, 3) == 0);
      if (e.state == 0 && !e.rcl && $urandom_range(0, 3) == 0) e.gpend = 1;
      e.tag = DIR_TAG_W'($urandom_range(1, 6));
      // At most one good entry per line
      if (in_use(e) && e.tag == mytag) begin
        if (own >= 0) e.tag = mytag + 7;
        else own = w;
      end
      e.bad = ($urandom_range(0, 99) < bad_pct);
      if (e.bad && own == w) own = -1;
      if (!in_use(e)) begin
        e.tag = '0;
        e.gpend = 0;
        e.rshared = 0;
      end
      set_model[w] = e;
      dir_entries[w*DE_W+:DE_W] = pack(e);
      dir_use[w] = in_use(e);
      dir_rcl[w] = e.rcl;
      dir_gpend[w] = e.gpend;
      dir_bad[w] = e.bad;
      dir_match[w] = in_use(e) && !e.bad && e.tag == mytag;
    end
    dir_rr_ptr = DIR_WAY_W'($urandom);
    // The recall record agrees with a good entry of the line. Without one, the line's
    // entry may have been lost with its recall still outstanding.
    if (own >= 0) begin
      line_rcl = set_model[own].rcl;
      line_rcl_shared = set_model[own].rcl && set_model[own].rshared;
    end else begin
      line_rcl = ($urandom_range(0, 3) == 0);
      line_rcl_shared = line_rcl && $urandom_range(0, 1);
    end
    rcl_room = ($urandom_range(0, 4) != 0);
    // A directory eviction of this line may name the request it was sent for, and this
    // line's own request may be the one waiting for a victim
    line_rcl_for = line_rcl && !line_rcl_shared && $urandom_range(0, 1);
    line_rcl_for_tag = DIR_TAG_W'($urandom_range(1, 6)) + DIR_TAG_W'(8);
    line_victim_wait = ($urandom_range(0, 3) == 0);
    case ($urandom_range(0, 2))
      0: begin
        is_chunk = 1; is_hreq = 0; is_cpl = 0;
        opc = OPC_W'($urandom_range(0, 2));
      end
      1: begin
        is_chunk = 0; is_hreq = 1; is_cpl = 0;
        opc = $urandom_range(0, 1) ? OPC_HOST_RU : OPC_HOST_RS;
      end
      default: begin
        is_chunk = 0; is_hreq = 0; is_cpl = 1;
        opc = OPC_COMPL;
      end
    endcase
    scope = 1'($urandom);
    half = 1'($urandom);
    hreq_fetch = 1'($urandom);
    cpl_op = HWB_OP_W'($urandom_range(0, 4));
    #1;
    check(own);
  endtask

  // Reference decision, from the rules of the interface specification
  task automatic check(int own);
    bit any_bad;
    int bad_way;
    bit exp_wait;
    int exp_reason;
    bit exp_recall;
    bit exp_rshared;
    bit exp_write;
    int exp_way;
    logic [DE_W-1:0] exp_entry;
    logic [LINE_W-1:0] exp_rline;
    bit exp_evict;
    bit exp_err;
    ent_t e;
    ent_t n;
    any_bad = 0;
    bad_way = -1;
    for (int w = DIR_WAYS - 1; w >= 0; w--) if (set_model[w].bad) begin any_bad = 1; bad_way = w; end
    exp_wait = 0;
    exp_reason = WAIT_NONE;
    exp_recall = 0;
    exp_rshared = 0;
    exp_write = 0;
    exp_way = -1;
    exp_entry = 'x;
    exp_rline = line;
    exp_evict = 0;
    exp_err = 0;
    if (own >= 0) e = set_model[own];

    if ((is_chunk || is_hreq) && any_bad) begin
      // Parity: drop the bad entry, recall the line unless it has its own entry
      exp_wait = 1;
      exp_way = bad_way;
      if (own >= 0) begin
        exp_write = 1;
        exp_err = 1;
        exp_entry = '0;
      end else if (is_hreq && line_victim_wait) begin
        // A request that waits for its victim holds nothing, so the bad entry is only
        // dropped and the request goes on waiting
        exp_reason = WAIT_RECALL;
        exp_write = 1;
        exp_err = 1;
        exp_entry = '0;
        seen_victim_parity++;
      end else if (line_rcl) begin
        // The line's recall is still outstanding: its entry comes back from the record and
        // no second recall goes out
        exp_reason = WAIT_RECALL;
        exp_write = 1;
        exp_err = 1;
        n = '{tag: line[LINE_W-1:DIR_SET_W], state: 2, gpend: 0, rcl: 1, rshared: line_rcl_shared,
              bad: 0};
        exp_entry = pack(n);
        seen_rebuild++;
      end else if (rcl_room) begin
        exp_reason = WAIT_RECALL;
        exp_write = 1;
        exp_recall = 1;
        exp_err = 1;
        n = '{tag: line[LINE_W-1:DIR_SET_W], state: 2, gpend: 0, rcl: 1, rshared: 0, bad: 0};
        exp_entry = pack(n);
      end else begin
        exp_reason = WAIT_RCL_FULL;
        seen_room_full++;
      end
      seen_parity++;
    end else if ((is_chunk || is_hreq) && ((own >= 0 && e.rcl) || line_rcl)) begin
      exp_wait = 1;
      exp_reason = WAIT_RECALL;
      if (own < 0) seen_record_wait++;
    end else if (is_chunk && own >= 0 &&
                 ((opc == OPC_READ && scope == SCOPE_SYS && e.state == 2) ||
                  (opc != OPC_READ && e.state != 0))) begin
      exp_wait = 1;
      if (e.gpend) begin
        exp_reason = WAIT_RECALL;
        seen_gack_wait++;
      end else if (rcl_room) begin
        exp_reason = WAIT_RECALL;
        exp_write = 1;
        exp_way = own;
        exp_recall = 1;
        exp_rshared = (opc == OPC_READ);
        n = e;
        n.rcl = 1;
        n.rshared = exp_rshared;
        exp_entry = pack(n);
        seen_recall++;
      end else begin
        exp_reason = WAIT_RCL_FULL;
        seen_room_full++;
      end
    end else if (is_hreq && own >= 0 && e.gpend && !pending(e)) begin
      // A request that overtook the GrantAck of the line's last grant
      exp_wait = 1;
      exp_reason = WAIT_RECALL;
      seen_gack_wait++;
    end else if (is_hreq && own < 0 && line_victim_wait) begin
      // The answer of its victim gives the request its entry, so it takes no other
      exp_wait = 1;
      exp_reason = WAIT_RECALL;
      seen_victim_wait++;
    end else if (is_hreq && own < 0 && !(exists_free())) begin
      int vic;
      exp_wait = 1;
      exp_reason = WAIT_RECALL;
      vic = -1;
      for (int k = 0; k < DIR_WAYS; k++) begin
        int w = (k + int'(dir_rr_ptr)) % DIR_WAYS;
        if (vic < 0 && in_use(set_model[w]) && !set_model[w].rcl && !set_model[w].gpend &&
            !set_model[w].bad)
          vic = w;
      end
      if (vic >= 0 && rcl_room) begin
        exp_write = 1;
        exp_way = vic;
        exp_recall = 1;
        exp_evict = 1;
        exp_rline = {set_model[vic].tag, line[DIR_SET_W-1:0]};
        n = set_model[vic];
        n.gpend = 0;
        n.rcl = 1;
        n.rshared = 0;
        exp_entry = pack(n);
        seen_evict++;
      end else if (vic >= 0) begin
        exp_reason = WAIT_RCL_FULL;
        seen_room_full++;
      end
    end else if (is_hreq && hreq_fetch) begin
      // The fetch takes a free entry as pending, and a line with an entry keeps it as it is
      exp_write = (own < 0);
      exp_way = (own >= 0) ? own : first_free();
      n = '{tag: line[LINE_W-1:DIR_SET_W], state: 0, gpend: 1, rcl: 0, rshared: 0, bad: 0};
      exp_entry = pack(n);
      if (own < 0) seen_pend_take++;
      else if (pending(e)) seen_pend_keep++;
    end else if (is_hreq) begin
      exp_write = 1;
      exp_way = (own >= 0) ? own : first_free();
      n = '{tag: line[LINE_W-1:DIR_SET_W], state: 1, gpend: 1, rcl: 0, rshared: 0, bad: 0};
      if (opc == OPC_HOST_RU || (own >= 0 && e.state == 2)) n.state = 2;
      exp_entry = pack(n);
      seen_grant++;
      if (own >= 0 && pending(e)) seen_pend_grant++;
    end

    if (wait_host !== exp_wait) fail($sformatf("wait %b, expected %b", wait_host, exp_wait));
    if (exp_wait && wait_reason !== WAIT_W'(exp_reason))
      fail($sformatf("reason %0d, expected %0d", wait_reason, exp_reason));
    if (wait_recall !== exp_recall) fail($sformatf("recall %b, expected %b", wait_recall, exp_recall));
    if (wait_write !== (exp_wait && exp_write)) fail("directory write on the wait path");
    if (wait_error !== exp_err) fail("parity error flag");
    if (exp_recall && (rcl_line !== exp_rline || rcl_to_shared !== exp_rshared ||
                       rcl_dir_evict !== exp_evict))
      fail($sformatf("recall line %h shared %b evict %b", rcl_line, rcl_to_shared, rcl_dir_evict));
    if (exp_write) begin
      if (int'(wr_way) != exp_way) fail($sformatf("write way %0d, expected %0d", wr_way, exp_way));
      if (wr_entry !== exp_entry) fail($sformatf("write entry %h, expected %h", wr_entry, exp_entry));
    end
    if (is_hreq && !exp_wait && commit_write !== exp_write)
      fail($sformatf("request directory write %b, expected %b", commit_write, exp_write));
    if (is_hreq && gnt_exclusive !== (opc == OPC_HOST_RU)) fail("grant kind");
    if (is_chunk && commit_write) fail("a chunk writes the directory at commit");
    if (is_cpl) check_cpl(own);
    checks++;
  endtask

  function automatic bit exists_free();
    foreach (set_model[w]) if (!in_use(set_model[w]) && !set_model[w].bad) return 1;
    return 0;
  endfunction

  function automatic int first_free();
    foreach (set_model[w]) if (!in_use(set_model[w]) && !set_model[w].bad) return w;
    return -1;
  endfunction

  // Write-back channel messages change the directory with their last record
  task automatic check_cpl(int own);
    bit data_msg;
    bit last;
    ent_t e;
    ent_t n;
    bit exp_write;
    logic [DE_W-1:0] exp_entry;
    data_msg = (cpl_op == HWB_DIRTY_EVICT) || (cpl_op == HWB_RECALL_ACK_DATA);
    last = !data_msg || half;
    if (cpl_last !== last) fail("last record flag");
    if (cpl_evict !== (cpl_op == HWB_CLEAN_EVICT || cpl_op == HWB_DIRTY_EVICT)) fail("evict flag");
    if (wait_host) fail("a completion waits for the host");
    exp_write = 0;
    exp_entry = 'x;
    // A pending entry stays until its request's grant
    if (last && own >= 0 && !pending(set_model[own])) begin
      e = set_model[own];
      n = e;
      case (cpl_op)
        HWB_GRANT_ACK: begin
          exp_write = 1;
          n.gpend = 0;
          exp_entry = pack(n);
        end
        HWB_CLEAN_EVICT, HWB_DIRTY_EVICT: begin
          exp_write = 1;
          if (e.rcl) begin
            n.state = 0;
            n.gpend = 0;
            exp_entry = pack(n);
          end else begin
            exp_entry = '0;
          end
        end
        default: begin
          exp_write = e.rcl;
          if (e.rshared && e.state != 0) begin
            n.state = 1;
            n.rcl = 0;
            n.rshared = 0;
            exp_entry = pack(n);
          end else if (line_rcl_for) begin
            // The answer of a directory eviction leaves the entry pending for its request
            n = '{tag: line_rcl_for_tag, state: 0, gpend: 1, rcl: 0, rshared: 0, bad: 0};
            exp_entry = pack(n);
            if (e.rcl) seen_handoff++;
          end else begin
            exp_entry = '0;
          end
        end
      endcase
    end
    if (commit_write !== exp_write) fail($sformatf("completion write %b, expected %b", commit_write, exp_write));
    if (exp_write && (int'(wr_way) != own || wr_entry !== exp_entry))
      fail($sformatf("completion entry %h way %0d, expected %h way %0d", wr_entry, wr_way, exp_entry, own));
  endtask

  initial begin
    int n;
    checks = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    n = (test_name == "parity") ? 20000 : 50000;
    repeat (n) one_case(test_name == "parity" ? 10 : 0);
    if (seen_recall == 0 || seen_grant == 0 || seen_gack_wait == 0 ||
        (test_name == "random" && seen_evict == 0) || seen_record_wait == 0 ||
        (test_name == "parity" && (seen_parity == 0 || seen_rebuild == 0)) || seen_room_full == 0 ||
        seen_pend_take == 0 || seen_pend_keep == 0 || seen_pend_grant == 0 ||
        seen_victim_wait == 0 || seen_handoff == 0 ||
        (test_name == "parity" && seen_victim_parity == 0))
      fail("a case was never reached");
    $display("PASS %s: %0d checks, %0d recalls, %0d directory evictions, %0d grant-ack waits, %0d grants, %0d parity, %0d rebuilt, %0d record waits, %0d without recall room, %0d pending entries taken, %0d kept, %0d granted, %0d victim waits, %0d dropped by a victim waiter, %0d entries handed over",
             test_name, checks, seen_recall, seen_evict, seen_gack_wait, seen_grant, seen_parity,
             seen_rebuild, seen_record_wait, seen_room_full, seen_pend_take, seen_pend_keep,
             seen_pend_grant, seen_victim_wait, seen_victim_parity, seen_handoff);
    $finish;
  end

endmodule
