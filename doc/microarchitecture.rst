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

Sources 0 to ``NUM_PORTS-1`` are the client ports, ``SRC_CE`` the copy engine,
``SRC_HIO`` the host I/O port and ``SRC_HREQ`` the host request channel.
``SRC_HCPL`` (14) marks write-back channel operations and ``SRC_REPAIR`` (15)
repair operations from the MSHR file, both on the completion class. Each port names an outstanding request by a response identifier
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
``WAIT_RECALL``     ``ev_rcl_done`` names a line of the entry's directory set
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

Host agent and directory
------------------------

``dsy_hod`` holds the directory RAM and the four host channels, and the
commit stage (``dsy_tag_host`` inside ``dsy_tag_commit``) makes every
directory decision. The directory is read with the other lookups and written
at commit, like the tags, so a host message and a GPU chunk of one line are
ordered by the queue's per-line rule.

In the RAM stage the tag pipeline drives ``dir_lk_valid`` and
``dir_lk_line``, and ``dsy_hod`` reads the line's set (address bits 10:0 of
the line). In the mask-read stage it shows the set on ``dir_entries`` with one
flag per way: ``dir_match`` (the line's own entry), ``dir_use`` (entry in
use), ``dir_rcl`` (recall outstanding), ``dir_gpend`` (grant not yet
acknowledged) and ``dir_bad`` (parity error). Every directory write up to and
including the one of that cycle is already applied, so the commit stage
decides on the set as its older operations left it, and a directory victim
chosen at commit is never a way that an older operation has just taken. The
commit stage registers these with the rest of its stage register.

In the commit cycle the commit stage drives at most one directory write
(``dw_*``, written in that cycle), one recall (``rcl_push``, taken only with
``rcl_room``), one grant (``gnt_push``) or evict acknowledgement
(``eack_push``), the recall-done event (``ev_rcl_done_*``) and a directory
parity event (``derr_*``, source DIR of the error log). A recall or a parity
drop happens on a send-back, a grant and a completion's directory change on a
commit. ``dir_rr_ptr`` is the round-robin pointer for directory victims, and
it moves on every directory eviction.

Directory entries are ``DE_W`` (36) bits:

========  =====  ===============================================
Bits      Field  Meaning
========  =====  ===============================================
29:0      TAG    line address bits 40:11
31:30     STATE  0 none, 1 shared, 2 exclusive
32        GPEND  latest grant not yet acknowledged
33        RCL    recall outstanding
34        RCL_S  the outstanding recall is RecallToShared
35        PAR    even parity over bits 34:0
========  =====  ===============================================

An all-zero entry is free. For error injection, the simulation model of way
``w`` is ``u_hod.u_dir.g_way[w].u_ram.mem[set]`` under the slice instance,
with the layout above. Flipping any one bit makes the entry a parity error.

Host requests come from ``u_req`` as source ``SRC_HREQ`` of the ingress, one
holding register, partition 0, at most ``HREQ_MAX`` (8) between loading and
commit. The host tag travels in ``OP_CMP[7:0]``. Their response credit is the
number of free grant buffers (``GNT_SLOTS``, 4) less the reservations of
issued requests. A request whose line is not fully valid commits the fetch
(``ma_valid`` with ``ma_rd_valid`` low, both halves that need bytes) and is
sent back with ``WAIT_MSHR`` naming the new MSHR, so it issues again once the
fill is in the array. A granting commit reads the whole line through the
victim-read path: ``dop_vic_idx`` has its top bit set and names the grant
buffer, the four sectors return on ``vd_*`` with the same top bit, and the
write-back buffer ignores them.

Write-back channel messages issue on the completion class, which ``dsy_hod``
shares with the MSHR repairs. The source that raised ``aux_valid`` first
keeps it until the queue takes it, because the queue captures the line before
it takes the operation. One operation is in flight at a time. Its fields are
``OP_AOP[2:0]`` (the message code), ``OP_CMP[7:0]`` (the host tag),
``OP_HALF`` and, for a data message, ``OP_MASK`` all ones and the half in
``OP_DATA``. When the commit stage sends it back, ``dsy_hod`` waits for the
named event itself (``ev_wb_done`` of the line, ``ev_ms_free`` of the MSHR,
or ``wb_part_avail[0]``) before offering it again.

The slice's ``init_done`` is the tag pipeline's walk and the directory walk
together (2,048 cycles, one set of every way per cycle).

Commit stream
-------------

The tag pipeline exposes its serialization order on internal ``cs_*``
signals, which the testbench observes through a bound monitor. The signals
and their meaning are listed in the interface specification.
