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
PLRU data, lookups), compare and way select (mask RAM read address), mask read
and victim choice, and commit. The commit stage drives its outputs from its
stage register in the commit cycle.

Every read of top/target_hit_latency takes exactly these cycles, 12 in all
(``make test``). In the data array, a read that finds its bank queue empty
reaches the RAM in the commit cycle, and the joined response leaves three
cycles later. The budget leaves two cycles of slack, so one extra register
stage anywhere on the path still meets the target with one cycle to spare.

With no other traffic, a hit can still take longer at the port's output
register, which holds the first beat until the client raises ``rsp_ready``.
Each cycle the client holds the response channel not ready adds one cycle, and
nothing earlier in the path waits, because the response space was reserved at
issue. For example, a client that is not ready in the cycle the beat is
offered and in the next one sees 14 cycles. That is load on the port and not a
pipeline stage, so the latency test keeps every response channel ready.

The victim choice is the longest chain of the mask-read stage, so that stage is
built to end soon after it. The victim and the line's fields are picked with
one-hot way selects, the compare of the stage's set with the commit stage's
set is registered a stage early, and the banks an operation needs are only
picked at commit, from the registered way. Each way's RAMs take their read
and write sets from their own copies of the stage registers, because a single
register cannot drive the address pins of every macro in time.

The byte-valid masks are the widest read data in the pipeline, with 128 bits a
way, or 2,048 bits at 16 ways from 32 register-file macros at 128 KiB.
When the commit stage picked one of them, all that data met in one spot, and
the 16-way tile did not route there (README, Place and route). We now split the
mask RAMs into groups of four ways (``dsy_tag_mask_group``). Every way's mask
is read in the compare stage, at the set alone, and in the mask-read stage the
one-hot way select picks at most one mask per group into a register of the
group. The commit stage ORs the group registers, because only the group of the
selected way holds a mask. So 512 bits reach the commit stage at 16 ways,
from four places, and the 2,048 bits of read data only travel as far as their
group's mux. The late way choice drives those muxes and never an address.

This costs no cycle. The read moved one stage earlier, so the mask still
arrives in the commit cycle, and the budget above is unchanged. We looked at
two other layouts:

* Registering the group picks after a read in the mask-read stage, as before,
  adds a stage between the victim choice and commit. Hit latency would be
  13 cycles, which meets the target, but every forwarding window, the commit
  stage's histories of recent MSHR locks and replaced lines, and the checkers
  that count four cycles from issue to commit would all grow by a stage.
* One RAM addressed by ``{set, way}`` and read after the compare returns only
  one mask, but it needs the way before the mask-read stage. The hit way is
  known then, while the victim and a maintenance step's way are not, so the
  address would wait for the victim choice and cost a stage too. Its read data
  would still meet in one mux, the wrapper's row select over 16 macros at
  128 KiB.

The early read needs no forwarding, because an operation never acts on the
mask of a way that an older operation in flight may still write. Only a write
that hits or allocates writes a mask, in the way it holds at commit. Such a
way is excluded from the victim choice of every younger operation of the set
and from a maintenance step's choice (``tp_excl_*`` and ``tp_twr_*``). A
younger operation that hits in that way either has the same line, which the
ordering queue never lets into the pipeline twice, or finds its line replaced,
so it sees the line absent. The tag pipeline checker keeps its own copy of the
mask RAMs and asserts at every commit that acts on a way that the mask it uses
is that way's mask at the start of the commit cycle (``a_mask_current``).

The price is power. Every operation now reads all 16 ways' masks instead of
one, and the way select drives 128 AND gates per way in the mask-read stage
instead of one read enable.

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
``iss_retry`` for a re-issue of a parked entry. ``iss_set`` carries the set
of ``iss_op`` once more for every way and once for the PLRU RAM and the
forwarding compare, because the tag pipeline reads the set on every way's
macros in the issue cycle. Each copy comes from its own select register after
the payload RAM, so no gate drives the address pins of more than one way.
Completion-class operations (``aux_*``, the MSHR repairs and the host's
write-back channel messages) go first, then maintenance at most once in
``cfg_mnt_interval`` cycles, then queue entries.

The queue never issues an operation of a line while another operation of that
line, of any class, is between issue and commit.

The queue is split into five modules. ``dsy_hnq`` keeps the entry array, the
partition grant, the way wake-ups and both set holds, and instantiates the
others. ``dsy_hnq_issue`` picks the oldest ready entry of the granted
partition, reads its payload RAM, and holds the issue register, the read set
copies and the host-write pointer. ``dsy_hnq_count`` hands out entry
identifiers and keeps the occupancy counts and the recall-wait pool.
``dsy_hnq_xt`` is the in-flight table of completion and maintenance
operations, and ``dsy_hnq_wake`` one single wake-up (``WAIT_MSHR_RES``,
``WAIT_WBB_RES`` or ``WAIT_RCL_FULL``).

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
``WAIT_WBB_RES``    level wake-up on ``wb_part_avail`` of its partition,
                    which leaves reserved entries out
``WAIT_WAY``        it is the oldest way waiter of its set whose partition
                    holds the way of an ``ev_ms_free`` or of a passed
                    wake-up (below), or its partition's way mask changes
``WAIT_RCL_FULL``   level wake-up on ``rcl_room``, one waiter at a time
                    over all partitions, oldest first
==================  =====================================================

The commit decision in cycle *t* accounts for every event broadcast up to
cycle *t-1*. The queue applies the events of cycle *t* and later to an entry
sent back in cycle *t*, so an event can never fall between the decision and
the parking. For resource waits the queue wakes the oldest waiter of a
partition while that partition's resource is available, and keeps one woken
waiter per partition and resource until it has committed or been sent back.
A wake-up is therefore never lost, and a retry storm cannot start.

Every single wake-up (``WAIT_MSHR_RES``, ``WAIT_WBB_RES``, ``WAIT_RCL_FULL``
and the way of a free or pass) goes only to a waiter that can issue. It must
have response space at its source, no completion or maintenance slot may block
it (its line in flight or its set held), its set may not be held for another
entry's allocation, and a host write must be at the issue pointer. A woken waiter that loses this is parked again with the same
reason. We check it a cycle late, on a registered copy of the credit compare
(``hnq_cred_ok_q``) and only when the entry is not ready now, to keep it off
the issue select. The parking clears the outstanding waiter of its wake
module (``drop_part``), so the level wake-up picks the next waiter that can
issue, and the entry itself is woken again once it can issue. A woken way
waiter gives its way back through the pass instead, one per cycle and never in
a cycle in which a commit passes a way. It is a candidate from its first cycle
not ready, without the late check, and the candidates take turns by position
from the one after the last to give back (``hnq_give_ptr_q``). The pointer
moves down by one when an entry below it leaves the array, so a shift never
carries a waiter past it. No waiter then gives back twice while another stays
a candidate, however many are stuck at once. Any precedence for the oldest
candidate would let the two oldest waiters of a held set, each given its own
way straight back, take every turn from a third. The free and the pass prefer
the oldest candidate that can issue and fall back to the oldest candidate,
which gives the way straight back, so the pass goes round the waiters of the
set until one of them can issue. A pass is never dropped for want of an eligible waiter,
which keeps the argument below intact. The progress proof of the queue lets
one port stall at any cycle and checks that no woken resource waiter stays
woken and not ready for more than three cycles, that a way is given back or
passed in every cycle with a woken way waiter that is not ready, and that no
way waiter gives back twice while another is in that state.

An allocation whose partition has every way of the set held by MSHRs parks
with ``WAIT_WAY`` (code 7). Only the free of an MSHR in one of the
partition's ways can release such a way, or a write that changes the
partition's way mask. Every free pulses ``ev_ms_free`` with the set and way of
the freed entry on ``ev_ms_free_set`` and ``ev_ms_free_way``. The queue
registers, with the event, which partitions have that way in their masks, and
wakes the oldest of their waiters of that set, so a free in a way that belongs
to another partition costs the waiter no tag slot, and a free costs one tag
slot however many waiters the set has. The queue also keeps a copy
of ``cfg_way_mask`` and wakes every way waiter of a partition whose mask
differs from it, because a new mask can hold a way that no MSHR will free. A
mask write at or after the commit cycle is seen in this way, and one before it
was already in the commit decision. The lookup
shows the locks after the changes of the RAM-stage cycle, and the tag pipeline
sends the operation back with ``WAIT_NONE`` instead if an MSHR of the set was
freed in the two cycles after that. With the rule above for the commit cycle
itself, no free can fall between the lock seen and the parking.

The woken waiter records the freed way (``hnq_wkh_q`` and ``hnq_wkway_q``)
until it leaves. If it commits, or is sent back for any reason other than
``WAIT_WAY``, the way may still be free. A write allocates it without an MSHR,
and a read may hit after all. The queue then passes the way on: one cycle
later the oldest way waiter of the same set whose partition holds that way is
woken as if by a free, and it records the way in turn. A waiter sent back with
``WAIT_WAY`` again ends the pass, because that reason means every way of its
mask, the passed one included, is held by an MSHR, and the free of that MSHR
will start a new wake-up. That holds only while its mask still has the passed
way, so the pass goes on when the way is missing from the registered mask of
the waiter's partition or that mask changed in the last two cycles. For
example, a way-mask write that takes way 5 from partition 1 while its woken
waiter is in flight leaves way 5 free, and a waiter of partition 2 that owns
way 5 is then woken by the pass. The free and the pass of one cycle each wake a
different waiter. A wake-up is never lost this way. For every parked way
waiter and every way of its mask, either an MSHR holds the way and its free
will come, or a pass over the waiters of that way is in progress and goes on
until one of them takes the way with an MSHR or none is left. Each free
therefore ends at most one retry with ``WAIT_WAY`` again, and the hnq bench's
way_one test checks that count against the frees.

An own way can also be held by an older operation of the set that is still
in flight, which the lookup cannot show as an MSHR lock. The commit stage
keeps the set and way of the MSHRs taken by its last three commits, the ones
made after the lookup of the operation now in commit, and counts those ways as
locked too. For example, two reads of one set on a one-way partition issue
back to back. The first misses and takes an MSHR in the way, and the second
finds the way taken by that MSHR when it commits, so it parks on
``WAIT_WAY`` at once. An own way held in flight by anything else (a write that
allocates it, or a hit on the line in it) is released at that operation's
commit, so the allocation is retried with ``WAIT_NONE``. No event is needed
here. The holder passed through commit before the allocation did, so it has
left the pipeline by the time the queue applies the send-back, and the retry
finds the way free unless a later operation of the set holds it again. With
no other traffic in the set the first retry allocates.

Under a stream of hits to the line in a partition's last own way, every retry
would meet the way held again, so the queue bounds the retries with a set
hold of its own. The commit stage raises ``cmt_way_held`` with such a
``WAIT_NONE`` send-back (an own mask that is not empty, and not every own way
locked by an MSHR). The entry records the first one (``hnq_held_once_q``), and
every later one sets ``hnq_ah_want_q``, so the entry stops being ready. While
no set is held, the oldest asking entry that can issue takes the hold
(``hnq_ah_valid_q``, ``hnq_ah_set_q`` and the entry's ``hnq_ah_own_q``). From
the next cycle no other entry of that set is ready or can take a wake-up, an
admitted chunk of the set does not bypass, and the in-flight table keeps
maintenance steps of the set from issuing. Completions are not held, because
a write-back channel half must keep the bound of its write-back entry
reservation, and the recall answers behind it wait for it. The in-flight
table marks each slot it captures for a maintenance step (``xt_mnt_q``), and
only those slots are compared with the held set. The holder is ready once no
queue entry of the set is issued and no maintenance step of the set is in
flight (``hnq_ah_busy``), which is true by the time the operations issued
before the hold have committed. Its retry therefore has no queue entry or
step of its set ahead of it in the pipeline. A completion of the set may be,
and if it holds an own way of the holder, the holder is sent back
``WAIT_NONE`` with ``cmt_way_held`` once more and asks for the hold again. We
do not make the holder wait for completions as well, because a stream of
write-back channel messages to one set would then keep it waiting without
bound. The hold ends with the holder's next feedback, whatever it
says, or when the holder, ready and waiting for the set to drain, has lost its
response space or is blocked (the ``pos_lose`` test of woken waiters), so a
stalled port or a maintenance walk's hold on the set takes it away. An entry
that still asks takes it again later. The allocation hold checker tracks the
operations in flight from the issue and feedback ports alone and asserts one
holder at most, that no queue entry or maintenance step of the held set
issues but the holder, that the holder issues with no queue entry or step of
its set in flight, that ``cmt_way_held`` comes only for an operation that had
another operation of its set in flight when it issued, and the bound on those
send-backs of the interface specification (Send-back reasons) for each entry.
tag_pipe way_retry models the hold in its queue and checks that the
allocation under 40 hits goes back at most twice.
A partition with an empty way mask has nowhere to allocate and is sent back
with ``WAIT_NONE`` on every attempt.
An operation that needs a new recall while the recall record holds 16
recalls or the recall queue holds 8 is sent back with ``WAIT_RCL_FULL``
(code 8). The recall channel drives ``rcl_room`` high while neither is full,
and the queue registers it. Room is one resource for every partition, so the
recall-room wake-up keeps one woken waiter in total. While waiters that can
issue are parked and ``rcl_room`` is high, it wakes the oldest of them over all
partitions (the lowest position of the array), and wakes again once the woken
one has committed or been sent back. The queue checker asserts that waiters
parked with room never spend two cycles in a row without a wake-up in progress
or a woken waiter outstanding, and the ordering-queue progress proof states
the same property. The position in the array is the admission order, so the
wake-up order is by admission, not by the order of the ``WAIT_RCL_FULL``
feedback, and the bound of the interface specification (Send-back reasons)
is stated that way. Waking by feedback order would need a sequence number per
entry and a compare tree over it. The queue checker stamps every admission
and asserts that each wake-up goes to the oldest waiter that can issue, and
that the waiters issued for room ahead of a waiter never outnumber the count
that the bound allows it. Room comes back when the host takes a queued recall or a
recall answer commits, so the wake-up depends only on the host answering its
recalls.

Freed room must reach the waiters before operations that meet the full record
later, or a stream of new operations could take every slot ahead of a parked
one. The queue raises ``iss_rcl_wake`` with the issue of a woken recall-room
waiter, and the tag pipeline carries it to commit. The commit stage counts the
operations whose latest commit feedback was ``WAIT_RCL_FULL``
(``tp_rcl_wait_q``): a ``WAIT_RCL_FULL`` send-back adds one, and any feedback
of an operation that carries ``iss_rcl_wake`` takes one away. Every queue
entry leaves through commit feedback or reset, so the count is exact. The
directory decision sees room only while the count is zero or the operation
carries ``iss_rcl_wake``. Only the woken waiter can then take room, so it
always finds the room that woke it. The counter is registered with its zero
flag, which keeps the gate one AND on the registered ``rcl_room``. The tag
pipeline checker keeps its own record of the waiting entries, by queue index
from the commit feedback alone, and asserts that ``iss_rcl_wake`` marks exactly
their issues, that a recall is pushed only by such an issue or while no entry
waits, and that such an issue is never sent back ``WAIT_RCL_FULL``.

An entry sent back with ``WAIT_RECALL`` or ``WAIT_RCL_FULL`` that is not woken
in the same cycle moves into the recall-wait pool when the pool has room (16
entries, and a
quarter of the partition's ``cfg_hnq_quota``, at least one). ``hnq_occ`` does
not count pool entries, so the ingress admits the partition's other chunks in
their place. An entry stays in the pool until it leaves the queue, also after
it is woken. Moving it back into ``hnq_occ`` on its wake-up would raise the
occupancy without an admission, and the ingress counts its credit on the rule
that only an admission raises it (the ingress checker asserts this).

An atomic or host request that fetched its own halves parks ``WAIT_MSHR`` with
``cmt_fetch`` naming those halves, and the entry keeps them. When the MSHR it
waits on frees, ``ev_ms_free_err`` names the halves whose memory read failed.
The entry marks those of them that it fetched itself, one bit per half, and
every later issue of it carries the marks on ``iss_fetch_err`` with
``iss_valid``. The tag pipeline carries them to commit, where a marked atomic
commits as ERROR and a marked host request is granted from the line as it
stands, without another fetch (interface specification, Memory read errors).
The grant read gets ``dop_vic_vmask`` full in the halves that are not marked,
so only words of a failed half can be poisoned. Neither takes its planned
victim way, touches the PLRU or is forwarded as a replacement. The marks
leave the payload RAM's read path alone, because they come from the issue
register.

The mark of a host request holds only while its line stays where the repair
left it. The commit stage pulses ``rp_valid`` with ``rp_line`` whenever a
victim choice evicts a valid line or a dropping maintenance step removes one,
and the queue clears the marks of the host requests of that line a cycle
later. An entry picked before that still issues with its marks, so the commit
stage also keeps the last eight replaced lines and ignores the marks of a host
request whose line is among them. Eight is enough, because a request picked with
the old marks commits at most six cycles after the replacement. Per-line order keeps
every other operation of the line out of the pipeline while the request
waits, so nothing but such a replacement can change the line in the
meantime. Atomics keep their marks, and the queue tells host requests apart
by the operation code it captures at admission.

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
``lk_ms_full``        per half, the list of waiting reads of that half is full
``lk_ms_way_lock``    ways of the line's set that MSHRs hold
``lk_wb_hit``         the line is in the write-back buffer or its in-flight
                      table, so it is waiting for a B response
====================  ========================================================

From the next cycle until commit the tag pipeline applies ``ev_ms_fill``,
``ev_ms_free`` and ``ev_wb_done`` to those results. It also forwards its own
tag, mask and PLRU writes, its way choices and its write-back allocations to
younger operations of the same set, so a read of a line that an older
operation is evicting sees the line absent and in the write-back buffer.
Replacements and PLRU updates reach the earlier stages only once they have
committed. The mask-read stage cannot wait for that, because the commit
decision comes late in the same cycle, so it takes the PLRU update and any
replacement by the operation in commit as done. A wrong PLRU guess only moves
the younger operation's victim, and the commit stage registers the PLRU it
passes on from the real outcome. A wrong replacement guess matters when the
younger operation's line was in the replaced way, so that operation goes back
with ``WAIT_NONE`` (``depend_s3``, registered as ``tp_dep_fail_s4``). A
maintenance set step is left out, since it has already put that way aside for
a repeat. No other send-back of an operation ahead sends the younger one back.

The MSHR file's answer leaves out one change of the lookup cycle: the
allocation or merge requested by the commit stage in that same cycle. That
request is for another line, because only one operation of a line is between
issue and commit, and its way reaches the looked-up operation through the
pipeline's own way forwarding. Keeping ``ma_*`` out of the lookup keeps the
commit decision off the MSHR file's 128-entry reductions.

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
  a dirty victim, with its dirty sectors and byte strobes, or for a
  write-back channel half of an absent line (``wa_direct``), with the half's
  two sectors, all 64 strobes of the half, and its data and poison bits on
  ``wa_data`` and ``wa_poison``. The second kind has no victim read.
* ``rv_*``: take, keep or end a write-back entry reservation (write-back
  buffer, below), for every record of a write-back channel half and of a
  maintenance step that needs an entry or holds the reservation.
* ``dop_*``: the data-array operation, issued only when every bank it uses,
  victim reads included, has ``da_bank_ready`` in that cycle. Otherwise the
  operation is sent back with ``WAIT_NONE``.
* ``cm_rsp_*``: a write acknowledgement, or an error response. A read from an
  AXI port never gets one, because its data and errors come from the data array
  or the MSHR file, so an AXI port takes every ``cm_rsp`` as the acknowledgement
  of the write burst named in the low RID bits and uses all 128 RIDs of its reads
  as reorder slots.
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
again after ``ev_ms_free``, or commits as ERROR when the fetch of its half
failed. A missing line whose write-back has not had its B parks on
``WAIT_WB`` first. Its response credit returns with the send-back,
as for any operation sent back. The directory's recall decision goes ahead
of all of these, and an atomic counts as a write there.

A host request whose line is missing or not fully valid takes the same path.
It fetches every half that is not valid with one new MSHR and no waiting
read, goes back ``WAIT_MSHR`` on that MSHR with ``cmt_done`` low, and leaves
a send-back record in the commit stream. Neither kind of fetch counts as a
miss in the statistics. The grant is read on the retry, once the whole line
is valid.

Data array
----------

``da_bank_ready[b]`` is high when bank ``b`` can take an operation in this
cycle. The bank of a sector is ``{sector, way[0] ^ set[0]}``. Per bank, work
is done in the order presented, so every row sees commit order. Victim reads
of a commit (``dop_vic_*``) are placed in the bank queues ahead of the
operation's own access. Every read and atomic holds one of eight response
slots from commit until its response leaves, and every bank is closed while
all eight are held. A read returns its half on ``da_rsp_*`` with one poison
bit per 64-bit word. Only the sectors that ``dop_mask`` touches are read, and
the other sector of the half comes back as zero with its poison bits clear.

``dop_vmask`` gives the bytes valid before the access. A read checks every
word of its sectors that holds a valid byte. A write checks only the words in
which it leaves a valid byte unwritten. A sector write with such a word is a
read-modify-write, which merges the new bytes in the correct stage and writes
the words it changes three cycles after its issue. A sector write without one is a
plain write, done in its issue cycle. For example, a 4-byte write into a word
whose other four bytes are valid is a read-modify-write, while the same write
into a word with no other valid byte is a plain write.

A write from the host's write-back channel (``dop_src`` ``SRC_HCPL``) carries
the poison bits of its half in ``dop_cmp[15:8]`` (``OP_HPOISON_LO``), above the
host tag. Each bank queue entry keeps the four bits of its sector, and a
poisoned word is encoded as the poison codeword, by a plain write or in the
correct stage of a read-modify-write. The compare field of every other write
is ignored.

``mop_*`` carries MSHR work with a valid and ready handshake. A fill writes
the bytes whose ``mop_keep`` bit is clear and returns the merged half on
``mrs_*``, and a read returns the half. Results leave on ``mrs_*`` in arrival
order, once both sectors of the half are done. A poisoned fill word, or a kept word that
is uncorrectable, is written as the poison codeword and returned poisoned.
Victim data goes to the write-back buffer on ``vd_*`` one sector per cycle,
with a poison bit per word. A grant read (``dop_vic_idx`` top bit set) also
marks poisoned every word with a byte that ``dop_vic_vmask`` does not cover.
The commit stage passes a mask that is not full only for a grant after a
failed fetch, where it holds the line's valid bytes in the failed halves.
MSHR work is kept in arrival order in eight slots, and each bank is offered
its two oldest sectors, so a bank can take MSHR work in every cycle. The
oldest entry counts the cycles it has been waiting with a sector not yet
issued. Once it has waited ``FILL_WAIT`` (16) cycles, the banks of its
unissued sectors are closed to the commit stage until they take it. The count
starts again when the entry issues or leaves, and an empty table does not
count.

The poison codeword is the SECDED encoding of the data with its check bits
XORed with ``POISON_CHECK`` (``8'h7f``). Its syndrome has weight seven, which
is odd and matches no column of the code, so it decodes as uncorrectable. One
more flipped bit on top gives an even, nonzero syndrome, so a poisoned word
stays uncorrectable under any single further error. A weight-two pattern would
not do that, because a flip of one of its own two bits leaves a weight-one
syndrome, which decodes as a correctable check-bit error.

Every bank access that finds an ECC error is one event. The array counts the events of each cycle on ``err_corr_cnt`` and
``err_uncorr_cnt`` (up to eight) and logs one of them on ``err_*``, an
uncorrectable one first and the lowest bank first within a kind, so none is
dropped. The logged address is that of the first uncorrectable word of the
sector, or else of the first corrected one.

A read that writes nothing (a client read, a victim read or an MSHR read) and
corrects a word queues a scrub of its row, merged with a scrub of the same row
that is already waiting. The scrub is a read-modify-write that checks only the
words that were corrected and rewrites those that still hold an error. Each
bank holds four scrubs. Such a read, and an atomic, issue only while the bank
has room for the scrubs of itself and the two reads ahead of it in the bank
pipeline, and otherwise the waiting scrubs go first, so no scrub is ever
dropped. Scrubs also take the cycles in which the bank has no queue or MSHR
work. A scrub that has waited ``SCRUB_WAIT`` (64) cycles closes the bank to
the commit stage until it has issued.

A scrub reports only the uncorrectable words it finds, because the read that
queued it has logged the corrected ones. A word that has gone uncorrectable
between that read and the scrub is logged by the scrub and rewritten as the
poison codeword. Each scrub entry keeps the line of the latest read that
queued or joined it, which gives the logged address.

Bank pipeline
~~~~~~~~~~~~~

Each bank is a one-port RAM of four 72-bit words a row (one macro per word, so
a whole word is written without a read) behind its in-order queue. An entry
that finds the queue empty can issue in its arrival cycle. Cycles are counted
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

``dsy_data_bank`` holds the four RAMs, the port that the stages share and the
victim buffer, and connects one module per stage:

========================  ======================================================
Module                    Work
========================  ======================================================
``dsy_data_bank_queue``   in-order queue of commit-stage work, victim read first
``dsy_data_bank_issue``   choice of queue, MSHR or scrub work, row hazards,
                          codewords of a plain write
``dsy_data_bank_read``    issue and syndrome stage registers, syndromes
``dsy_data_bank_merge``   correct stage, forwarding, byte merge, write stage of
                          a read-modify-write
``dsy_atomic_stage``      atomic ALU stages and the atomic's write
``dsy_data_bank_scrub``   scrub queue
``dsy_data_bank_event``   ECC event of the correct stage
========================  ======================================================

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

``dsy_atomic_alu`` has an input register and three logic stages, each ending
in a register, so a result leaves four cycles after its operation enters
(``in_valid`` at the correct stage, ``out_valid`` at the atomic write). It
works on the low-aligned operand and merges the new value back into the lanes
of the old word. Floating-point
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
until it closes. A read whose lookup came before its half closed can still
join the half in the cycle after the close, and then reopens it. Its sectors
are pending again until the half closes once more, so a later write of the
half waits until the read has its data. ``ev_ms_free`` pulses when the entry is free, with the set
and way of the entry and the halves whose memory read failed
(``ev_ms_free_set``, ``ev_ms_free_way``, ``ev_ms_free_err``), all selected by
the one-hot retire register. On a memory read error the waiting reads get error responses and the
file issues a repair operation (``SRC_REPAIR``, the entry index in
``OP_RID``, the sectors to restore in ``OP_MASK[3:0]`` and those that go back
to partial in ``OP_MASK[7:4]``). A repair waits until every fetched half has
landed and names every failed half that no earlier repair of the entry named.
A read can add the fetch of the other half after that, and if that fetch fails
too, the half gets a repair of its own once the first has committed, because
the commit names only the entry. The entry frees once the repair of every
failed half has committed.

Read data go into a four-beat buffer and from there into the fill job
register, which takes one beat or one data-array read for a deferred answer
per cycle, the two taking turns when both wait. A fill reserves one of the 16
answer slots, where its merged half comes back on ``mrs_*`` and its readers
are walked. When every slot is taken, the beat is loaded anyway as a quiet
fill (``ld_quiet``, kept per half in ``half_quiet_q``). It is written to the
array like any fill, but its return ends the half's busy state and goes to no
slot, and its readers are answered later by a data-array read, as for a reader
without credit. A beat therefore never waits for the answer path, only for
room in the data array's MSHR table (``mop_ready``) and for at most one
deferred answer's read.

The R bound of the interface specification (Memory port) comes from this. The
slice lowers RREADY only while the beat buffer is full. The head of the data
array's MSHR table is issued within ``FILL_WAIT`` + 32 cycles, which the
table's checker asserts, and both its sectors are done two cycles after their
issue, so the table has a free slot again within 52 cycles. In the worst case
the job register waits that long with one job, takes one deferred answer,
waits again and then takes the beat, so a beat is taken within 106 cycles of
being offered. The specification gives 128. An error job does not use the
array and waits at most for the eight returns ahead of it.

The write-back buffer receives victim data, offers complete entries on
``wr_*`` (never a line whose earlier write still waits for its B), gives W
data on request (``wd_rd_*``, data the next cycle), frees an entry's data when
the scheduler reports ``wd_done``, and keeps the line in its in-flight table
until ``b_*``. It pulses ``ev_wb_done`` only at the B of the line's last
write, the tail of the line's chain with no new write of the line allocated
in that cycle, so an operation that saw the line's write-back hit keeps
waiting while a second write of the line is chained behind the first (two
host halves of one absent line, for example). A host half (``wa_direct``)
arrives with its data, so its entry is complete at once. Its 512 data bits
and 8 poison bits go into one of ``WBB_HOST_SLOTS`` (2) host slots beside the
sector RAMs, because the sector RAMs' write ports belong to the victim data,
which cannot be held back. The W read of such an entry takes the beat from
its slot, and the slot frees with the entry's ``wd_done``.
``wb_host_avail`` is high when partition 0 has room for the head half of the
write-back channel and a host slot is free, counting the allocation of the
cycle.

The buffer also keeps the two reservations of the interface specification
(Write-back entry reservations): ``rsv_host_q`` for the head half of the
write-back channel, and ``rsv_mnt_q`` with ``rsv_mnt_part_q`` for one
maintenance step, with ``rsv_host_first_q`` telling which is older. The
commit stage drives them in the commit cycle on ``rv_host_hold`` and
``rv_host_end`` (a half sent back ``WAIT_WBB_RES``, or a half that commits or
is sent back for a reason other than ``WAIT_NONE`` and ``WAIT_WBB_RES``) and
on ``rv_mnt_hold``, ``rv_mnt_part`` and ``rv_mnt_end`` (the same for the
step). A ``WAIT_NONE`` record leaves a reservation as it is, because the
kept entry would otherwise go back to the partition's traffic at every
retry. The buffer keeps registered counts of busy entries and table slots,
and works out for every partition whether it has room for one, two or three
more writes, in its quota and in the whole buffer, with and without the
allocation of the cycle. The three outputs then pick from these by the number
of reservations ahead of their user:

======================  ======================================================
Output                  Room beyond
======================  ======================================================
``wb_part_avail[p]``    every reservation in partition p and in the buffer,
                        for operations and steps without a reservation, and
                        for the queue's wake-ups
``wb_host_avail``       the step's reservation if it is older than the half's
                        or the half has none, and a free host slot
``wb_mnt_avail[p]``     the half's reservation if it is older, for the step
                        that holds the maintenance reservation
======================  ======================================================

Like ``wa_valid``, the reservation strobes arrive late in the cycle and only
select among results worked out ahead, so the outputs of the next cycle
already count a reservation taken in this one. The buffer also tells the
maintenance engine on ``wb_rsv_room`` that the entry of the step's
reservation is free (``wb_free_valid`` and ``wb_mnt_avail`` of the reserved
partition), or that this partition's quota is now zero, so the step must be
issued again to be charged to partition 0. It is a level worked out every
cycle from the registered counts, so room made by a W beat or a B of any
partition raises it, also when the step's own partition holds no write. The commit stage tells the
step that holds the reservation by its set, which it keeps in
``tp_rsv_set_q``. Steps of one walk in flight never share a set, because a
line walk covers at most NUM_SETS consecutive lines and a set walk takes
each set once, and the reservation ends at the owner's last record, so the
compare cannot name another step.

We keep two host slots, the same as partition 0's reset write-back quota. A
half of an absent line holds its slot until its W data leave, and a second
half of a line waits there for the B of the first, so each absent line holds
a slot for about one memory write round trip (design review record, R4-4).
The slots then pass about two lines per round trip (about 1.3 bytes per cycle
at 200 cycles), against 64 bytes per cycle on the channel. Each further slot
adds 520 bits of storage and a W-data select input and adds one line per round trip
only while partition 0's write-back quota is raised with it. Reaching the
channel rate would take about 100 slots, so the lever is the per-half write
chain of row R4-4 and not the slot count.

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
use, which is any of STATE, GPEND or RCL set), ``dir_rcl`` (recall
outstanding), ``dir_gpend`` (grant not yet acknowledged, or pending) and
``dir_bad`` (parity error). Every directory write up to and
including the one of that cycle is already applied, so the commit stage
decides on the set as its older operations left it, and a directory victim
chosen at commit is never a way that an older operation has just taken. Beside
the set, ``dir_line_rcl`` and ``dir_line_rcl_shared`` say whether the line has
a recall outstanding in the recall record, and of which kind. The commit stage
registers these with the rest of its stage register.

The recall record (``u_rcl``) holds one slot per outstanding recall, at most
``RCL_SLOTS`` (16), with its line and kind, in flops. A slot is taken by
``rcl_push`` and freed when the last record of a RecallAck or RecallAckData
of its line commits, which ``u_wb`` reports because it knows the message at
the head of its buffer. The queue of recalls not yet taken by the host
(``RCL_DEPTH``, 8) sits in front of the recall channel, and ``rcl_room`` is low
when either is full. The record compares its slots with the line in the
compare stage and registers the result, and an answer that commits in either
of the next two cycles takes its slot out again. A recall pushed in those two
cycles is not seen by the lookup. It does not need to be, because every push
writes the line's directory entry with the RCL bit, which the directory
forwards to the operation. The record is what keeps one recall per line after
a parity error, because the commit stage can see that the line of a lost entry
still has its recall outstanding and rebuild the entry instead of recalling
again.

A directory eviction also stores the tag of the request that sent it
(``rcl_for_tag``, from the request's line, whose set is the victim's) with a
valid bit in the slot. The same lookup then gives two more results. For the
line of a recall answer, ``dir_line_rcl_for`` and ``dir_line_rcl_for_tag`` name
the request, and the commit of the answer's last record writes the victim's
entry as that request's pending entry (GPEND, STATE 0) where it would
otherwise clear it. For the line of a host request, ``dir_line_victim_wait``
says that the request's victim is still out, and the request is sent back with
WAIT_RECALL without taking an entry. The second compare is against the stored
tag and the slot's set bits, in the compare stage beside the first, so both
results are registered like ``dir_line_rcl``. The request was sent back at
its eviction and goes through the queue before it issues again, so its push
is always in the record by its next compare. We kept the request's identity
in the record rather than in the directory because the victim's entry must
keep the victim's tag until the answer, and the record is also safe from a
parity error. The cost is 16 x 31 flops and 16 41-bit compares.

In the commit cycle the commit stage drives at most one directory write
(``dw_*``, written in that cycle), one recall (``rcl_push``, taken only with
``rcl_room``), one grant (``gnt_push``) or evict acknowledgement
(``eack_push``), the recall-done event (``ev_rcl_done_*``) and a directory
parity event (``derr_*``, source DIR of the error log). A recall or a parity
drop happens on a send-back, a grant and a completion's directory change on a
commit, and a host request's pending entry on the send-back that starts its
fetch (``tp_fire`` with ``tp_act_hfetch``). ``dir_rr_ptr`` is the round-robin pointer for directory victims, and
it moves on every directory eviction.

Directory entries are ``DE_W`` (36) bits:

========  =====  ===============================================
Bits      Field  Meaning
========  =====  ===============================================
29:0      TAG    line address bits 40:11
31:30     STATE  0 none, 1 shared, 2 exclusive
32        GPEND  latest grant not yet acknowledged, or pending
33        RCL    recall outstanding
34        RCL_S  the outstanding recall is RecallToShared
35        PAR    even parity over bits 34:0
========  =====  ===============================================

An all-zero entry is free. GPEND holds back both a recall of the line and a
new host request for it, so it always belongs to the only unacknowledged
grant. GPEND with STATE 0 and RCL clear is a pending entry, which a host
request takes when it starts the fetch of a line that has no entry. We use
GPEND for it because it already keeps an entry out of the victim choice and
out of the free vector, so the pending entry needs no new bit and no new
search. The request's own retries tell it apart from a real unacknowledged
grant by its STATE 0 (``dh_pend`` in ``dsy_tag_host``), and nothing else can
meet it there: a GPU chunk sees a line not held, and a write-back channel
message leaves it alone. At the fetch ``dsy_tag_host`` writes the entry with
STATE 0 where a grant would write shared or exclusive, so the write path is
the grant's with one 2-bit select (``hreq_fetch``) more. For error injection, the simulation model of way
``w`` is ``u_hod.u_dir.g_way[w].u_ram.mem[set]`` under the slice instance,
with the layout above. Flipping any one bit makes the entry a parity error.

Host requests come from ``u_req`` as source ``SRC_HREQ`` of the ingress, one
holding register, partition 0, at most ``HREQ_MAX`` (8) between loading and
commit. The host tag travels in ``OP_CMP[7:0]``. Their response credit is the
number of free grant buffers (``GNT_SLOTS``, 4) less the reservations of
issued requests. A request whose line is not fully valid commits the fetch
(``ma_valid`` with ``ma_rd_valid`` low, both halves that need bytes) and is
sent back with ``WAIT_MSHR`` naming the new MSHR, so it issues again once the
fill is in the array. That send-back also writes the request's pending
directory entry when its line has none. If the fetch failed, it is granted on that issue without
another fetch. The grant reads the line through the same path, but only the
bytes the line holds are checked for ECC, because the rest of the way may
never have been written, and the array poisons every word with a byte
outside them. A granting commit reads the whole line through the
victim-read path: ``dop_vic_idx`` has its top bit set and names the grant
buffer, the four sectors return on ``vd_*`` with the same top bit, and the
write-back buffer ignores them. Each grant buffer keeps the 16 poison bits
of its line beside the data, and they leave on ``ho_gnt_poison`` with their
beat.

Write-back channel messages issue on the completion class, which ``dsy_hod``
shares with the MSHR repairs. The source that raised ``aux_valid`` first
keeps it until the queue takes it, because the queue captures the line before
it takes the operation. One operation is in flight at a time. Its fields are
``OP_AOP[2:0]`` (the message code), ``OP_CMP[7:0]`` (the host tag),
``OP_HALF`` and, for a data message, ``OP_MASK`` all ones, the half in
``OP_DATA`` and the half's ``ho_wb_poison`` bits in ``OP_CMP[15:8]``
(zero for other messages). When the commit stage sends it back, ``dsy_hod``
waits for the named event itself (``ev_wb_done`` of the line, ``ev_ms_free``
of the MSHR, or ``wb_host_avail``) before offering it again.

A half parked for its write-back entry is offered one cycle before its room
shows on ``wb_host_avail``, because its reservation bound leaves no cycle to
spare. The buffer raises ``wb_host_next`` for the half that holds the
reservation when next cycle's frees give it room: an entry frees in the cycle
after the scheduler reads the entry's last W beat (``wd_rd_*``), and a table
slot in the cycle after the B handshake at the memory port. Next cycle's
allocation is left out, because every other user counts the half's
reservation, and the flag stays low while a maintenance step holds a
reservation, which could be ahead of the half. Should the flag still be wrong,
for example after a quota write, the half is only sent back WBB_RES once more.

With room in cycle f, the in-flight table captures the half in f-1, and the
half issues at f+2 and is recorded at f+6. The capture blocks the line's queue
entries only from the next cycle, so an operation of the line that the queue
picked in f-1 or earlier still goes first, and per-line order keeps the half
out of the pipeline until that operation's record. The in-flight table counts
the line busy until the cycle after the queue has taken the operation's
feedback. In the worst case that operation issues at f and is recorded at
f+4, and the half is eligible at f+6, issues at f+8 and is recorded at f+12,
the bound of the interface specification (Write-back entry reservations).

================  =====  ========  ==============================================
Signal            Width  Dir       Meaning
================  =====  ========  ==============================================
wb_host_next      1      to hod    ``wb_host_avail`` will rise in the next cycle
                                   for the half that holds the reservation
b_next_valid      1      to wbb    B handshake at the memory port
b_next_id         8      to wbb    its ID, of which the table slot bits are used
================  =====  ========  ==============================================

A data half whose line is present is written into the array like a write. A
half whose line is absent never allocates: the commit stage drops the victim
planned for it (no tag, PLRU or replacement forwarding) and hands the half to
the write-back buffer with ``wa_direct``, under partition 0's quota. We send
it there, and not into a way, because a way of partition 0 can be held by an
MSHR for as long as a client holds its response channel, and the write-back
channel buffer and every recall answer behind it would wait for that client.
The buffer chains the write behind any earlier write of the line, so the half
needs no WAIT_WB either. Later operations of the line find it in the
buffer's lookup (``lk_wb_hit``) and wait for its B before they fetch, as for
an eviction, and per-line order keeps them out of the pipeline until the half
has committed. Two cases still wait on an MSHR: a half of a present line whose
sectors have a fill pending, and a half of an absent line that an MSHR holds
after a tag parity error.

The slice's ``init_done`` is the tag pipeline's walk and the directory walk
together. The tag walk steps through every set and way, one a cycle
(NUM_SETS x NUM_WAYS cycles), and the directory walk clears one set of every
way per cycle (2,048 cycles), so ``init_done`` rises after the longer of the
two.

Commit stream
-------------

The tag pipeline exposes its serialization order on internal ``cs_*``
signals, which the testbench observes through a bound monitor. The signals
and their meaning are listed in the interface specification.

Error injection points
----------------------

Tests inject data and tag errors by changing the contents of the RAM
simulation models, never through a switch in the design. Every RAM wrapper in
``rtl/common`` keeps its contents in an array ``mem`` indexed by row, with bit
0 of a row in bit 0 of the array word. A row that is changed takes effect at
its next read, because the wrappers register read data. The paths below are
relative to the ``dsy_l2_slice`` instance and hold for the simulation build
(without ``DSY_ASAP7_MACROS``). Inject only after ``init_done``, because the
reset walk clears the tag and mask RAMs.

Data array
~~~~~~~~~~

Each of the eight banks holds four one-port RAMs, one per 64-bit word of a
32-byte sector, so a word is written without a read of its neighbours:

.. code-block:: text

   u_data_array.gen_bank[B].u_bank.gen_word[W].u_ram.mem[ROW]

A byte address maps to a bank, word and row through its set, the way it is
cached in (found by matching the tag field in the tag RAM rows of the set), its half (bit 6), its sector (bits 6:5) and its word (bits 4:3):

======  ======================================  =====================
Field   Value                                   Width at 1 MiB
======  ======================================  =====================
B       ``{sector, way[0] ^ set[0]}``           3
W       address bits 4:3                        2
ROW     ``{set, way[WAY_W-1:1]}``               12 (``BANK_ROW_W``)
======  ======================================  =====================

So half ``h`` of a line occupies banks ``{2h, x}`` and ``{2h+1, x}``, with
``x = way[0] ^ set[0]``. Every row is a 72-bit Hsiao SECDED codeword:

=======  ===========================================================
Bits     Contents
=======  ===========================================================
63:0     data, byte 0 of the word in bits 7:0
71:64    check bits, ``dsy_secded_enc`` of the data
=======  ===========================================================

One flipped bit in 71:0 is a correctable error and two are uncorrectable. The
array checks a word only where at least one byte is valid in the tag and
mask state, so an error in a word that was never written is not seen. A
poison codeword has its check bits XORed with ``POISON_CHECK``.

For example, at 1 MiB and 16 ways, byte address ``0x45628`` has set
``0x0ac`` (address bits 15:7), sector 1 and word 1. Cached in way 5,
it is in bank ``{01, 1 ^ 0} = 3`` and row ``{0x0ac, 3'b010} = 0x562``, so
bit 3 of that data word is bit 3 of
``u_data_array.gen_bank[3].u_bank.gen_word[1].u_ram.mem['h562]``.

Tag RAM
~~~~~~~

The tag RAM is one 1R1W RAM per way, indexed by set:

.. code-block:: text

   u_tag_pipe.g_way[WAY].u_tag_ram.mem[SET]

===============================  =========================================
Bits (``TE_*`` in the tag pipe)  Contents
===============================  =========================================
``TAG_W-1:0``                    tag, line address bits above the set
``TAG_W+2:TAG_W``                owner partition
``TE_STATE_LO+7:TE_STATE_LO``    two bits per sector, sector 0 lowest
                                 (0 invalid, 1 valid, 2 partial, 3 illegal)
``TE_DIRTY_LO+3:TE_DIRTY_LO``    dirty bit per sector
``TE_PAR_MAIN``                  even parity over tag, owner and states
``TE_PAR_DIRTY``                 even parity over the dirty bits
===============================  =========================================

At 1 MiB and 16 ways ``TAG_W`` is 32, ``TE_STATE_LO`` is 35, ``TE_DIRTY_LO``
is 43, ``TE_PAR_MAIN`` is 47 and ``TE_PAR_DIRTY`` is 48. Flipping any one bit
of a valid entry is a parity error, and so is the illegal sector state. A way
in error is treated as invalid, and the error is logged as uncorrectable when
its dirty bits may have been set (see the error log in the register
specification).

Mask RAM
~~~~~~~~

The byte-valid masks of partial sectors are in one 1R1W RAM of 128-bit rows
per way, indexed by set. The ways are grouped by four, so way ``WAY`` is
``g_way[WAY % 4]`` of group ``WAY / 4``:

.. code-block:: text

   u_tag_pipe.g_mask_group[WAY / 4].u_mask_group.g_way[WAY % 4].u_mask_ram.mem[SET]

Bit ``32*s + b`` is byte ``b`` of sector ``s``. The mask RAM has no parity,
so a changed mask is not an error but changes which bytes the line holds. It
is useful to make a read of a partial sector see bytes with injected errors.
Maintenance engine
------------------

``dsy_maint`` turns a command from the registers, or a way-mask write that
removes ways, into a walk of steps. Each step is one operation on the
maintenance class of the ordering queue, and the tag pipeline carries it out
at commit like any other operation.

The registers pass on the raw command write (``mnt_cmd_wr``,
``mnt_cmd_data``) and every accepted PART_WAYS write (``mnt_ways_wr``,
``mnt_ways_part``, ``mnt_ways_data``) in the APB access cycle, while
``cfg_way_mask`` still holds the old mask. A write that would leave partition
0 with no way or no write-back entry is found in the setup phase from
``apb_pwdata`` and kept in ``reg_slverr_q``, which gives PSLVERR and blocks
the write in the access phase, so the engine sees no strobe for it. The engine decides whether a
command is accepted and returns the status words that the registers read.

Step operations
~~~~~~~~~~~~~~~

``mnt_valid`` and ``mnt_op`` follow the valid and ready rule, and the
operation stays stable until ``mnt_ready``, because the queue takes the line
when it captures the step and the rest of the operation when it issues it. A
step has ``OPC_MAINT`` and ``SRC_MAINT``, and the following fields:

==================  ===================================================
Field               Meaning
==================  ===================================================
``OP_LINE``         the line of a line step, or the set of a set step
                    with a zero tag
``OP_PART``         partition of a partition filter
``MNT_WAYS``        ways a set step may act on (``OP_MASK`` bits 15:0),
                    less those already handled in this set pass
``MNT_SET``         set step
``MNT_PART``        only lines whose owner is ``OP_PART``
``MNT_RANGE``       only lines from ``MNT_LO`` to ``MNT_HI`` (in
                    ``OP_DATA``), for a set walk over a range
``MNT_DROP``        invalidate after the write-back
==================  ===================================================

A set step names no line of its own, so the queue's per-line order does not
protect it. The tag pipeline therefore forwards a second way vector next to
the exclusion vector: the ways whose tag entry an older operation in flight
may rewrite (``twr_s4``). A read that is sure to hit at the mask stage (all
its sectors valid, none pending) rewrites nothing and is left out, so a set
step is not held up by a hot read line. In the compare stage every way is
checked against the step's filters (way mask, owner, range, and dirty unless
it drops). In the mask stage the ways that may be rewritten, and those that an
MSHR holds, are treated as unknown. The step acts on the lowest known way
that needs work and reports ``mnt_more`` if another such way or any unknown
way is left. With no known way to act on and some unknown, it goes back with
``WAIT_NONE``, or with ``WAIT_WAY`` when every unknown way is one that an MSHR
holds and none is in ``twr_s4``. The ``WAIT_WAY`` choice uses the same
freed-since-lookup flag as an allocation: if an MSHR of the set was freed
between the lookup and commit, the step goes back ``WAIT_NONE`` instead, because
the free it would wait for has already happened.

A line step uses the ordinary line lookup. An MSHR on the line sends it back
with ``WAIT_MSHR``.

At commit a step that acts writes back the line's dirty sectors through the
victim path: a write-back entry and victim reads placed in the bank queues
with ``dop_kind`` ``DOP_NONE``, so a later access to the way cannot reach the
bank before the old data is read out. It then clears the dirty bits, and for
a drop the sector states.
A dropping step is forwarded as a replacement of its way, so a younger
access to the line in flight sees it absent and, if it was dirty, in the
write-back buffer. A step that cleans a line without dropping it is forwarded
as a write-back of its way (``mnt_wb``), so a younger access in flight that
misses on the line sees a write-back hit and waits for its B before it
fetches, as it would after the buffer lookup. Every maintenance commit drives ``mnt_more``, ``mnt_wb``
and ``mnt_drop`` with ``cmt_valid``. It also drives ``mnt_ways``, the ways the
step settled: the way it acted on and every known way of ``MNT_WAYS`` that
needed no work.

The write-back entry is charged to the partition that owns the line, unless
that partition's write-back quota is zero, in which case it goes to partition
0. The write-back buffer registers a zero flag per partition
(``wb_part_zero``) from ``cfg_wb_quota``, and the commit stage picks the
partition with it ahead of the ``wb_part_avail`` check, so ``wa_part`` names
the charged partition and the memory port schedules the write as that
partition's. The flag lags the register by one cycle, as ``wb_part_avail``
does. A step whose set matches the maintenance reservation is checked against
``wb_mnt_avail`` instead, and a step sent back ``WAIT_WBB_RES`` takes the
reservation when no step holds it, or moves it to the partition of this
record when it already holds it. The holder's reservation ends at its commit
or at a ``WAIT_WAY`` or ``WAIT_MSHR`` send-back, and ``WAIT_NONE`` leaves it
in place. A step's ``WAIT_WBB_RES`` record carries the way it acted on in
``cmt_mshr``, which no other maintenance record uses.

Walk and completion
~~~~~~~~~~~~~~~~~~~

The engine keeps four step slots. Steps issue in order and the pipeline
commits them in order, so a FIFO of slot numbers matches each ``cmt_valid``
of the maintenance class to its slot. Feedback is registered and applied
together with ``ev_ms_free`` of the same cycle, as the ordering queue does:

================================  ============================================
Feedback                          Slot becomes
================================  ============================================
done, no ``mnt_more``             free, one more line or set finished
done with ``mnt_more``            ready, the same set is issued again
sent back ``WAIT_MSHR``           waiting for ``ev_ms_free`` of ``cmt_mshr``,
                                  or ready if that event came in the same
                                  cycle
sent back ``WAIT_WAY``            waiting for ``ev_ms_free`` with
                                  ``ev_ms_free_set`` equal to the slot's set,
                                  or ready if that event came in the same
                                  cycle
sent back ``WAIT_NONE`` by a set  waiting for the set hold, if this is the
step                              second such send-back and the slot does not
                                  hold its set (below)
sent back ``WAIT_WBB_RES`` and    waiting for ``wb_rsv_room``, then for the set
holding the reservation           hold unless it still holds its set (below)
sent back for any other reason    ready
================================  ============================================

The engine follows the reservation from the same feedback as the commit
stage keeps it: the first slot sent back ``WAIT_WBB_RES`` while no slot holds
it takes it, and it ends at that slot's commit or at its ``WAIT_WAY`` or
``WAIT_MSHR`` send-back. The slot (``mn_rsv_slot_q``) is not issued while
``mn_room_wait_q`` is set. The engine also keeps the way of the record that
gave or moved the reservation (``mn_rsv_way_q``), and the holder of a set walk
is issued with ``MNT_WAYS`` cut down to that way. Its commit adds the way to
the handled ones but is never taken as the last of the set, so the slot is
issued again with the rest of its ways. Without this, a way freed by an MSHR or
dirtied by a write-back channel half under the hold would be the lowest with
work and move the reservation again. Because the buffer clears ``wb_rsv_room`` only when
the kept entry is taken, the end of the wait is never missed.

Each slot also keeps the ways of its set that are handled. A commit with
``mnt_more`` adds ``mnt_ways`` to them, the slot's repeats send ``MNT_WAYS``
without them, and the mask clears when the slot takes a new set. Unknown ways
are never added, so a way that an MSHR holds is still visited after its fill.
Without the mask, a request that misses and is sent back after its own fill,
such as a host request or an atomic, can meet an invalidating step that drops
each fill and then repeats on the set, and neither would finish.

Ready slots issue before a new line or set, and they take turns, starting
from the slot after the last one issued again. The slot that holds the
reservation is the exception: once it is ready it goes first and leaves the
turn where it was, because it is ready only with its entry kept and its set
held. The walk is over when every line
or set has been handed out and every slot is free. The engine then adds
``slot_busy`` of the write-back buffer (every in-flight table slot waiting for
a B, whatever caused it) to the slots that its own steps filled, and it
reports done once a B has come back for each. A B with an error on a watched
slot sets the command's ERROR. Because a table slot is reused only after its
B, a watched bit can never stand for a later write-back.

Way-mask walks are kept per partition as a set of removed ways and run one
at a time, lowest partition first. A flag records whether the last walk that
started was a way-mask walk. When a way-mask walk and a command both wait in
the idle phase, the flag picks the other kind, so a command never waits for
more than the way-mask walk that was running when it was written.

Set hold
~~~~~~~~

Each slot counts the ``WAIT_NONE`` send-backs of its set step while it does
not hold its set. At the second one the slot goes to a waiting state instead
of ready. While no set is held, the slot that holds the write-back entry
reservation takes the hold if it waits for it, and otherwise the lowest
waiting slot: the engine raises ``mnt_hold_valid`` with ``mnt_hold_set`` (its
set, registered) and the slot becomes ready. The reservation holder asks for
the hold when ``wb_rsv_room`` rises, whether it is a set step or a line step,
so it is never issued with its entry kept and its set's traffic in flight.
The hold drops in the cycle after the owner's final commit, and the next
owner can take it one cycle later, so the ordering queue sees it low for at
least one cycle between two holds. The count clears when the slot takes a
new set.

The owner also gives the hold up when it is sent back ``WAIT_WAY``,
``WAIT_MSHR`` (only a line step can be) or ``WAIT_WBB_RES``, in the same way
as after its final commit. None of these waits ends sooner for the set being
held, and a stalled client can keep an MSHR allocated indefinitely, so
holding the set there would stop its traffic for as long as that client
stalls. The reservation holder is the exception at ``WAIT_WBB_RES``. It was
issued under the hold with its entry kept, so that send-back means that the
line it acted on belongs to another partition, which has no entry, and it
keeps the hold while it waits, so that no line of the set changes owner
meanwhile.

The count stops at two and is not cleared by a give-up. A slot that wakes
from ``WAIT_WAY`` with the count at two goes back to waiting for the hold
instead of ready, so it takes the hold before it issues again. After a
``WAIT_WBB_RES`` that did not give it the reservation, the slot is ready and
issues without the hold, and its next ``WAIT_NONE`` send-back sends it
straight back to waiting for the hold. ``WAIT_WAY`` send-backs never count.

The ordering queue keeps the hold in its completion table, the small table
that already blocks queue entries of a completion's or a step's line. A hold
takes one of the eight entries, is never issued, and is freed in the cycle
``mnt_hold_valid`` is low. Its capture uses the same compare as any other
capture, with the tag bits left out, so every queue entry of the set gets the
entry's block bit and the admission compare blocks new chunks of the set and
the bypass alike. The issue path has no new logic. Captures go in this order:
completion, hold, step, and a step is not captured while a hold waits for
capture, so the owner's next step always follows its hold. A step becomes
eligible only while no queue entry that carries the hold's block bit is
between issue and commit, so it meets none of the set's traffic in the
pipeline. The completion table's dependence compare skips the hold, so no
completion or step waits for it.

================  =====  ========  ==============================================
Signal            Width  Dir       Meaning
================  =====  ========  ==============================================
mnt_hold_valid    1      to queue  a set is held
mnt_hold_set      SET_W  to queue  the held set, stable while ``mnt_hold_valid``
================  =====  ========  ==============================================

