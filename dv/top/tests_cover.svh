// Tests for cover points and code that the other tests leave unreached, included in dsy_top_tests.svh

// Host lines of partition p, one directory set each
function automatic bit [40:0] backlog_line(int p, int j);
  return hline(1400 + p * 32 + j, 0);
endfunction

// A backlog of writes behind slow recalls: the host request limit, the recall queue, the
// recall-wait pool, every partition's queue quota and the whole queue fill up in turn
task automatic t_cov_recall_backlog();
  localparam int PER_PART = 24;
  int parts = NUM_PARTS;
  dsy_req writes[$];
  wait_ready();

  // Host takes every line exclusive, with grants held so that requests pile up
  host_max_pending = 16;
  host_hold_grants = 1;
  for (int p = 0; p < parts; p++)
  for (int j = 0; j < PER_PART; j++) host_cmd(HCMD_RU, backlog_line(p, j));
  wait_cycles(1500);
  host_hold_grants = 0;
  host_quiesce();
  host_max_pending = 8;
  if (host_held_lines() != parts * PER_PART)
    sb_fail($sformatf("host holds %0d lines, expected %0d", host_held_lines(), parts * PER_PART));

  // Recalls not taken: the recall queue fills, and later writes retry
  host_hold_recalls = 1;
  for (int j = 0; j < 12; j++)
    writes.push_back(gpu_write(j % NUM_PORTS, backlog_line(0, j), j % 2, {rand_mask32(), rand_mask32()},
                               3'(0)));
  wait_cycles(600);

  // Recalls taken but answered late: waiters fill the pool, the quotas and the queue
  host_recall_delay = 4000;
  host_hold_recalls = 0;
  for (int j = 0; j < PER_PART; j++)
  for (int p = (j < 12) ? 1 : 0; p < parts; p++)
    writes.push_back(gpu_write((p + j) % NUM_PORTS, backlog_line(p, j), j % 2,
                               {rand_mask32(), rand_mask32()}, 3'(p)));
  wait_cycles(3000);
  foreach (writes[i])
  if (writes[i].closed) sb_fail("a write to a held line finished before the host answered its recall");
  host_recall_delay = 0;
  drain();
  host_quiesce();

  // Every line is back in the slice alone; read it at both scopes
  for (int p = 0; p < parts; p++)
  for (int j = 0; j < PER_PART; j++) begin
    void'(gpu_read(j % NUM_PORTS, backlog_line(p, j), 1'b0, j % 2, 3'(p)));
    void'(gpu_read((j + 1) % NUM_PORTS, backlog_line(p, j), 1'b1, 1'b1, 3'(p)));
  end
  drain();
  if (host_held_lines() != 0) sb_fail("host still holds lines after a GPU write to each");
  host_stats();
endtask

`DSY_TEST("cov_recall_backlog", t_cov_recall_backlog())
