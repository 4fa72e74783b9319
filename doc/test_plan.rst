Test plan
=========

The slice is verified at two levels. Unit benches in ``dv/unit`` drive the
hardest units alone, and the top-level bench in ``dv/top`` drives every port
of ``dsy_l2_slice`` with bus-functional models and checks every response
against the transaction-level reference model. The reference model follows
the commit stream, so a read is checked against the last write before it in
the serialization order, and every byte written back to memory is checked
when the bench drains. Assertions in the bound checkers of ``dv/sva`` run in
every test.

Tests are named here as bench/test. Every test in the tables runs in
``make test`` on the seeds of its bench's ``tests.list``. The top-level tests
run on the default build, and some of them also on the two builds of
``dv/top/configs.list``. The soak is the exception, with seeds of the small
build only in the test list (see Soak). The small build puts every parameter at the lower
end of its range, and the mixed build combines 8 ways and 32 MSHRs with 8
ports and 8 partitions:

==============  ==================================================  ================================
Build           Parameters                                          Tests
==============  ==================================================  ================================
``top``         the defaults (1 MiB, 16 ways, 8 ports, 128 MSHRs,   every top-level test but soak
                8 partitions)
``top_small``   128 KiB, 8 ways, 4 ports, 32 MSHRs, 1 partition     smoke, random_mix, partial_fill,
                                                                    full_sector_write, dirty_evict,
                                                                    hio_order, axi_bursts,
                                                                    axi_errors, malformed,
                                                                    mem_errors, part_locked_ways,
                                                                    mnt_clean_all, host_random,
                                                                    host_maint_held,
                                                                    fcov_wait_sweep, rsp_hold_fill,
                                                                    rsp_hold_parity,
                                                                    r8_3_wake_through_hold,
                                                                    res_wake_mshr, res_wake_wbb, soak
                                                                    (the listed seeds, see Soak)
``top_mixed``   1 MiB, 8 ways, 8 ports, 32 MSHRs, 8 partitions      smoke, random_mix, dirty_evict,
                                                                    axi_errors, fair_share,
                                                                    mnt_scopes, host_random,
                                                                    host_maint_held
==============  ==================================================  ================================

Coverage
--------

``make test`` builds every bench with Verilator's line, branch and user
coverage, and each test writes its own counters. ``make coverage`` merges
the counters of every test that passed, over all benches and builds, and
reports each file under ``rtl/`` and the total. A failing test adds nothing.
Code of the testbench and the checkers is not counted. The target fails
when any of the following holds:

* fewer than 90% of the RTL lines were executed,
* fewer than 90% of the RTL branches were taken,
* a cover point of the table below was never hit, or is missing from the
  data or from this plan,
* a covergroup bin was never hit and the known issues do not list it with
  its reason (see Functional coverage below).

Code that is never elaborated in a shipped build has no coverage point and
does not count either way. Exclusions are listed in
``dv/coverage/exclusions.txt``, one per line, with the first source line's
text and the reason. An exclusion is only for code that cannot run in a
shipped build, never for code that no test reaches. The missed points of the
last run are in ``build/coverage/missed.txt``, and annotated sources in
``build/coverage/annotated``.

Features
--------

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Feature
     - Tests
     - Cover points
   * - Hits, misses and fills
     - top/smoke, top/hits_misses, top/random_client, top/random_mix,
       mshr/basic, mshr/merge, mshr/random, mshr/fetch_only (reads of single
       halves joining fetches under a 100 to 200 cycle memory), mshr/inflight
       (every MSHR with both halves in flight at once), mshr/half_full (four
       reads join each half of a miss and the fifth of each half is sent
       back), mshr/stream,
       mshr/backlog (64 misses of four reads a half returned back to back,
       where fills find every answer slot taken and R keeps at least one
       beat in two cycles), wbb/rd_inflight (at least 180 reads in flight over 4,000 cycles
       against a 200-cycle memory),
       tag_pipe/smoke, tag_pipe/random, tag_pipe/pending_half,
       data_array/fill_wait (a fill whose banks never go quiet still gets in),
       and the R back-pressure bound in the slice checker of every top-level
       test
     - ``c_wait_mshr``
   * - Writes allocate without a fill and keep byte-valid masks
     - top/partial_fill, top/full_sector_write, tag_pipe/partial,
       data_array/fill_merge
     - ``c_write_allocate``, ``c_partial_read_fill``
   * - Same-line order and hazard tracking
     - hnq/smoke, hnq/bypass (an entry admitted to an empty queue issues
       in the next cycle), hnq/rate (one issue per cycle from a backlogged
       partition), hnq/same_line, hnq/random, hnq/event_offsets (MSHR, B,
       recall and way events at every offset around a send-back), hnq/aux_mnt
       (completion and maintenance operations among queue entries of six
       lines), tag_pipe/events, top/random_mix, top/dr4_event_sweep
     - ``c_wait_none``
   * - Host I/O writes visible in arrival order
     - top/hio_order, hnq/host_order, hnq/host_b2b (host writes piled up
       behind a held first one issue back to back once it commits), tag_pipe/hseq
     - ``c_wait_hseq``, ``c_hio_write_behind_miss``
   * - Eviction and masked write-back
     - top/dirty_evict, top/dr1_victim_order, top/dr2_writeback_order,
       top/r2_evict_then_read (a read of the victim a few cycles behind the
       evicting write), top/r2_evict_exact, top/dr1_narrow (a partition of two
       ways writes over its own dirty lines and reads them back),
       top/cov_wb_backpressure, top/cov_miss_behind_wb,
       top/cov_read_behind_clean, tag_pipe/dirty_evict, tag_pipe/evict_race,
       data_array/victim_order, wbb/wb_basic, wbb/wb_same_line,
       wbb/wb_one_line (new write-backs of one line meet the B of the one
       before), wbb/wb_random
     - ``c_wait_wb``
   * - Per-partition quotas of the queue, MSHRs and write-back buffer
     - top/part_quota_churn, top/part_target_full, ingress/queue_full,
       ingress/quota_change (quotas rewritten under traffic, also below the
       count held), hnq/res_dr3 (MSHR and write-back waiters woken by the level of
       availability, which stays low for long phases), tag_pipe/resources, mshr/quota,
       wbb/wb_quota
     - ``c_wait_mshr_res``, ``c_wait_wbb_res``
   * - Way masks, locked ways and replacement
     - top/part_locked_ways, top/config_under_traffic, top/r3_2_way_pass_stall,
       top/r3_3_way_pass_mask, tag_pipe/way_mask, tag_pipe/plru (every victim
       checked against the tree pseudo-LRU), tag_pipe/way_wait,
       tag_pipe/way_inflight, tag_pipe/way_retry (an allocation under 40 hits
       to its only own way goes back at most twice, with the set hold of the
       ordering queue modelled), tag_pipe/way_retry_write (a full-half write
       issued 1 to 4 cycles after a hit on the line in its only own way goes
       back once, 5 or 6 cycles after it takes the way at once, and under 40
       hits it goes back once or twice), hnq/way_wake, hnq/way_one, hnq/alloc_hold and
       hnq/alloc_hold_mix (send-backs for held ways at most twice in a row
       without stalls, and the allocation hold under completions, maintenance
       holds, host writes and a stalled port, with the allocation hold checker),
       hnq/alloc_hold_cpl (completions of a held set taken within 6 cycles, and
       a third send-back for held ways only with a completion of the set ahead),
       hnq/way_hold (three or more woken way waiters of a set held by a long
       maintenance hold give their ways back in turn, none twice while another
       waits to)
     - ``c_wait_way``
   * - Weighted fair arbitration
     - top/fair_share, top/fair_reweight, top/fair_idle_return, every ``wfq`` test,
       ingress/basic, ingress/shares, ingress/scarce (small quotas shared by
       many sources, none may starve), hnq/wfq_share (issue shares at
       4:2:1:1), wbb/mem_share, wbb/mem_share_mixed (reads and write-backs of
       every partition, with writes of one or two beats)
     - none, the shares are measured by the tests
   * - Atomics
     - top/atomic_int_hammer, top/atomic_fp, top/atomic_directed,
       top/atomic_ecc, atomic_alu/vectors, atomic_alu/vectors_gaps (the
       vectors shuffled, with idle cycles between them), tag_pipe/atomic,
       data_array/atomic_forward (atomics to one word at every spacing, with
       reads and writes of the word and its row), data_array/atomic_vectors
       (every ALU vector through a bank), data_array/atomic_random,
       data_array/atomic_conflict (the same on two sets of four ways)
     - ``c_atomic_fetch``, ``c_atomic_fill_in_flight``
   * - Maintenance by range, partition and whole cache
     - top/mnt_clean_all, top/mnt_scopes, top/mnt_range_misses,
       top/mnt_back_to_back, top/cov_mnt_range_top, top/prog_maint_hot_set,
       top/mnt_miss_behind_clean, top/mnt_atomic_under_walk,
       top/mnt_r24_slow_b (lines evicted just before a clean of their range
       wait behind a slow B, and DONE does not come before that B),
       ``maint/*``
     - ``c_range_inval_over_miss``
   * - Way-mask shrink
     - top/mnt_shrink_ways, top/mnt_dr1_freed_ways, top/prog_mask_walk_order,
       maint/shrink
     - ``c_shrink_dirty_line``
   * - Set steps under a hot set, and the set hold
     - top/prog_maint_hot_set, top/r3_4_mnt_hold_stall, maint/hot_set (four
       sets written in every cycle, at most two send-backs and NUM_WAYS
       commits per set step, plus one send-back per hold given up for
       write-back room), maint/mshr_stall (a set step blocked by an MSHR that
       stays allocated for 30,000 cycles waits without issuing or holding its
       set, and the set's traffic goes on), hnq/set_hold, and the assertions
       of the maintenance and hold checkers
     - none, the bound is checked on every set step
   * - Way-mask walks against a waiting command
     - maint/rsv_turn (the bench's commit model keeps one step's write-back
       reservation and sends back every other step that needs an entry, and
       whole-cache cleans must finish), maint/order_cmd, maint/order_walk,
       maint/order_rotate (mask writes
       over partitions 3 to 1 while a command waits, and the running walk
       keeps its ways), maint/shrink, top/prog_mask_walk_order
     - none, the tests check the order of the walks
   * - Host ownership, grants and recalls
     - top/host_smoke, top/host_sys_read, top/host_write_shared,
       top/host_random, top/host_recall_before_grant_ack (no recall is
       offered before the GrantAck of the line's latest grant),
       top/host_request_before_grant_ack (an upgrade that overtakes the
       GrantAck of the previous grant waits for it),
       top/host_request_under_recall (a request for the victim of a directory
       eviction waits for its recall), top/host_grant_stall (a host that stops
       taking grants stops only its own requests), top/r6_5_dir_entry_steal
       and top/r6_5_pending_entry (the pending entry of a fetching request),
       top/r7_3_answer_window (the answer of a directory eviction hands the
       entry to its request), ``hod/*``, ``tag_host/*``
     - ``c_wait_recall``, ``c_recall_to_shared``
   * - Write-back channel data of absent lines written to memory through the
       write-back buffer, ahead of later fetches of the line
     - tag_pipe/host_direct (MSHRs hold every way of partition 0 in the set),
       tag_pipe/random, wbb/wb_host, wbb/wb_host_tight (partition 0 at one
       write-back entry)
     - none, every half is checked by the tests
   * - Write-back entry reservations of write-back channel halves and
       maintenance steps
     - wbb/wb_reserve (room of every user against the rule, and no second
       send-back of a waiter once room was kept for it), wbb/wb_rsv_room
       (the same with NONE records of both waiters and a quota going to
       zero, and the room output to the engine), wbb/wb_rsv_full (quotas
       that sum above the buffer, with the step's room made by another
       partition's frees), maint/rsv_hold (the holder waits for its entry,
       takes its set hold and issues under it ahead of the turn, through
       NONE records and owner changes), tag_pipe/host_reserve (reservation
       records, and no partition 0 write takes a kept entry),
       top/hang_host_wb_reserve, and the step's bound in the slice checker of
       every top-level test
     - none, the tests and the reservation checkers check every record
   * - Maintenance over lines the host holds
     - top/host_maint_held, top/host_maint_random
     - none, the tests check every record of the held lines
   * - Directory eviction
     - top/host_dir_evict, top/dr5_dir_set_pair,
       top/host_directory_set_race
     - ``c_dir_evict``
   * - Backlogs behind a slow host: the request limit, the recall queue, the
       recall-wait pool and the whole ordering queue
     - top/cov_recall_backlog, top/r2_5_recall_pool, top/prog_recall_flood,
       top/r3_2_rcl_room_stall, top/r3_5_host_part0_empty, hnq/rcl_full,
       hnq/wake_stall, hnq/rcl_order (recall-room waiters of every partition
       woken oldest first), hnq/rcl_adm_order (woken by admission order when
       their records come in another order), hnq/wake_hold (woken waiters of
       held sets give their wake-up back, and within 40 cycles the wake-up
       goes to a waiter outside the held sets), top/prog_rcl_priority
     - ``c_host_requests_full``, ``c_recall_queue_full``, ``c_pool_full``,
       ``c_pool_share_full``, ``c_hnq_full``, ``c_hnq_quota_full``
   * - SECDED, tag and directory parity, poison
     - top/err_data_read, top/err_fill_merge, top/err_tag_parity,
       top/dr13_dir_parity, top/host_parity_recall_open, top/err_poison_flip,
       top/err_data_axi, top/err_tag_axi, top/err_host_request, top/cov_scrub_starve,
       top/cov_scrub_aged (a corrected word whose scrub waits its full age
       while atomics of every port keep its bank busy, then rewrites the word),
       top/host_parity_sources, top/host_parity_grant_overtaken,
       top/err_scrub_second_flip, tag_pipe/parity, data_array/ecc_single,
       data_array/ecc_double, data_array/ecc_random, data_array/scrub_burst
       (correctable errors in six rows of one bank read back to back),
       data_array/scrub_wait (a scrub whose bank never goes quiet),
       data_array/scrub_double, data_array/dr11_corr_write,
       data_array/dr11_uncorr_partial, data_array/dr11_atomic,
       data_array/atomic_ecc, data_array/poison_flip (a poison codeword with
       one more flipped bit stays uncorrectable), mshr/poison
     - none, every injected error is checked by the test
   * - Poison on the host channels: write-back halves stored as poison, grants
       of poisoned words and of words a failed fetch left undefined
     - top/host_poison_grant, top/host_poison_writeback, top/host_fetch_persistent,
       top/r3_1_fetch_err_evict, data_array/host_poison, data_array/grant_poison, data_array/random,
       hod/grants, hod/writebacks
     - none, every injected error is checked by the test
   * - Memory errors and AXI errors
     - top/mem_errors, top/err_memory, top/axi_errors, top/malformed,
       top/err_fill_sources, top/err_atomic_fetch, top/host_fetch_persistent,
       top/err_mnt_write, top/err_req_apb, top/cov_err_same_cycle, tag_pipe/atomic_err,
       tag_pipe/repair, hnq/fetch_err, mshr/error, wbb/wb_error
     - none
   * - Reset under traffic and the first access after reset
     - top/reset_mid_traffic, top/host_reset, top/mnt_reset_walk,
       ports/mixed_reset, hnq/reset_mid, ingress/reset, mshr/reset,
       tag_pipe/reset, data_array/reset, wbb/reset_mid, atomic_alu/reset
       (operations in flight at reset are dropped), and wbb/wb_basic on a
       second seed with the reset already low at time zero
     - none
   * - Configuration registers
     - top/apb_regs, ``regs/*``
     - none
   * - Client and AXI port protocol: beats, reorder, response order and
       malformed requests against a stand-in for the rest of the slice
     - ports/client_basic, ports/client_random, ports/latency (a response that
       reaches an idle port leaves in the next cycle), ports/axi_basic, ports/axi_random,
       top/axi_bursts (random bursts of 16 and 128 beats on both AXI ports
       beside client traffic), top/r2_axi_miss_then_hits (a long copy-engine
       read whose first chunk misses and the rest hit), top/part_ce_stream
       (copy-engine reads of streaming misses, with the port's R rate printed
       and no bound on it)
     - none
   * - Backpressure: a response channel held not ready, and sources out of
       credit
     - top/dr9_blocked_port (one port held not ready during its fills, then
       writes to the same lines), top/random_mix with ``+rsp_ready_pct``,
       ports/client_stall, ports/axi_stall, hnq/credit_starve, mshr/credit
     - none
   * - Isolation of a quiet partition and the data banks
     - top/dr10_bank_isolation (a busy partition on even ways does not slow a
       quiet partition's hits), top/target_isolation
     - none, the tests measure the added latency
   * - Data-array bank order and throughput
     - data_array/smoke, data_array/forward (back-to-back read-modify-writes
       of one word with reads between them), data_array/random,
       data_array/random_conflict (two sets of four ways), data_array/perf
       (random read hits at full rate), data_array/perf_mix (mixed traffic at
       one commit per cycle)
     - none

Targets
-------

Each target of the interface specification (Figures) has one top-level test,
which prints a ``TARGET`` line with the measured value and its bound and
fails when the bound is missed. The bounds are the specification's.

=========================  =============================================================
Test                       What it measures
=========================  =============================================================
top/target_hit_latency     worst latency of 16 reads that hit, one at a time from every
                           port, handshake cycle counted as cycle 0 and the first
                           response beat included, with every response channel ready
top/target_lookups         hits per cycle over 2,000 cycles while all eight ports issue
                           random sector reads of 256 cached lines, with no miss allowed
top/target_stream          memory read beats per cycle over 1,200 cycles of streaming
                           64-byte read misses from every port against the 200-cycle
                           memory model
top/fair_share             tag-slot and memory-beat shares of four partitions weighted
                           4:2:1:1 over 100,000 cycles, with quotas in proportion and the
                           memory paced to be the bottleneck for the beat share
top/target_isolation       added mean hit latency of a quiet partition while another
                           hammers one line with atomics and thrashes its own ways, and
                           that the quiet partition's ready never drops under its quota
=========================  =============================================================

Errors
------

Every row of the Errors table of the interface specification is driven at the
top level. The tests below check the answer each requester gets, the error
counters, the last-error registers and the interrupt, and then keep traffic
running with the reference model checking every response. The tests whose
names start with ``err_`` and are not marked otherwise inject their errors
while client traffic runs on other sets, so the error log sees only the
injected events.

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Error
     - Sources driven
     - Tests
   * - Malformed client request
     - every client port, and a disabled partition
     - top/malformed, top/atomic_err, top/err_req_apb
   * - Unsupported AXI burst
     - copy engine and host I/O, reads and writes
     - top/axi_errors, top/err_req_apb
   * - Correctable data error
     - client reads, fill merges, write-backs, atomics, copy-engine and host
       I/O reads, host grants
     - top/err_data_read, top/err_fill_merge, top/err_writeback,
       top/err_two_events, top/dr11_scrub_race, top/atomic_ecc,
       top/err_data_axi, top/err_host_request
   * - Uncorrectable data error
     - client reads, fill merges, write-backs, atomics, partial writes,
       copy-engine and host I/O reads, host grants, host write-back data,
       a scrub
     - top/err_data_read, top/err_fill_merge, top/err_writeback,
       top/atomic_ecc, top/dr11_poison_write, top/err_poison_flip,
       top/r2_poison_writeback, top/err_data_axi, top/host_poison_grant,
       top/host_poison_writeback, top/err_scrub_second_flip
   * - Tag parity error
     - client reads, a copy-engine read and a host I/O write
     - top/err_tag_parity, top/err_tag_axi
   * - Directory parity error
     - client writes and sys-scope client reads, copy-engine and host I/O
       writes and sys-scope reads, host ReadUnique, a sys-scope read while
       the line's grant is on its way
     - top/dr13_dir_parity, top/host_parity_recall_open,
       top/host_parity_sources, top/host_parity_grant_overtaken
   * - Memory read error
     - client, copy-engine and host I/O reads waiting on one fill, a write
       behind it, atomics, host requests, persistent errors under host
       requests and atomics
     - top/err_memory, top/mem_errors, top/err_fill_sources,
       top/err_atomic_fetch, top/err_host_request, top/host_fetch_persistent
   * - Memory write error
     - write-backs of evictions and of a maintenance command
     - top/err_memory, top/mem_errors, top/err_mnt_write
   * - Unmapped APB access
     - holes in the map and unaligned addresses, also under traffic
     - top/apb_regs, top/err_req_apb

Each test injects its errors as follows. Data errors flip one or two bits of
a stored codeword through the RAM model, tag parity errors flip one bit of a
tag entry, and directory parity errors one bit of a directory entry. Memory
errors are answered by the memory model with RRESP or BRESP SLVERR, for one
read or write of a chosen half line or line, or for every read of a half until
the test takes the error off (top/err_atomic_fetch, top/host_fetch_persistent).
Where a request may wait for ever, the test gives it a cycle limit, so a retry
without end fails the test.

Host channel poison
~~~~~~~~~~~~~~~~~~~

The host agent keeps a poison mark per 64-bit word of every line it holds. It
takes the marks from ``ho_gnt_poison`` with each grant beat and sends them on
``ho_wb_poison`` with the data of DirtyEvict and RecallAckData. A store that
covers a whole word clears its mark, and a test can mark chosen words of a
line the host owns exclusive (the agent's HCMD_POISON command), which also
makes the line dirty.

The reference model takes the expected marks of a grant from the image at its
HOST record. A word poisoned there must be marked, a good word must not be
marked and must carry the image's data, and an undefined word is not
compared. After a host request's own fetch failed, the model reads the sectors
of its REPAIR records. Every word of a sector that went back to invalid must
be marked. A word of a sector that went back to partial may be marked, because
the model does not track which bytes are valid, and otherwise must carry the
image's data. A word that a host data message marks poisoned becomes poisoned in
the image at its WRITE record, whatever data came with it. From there the
usual checks apply: POISON on a client read, SLVERR on an AXI read, WUSER on
the write-back to memory, and poison again on a read from memory.

=================================  ==========================================================
Test                               What it drives
=================================  ==========================================================
top/host_poison_grant              Memory poison (RUSER) on two words, then a ReadShared or
                                   ReadUnique of the line while it is absent, after GPU reads
                                   filled it, or after a GPU write replaced one poisoned
                                   word. Exclusive copies are stored into and written back.
                                   The grant logs one uncorrectable DATA event per sector
                                   that holds a poisoned word.
top/host_poison_writeback          Two words marked by the host, returned by DirtyEvict,
                                   by RecallAckData after a recall to invalid and after a
                                   recall to shared. Client and copy-engine reads, a later
                                   grant, eviction to memory and a read from memory follow.
                                   The write-back logs nothing, and the later grant one
                                   uncorrectable DATA event per sector.
top/host_fetch_persistent          Every fetch of a half fails under a ReadShared, a
                                   ReadUnique with both halves failing, a ReadShared over a
                                   partly written sector, an atomic and a host request of the
                                   same half in both orders, and an atomic alone. Each
                                   operation fetches once at most, the atomic answers ERR,
                                   the host is granted with every word of the failing half
                                   poisoned, and MEMRD is logged.
top/host_parity_sources            A bit of a held line's directory entry flips, and a
                                   copy-engine write, a host I/O write, a sys-scope read from
                                   either AXI port or a host ReadUnique of the line meets it.
                                   One RecallToInvalid and one DIR error are expected.
top/host_parity_grant_overtaken    The case host_parity_recall_over_grant: the GrantShared
                                   of A is held in the grant channel, A's entry flips, and a
                                   sys-scope read of A recalls it. The host answers RecallAck,
                                   then takes the grant and holds A with no directory entry,
                                   as the interface specification (Directory and recalls)
                                   accepts. The host then evicts A.
=================================  ==========================================================

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Case
     - Tests
     - Cover point
   * - A partial-sector write followed by a read of the missing bytes
     - top/partial_fill, top/random_mix
     - ``c_partial_read_fill``
   * - An atomic to a line whose fill is in flight
     - top/atomic_directed, top/atomic_int_hammer
     - ``c_atomic_fill_in_flight``
   * - A range invalidate over outstanding misses
     - top/mnt_range_misses, maint/range_over_misses
     - ``c_range_inval_over_miss``
   * - Shrinking a way mask over dirty lines
     - top/mnt_shrink_ways
     - ``c_shrink_dirty_line``
   * - A host-port write ordered behind a miss to another line
     - top/hio_order
     - ``c_hio_write_behind_miss``
   * - A recall crossing a DirtyEvict
     - top/host_recall_cross_evict
     - ``c_recall_cross_dirty_evict``
   * - The recall-wait pool full
     - top/cov_recall_backlog
     - ``c_pool_full``
   * - A directory eviction
     - top/host_dir_evict
     - ``c_dir_evict``

Forward progress
----------------

These tests load one resource until it is full or hot and check that the
operations behind it finish within a bound that the test states, and that
other partitions do not notice. Each prints its measured figures next to
its bound.

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - Test
     - Stimulus
     - Checks
   * - top/prog_recall_flood
     - Partition 1 writes 40 host-held lines (sys scope, so each needs a
       RecallToInvalid) while the host answers every recall 3,000 cycles
       late. Partition 2 reads lines that hit, first one at a time and then
       backlogged on four ports, once before the flood and once while the
       recall record is full.
     - Partition 2's worst hit latency is no worse than unloaded, and none of
       the writes finishes before the host answers. Partition 1's
       send-backs for a full recall record (reasons WAIT_NONE and
       WAIT_RCL_FULL) are at most the writes plus the recalls sent (80). Partition
       2's lookups per cycle fall by no more than those send-backs and two
       slots per write could take in the 1,500-cycle window.
   * - top/prog_rcl_priority
     - Port 2 fills the recall record with 16 sys-scope writes of host-held
       lines, answered 1,500 cycles late, and a write of line X from port 1
       then waits RCL_FULL. From 40 cycles before the first answer is due,
       ports 3 to 7 write 24 more host-held lines, one every four cycles.
     - X's recall is the first one sent after the record filled, because X
       was the only waiter when the first room was freed. At least one
       stream write is sent back RCL_FULL, so the case is reached. Every
       write finishes and the host's lines are checked at the end.
   * - top/prog_maint_hot_set
     - Whole-cache clean-invalidates while two ports per set write full
       halves of one line (``+hot_lines=N`` for more) in each of four sets,
       so the writes hit and each set is written in nearly every cycle, over
       64 dirty lines in other sets, at an MNT_INTERVAL of 6
       (``+hot_interval=N``). The command is repeated, at most eight times
       (``+hot_rounds=N``), until the step of a hot set has been held.
     - The step of a hot set is sent back NONE twice in one set pass, so the
       set is held, and from then until the step's last commit at most eight
       client writes of that set commit (those issued before the hold). Every
       hot set's step commits at most NUM_WAYS times and is sent back WAY at
       most once. Each command is done within twice its time with no traffic
       plus two maintenance intervals for each step the held-set bound allows,
       memory holds every byte in scope at DONE, and every written line reads
       back as the reference model has it.
   * - top/hang_wbb_quota_zero
     - Partition 1 writes 24 whole lines and its write-back quota is then set
       to zero. A range clean, a whole-cache clean-invalidate and the removal
       of every way of partition 1 run over the dirty lines, and a last
       clean-invalidate has the quota set to zero after it was accepted,
       while partition 1 writes other lines.
     - Each walk finishes within twice the time of a walk with nothing to
       do, plus its write-backs and memory round trips. Every line is written
       back, memory holds every byte in scope, the dropping walks leave every
       line out of the cache, and every line reads back as the reference
       model has it.
   * - top/hang_host_wb_stall
     - Partition 0 keeps two ways. Port 7 holds its response channel while
       two partition 0 misses of one set, two reads each, wait for their
       fills behind hit reads that took the port's response space. The host
       then writes back a line of that set that is absent from the slice
       (DirtyEvict, and in a second round RecallAckData), with one poisoned
       word, and partition 1 reads a host-held line of another set at sys
       scope.
     - A partition 0 read of the set is sent back WAY first, so every way of
       partition 0 there is held. Partition 1's read is answered within
       3,000 cycles and the host's messages finish while port 7 is held, and
       both halves of the absent line are written to memory in that time.
       After port 7 drains, the line reads back with its poison, no fetch of
       it goes ahead of the first B of the host's data, and memory holds it.
   * - top/hang_host_wb_reserve
     - Partition 0 keeps one way and one write-back entry, the memory takes W
       beats in a quarter of the cycles, and port 0 queues 600 full-line
       writes of partition 0 to eight sets, so that each write evicts a dirty
       line. The host then evicts a dirty line that is absent from the slice,
       and partition 1 reads another host-held line at sys scope, whose recall
       answer waits behind the evict.
       In a second round partition 2's write-back quota is set to zero over
       48 dirty lines, and a range clean of them runs under a second such
       stream, so its write-backs compete for partition 0's entry, and the
       host evicts a second absent line while the clean runs.
     - At least one half of the evict is sent back WBB_RES, and no half twice
       in a row. Both halves are written and the read is answered within
       2,000 cycles of the evict, while stream writes are still queued, and
       the line reads back as the host wrote it. In the second round at least
       one step is sent back WBB_RES, no half of the second evict is sent back
       WBB_RES twice in a row and both are written within 2,000 cycles, and
       the clean is done within 8,000 cycles, with every line written back,
       while stream writes are still queued.
   * - top/rsp_hold_fill
     - The last port, in partition 2, holds its response channel for 20,000
       cycles. Its reads of 12 other lines and its gpu-scope reads of every
       sector of line X, which the host holds dirty and the slice has
       dropped, miss, and hit reads then take its response space, so the
       fills find no room for their answers. The
       host writes X back (a DirtyEvict, and in a second round the
       RecallAckData of partition 3's sys-scope read of X). Partition 1 then
       reads line Y at sys scope and partition 3 writes line Z, both held
       dirty by the host, and port 0 reads other lines at gpu scope, one at a
       time, until the release. On the small build, which has one partition,
       every access is partition 0's and comes from another port.
     - A half of X is sent back MSHR. Both halves of X commit within
       T_RSP + 512 cycles of the fill, with T_RSP counted as the cycles in
       which the held port offered a beat that was not taken, and the
       accesses to Y and Z are answered within 200 cycles more. Every
       gpu-scope read is answered within 1,000 cycles, the held port's client
       takes nothing before the release, and afterwards everything drains and
       X, Y and Z read back as the reference model has them.
   * - top/rsp_hold_parity
     - As top/rsp_hold_fill, with tag bit 0 of X's way flipped after the
       fill, so that X is absent while its MSHR is still open.
     - As top/rsp_hold_fill. Both halves of X are written to memory after the
       release, and a correctable TAG event of the flipped way is logged.
   * - top/fprog_host_wb_quota
     - Partition 0 keeps one way and one write-back entry, and six ports
       write full halves of random lines of eight sets in partition 0, so
       nearly every write evicts a dirty line. The host then writes back 12
       lines that are absent from the slice (DirtyEvict), and partition 1
       reads, at sys scope, another absent line that the host holds dirty, so
       its RecallAckData follows the 12 evicts on the write-back channel.
     - At least six reservations of host halves start while a partition 0
       write waits WBB_RES. After each WBB_RES record of a host half, its
       first record after the next entry free comes within 12 cycles of that
       free and is not WBB_RES. Every write of the window is charged to
       partition 0, so the test reads the room off the memory port, as the
       last W handshake of the write in the entry or a B while two writes
       await B, whichever leaves room for one more write. An entry frees when
       that beat enters the W queue, so the test's free can be late by up to
       four beats, or two cycles early while the W queue is full. Partition
       1's read is answered within the sum of the halves' waits, each taken
       at the longest time to a free in the window plus 32 cycles, plus the
       recall, the host's messages and the fetch behind the B. The host's
       halves reach memory and read back as the reference model has them.
   * - top/fprog_maint_wb_quota
     - Partition 1 keeps two ways and one write-back entry, and has 24 dirty
       lines in consecutive sets. Four ports write full halves of random lines
       of eight other sets in partition 1, and a range clean of the 24 lines
       runs at MNT_INTERVAL 2.
     - At least 12 step reservations start while a partition 1 write waits
       WBB_RES, and all 24 lines are written back. The step that holds the
       reservation is not sent back WBB_RES again at an issue after the next
       entry free (taken as in top/fprog_host_wb_quota, and the issue four
       cycles before the record). The clean is done within the walk with
       nothing to do plus, for each line, the longest time to a free in the
       window, 32 cycles and two maintenance slots. Memory holds every byte
       in scope at DONE.
   * - top/fprog_recall_room
     - The host holds 177 lines exclusive and answers every recall 1,000
       cycles late. Port 2 writes 16 of them at sys scope, which fills the
       recall record, and port 1 then writes the 17th. From 40 cycles before
       the first answer is due, ports 3 to 7, in partitions 3 to 7, keep
       writing the others, one request at a time on each port, until port 1's
       write is answered or 6,000 cycles have passed.
     - Port 1's write is sent back WAIT_RCL_FULL, and the stream's writes at
       least eight times. The first recall the host takes after the park is
       that of port 1's write, which is not sent back WAIT_RCL_FULL again, and
       whose WAIT_RECALL record comes within 32 cycles of the first commit of
       a recall answer after its park. It is answered within 2 x (1,000 + 200)
       + 232 cycles.
   * - top/fprog_way_hits
     - Way 4 is partition 3's only way and no other partition's. A line of
       partition 3 in way 4 of a set is read by six ports of partitions 0 to
       2, four reads queued on each, and partition 3 then allocates another
       line of the set, with a read miss and then with a full-half write.
       Each kind is tried up to eight times, with the line that the attempt
       before allocated as the hot one, until an allocation finds its way
       held in flight. The hits are recorded every 8 cycles, and attempt n
       sends its allocation 300 + n cycles after the hits start, so the eight
       attempts meet every phase of that period.
     - The hot line is hit at least 16 times in the 200 cycles before the
       allocation (same-line reads leave the ordering queue in order, and
       each hit holds the way for the four cycles before its record), and one
       allocation of each kind is sent back NONE. Every allocation is sent
       back NONE at most twice plus once for each of its send-backs with
       another reason, and is answered within its unloaded latency plus 64
       cycles for each of its send-backs and one more.
   * - top/fprog_mnt_rsv_none
     - Partition 1 keeps two ways and one write-back entry and has a dirty
       line in each of eight sets, 57 sets apart from set 64, which ports 0
       to 3 write back to back in partition 2, two lines each. A whole-cache
       clean runs at MNT_INTERVAL 3, and once the walk has passed sets 0 to
       7, ports 4 to 7 write partition 1 lines there, so nearly every write
       evicts a dirty line.
     - Two hot steps are sent back WBB_RES, every hot line is written in
       the 32 cycles before its step's first record, and the hot steps do not
       overlap. The step that holds
       the reservation keeps it through NONE send-backs: after the next
       entry free (taken as in top/fprog_host_wb_quota) it is not sent back
       WBB_RES, each of its records comes within 2N + 24 cycles of the free
       or of its NONE record before, and at most one other write ends on the
       memory port between its WBB_RES record and its own line's first W
       beat. The clean is done within twice the walk with nothing to do
       plus, for each hot line, two maintenance slots, the pipeline and a
       wake-up for each of two NONE issues, the longest time to a free and
       2N + 24 cycles.
   * - top/fprog_alloc_hold_compl
     - Partition 3 has one way, and ports 4 to 7 each write a partition 3
       line of set 333, so the set is held for one allocation after another.
       Partition 0 keeps one write-back entry, the host writes back 12 lines
       of that set that are absent from the slice (DirtyEvict), and partition
       1 reads another absent line of the set that the host holds dirty, so
       its RecallAckData follows them.
     - At least 10 hold windows (an allocation's second NONE record in a row
       to its next record), all 26 host halves are written, at least 12 of
       them wait for the entry, and at least one entry free falls in a hold
       window. After each half's WBB_RES record, its first record after the
       next free of partition 0's entry comes within 12 cycles of that free
       and no later record of it is WBB_RES. The read is answered within the
       bound of top/fprog_host_wb_quota with 12 cycles per half in place of
       the wake-up, and the host's data read back.
   * - top/fprog_rcl_late_waiter
     - The host holds 18 lines exclusive and answers recalls 1,000 cycles
       late. A read misses with a 400-cycle fill, and host I/O writes W0 to
       its half and A to a host-held line follow, so A waits HSEQ behind W0.
       Port 2 then fills the recall record and port 1's write B meets it.
     - A is admitted before B and sent back RCL_FULL after B, and no room is
       freed before A's record. A's recall is taken before B's, A's is
       decided within 32 cycles of the first room freed after B's record and
       B's within 32 cycles of the second.
   * - top/fprog_held_wakeup
     - Partition 3 has one way and ports 4 to 7 write four partition 3 lines
       of set 333 as in top/fprog_alloc_hold_compl. With 16 recalls
       outstanding and answered 1,000 cycles late, six writes of host-held
       lines of set 333 and then three of other sets wait RCL_FULL, admitted
       in that order.
     - Every waiter is sent back RCL_FULL in admission order, and at least
       one room is freed in a hold window of set 333 while one of its writes
       waits. While a write of another set waits, the j-th recall decided
       comes within 32 cycles of the j-th room or of the recall before it,
       so no room waits for a hold of set 333.
   * - top/r6_1_rsv_lower_way
     - Partitions 3, 2 and 1 own ways 0, 1 and 2 and have a write-back quota
       of 1 each, which their clients keep busy with dirty evictions in other
       sets while memory takes W in 3% of cycles. In set 20, way 2 holds a
       dirty partition 1 line, and ways 0 and 1 hold lines with 8 written
       bytes whose reads of the whole half fetch the rest. A whole-cache
       clean runs at MNT_INTERVAL 16. The fetch of way 1 is held until the
       step of the set is sent back WBB_RES, and the fetch of way 0 until
       the step's next record.
     - The step is sent back WBB_RES while both fetches are held, and all
       three lines of the set are written back. No reservation of the step
       (from a WBB_RES record to its commit or a WAY or MSHR send-back) has
       more than two WBB_RES records.
   * - top/r6_2_rsv_turn
     - Partition 1 keeps two ways and one write-back entry, has one dirty
       line in each of sets 8 to 11, and four ports write full halves of
       random lines of four other sets in partition 1. A whole-cache clean
       runs at MNT_INTERVAL 64 until the four lines are written back, and at
       MNT_INTERVAL 1 after that.
     - At least one reservation is held while two other sets' steps are
       sent back WBB_RES. For every reservation, the holder's first record
       from four cycles after the next entry free (read off the memory port
       as in top/fprog_maint_wb_quota) is not WBB_RES and comes within
       2 x 64 + 24 cycles of the free, not counting the cycles in which an
       earlier holder's set is held (from its free to the last commit of
       its set). The test prints how many other steps were recorded in
       between.
   * - top/r6_3_rsv_full_buffer
     - Partition 1 has a write-back quota of 16 and partition 2 of 2. Four
       ports of partition 1 write full halves that evict dirty lines, with
       memory W taken in 4% of cycles (first round, the buffer full) or every
       B delayed 1,500 cycles (second round, the table of writes awaiting B
       full). A line clean of a dirty partition 2 line follows, and once its
       step has been sent back WBB_RES the host evicts a dirty line that is
       not cached. The stream stops 2,000 or 4,000 cycles later.
     - In the first round both the step and the first half are sent back
       WBB_RES. Room, read as the next last W handshake (first round) or B
       (second round), is taken by the older waiter first and the younger
       second.
       The step's next record after that comes within 2 x 2 + 24 cycles and
       the half's within 12, and neither is WBB_RES. The clean is done within
       8,000 cycles of the end of the stream.
   * - top/r6_4_answer_backlog
     - Eight ports each read the same 128 absent lines of partition 1, even
       ports half 0 and odd ports half 1, so that 128 MSHRs would hold 1,024
       reads. The first line (Z) is held dirty by the host. Memory holds every
       fetch until nothing has moved for 300 cycles, the host then evicts Z,
       and memory returns the other fetches back to back and Z's last.
     - No read is sent back MSHR while fewer than four reads of its half wait
       in the miss, all 256 fetches are sent before the release, and at least
       512 reads wait when Z's data arrive (its later R handshake before the
       first half's record). No R beat waits more than 128 cycles after
       RVALID. Both halves of the DirtyEvict commit within 512 + A cycles of
       that handshake, and within 512 + A cycles of Z's RVALID plus 128, with
       A the reads not yet answered at the handshake and T_RSP zero. The test
       prints each line's longest time from data to answer and the cycles in
       which R was offered and not taken. The host's data read back.
   * - top/r6_5_dir_entry_steal
     - Directory set 1500 holds eight lines that the host holds shared.
       Partition 0 has way 0 alone and keeps missing in the cache set of line
       A, one read at a time, each sent once the one before is answered. The host answers every recall after 1,000
       cycles, asks for A, which is not cached, and asks for another cached,
       fully valid line of the set at each of A's first four fetches.
     - A is fetched and another line is asked for during a fetch. A is
       granted within 12,000 cycles, and its request is sent back RECALL at
       most twice. The test prints when each request was taken at the port
       and recorded, and how many other lines were granted between A's first
       fetch and its grant.
   * - top/r6_5_pending_entry
     - Three rounds, each in its own directory set D of seven lines that the
       host holds shared, with memory answering in 1,500 cycles. The host asks
       for line A of D, which is not cached, and the test waits for A's
       pending entry in the directory RAM. In round 0 the host then asks for
       a cached line B of D, holds the grant channel while four cached lines
       of other sets are granted into the grant buffers, and a range
       clean-invalidate drops A after its fill and before its grant. In
       round 1 a bit of A's pending entry flips, and A's request meets it
       first. In round 2 a bit flips and a GPU write of an uncached line E
       of D meets the bad entry first. Where a cache set has fewer ways than
       the ten lines of D that a round keeps cached (the small build), the
       seven held lines are dropped from the cache by a clean-invalidate
       each before A's request, so that B stays cached.
     - Round 0: B recalls exactly one of the seven lines and never A, A's
       entry stays pending in its way through B's grant and the
       clean-invalidate, A is fetched twice, its request is never sent back
       RECALL, and it is granted in the way it took at its first fetch, with
       no error logged. Rounds 1 and 2: the error is logged once as
       uncorrectable from source DIR with the address of the line whose
       operation met it, A is recalled to invalid once in round 1 and never
       in round 2, E is recalled to invalid once in round 2, and A ends
       shared in a good entry.
   * - top/r7_1_half_line_busy
     - Partition 0 keeps one way and one write-back entry, which four ports
       keep busy with dirty evictions. The host holds 21 lines exclusive and
       dirty that the slice has dropped, and writes them back in three
       batches of seven. Before each batch the way masks of partitions 1 to
       7 are emptied, and each of them reads one line of the batch at gpu
       scope, so the read is sent back NONE and issued again at once until
       its mask is restored after the batch.
     - All 42 halves reach memory, and at least four of them have a read of
       their line recorded between their room and their next record. Every
       half's next record after a WBB_RES record comes within 12 cycles of
       the first entry free after it (read off the memory port as in
       top/fprog_host_wb_quota), and the slice checker of the bound runs as
       in every test. The host's data read back.
   * - top/r7_3_answer_window
     - Six rounds, each in its own directory set D of eight lines that the
       host holds shared, and three cached, fully valid lines C of D. The
       host asks for A, a cached line of D, and answers every recall after
       300 cycles. Right after each answer of a line of D, while A is not
       granted, the host asks for the next line C, timed from the latencies
       that round 0 measures (port to first record, and write-back channel
       message to its COMPL record) so that C's first record comes 1 to 6
       cycles after the answer's COMPL record, one cycle later each round.
     - A's request is sent back RECALL exactly once, no other line of D is
       granted before A, and A is granted within 4,000 cycles of its
       request. C's first record falls between the answer's COMPL record
       and A's retry in at least two rounds.
   * - top/r4_4_host_wb_stream
     - Partition 0 has eight write-back entries, and memory gives every B
       200 cycles after its W beat. The host holds 48 lines exclusive and
       dirty, six of them with poisoned words, which a whole-cache
       clean-invalidate drops from the slice. It writes them back
       (DirtyEvict) fast enough to keep the write-back channel buffer full.
       After lines 32, 38 and 44 are sent, a GPU write to a line that the
       host holds shared is recalled, so its RecallAck follows the
       DirtyEvicts on the channel.
     - Every half reaches memory in one write with WSTRB over the whole half
       and WUSER the host's poison, memory then matches the reference model,
       and the lines read back. Lines 4 to 28 reach memory at no less than
       the floor that the test derives from a host slot's round (the 12-cycle
       half bound, 32 cycles of its own for each trip to the memory port, and
       the latency), 6.81 lines per 1,000 cycles at 200 cycles. Each
       RecallAck is accepted behind two or three unfinished DirtyEvicts, and
       its write is recorded within the bound for that many lines (642 cycles
       behind three). At least six WBB_RES records of host halves in the
       window come while two halves recorded before them have not yet
       written. The test prints the rate and each wait.
   * - top/r8_3_wake_through_hold
     - Partition 0 has eight ways and the quotas of a one-partition build
       (128 queue entries, 32 MSHRs and 16 write-back entries). Every client
       port reads and writes 14 lines in each of sets NUM_SETS / 4 and
       3 x NUM_SETS / 4, with four requests queued on each port, memory
       answers reads in 100 to 200 cycles, and whole-cache commands run back
       to back at MNT_INTERVAL 16. The traffic lasts as long as three walks
       of one step per set, and at least 8,000 cycles (``+r8_cycles`` sets
       16,000 on the small build). Misses wait WAY, and the walk's steps
       hold the two sets. ``+r8_kind`` selects the command kind, and the
       small build runs all three.
     - The ordering queue's checker of woken way waiters stays quiet, so
       every woken waiter of a held set gives its way back. Every request is
       answered within 20,000 cycles, every command reaches DONE with memory
       holding its scope, and memory matches the reference model after a
       final whole-cache clean-invalidate. The case counts as reached only
       if, under one command, a step of a hot set was sent back WAY or a
       second time NONE (so it holds its set before its next issue) while
       three or more WAY waiters of the set were parked, and 64 cycles or
       more passed from the first such send-back to the step's last record
       of that set.
   * - top/res_wake_mshr
     - Partition 0's MSHR quota is 1 and memory answers in 40 cycles. Each
       round, a port other than 0 reads an absent line (the holder) and port
       0 then reads another, which is sent back MSHR_RES (the waiter). For
       every fetch on the memory port a read of a new absent line is pushed
       on the next port in turn, other than 0, timed so that its record
       comes at a fixed offset from the holder's first response beat, eight
       such newcomers a round. A calibration read alone measures that timing first, and the
       23 rounds sweep the offset from -10 to +12 cycles.
     - The waiter's first record is MSHR_RES. Every later MSHR_RES record of
       the waiter has an MSHR taken by another read since its previous
       record, no read accepted after the waiter and sent back MSHR_RES takes
       an MSHR before the waiter commits, and the waiter commits within
       T_RSP + 640 + A cycles (T_RSP is zero here) of RVALID of the last
       holder's fetch plus a wake-up of 32 cycles. The test prints the frees
       lost to reads that were never sent back, the waiter's send-backs and
       wait in each round, and fails unless at least one free was lost.
   * - top/res_wake_wbb
     - As top/res_wake_mshr, for partition 0's write-back quota of 1 with
       one way, a full-half write of a new line into a set that holds a dirty
       line of partition 0 for every operation, and B answered 120 cycles
       after the W beat, so that partition 0's two writes awaiting B limit
       it. Two openers fill both slots, the second 60 cycles after the
       first's W beat, and a newcomer is timed from each write's last W beat
       to the offset from its B.
     - As top/res_wake_mshr for WBB_RES. A free is read off the memory port
       (no write-back in partition 0's entry and fewer than two writes
       awaiting B), and the waiter commits within 32 cycles of the first
       free after the last write taken by another operation.
   * - top/r8_1_repair_late_half
     - Partition 0 has one way and memory answers in 40 cycles. For each of
       247 offsets a new line L that is not cached: port 0 reads half 0 (64
       bytes), port 1 reads half 1 (64 bytes) 42 to 60 cycles later, and
       port 2 writes 11 bytes of half 1's first sector (mask 0x0304E5E0)
       from 2 cycles before to 10 cycles after that read. Both fetches of L
       return SLVERR. Port 3 then reads the 11 bytes, and port 0 reads
       another line of the set, which evicts L.
     - Each read of a half gets ERR, the write is acknowledged OK, and the
       read of the 11 bytes returns them with status OK. Each half whose
       fetch failed has a REPAIR record after its error. The write-back of L
       has WUSER 0 and strobes exactly the 11 bytes in half 1 and nothing in
       half 0, which the memory model checks on the W beats, and memory then
       holds the serialized values. At least one offset must fetch half 1 in
       the MSHR of half 0 after half 0's data came back, and the test prints
       how many do.
   * - top/r8_1_repair_one_half
     - The sweep of top/r8_1_repair_late_half, first with only the fetch of
       half 0 failing and then with only that of half 1.
     - As in top/r8_1_repair_late_half, where a half whose fetch returned
       OKAY may be strobed anywhere within it.
   * - top/r8_2_read_after_close
     - Memory answers in 100 cycles. For each case a new line: port 0 reads
       half 1 (64 bytes), which misses, and port 1 reads sector 3 (32 bytes)
       at one of 25 offsets around the answer of the first read, with port 2
       writing all of sector 3 1 to 3 cycles behind it. The sweep runs in four
       modes: alone, with a read of half 0 from port 3 that keeps the MSHR
       open past the close of half 1, with that read and a read of sector 2
       that joins the fill, and with the read of half 0 while atomics of
       ports 3 and up, from cycle 96 of the case, keep busy the data bank
       that holds the line's sector 3. Each mode first measures when the
       first read is answered and centres its offsets there. Then the same
       with port 0's responses held until 30 cycles after the fill, behind a
       miss of another line and 48 hits of port 0.
     - Every read returns the values of the commit order, so the read of
       sector 3 never returns the later write, and the bank checker (a
       commit-stage access to a sector whose MSHR work still waits) stays
       quiet. At least one read must join its half after the close, which
       the MSHR checker counts (a read merged into a half from the cycle of
       its fill event on), and the test prints how many do in each mode.
   * - top/wb_bound_repair
     - Partition 0 keeps one way and one write-back entry, which two ports
       keep busy with dirty evictions. In each of four rounds the memory
       stops offering B responses, so partition 0's writes awaiting B keep
       its room, and the host writes back a dirty line that is absent from
       the slice. Once half 0 is sent back WBB_RES, twelve reads of
       partition 2 miss on lines of their own, and memory (40-cycle latency)
       holds their data. It then returns all twelve with SLVERR back to
       back, and B is released 16, 22, 10 or 4 cycles later, so room frees
       while the repairs of the failed fetches wait for the completion class.
     - The slice checker of the reservation bound stays quiet: half 0's next
       record comes within 12 cycles of its room and is not WBB_RES. The
       case counts as reached in a round where at least two repairs were
       requested before the half's earliest offer and issued only after the
       latest cycle of its room, which comes one or two cycles after the
       first B handshake. Every read gets ERR, and the host's data read back.
   * - top/wb_bound_mnt_step
     - Partition 0 keeps one way and one write-back entry, busy with dirty
       evictions. Partition 3 has one way, and its ordering-queue weight is 1
       against 255 for partitions 1 and 2, which read back to back, partition
       2 in other sets. In each of twelve rounds partition 3 reads a new line
       H of set 101 into its way, two ports of partition 1 keep reading H,
       the memory stops offering B responses, and the host writes back a
       dirty line X of set 101 that is absent from the slice, so half 0 of X
       is sent back WBB_RES. Partition 3 then reads another line of the set.
       When the commit stream shows that read sent back NONE twice (it then
       holds the set), a range clean of X alone is written, and B is
       released 2 to 8 cycles later.
     - The slice checker of the reservation bound stays quiet. The case
       counts as reached in a round where the clean's line step would have
       been taken into the in-flight table before the half's earliest offer
       (from the latency of an unheld line step measured at the start), the
       step issued only after the latest cycle of the half's room, and its
       record came after the record of partition 3's read that ended the
       hold. Every clean finishes with DONE, and the host's data read back.
   * - top/prog_mask_walk_order
     - A command waiting behind a way-mask walk while another mask write
       arrives. Then a command written while the walk of partition 3 runs,
       with a mask write for partitions 1, 2 and 3 in turn every NUM_SETS x
       MNT_INTERVAL / 2 cycles until the command is done, at MNT_INTERVAL 2.
       Last, a mask write while a command runs.
     - The waiting command runs before any walk that was written after it and
       no way-mask step falls between its first step and DONE. In the second
       case the way-mask steps between the command's acceptance and its first
       step are the one walk of partition 3 over every set, and DONE comes
       within two walks of acceptance. We bound a walk by NUM_SETS steps plus
       one per line the test wrote, max(4, MNT_INTERVAL + 2) cycles apart,
       and one memory latency (4,752 cycles for both walks in the default
       build). At least one mask write lands during that walk, while the
       command waits, and one while it runs. A walk written under a running
       command starts after DONE. Every walk finishes.
   * - top/mnt_miss_behind_clean
     - A read, an atomic and a host ReadShared that miss right behind a range
       step that wrote their line back, with B delayed 300 to 400 cycles.
       Each kind runs behind a clean-invalidate of a whole line and behind a
       clean of a line with one valid sector.
     - The fetch (AR) of the line and the commit or grant come after the
       write-back's B, and the data are checked by the reference model.
   * - top/mnt_atomic_under_walk
     - Atomics from every port to 48 lines during a whole-cache invalidate.
     - The command finishes, every atomic completes with its exact result, and
       at least 8 atomics fetched their line while the walk ran.
   * - top/err_scrub_second_flip
     - A correctable word is read under a flood of hits to its bank, and a
       second bit of it is flipped after the read's response and before its
       scrub.
     - ERR_CORR and ERR_UNCORR are both 1, the last error is an uncorrectable
       DATA error in the line, and a later read answers poison.

Soak
----

``make soak SEEDS=N`` runs top/soak on seeds 1000 to 1000+N-1 of each of the
three builds, outside CI. Six seeds of the small build (1001, 1008, 1030, 1031,
1044 and 1048) are also lines of ``dv/top/tests.list`` and run in
``make test``, and the known issues (Soak) give the state of each. Every source runs at once under the reference model
for 20,000 to 90,000 cycles a seed (about 36,000 on average on the small build and 56,000 and 66,000 on the default and mixed builds), in two phases with a reset of the
slice, the memory model and the host agent between them. Each client port
keeps up to two requests queued: reads and writes of random size and mask at
both scopes on a shared pool, on a pool whose lines each belong to one
partition, on the host's lines and on cold lines that force evictions, and
integer atomics of every operation on the shared and owned pools. A
floating-point region takes fp32, fp16 and bf16 atomics of every operation and
plain reads. The copy engine and host I/O run random bursts, and the host agent
requests, stores and evicts at random.

Meanwhile one process runs a shuffled list of actions, each kind at least once
a phase.

==========================  =====================================================
Action                      What it does
==========================  =====================================================
maintenance                 A command of random kind and scope (a short range, a
                            range longer than NUM_SETS, a partition with or
                            without a way mask, or the whole cache), waited for
                            and checked as in the maintenance tests
configuration               A way mask, a quota or a weight of a random
                            partition, or an MSHR quota of zero for 200 to 500
                            cycles
data error                  One or two flipped bits in a word of a dirty line,
                            found by a read, an atomic, a copy-engine read or a
                            later write-back
tag parity                  A flipped tag, state or parity bit of a clean or a
                            dirty line, then a read that must miss
directory parity            A flipped bit in the entry of a line the host holds
                            exclusive, then a GPU write or a sys-scope read that
                            must recall the line to invalid exactly once
memory read errors          Errors on 1% to 3% of memory reads for 500 to 1,500
                            cycles, or on eight chosen halves
backpressure                New ready probabilities (30% to 100%) on every client
                            response, AXI R and B and host grant and recall
                            channel, 40% to 100% on the memory port, a new B
                            delay, and slow recall answers (400 cycles) on every
                            other change
==========================  =====================================================

The data and tag errors go to lines of partition 0 in the top eight sets,
which no other source uses, and the directory errors to directory sets 2032 to
2039. Each is injected while no command and no way-mask walk runs, so nothing
moves the line between the probe of its way and the flip. The phase ends by
stopping the floating-point atomics, reading their words back and replaying the
log against softfloatpy. Half of the resets come in a maintenance walk, and
the first request after each reset must be taken in the first ready cycle.

The checks are those of the reference model on every response, grant and
write-back, plus the following.

* Every request, AXI burst and host request is answered within the soak's
  completion bound of acceptance. The specification gives no such figure, so
  the bound starts each phase as an allowance of 10,000 cycles (50 memory
  round trips) and grows with the quotas the soak writes, as below.
* No valid that the bench drives waits for its ready longer than the same
  bound.
* A maintenance command is done within NUM_SETS × (NUM_WAYS + 2) ×
  max(4, MNT_INTERVAL + 2) + 10,000 cycles of its acceptance. This allows for
  the spacing of the steps only, not for write-back room.
* At the end, after every source has drained, the host's clean copies equal
  the serialization order, every line the host holds is recalled by a GPU
  write, a clean-invalidate of the whole cache leaves memory equal to the order
  in every written half, no half that the order never wrote has changed, and
  every memory write has its B except those lost at the reset.

The completion bound follows the queueing rule of the interface
specification (Ordering and visibility, Waiting behind other operations). A
request can wait behind every operation its partition holds, and when the
soak lowers a partition's MSHR quota to m those drain m per memory round trip.
We count the operations as the largest queue quota the partition has had in
the phase (128 / NUM_PARTS from reset), one held chunk per source, and 50
chunks of the request's own AXI port: four queued bursts and its own of up to
five chunks each, with a write chunk after each read chunk. The round trip is
taken as twice the memory latency (400 cycles), which covers the memory
port's backpressure, the fill and the answers. A miss held its MSHR for about
230 cycles in the small-build runs that we traced. Each quota write raises the
bound to 10,000 cycles plus operations × 400 / m if that is larger, and the
bound goes back to 10,000 at the reset between the phases. For example, on
the small build a write of queue quota 28 and MSHR quota 2 gives (128 + 7 +
50) × 400 / 2 = 37,000 extra cycles, so the bound becomes 47,000. The write
of an MSHR quota of zero and its restore count as a queue quota of 32 with
the restored MSHR quota.

To tell a hang from a long wait, top/soak_drain runs the soak's stimulus
with no limit on a command and stops every source at the cycle given by
``+soak_stop_at``. The list of actions ends with its current one, and every
request that is more than 2,000 cycles old at the stop and the running command
are reported when they close. Everything must then drain with the checks
above, so a hang fails a time limit (400,000 cycles for a command and 200,000
for the drain). ``+trace_from`` and
``+trace_to`` print the commit records, memory writes, copy-engine admissions
and the state of the write-back reservation in that window. The test is not in
the test list.

Three rules of the reference model come from mixing sources. A read that
commits as a miss after its fetch has returned an error but before the REPAIR
record of its half is still in that miss, so the model accepts ERR (or SLVERR)
for it. A word of a repaired sector that has
been written in every byte since the repair is valid, so a host grant must
carry it unmarked with its written data. For example, a client read's fetch of
half 0 fails, a full-half write then fills half 0 again, and a ReadShared of
the line is granted without a fetch: no word of half 0 may be marked. Last, a
host data half of an absent line commits without waiting for a write-back of
its line that was recorded just before it, so a memory write of the half
within 2,000 cycles of the half's record may carry the data from before it,
unless a write carrying later data has gone first. The half's own write
follows that write's B and is checked against the order as usual. The REPAIR record of a failed fetch can come after the reads
of its miss are answered, so a read answered ERR before any REPAIR record of
its half since its commit is judged against every memory error since the last
REPAIR before its commit.

With ``+soak_wide`` (``make soak SOAK_ARGS=+soak_wide``) each phase also runs
two more actions, and the extra actions are drawn from all nine kinds.

==========================  =====================================================
Action                      What it does
==========================  =====================================================
memory write errors         Errors on 2% to 10% of memory writes while one
                            maintenance command of random kind and scope runs,
                            or on the next write of eight chosen lines of the
                            shared, owned and cold pools
partition off               A partition other than 0 disabled for 500 to 3,000
                            cycles under traffic, then enabled again
==========================  =====================================================

The memory model stores the data of a write that it answers with an error, so
memory checks are unchanged. A command must finish with ERROR when one of its
own write-backs got an error B, and may finish with ERROR only when some
memory write got an error B between its acceptance and DONE, because the
write-backs it waits for are not known at the ports (interface specification,
Maintenance, Done). While a partition's enable changes, no new request of
that partition is made and the change waits until none is queued or offered,
so every request is accepted wholly before or after it. Requests accepted
while the partition is disabled must be answered ERR (SLVERR on an AXI port)
and change nothing. Partition 0 is never disabled, because the host's
requests allocate in it and the specification does not say what its enable
means for them. The small build has one partition, so there only the write
errors are added.

Gate-level runs
---------------

``make gls`` runs outside CI, after ``make pnr``. It runs the data-array bench
with all eight banks taken from the routed data-bank tile, on the data_array
tests and seeds of ``dv/gls/tests.list`` (smoke, forward, victim_order,
fill_merge, fill_wait, ecc_single, ecc_double, dr11_uncorr_partial, random,
reset, poison_flip, atomic_forward, atomic_random, atomic_ecc and
atomic_vectors). The same checks as at RTL apply, without timing and without
the bank's bound assertions, whose signals the netlist does not keep. It also
starts every routed tile from X in Icarus and checks that every control output
is known from the last reset cycle on.

Review cases
------------

Each finding of the review of the later rules has a top-level test that
works its failing case at the ports and checks the outcome of the row's fix
(Design review findings, section Review of the later rules). A wait that the old rule
left without end is given a cycle limit in the test, below the bench's
watchdog.

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - Test
     - Stimulus
     - Checks
   * - top/r3_1_fetch_err_evict
     - Partition 0 has way 2 alone and directory set D one free entry. A
       ReadUnique of A fetches with half 0 answered SLVERR, a ReadShared of a
       cached line B takes the last entry, and the ReadUnique waits 2,000
       cycles for a recall. Meanwhile A leaves way 2, through a partition 0
       miss (first round) or a clean-invalidate step of A's line (second
       round). The host then stores into A and evicts it.
     - The grant marks no word of half 1, and its half 1 is memory's data.
       After the DirtyEvict and an eviction from the cache, memory holds the
       image and half 1 carries no poison.
   * - top/r3_2_rcl_room_stall
     - The host holds 18 lines exclusive and answers recalls 2,000 cycles
       late. Port 2 fills the recall record, port 1 parks a write on
       WAIT_RCL_FULL, port 1's client stops taking responses and fills its
       response space with 48 reads, and port 2 writes M.
     - The write of M commits within 12,000 cycles while port 1 stays
       stalled. The case counts as reached only if both writes were sent
       back WAIT_RCL_FULL and some of port 1's reads were still uncommitted.
   * - top/r3_2_way_pass_stall
     - Partitions 1 and 2 share way 3 alone. A partition 1 miss from port 0
       holds way 3 for 1,500 cycles, and reads of ports 1 and 2 park on the
       way. Port 1's client then stops taking responses and fills its
       response space.
     - The port 2 read takes way 3 and is answered within 6,000 cycles while
       port 1 stays stalled.
   * - top/r3_3_way_pass_mask
     - Partitions 0 and 1 have way 3 and partition 2 way 5. Misses m0 (way
       3) and m2 (way 5, longer memory latency) are outstanding, and R of
       partition 0 and the younger Q of partition 1 park on way 3. Partition
       0's PART_WAYS is written to way 5 alone 0 to 11 cycles after m0's fill
       reaches the port, one round per offset.
     - Q, R and m2 are answered within 8,000 cycles in every round, with no
       other traffic to the set.
   * - top/r3_4_mnt_hold_stall
     - A whole-cache clean-invalidate runs. Port 1 misses on X in set S and
       its client stops taking responses and fills its response space. Once
       the walk has reached S, port 2 writes and reads lines of S, and host
       I/O writes a line of S followed by a line of another set.
     - The command is still running when the probes start, so the walk has
       met the MSHR of X. Each write, read and host I/O pair finishes within
       twice its unloaded latency plus 16 cycles (32 for the host I/O pair),
       and the command finishes once port 1's client takes its responses.
   * - top/r3_5_host_part0_empty
     - The host holds 8 dirty and 20 clean lines exclusive. Software writes
       partition 0's PART_WAYS to zero and then to way 0 alone (first
       round), or its write-back quota to zero and then to one over sets
       full of its dirty lines (second round). Then the host evicts half of
       the dirty lines, and partition 1 writes the others and the clean
       lines, so each needs a recall.
     - Each zero write gets PSLVERR and leaves the register as it was. Every
       DirtyEvict and recall answer commits and every write finishes within
       20,000 cycles. Every line reads back as the reference model has it,
       and the evicted lines reach memory with the host's data once the
       cache lets them go.

Cover points
------------

The cover points are ``cover property`` statements in ``dv/sva/cover_sva.sv``,
bound into the commit stage of the tag pipeline (``dsy_tag_commit``), the
ordering queue and the host request path. A send-back is a commit-stage
answer without ``cmt_done``.

================================  ==============================================================
Cover point                       Hit when
================================  ==============================================================
``c_wait_none``                   an operation is sent back with WAIT_NONE
``c_wait_mshr``                   an operation is sent back with WAIT_MSHR
``c_wait_recall``                 an operation is sent back with WAIT_RECALL
``c_wait_wb``                     an operation is sent back with WAIT_WB
``c_wait_hseq``                   an operation is sent back with WAIT_HSEQ
``c_wait_mshr_res``               an operation is sent back with WAIT_MSHR_RES
``c_wait_wbb_res``                an operation is sent back with WAIT_WBB_RES
``c_wait_way``                    an operation is sent back with WAIT_WAY
``c_write_allocate``              a write commits on an absent line and allocates it
``c_partial_read_fill``           a read of a present line needs bytes of a partial sector
                                  and starts or joins a fetch
``c_atomic_fill_in_flight``       an atomic waits for a pending fill of its sector
``c_atomic_fetch``                an atomic with missing bytes fetches its half
``c_hio_write_behind_miss``       a host I/O write waits for its sequence number while an
                                  older host write to another line waits on a miss
``c_range_inval_over_miss``       an invalidating line step waits for the MSHR of its line
``c_shrink_dirty_line``           a way-mask walk step writes back dirty sectors
``c_recall_cross_dirty_evict``    a DirtyEvict commits while its line has a recall
                                  outstanding
``c_recall_to_shared``            a RecallToShared is queued
``c_dir_evict``                   a directory eviction recall is queued
``c_recall_queue_full``           an operation that needs a recall finds the recall record or
                                  the recall queue full and is sent back WAIT_RCL_FULL
``c_hnq_full``                    all 128 ordering-queue entries are in use
``c_hnq_quota_full``              a partition holds its whole ordering-queue quota
``c_pool_full``                   all 16 recall-wait pool entries are in use
``c_pool_share_full``             a recall waiter stays in its quota because its partition's
                                  share of the pool is used up
``c_host_requests_full``          8 host requests are between the request port and commit
================================  ==============================================================

Functional coverage
-------------------

Line and branch counts tell us that a statement ran, not that it ran in the
combination that matters. The covergroups in ``dv/top/dsy_fcov.sv`` count those
combinations from outside the RTL. They see the slice through the commit
stream (interface specification, section Serialization and the commit stream)
and through the ports, and never through an internal signal. A small sampler
is bound into ``dsy_tag_pipe`` beside the commit-stream monitor and queues each
record. The covergroup module is bound into ``tb_top`` and reads the queued
records at the falling clock edge, after it has taken the port events of the
same edge. Verilator's ``get_coverage()`` returns zero, so ``make coverage``
reads the bins from the merged coverage data instead (below).

Every bin is a plain value bin, and every cross is a plain cross of two or
three coverpoints. Verilator ignores ``binsof``, so a combination that the
specification rules out is not removed from a cross but never made: each
operation class has its own pair of coverpoints, guarded with ``iff``, whose
bins hold only the results or wait reasons that the interface specification
allows that class. The reasons are given beside the covergroups in
``dv/top/dsy_fcov.sv`` and in the table below. A bin that the specification
allows but no test reaches is listed with its reason in the Coverage section of
the known issues.

Derived values
~~~~~~~~~~~~~~

Some of the values below are not fields of the commit stream. The covergroup
module derives them from the ports as follows.

================================  ===============================================================
Value                             Where it comes from
================================  ===============================================================
Client request size and scope     the request port, one entry per request kept by port, line and
                                  half, and taken by the client record of that key. Same-line
                                  requests of one port commit in arrival order.
Write-back channel message        the write-back channel, in channel order, paired with COMPL
                                  records, which commit in that order
Fetch in flight                   memory AR to its R beat, by half line (ARID names the half)
Partial sector                    a sector that a write touched without filling it, and that no
                                  fill or full-sector write has made valid since. A write-back
                                  on the memory AW channel or a dropping MAINT record forgets it.
Directory state of a line         a HOST record makes a line shared or exclusive with its grant
                                  pending, GrantAck ends the pending grant, the recall channel
                                  starts a recall, and RecallAck, RecallAckData, CleanEvict and
                                  DirtyEvict end it or the line's copy at their COMPL record
Maintenance command               the last write of ``MNT_CMD`` with a legal kind and scope.
                                  A write refused for BUSY is not told apart.
Way masks and quotas              the last ``PART_WAYS`` and ``PART_QUOTA`` writes, from their
                                  reset values
Error log source and kind         every APB read of ``ERR_INFO`` with VALID set
Directory parity error            a test flips a bit of a directory entry, and the first record
                                  of a chunk or host request in that directory set afterwards is
                                  counted as meeting the bad entry, whatever its line
================================  ===============================================================

A record gets one result, taken in this order: ``error`` for an ERROR commit;
for a send-back ``fill_in_flight`` when it waits for the MSHR while a fetch of
its line is at the memory port, ``partial`` when it waits for the MSHR on a half
with a partial sector, and ``sent_back`` otherwise; for a MISS ``partial``
when it reads a partial sector, ``merge`` when a fetch of its half is already
at the memory port, and ``miss`` otherwise; ``hit`` for every other commit.
A miss that commits in the few cycles before its own fetch reaches the memory
port is counted as ``miss``, not ``merge``. A clean line that the slice drops
for a victim does not show at the ports, so a later partial write to it is not
counted as partial.

Covergroups
~~~~~~~~~~~

==================  ====================================================  ==============================
Covergroup          Bins                                                  Sampled at
==================  ====================================================  ==============================
``cg_operation``    reads (32 and 64 bytes, copy engine, host I/O) by     every commit and send-back
                    hit, miss, merge, fill in flight, partial and sent
                    back; writes (full and partial sector, copy engine,
                    host I/O) by hit, fill in flight, partial and sent
                    back; atomics by those and error; ReadShared and
                    ReadUnique by hit, fill in flight, partial and sent
                    back; write-back data halves and maintenance steps
                    by hit, fill in flight and sent back; write-back
                    control messages by hit and sent back
``cg_sendback``     the wait reason of every client, copy-engine and      every send-back
                    host I/O chunk class (HSEQ for host I/O writes
                    only), of ReadShared and ReadUnique, of write-back
                    data halves (NONE, MSHR, WBB_RES) and control
                    messages (NONE), and of maintenance steps (NONE,
                    MSHR, WBB_RES, WAY)
``cg_wait``         every wait reason reached and woken, and each         every send-back, and the next
                    reason crossed with the partition count (1 or 8)      record of the same operation
``cg_atomic_int``   ADD, SMIN, SMAX, UMIN, UMAX, AND, OR, XOR, XCHG and   every atomic commit and
                    CAS, each on I32 and I64, by committed, waiting for   send-back
                    a fill in flight, and sent back otherwise
``cg_atomic_fp``    FADD, FMIN and FMAX, each on F32, F16 and BF16, by    every atomic commit and
                    the same three outcomes                               send-back
``cg_maint``        each kind by scope (nine commands) and the way-mask   every MAINT record
                    walk, crossed with the line state (dirty, clean,
                    held by the host, fill in flight)
``cg_dir_host``     directory state (invalid, shared, exclusive, grant    every ReadShared and
                    pending, recall outstanding, parity error) crossed    ReadUnique record
                    with the request
``cg_dir_gpu``      the same directory states crossed with the scope      every client read, write
                    (gpu, sys) and the access (read, write or atomic)     and atomic record
``cg_error_log``    the logged events: REQ, DATA and TAG correctable      APB reads of ``ERR_INFO``
                    and uncorrectable, DIR, MEMRD and MEMWR
``cg_error_path``   a client read or atomic answered POISON or ERR, a     the ports
                    copy-engine or host I/O read answered SLVERR, a
                    poisoned word written back (WUSER) or filled from
                    memory (RUSER), poison in a grant or in a host
                    write-back, RRESP and BRESP errors at memory
``cg_reconfig``     way mask shrunk, grown or swapped, and each quota     ``PART_WAYS`` and ``PART_QUOTA``
                    (ordering queue, MSHR, write-back) lowered or         writes while requests are
                    raised                                                outstanding
==================  ====================================================  ==============================

The combinations left out, and the rule of the interface specification behind
each:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Left out
     - Because
   * - a read, write, host request, write-back message or maintenance step
       with the result ``error``
     - only an atomic that fetched its own half commits as ERROR (Memory read
       errors), and a failed read is answered ERR after its MISS record
   * - a write, atomic, host request, write-back message or maintenance step
       with ``miss`` or ``merge``
     - only reads commit as MISS, and the others fetch through a send-back
       (Commit stream)
   * - a write-back message or maintenance step with ``partial``
     - they read no bytes, so they never meet a partial sector as a reader
   * - a write-back control message with ``fill_in_flight``
     - it carries no data and waits for no fill (Host ownership channels)
   * - HSEQ for any class but host I/O writes
     - only host I/O writes carry a sequence number
   * - RECALL, RCL_FULL, WB, MSHR_RES and WAY for write-back channel messages
     - a data half waits only for a fill of its own cached half, a write-back
       entry and host slot, or an MSHR after a tag parity error (Host
       ownership channels)
   * - RECALL, RCL_FULL, WB, MSHR_RES and HSEQ for maintenance steps
     - maintenance neither reads the directory nor fetches nor takes an MSHR
       (Maintenance)
   * - the error log's REQ uncorrectable, and DIR, MEMRD and MEMWR
       correctable
     - the register specification (Error log) gives each of these sources one
       kind

The partition-count cross of ``cg_wait`` has one bin set per build (the small
build has one partition, the default and mixed builds eight), and only the
merge over the builds can fill it.

The error sources that the register specification names (Error log) do not
tell a client read from a fill merge, a write-back, an atomic or a scrub that
found a DATA error. ``cg_error_path`` counts what each requester gets at its
port, and ``cg_error_log`` what the log records, so a correctable DATA error
is counted by source only as DATA.

Neither the commit stream nor the host channels show a directory entry that
was lost. The ``parity`` bins of the directory covergroups therefore take the
state from the test that flipped the entry (see Derived values). The tests
that flip an entry send one operation into the set and then check the log, so
the first record after the flip belongs to the operation that finds the error.

Report
~~~~~~

``make coverage`` adds up every bin over all tests that passed, on every
build, and prints the bins hit of each covergroup and the name of every bin
missed. It fails on a missed bin unless the Coverage section of the known
issues names it (or a pattern such as ``cg_sendback.x_op_reason.read_x_hseq``)
with its reason, on a covergroup with no data, and on a covergroup that this
section does not name. A listed pattern that matches no missed bin is printed
as a note, so a bin that starts to be hit shows up.

Tests
~~~~~

The tests of ``dv/top/tests_fcov.svh``, and the ``fcov_`` tests of
``dv/top/tests_cover2.svh``, aim at bins that the rest of the suite leaves
empty.

=========================  ======================================================
Test                       Bins it aims at
=========================  ======================================================
top/fcov_maint_states      ``cg_maint``: the nine commands and a way-mask walk of
                           partition 0, each over eight dirty lines, eight clean
                           lines, four lines the host holds shared and about a
                           hundred reads whose fills take 1,200 cycles
top/fcov_dir_access        ``cg_dir_gpu``: reads and writes at both scopes to lines
                           not held, held shared, held exclusive, granted with
                           the GrantAck held back, and under a recall answered
                           1,500 cycles late. ``cg_dir_host``: upgrades from
                           shared
top/fcov_dir_parity        ``cg_dir_gpu``: gpu-scope reads, a sys-scope write and a
                           gpu-scope write to a line whose own directory entry has
                           a flipped bit,
                           with the host holding it clean or dirty. Each must
                           recall the line to invalid once and log one
                           uncorrectable DIR event with the line's address.
top/fcov_atomic_kinds      ``cg_atomic_int`` and ``cg_atomic_fp``: each of the 29
                           operation and type pairs on a line that is not cached
                           (it fetches the line itself) and on a line whose fetch
                           for a read is already at the memory port. Integer
                           results are checked by the reference model and the
                           floating-point words are replayed against softfloatpy.
top/fcov_wait_sweep        ``cg_sendback`` and ``cg_wait``: one operation of every
                           class (both read sizes, full and partial writes, an
                           atomic, copy-engine and host I/O reads and writes,
                           ReadShared and ReadUnique) into each wait of partition
                           0 in turn: a fill of its line in flight, its only way
                           held by a miss, its only MSHR held, its only
                           write-back entry held by an eviction that memory does
                           not accept, the line's write-back waiting 1,500 cycles
                           for its B, a recall of a line the host holds exclusive
                           (or of a full directory set's victim) answered 1,500
                           cycles late, and sixteen recalls outstanding. It runs
                           on the default and the small build, so that every
                           reason is reached with one and with eight partitions.
                           In the way wait each class is also sent right behind
                           a sent-back operation of its set, and a host I/O write
                           out of sequence, and gpu-scope reads meet the
                           directory victims of the host requests under recall.
top/fcov_results           ``cg_operation`` and ``cg_dir_host``: every reading class
                           over a partial sector, writes of every class behind
                           the merge fill of a partial sector while the memory
                           port takes no read, a DirtyEvict half behind a
                           gpu-scope read's fill of that half, DirtyEvicts of
                           absent lines while partition 0's only write-back entry
                           is held, a ReadUnique sent while the GrantAck of its
                           GrantShared is held back, and a ReadUnique and a
                           ReadShared of a line whose RecallToInvalid is answered
                           1,500 cycles late.
top/fcov_wb_ctl_behind     ``cg_operation`` and ``cg_sendback``: GrantAcks and
                           CleanEvicts of lines the host takes shared, among
                           atomics of the same directory set that a busy bank
                           sends back NONE, then from 4 cycles before to 7
                           cycles after eight writes of that set that meet fills
                           in flight, and last in 24 rounds from 2 cycles before
                           to 1 cycle after a partition 0 miss that is sent back
                           MSHR_RES while partition 0's only way holds the
                           host's line. Every message must commit once, and any
                           send-back of one must be NONE. A message recorded
                           right after the send-back of an atomic or write that
                           keeps its line must commit, and one recorded right
                           after the miss must be sent back.
top/fcov_hio_read_full     ``cg_operation`` and ``cg_sendback``: a host I/O read of
                           one or both sectors of a half, sent as the fifth read
                           of the half while its fetch takes 1,200 cycles. It
                           must be sent back MSHR before the fill returns, and
                           exactly four client reads must join the miss.
top/fcov_ways_grow         ``cg_reconfig``: a partition's way mask of one way,
                           held by an 800-cycle miss, grown to four ways and then
                           to three ways while four reads (then four writes) of
                           the set wait WAY. Three of them must commit within 200
                           cycles of the mask write, in ways of the new mask.
top/fcov_hio_bank_none     ``cg_sendback``: host I/O reads and writes that hit
                           lines of one bank, in four rounds of 40 atomics from
                           every port to 28 other lines of that bank, with the
                           client ports taking responses in a fifth of the
                           cycles. At least one host I/O read chunk and one host
                           I/O write must be sent back NONE, and every line is
                           read back and then compared in memory.
=========================  ======================================================
