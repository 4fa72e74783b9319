// Host agent state and the host part of the reference model, included in dsy_tb_pkg

typedef enum int {
  HS_I,
  HS_S,
  HS_E
} host_state_e;

typedef enum int {
  HREQ_NONE,
  HREQ_RS,
  HREQ_RU
} host_pending_e;

// One line as the host agent sees it
class dsy_host_line;
  bit [40:0] line;
  host_state_e state = HS_I;
  bit [1023:0] data;
  bit [15:0] pois;  // words the host holds as poisoned
  bit dirty;
  host_pending_e pending = HREQ_NONE;
  bit [7:0] txn;
  bit evicting;
  bit ack_queued;  // GrantAck not yet taken by the slice
  int answers_queued;  // recall answers not yet taken by the slice
  int answers_open;  // recall answers whose COMPL has not committed
  bit [7:0] evict_txn;
  int recalls;
  int grants;
  longint t_request;
endclass

// A message on the request or write-back channel, with its earliest send cycle
typedef struct {
  bit [2:0] op;
  bit [40:0] line;
  bit [7:0] txn;
  bit [1023:0] data;
  bit [15:0] pois;
  bit has_data;
  longint not_before;
} host_msg_t;

// Expected grant data, snapshot of the serialization order at the HOST commit
typedef struct {
  bit [1023:0] data;
  bit [15:0] pois;  // words the grant must mark poisoned
  bit [15:0] either;  // words that may be marked, and otherwise carry the image's data
  bit [15:0] skip;  // undefined words, not compared
  longint cyc;
} host_snap_t;

// Host data on its way into the slice's order
typedef struct {
  bit [1023:0] data;
  bit [15:0] pois;
  bit [1:0] halves;
  bit [2:0] op;
} host_data_t;

// A write-back channel message taken by the slice, waiting for its COMPL records
typedef struct {
  bit [2:0] op;
  bit [40:0] line;
  bit [1023:0] data;
  bit [15:0] pois;
  bit has_data;
  int records;
} host_compl_t;

// Directed-test commands
typedef enum int {
  HCMD_RS,
  HCMD_RU,
  HCMD_STORE,
  HCMD_EVICT,
  HCMD_POISON
} host_cmd_e;

typedef struct {
  host_cmd_e kind;
  bit [40:0] line;
  bit [15:0] words;  // HCMD_POISON: words the host marks poisoned
} host_cmd_t;

// Knobs
bit host_active;  // random traffic on host_pool
bit [40:0] host_pool[$];
int host_op_pct = 5;
int host_ru_pct = 40;
int host_store_pct = 50;
int host_evict_pct = 20;
int host_max_pending = 8;
int host_req_gap_max = 3;
int host_wb_gap_max = 3;
int host_rcl_ready_pct = 80;
int host_gnt_ready_pct = 80;
int host_recall_delay;  // slow mode: cycles before a recall is answered
bit host_hold_recalls;  // recall channel held not ready
bit host_hold_grants;  // grant channel held not ready
bit host_hold_wb;  // no new write-back channel message offered

// Lines whose directory entry a test has corrupted. Their recall may overtake a
// grant, which the specification accepts after a parity error, so the agent's
// recall-before-GrantAck checks are off for them.
bit host_parity_lines[bit [40:0]];
longint host_stall_limit = 40000;

// Agent and reference state
dsy_host_line host_lines[bit [40:0]];
host_msg_t host_req_out[$];
host_msg_t host_wb_out[$];
host_cmd_t host_cmd_q[$];
host_snap_t host_grant_exp[bit [40:0]][$];
host_data_t host_data_exp[bit [40:0]][$];
host_compl_t host_compl_q[$];
bit host_txn_busy[256];
int host_pending_count;
int host_evicting_count;
longint host_last_progress;

// Statistics and event logs for the directed tests
int st_host_req, st_host_grant, st_host_recall, st_host_evict, st_host_data, st_host_compl;
int st_host_sys_checked, st_host_wr_checked;
int st_host_gnt_pois;

// What the directory counters must read, counted since the last reset
int host_dir_grants;
int host_dir_recalls;
longint host_rcl_log_cycle[$];
bit [40:0] host_rcl_log_line[$];
bit host_rcl_log_shared[$];
longint host_gnt_log_cycle[$];
bit [40:0] host_gnt_log_line[$];
bit [15:0] host_gnt_log_pois[$];
longint host_ack_log_cycle[$];
bit [40:0] host_ack_log_line[$];
bit [2:0] host_ack_log_op[$];

// Recalls are decided at WAIT_RECALL send-backs, by directory set. A recall of
// a directory eviction names another line of the set, so we count per set.
int host_rcl_decided[int];
int host_rcl_taken[int];
bit [40:0] host_rcl_audit_q[$];

// Sectors put back by REPAIR records, by line, until a HOST record of the line:
// bits 3:0 invalid again, bits 7:4 of those back to partial
bit [7:0] host_repaired[bit [40:0]];

function automatic dsy_host_line host_line(bit [40:0] line);
  if (!host_lines.exists(line)) begin
    host_lines[line] = new;
    host_lines[line].line = line;
  end
  return host_lines[line];
endfunction

function automatic bit [1023:0] img_line(bit [40:0] line);
  return {img_get({line, 1'b1}), img_get({line, 1'b0})};
endfunction

function automatic bit [15:0] img_line_pois(bit [40:0] line);
  return {img_pget({line, 1'b1}), img_pget({line, 1'b0})};
endfunction

function automatic bit [15:0] img_line_unk(bit [40:0] line);
  return {img_uget({line, 1'b1}), img_uget({line, 1'b0})};
endfunction

// The slice still owes the host data that entered no commit yet
function automatic bit host_data_owed(bit [40:0] line);
  return host_data_exp.exists(line) && host_data_exp[line].size() > 0;
endfunction

// A grant was decided at commit and has not reached the agent
function automatic bit host_grant_owed(bit [40:0] line);
  return host_grant_exp.exists(line) && host_grant_exp[line].size() > 0;
endfunction

// Copies the slice must know about: held, or granted at commit and on the way
function automatic bit host_holds(bit [40:0] line);
  dsy_host_line h;
  if (host_grant_owed(line) || host_data_owed(line)) return 1;
  if (!host_lines.exists(line)) return 0;
  h = host_lines[line];
  return h.state != HS_I;
endfunction

function automatic bit host_holds_exclusive(bit [40:0] line);
  dsy_host_line h;
  if (host_data_owed(line)) return 1;
  if (host_grant_owed(line) && host_lines.exists(line) && host_lines[line].pending == HREQ_RU)
    return 1;
  if (!host_lines.exists(line)) return 0;
  h = host_lines[line];
  return h.state == HS_E;
endfunction

function automatic void host_fail(bit [40:0] line, string msg);
  $display("[%0d] host line %h: %s", cycle, line, msg);
  if (host_lines.exists(line)) begin
    dsy_host_line h = host_lines[line];
    $display("  agent state %s pending %s evicting %0d ack queued %0d answers queued %0d", h.state.name(),
             h.pending.name(), h.evicting, h.ack_queued, h.answers_queued);
  end
  $display("  grants owed %0d, data owed %0d", host_grant_owed(line) ? host_grant_exp[line].size() : 0,
           host_data_owed(line) ? host_data_exp[line].size() : 0);
  sb_fail(msg);
endfunction

function automatic bit host_recall_open(bit [40:0] line);
  return host_lines.exists(line) && host_lines[line].answers_open > 0;
endfunction

// GPU operations against the host's copies, called at every client and AXI commit
function automatic void host_check_gpu(dsy_chunk c, bit [2:0] outcome);
  bit sys = (c.req.kind == KIND_CLIENT) ? c.req.scope : c.req.user[3];
  if (outcome == CS_ERROR) return;
  if (host_recall_open(c.line))
    host_fail(c.line, $sformatf("%s committed while a recall of the line is outstanding", chunk_str(
              c)));
  if (c.wr || outcome == CS_ATOMIC) begin
    if (host_holds(c.line))
      host_fail(c.line, $sformatf("%s committed while the host holds the line", chunk_str(c)));
    st_host_wr_checked++;
  end else if (sys) begin
    if (host_holds_exclusive(c.line))
      host_fail(c.line, $sformatf(
                "sys-scope %s committed while the host holds the line exclusive", chunk_str(c)));
    st_host_sys_checked++;
  end
endfunction

// A REPAIR record names the sectors of a failed fetch that went back to their old state
function automatic void host_repair(cs_rec_t rec);
  if (host_repaired.exists(rec.line)) host_repaired[rec.line] |= rec.mask[7:0];
  else host_repaired[rec.line] = rec.mask[7:0];
  for (int s = 0; s < 4; s++)
  if (rec.mask[s]) begin
    bit [41:0] h = {rec.line, 1'(s / 2)};
    if (!host_rewritten.exists(h)) host_rewritten[h] = '0;
    host_rewritten[h][(s%2)*32+:32] = '0;
  end
endfunction

// Words of a grant after its own failed fetch, in the repaired sectors of a
// half whose latest memory read failed (a half read again without error since
// its repair was filled by that read). A word with an invalid byte is poisoned.
// Every word of a sector that went back to invalid has one, unless every byte
// of it has been written since the repair. In a sector that went back to
// partial the model does not know which bytes are valid, so a word there is
// either marked or carries the image's data.
function automatic void host_failed_words(bit [40:0] line, output bit [15:0] bad,
                                          output bit [15:0] partial);
  bad = '0;
  partial = '0;
  if (!host_repaired.exists(line)) return;
  for (int s = 0; s < 4; s++) begin
    bit [41:0] h = {line, 1'(s / 2)};
    if (!host_repaired[line][s] || !mem_rerr_at.exists(h) || !mem_r_last.exists(h)) continue;
    if (mem_rerr_at[h][$] != mem_r_last[h]) continue;
    if (host_repaired[line][4+s]) partial[s*4+:4] = 4'hF;
    else bad[s*4+:4] = 4'hF;
  end
  for (int w = 0; w < 16; w++) begin
    bit [41:0] h = {line, 1'(w / 8)};
    if (host_rewritten.exists(h) && host_rewritten[h][(w%8)*8+:8] == 8'hFF) begin
      bad[w] = 1'b0;
      partial[w] = 1'b0;
    end
  end
endfunction

// Host records of the commit stream; returns 1 when the record is the host's
function automatic bit host_commit(cs_rec_t rec);
  bit [40:0] line = rec.line;
  host_compl_t m;
  if (rec.opc != OPC_HOST_RS && rec.opc != OPC_HOST_RU && rec.opc != OPC_COMPL) return 0;
  host_last_progress = cycle;

  // Requests: one HOST record when granted
  if (rec.opc == OPC_HOST_RS || rec.opc == OPC_HOST_RU) begin
    dsy_host_line h = host_line(line);
    host_snap_t s;
    bit [15:0] bad;
    if (rec.src != 4'(num_ports + 2) || rec.part != 0 || rec.half != 0)
      host_fail(line, $sformatf("host request record with source %0d partition %0d half %0d",
                                rec.src, rec.part, rec.half));
    if (rec.outcome != CS_HOST)
      host_fail(line, $sformatf("host request committed with outcome %0d", rec.outcome));
    if (h.pending == HREQ_NONE) host_fail(line, "host request committed with none outstanding");
    if ((h.pending == HREQ_RU) != (rec.opc == OPC_HOST_RU))
      host_fail(line, "host request committed with the wrong operation");
    if (host_grant_owed(line)) host_fail(line, "second host request committed before its grant");
    if (host_data_owed(line))
      host_fail(line, "host request committed before the host's data entered the order");
    if (h.answers_open > 0)
      host_fail(line, "host request granted while a recall of the line is outstanding");
    s.data = img_line(line);
    host_failed_words(line, bad, s.either);
    s.skip = img_line_unk(line);
    s.pois = (img_line_pois(line) | bad) & ~s.skip;
    s.either = s.either & ~s.pois & ~s.skip;
    s.cyc = rec.cyc;
    host_repaired.delete(line);
    host_rewritten.delete({line, 1'b0});
    host_rewritten.delete({line, 1'b1});
    host_grant_exp[line].push_back(s);
    st_host_req++;
    host_dir_grants++;
    return 1;
  end

  // Completions, paired in write-back channel order
  if (rec.src != 4'd14 || rec.part != 0)
    host_fail(line, $sformatf("completion record with source %0d partition %0d", rec.src, rec.part));
  if (host_compl_q.size() == 0) host_fail(line, "completion record with no write-back message");
  m = host_compl_q[0];
  if (m.line != line)
    host_fail(line, $sformatf("completion record out of channel order, oldest message is op %0d line %h",
                              m.op, m.line));
  if (m.has_data) begin
    host_data_t d;
    bit [41:0] hh = {line, rec.half};
    if (rec.outcome != CS_WRITE)
      host_fail(line, $sformatf("data message op %0d committed with outcome %0d", m.op, rec.outcome));
    if (rec.half != 1'(m.records))
      host_fail(line, $sformatf("half %0d of host data committed in place of half %0d", rec.half,
                                m.records));
    if (rec.mask != '1)
      host_fail(line, $sformatf("host data committed with mask %h, expected the whole half", rec.mask));
    for (int w = 0; w < 8; w++)
    if (!m.pois[rec.half*8+w] && rec.data[w*64+:64] != m.data[rec.half*512+w*64+:64])
      host_fail(line, $sformatf("host data word %0d of half %0d changed on the way to commit", w,
                                rec.half));
    host_prior[hh].push_back('{cyc: rec.cyc, data: img_get(hh), pois: img_pget(hh),
                               unk: img_uget(hh)});
    img_write(hh, rec.mask, rec.data);

    // Poisoned words are stored as poison whatever data came with them
    if (m.pois[rec.half*8+:8] != 0) begin
      img_pois[hh] = img_pget(hh) | m.pois[rec.half*8+:8];
      img_hist[hh].push_back($sformatf("%0d: host poison %h", rec.cyc, m.pois[rec.half*8+:8]));
    end
    img_hist[hh].push_back($sformatf("%0d: host data op %0d", rec.cyc, m.op));
    st_host_data++;
    host_compl_q[0].records++;
    if (rec.half == 1'b0) return 1;
    void'(host_data_exp[line].pop_front());
    if (host_data_exp[line].size() == 0) host_data_exp.delete(line);
  end else if (rec.outcome != CS_HOST || rec.mask != 0 || rec.data != 0) begin
    host_fail(line, $sformatf("message op %0d committed with outcome %0d mask %h", m.op,
                              rec.outcome, rec.mask));
  end
  void'(host_compl_q.pop_front());
  if (m.op == HWB_RECALL_ACK || m.op == HWB_RECALL_ACK_DATA) host_line(line).answers_open--;
  st_host_compl++;
  return 1;
endfunction

function automatic int host_busy_lines();
  int n = 0;
  foreach (host_lines[l])
  if (host_lines[l].pending != HREQ_NONE || host_lines[l].evicting || host_lines[l].ack_queued ||
      host_lines[l].answers_queued > 0)
    n++;
  return n + host_data_exp.num() + host_compl_q.size() + host_req_out.size() + host_wb_out.size() +
      host_cmd_q.size();
endfunction

function automatic int host_held_lines();
  int n = 0;
  foreach (host_lines[l]) if (host_lines[l].state != HS_I) n++;
  return n;
endfunction

// Maintenance reads no directory, so a step must never wait for a recall
function automatic void host_sendback(cs_rec_t rec);
  int dset = int'(rec.line[10:0]);
  if (rec.sb_reason != WAIT_RECALL) return;
  if (rec.src == 4'(SRC_MAINT_TB)) host_fail(rec.line, "a maintenance step was sent back to wait for a recall");
  if (host_rcl_decided.exists(dset)) host_rcl_decided[dset]++;
  else host_rcl_decided[dset] = 1;
endfunction

// Recalls the agent took, checked after the commits of the same cycle
function automatic void host_recall_audit();
  while (host_rcl_audit_q.size() > 0) begin
    bit [40:0] line = host_rcl_audit_q.pop_front();
    int dset = int'(line[10:0]);
    if (host_rcl_taken.exists(dset)) host_rcl_taken[dset]++;
    else host_rcl_taken[dset] = 1;
    if (!host_rcl_decided.exists(dset) || host_rcl_taken[dset] > host_rcl_decided[dset])
      host_fail(line, $sformatf(
                "recall number %0d of directory set %0d, only %0d send-backs waited for a recall there",
                host_rcl_taken[dset], dset, host_rcl_decided.exists(dset) ? host_rcl_decided[dset] : 0));
  end
endfunction

// Host work in flight, printed when the host watchdog fires
function automatic void host_ref_dump();
  int n = 0;
  $display("  host: %0d requests pending, %0d evicts, %0d requests and %0d messages not yet sent, %0d completions open",
           host_pending_count, host_evicting_count, host_req_out.size(), host_wb_out.size(),
           host_compl_q.size());
  foreach (host_lines[l])
  if (host_lines[l].pending != HREQ_NONE || host_lines[l].evicting || host_lines[l].answers_open > 0)
    if (n++ < 16) begin
      bit [47:0] k = pend_key(num_ports + 2, 1'b1, l);
      $display("  host line %h: %s pending %s since %0d, evicting %0d, answers open %0d, last sent back %0d at %0d",
               l, host_lines[l].state.name(), host_lines[l].pending.name(), host_lines[l].t_request,
               host_lines[l].evicting, host_lines[l].answers_open,
               last_sb_reason.exists(k) ? last_sb_reason[k] : -1,
               last_sb_cycle.exists(k) ? last_sb_cycle[k] : -1);
    end
  sb_dump();
endfunction

// Reset discards the agent's cache together with the slice's
function automatic void host_ref_reset();
  host_lines.delete();
  host_req_out.delete();
  host_wb_out.delete();
  host_cmd_q.delete();
  host_grant_exp.delete();
  host_data_exp.delete();
  host_compl_q.delete();
  foreach (host_txn_busy[i]) host_txn_busy[i] = 0;
  host_pending_count = 0;
  host_evicting_count = 0;
  host_dir_grants = 0;
  host_dir_recalls = 0;
  host_rcl_decided.delete();
  host_rcl_taken.delete();
  host_rcl_audit_q.delete();
  host_repaired.delete();
  host_rewritten.delete();
  host_parity_lines.delete();
endfunction
