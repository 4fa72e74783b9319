Design review findings
======================

The plan of the slice was reviewed before design work by reviewers who had no
part in it. They worked concrete cases through it (operations that meet on the
same state, full queues, errors and resets in mid-operation) and recomputed its
budgets. A second reading of the plan added the cases R2-1 to R2-6. Each
finding below gives the failing case, its severity, the fix now in the
design, and the test or run that covers it. A finding whose part is not built
yet has its rule in the specification and its test in the known-issues list.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - A write allocates the way of dirty line V and reaches the bank before
       V's victim read, so V is written back with the new line's bytes. The
       same happens after a clean-invalidate frees a way.
     - High
     - The evicting commit places the victim reads in the bank queues ahead
       of its own access. A maintenance step that writes a line back uses the
       same victim path at its commit, so its reads enter the bank queues
       before any later access to the freed way.
     - Top-level ``dr1_victim_order``; data-array unit test of victim reads
       ahead of a write to the same row. The maintenance half is top-level
       ``mnt_dr1_freed_ways``: a clean-invalidate of dirty lines followed at
       once by writes into the freed ways, then reads of every cleaned line.
   * - DR-2
     - Dirty X is evicted into entry E1. Another partition writes X, which
       allocates with no check, and evicts it again into E2. Memory takes E2
       before E1 and keeps the older data.
     - High
     - Any allocation of a line that is in the write-back buffer or its
       in-flight table waits for that line's B. The buffer sends a line's
       write only after the B of the previous write of that line.
     - Top-level ``dr2_writeback_order`` with B delayed and reordered;
       write-back buffer unit test.
   * - DR-3
     - A partition's MSHR quota is lowered to zero while its waiters are
       parked, then raised, and no event wakes them. Or the one woken waiter
       hits, takes no MSHR, and the next waiter is never woken.
     - High
     - Resource waits are level-sensitive: while a partition has waiters and
       a free resource under its quota, its oldest waiter is woken, and this
       is checked again after every free, quota write and failed retry.
     - Ordering-queue unit test of both cases; top-level
       ``config_under_traffic`` and ``part_quota_churn`` (every quota of a
       partition at zero under dirty traffic, then raised) and
       ``part_target_full`` (more reads of one missing half than an MSHR can
       hold), all with the watchdog; ordering-queue proof.
   * - DR-4
     - An atomic sees MSHR m pending in the RAM stage, m is freed before the
       atomic commits, and the atomic parks on an event that has passed. A
       read can also merge into an MSHR that has already answered.
     - High
     - MSHR, B and recall events are forwarded into the operations between
       the RAM stage and commit, and an operation whose event has passed goes
       back ready. Merging stops once the half's fill is merged, and a merge
       that meets the fill in the same cycle is answered by a data-array
       read.
     - Top-level ``dr4_event_sweep``: a read, a write and an atomic to a line
       at every cycle offset around its fill and around a B, with the
       watchdog; ordering-queue unit test of events at every offset.
   * - DR-5
     - Two host ReadShared requests to one directory set are in flight
       together, both pick way 5, and the host then holds a line with no
       directory entry.
     - High
     - Directory writes and directory victim choices are forwarded to younger
       operations of the same set. The victim is chosen at commit from the
       forwarded set.
     - Top-level ``dr5_dir_set_pair``: two host requests to one directory
       set in flight together, with the set empty, with one way free and
       full, then a GPU write to each held line must recall it. Also
       ``host_directory_set_race``, the pipeline model's case. Unit tests
       ``hod/dir_forward`` and ``hod/dir_one_set`` against a model of the
       directory, and the pipeline model in ``make model`` with forwarding
       off.
   * - DR-6
     - A partition idles while another at weight 1 gains 2^16 per grant.
       After 2^17 grants the signed compare wraps and the returning partition
       starves.
     - High
     - Every cycle the partitions that are not eligible are raised to the
       smallest eligible virtual time. Increments are 18 bits and virtual
       times 19 bits.
     - ``dsy_wfq`` unit test with a partition returning after 300,000 idle
       cycles; bounded-grant proof from any reachable state. Top-level
       ``fair_idle_return``: a partition returns after 300,000 cycles in which
       the others kept the ingress, the queue issue and the memory port busy
       at weight 1, and is granted within the two-grant bound of equal
       weights.
   * - DR-7
     - The scheduler loop of minimum, grant, add and residue over 34-bit
       values takes about 3.6 ns against 3.0 ns.
     - High
     - 19-bit values, next virtual time and residue computed ahead, so the
       loop is compare, grant and select.
     - Synthesis of ``dsy_wfq`` alone at 333 MHz, and the ``make synth``
       timing report, which lists the worst path into each of the three
       schedulers (all three met at 1 MiB, the tightest with 686 ps).
   * - DR-8
     - With mixed hits and equal MSHR quotas the weight-4 partition is
       capped by its own quota and shares end near 30:30:20:20.
     - High
     - Shares hold while quotas are in proportion to the weights, and a
       memory share is measured while the memory port is the bottleneck. The
       specification says so.
     - Top-level ``fair_share``: 4:2:1:1 with quotas 64:32:16:16, tag slots
       over 100,000 cycles, then memory beats over 100,000 cycles with the
       memory paced to be the bottleneck; ``fair_reweight`` changes the
       weights under traffic. Memory-scheduler unit test of shares.
   * - DR-9
     - Reserving response space at issue holds it for a whole miss, so two
       streaming ports need about 6 KiB of buffer each and streaming falls
       to about a third.
     - Medium
     - A miss returns its reservation at commit, the MSHR reserves again when
       the fill arrives, and a read whose port is full is answered later by
       the MSHR's own data-array read while its sectors stay pending.
     - The streaming-miss target; top-level ``dr9_blocked_port``: a response
       port held not ready during its fills, then writes to the same lines.
   * - DR-10
     - One shared in-order bank queue lets a partition hammering one bank stop
       every partition's issue.
     - High
     - One in-order queue per bank, issue gated by the credits of the banks
       used, and the bank taken from the sector and way bit 0 XOR set bit 0.
     - Top-level ``dr10_bank_isolation`` with the busy partition's way mask on
       even ways; ``target_isolation``, the isolation target, with the busy
       partition hammering one line with atomics.
   * - DR-11
     - A read finds a correctable error, a younger write commits to the word,
       and the repair writes the old value over it. An atomic on an
       uncorrectable word re-encodes the garbage and hides the poison.
     - High
     - The repair is a scrub read-modify-write held in the bank's scrub
       queue, which reads the row again when it issues. A read-modify-write
       over an uncorrectable word writes the poison codeword, and so does an
       atomic, which answers with poison.
     - Data-array unit tests with injected single and double bit errors
       (``dr11_corr_write``, ``dr11_uncorr_partial``). For the atomic half,
       ``dr11_atomic``: an atomic on an uncorrectable word answers poison and
       leaves the poison codeword, a later read returns poison, and an atomic
       on a correctable word stores the corrected result. ``atomic_ecc``
       mixes atomics with injected errors. At the top level,
       ``dr11_scrub_race`` writes the word one to eight cycles behind the
       read that found the error, and ``dr11_poison_write`` and
       ``atomic_ecc`` put partial writes and an atomic over an uncorrectable
       word, each followed by a plain read that must return poison.
   * - DR-12
     - The slice is reset while the memory still owes a read beat, and after
       the clearing walk the old beat fills a new MSHR with another line's
       data.
     - Medium
     - The memory controller and the host agent are in the slice's reset
       domain. The specification says so.
     - Top-level ``reset_mid_traffic`` with the models reset together, then an
       access in the first cycle after the walk. Top-level ``host_reset`` does
       the same with the host agent holding lines, requests and recall
       answers: a host request goes in at the first ready cycle, and no line
       held before the reset is recalled after it.
   * - DR-13
     - A directory parity error is treated as invalid, so a write to a line
       the host holds exclusive skips the recall.
     - Medium
     - The entry is dropped, the requested line is recalled to invalid first,
       and the error is logged as uncorrectable with an interrupt.
     - Top-level ``dr13_dir_parity``: one bit of a host-held line's entry
       flipped in the directory RAM, then a GPU write or a sys-scope read of
       the line must recall it to invalid, with one uncorrectable DIR error
       logged at the line's address and the interrupt raised. Unit tests
       ``hod/dir_parity`` (soft errors in the directory RAM are flagged in the
       set view) and ``tag_host/parity`` (the entry is dropped, the line
       recalled and the error raised).

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R2-1
     - Dirty line X is the victim when a write to Y in the same set commits.
       A read of X two cycles behind it looks up the write-back buffer before
       X is in it, then misses through tag forwarding and fetches X while the
       write-back is outstanding, so X's dirty bytes can be lost.
     - High
     - The tag pipeline forwards every write-back line, from victim choice
       on, to younger operations between the RAM stage and commit, and a
       match waits for that line's B.
     - Top-level ``r2_evict_then_read`` sweeping the read's offset; tag
       pipeline unit test.
   * - R2-2
     - The copy engine reads a burst whose first chunk misses and the rest
       hit. The hits fill the reorder buffer, the miss's fill finds no space,
       and the port and the MSHR wait for each other.
     - High
     - AXI ports allocate reorder space in request order when the chunk is
       cut and keep it through a miss. Client ports keep the rule of
       response space reserved at issue.
     - Top-level ``r2_axi_miss_then_hits`` with RREADY high and with
       backpressure.
   * - R2-3
     - A recall for a line overtakes the grant that it revokes on another
       channel, the host answers "not held", and the slice waits for data
       nobody sends, or loses track of an exclusive copy.
     - High
     - The host acknowledges every grant with GrantAck on the write-back
       channel, and the slice sends no recall for a line until the latest
       grant of that line is acknowledged. The directory entry records the
       unacknowledged grant, and the GrantAck wakes the waiters.
     - Top-level ``host_recall_before_grant_ack``, the message model's case,
       with the grant held in its channel. In every test the host agent fails
       a recall offered before the GrantAck of the line's latest grant. The
       message model in ``make model`` with the rule off. Unit test
       ``tag_host/random`` (a chunk that needs a recall of a line with an
       unacknowledged grant waits and sends none).
   * - R2-4
     - A clean reports done while an earlier eviction of a line in its range
       still waits for memory, so software that then resets the slice loses
       acknowledged writes.
     - Medium
     - Done is reported only after every write-back that was in the buffer
       or its in-flight table when the walk ended has its B.
     - Top-level ``mnt_r24_slow_b``: dirty lines evicted just before a clean
       of their range, with B delayed by 1,500 cycles or more, and DONE
       checked against the last B. Maintenance unit tests ``barrier`` (a
       zero-length command under write-back traffic), ``line_clean``,
       ``range_set_walk`` and ``part_and_all``.
   * - R2-5
     - Sys-scope requests parked on slow recalls fill a partition's
       ordering-queue quota, so gpu-scope traffic to lines the host never held
       cannot be admitted.
     - High
     - Entries that wait for a recall move to a separate pool of 16 entries
       with a share of a quarter of the partition's queue quota (interface
       specification, section Recall waits and queue quotas). An entry that
       finds the pool full parks in its quota as before, so no retry storm
       can start. The earlier plan of retrying such an entry in idle issue
       slots was dropped for this.
     - Ordering-queue checker (pool count and membership) and unit testbench
       (occupancy plus pool against the model). Top-level
       ``r2_5_recall_pool``: 16 sys-scope reads of one partition
       parked on recalls that the host answers after 5,000 cycles, while
       gpu-scope hits of that partition keep their unloaded latency.
   * - R2-6
     - A dirty word with an uncorrectable error is evicted, the memory port
       carries only data and strobes, and a later fill re-encodes the bad
       word with fresh check bits, so the client gets it without poison.
     - High
     - The memory port carries one poison bit per 64-bit word on WUSER and
       RUSER, the memory stores it, and a poisoned fill word is written into
       the array as the poison codeword.
     - Top-level ``r2_poison_writeback``; ``err_writeback`` injects the
       double-bit error in the array before the eviction.

Review of the landed main path
------------------------------

Once the main path ran end to end, its behaviour was read against the
requirements again. These findings changed the design or the testbench.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - L-1
     - A partition with one way in a set sends four misses to that set. The
       first takes the way and its MSHR locks it, and the other three are
       sent back with no wait reason, so they retry in every free tag slot of
       their partition until the fill returns.
     - Medium
     - A new wait reason, WAIT_WAY, parks an allocation whose own ways in
       the set are all held by MSHRs until an MSHR of that set in one of
       those ways is freed, or the partition's way mask changes. A free that
       falls between the lookup and the commit sends the operation back
       ready instead, so the wake-up cannot be lost.
     - Unit ``tag_pipe/way_wait``, ``tag_pipe/way_inflight`` and
       ``hnq/way_wake``; top-level ``part_locked_ways`` at the default and
       small builds counts the send-backs against the bound.
   * - L-2
     - A second ECC error on a bank whose scrub is still pending was neither
       logged nor repaired, and a single flipped bit on a poison codeword
       decoded as a correctable error, so the read returned data without
       poison.
     - Medium
     - Every bank reports its events, the registers count up to eight a
       cycle, each bank keeps a four-deep scrub queue and holds a read that
       could overflow it, and the poison check pattern has weight seven.
     - Unit ``data_array/scrub_burst`` and ``data_array/poison_flip``;
       top-level ``err_two_events`` and ``err_poison_flip``.
   * - L-3
     - A copy-engine stream of misses stalls on the AXI port's 64 chunks of
       reorder space, about a third of a 200-cycle round trip at 32 bytes
       per cycle.
     - Medium
     - The reorder space holds 128 chunks per port.
     - Top-level ``part_ce_stream`` prints the rate.
   * - L-4
     - Streaming misses reached 0.873 of the read bandwidth because each data
       bank took MSHR work only every other cycle, so the fill path backed up
       into R.
     - Medium
     - Each bank is offered its two oldest MSHR sectors, with more fill and
       answer slots in the MSHR file.
     - Top-level ``target_stream``, which prints the miss-path breakdown.
   * - L-5
     - The scoreboard accepted an ERROR commit that paired with no pending
       request, or with the wrong one, so an operation failing at commit
       went unnoticed.
     - Medium
     - An ERROR commit fails the test unless a malformed request of the same
       source and line, a disabled partition or the test itself explains it.
     - Every top-level test.

Review of the later rules
-------------------------

The rules added after the landed main path were read again in the interface
specification, the microarchitecture document, the host ownership protocol
and the register specification: the outcomes of memory read errors, the
wake-ups of way waiters, the recall record and the wait for recall room, the
set passes and held sets of maintenance walks with the turns of way-mask
walks, poison on the host channels and the logging of scrubs. The cases below
were worked through those documents only, not run. The fixes of R3-1, R3-2
and R3-3 are in the design. The tests in the last column are described in the test plan
(section Review cases).

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R3-1
     - Partition 0 has one way (way 2) in cache set S, directory set D has
       one free entry, and line A is absent.

       1. A ReadUnique of A finds the free entry, fetches both halves with
          MSHR m into way 2 and is sent back WAIT_MSHR. The entry is taken
          only at the grant.
       2. A ReadShared of line B of set D, which is cached, is granted and
          takes the last entry of D.
       3. The fetch of half 1 returns OKAY and the fetch of half 0 returns
          SLVERR. The REPAIR record names sectors 0 and 1, MEMRD is logged,
          and the ReadUnique is marked as having a failed fetch.
       4. The ReadUnique is issued again, finds D full, recalls a victim
          entry and is sent back WAIT_RECALL. The host answers 2,000 cycles
          later.
       5. Meanwhile a partition 0 read of line C in set S misses and takes
          way 2, so the clean line A leaves the cache.
       6. The ReadUnique is issued again. It is marked, so it is granted from
          the line as it stands, which is absent, without a fetch. All 128
          bytes of the grant are undefined (all 16 words poisoned under the
          host-channel poison rule), although half 1 returned OKAY and memory
          holds it.
       7. The host writes one word of half 1 and sends DirtyEvict with the
          poison it was given. The slice stores 15 poison codewords, and the
          next write-back of A carries them into memory.

       A clean-invalidate step that drops A between steps 3 and 6 leads to
       the same grant.
     - High
     - The failed-fetch mark of a host request names the halves of its own
       fetch that failed, and it holds only while the line stays in the way
       that the repair left it in. A victim choice or a dropping step on that
       way clears the mark, forwarded like any replacement, and the request
       then brings the line in again as a new request. A grant poisons only
       words of a marked half that have a byte not valid at its HOST record,
       never a word of a half whose fetch returned OKAY. A new fetch follows
       only a replacement by another operation, so the retries stay bounded
       by those commits.
     - top/r3_1_fetch_err_evict: the case above, and the same with a range
       clean-invalidate dropping A between the repair and the grant. The
       grant must carry memory's half 1 with no word of it poisoned, and
       memory must get no poison in half 1 after the host's DirtyEvict.
       hnq/fetch_err checks the marks by half and their clearing.
   * - R3-2
     - Partition 1 uses client port 1 and partition 2 client port 2. The host
       holds lines L0 to L16 and M exclusive and answers each recall 2,000
       cycles after it takes it.

       1. Port 2 writes L0 to L15. Sixteen recalls are outstanding and the
          recall record is full.
       2. Port 1 writes L16, which is sent back WAIT_RCL_FULL.
       3. Port 1's client holds ``cp_rsp_ready`` low and sends reads that hit
          until the port has no response space.
       4. Port 2 writes M, which is sent back WAIT_RCL_FULL.
       5. The answer for L0 commits. The recall-room wake-up picks partition 1
          and wakes the write of L16, which cannot issue without response
          space.
       6. The other answers commit and the record empties, but the wake-up
          keeps its one woken waiter, so the write of M is never issued again.
          Port 2 gets no response for as long as port 1's client holds its
          response channel.

       A way waiter of port 1 woken by a free holds the way pass in the same
       way, and a partition 2 waiter of that set and way stays parked while
       the way is free. The ordering-queue progress proof misses both,
       because it assumes response space at every port.
     - High
     - A wake-up that goes to one waiter at a time (recall room, a freed or
       passed way, and a partition's MSHR or write-back entry) is given only
       to a waiter that can issue: its source has response space, and its
       line and its set are not blocked. A woken waiter that loses this
       before it issues goes back to waiting, and the wake-up passes to the
       next waiter. The queue checks this a cycle late, so such a waiter
       waits again within three cycles, or at its turn for a woken way
       waiter (row R8-3). A freed or passed way with no
       waiter that can issue goes to the oldest waiter, which gives it back,
       so the pass goes round until one can issue and is never dropped.
     - top/r3_2_rcl_room_stall: the case above. The write of M must commit
       within 12,000 cycles while port 1 stays stalled.
       top/r3_2_way_pass_stall does the same for the way pass, with a port 2
       waiter of partition 2 behind a woken port 1 waiter. hnq/wake_stall
       and the ordering-queue progress proof, which lets one port stall.
   * - R3-3
     - Partitions 0 and 1 both have way 3 of set S, and partition 2 has
       way 5.

       1. A partition 0 read misses in set S and takes MSHR m0 in way 3. A
          partition 2 read misses in set S and takes m2 in way 5.
       2. Read R of partition 0 and the younger read Q of partition 1, both
          to other lines of set S, find way 3 held and park WAIT_WAY.
       3. m0 is freed, and R, the oldest waiter whose partition holds way 3,
          is woken.
       4. Before R commits, software writes partition 0's PART_WAYS to way 5
          alone. The write is in R's commit decision, so it wakes no one.
       5. R finds its only way held by m2 and is sent back WAIT_WAY, which
          ends the pass.
       6. Way 3 is free and no MSHR holds it, and partition 1's mask has not
          changed. Q stays parked until some other operation allocates way 3
          of set S and frees it again, so with no more traffic to set S it
          never completes.
     - High
     - A woken way waiter that is sent back WAIT_WAY ends the pass only when
       the passed way is in its partition's mask at its commit and an MSHR
       holds it. Otherwise the pass goes on to the next waiter of the set
       whose partition holds that way.
     - top/r3_3_way_pass_mask: the case above, with the PART_WAYS write
       placed 0 to 11 cycles after m0's fill reaches the port, one round per
       cycle. Q must be answered within 8,000 cycles, which it can do only by
       allocating way 3.
   * - R3-4
     - A CLEAN_INVALIDATE of scope ALL is running. Partition 1 uses client
       port 1 and partition 2 client port 2.

       1. A read of port 1 misses on line X of set S and takes MSHR m in
          way 3. Port 1's client then holds ``cp_rsp_ready`` low and sends
          reads that hit in other sets until the port has no response space.
       2. The fill of m is in the array, but its waiting read cannot be
          answered without response space, so m stays allocated and way 3
          stays locked.
       3. The set step of S has handled every other way. It finds way 3
          unknown, is sent back WAIT_NONE twice, and the engine holds set S.
       4. From then on no queue operation of set S issues. A hit of port 2 in
          set S waits, a host I/O write to set S holds back every younger
          host I/O write, and a woken waiter of set S (for recall room or a
          partition's MSHR) holds back the other waiters of its resource.
       5. This lasts as long as port 1's client holds its response channel,
          which the interface allows. The held-set bound counts on the MSHR
          send-backs ending once the fills are in, but an MSHR is freed only
          after every read waiting on it has been answered.
     - High
     - A set is held only for ways that operations in flight may rewrite. A
       set step whose remaining ways are all held by MSHRs, with none that an
       operation in flight may rewrite, is sent back WAIT_WAY and waits until
       an MSHR of its set is freed. That send-back does not count toward the
       hold, and a step that holds its set gives the hold up when it parks
       this way, and also when it is sent back for write-back room. The step
       waits on the set rather than on one MSHR, because the pipeline has the
       held ways of the set but not the index of the MSHR that holds each.
     - top/r3_4_mnt_hold_stall: the case above. Writes and reads of port 2 in
       set S and the host I/O writes must finish within twice their unloaded
       latency plus a few cycles while port 1 is stalled, and the command
       must finish once port 1's client takes its responses. maint/mshr_stall:
       the same at the engine, with the set also written in every cycle.
   * - R3-5
     - Software gives partition 0's ways to the other partitions and writes
       its PART_WAYS to zero, which no rule forbids. Host requests and
       write-back channel data still allocate in partition 0's ways.

       1. The host holds line A exclusive from a ReadUnique, which allocated
          A in a way of partition 0.
       2. The mask write starts a way-mask walk, which drops A from the cache
          with every other line partition 0 allocated.
       3. The host writes A and sends DirtyEvict. The message must allocate
          A, and partition 0 has no way, so it is sent back WAIT_NONE at every
          issue and never commits.
       4. It heads the write-back channel buffer, so no later message
          commits. GrantAcks and recall answers stay in the buffer, and
          ``ho_wb_ready`` falls once it holds four messages.
       5. No recall slot is freed again. After 16 recalls every operation
          that needs a new recall is sent back WAIT_RCL_FULL and never woken,
          so sys-scope reads of host-exclusive lines and writes to host-held
          lines hang in every partition.

       A zero write-back quota of partition 0 blocks a DirtyEvict whose
       victim is dirty in the same way. The recall-room rule holds that room
       depends only on the host answering its recalls, which fails here.
     - High
     - Write-back channel data never waits on a partition's configuration,
       because the configuration cannot take partition 0's last way or
       write-back entry. A write of zero to partition 0's way mask, or of a
       zero write-back quota to partition 0, gets PSLVERR and changes nothing
       (register specification, Partition configuration). This replaces the
       bypass first proposed (a write-back entry outside every quota and a
       write of host data to memory past the cache), which needed a second
       data path into the write-back buffer for the same case. The
       specification states that host requests need ways and quotas in
       partition 0. Later the bypass was added after all, for another
       reason: a way of partition 0 can be held by an MSHR for as long as a
       client holds its response channel. Write-back channel data of an
       absent line now go to memory through the write-back buffer under
       partition 0's quota and two host slots, and the register rule still
       keeps the way for host requests and the entry for that path.
     - regs/part0_floor and the register checker's assertion that partition
       0 keeps a way and a write-back entry. top/r3_5_host_part0_empty: both
       zero writes must get PSLVERR and leave the register as it was. Then,
       with partition 0 at one way (first round) or at one write-back entry
       over sets full of its dirty lines (second round), DirtyEvicts and
       recalls of host-held dirty lines must commit within 20,000 cycles, and
       the lines must read back and reach memory with the host's data.

Three lesser points were found on the way and are not counted above:

* An operation that meets a bad directory entry and is then sent back
  WAIT_RCL_FULL is covered by two rules that disagree (the entry is dropped
  and logged at the first meeting, and WAIT_RCL_FULL changes no directory
  state), so ERR_UNCORR may count the error once or at every retry. Decided:
  such an operation leaves the entry and logs nothing, so the error is
  counted once, when the entry is dropped. The RTL already did so, and the
  interface specification (Directory and recalls) now says it.
* Whether a write-back channel message drops and logs a bad directory entry
  of its set is not stated, because the parity rule names only chunks and
  host requests. Decided: it neither drops nor logs it, as the RTL does, and
  the interface specification (Directory and recalls) now says so. A
  message could only take the drop-and-retry row of the parity table,
  because it cannot wait for a recall that may be its own answer, so the
  entry is left for the next chunk or host request of the set.
* A scrub logs at the line of the read that queued it, but its row can pass
  to another line first (an eviction, then a fill with a poisoned word), and
  the scrub then logs an uncorrectable DATA event at the old line's address
  from a word that may hold no valid byte. An evicting victim read should
  cancel the scrub of its row.

Review of the write-back paths and the reset of the register block
-------------------------------------------------------------------

Four later changes were read again in the interface specification, the
microarchitecture document and the register specification: host write-back
halves of absent lines written to memory through the write-back buffer,
maintenance write-backs of partitions with a zero write-back quota charged to
partition 0, the turns of way-mask walks and commands with the step spacing,
and the APB slave held not ready until the register block is out of reset.
The cases below were worked through those documents only, not run. Checked
against the RTL afterwards, R4-2 and R4-3 were faults of the documents only,
which are fixed. The fix of R4-1 is in the design, and R4-4 is not fixed. The two cases in which a write-back
channel half still waits for an MSHR (a fill pending on its half, and a line
that lost its tag to a parity error) are stated in the interface
specification and are not counted again here.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R4-1
     - Partition 0 has a write-back quota of 1, which the register rule
       allows. The host holds line A exclusive, and A is not cached.

       1. Port 0 (partition 0) streams full-sector writes to new lines of
          sets whose partition 0 ways are full of dirty lines, so every write
          evicts a dirty line and needs partition 0's one entry.
       2. The host sends DirtyEvict of A. Half 0 finds A absent and the entry
          taken, and is sent back WBB_RES. ``dsy_hod`` waits for
          ``wb_host_avail`` before it offers the half again.
       3. The W data of the eviction enter the memory port's W queue in cycle
          t and the entry frees. The half is offered once ``wb_host_avail`` is high,
          and it commits four pipeline stages after its issue. Every
          partition 0 write that issued in the cycles before it commits
          earlier, and the first of them with a dirty victim takes the entry
          (the queue's woken WBB_RES waiter of partition 0 does the same). The
          half is sent back WBB_RES again.
       4. Step 3 repeats at every free for as long as port 0 streams. The
          DirtyEvict heads the write-back channel buffer, so the recall
          answers behind it do not commit, ``ho_wb_ready`` falls at four
          messages, and no recall slot frees.
       5. Sys-scope reads of host-exclusive lines and writes to host-held
          lines of every partition wait for as long as partition 0's client
          traffic goes on, although the specification states that the
          entry's wait depends on no client port.

       A walk that writes back lines of zero-quota partitions under
       partition 0's quota takes the entry in the same way at each of its
       steps.
     - High
     - A write-back channel half sent back WBB_RES reserves the next
       partition 0 entry and host slot, and a maintenance step sent back
       WBB_RES reserves the next entry of the partition it is charged to,
       from that record until its next record of another kind. Every other
       user sees the room less the reservations, so partition 0's writes and
       the queue's wake-ups leave the kept entry alone, and the waiter's next
       record after its room is not WBB_RES (interface specification,
       Write-back entry reservations).
     - wbb/wb_reserve, tag_pipe/host_reserve and top/hang_host_wb_reserve,
       and the reservation assertions of the write-back buffer, tag pipeline
       and slice checkers. On the RTL before the fix, hang_host_wb_reserve
       had a half sent back WBB_RES 43 times in a row among a clean's steps
       charged to partition 0, written 746 cycles after the evict (41 cycles
       with the fix). Its round with partition 0's writes alone passes on
       both RTLs, because the queue wakes parked writes one at a time.
   * - R4-2
     - The host holds A exclusive, A is not cached, and the memory gives B
       late and R early.

       1. DirtyEvict of A. Half 0 finds A absent and becomes write E0. Half 1
          finds A absent and becomes write E1, chained behind E0, so E1 is
          not offered until E0's B. EvictAck is sent, and the directory drops
          A.
       2. A gpu-scope read of half 1 of A issues after half 1's record. Its
          lookup gives ``lk_wb_hit``, which is one bit for the line.
       3. E0's B arrives while the read is between the RAM stage and commit.
          The pipeline applies ``ev_wb_done``, which names only the line, to
          the read's ``lk_wb_hit`` and clears it, because the documents give
          it no other record of the line's writes.
       4. The read commits as a miss and fetches half 1 while E1 has not yet
          been offered. AXI orders neither channel against the other, so the
          memory may answer the read with its old half 1.
       5. The read returns data older than the host's half 1, whose WRITE
          record precedes it, and the line stays cached and clean with those
          data, so later reads hit them too.

       Before these changes two writes of one line in the buffer needed a
       clean, a write and an eviction of the line within one B round trip.
       Now every DirtyEvict or RecallAckData of an absent line makes two.
     - Low (document only)
     - The write-back buffer already raises ``ev_wb_done`` only at the B of
       the line's last write, the tail of the line's chain, and not when a
       new write of the line is allocated in the same cycle, so the read's
       hit stays until E1's B. The microarchitecture document said only
       "pulses ``ev_wb_done``" at a B, which is where the case came from, and
       now states the rule.
     - None yet at the top level. top/hang_host_wb_stall checks that the
       first fetch of an absent line comes after the B of its first write,
       not of its last.
   * - R4-3
     - The APB master starts a write of ``PART_QUOTA`` of partition 0 with
       ``WBB`` zero in the first rising edge after ``rst_n`` rises, while the
       register block is still in reset.

       1. The setup phase falls in the register block's reset. The partition
          0 check is made in the setup phase from ``apb_pwdata`` and kept in
          ``reg_slverr_q``, which is held at its reset value, so it is low.
       2. The access phase waits for PREADY and completes at the third edge.
          The register specification says that a transfer that waited takes
          effect on the registers out of reset, and nothing blocks it, so the
          write gets no PSLVERR and partition 0's write-back quota becomes
          zero. A write of zero to partition 0's ``WAY_MASK`` goes through in
          the same way and starts a way-mask walk of all its ways.
       3. The first DirtyEvict or RecallAckData of an absent line then waits
          for ``wb_host_avail`` without end, and the recall answers behind it
          stop, which is the hang of R3-5 that the register rule is there to
          prevent.

       A write of an unmapped address whose error is also decided in the
       setup phase would complete without PSLVERR in the same way.
     - Low (document only)
     - The register block already captures the read data and the PSLVERR
       checks again in every waiting cycle, not only in the setup phase, so
       the zero writes of partition 0 get PSLVERR and change nothing. The
       register specification now says that the checks are made again in
       every waiting cycle.
     - regs/reset_held starts writes of zero to partition 0's ``WAY_MASK``
       and ``WBB`` quota in reset and checks PSLVERR and the unchanged
       registers once PREADY rises. It fails on a copy of the register block
       that captures in the setup phase only.
   * - R4-4
     - The host writes back a stream of lines that are not cached, for
       example after a flush of its own cache, and the memory gives each B
       L cycles after its W data.

       1. Half 0 of line A takes host slot 0 and its write goes out at once,
          so the slot frees a few cycles later. Half 1 takes slot 1 and, being
          chained behind half 0 by line, waits L cycles for that B before its
          W data can leave. Its slot is held that long.
       2. The next line's half 0 takes slot 0 and frees it quickly, and its
          half 1 takes slot 0 again and holds it for L cycles.
       3. The third line's half 0 finds both slots held by second halves and
          is sent back WBB_RES until the first B arrives.

       In steady state every absent line holds a slot for one write round
       trip, so the two slots pass about two lines per L cycles (256 bytes in
       200 cycles at L of 200) against 64 bytes per cycle on the write-back
       channel. A recall answer behind four such messages waits about 2 L
       cycles, and the stall is the host's own, so no other rule is broken.
     - Medium
     - Not fixed. More host slots do not help on their own, because each slot
       passes one line per round trip and partition 0's write-back quota
       limits the halves in the same way, so the slot count stays at two
       (microarchitecture document, write-back buffer, gives the figures).
       The fix would let the two halves of a line overlap: a write waits only
       for the B of an earlier write that covers its half, while an
       operation that needs the line from memory still waits for every write
       of the line, and the interface specification's rule for writes of
       one line at the memory port changes to match.
     - top/r4_4_host_wb_stream writes back 48 absent host lines with every
       B 200 cycles after its W beat and partition 0 at eight write-back
       entries, so only the two host slots hold the halves back. Lines 4 to
       28 reached memory at 9.01 lines per 1,000 cycles, against a floor of
       6.81 that the test derives from the 12-cycle half bound, its own 32
       cycles for each trip to the memory port and the latency, and the 10
       that two slots of one round trip each allow. Three GPU writes
       recalled during the stream were recorded 254, 444 and 262 cycles
       after their RecallAck was accepted behind three unfinished
       DirtyEvicts, against a bound of 642. The figures were the same at
       seeds 440, 1, 2 and 3, and at seed 440 on the small build.

Two lesser points were found on the way and are not counted above:

* The interface specification gives the APB slave's readiness three ways.
  Reset and initialization says PREADY rises a few cycles after ``rst_n``,
  Configuration says that out of reset PREADY is always high, and the port
  table says it is high out of reset. The register specification gives the
  exact edge. The interface specification should name that edge once, in
  Reset and initialization, and say in Configuration that PREADY is high from
  then on.
* The documents allow configuration and ``MNT_CMD`` writes during the reset
  walk, and a way-mask write then removes ways at once, but they do not say
  whether the maintenance engine waits for the walk to end before it offers
  a step. A step that reached the tag pipeline over a set not yet cleared
  would act on the random contents of its tag and mask rows. The interface
  specification (Maintenance) should state that a command or way-mask walk
  accepted before the walk ends issues its first step after it, and a test
  should write ``MNT_CMD`` and ``PART_WAYS`` in the first cycles in which
  PREADY is high.

Review of the write-back reservations, the recall-room priority and the allocation hold
----------------------------------------------------------------------------------------

Three later rules were read again in the interface specification and the
microarchitecture document only: write-back entry reservations for write-back
channel halves and maintenance steps, freed recall room given to the RCL_FULL
waiters first, and the hold that an allocation takes on its set after two
send-backs for ways held in flight. The cases below were worked through those
documents by hand and not run. Only R5-2 was checked against the RTL
afterwards: the maintenance engine picked the lowest ready slot, as the case
assumes, and it now takes ready slots in turn. R5-1 was fixed in the
specification and the RTL later, and its tests are named in the row.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R5-1
     - A clean of the whole cache runs while partition 1, with a write-back
       quota of 1, streams writes that evict dirty lines, so its entry frees
       only about every 100 cycles. In set X the one way left to handle holds
       a dirty partition 1 line L, which port 2 writes back to back.

       1. The step of X is sent back WBB_RES, gives up its set hold and
          takes the reservation.
       2. The entry frees and is kept for the step.
       3. The step issues without the hold, a write of L is in flight, and
          it is sent back NONE. That record ends the reservation, and the
          kept entry goes to a partition 1 write.
       4. The step takes the hold, issues again, finds no entry and is sent
          back WBB_RES, which is step 1 again.

       No rule bounds the rounds, so the command and every walk behind it
       can wait as long as the two streams last. A reservation that moves
       between two partitions that share the way at each issue loses its
       kept entry the same way.
     - High
     - A reservation, of a step or of a write-back channel half, now ends
       only at its holder's commit or at a send-back that waits for an MSHR
       or a way, not at NONE. The holding step is not issued until its entry
       is free, and then takes its set hold (a line step too) and issues
       under it, so no write of its line is in flight. If its line changed
       owner before the hold, it is sent back WBB_RES, keeps the hold and
       waits for the new owner's entry, so the line cannot change owner
       again (row R6-1 gives the moves that remain). The interface specification (Write-back entry reservations)
       bounds the holder's next record at 2 x MNT_INTERVAL + 24 cycles after
       the free.
     - maint/rsv_hold (random WBB_RES send-backs under six hot sets, with
       NONE records and owner changes of the holder, in set and line walks)
       fails on the engine before the fix at its first reservation, because
       the holder is issued again at once without its entry or its hold.
       wbb/wb_rsv_room checks the buffer's new room output. The slice
       checker of the step's bound runs in every top-level test, and
       top/fprog_mnt_rsv_none drives the case itself: a whole-cache clean
       meets dirty lines that other ports write back to back while a stream
       of evicting writes fills partition 1's one write-back entry, so the
       hot steps are sent back WBB_RES and then NONE, and must keep the entry
       kept for them.
   * - R5-2
     - A set walk has slots on sets X and Y, each with a dirty line of
       partition 2, whose quota of 1 is in use. The slot of Y is sent back
       WBB_RES first and holds the reservation. The slot of X is sent back
       WBB_RES without priority and is ready again at once. If the engine
       always takes the lowest ready slot, the lower slots keep being issued
       and sent back WBB_RES, the holder never issues, its reservation never
       ends, and partition 2 can write back no dirty victim again.
     - High
     - Ready slots issue again in turn, from the slot after the last one
       issued again, so the holder issues within four picks.
     - maint/rsv_turn (whole-cache cleans with the bench's commit model
       keeping one step's reservation). It passes on the engine before the
       change as well, so it does not reach the starvation, and the fix
       rests on the case above.
   * - R5-3
     - The allocation hold stops every other operation of its set,
       completions included. A write-back channel half of an absent line in
       a held set, whose entry frees while the hold lasts, is recorded later
       than the 12 cycles the reservation rule states, and the recall answers
       behind it wait with it.
     - Medium
     - Completions pass the allocation hold as they pass a maintenance
       hold, and the holder no longer waits for them. Each retry under the
       hold with a completion of its set ahead of it allows one more NONE
       send-back for held ways (interface specification, Send-back reasons).
     - hnq/alloc_hold_cpl (completions of held sets, and the send-backs
       past two each with a completion ahead), which fails on the RTL
       before the change, and the proof hnq_cpl_pass_bmc13, which fails
       there at step 12. The allocation hold checker asserts the send-back
       count in every test.
   * - R5-4
     - Write A is admitted before write B but meets the full recall record
       after B. Waiters are woken oldest first by admission, so A takes the
       first freed room, against the stated bound of B, which counts only
       the waiters older than B at B's own record.
     - Medium
     - The bound is now stated by admission order, which is the order the
       queue already wakes in. It counts the waiters admitted before B that
       wait at B's record or are sent back RCL_FULL before B is woken. Waking
       by record order would have needed a sequence number per entry.
     - hnq/rcl_adm_order and the proof hnq_rcl_order_bmc10 check the wake
       order by admission, and the queue checker asserts the order and the
       count in every test. The test passes on the RTL before the change
       as well, because only the statement changed.
   * - R5-5
     - The list of what a woken waiter needs to issue leaves out the
       allocation hold, so whether a woken RCL_FULL, MSHR_RES or WBB_RES
       waiter in a held set keeps its wake-up through the hold, and holds
       back the other waiters of that resource, or passes it on, is not
       stated.
     - Low
     - The hold is in that list. A woken waiter of a held set gives its
       wake-up back within three cycles, or at its turn for a woken way
       waiter (row R8-3), as for any other loss of the ability to issue,
       and is woken again after the hold. The Held sets
       rule that kept it woken through a maintenance hold was changed to
       match.
     - hnq/wake_hold (maintenance and allocation holds aimed at woken
       waiters, and the wake-up given to a waiter of a free set within 40
       cycles). It passes
       on the RTL before the change too, which already gave the wake-up
       back.

Response acceptance
-------------------

Once the halves of absent lines went to memory, the remaining waits of a
write-back channel half on an MSHR were read against a client that holds its
response channel. The decision was to keep the dependency and state the rule
that interconnects already require, and the case was then measured.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RA-1
     - Partition 2's client holds its response channel while an MSHR holds
       its read of line X, which the host holds dirty, and the fill returns
       to a port with no response space, so the MSHR stays allocated. The
       host evicts X, and the first half of the DirtyEvict waits for the
       MSHR. Partition 1's sys-scope read of line Y needs a recall, and the
       host's RecallAckData of Y queues behind the DirtyEvict on the in-order
       write-back channel. The read of Y, and every recall answer of every
       partition, waits for partition 2's client. The same holds when X has
       lost its tag to a parity error while the MSHR holds it.
     - Medium
     - Kept, and the rule is stated (interface specification, Response
       acceptance). Every client and AXI master takes each response within
       T_RSP cycles that depend on no request, and the slice frees an MSHR
       within T_RSP + 512 cycles of its fill. Freeing the MSHR first would
       need a copy of every waiting answer, because a deferred answer is read
       from the data array later and the half must not overwrite it first.
       Only a client that never takes its responses turns the delay into a
       hang.
     - top/rsp_hold_fill and top/rsp_hold_parity hold the port for 20,000
       cycles in both cases, with a DirtyEvict and with a RecallAckData. The
       sys-scope accesses behind the halves were answered 85 to 104 cycles
       after the release.

Review of the changed forward-progress rules
--------------------------------------------

The forward-progress rules changed after rows R5-1 to R5-5 were read again in
the interface specification and the microarchitecture document only: the
reservation that ends only at its holder's commit or at a wait outside the
engine, the set hold that the holder takes before it issues again,
completions passing an allocation hold, the recall-room bound by admission
order, the woken waiters of a held set, and the response acceptance rule. The
cases were worked through by hand, and a top-level test of each was written
afterwards from the specification. R6-1 to R6-5 are all fixed. A lesser
point was found on the way: Response
acceptance still excepted a write-back channel half of a set held for an
allocation from its bound, which the fix of R5-3 made wrong, and the
exception has been removed.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R6-1
     - A clean of the whole cache runs with MNT_INTERVAL 16. Partitions 1, 2
       and 3 each have a write-back quota of 1 and stream writes that evict
       dirty lines, so their entries free only now and then. In set X, way 2
       holds a dirty partition 1 line. Ways 0 and 1 hold lines of partitions
       3 and 2, each with a partly written sector and a read miss that
       fetches the missing bytes, so MSHRs hold both ways.

       1. The step of X treats ways 0 and 1 as unknown, acts on way 2 and is
          charged to partition 1, which has no free entry. It is sent back
          WBB_RES and takes the reservation.
       2. The MSHR of way 1 is freed. Partition 1's next entry frees and is
          kept, and the step takes the hold on X and issues.
       3. Way 1 is now the lowest known way that needs work, so the step acts
          on it and is charged to partition 2, which has no free entry. It is
          sent back WBB_RES and keeps the hold, and the reservation moves to
          partition 2. Partition 1's kept entry goes back to its traffic.
       4. While the step waits, the MSHR of way 0 is freed, because the hold
          stops neither MSHR frees nor completions.
       5. Partition 2's entry frees and is kept. The step issues, acts on way
          0, is charged to partition 3 and is sent back WBB_RES again. The
          reservation moves a second time, and partition 2's entry goes back
          unused.

       A host DirtyEvict written under the hold into a clean line of a lower
       way not yet handled has the same effect. The moves are bounded by the
       ways of the set, but the documents state that the reservation moves at
       most once and that the step uses the first entry of the new owner's
       partition after its second WBB_RES record. Set X, and every host-port
       write behind one to X, waits for each extra entry.
     - Medium
     - As proposed. The commit stage names the way a step acted on in the
       MSHR field of its WBB_RES record, the engine keeps it with the
       reservation, and the holder's set step is issued with that way only.
       A commit of that issue is never the last of its set, so the set is
       issued again with its other ways. The reservation moves at most once.
     - top/r6_1_rsv_lower_way sets up the case, frees the MSHR of way 1 at
       the step's first WBB_RES record and that of way 0 at its next record,
       and checks that no reservation sees more than two WBB_RES records. It
       sends no DirtyEvict into a lower way. Before the fix one reservation
       saw three, moving from partition 1 to 2 to 3. With the fix each of
       the three reservations saw one.
       maint/rsv_hold dirties a clean lower way of the holder's set when its
       entry is kept (8 to 13 times a run over six seeds) and checks that
       the holder acts on the way it was charged for. On the engine before
       the change, with the bench's check of the step's ways left out, seed
       19 fails at cycle 1,561 (the holder of set 66 acted on way 0, not on
       way 2).
   * - R6-2
     - A clean of the whole cache runs with MNT_INTERVAL 64, so steps issue
       at least 66 cycles apart. Partition 1 has a write-back quota of 1, and
       its entry is busy. The engine's four slots are on sets X, Y1, Y2 and
       Y3, each with a dirty partition 1 line to write back.

       1. Slot 0 (set X) is sent back WBB_RES and takes the reservation.
       2. Slots 1 to 3 are sent back WBB_RES without priority at each issue
          and are ready again at once, so they keep taking the maintenance
          issue slots in turn.
       3. Partition 1's entry frees in cycle f and is kept for slot 0, which
          takes the hold on X and becomes ready. The engine has just offered
          slot 1's step, and the turn then goes to slots 2 and 3 before
          slot 0.
       4. Slot 0 issues about 4 x 66 cycles after f, and its record comes
          about 270 cycles after f. The interface specification gives
          2N + 24 = 152 cycles, and no other set is held and no completion
          issues to account for the difference. Set X stays held and the
          kept entry idle all that time.

       The bound fits one step ahead of the holder, while the turn among
       ready slots (microarchitecture document, Walk and completion, and row
       R5-2) allows three. The bound that runs from a NONE record of the
       holder fails in the same way.
     - Medium
     - The engine offers the holder's step as soon as it is ready, ahead of
       the turn, and the turn does not move for it. Only a step already
       offered can issue before it.
     - top/r6_2_rsv_turn runs the four slots above at MNT_INTERVAL 64 under
       partition 1's evictions and checks every reservation against the
       bound, not counting cycles in which an earlier holder's set is held.
       In 17 and 18 reservations, 11 and 12 of them with two other steps sent
       back WBB_RES meanwhile, the longest counted wait was 130 cycles with
       the holder going first, and 132 with the fix of R6-1 as well, where
       the record came 189 cycles after the free and the previous holder's
       set stayed held for 57 of them through its repeat.
       maint/rsv_hold checks that the holder issues within 8 cycles of its
       room in cycles in which the queue takes steps (5 at most over seeds
       19 and 1 to 8). On the engine before the change it fails at seeds 19,
       2 and 3 (9 cycles) and passes at seed 1. The slice checker of the
       bound runs in every top-level test, where the longest wait in the
       ``hang_``, ``prog_``, ``fprog_`` and ``mnt_`` tests was 35 cycles.
   * - R6-3
     - Partition 1 has a write-back quota of 16 and partition 2 a quota of 2.
       The sum is above the 16 entries of the buffer, which nothing in the
       interface specification forbids. Partition 1 streams writes that
       evict dirty lines and fills the buffer, and the memory takes W data
       slowly.

       1. A clean step on a dirty partition 2 line finds the buffer full.
          Partition 2 has room in its quota, and the send-back table gives
          WBB_RES only for a partition with no entry under its quota, so the
          specification does not say what the step records.
       2. Following the microarchitecture, which counts room in the whole
          buffer, the step is sent back WBB_RES and takes the reservation in
          partition 2, which holds no write.
       3. The W beat of a partition 1 write enters the memory port's W
          queue. Partition 1 counts one entry fewer for the reservation and leaves the freed entry.
       4. The interface specification keeps for the step only an entry that
          frees in its own partition, and defines f the same way. Partition 2
          has no write to free, so f never comes and the step is not issued
          again. Once partition 1 stops, the walk never ends by the letter of
          the specification.

       A write-back channel half waits in the same way when partition 0
       holds no write and the buffer is full. So does any waiter held back by
       the 32-line table of writes awaiting B, whose slots free at a B of
       another partition. The microarchitecture wakes the step on
       ``wb_rsv_room`` (``wb_free_valid`` and ``wb_mnt_avail``), but does not
       say whether ``wb_free_valid`` is a level or whether a B that frees a
       table slot raises it.
     - Medium
     - The interface specification now gives WBB_RES also when the buffer
       has no entry or no slot for a write awaiting B, and defines f as the
       first cycle with room in the quota, the buffer and the slots beyond
       the reservations ahead, whatever partition's write made it. The RTL
       already worked this way, because the room outputs and
       ``wb_rsv_room`` are worked out again every cycle from the counts of
       busy entries and slots.
     - top/r6_3_rsv_full_buffer fills the buffer (W slow) and then the
       table (B slow) from partition 1 and checks a line clean of a
       partition 2 line and a DirtyEvict of an absent line against the
       bounds from the first room. The step's next record came 13 and 12
       cycles after room (bound 28), the half's 11 and 10 (bound 12), and
       the clean finished after the stream stopped, before and after the
       fix of R6-1.
       wbb/wb_rsv_full (partition 1 may take all 16 entries, the step waits
       in partition 2, and 59 of its rooms came after a wait for the buffer
       or its slots). No top-level test.
   * - R6-4
     - Every client is always ready, so T_RSP can be taken as zero. Each of
       the eight client ports has 128 outstanding 64-byte reads. They read
       128 absent lines, eight reads to a line and four to each half, so 128
       MSHRs fetch both halves and hold 1,024 reads between them. The host
       holds the last of these lines (Z) dirty and sends a DirtyEvict of it.

       1. Memory returns the 256 fetches back to back at one R beat a cycle,
          so the last arrives 255 cycles after the first.
       2. The MSHR file answers its waiting reads on one path, one a cycle,
          so the 1,024 answers take at least 1,024 cycles from the first
          arrival.
       3. Whatever order the file answers in, the MSHR that gets the last
          answer had its data by the 255th cycle, so it is freed at least 768
          cycles after its data arrived. The stated bound is T_RSP + 512, or
          512 cycles here.
       4. If the file holds back R while its answers are behind, the later
          fetches reach the memory port late for the same reason, and no
          stated bound covers that delay.
       5. The first half of Z's DirtyEvict waits for its MSHR, and every
          recall answer of every partition waits behind it on the write-back
          channel.

       The 512 cycles cover the beats of one port ahead of the answer, but
       not the answers to other ports that share the MSHR file's path.
     - Medium
     - Add the answer path to the bound. An MSHR is freed at most
       T_RSP + 512 + A cycles after the later of the two cycles, where A is
       the number of reads waiting in the file when its data arrive (at most
       8 x NUM_MSHRS, which is 1,024 at the default build), and the data
       arrive at the R handshake (interface specification, Response
       acceptance). R no longer waits for the answers: a fill that finds
       every answer slot taken is still written to the array, and its
       readers are answered later by data-array reads, as readers without
       response space are. R then waits only for the data array and for at
       most one such read between two beats, and the specification bounds it
       at 128 cycles from RVALID (Memory port), so the MSHR bound counted
       from RVALID is T_RSP + 640 + A. We chose this over stating a bound
       that grows with A, because it needs no new data storage, only a flag
       per half and its decode (a generic Yosys synthesis of the MSHR file
       at the default sizes grew from 242,592 to 253,750 cells).
     - top/r6_4_answer_backlog issues the 1,024 reads with every fetch held,
       then returns them back to back with the DirtyEvict's line last. Every
       read joins its miss and all 256 fetches are sent. R was offered and
       not taken in 30 cycles, never two in a row, so 749 reads waited when
       the line's data arrived (the test needs 512). The halves were
       recorded 759 and 767 cycles after the data, against 1,261 from the
       handshake and 1,389 from RVALID. Before the change R was not taken in
       698 cycles and only 84 reads waited. mshr/backlog and
       mshr/backlog_err return 128 fetches of full lists back to back and
       check that R keeps at least one beat in two cycles. The MSHR file's
       checker asserts that a waiting beat is loaded whenever the fill job
       register is free, with at most one deferred answer between two
       beats, and the slice checker of the 128-cycle R bound runs in every
       top-level test. The RTL before the change also meets the 128 cycles,
       because it held R in short stretches at the pace of the answers.
   * - R6-5
     - Directory set D is full of lines that the host holds shared, with no
       recall outstanding and every grant acknowledged. Line A of D is not
       cached. Partition 0 has one way in A's cache set, and a partition 0
       client streams reads that miss in that set.

       1. The host sends ReadShared of A. D is full, so the request recalls
          victim V1 and is sent back RECALL.
       2. The host answers V1. The request is issued again, finds V1's entry
          free and A absent, fetches both halves and is sent back MSHR. The
          entry is taken only at the grant (row R3-1).
       3. During the fetch the host sends ReadShared of B, another line of D
          that is cached and fully valid. B takes the free entry and is
          granted, and D is full again.
       4. After the fill the request of A finds D full, recalls victim V2 and
          is sent back RECALL. While the host takes its time to answer, a
          partition 0 miss takes the one way and A leaves the cache.
       5. The host answers V2. The request finds V2's entry free and A
          absent, and fetches again, which is step 2.

       Each round recalls one of the host's lines and fetches A once more.
       For as long as the host keeps requesting new lines of D, the request
       of A never gets an entry. The interface specification says only that
       a request waits for a directory entry, and gives no bound.
     - Medium
     - Fixed. A host request takes its directory entry at the send-back
       record with reason MSHR that starts its fetch, as a pending entry of
       its line (GPEND set, no host copy), or at its grant when the line is
       present, as before. No other request takes a pending entry or picks
       it as a victim, the grant makes it shared or exclusive, and a request
       that must fetch again after a replacement keeps it. The interface
       specification (Directory and recalls) also states what a failed
       fetch, a parity error on the entry, a write-back channel message,
       maintenance and reset do to it.

       Taking the entry early is safe because GPEND already keeps an entry
       out of the victim choice and holds back every recall of its line
       until the GrantAck, which the host sends for every grant. A pending
       entry is held only until the fill is in and the request is granted,
       and neither waits for the host. The host has no copy meanwhile, so a
       GPU chunk of the line needs no recall. A request that finds its set
       full of pending and unacknowledged entries waits for the next
       write-back channel message of the set, which the GrantAck of one of
       those grants provides, and at most 8 host requests are in the queue.

       Row R3-1 described the old rule in its step 1, and its fix (the
       failed-fetch mark) stands. With this rule its step 2 no longer
       happens, because B finds D full and recalls a victim of its own, and
       a replacement of A still clears the mark and makes the request fetch
       again, into the entry it keeps. Two narrower windows stay open. A
       request whose line the host already holds keeps that line's entry,
       which can still be picked as a victim during the fetch, after which
       the request takes a pending entry at its next fetch. And the entry
       that a victim's recall answer frees could still be taken by another
       request of the set between that answer and the waiter's retry, which
       row R7-3 closes.
     - top/r6_5_dir_entry_steal has the host answer each recall after
       1,000 cycles and ask for a new cached line of D at each of the first
       four fetches of A, while partition 0 misses in A's cache set one read
       at a time. It requires A to be granted with at most two RECALL
       records. Before the fix A was fetched five times and granted only
       after the four other lines had each taken the entry, with five RECALL
       records and 6,803 cycles after its request. With the fix A is fetched
       once, sent back RECALL once and granted 1,309 cycles after its
       request (seed 605, default build).
       top/r6_5_pending_entry checks the pending entry against another
       request of a full set, a clean-invalidate of the line before the
       grant and a parity error met by the request or by a GPU write, and
       passes (seed 606, and 1 and 2 outside the test list, default build,
       4.3 to 5.7 CPU seconds). The directory proofs check that a request
       that fetched holds its pending entry until the grant and that no
       other operation takes or recalls it (``dir_own`` and ``dir_parity``,
       proved at depths 5 and 4). The pipeline model checks the rule, and
       finds the steal with it switched off (``host_pipe_entry_at_grant``).

Soak failures of the reservation bound
--------------------------------------

The soak of the small build failed the slice checker of a write-back channel
half's reservation bound at seeds 1044 and 1036. Both runs were traced in the
RTL, and the case below is the mechanism. The bound of the interface
specification is unchanged, and the RTL now meets it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R7-1
     - Partition 0's write-back entry is busy, and the host writes back line
       X, which the slice does not hold (a RecallAckData at seed 1044, a
       DirtyEvict at 1036). Half 0 is sent back WBB_RES and holds the
       reservation. A client operation of X waits in the ordering queue (an
       atomic woken as a recall waiter of X's directory set at 1044, a
       gpu-scope read of X's other half at 1036).

       1. The entry frees, and ``wb_host_avail`` rises in cycle f.
       2. ``dsy_hod_wb`` clears its wait at f+1 and offers the half, which the
          in-flight table captures in that cycle.
       3. The queue picked the client operation of X in the same cycle,
          because the capture blocks the line's queue entries only from the
          next one. The operation issues at f+2.
       4. Per-line order keeps the half back until that operation's record
          at f+6, and the in-flight table counts the line busy until f+7. The
          half is eligible at f+8, issues at f+10 and is recorded at f+14.

       The specification bounds the record at f+12 (Write-back entry
       reservations). Only an operation picked before the capture can get
       ahead of the half, so one operation of the line is the worst case.
     - Medium
     - The write-back buffer raises ``wb_host_next`` one cycle before
       ``wb_host_avail`` for the half that holds the reservation, from the
       W beat the scheduler reads and the B handshake of that cycle, and
       ``dsy_hod_wb`` offers the half on it. The capture then comes at f-1.
       An operation of the line picked in f-1 issues at f, and the half is
       recorded at f+12 at the latest, and at f+6 with no operation ahead.
       Ending the line's busy count in the in-flight table at the
       operation's feedback would also save the cycle, but it moves the
       queue's slot claims, and the ordering-queue progress proof then fails
       at step 12 (a woken way waiter gives its way back in its fourth
       cycle), so it was not done.
     - top/r7_1_half_line_busy writes back 21 absent host lines through
       partition 0's one write-back entry, which partition 0's evictions
       keep busy, while a gpu-scope read of each line from a partition with
       an empty way mask is sent back NONE and issued again at once. It
       fails on the RTL before the fix at the slice checker of the bound
       (seeds 701, 1 and 2, near cycle 32,700) and passes with it, where 7, 8
       and 6 of the 42 halves met a read of their line between room and
       record and the longest time from a free to a half's record was 12, 12
       and 11 cycles. Soak seeds 1044 and 1036 of the small build pass. The
       buffer checker asserts in every test that ``wb_host_next`` is followed
       by ``wb_host_avail``.

Review of the recall-answer window
----------------------------------

The pending entry of row R6-5 left one window open, which was worked through
by hand against the interface specification (Directory and recalls) and then
written as a top-level test.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R7-3
     - Directory set D is full of lines that the host holds shared, with no
       recall outstanding and every grant acknowledged. Line A of D is cached
       and fully valid, and so are lines C1, C2 and C3 of D.

       1. The host sends ReadShared of A. D is full, so the request recalls
          victim V1 and is sent back RECALL.
       2. The host answers V1. The COMPL record of the RecallAck frees V1's
          entry and wakes A's request in the ordering queue.
       3. The host sends ReadShared of C1 just before that record, and C1
          issues between the record and A's retry, which is about seven
          cycles. C1 finds V1's entry free and is granted into it.
       4. A's retry finds D full again, recalls V2 and is sent back RECALL.
          The answer to V2 opens the same window, and C2 takes it.

       Each round costs the host one of its lines and A one more recall. For
       as long as the host sends a new request of D in each window, A is
       never granted. The pending entry of row R6-5 is taken only at the
       record that starts a fetch or at the grant, so it does not cover the
       time between the answer and the retry.
     - Medium
     - The entry that a directory eviction frees goes to the request that
       sent it. The recall record stores that request's tag with the
       victim's recall. The request waits for that answer alone, taking no
       free entry and picking no second victim, and the commit of the
       answer's last record writes the victim's entry as the request's
       pending entry (GPEND, no host copy) instead of clearing it. The
       request finds that entry at its retry and is granted or fetches as
       under row R6-5. A request of another line that issues in the window
       finds D full and recalls a victim of its own. A request therefore
       sends at most one directory eviction before its grant, except after a
       parity error in its set. The interface specification (Directory and
       recalls) states the rule with this case as its example, and what a
       parity error met by the waiting request does.
     - top/r7_3_answer_window runs six rounds with C timed 1 to 6 cycles
       after each answer's COMPL record and requires one RECALL record of A
       and no other line of D granted before A. Before the fix it fails in
       round 0 (seed 701, default build): C's first record came one cycle
       after the answer's and seven before A's retry, A was sent back RECALL
       four times, and C1 to C3 were granted before A, which was granted
       1,293 cycles after its request (seeds 1 and 2 the same). With the
       fix the test passes at seeds 701, 1 and 2 on the default build and at
       seed 701 on the small build. In every round C's first
       record came 1 to 6 cycles after the answer's and before A's retry, A
       was sent back RECALL once and granted 336 or 337 cycles after its
       request, and no other line of D was granted before A.
       The pipeline model finds the second eviction with the rule switched
       off (``host_pipe_entry_at_retry``). The directory proofs check the
       wait, the single eviction and the hand-over (``dir_own`` and
       ``dir_parity``), and the directory checker asserts the single
       eviction and the hand-over in every top-level test.

Failed-fetch repairs, reads after a close and the way give-back
---------------------------------------------------------------

Three faults were found after the recall-answer window was closed. The first
was worked through the MSHR file by hand from the rules of the interface
specification (Memory read errors), and the other two were traced in random
runs in which the bank checker and the ordering-queue checker fired. The
rules of the first two are unchanged. For the third, the bound that a woken
WAY waiter keeps was restated (interface specification, Send-back reasons).

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R8-1
     - Partition 0 has one way, and memory answers both fetches of line L
       with SLVERR.

       1. Port 0 reads half 0 of L, which misses, and MSHR m fetches half 0.
       2. Port 1 reads half 1 of L. Half 0's data arrive with the error, and
          m's repair of half 0 is issued.
       3. Port 2 writes 11 bytes of half 1, sector 0. Nothing of half 1 is
          pending, so the write commits.
       4. Port 1's read commits, joins m and fetches half 1, which fails
          too.

       m had asked for one repair, naming the halves failed at that time,
       and was freed once that repair committed. Half 1 kept the failed
       fill as valid data with poison. A read of the 11 bytes got POISON
       with bytes of both the write and the fill, and the eviction of L
       wrote 21 bytes that no write gave and lost 9 of the 11.
     - High
     - Each half keeps its own repair marks. A repair names every failed
       half not yet named once no fetch of the miss is in flight. A half
       whose fetch joins later and fails gets a repair of its own once the
       earlier one has committed, and the MSHR is freed only after the
       repair of every failed half has committed. The interface
       specification (Commit stream) states the second REPAIR record.
     - top/r8_1_repair_late_half sweeps the read of half 1 and the write
       over 247 offsets around the repair on the default and small builds,
       and requires the 11 bytes back with OK and the eviction to write
       exactly those bytes with WUSER clear. top/r8_1_repair_one_half is
       the same with one fetch failing. mshr/error_late_half drives second
       repairs in the unit bench. The MSHR checker fails an MSHR freed
       before the repair of each failed half has committed, and the MSHR
       proof states the same rule and fails it at step 15 on the MSHR file
       before this fix.
   * - R8-2
     - Half H of MSHR m closes in cycle c: its fill is written and its last
       read answered. A 32-byte read of a sector of H, looked up before the
       close, commits at c+1 as a miss, joins m without a fetch and reopens
       H, and its answer is a later data-array read. The merge adds no
       pending sector, so a 64-byte write of H from another port commits at
       c+8 and enters the bank queue ahead of that read. The read returned
       the write's bytes although the commit stream records it first.
     - High
     - A merge that reopens a half marks both of its sectors pending again
       until the half closes once more, so later writes are sent back MSHR
       until the read has its data. The other ways a half can get a reader
       after its close were read in the MSHR file and found closed: a close
       in the lookup or commit cycle is seen there, and a deferred answer
       or a quiet fill keeps the half open.
     - top/r8_2_read_after_close sweeps the second read over the cycles
       around the close with a write right behind it, with the line's bank
       kept busy, and checks every read against the commit order.
       mshr/late_merge_write does the same in the unit bench. The MSHR
       checker fails a half with a waiting read or fill whose sectors are
       not pending, and the MSHR proof, which now commits one to three
       cycles after the lookup, states the same rule.
   * - R8-3
     - Small build, whole-cache CLEAN commands back to back at
       MNT_INTERVAL 16, slow memory, and every port reading and writing 14
       lines in each of two sets. Three woken WAY waiters of a set that a
       walk step holds cannot issue. Give-backs went alternately to the
       oldest and in turn after the last one, so the two oldest gave their
       ways back on alternate cycles and were woken again at once, and the
       third kept its way for the rest of the hold.
     - Medium
     - Woken WAY waiters that cannot issue give their ways back in plain
       turn by queue position, starting after the last one. The turn
       pointer follows the collapsing queue, and a waiter counts from its
       first cycle not ready, so none gives back twice while another waits
       to. One give-back a cycle cannot meet three cycles for more than
       three stuck waiters, so the specification bounds woken WAY waiters
       by that turn, and keeps three cycles for MSHR_RES, WBB_RES and
       RCL_FULL waiters, which give back in parallel.
     - top/r8_3_wake_through_hold, on the small build with each command
       kind and on the default build with partition 0 on eight ways.
       hnq/way_hold holds sets with three or more woken way waiters for at
       least 200 cycles. The queue checker and the progress proof state the
       turn rule.
