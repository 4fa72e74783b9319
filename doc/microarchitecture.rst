Microarchitecture and unit interfaces
=====================================

The slice is built from the units below, connected in ``dsy_l2_slice``. This
document gives the contract between them: who drives what, in which cycle, and
what each unit may assume. What is seen at the slice ports is specified in the
interface specification; this document is for the people working inside the
block. Widths, encodings and the packed operation format are in
``rtl/include/dsy_defs.vh`` and sizes in ``rtl/include/dsy_params.vh``.

.. code-block:: text

   client ports --+                                  +--> responses to ports
   copy engine ---+--> ingress --> ordering queue --> tag pipeline --commit--> data array
   host I/O ------+       (dsy_wfq)   (dsy_hnq)      (dsy_tag_pipe)     |      (dsy_data_array)
                                          ^                 |           |           ^
                                          |  events         v           v           | fills
                                          +------------  MSHR file   write-back  ---+
                                                         (dsy_mshr)  buffer (dsy_wbb)
                                                              \         /
                                                            memory scheduler --> memory AXI

Conventions
-----------

Every unit runs on ``clk`` with the synchronized active-low reset. A valid and
ready pair transfers in a cycle where both are high, and valid never waits for
ready. Event outputs are single-cycle pulses. Unless a row says otherwise, an
output is driven from flops, and a unit may use an input in the cycle it
arrives.

The packed internal operation (``OP_W`` bits) carries a chunk from admission to
commit. A chunk never crosses a 64-byte half line, so it is addressed by its
line, its half and a 64-bit byte mask within the half. Write data and atomic
operands sit in their byte lanes of the half. For an atomic, the operand is in
the lanes of the addressed word and a compare-swap compare value is in
``OP_CMP``.

Sources 0 to ``NUM_PORTS-1`` are the client ports, ``SRC_CE`` the copy engine
and ``SRC_HIO`` the host I/O port. ``SRC_REPAIR`` marks repair operations from
the MSHR file. Each port names an outstanding request by a response identifier
(``RID``) that it chooses, and every internal response carries the source and
identifier back.

Hit latency budget
------------------

Cycles are counted from the cycle in which the client request handshake
happens (cycle 0) to the first response beat (cycle 11), so the unloaded hit
latency is 12 cycles against the 14-cycle target. Each unit keeps its share:

====================  ==========================================  ======
Unit                  From, to                                    Cycles
====================  ==========================================  ======
Client port           request handshake to ``chk_valid``          1
Ingress               ``chk_valid`` to ``adm_valid``              1
Ordering queue        ``adm_valid`` to ``iss_valid`` (empty)      1
Tag pipeline          ``iss_valid`` to ``dop_valid`` (commit)     4
Data array            ``dop_valid`` to ``da_rsp_valid``           3
Client port           ``da_rsp_valid`` to ``rsp_valid``           1
====================  ==========================================  ======

The tag pipeline stages are issue (tag RAM read address), RAM read (tag and
PLRU data, lookups), compare and way select, mask read and victim choice,
and commit. The commit stage drives its outputs from its stage register in the
commit cycle.

Ports to ingress
----------------

Each source has one holding register. ``hold`` and ``hold_part`` say that the
register holds a chunk, or the first beat of a two-beat write, of a partition.
``load_ok[p]`` from the ingress allows the source to load a chunk of partition
``p`` into an empty register in this cycle, or in the cycle its chunk is
admitted. The ingress hands out ``load_ok`` so that the loads of one cycle
never exceed the partition's credit (its queue quota less its occupancy and
its held chunks), so every held chunk is admitted without exceeding the quota
and a partition at its quota never blocks another partition's chunk. A client
port raises ``req_ready[p]`` only with ``load_ok[p]``.

``chk_valid`` and ``chk_op`` present a complete chunk. ``chk_admit`` is driven
from flops: in cycle *t+1* it takes the chunk presented in cycle *t*, which the
port still presents, and the port may load its next chunk in that same cycle.
The ingress admits one chunk per cycle, chooses the partition with ``dsy_wfq``
weighted by the ingress weights, and round-robins among the sources of that
partition. It assigns the host-write sequence number (``OP_HWR``,
``OP_HSEQ``) to every write chunk from ``SRC_HIO`` in admission order.

Ingress to ordering queue
-------------------------

``adm_valid`` and ``adm_op`` deliver an admitted chunk, registered. The queue
always takes it. ``hnq_occ[p]`` and ``hnq_free`` count entries from the cycle
after ``adm_valid``, so the ingress accounts for its own admission of the
previous cycle.

Ordering queue to tag pipeline
------------------------------

A ready entry reaches ``iss_valid`` two cycles after the queue sees it ready
(a registered partition grant, then the oldest ready entry of that partition),
or one cycle after admission through the bypass when nothing else is ready.
``iss_valid`` issues one operation per cycle: ``iss_cls`` (queue,
completion or maintenance), ``iss_idx`` (queue entry), ``iss_op``, and
``iss_retry`` for a re-issue of a parked entry. Completion-class operations
(``aux_*``, today the MSHR repairs) go first, then maintenance at most once in
``cfg_mnt_interval`` cycles, then queue entries.

The queue never issues an operation of a line while another operation of that
line, of any class, is between issue and commit.

Response space
--------------

Every source keeps a credit count of free response space,
``rsp_credit[s]``, registered. The ordering queue raises ``iss_rsv[s]``
together with ``iss_valid`` for every queue operation of source ``s``; this
takes one credit. It issues such an operation in cycle *t+1* only if
``rsp_credit[s]`` minus ``iss_rsv[s]`` is at least 2 in cycle *t*. The MSHR file
raises ``ms_rsv[s]`` to take one credit in a cycle where ``rsp_credit[s]`` minus
``iss_rsv[s]`` is at least 1. The commit stage returns a credit with
``cmt_rel[s]`` for every queue operation it sends back and for every read that
commits as a miss. Ports count their own drain. AXI ports allocate their
reorder buffer space when they cut a chunk, so they report a constant credit
that never runs out and ignore the reservation inputs.

Commit feedback
---------------

Every issued operation gets exactly one ``cmt_valid``. With ``cmt_done`` the
operation has committed and its queue entry is free. Without it the
operation is sent back with ``cmt_reason``:

==================  =====================================================
Reason              The entry becomes ready when
==================  =====================================================
``WAIT_NONE``       at once
``WAIT_MSHR``       ``ev_ms_free`` names ``cmt_mshr``
``WAIT_RECALL``     ``ev_rcl_done`` names the entry's line
``WAIT_WB``         ``ev_wb_done`` names the entry's line
``WAIT_HSEQ``       ``ev_hseq_next`` equals the entry's sequence number
``WAIT_MSHR_RES``   level wake-up on ``ms_part_avail`` of its partition
``WAIT_WBB_RES``    level wake-up on ``wb_part_avail`` of its partition
==================  =====================================================

The commit decision in cycle *t* accounts for every event broadcast up to
cycle *t-1*. The queue applies the events of cycle *t* and later to an entry
sent back in cycle *t*, so an event can never fall between the decision and
the parking. For resource waits the queue wakes the oldest waiter of a
partition while that partition's resource is available, and keeps one woken
waiter per partition and resource until it has committed or been sent back.
A wake-up is therefore never lost, and a retry storm cannot start.

The host-write sequence is kept at commit. A host write commits only when
its sequence number equals the next one expected, and each such commit pulses
``ev_hseq_valid`` with the new expected number.

Lookups and event forwarding
----------------------------

In the RAM stage the tag pipeline drives ``lk_valid`` and ``lk_line``. The MSHR
file and the write-back buffer answer in the next cycle, from flops, with their
state including every change made in the lookup cycle:

====================  ========================================================
Signal                Meaning
====================  ========================================================
``lk_ms_hit``         an MSHR holds the line, ``lk_ms_idx`` names it
``lk_ms_pend``        sectors whose fill is not yet in the array
``lk_ms_merge_ok``    per half, a read of that half may merge (its fill is not
                      yet merged, or it has no fetch and one can be added)
``lk_ms_full``        the entry's list of waiting reads is full
``lk_ms_way_lock``    ways of the line's set that MSHRs hold
``lk_wb_hit``         the line is in the write-back buffer or its in-flight
                      table, so it is waiting for a B response
====================  ========================================================

From the next cycle until commit the tag pipeline applies ``ev_ms_fill``,
``ev_ms_free`` and ``ev_wb_done`` to those results. It also forwards its own
tag, mask and PLRU writes, its way choices and its write-back allocations to
younger operations of the same set, so a read of a line that an older
operation is evicting sees the line absent and in the write-back buffer.

Commit outputs
--------------

In the commit cycle the tag pipeline drives, from its stage register and the
status inputs of that cycle, at most one of each of these:

* ``ma_*``: allocate (``ma_new``, taking ``ms_free_idx`` of the same cycle) or
  merge into an MSHR, with pending sectors, halves to fetch, the bytes already
  valid in the fetched halves (``ma_keep``), and the waiting read if any. The
  MSHR file shows the next free entry in the following cycle. The pending
  sectors are always both sectors of every fetched half, also a sector that
  is already valid. A waiting read is answered from the half as the fill
  leaves it in the array, so no write may reach either sector of that half
  between the read's commit and the answer. For example, with sector 0
  partial and sector 1 valid, a 64-byte read misses and fetches half 0, and a
  later write of sector 1 must park until the MSHR finishes, or the read would
  return the younger data.
* ``wa_*``: allocate a write-back entry (``wb_free_idx`` of the same cycle) for
  a dirty victim, with its dirty sectors and byte strobes.
* ``dop_*``: the data-array operation, issued only when every bank it uses,
  victim reads included, has ``da_bank_ready`` in that cycle. Otherwise the
  operation is sent back with ``WAIT_NONE``.
* ``cm_rsp_*``: a write acknowledgement, or an error response.
* ``cmt_*``, ``cmt_rel``, and the statistics pulses.

A merge that arrives in the same cycle as the fill event of its half, or as
the MSHR's last answer, is still accepted: the MSHR file keeps the entry and
answers the read with its own data-array read.

An atomic commits with ``dop_kind`` ATOMIC when every byte of its operand is
valid and no fill is pending on its sector. On a pending sector it is sent
back ``WAIT_MSHR``, like a write. With missing bytes it allocates the line if
needed and fetches the operand's half as a read miss does (the same ``ma_*``,
``wa_*`` and tag writes, but with no waiting read), and then goes back
``WAIT_MSHR`` on that MSHR, with ``cmt_done`` low, and runs when it is issued
again after ``ev_ms_free``. A missing line whose write-back has not had its B
parks on ``WAIT_WB`` first. Its response credit returns with the send-back,
as for any operation sent back. The directory's recall decision will go
ahead of all of these once host-held lines exist.

Data array
----------

``da_bank_ready[b]`` is high when bank ``b`` can take an operation in this
cycle. The bank of a sector is ``{sector, way[0] ^ set[0]}``. Per bank, work
is done in the order presented, so every row sees commit order. Victim reads
of a commit (``dop_vic_*``) are placed in the bank queues ahead of the
operation's own access. A read returns the whole half on ``da_rsp_*`` with one
poison bit per 64-bit word. ``dop_vmask`` gives the bytes valid before the
access, which bounds the ECC check and the read-modify-write merge.

``mop_*`` carries MSHR work with a valid and ready handshake: a fill writes
the bytes whose ``mop_keep`` bit is clear and returns the merged half on
``mrs_*``; a read returns the half. A poisoned fill word, or a kept word that
is uncorrectable, is written as the poison codeword and returned poisoned.
Victim data goes to the write-back buffer on ``vd_*`` one sector per cycle.

Bank pipeline
~~~~~~~~~~~~~

Each bank is a one-port RAM of four 72-bit words a row (one macro per word, so
a whole word is written without a read) behind its in-order queue. An entry
that finds the queue empty is issued in its arrival cycle. Cycles are counted
from the issue cycle *t*, in which the RAM is read or a plain write is done:

======  ==================  ==================================================
Cycle   Stage               Work
======  ==================  ==================================================
t       issue               RAM read, or the write of a plain write
t+1     syndrome            SECDED syndromes of the four words
t+2     correct             correction, forwarding, byte merge of a
                            read-modify-write, response data to the join
t+3     write               write of a read-modify-write
t+3     ALU stage 1         atomic: operand alignment, integer result, min and
                            max, floating-point exponent compare and alignment
t+4     ALU stage 2         floating-point add and leading-zero count
t+5     ALU stage 3         normalization, rounding, merge into the word
t+6     atomic write        encode and write of the atomic's word
======  ==================  ==================================================

A read, and the old value of an atomic, reach ``da_rsp_*`` three cycles after
``dop_valid`` when the bank is idle, so atomics answer as fast as reads and
the 12-cycle hit latency is unchanged. The RAM port belongs to the write
stage in a cycle where a read-modify-write or an atomic writes, and nothing
issues then.

The correct stage takes a word from the write of the current cycle, or of the
cycle before, when that write is to its row, because its own read was made
before those writes. This covers a read-modify-write issued one or two cycles
earlier. An atomic writes later, so the bank holds back work on the atomic's
row until the atomic's result can be forwarded:

* a read, an atomic or a read-modify-write of the row waits while the atomic
  is between its issue and ALU stage 1 (its correct stage then falls on the
  atomic's write cycle or later);
* a plain write of the row waits until the atomic has written;
* any read-modify-write waits while an atomic is in ALU stage 1, because both
  would write in the same cycle.

Two atomics on one word therefore run four cycles apart. The second reads the
RAM before the first has written and takes the first one's result from the
write stage, so it never waits for a RAM read after the write. The same rules
apply to MSHR work and scrubs. A row belongs to one line, and the ordering
queue keeps a line to one operation between issue and commit, so work on one
row rarely reaches a bank closer together than these waits, except when the
bank queue has held it back.

Atomics in the array
~~~~~~~~~~~~~~~~~~~~

``dop_kind`` ATOMIC names one operand (2, 4 or 8 bytes, aligned) by
``dop_mask``, with the operand in its lanes of ``dop_data``, the operation in
``dop_aop``, the type in ``dop_atype`` and a compare value in ``dop_cmp``. The
array takes the sector with the operand into one bank entry, carrying the
operand's word in data word 0 and the compare value in word 1. Only the
operand's word is checked, and it is always rewritten, so a corrected error
is repaired by the atomic itself and no scrub is queued. An uncorrectable old
word is written back as the poison codeword and answered with its poison bit
set. The response is the sector with the old word in its lanes, as for a
read, and the client port shifts it to bit 0.

``dsy_atomic_alu`` has one input register and three logic stages, so a result
leaves four cycles after its operation enters (``in_valid`` at the correct
stage, ``out_valid`` at the atomic write). It works on the low-aligned operand
and merges the new value back into the lanes of the old word. Floating-point
operands are unpacked into one form for all three formats (the format's own
biased exponent in 8 bits and a 24-bit significand), added with guard, round
and sticky bits, and rounded to nearest even at the last fraction bit of their
format. A normalizing shift stops at the smallest exponent, which keeps
subnormal results. Every bank has its own ALU, in ``dsy_atomic_stage``
together with the row, word and poison bit that travel beside it and the
encoder of the atomic's write.

Synthesized alone for the slow corner (``make synth_unit UNIT=atomic_alu``),
the ALU is about 7,900 cells and its longest register-to-register path is
1.82 ns against the 3.0 ns clock. That timing is taken before placement, so
wires are not counted. The third stage (a 27-bit shift, a 31-bit increment,
the overflow check and the lane merge) was expected to be the longest.

MSHR file, write-back buffer, memory scheduler
----------------------------------------------

The MSHR file sends one read per fetched half on ``rd_*`` (ARID is the entry
index and the half), takes read data on ``mr_*``, sends fills to the data array
and answers its waiting reads on ``ms_rsp_*``, one per cycle. A reader whose
port has no credit is answered later by a data-array read. ``ev_ms_fill``
pulses when a half is closed, that is when its fill is in the array and every
read waiting on it has been answered, and ``lk_ms_pend`` drops the half's
sectors in the same cycle. ``lk_ms_merge_ok`` stays high for a fetched half
until it closes. ``ev_ms_free`` pulses when the entry is free. On a memory read error the waiting reads get error responses and the
file issues a repair operation (``SRC_REPAIR``, the entry index in
``OP_RID``, the sectors to restore in ``OP_MASK[3:0]`` and those that go back
to partial in ``OP_MASK[7:4]``), and frees the entry once the repair commits.

The write-back buffer receives victim data, offers complete entries on
``wr_*`` (never a line whose earlier write still waits for its B), gives W
data on request (``wd_rd_*``, data the next cycle), frees an entry's data when
the scheduler reports ``wd_done``, and keeps the line in its in-flight table
until ``b_*``, when it pulses ``ev_wb_done``.

The memory scheduler keeps per-partition read and write queues, shares the
AXI port with ``dsy_wfq`` under the memory weights at one unit per 64-byte
beat, and forwards R and B. Poison travels per 64-bit word on WUSER and RUSER.

Commit stream
-------------

The tag pipeline exposes its serialization order on internal ``cs_*``
signals, which the testbench observes through a bound monitor. The signals
and their meaning are listed in the interface specification.
