// Host write-back stream of absent lines through the two host slots, included in dsy_top_tests.svh

// Trip from a host half's WRITE record to its W beat on the memory port, and
// from the BVALID of the write it is chained behind to its own W beat. The
// specification gives no figure for either, so we allow 32 cycles each. It
// bounds a half's record 12 cycles after its room only for a half sent back
// WBB_RES (Write-back entry reservations). We take the same 12 cycles from the
// record before for a write-back channel message that needs no room or finds it.
localparam longint R4_TRIP = 32;

// One round of a host slot, from a free to the next. The half 0 that takes the
// slot is recorded within 12 cycles, its write leaves, its B comes L + 1 cycles
// after the W beat, and the chained half 1 then leaves and frees the slot.
function automatic longint r4_slot_round(longint latency);
  return FP_RECORD + R4_TRIP + latency + 1 + R4_TRIP;
endfunction

// With a(k) the record of line k's half 0, a(k+2) <= max(a(k+1) + g, a(k) + T),
// where T is one slot's round and g the channel's time for one line whose slot is
// free. So lines follow at most max(T / 2, g) apart on average.
function automatic real r4_line_step(longint latency);
  real round = real'(r4_slot_round(latency));
  real line = real'(R4_TRIP + 2 * FP_RECORD);
  return round / 2.0 > line ? round / 2.0 : line;
endfunction

// Longest time for the last W beats of lines i and i+n, n lines apart
function automatic real r4_window_max(longint latency, int lines);
  real step = r4_line_step(latency);
  return lines * step + (real'(r4_slot_round(latency)) - step) + 2 * R4_TRIP;
endfunction

// Longest wait from a RecallAck's acceptance to the record of the operation it
// releases, behind n unfinished lines. The last of them has its half 0 recorded
// within T + (n - 1) steps, its half 1 and the RecallAck follow within 12 cycles
// each once half 0's write has left, and the woken operation then takes a wake-up.
function automatic real r4_recall_max(longint latency, int ahead);
  return real'(r4_slot_round(latency)) + (ahead - 1) * r4_line_step(latency) + R4_TRIP +
      2 * FP_RECORD + FP_WAKE;
endfunction

// The host has flushed its cache and writes back 48 dirty lines that the slice
// no longer holds, while memory gives every B the same latency. Three GPU writes
// to lines the host holds shared are recalled during the stream, and their
// RecallAcks queue behind the DirtyEvicts on the write-back channel.
task automatic t_r4_4_host_wb_stream();
  localparam longint LATENCY = 200;
  localparam int LINES = 48;
  localparam int WINDOW_FIRST = 4;
  localparam int WINDOW_LAST = 28;
  localparam int RECALLS = 3;
  localparam int AGENT_QUEUE = 3;
  int recall_at[RECALLS] = '{32, 38, 44};
  bit [40:0] xs[$];
  bit [40:0] ys[$];
  bit [15:0] poison[$];
  dsy_req writes[RECALLS];
  longint record0[LINES];
  longint record1[LINES];
  longint written[LINES][2];
  longint line_done[LINES];
  int writes_seen[LINES][2];
  longint t_stream, window, worst_wait;
  real rate, floor_rate, window_max;
  int next, fed_recalls, waits, held_both, bad_bytes;
  bit [31:0] quota;
  if (NUM_PORTS < RECALLS + 1) sb_fail("the case needs a port for each recalled write");
  mnt_setup(1);

  // Partition 0 gets eight write-back entries, so that only the two host slots hold the halves back
  reg_read(reg_part(0, 2), quota);
  quota[23:16] = 8'd8;
  reg_write(reg_part(0, 2), quota);
  host_gnt_ready_pct = 100;
  host_rcl_ready_pct = 100;
  host_wb_gap_max = 0;

  // The host holds the X lines exclusive and dirty, some with poisoned words, and the Y lines shared
  for (int i = 0; i < LINES; i++) begin
    xs.push_back(hline(1200 + 5 * i, 0));
    poison.push_back(i % 8 == 3 ? poison_words(i) : 16'h0);
  end
  for (int j = 0; j < RECALLS; j++) ys.push_back(hline(1500 + 7 * j, 0));
  foreach (xs[i]) begin
    host_cmd(HCMD_RU, xs[i]);
    host_cmd(HCMD_STORE, xs[i]);
    if (poison[i] != 0) host_poison_cmd(xs[i], poison[i]);
  end
  foreach (ys[j]) host_cmd(HCMD_RS, ys[j]);
  host_quiesce();
  drain();

  // The slice drops its copies
  mnt_command(MNT_CLEAN_INVAL, MNT_ALL);
  mnt_wait();
  for (int i = 0; i < LINES + RECALLS; i++) begin
    bit [40:0] line = i < LINES ? xs[i] : ys[i-LINES];
    bit dropped = 1'b0;
    for (int k = mnt_first_rec; k < mnt_recs.size(); k++)
    if (mnt_recs[k].line == line && mnt_recs[k].mask[4]) dropped = 1'b1;
    if (!dropped) sb_fail($sformatf("the clean-invalidate did not drop host line %h", line));
  end

  // The stream, fed so that the slice's write-back channel buffer stays full
  mem_b_delay_min = int'(LATENCY);
  mem_b_delay_max = int'(LATENCY);
  fp_log_start();
  t_stream = cycle;
  next = 0;
  fed_recalls = 0;
  while (next < LINES) begin
    if (host_wb_out.size() + host_cmd_q.size() < AGENT_QUEUE) begin
      host_cmd(HCMD_EVICT, xs[next]);
      next++;
      if (fed_recalls < RECALLS && next == recall_at[fed_recalls]) begin
        writes[fed_recalls] =
            gpu_write(fed_recalls + 1, ys[fed_recalls], 1'b0, '1, 3'(NUM_PARTS - 1));
        fed_recalls++;
      end
    end
    @(posedge clk);
  end
  foreach (writes[j]) wait_closed(writes[j], 20000);
  host_quiesce();

  // A half 1 still waits for its half 0's B after the EvictAck
  begin
    longint t_quiet = cycle;
    int halves_written;
    do begin
      wait_cycles(16);
      halves_written = 0;
      foreach (xs[i])
      for (int hf = 0; hf < 2; hf++) begin
        bit seen = 1'b0;
        foreach (mem_w_log[k])
        if (mem_w_log[k].cyc >= t_stream && mem_w_log[k].half == {xs[i], 1'(hf)}) seen = 1'b1;
        if (seen) halves_written++;
      end
    end while (halves_written < 2 * LINES && cycle - t_quiet < 4 * LATENCY);
  end
  cs_log_on = 1'b0;

  // Records of the halves and their memory writes
  foreach (xs[i]) begin
    record0[i] = -1;
    record1[i] = -1;
    for (int hf = 0; hf < 2; hf++) begin
      written[i][hf] = -1;
      writes_seen[i][hf] = 0;
    end
  end
  foreach (cs_log[k])
    if (cs_log[k].valid && cs_log[k].src == SRC_HCPL && cs_log[k].outcome == CS_WRITE)
      foreach (xs[i])
        if (cs_log[k].line == xs[i]) begin
          if (cs_log[k].half == 1'b0 && record0[i] < 0) record0[i] = cs_log[k].cyc;
          if (cs_log[k].half == 1'b1 && record1[i] < 0) record1[i] = cs_log[k].cyc;
        end
  foreach (mem_w_log[k])
    if (mem_w_log[k].cyc >= t_stream)
      foreach (xs[i])
        if (mem_w_log[k].half[41:1] == xs[i]) begin
          bit hf = mem_w_log[k].half[0];
          writes_seen[i][hf]++;
          written[i][hf] = mem_w_log[k].cyc;
        end
  foreach (xs[i]) begin
    if (record0[i] < 0 || record1[i] < 0)
      sb_fail($sformatf("line %h: a half has no WRITE record", xs[i]));
    for (int hf = 0; hf < 2; hf++)
    if (writes_seen[i][hf] != 1)
      sb_fail($sformatf(
              "line %h half %0d: %0d memory writes, expected one", xs[i], hf, writes_seen[i][hf]));
  end

  // Every byte of every half reached memory under WSTRB, with the host's poison on WUSER
  bad_bytes = 0;
  foreach (mem_w_log[k])
    if (mem_w_log[k].cyc >= t_stream)
      foreach (xs[i])
        if (mem_w_log[k].half[41:1] == xs[i]) begin
          bit [ 41:0] h = mem_w_log[k].half;
          bit [511:0] image = img_get(h);
          bit [  7:0] image_poison = img_pget(h);
          if (mem_w_log[k].strb != '1)
            sb_fail($sformatf(
                    "half %h written with WSTRB %h, expected every byte", h, mem_w_log[k].strb));
          if (mem_w_log[k].user != image_poison)
            sb_fail($sformatf(
                    "half %h written with WUSER %h, the host's poison is %h",
                    h,
                    mem_w_log[k].user,
                    image_poison
                    ));
          for (int b = 0; b < 64; b++)
          if (!image_poison[b/8] && mem_w_log[k].data[b*8+:8] != image[b*8+:8]) bad_bytes++;
          if (mem_compare(h) != 0) sb_fail($sformatf("half %h: memory differs from the image", h));
        end
  if (bad_bytes != 0)
    sb_fail($sformatf("%0d bytes of the host's data reached memory with the wrong value", bad_bytes
            ));

  // Rate in steady state, from the last W beat of each line
  foreach (xs[i]) line_done[i] = written[i][0] > written[i][1] ? written[i][0] : written[i][1];
  window = line_done[WINDOW_LAST] - line_done[WINDOW_FIRST];
  rate = 1000.0 * (WINDOW_LAST - WINDOW_FIRST) / real'(window);
  window_max = r4_window_max(LATENCY, WINDOW_LAST - WINDOW_FIRST);
  floor_rate = 1000.0 * (WINDOW_LAST - WINDOW_FIRST) / window_max;
  $display(
      "r4_4: B latency %0d, lines %0d to %0d written back in %0d cycles, %0.2f lines per 1000 cycles (floor %0.2f, two slots of one round trip each pass at most %0.2f)",
      LATENCY, WINDOW_FIRST, WINDOW_LAST, window, rate, floor_rate, 2000.0 / real'(LATENCY));

  // Both slots held: a half sent back WBB_RES while two halves recorded before it had not yet written
  waits = 0;
  held_both = 0;
  foreach (cs_log[k])
    if (cs_log[k].sb_valid && cs_log[k].src == SRC_HCPL && cs_log[k].sb_reason == WAIT_WBB_RES &&
        cs_log[k].cyc >= record0[WINDOW_FIRST] && cs_log[k].cyc <= record1[WINDOW_LAST]) begin
      int in_flight = 0;
      waits++;
      foreach (xs[i]) begin
        if (record0[i] < cs_log[k].cyc && written[i][0] >= cs_log[k].cyc) in_flight++;
        if (record1[i] < cs_log[k].cyc && written[i][1] >= cs_log[k].cyc) in_flight++;
      end
      if (in_flight >= 2) held_both++;
    end
  $display(
      "r4_4: %0d WBB_RES records of host halves in the window, %0d of them with two halves between record and W beat",
      waits, held_both);

  // RecallAck waits
  worst_wait = 0;
  foreach (ys[j]) begin
    longint accepted = -1;
    longint answer = -1;
    longint released = -1;
    int ahead = 0;
    bit recalled = 1'b0;
    foreach (host_ack_log_line[k])
    if (host_ack_log_line[k] == ys[j] && host_ack_log_op[k] == HWB_RECALL_ACK && accepted < 0)
      accepted = host_ack_log_cycle[k];
    if (accepted < 0) sb_fail($sformatf("no RecallAck of line %h was accepted", ys[j]));
    foreach (cs_log[k]) begin
      if (cs_log[k].line != ys[j]) continue;
      if (cs_log[k].src == SRC_HCPL && cs_log[k].valid && answer < 0) answer = cs_log[k].cyc;
      if (int'(cs_log[k].src) == j + 1 && cs_log[k].sb_valid && cs_log[k].sb_reason == WAIT_RECALL)
        recalled = 1'b1;
      if (int'(cs_log[k].src) == j + 1 && cs_log[k].valid && released < 0) released = cs_log[k].cyc;
    end
    foreach (xs[i]) begin
      longint sent = -1;
      foreach (host_ack_log_line[k])
      if (host_ack_log_line[k] == xs[i] && host_ack_log_op[k] == HWB_DIRTY_EVICT)
        sent = host_ack_log_cycle[k];
      if (sent >= 0 && sent < accepted && record1[i] > accepted) ahead++;
    end
    if (!recalled)
      sb_fail($sformatf("the write of line %h was never sent back to wait for its recall", ys[j]));
    if (answer < 0 || released < 0)
      sb_fail($sformatf("line %h: the RecallAck or the write has no record", ys[j]));
    $display(
        "r4_4: RecallAck of line %h accepted at %0d behind %0d DirtyEvicts, COMPL record +%0d, write recorded +%0d (bound %0.0f), answered +%0d",
        ys[j], accepted, ahead, answer - accepted, released - accepted, r4_recall_max(
        LATENCY, ahead), writes[j].t_first_rsp - accepted);
    if (ahead > 3)
      sb_fail($sformatf(
              "RecallAck of line %h accepted behind %0d messages, the buffer holds 4", ys[j], ahead
              ));
    if (ahead < 2)
      sb_fail($sformatf("RecallAck of line %h accepted behind only %0d DirtyEvicts", ys[j], ahead));
    if (real'(released - accepted) > r4_recall_max(LATENCY, ahead))
      sb_fail($sformatf(
              "the write of line %h was recorded %0d cycles after its RecallAck was accepted, bound %0.0f",
              ys[j],
              released - accepted,
              r4_recall_max(
                  LATENCY, ahead
              )
              ));
    if (released - accepted > worst_wait) worst_wait = released - accepted;
  end

  $display(
      "r4_4: %0.2f lines per 1000 cycles, longest wait from a RecallAck to its write's record %0d cycles",
      rate, worst_wait);

  // The stress was reached. A stream that the slots hold back makes the head half
  // wait once in every slot round (two lines), and we ask for one in every two.
  if (held_both < (WINDOW_LAST - WINDOW_FIRST) / 4)
    sb_fail($sformatf(
            "only %0d halves of the window waited while both host slots were held, %0d needed",
            held_both,
            (WINDOW_LAST - WINDOW_FIRST) / 4
            ));

  // The floor
  if (rate < floor_rate)
    sb_fail(
        $sformatf(
        "%0.2f lines per 1000 cycles, floor %0.2f at a B latency of %0d", rate, floor_rate, LATENCY
        ));

  // The host's data read back
  mem_b_delay_min = 1;
  mem_b_delay_max = 8;
  foreach (xs[i]) begin
    cp_read(i % NUM_PORTS, {xs[i], 7'b0}, 1'b1, '1, 3'(0));
    cp_read((i + 1) % NUM_PORTS, {xs[i], 7'h40}, 1'b1, '1, 3'(0));
  end
  drain();
  restore_partitions();
  host_gnt_ready_pct = 80;
  host_rcl_ready_pct = 80;
  host_wb_gap_max = 3;
endtask

`DSY_TEST("r4_4_host_wb_stream", t_r4_4_host_wb_stream())
