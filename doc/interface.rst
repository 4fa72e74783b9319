Dursey-L2 slice interface specification
=======================================

The slice is a memory-side cache for one address range of GPU memory. Every
agent that reaches the range goes through it: eight client ports from the GPU
network, a copy-engine port, a host I/O port and the host's coherent cache. The
slice decides the order of all accesses to a line and is the only writer of
the memory behind it. It runs on one clock (``clk``, 333 MHz in the ASAP7
build) with one active-low asynchronous reset (``rst_n``) whose release is
synchronized inside the block.

This document specifies what is seen at the ports and registers, fully enough
to verify the slice from. The internal contract between units is in the
microarchitecture document.

Parameters
----------

All sizes are parameters of ``dsy_l2_slice``, and the default build takes the
Default column.

================  ========  ===========  ================================================
Parameter         Default   Supported    Notes
================  ========  ===========  ================================================
CAPACITY_KIB      1024      128 to 1024  a power of two, sets = capacity / (128 B x ways)
NUM_WAYS          16        8, 16
NUM_PORTS         8         4 to 8       client ports, plus the copy engine and host I/O
NUM_MSHRS         128       32 to 128    two 64-byte memory reads each
NUM_PARTS         8         1 to 8       partitions 0 to NUM_PARTS-1
================  ========  ===========  ================================================

Fixed sizes: 48-bit byte addresses, 128-byte lines of four 32-byte sectors,
a 128-entry ordering queue, 16 write-back entries and 32 write-back lines
awaiting their B response, up to 128 outstanding requests per client port.

Addresses
---------

A line is addressed by byte-address bits 47:7, a half line by bit 6 and a
sector by bits 6:5. Every request is cut into chunks that stay inside one
64-byte half line. A chunk is the unit of ordering and of the commit stream.

Reset and initialization
------------------------

Reset is one domain. The memory controller and the host agent belong to it and
must be reset together with the slice: a read beat or a host line from before
the reset would otherwise be taken for new state. Resetting the slice alone
while the memory still owes it a response is not allowed.

While ``rst_n`` is low no port is ready, and no output valid is high. After
``rst_n`` rises the slice clears its tag, byte-mask and replacement state by
walking every set and way, one entry per cycle, and clears the 2,048 directory
sets at the same time, one set per cycle. The walk takes the larger of NUM_SETS
x NUM_WAYS and 2,048 cycles, plus at most 16 (8,192 cycles at the default build
and 2,048 at 128 KiB with 8 ways), and every port that takes requests stays not
ready until it is done, the host ownership channels included. The first request
may be taken in the first cycle in which a ready rises. The APB slave is the
exception, so that configuration can be written during the walk. Its PREADY
rises at the third rising clock edge after ``rst_n``, and a transfer started before that waits
(register specification, Access rules). Reset discards the cache contents, all
dirty data, the directory and everything in flight, so the host agent must drop
every copy it holds when it is reset with the slice. Configuration registers
return to their reset values.

Ordering and visibility
-----------------------

The slice serializes every chunk at one point, the commit stage of the tag
pipeline. The commit order is the serialization order of the slice:

* Every read returns, for each byte in its mask, the value of the last write
  to that byte before the read in the commit order, or the memory contents if
  there is none.
* A write is visible from its commit, and its acknowledgement (a client write
  response, or an AXI B) is sent only after it has committed. A client that
  has seen the acknowledgement of a write can rely on every later read of the
  slice returning it. This is how clients build release semantics, and the
  memory-order field has no other effect at the slice.
* Chunks of the same line leave in arrival order: two chunks of one line from
  one source commit in the order that source's port passed them on. A client
  port passes requests on in the order it accepted them, and an AXI port its
  reads in AR order and its writes in AW order (see the table below).

Where requests meet on one address or resource the outcome is as follows.
The first table covers traffic against traffic.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Same line from two sources (client ports, copy engine, host I/O)
     - Order free: the ingress arbiter decides. Each chunk is atomic, so a read
       sees either all or none of the bytes of a concurrent write chunk.
   * - Same line from one port
     - Arrival order. An AXI port keeps this among its reads and among its
       writes, but its reads and writes take turns into the slice, so a read
       and a write of one line are in either order (AXI does not order AR
       against AW).
   * - Sources of one partition at the ingress
     - They share the partition's ordering-queue quota and are admitted in
       turn. A partition at its quota never holds back another partition
       (Client ports).
   * - Host I/O writes to different lines
     - Arrival order (AW order, then address order within a burst), whether
       they hit or miss. A host write that must wait holds back every younger
       host write.
   * - Host I/O reads, and reads against writes on an AXI port
     - Order free across lines (AXI does not order them).
   * - Atomics to one word from any sources
     - Applied one at a time in commit order, each returning the value that
       the one before it left (Atomic operations).
   * - A read behind a pending fill of its sectors
     - The read joins the miss and returns the filled data, merged with every
       byte written before the fill was requested. A miss holds up to four
       reads of each half, and a further read of that half is sent back (MSHR)
       until the miss ends.
   * - A write behind a pending fill of its sectors
     - The write waits until the fill is complete and every read waiting for
       it has its data, then commits.
   * - A write or miss to a line whose write-back is outstanding
     - Waits until memory has acknowledged the write-back (B), then
       allocates. A write-back channel half of an absent line is the
       exception, because it allocates nothing and its memory write is
       chained behind the earlier one (Host ownership channels).
   * - Two write-backs of one line
     - The second is sent only after the B of the first.
   * - Copy-engine and host I/O reads of one burst
     - Returned in AXI order per ID.
   * - Client responses
     - Any order, named by client ID and tag.
   * - A host request and a GPU chunk of one line
     - Order free: the ingress arbiter decides, as for two ports.
   * - A write-back channel message and a chunk of one line
     - Order free. The message is never held behind the chunk's wait for a
       recall.
   * - A recall and an evict of one line that cross
     - The host answers the recall with RecallAck, and the evict's data are
       written first (Directory and recalls).
   * - Host requests to one directory set
     - Each takes its own entry, or waits for a directory eviction (Directory
       and recalls).

Traffic also meets maintenance, configuration writes, reset and errors:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - A maintenance step and a chunk of one line
     - Ordered like two chunks of one line, so the order is free. A write
       after the step makes the line dirty again, and an access after a
       dropping step allocates it again (Maintenance).
   * - A maintenance step and a line the host holds
     - The step acts on the slice's copy only and sends no recall (Lines held
       by the host).
   * - A command written while a command or a way-mask walk runs
     - Refused with REJECT while a command is BUSY. Behind a way-mask walk it
       is accepted, and the walks take turns (Way-mask changes).
   * - A ``PART_WAYS`` write and traffic of the partition
     - Allocations decided from the next cycle use the new mask. The
       partition's lines in the removed ways stay, fills in flight to them
       included, until the way-mask walk cleans and drops them. A walk that
       is running keeps its ways (Way-mask changes).
   * - A ``PART_QUOTA`` write and traffic of the partition
     - A quota lowered below the count held stops new allocations until the
       count falls below it. Nothing held is taken away.
   * - A ``PART_WEIGHT`` write and traffic
     - The schedulers use the new weight within nine cycles (register
       specification, Partition configuration).
   * - A ``PART_CTRL`` write and requests of the partition
     - The partition is checked when its port accepts a request or burst (the
       first beat, AW or AR). Requests accepted before the write complete as
       usual, and later ones get ERR or SLVERR.
   * - A reset and traffic
     - Everything in flight is discarded and gets no response. No port but the
       APB slave takes a transfer until the reset walk is done (Reset and
       initialization).
   * - A stored data word that changes (an injected or real fault) and traffic
       to it
     - The next access that checks the word finds the error. A write of all
       eight bytes before that replaces the word unseen. A correctable word
       that a read finds is rewritten by that read's scrub, unless a write has
       replaced it first (register specification, Error log).
   * - A tag entry or directory entry that changes, and traffic to its set
     - The next lookup of the set finds a bad tag entry, and its way is then
       treated as invalid. A bad directory entry is dropped when a chunk or
       host request of its set first meets it, and never by a write-back
       channel message (Directory and recalls).
   * - A memory read error and the reads that share its fetch
     - Every read in the miss gets ERR. A read that commits after the REPAIR
       record misses again and fetches anew (Memory read errors).
   * - Error events of one cycle, with or without an ``ERR_CTRL`` clear
     - Every event is counted and one is logged by priority. A clear in the
       same cycle wins, and those events are not counted (register
       specification, Error log).
   * - An interrupt event and a write of 1 to its ``IRQ_STATUS`` bit
     - The bit stays set.
   * - Counted events and a ``STAT_CTRL`` clear in one cycle
     - The clear wins, and those events are not counted.

Waiting behind other operations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The slice gives no end-to-end latency figure, because a chunk's wait depends
on how fast memory and the clients take the traffic ahead of it. What it does
bound is which operations a chunk can wait for.

Behind its own line, an admitted chunk waits only for the operations of that
line admitted before it. The ordering queue issues the operations of a line
one at a time in admission order, and none while another of the line is
between issue and commit, so no chunk or host request of the line admitted
after the chunk is recorded in the commit stream before the chunk commits. The
chunk's wait behind its line therefore ends with the commit record of the last
chunk or host request of the line admitted ahead of it, and it never grows
with traffic that arrives later. The order proof of the ordering queue and its
checker assert the rule behind this, that a queue issue is the oldest entry of
its line not yet done (formal proofs document). Write-back channel messages
and maintenance steps are not admitted and can go ahead of it, as the table
above and Maintenance allow. For example, a copy-engine read of a line that
every client port keeps sending atomics to waits for the atomics admitted
before it and commits before every atomic admitted after it.

Behind its partition, a chunk can wait much longer. A chunk is admitted only
while its partition holds fewer ordering-queue entries than its queue quota,
and an operation sent back MSHR_RES or WBB_RES is woken only after the waiters
of its partition admitted before it (Send-back reasons) and, for a write-back
entry, after the reservations of host halves and maintenance steps (Write-back
entry reservations). When software lowers a partition's quotas below what the
partition already holds, the partition's new chunks queue behind every
operation it holds, and these drain at the rate of the lowered quota. For
example, in the small build partition 0 holds 123 entries, most of them
misses, when its queue quota is lowered to 28 and its MSHR quota to 2. A
copy-engine read that arrives next is admitted only once about 95 of those
entries have left, and then waits behind the MSHR_RES waiters admitted before
it. Each miss holds its MSHR for a memory round trip of about 230 cycles, so
the read reaches its MSHR about 9,000 cycles after its AR. On the way, the
other sources of the partition take turns with its port at admission. Nothing
else of the partition passes it, except a write chunk that its port may cut
between two of its read chunks and a miss that reaches commit ahead of a woken
MSHR_RES or WBB_RES waiter (Send-back reasons).

Client ports
------------

Each client port has a request channel and a response channel. Port ``i``
uses slice ``i`` of every ``cp_*`` bus (for example ``cp_req_addr[48*i +: 48]``).

Request channel
~~~~~~~~~~~~~~~

=================  =====  ======  ==========================================================
Signal             Width  Dir     Meaning
=================  =====  ======  ==========================================================
cp_req_valid       1      in      a request beat is offered
cp_req_ready       8      out     one ready bit per partition
cp_req_opcode      4      in      READ (0), WRITE (1), ATOMIC (2)
cp_req_size        1      in      0: 32 bytes, 1: 64 bytes
cp_req_addr        48     in      byte address, aligned to the size
cp_req_mask        64     in      byte mask (see below)
cp_req_data        256    in      write data, or atomic operands
cp_req_last        1      in      last beat of the request
cp_req_part        3      in      partition
cp_req_scope       1      in      gpu (0) or sys (1)
cp_req_order       2      in      memory order, returned with the response
cp_req_cid         8      in      client ID, returned with the response
cp_req_tag         8      in      client tag, returned with the response
cp_req_aop         4      in      atomic operation
cp_req_atype       3      in      atomic operand type
=================  =====  ======  ==========================================================

A beat transfers in a cycle where ``cp_req_valid`` and
``cp_req_ready[cp_req_part]`` are both high. Ready is one bit per partition, so
a partition that has used its ordering-queue quota never blocks another
partition on the same port. The client may offer a beat without looking at
ready, and must hold it until it transfers. A port keeps its ready bits low
while 128 of its requests are unanswered, except for the second beat of a
write.

* A read is one beat with ``cp_req_last`` high. Its mask is relative to the
  aligned address: a 32-byte read uses bits 31:0 (bits 63:32 must be zero), a
  64-byte read all 64 bits. Only the masked bytes are read, so a read of
  bytes that are not cached fetches only what is missing.
* A 32-byte write is one beat. A 64-byte write is two beats, the lower 32 bytes
  first, with ``cp_req_last`` on the second. Each beat's mask is
  ``cp_req_mask[31:0]`` over its 32 data bytes. Only data, mask and last are
  taken from the second beat. It transfers on the ready bit of the first
  beat's partition, so the client must keep ``cp_req_part`` unchanged for it,
  or the beat is never taken.
* An atomic is one beat. The address is aligned to the operand size (2 bytes
  for F16 and BF16, 4 for I32 and F32, 8 for I64). The operand is in
  ``cp_req_data[63:0]`` low-aligned, and a compare-swap's compare value in
  ``cp_req_data[127:64]``. Bits above the operand size, in the operand and in
  the compare value, are ignored. Size and mask are ignored.

Atomic operations are ADD (0), SMIN (1), SMAX (2), UMIN (3), UMAX (4), AND (5),
OR (6), XOR (7), XCHG (8) and CAS (9) on I32 (0) and I64 (1), and FADD (10),
FMIN (11) and FMAX (12) on F32 (2), F16 (3) and BF16 (4). Their results are
given under Atomic operations below.

A request is malformed when its opcode is not one of the three, its size or
alignment is wrong, a read mask is zero or sets bits beyond its size, its
partition is NUM_PARTS or above or not enabled, or an atomic names an
operation and type that do not go together. A malformed request is accepted,
answered with ERR by the port, counted in the error log, and changes no state.
A malformed 64-byte write still transfers both beats, and its one ERR beat
follows the second.

Atomic operations
~~~~~~~~~~~~~~~~~

An atomic reads the addressed word, computes the new value from the old value
and the operand, writes it, and returns the old value in ``cp_rsp_data``
low-aligned, with the bits above the operand size zero. The old value is the
value of the word in the serialization order at the atomic's commit, so a
number of atomics to one word from any ports behave as if applied one at a
time in commit order.

==========  ==================================================================
Operation   New value
==========  ==================================================================
ADD         old + operand, wrapping at the operand size
SMIN/SMAX   signed minimum or maximum of old and operand
UMIN/UMAX   unsigned minimum or maximum of old and operand
AND/OR/XOR  bitwise
XCHG        operand
CAS         operand if old equals the compare value, otherwise old (the word
            is written back unchanged and the atomic still counts as a write)
FADD        IEEE 754 addition of old and operand, rounded to nearest even
FMIN/FMAX   IEEE 754 minimumNumber or maximumNumber of old and operand
==========  ==================================================================

Floating-point atomics follow IEEE 754 for binary32 (F32) and binary16 (F16),
and the same rules for bfloat16 (BF16, 8 exponent and 7 fraction bits).
Subnormal inputs and results are kept and never flushed. A result too large
for the format is an infinity of the right sign. Any NaN result is the
canonical quiet NaN of the format, positive with only the top fraction bit
set (0x7FC00000, 0x7E00 and 0x7FC0). A sum that is exactly zero is +0 when
the operands have opposite signs (1.0 plus -1.0, or +0 plus -0) and keeps
their sign when they have the same sign (-0 plus -0 is -0).
FMIN and FMAX treat a NaN operand as missing: with one NaN they return the
other operand unchanged, and with two NaNs the canonical NaN. They order -0
below +0. Exception flags are not kept.

There are no fp8 atomics. Type codes 5 to 7, a floating-point operation on
I32 or I64, an integer operation on a floating-point type, and an operation
code above 12 make the request malformed.

An atomic that misses allocates its line and fetches the half it needs, then
executes when the fill is in the array. An atomic to a line whose fill is in
flight waits for that fill. An atomic that reads an uncorrectable word writes
the poison codeword, returns POISON and changes nothing else. An atomic whose
own fetch fails is answered with ERR, as described under Memory read errors.

Response channel
~~~~~~~~~~~~~~~~

=================  =====  ======  ==========================================================
Signal             Width  Dir     Meaning
=================  =====  ======  ==========================================================
cp_rsp_valid       1      out     a response beat is offered
cp_rsp_ready       1      in      the client takes it
cp_rsp_data        256    out     read data, or the atomic's old value in bits 63:0
cp_rsp_status      2      out     OK (0), ERR (1), POISON (2)
cp_rsp_poison      4      out     poisoned 64-bit words of this beat
cp_rsp_last        1      out     last beat of the response
cp_rsp_opcode      4      out     opcode of the request
cp_rsp_cid         8      out     client ID of the request
cp_rsp_tag         8      out     client tag of the request
cp_rsp_order       2      out     memory order of the request
=================  =====  ======  ==========================================================

A read gets one beat per 32 bytes (the lower half first), a write one beat with
zero data, an atomic one beat, and every error one beat. The beats of one
response are consecutive. The status is given per beat: a beat with any
``cp_rsp_poison`` bit set is POISON, so the two beats of a 64-byte read can
differ. POISON and ``cp_rsp_poison`` cover every poisoned word of the beat,
masked or not. An atomic whose old word is poisoned sets bit 0. Responses of
different requests may come in any order. The valid stays high and the beat stable until
``cp_rsp_ready``. A port whose client holds ``cp_rsp_ready`` low stops its own
traffic, because an operation issues only with response space reserved for it
at its port. It can also keep an MSHR from being freed, as described next.

Response acceptance
~~~~~~~~~~~~~~~~~~~

Every client must take its responses within a bounded time that does not
depend on the acceptance or completion of any request, at this slice or at any
other agent. We call the bound T_RSP. From the cycle in which a port accepts a
request until it delivers that request's last response beat, the client may
hold ``cp_rsp_ready`` low in at most T_RSP cycles in which a beat is offered.
A client that takes no response until one of its own requests has been
accepted or answered breaks the rule, however large T_RSP is. T_RSP belongs to
the system around the slice. The slice works with any value, but the bounds
below grow with it.

A read that waits in an MSHR and finds no response space at its port is
answered later from the data array, once the port has room. Nothing may write
its sectors before then, so the MSHR is freed only when every read waiting on
it has been answered. A port that holds its responses therefore also holds
the MSHRs with its reads, and every operation that waits for one of them:

* a write-back channel half (DirtyEvict or RecallAckData) of a line with a
  fill pending on its half, or of an absent line that an MSHR holds after a
  tag parity error (see Host ownership channels),
* a write to a half with a fill pending,
* a maintenance set step sent back WAY (see Held sets),
* an allocation sent back WAY.

The slice bounds these waits by T_RSP. An MSHR is freed at most
T_RSP + 512 + A cycles after the later of two cycles: the one in which the read
data of its last fetch arrive, and the commit of the last read that joins it.
Data arrive at the R handshake on the memory port. A is the number of reads
waiting in the MSHR file in that cycle, at most 8 x NUM_MSHRS (1,024 at the
default build), because the file answers its waiting reads one per cycle on
one path that every port shares. The 512 cycles cover up to 256 response beats
of the 128 requests that a port can hold ahead of the answer, and the answer's
own read of the data array.

For example, every client is always ready, so T_RSP is zero, and eight ports
each read the same 128 absent lines, four reads to each half. The 128 MSHRs
hold 1,024 reads, and memory returns the 256 fetches back to back in 256
cycles. The answers take at least 1,024 cycles, so the MSHR answered last is
freed at least 768 cycles after its data arrived. When those data arrive,
about 256 reads have been answered and about 768 still wait, and A covers
them.

The bound runs from the R handshake. The slice takes a read beat at most 128
cycles after memory offers it, whatever the answers behind it and whatever the
clients do (see Memory port). Counted from the cycle in which memory raises
RVALID for the last fetch, the MSHR is therefore freed within T_RSP + 640 + A
cycles, unless a read joins it later, in which case the bound runs from that
read's commit as above.

A write-back channel half that waits for the MSHR is offered again as soon as
it is freed and issues ahead of queue operations, so it commits within the
same bound. A set hold does not delay it, because completions pass both the
allocation hold and the maintenance hold (see Send-back reasons and Held
sets). A half of an absent line may then still wait for a write-back entry
(see Write-back entry reservations). The other three kinds are issued again
after the free under their own send-back rules.

The write-back channel is in order and shared by every partition, so a held
response channel is a dependency between partitions. For example, partition
2's client holds its response channel while an MSHR holds its gpu-scope read
of line X, which the host holds dirty. The host evicts X, and the first half of
the DirtyEvict waits for that MSHR. Partition 1 then reads line Y at sys scope,
and Y is held exclusive by the host. The slice recalls Y, the host's
RecallAckData of Y queues behind the DirtyEvict, and the read of Y is answered
only once partition 2's client takes its responses. If that client holds its
channel for 20,000 cycles, partition 1's read waits about as long, while
partition 1's gpu-scope reads of other lines are not delayed.

We keep this dependency and state the rule, as interconnects do, rather than
copy every waiting answer out of the data array. The copy would need room for
every read that can wait in an MSHR, four for each half of 128 MSHRs, only to
serve clients that do not take their responses. A client that never takes
them stops the write-back channel, and with it the recalls of every partition,
so the rule is needed for progress and not only for latency.

Copy-engine and host I/O ports
------------------------------

Both are AXI4 slaves with 256-bit data, 8-bit IDs and a 4-bit AxUSER carrying
``{scope, partition[2:0]}``. Signals follow the AXI4 names with the prefixes
``ce_`` and ``hio_``. There are no lock, cache, protection, QoS, region, WUSER,
BUSER or RUSER signals. The table gives the copy-engine names, and the host
I/O port has the same signals with ``hio_`` in place of ``ce_``.

==========  =====  ===  ==============================
Signal      Width  Dir  Meaning
==========  =====  ===  ==============================
ce_awvalid  1      in   write address valid
ce_awready  1      out  write address ready
ce_awid     8      in   write burst ID
ce_awaddr   48     in   byte address of the first beat
ce_awlen    8      in   beats less one
ce_awsize   3      in   beat size, 5 supported
ce_awburst  2      in   burst type, INCR (1) supported
ce_awuser   4      in   ``{scope, partition[2:0]}``
ce_wvalid   1      in   write data valid
ce_wready   1      out  write data ready
ce_wdata    256    in   write data
ce_wstrb    32     in   byte strobes
ce_wlast    1      in   last beat of the burst
ce_bvalid   1      out  write response valid
ce_bready   1      in   write response ready
ce_bid      8      out  ID of the burst
ce_bresp    2      out  OKAY (0) or SLVERR (2)
ce_arvalid  1      in   read address valid
ce_arready  1      out  read address ready
ce_arid     8      in   read burst ID
ce_araddr   48     in   byte address of the first beat
ce_arlen    8      in   beats less one
ce_arsize   3      in   beat size, 5 supported
ce_arburst  2      in   burst type, INCR (1) supported
ce_aruser   4      in   ``{scope, partition[2:0]}``
ce_rvalid   1      out  read data valid
ce_rready   1      in   read data ready
ce_rid      8      out  ID of the burst
ce_rdata    256    out  read data
ce_rresp    2      out  OKAY (0) or SLVERR (2)
ce_rlast    1      out  last beat of the burst
==========  =====  ===  ==============================

Supported bursts are INCR with full-width beats (AxSIZE = 5), a start address
aligned to 32 bytes, AxLEN up to 255, and no 4 KiB crossing. Every other burst
(FIXED, WRAP, another size, an unaligned start, a 4 KiB crossing, a partition
that is NUM_PARTS or above or disabled) gets SLVERR and changes no state: a
write still takes all its W beats and returns one B with SLVERR, and a read
returns AxLEN+1 beats with SLVERR.

A burst is cut into chunks at 64-byte boundaries. Write strobes become the
chunk's byte mask, and a chunk with no strobe set is dropped. The B of a write
burst is sent only after every chunk of the burst has committed. A port keeps
up to 16 write bursts between AW and the offer of their B, so up to 17 between
AW and the B handshake while BREADY is low. B responses are returned in AXI order per ID (this release returns all B
responses of a port in AW order). Read data are returned in AXI order per ID
(this release returns all reads of a port in AR order), with RRESP SLVERR on a
beat whose data is poisoned or whose memory read failed. Reorder space is
allocated when a chunk is cut and held until its data are delivered, so a
master that stops taking R data stops only that port. Each port has reorder
space for 128 chunks (8 KiB), which covers a 256-cycle miss round trip at the
port's 32 bytes per cycle.

Masters follow the response rule of the client ports (see Response
acceptance) on R and B. From a burst's AR or AW handshake until its last R
beat or its B, the master may hold RREADY or BREADY low in at most T_RSP cycles
in which a beat is offered, and must never wait for the acceptance or
completion of a request first. Nothing outside an AXI port waits for its
master, because its reads are answered into its own reorder space and never
keep an MSHR. A master that breaks the rule stops only its own port, but that
port carries the traffic of every partition that uses it.

The host I/O port makes its writes visible in arrival order: every write chunk
takes a sequence number when it is admitted and commits only in sequence.

Memory port
-----------

The memory port is an AXI4 master with 512-bit data, 8-bit IDs and an 8-bit
WUSER and RUSER. It has no AWUSER, ARUSER, lock, cache, protection, QoS or
region signals.

=========  =====  ===  =============================================================
Signal     Width  Dir  Meaning
=========  =====  ===  =============================================================
m_awvalid  1      out  write address valid
m_awready  1      in   write address ready
m_awid     8      out  slot of the write in the table of writes awaiting B (0 to 31)
m_awaddr   48     out  byte address, aligned to 64 bytes
m_awlen    8      out  0 for a half line, 1 for a whole line
m_awsize   3      out  always 6 (64 bytes)
m_awburst  2      out  always INCR (1)
m_wvalid   1      out  write data valid
m_wready   1      in   write data ready
m_wdata    512    out  write data
m_wstrb    64     out  byte strobes
m_wuser    8      out  poison bit per 64-bit word
m_wlast    1      out  last beat of the write
m_bvalid   1      in   write response valid
m_bready   1      out  write response ready
m_bid      8      in   ID of the write
m_bresp    2      in   OKAY (0), or an error
m_arvalid  1      out  read address valid
m_arready  1      in   read address ready
m_arid     8      out  ``{MSHR index, half}``, zero-extended
m_araddr   48     out  byte address of the half line
m_arlen    8      out  always 0
m_arsize   3      out  always 6 (64 bytes)
m_arburst  2      out  always INCR (1)
m_rvalid   1      in   read data valid
m_rready   1      out  read data ready
m_rid      8      in   ID of the read
m_rdata    512    in   read data
m_rresp    2      in   OKAY (0), or an error
m_ruser    8      in   poison bit per 64-bit word
m_rlast    1      in   not used, because every read is one beat
=========  =====  ===  =============================================================

* Reads are single 64-byte beats (ARLEN 0, ARSIZE 6, INCR) of a half line, with
  ARID = {MSHR index, half}. Up to 2 x NUM_MSHRS reads are in flight.
* The slice takes R at one beat per cycle and does not wait for the answers
  to the reads behind a fill. It holds R back only while the data array is
  slow to take fills, because client accesses to the same data banks go
  first for a while, or while it reads back from the array an answer that
  had to wait, which it does at most once between two beats. Neither depends
  on the number of waiting reads or on the clients. While RVALID is high,
  RREADY is low in at most 128 consecutive cycles.
* Writes are one beat for a half line or two beats for a whole line, with
  WSTRB covering only the bytes to write and AWID naming the slot of the
  write-back in the table of writes awaiting their B. The slice never has two
  writes of one line outstanding.
* WUSER and RUSER carry one poison bit per 64-bit word. The memory must store
  it with the data and return it, so that a word that was uncorrectable in the
  cache stays poisoned in memory. A word written in part keeps its stored
  poison bit unless WUSER sets it, and a word written whole takes WUSER. A
  poisoned word read from memory is written into the cache as poison and
  returned poisoned.
* R and B may return in any order across IDs. RRESP other than OKAY answers the
  waiting reads with an error, and BRESP other than OKAY is logged with its
  address.

Host ownership channels
-----------------------

The host caches lines of the range and the slice keeps a directory of the
lines it holds. The slice is the coherence point: a GPU access that conflicts
with a host copy recalls it first, and every host request is serialized with
GPU traffic by line. The protocol rules, which both sides must follow, are in
the host ownership protocol specification. This section gives what is seen at
the ports and in the commit stream.

There are four channels. Each is in order, and there is no order between
channels. Every transfer is a beat in a cycle where valid and ready are both
high. A sender holds valid and the beat stable until it transfers, and may
raise valid without looking at ready.

==============  =====  ====  =========================================================
Signal          Width  Dir   Meaning
==============  =====  ====  =========================================================
ho_req_valid    1      in    a request is offered
ho_req_ready    1      out   the slice takes it
ho_req_op       1      in    ReadShared (0), ReadUnique (1)
ho_req_addr     48     in    line address; bits 6:0 are ignored
ho_req_txn      8      in    host transaction tag, returned with the grant
ho_wb_valid     1      in    a write-back channel beat is offered
ho_wb_ready     1      out   the slice takes it
ho_wb_op        3      in    CleanEvict (0), DirtyEvict (1), RecallAck (2),
                             RecallAckData (3), GrantAck (4)
ho_wb_addr      48     in    line address; bits 6:0 are ignored
ho_wb_txn       8      in    host transaction tag, returned with EvictAck
ho_wb_data      512    in    one half line, bytes 0 to 63 of the half
ho_wb_poison    8      in    poisoned 64-bit words of ``ho_wb_data``, read on
                             DirtyEvict and RecallAckData only
ho_wb_last      1      in    last beat of the message
ho_rcl_valid    1      out   a recall is offered
ho_rcl_ready    1      in    the host takes it
ho_rcl_op       1      out   RecallToInvalid (0), RecallToShared (1)
ho_rcl_addr     48     out   line address, bits 6:0 zero
ho_gnt_valid    1      out   a grant channel beat is offered
ho_gnt_ready    1      in    the host takes it
ho_gnt_op       2      out   GrantShared (0), GrantExclusive (1), EvictAck (2)
ho_gnt_addr     48     out   line address, bits 6:0 zero
ho_gnt_txn      8      out   tag of the request (grants) or of the evict (EvictAck)
ho_gnt_data     512    out   one half line of a grant, zero on EvictAck
ho_gnt_poison   8      out   poisoned 64-bit words of ``ho_gnt_data``, zero on
                             EvictAck
ho_gnt_last     1      out   last beat of the message
==============  =====  ====  =========================================================

Messages and beats
~~~~~~~~~~~~~~~~~~

A request is one beat. DirtyEvict and RecallAckData are two beats, the lower
half of the line (bytes 0 to 63) first, with ``ho_wb_last`` on the second.
Op, address and tag must be the same on both beats, and the slice takes them
from the first. CleanEvict, RecallAck and GrantAck are one beat with
``ho_wb_last`` high, and their data are ignored. A recall is one beat.
GrantShared and GrantExclusive are two beats, lower half first, with
``ho_gnt_last`` on the second. The two beats of a grant follow each other with
no other message between them. EvictAck is one beat with ``ho_gnt_last`` high.

ReadShared is answered with GrantShared and ReadUnique with GrantExclusive.
The tag of a GrantAck should be that of the grant it acknowledges. The slice
does not check it.

The host must take recalls and grant channel beats whatever it has pending,
and must answer every recall as the protocol specification says, without
waiting for a grant. The slice never makes the acceptance of a recall answer
or of an evict depend on a request.

Serialization and the commit stream
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Host requests and write-back channel messages are serialized at the commit
stage like GPU chunks, and the commit stream shows them:

=====================  ============  ========  ===========================================
Message                ``cs_opc``    Records   Outcome and fields
=====================  ============  ========  ===========================================
ReadShared             HOST_RS (3)   one       HOST (6) when granted
ReadUnique             HOST_RU (4)   one       HOST (6) when granted
DirtyEvict             COMPL (5)     two       WRITE (2), ``cs_half`` 0 then 1, ``cs_mask``
                                               all ones, ``cs_data`` the half
RecallAckData          COMPL (5)     two       as DirtyEvict
CleanEvict, RecallAck  COMPL (5)     one       HOST (6), ``cs_mask`` and ``cs_data`` zero
GrantAck               COMPL (5)     one       HOST (6), ``cs_mask`` and ``cs_data`` zero
=====================  ============  ========  ===========================================

A host request has ``cs_src`` NUM_PORTS+2, ``cs_part`` 0 and ``cs_half`` 0.
A write-back channel message has ``cs_src`` 14 and ``cs_part`` 0. COMPL
records commit in the order in which the write-back channel delivered their
messages, so a reference model pairs them with the messages it sent. Both
kinds may be sent back (``cs_sb_valid``) any number of times before they
commit.

* A grant carries the values of the whole line at its HOST record. Grant
  channel messages leave in the order of their commits, and EvictAck of an
  evict is sent after its last record.
* A DirtyEvict or RecallAckData is a full-line write of two halves, each
  visible from its WRITE record. The directory changes at the second record.
* A recall is decided at a send-back record with reason WAIT_RECALL (2) of
  the operation that needs it, and recalls are offered on the recall channel
  in the order of those records. A recall is outstanding until the COMPL
  record of its RecallAck, or the second record of its RecallAckData. The
  slice keeps at most 16 recalls outstanding, of which at most 8 are not yet
  taken by the host. When either limit is reached, or while another operation
  waits for room, an operation that needs a new recall is sent back with
  reason WAIT_RCL_FULL (8) and waits for room (see Send-back reasons).

Host requests are charged to partition 0: they take its ordering-queue quota
and are scheduled under its ingress weight, and a line they bring in is
allocated in partition 0's ways under its MSHR and write-back quotas.
Completions never allocate a way. A data half of a line that is absent takes
partition 0's write-back quota (below), which software cannot take away
completely (see Partitions). At most 8 host
requests are in the ordering queue at a time. ``ho_req_ready`` is high when
the slice can take a request in that cycle. Grant data are held in 4 line
buffers, reserved when a request issues into the tag pipeline, so a request
issues only with buffer space for its grant, and a host that stops taking
grants stops only its own requests.

A request whose line is absent or not fully valid in the cache first brings
it in. The missing halves are fetched, merged under the byte masks, and the
request is then granted from the array. A fetch that fails is not repeated,
and the words it could not fill are poisoned in the grant (see Poisoned
words). The request is sent back until the fill is in the array, so its HOST
record follows every write serialized before it. A request never waits for
the host except on its own line's recall or for a directory entry, below.

Write-back channel messages are completions. They go into a buffer of 4
messages that never waits for a request, and ``ho_wb_ready`` is high while it
has room (one entry per message, both beats). They issue ahead of queue
operations, one at a time and in channel order.

Each half of a DirtyEvict or RecallAckData goes where its line is at the
half's own WRITE record:

* If the line is in the cache, the half is written into it like a full-half
  GPU write, and the line becomes dirty there.
* If the line is absent, the half is written to memory and nothing is
  allocated. It becomes one write of that half on the memory port (one beat,
  WSTRB all ones over the half's 64 bytes, WUSER the half's ``ho_wb_poison``
  bits), through the write-back buffer like an eviction. It takes a
  write-back entry of partition 0's quota and one of two host slots of the
  buffer, and waits for them while none is free.

The two halves of one message can take different paths. For example, half 0
is written into the cached line, an eviction then removes that line, and
half 1 goes to memory. A half written to memory is visible from its WRITE
record like any other write. Every operation that commits after that record
and needs the line from memory (a read, atomic or host request that misses,
or a write that allocates) waits until the write has its B response, and may
be sent back with reason WAIT_WB (3) meanwhile, so its fetch returns the
host's data or a later write's. Writes of one line reach the memory port in
the order of their records, and each waits for the B of the one before
(Memory port). EvictAck is sent after the last record and does not wait for
that B, and the directory, the recall record and the recall answer change at
the records exactly as for a half written into the cache. The write-back
buffer of a maintenance command's Done rule includes these writes.

A data half waits only for a fill in flight to its own half of a cached line,
for a write-back entry and host slot when its line is absent, and for an MSHR
of an absent line that lost its tag to a parity error. The entry and slot
free once the write's W data have entered the memory port's W queue, which
depends on no client port and not on the host. A half that finds no entry or slot free
reserves the next ones, so partition 0's own evictions and the maintenance
write-backs charged to it cannot keep taking them (see Write-back entry
reservations). The fill waits depend on an MSHR, which is freed only once its reads are
answered, so a client port that holds its response channel can hold a data
half back in those two cases, within the bound given under Client ports
(Response acceptance).

Poisoned words
~~~~~~~~~~~~~~

Poison travels with the data, one bit per 64-bit word, as it does on WUSER
and RUSER of the memory port. Bit i of ``ho_wb_poison`` or ``ho_gnt_poison``
covers bytes 8i to 8i+7 of its beat.

A DirtyEvict or RecallAckData word whose poison bit is set is stored as the
poison codeword, and its data bytes are dropped. From then on it behaves like
an uncorrectable word of the cache: a GPU read of it answers POISON on a
client port and SLVERR on an AXI port, a write-back of the line to memory
sets its WUSER bit, and a later grant sets its ``ho_gnt_poison`` bit. Each of
these reads logs an uncorrectable DATA event, as for any uncorrectable word.
A half of an absent line goes to memory instead, with the WUSER bit of each
poisoned word set and that word's data undefined. The memory returns the bit
on RUSER, so a later fetch brings the word in as poison and the reads above
see the same outcomes. A read answered from that fill logs nothing, because it
reads no bank, and a later read of the word from the array logs the DATA
event. The write-back itself logs nothing. A GPU write of all eight bytes of
the word stores good data again, and a partial write leaves the word
poisoned. The commit stream does not show poison. Its WRITE records carry the bytes as they
were sent, so a reference model takes the poison from the message, whose
records follow in channel order.

A grant sets the poison bit of a word in two cases:

* The grant's read of the line finds the word uncorrectable or holding the
  poison codeword. The grant is sent as usual, and the read logs one
  uncorrectable DATA event for every sector in which it finds such a word.
* The request's own fetch of the word's half failed (see Memory read errors),
  and the word has a byte that is not valid in the cache at the request's HOST
  record. A word of a half whose fetch returned OKAY, or that was not fetched,
  never gets poison this way. These words log nothing more, because the failed
  fetch was logged from source MEMRD.

The data of a poisoned grant word are undefined. The host is expected to keep
the poison with its copy and to return it on ``ho_wb_poison`` when it writes
the line back, unless it has written the whole word since.

For example, a ReadUnique finds its line with bytes 0 to 11 valid from an
earlier GPU write and every other byte invalid. Both halves are fetched, the
fetch of half 1 returns, and the fetch of half 0 fails. The repair puts
sector 0 back to partial, and the request is then granted. Word 0 is good,
word 1 has four invalid bytes, and words 2 to 7 have no valid byte, so
``ho_gnt_poison`` is ``8'hfe`` on the first beat and ``8'h00`` on the second.

Directory and recalls
~~~~~~~~~~~~~~~~~~~~~

The directory has 16,384 entries in 2,048 sets of 8 ways, indexed by line
address bits 10:0 (byte address bits 17:7). An entry records the line, shared
or exclusive, whether its latest grant is still unacknowledged, and whether a
recall is outstanding. An entry can also be pending, held for a host request
that is bringing its line in (below). The directory is not inclusive of the
cache, and the cache is not inclusive of it.

A GPU chunk of any source (client, copy-engine or host I/O port) looks at the
directory as follows:

=================================  ===================================================
Chunk and line state               Outcome
=================================  ===================================================
Any chunk, recall outstanding      Waits for the recall to finish
sys-scope read, host exclusive     RecallToShared, waits, then reads
write or atomic, host shared or    RecallToInvalid, waits, then writes
exclusive
gpu-scope read, host exclusive     Served from the slice's copy at once
Read of a line held shared         Served at once
Line not held                      Served at once
=================================  ===================================================

No recall is sent for a line until the latest grant of that line has its
GrantAck. Until then a chunk that needs a recall waits for the GrantAck. After
a RecallToShared the host holds the line shared. After a RecallToInvalid it
holds nothing. A recall that crosses an evict of the same line is answered
with RecallAck, and the evict's data are written first.

At most one recall per line is outstanding, also after a directory parity
error. Besides the recall bit of the directory entry, the slice keeps its own
record of every outstanding recall (line and kind) in flops, which a parity
error cannot reach. A chunk or host request whose line has a recall
outstanding in that record waits for it, whether or not the line still has a
directory entry.

A host request for a line the directory does not hold needs an entry in the
line's set. A free entry is taken first. When the set is full, the slice picks
a victim entry that has no recall outstanding and no unacknowledged grant,
round robin from a pointer shared by all sets, recalls it to invalid (a
directory eviction), and the request waits for that recall. The victim's entry
is then kept for the request (below). If no entry can be
picked, the request waits for the next write-back channel message of the set
(a recall answer, a GrantAck or an evict). A request also waits while its own
line has a recall outstanding, or while the latest grant of its own line is
unacknowledged (a ReadUnique sent as soon as a GrantShared arrives can overtake
that grant's GrantAck). A cache eviction leaves the directory alone.

The request takes its entry at the first of its records that does not wait for
the host, unless it sent a directory eviction (below). When the line is
present and fully valid, that is the HOST record of its grant, which writes
the entry shared or exclusive with its grant unacknowledged. When the line
must be brought in first, it is the send-back record with reason MSHR that
starts the fetch, and the entry is then written as pending: it names the line,
its grant is marked unacknowledged (GPEND), and it records no host copy,
because the host has none yet. A pending entry belongs to its request until
the grant:

* No other request takes it, and it is never chosen as a victim.
* A GPU chunk of the line is served as for a line not held, and no recall of
  the line is sent.
* The request keeps it when it is sent back again for any reason, and when it
  must fetch again because another operation replaced its line before the
  grant (see Memory read errors).
* The grant's HOST record turns it into a shared or exclusive entry with its
  grant unacknowledged, exactly as a grant that took a free entry.

A request that sent a directory eviction gets the victim's entry at the
answer. The slice keeps the request's line with the recall in its record, and
the last record of the answer (the COMPL record of the RecallAck, or the second
record of the RecallAckData) writes the victim's entry as the request's pending
entry instead of freeing it. Until then the request waits for that answer
alone: it is sent back with reason RECALL at every issue, it takes no free
entry that another message of the set makes, and it picks no second victim. At
its next issue after the answer it finds its own pending entry, and it is
granted or fetches as above. So a request sends at most one directory eviction
before its grant, apart from the parity cases below, and a request of another
line of the set that issues between the answer and that retry finds the set
full and recalls a victim of its own. An evict of the victim that crossed the
recall does not free the entry, which stays until the answer, so the entry
still goes to the request.

For example, directory set D is full of lines that the host holds shared, and
the host asks for line A of D, which is cached. The ReadShared of A recalls a
victim V and is sent back RECALL. The host answers with RecallAck, whose COMPL
record writes V's entry as a pending entry of A. The host asks for line C of D
right after its answer, and C issues before A's retry. C finds D full,
recalls a victim of its own, and waits. A is granted at its retry into the
entry that V left, and its HOST record makes the entry shared. Had A's line
been absent, A would have fetched it instead, keeping the entry, and a request
of D that arrived during that fetch would also have recalled a victim of its
own. In both cases A is granted after a single recall.

A request whose line the host already holds (a ReadUnique of a line held
shared, for example) does not take a new entry. It keeps the line's entry as
it is until the grant, and that entry can still be chosen as a victim while
the line is fetched. The request then waits for that recall, and after the
answer it needs an entry as a request of a line not held.

A pending entry meets the other rules of this section as follows:

* A failed fetch does not change the entry. The request is granted from the
  line as it stands (see Memory read errors), and the grant turns the entry
  into a granted one.
* A parity error on the pending entry makes it a bad entry like any other. The
  first chunk or host request of the set that meets it drops it (table
  below). When that is the request itself, its line has neither a good entry
  nor a recall outstanding, so the last row of the table applies: the line is
  recalled to invalid, the host answers RecallAck because it holds nothing,
  and the request then needs an entry again. When another operation meets the
  bad entry first, the request finds no entry at its next issue and needs one
  again in the same way.
* A write-back channel message of the line can meet a pending entry only after
  a parity error has lost the line's entry, because the host holds nothing of
  the line. It leaves the pending entry as it is.
* Maintenance reads no directory (see Maintenance, Lines held by the host). A
  dropping step that removes the request's line before the grant is a
  replacement, so the request fetches again and keeps its entry.
* Reset clears every entry with the rest of the directory and discards the
  request with everything else in flight.

A request that waits for its victim holds no entry yet. When it meets a bad
entry of its set, the entry is dropped and the error logged as below, but the
request sends no recall of its own line and goes on waiting for its victim. The
host can hold nothing of that line, because the request found no entry of it
and no grant of it has been sent since. When the victim's own entry is lost
before the answer, the answer has nothing to hand over, and the request needs
an entry again at its next issue.

A directory entry with a parity error is dropped the first time a chunk or
host request of its set meets it, and the error is logged as uncorrectable
from source DIR, with the line of that operation as its address, and an
interrupt. The lost entry may have tracked the operation's own line, so what
happens next depends on that line:

=========================================  =====================================================
The operation's line                       Outcome
=========================================  =====================================================
Has its own good entry in the set          The bad entry is only dropped, and the operation is
                                           retried.
Has a recall outstanding (the lost entry   The bad entry is rebuilt as an exclusive entry of the
was its own)                               line that holds the outstanding recall and its kind.
                                           The operation waits for that recall, and no second
                                           recall is sent. After the answer the line is shared
                                           in the directory if the recall was a RecallToShared,
                                           and has no entry if it was a RecallToInvalid.
Neither                                    The bad entry is replaced by an exclusive entry of
                                           the line, the line is recalled to invalid, and the
                                           operation waits for that recall.
=========================================  =====================================================

For example, take a line A held exclusive by the host. A GPU write to A sends
a RecallToInvalid, which the host takes but has not answered yet, and a bit of
A's entry then flips. A write-back channel message of another line of the same
set wakes the write, which meets the bad entry. The error is logged, the entry
is rebuilt with A's recall, and no second recall of A is offered. The write
commits after the COMPL record of the host's answer, and the host holds
nothing.

A parity error has two consequences that the slice cannot avoid. First, the
recall in the last row of the table cannot wait for the GrantAck of the lost
entry, because the entry that recorded the grant is gone. When a grant of that line
is still on its way to the host, the recall can overtake it. The host then
answers RecallAck, and keeps the line when the grant arrives, with no entry in
the directory. Second, when the operation that meets the bad entry names
another line, the line of the lost entry is forgotten, and the host may keep
it with no entry. A recall of the forgotten line that was outstanding is still
in the record, so operations on that line wait for its answer. Software must
treat the lines of a directory set with an uncorrectable DIR error as no
longer coherent with the host.

The error of a bad entry is logged once, when the entry is dropped. An
operation that meets a bad entry and would have to send a new recall while
there is no room for one (the last row of the table) is sent back with reason
WAIT_RCL_FULL and leaves the entry as it is, without a log, so ERR_UNCORR
counts the error once however often such operations retry.

Write-back channel messages neither drop nor log a bad entry. A bad entry
never matches a message's line, so a message whose own entry went bad commits
as usual and changes no directory entry, and the bad entry stays until a
chunk or host request of the set meets it. An evict or a recall answer then
has nothing left to clear, and a GrantAck of a lost entry leaves the host
holding the line untracked, as in the cases above.

Recall waits and queue quotas
-----------------------------

An entry that waits for a recall must not keep gpu-scope traffic of its
partition out of the queue. The queue sets aside a pool of 16 entries for
recall waiters, the ordering-queue quotas are meant to be set against the
other 112 entries, and each partition may hold at most a quarter of its queue
quota (rounded down, at least 1) in the pool. An entry that is sent back to
wait for a recall, or for room to send one, moves from its partition's quota to
the pool, and stays in
the pool until it leaves the queue, also when it is woken and then waits for
something else. So while a partition's requests wait on a slow
host, its chunks to other lines are still admitted up to its full quota. When
the pool or the partition's share of it is full, the entry stays in the quota
and waits as the others do. Younger chunks of a waiting line stay in the
quota, because they wait for their older chunk and not for the host.

Configuration
-------------

The APB slave is 32 bits wide with a 12-bit address. PREADY is high from the
third rising clock edge after ``rst_n`` (register specification, Access
rules), and an access to an unmapped address gets PSLVERR (a read returns zero, a
write has no effect). ``irq`` is the OR of the enabled interrupt status bits.
The register map is in the register specification.
Configuration writes take effect in the next cycle, under traffic.

===========  =====  ===  ==================================================
Signal       Width  Dir  Meaning
===========  =====  ===  ==================================================
clk          1      in   the slice clock
rst_n        1      in   asynchronous reset, active low
apb_psel     1      in   the slice is selected
apb_penable  1      in   access phase
apb_pwrite   1      in   write (1) or read (0)
apb_paddr    12     in   byte address
apb_pwdata   32     in   write data
apb_prdata   32     out  read data, valid in the access phase
apb_pready   1      out  high out of reset
apb_pslverr  1      out  error, valid in the access phase
irq          1      out  level interrupt, high while an enabled status bit
                         is set
===========  =====  ===  ==================================================

Partitions
----------

Each partition has an enable, a way mask, quotas of ordering-queue entries,
MSHRs and write-back entries, an ingress weight and a memory weight (1 to
255). A partition allocates only in the ways of its mask, but hits in any way,
so lines are shared by address. Reset gives every partition below NUM_PARTS
all ways, equal weights and equal quotas. A partition is isolated from
another when their masks are disjoint and every quota sum fits its resource.
Weighted shares of tag slots and memory beats hold while no partition is held
back by its own quotas, so quotas should be set in proportion to the weights.
Lowering a quota below the current occupancy stops new allocations until the
occupancy falls, at the ordering queue, the MSHRs and the write-back buffer
alike, and nothing already held is taken away. A way-mask change takes effect
for allocation at once, and removed ways are cleaned and invalidated as
described under Maintenance.

Partition 0 is also the host's partition (see Host ownership channels). Its
way mask never becomes empty and its write-back quota never becomes zero: a
write that asks for either gets PSLVERR and leaves the register as it was, so
software that wants partition 0 out of the way gives it one way and one
write-back entry.

A write-back caused by maintenance, by a command or by a way-mask walk, is
charged to the write-back quota of the partition that allocated the line, and
the memory port schedules it as that partition's write. When that partition's
write-back quota is zero, the write-back is charged to partition 0 instead and
scheduled as partition 0's. Partition 0 always has a write-back entry to wait
for, so no command or way-mask walk waits for a quota that is zero. For
example, software sets partition 3's write-back quota to zero
and then removes its ways. The way-mask walk writes partition 3's dirty lines
back under partition 0's quota, while partition 3's own dirty victims wait
until its quota is raised again. A step that waits for an entry of the
partition it is charged to reserves the next one (see Write-back entry
reservations).

Maintenance
-----------

Software cleans or invalidates part of the cache through the maintenance
registers (register specification, section Maintenance). A command has a kind
and a scope:

=================  ==========================================================
Kind               Effect on each line in scope
=================  ==========================================================
CLEAN              Dirty sectors are written to memory and the line stays
                   valid and becomes clean.
INVALIDATE         Dirty sectors are written to memory, then the line is
                   dropped.
CLEAN_INVALIDATE   Same as INVALIDATE.
=================  ==========================================================

INVALIDATE never discards dirty data, because the slice is shared and one
partition must not lose another partition's writes, so it acts exactly like
CLEAN_INVALIDATE.

=================  ==========================================================
Scope              Lines in scope
=================  ==========================================================
RANGE              Lines from MNT_BASE for MNT_LINES lines. Lines past the top
                   of the address space are not walked.
PARTITION          Lines that partition PART allocated, in the ways of WAYS
                   (all ways when WAYS is zero). Lines shared by address with
                   other partitions count for the partition that allocated
                   them.
ALL                Every line.
=================  ==========================================================

The engine walks the scope in steps, and every step is one operation through
the tag pipeline. A range with at most NUM_SETS lines below the top of the
address space is walked line by line, whatever MNT_LINES says beyond the top.
Anything larger, and every PARTITION or ALL scope, is walked set by set from
set 0 to set NUM_SETS-1. A set step handles one line of the set, and is
repeated while the set still holds lines in scope that need work in ways that
are not yet handled (below). Steps take
at most one issue slot in every MNT_INTERVAL cycles, so traffic keeps running
during a walk. The engine offers its next step only once the ordering queue
has issued the one before, so two steps issue at least max(4, MNT_INTERVAL +
2) cycles apart. With no other traffic, no other walk and no write-back
outstanding, a set walk whose steps find nothing to do (a clean of a clean
cache, for example) sets DONE at most NUM_SETS x max(4, MNT_INTERVAL + 2) + 11
cycles after the access phase of its ``MNT_CMD`` write, which is 2,059 cycles
at MNT_INTERVAL 2 in the default build. No upper bound is given for other
walks. A step on a line with a pending fill waits until the MSHR has
finished, so a range invalidate over outstanding misses finishes after them
and drops the filled lines.

Traffic to a line is ordered with its step like any two accesses to one line.
A write after the step makes the line dirty again, and an access after an
invalidating step allocates the line again, so a command gives no lasting
guarantee for lines that are written during the walk.

A set step handles each way of its set at most once in a set pass. A way is
handled once a step of the set has cleaned or dropped its line, or has found
it with nothing to do, and later steps of that set leave it out even if
traffic has since put a line in scope there. Such a line was fetched after the
command was accepted, or holds data written after that, so the Done rule below
holds without a second visit. This bounds the steps that act on one set at
the number of ways. For example, during an invalidating walk a host request
that misses fetches its line into way 5 of the set, and the step drops the
line once the fill is in. The request is sent back, misses again and fetches
the line a second time. If that fill goes to way 5, the walk leaves it there,
and if it goes to a way not yet handled, the walk drops it once more and then
leaves that way too.

Held sets
~~~~~~~~~

A set step leaves for a repeat every way that an older operation still in the
pipeline may rewrite, and every way that an MSHR holds. If it finds no other
way to act on, it is sent back. The reason is WAY when MSHRs hold every way it
left and no older operation in flight may rewrite any of them, and NONE
otherwise. A step sent back WAY is issued again only after an MSHR of its set
is freed (an MSHR freed while the step was in the pipeline makes the
send-back NONE instead). An MSHR stays allocated until its waiting reads have
been answered, which can take as long as a client holds its response channel,
and the step waits for it without taking maintenance slots.

A set that is written in every cycle could keep its step at NONE for as long
as the writes go on, so the engine bounds it. At the second NONE send-back of
one set step, the engine holds the set in the ordering queue. While the set is
held, no queue operation of that set issues, and the step issues again only
once every queue operation of the set that issued before the hold has
committed or been sent back. Queue operations of other sets are not held, and
neither are completions (host write-back and recall data, and the repairs of
failed fetches).

The hold ends when the step commits with nothing left to do, or when it is
sent back WAY or WBB_RES, because holding the set's traffic makes neither an
MSHR nor a write-back entry free sooner. A step that has given its hold up
takes it again without further NONE send-backs. After a WAY send-back it takes
the hold before it is issued again. After a WBB_RES send-back it is issued
without the hold and takes the hold at its next NONE send-back, unless that
send-back gave it the write-back entry reservation. WAY send-backs never count
toward the hold.

The step that holds the write-back entry reservation is the exception (see
Write-back entry reservations). It is not issued while it waits for its entry,
and once the entry is free it takes the hold before it is issued again, so
none of its set's traffic is in flight at that issue. This applies to a line
step too, which otherwise never holds its set. Its hold then lasts through
NONE and WBB_RES send-backs, and ends at its commit with nothing left to do
or at a WAY or MSHR send-back.

One set is held at a time. A step that is to take the hold while another set
is held waits without issuing until that hold ends. The step that holds the
reservation takes the hold ahead of every other step that waits for it.

The records of one set step in one set pass are therefore bounded as follows.

=====================================  ==================================================
Record                                 Bound
=====================================  ==================================================
Commit (MAINT record)                  NUM_WAYS, because every commit handles at least
                                       one more way
Send-back with reason NONE, without    2, plus one after each WBB_RES send-back that
the hold                               ended the hold without giving the step the
                                       reservation
Send-back with reason NONE, while the  only while a completion of the set is ahead of the
set is held                            step in the pipeline, an MSHR of the set was freed
                                       while the step was in the pipeline, or a data bank
                                       that the write-back reads has no credit
Send-back with reason WAY              one, plus one for each MSHR of the set freed while
                                       the step waits
Send-back with reason WBB_RES          only while the partition charged with the
                                       write-back (see Partitions) has no entry free
                                       that is not reserved ahead of the step (see
                                       Write-back entry reservations)
=====================================  ==================================================

For example, under a client stream that writes one set in every cycle, with
no miss of that set outstanding and no host traffic, the step of that set
takes at most NUM_WAYS + 2 maintenance slots, apart from the send-backs for
bank credits or write-back room. If a read of that set misses and its client
then holds its response channel, the step is sent back WAY once the other
ways are done, and the stream to the set goes on until the client takes its
response. Every issue of a step is at least MNT_INTERVAL cycles after the
previous maintenance issue.

A hold also delays one kind of work on other sets. Host-port writes issue in
arrival order, so a host-port write to the held set holds back the younger
host-port writes. An entry of the held set that was woken from a wait for an
MSHR, a write-back entry or recall room gives its wake-up back (see Send-back
reasons), so the other waiters of that resource are not held.

Done
~~~~

The command is done when its walk is over and every write-back that was in
the write-back buffer or its in-flight table when the walk ended has its B
response, whatever caused that write-back. At DONE, memory holds for every
byte in scope the value the byte had when the command was accepted, or a
later one. This includes lines that traffic evicted just before the walk
found them absent. A command with MNT_LINES zero walks nothing, so it
finishes once the write-backs outstanding at that point are answered.

A write-back of the command, or one that the command waited for, answered
with an error response is logged as a memory write error (source MEMWR), and
the command finishes with ERROR.

One command runs at a time. A command written while another is BUSY is
refused and sets REJECT, and the running command is not affected.

Way-mask changes
~~~~~~~~~~~~~~~~

A write to PART_WAYS takes effect for allocation from the next cycle. When it
removes ways from a partition, the engine walks those ways set by set and
clean-invalidates the lines that partition allocated there, so no dirty byte
is lost and the next owner of the ways finds them free. MNT_STATUS.SHRINK is
set from the register write until that walk is done, by the same rule as a
command.

Removed ways are collected per partition. A way-mask walk takes the whole
waiting set of its partition when it starts, and its partition and ways stay
fixed until it is done. A mask write while any walk runs, for its partition or
another, never extends or restarts that walk. Ways that the write removes
join their partition's waiting set and are walked in a later turn. Ways that
a later write gives back are taken out of the waiting set, but a walk already
running covers all its ways to the end, which costs only some evictions. A
command written while a way-mask walk runs is accepted and sets BUSY.

The engine is free once the running walk is done, which for every walk is
the Done rule above: its last step has committed and the write-backs it waits
for have their B. The next walk is chosen at that point from the walks then
waiting. When only one kind waits, that one starts. When a way-mask walk and a
command both wait, the kind that did not run last starts (the way-mask walk,
if nothing has run since reset). Waiting way-mask walks start lowest
partition first, one partition per turn. A command that waits therefore
starts as soon as the way-mask walk that is running when it is written is
done, however many ways software removes meanwhile, and no way-mask step
issues between its first step and its DONE. A way-mask walk that waits behind
a command starts before any later command.
For example, software removes way 0 of partition 1, writes a CLEAN command
while that walk runs, and then removes ways of partitions 3 and 2. The walks
run in this order: partition 1, the command, partition 2, partition 3.

Lines held by the host
~~~~~~~~~~~~~~~~~~~~~~

Maintenance acts on the slice's copies only. It neither reads nor changes the
host-ownership directory and sends no recall. A line that the host holds stays
held, and a line that the host holds exclusive may be newer in the host's
cache than in memory after DONE. The host returns such data through its own
write-backs and recalls, which are written into the slice as usual.

Commit stream
~~~~~~~~~~~~~

Every step that commits leaves one record with ``cs_opc`` MAINT (6),
``cs_outcome`` MAINT (7) and ``cs_src`` 13, and a step that must wait leaves
a send-back record as any other operation. A record changes no data. Its
fields are:

============  =============================================================
Signal        Value in a MAINT record
============  =============================================================
cs_line       the line acted on
cs_part       the partition that allocated that line
cs_rid        0 for a step of a command, 1 for a step of a way-mask walk
cs_mask       bits 3:0 the sectors written back, bit 4 the line was dropped
cs_half       0
cs_data       0
============  =============================================================

A record with ``cs_mask`` zero found nothing to do. Its ``cs_line`` is the
step's line, or for a set step the set number with a zero tag. The data
written back are the sectors' values in the serialization order at the
record.

Errors
------

================================  =======================================================
Error                             Action
================================  =======================================================
Malformed client request          ERR response, no state change, counted
Unsupported AXI burst             SLVERR, no state change, counted
Correctable data error            corrected data used, word rewritten, logged
Uncorrectable data error          POISON on client responses, SLVERR on AXI, poison in
                                  a host grant, logged
Tag parity error                  way treated as invalid, logged; uncorrectable if the
                                  line may have been dirty
Directory parity error            entry dropped, the operation's line recalled to
                                  invalid unless it has its own entry or a recall
                                  outstanding, logged as uncorrectable, interrupt
Memory read error                 ERR to the waiting reads, sectors restored, poison in
                                  the grant of a host request that fetched, logged
Memory write error                logged with its address
Unmapped APB access               PSLVERR
================================  =======================================================

A write that gets an error B is not repeated, and what memory holds for its
bytes is then undefined.

Memory read errors
~~~~~~~~~~~~~~~~~~

A fetch is the memory read of one half line for a miss. When it returns RRESP
other than OKAY, the slice answers every read that waits in the miss for that
half with ERR (SLVERR on an AXI port), logs the error from source MEMRD, and
puts the sectors of the half back in the state they had before the miss. That
repair is a REPAIR record in the commit stream (below). An operation whose own
fetch of a half failed never fetches that half again, so a persistent error
cannot make any operation retry without end. The operations that wait for the
fetch without being in its list of reads end as follows.

==================================  =================================================
Operation                           Outcome
==================================  =================================================
Atomic that fetched its own half    ERR, one response beat, no state change. Its
                                    record is ERROR with ``cs_opc`` ATOMIC.
Host request that brought its line  Granted without another fetch, while its line
in                                  stays as the repair left it. Only words of the
                                    halves whose fetch failed that have a byte not
                                    valid at its HOST record are poisoned (see
                                    Poisoned words). The directory records the
                                    grant as usual, in the pending entry that
                                    the request took at its fetch.
Atomic or host request that waited  Issued again after the repair. If it still
for a fetch of another operation    misses, it fetches itself and ends as in the
                                    rows above when that fetch fails too.
Read sent back to wait for the      Issued again after the repair. If it still
miss (list full, or its half        misses, it fetches the half itself and gets ERR
already failed)                     when that fetch fails too.
Write, partial write, write-back    Issued again after the repair and committed over
channel data, maintenance step      the restored sectors. None of them fetches.
==================================  =================================================

A read that reaches the tag pipeline after the repair is a new miss, even if
its port accepted it before the fetch failed, because the order between ports
is free. It fetches the half again, and when that fetch returns OKAY the later
reads of the half hit. For example, a copy-engine read and a client read of
the same half are accepted in turn. The copy-engine read misses and fetches,
the fetch fails, and the client read then commits after the REPAIR record. The
copy-engine read gets ERR, and the client read misses, fetches the half again
and returns OKAY.

An error on one half of a line does not affect an atomic whose own half was
fetched without error. For example, a read of half 1 misses and fetches it, an
atomic to half 0 of the same line adds the fetch of half 0, and only the read
of half 1 fails: the read gets ERR, the repair restores sectors 2 and 3, and
the atomic then runs on the filled half 0.

The mark of a host request's failed fetch holds only while its line stays in
the way in which the repair left it. If another operation's victim choice
takes that way, or a dropping maintenance step (INVALIDATE or
CLEAN_INVALIDATE) removes the line, before the request is granted, the mark is
cleared and the request is handled as a new one, except that it keeps the
pending directory entry that it took at its first fetch (see Directory and
recalls). It then fetches again, and a failure of that fetch marks it again. A new fetch follows only such a
replacement by another operation, so the retries are bounded by those
commits. When both halves failed and the repair left no valid byte, the line
is not in the cache and cannot be replaced, so the request is granted with all
16 words poisoned.

For example, a ReadUnique of an absent line A fetches both halves. Half 1
returns OKAY and half 0 fails, so the repair leaves A with sectors 2 and 3
valid. If a read of another line takes A's way before the request is issued
again, the ReadUnique finds A absent, fetches both halves again under the
pending entry it already holds and, if both return OKAY, is granted with no
poison. Without that read it is granted with ``ho_gnt_poison``
``8'hff`` on the first beat and ``8'h00`` on the second.

The host learns of its failed fetch only from the poisoned words of its
grant, because the host channels have no error response. Software sees the
MEMRD entry of the error log and its uncorrectable interrupt.

Commit stream
-------------

The testbench observes the serialization order at one internal point, the
commit stage of ``dsy_tag_pipe``, through a monitor bound to that module. It
reads the following signals. There is one record per operation, in the cycle
it commits or is sent back, and every signal is zero when its valid is low.

=============  ========  =================================================================
Signal         Width     Meaning
=============  ========  =================================================================
cs_valid       1         an operation commits in this cycle; its outcome is final
cs_opc         4         operation code (READ 0, WRITE 1, ATOMIC 2, HOST_RS 3, HOST_RU 4,
                         COMPL 5, MAINT 6, REPAIR 7)
cs_outcome     3         HIT (0), MISS (1), WRITE (2), ATOMIC (3), ERROR (4), REPAIR (5),
                         HOST (6), MAINT (7)
cs_src         4         source: client port number, copy engine (NUM_PORTS), host I/O
                         (NUM_PORTS+1), host request (NUM_PORTS+2), maintenance (13),
                         host write-back channel (14), MSHR repair (15)
cs_rid         7         the source port's response identifier
cs_part        3         partition
cs_line        41        line address (byte address bits 47:7)
cs_half        1         half line (byte address bit 6)
cs_mask        64        bytes read or written within the half
cs_data        512       write data in its byte lanes
cs_hwr         1         a host I/O write with a sequence number
cs_hseq        8         its sequence number
cs_aop         4         atomic operation of an ATOMIC record
cs_atype       3         atomic operand type of an ATOMIC record
cs_cmp         64        compare value of an ATOMIC compare-swap, low-aligned and zero
                         above the operand size
cs_sb_valid    1         an operation is sent back to wait; it will be issued again
cs_sb_reason   4         why it waits: NONE (0), MSHR (1), RECALL (2), WB (3), HSEQ (4),
                         MSHR_RES (5), WBB_RES (6), WAY (7), RCL_FULL (8)
=============  ========  =================================================================

A read that commits as HIT or MISS is serialized at this point: its data are
the values of the serialization order at its commit, whenever they reach the
port. A WRITE is visible from this point, whatever its operation code, so
host write-back data appear as WRITE records too. An ATOMIC record carries
the operand in the lanes of its word of ``cs_data``, the operand bytes in
``cs_mask``, and the operation, type and compare value; its old value is the
serialization order's value of the word at this point. The three atomic
fields are zero in every other record, and ``cs_cmp`` is zero unless the
operation is CAS. An atomic that must first fetch its half is recorded as a
send-back waiting for the MSHR (``cs_sb_valid``), and commits as ATOMIC when
it runs, or as ERROR when that fetch failed. A host request that must first
bring its line in is recorded in the same way and commits as HOST when it is
granted. An ERROR changes no state.

A REPAIR record (``cs_opc`` REPAIR, ``cs_src`` 15) follows a failed fetch and
changes no data. Its ``cs_line`` is the line of the miss, ``cs_rid`` the
index of the MSHR, and ``cs_mask`` bits 3:0 the sectors that become invalid
again, of which bits 7:4 name those that go back to partial and keep the bytes
they held before the miss. Sectors that were valid before the miss are not
named. One record covers every half of the miss whose fetch has failed, once
no fetch of the miss is in flight. A half whose fetch joins the miss after
that record was issued and fails too gets a REPAIR record of its own, later in
the commit order, and the MSHR is freed only after the last of these records.
HOST and MAINT records change no data.

Send-back reasons
~~~~~~~~~~~~~~~~~

Every send-back record names why the operation waits, and the operation is
issued again only once that has changed. The table gives the rule for each
``cs_sb_reason``.

=============  ===============================================  =============================================
Reason         Given when                                       Issued again
=============  ===============================================  =============================================
NONE (0)       the operation can go ahead at once (the          at once, or for held ways from the second
               operation just ahead of it was to replace its    time on once it holds its set (below)
               line and was sent back, an own way is held by
               an older operation in flight, a data bank it
               needs has no credit, a bad directory entry was
               dropped, or its partition has an empty way
               mask)
MSHR (1)       a fill of its sectors is pending, or the         after that MSHR finishes
               MSHR's list of waiting reads is full
RECALL (2)     the line must be recalled, or its recall or      after a recall answer, GrantAck or evict of
               grant acknowledgement is outstanding             its directory set commits
WB (3)         a write-back of the line is not yet              after its B
               acknowledged
HSEQ (4)       a host I/O write is not the next in sequence     after the write before it commits
MSHR_RES (5)   its partition has no MSHR under its quota        once the partition has one, oldest first
                                                                among those that can issue
WBB_RES (6)    its partition has no write-back entry under      once the partition has one, oldest first
               its quota, the buffer has no entry or no slot    among those that can issue (a write-back
               for a write awaiting B left, or a write-back     channel half once both are free, the
               channel half of an absent line finds no host     maintenance step that holds the
               slot free. An entry reserved for another         reservation once its entry is free and it
               waiter does not count (see Write-back entry      holds its set, any other step at its next
               reservations)                                    maintenance slot)
WAY (7)        every way of its partition's mask in the set     after a way of its mask in that set is freed,
               is held by an MSHR                               or its partition's way mask changes
RCL_FULL (8)   it needs a new recall while 16 recalls are       once there is room, one operation at a time,
               outstanding or 8 are not taken by the host, or   oldest first among those that can issue
               while another operation waits RCL_FULL
=============  ===============================================  =============================================

The wake-ups of MSHR_RES and WBB_RES waiters choose only among the waiters. An
operation of the partition that has not been sent back for the resource, and
reaches commit between the free and the woken waiter's commit, takes the freed
MSHR or write-back entry. The waiter is then sent back with the same reason
again and keeps its place among the waiters, so their order is kept. Each free
can be taken in this way, so the wait of such a waiter is not bounded by the
number of waiters ahead of it. Recall room (RCL_FULL, below) and the
write-back entry reservations of a host half and of a maintenance step are
kept for their waiters and have no such gap.

When several reasons hold at once, the record names the first that applies
in this order: HSEQ, NONE for a replacement of its line just ahead that was
sent back, the directory's reasons (RECALL, RCL_FULL, or NONE after a dropped
entry), the line and set state (MSHR, WB or WAY), MSHR_RES, WBB_RES, and last
NONE for a bank without credit.

The operation just ahead is the one recorded in the cycle before. It was to
replace the line when it is an allocation whose victim is the way that holds
the line, or a maintenance step that drops the line. Nothing else that a
sent-back operation ahead did in flight sends the younger one back NONE under
this rule. The ways it held count under the rule for held ways below, its PLRU
update only moves the younger one's victim, and an operation further ahead
has been decided before the younger one is. A maintenance set step is not
sent back for this, because it leaves such a way for a repeat (see Held sets).
Any operation whose line is cached can be sent back this way, a write-back
channel control message too. For example, partition 0 has one way, which
holds a line that the host holds shared, and no MSHR under its quota. A
partition 0 read that misses in that set is sent back MSHR_RES, and a
CleanEvict of the host's line recorded in the next cycle is sent back NONE and
commits when it is issued again.

A recall is decided only at a RECALL record. RCL_FULL sends no recall and
changes no directory state, so the operation decides again when it is issued
again. An operation waits RCL_FULL from its RCL_FULL record until its next
record. Room is freed when the host takes a queued recall or a recall answer
commits, and it goes to the waiters first. While any operation waits RCL_FULL,
an operation that needs a new recall is sent back RCL_FULL even when there is
room, unless it is the waiter issued again for that room. Waiters are issued
again one at a time over all partitions, each only while there is room, and
oldest first by admission among those that can issue. A waiter issued again
for room is never sent back RCL_FULL on that issue, so an operation's RCL_FULL
records are never two in a row, and a recall sent while an operation waits
RCL_FULL is always that of a waiter issued again for room.

This bounds the wait. Take a waiter B that can issue. Every room freed after
B's RCL_FULL record goes to B, to a waiter admitted before B, or to a waiter
that was already issued again for room and is in flight at B's record. B is
therefore issued again for the k-th room freed after its record at the
latest, where k-1 is the sum of three counts: the operations admitted before B
that wait RCL_FULL at B's record, the RCL_FULL records of operations admitted
before B between B's record and B's issue for room, and one if a waiter
issued again for room is in flight at B's record. An operation admitted after
B never takes a recall ahead of it, even when it met the full record first,
and neither does an operation that does not wait. For example, with 16
recalls outstanding, writes A, B and C of three ports, admitted in that
order, wait RCL_FULL, and new writes that need recalls keep arriving from
other ports. The next three recalls sent are those of A, B and C in that
order, and every new write meanwhile is sent back RCL_FULL and waits behind
them. If A had met the full record only after B and C, the order would be
the same. RCL_FULL waits count toward the recall-wait pool as RECALL waits do
(see Recall waits and queue quotas).

A maintenance set step is also sent back WAY, when MSHRs hold every way it
still has to visit (see Held sets). It waits outside the ordering queue and is
issued again after any MSHR of its set is freed, so the rules below do not
apply to it.

A freed way wakes one WAY waiter, the oldest one of the set whose partition's
mask holds that way. If that operation commits, or is sent back for any reason
but WAY, the next such waiter is issued again, because the way may still be
free. A waiter that is sent back WAY again ends this, since the freed way is
then held by another MSHR, unless its partition's way mask no longer holds
that way or was changed while it was in flight. Each freed way therefore leads to at most one WAY
record of an operation issued again for it. A way-mask write that changes the mask wakes every WAY
waiter of its partition.

The wake-ups that go to one operation at a time (MSHR_RES and WBB_RES within a
partition, RCL_FULL over all partitions, and the freed or passed way of WAY)
are given only to an operation that can issue. Its port must have response
space, no completion or maintenance operation of its line may be in flight, its
set may not be held by a maintenance walk or for another operation's
allocation (below), and a host I/O write must be next in sequence. An
operation that loses this after its wake-up and before its issue, for example
because its client holds ``cp_rsp_ready`` low or its set is held, waits again
and records nothing in the commit stream, and the wake-up goes to the next
operation that can issue. It is woken again when it can issue and the resource
is still free. A woken MSHR_RES, WBB_RES or RCL_FULL waiter therefore does
not keep its wake-up through a hold of its set, and a woken WAY waiter keeps it
only until its turn to give it back (below), so the other waiters of the same
resource wait at most for that give-back, not for the hold. A freed or passed
way with no waiter that can issue goes to the oldest waiter, which gives it
back in the same way, so the way keeps passing among the waiters of the set
until one of them can issue. A port that does not
drain its responses therefore holds back only its own operations. For example,
with 16 recalls outstanding, a write of port 1 and a later write of port 2
wait RCL_FULL while port 1's client holds ``cp_rsp_ready`` low. When a recall
answer commits, the write of port 2 is issued again, and the write of port 1
waits until its port has space.

A woken MSHR_RES, WBB_RES or RCL_FULL waiter that cannot issue waits again
within three cycles. Woken WAY waiters that cannot issue give their ways back
one at a time, in queue order, each turn starting after the last one to give
its way back. One of them gives its way back in every cycle, except a cycle
in which a woken WAY waiter commits or is sent back and its way is passed on
(above). So, however many cannot issue at once, none gives its way back twice
while another waits to give its way back, and a waiter waits at most one
give-back of each other operation in the queue. For example, woken WAY
waiters A, B and C of one set, in queue order, cannot issue while a
maintenance walk holds their set. They give their ways back in the order A,
B, C, A, B, C, each is woken again by the way it or another one gave back,
and no waiter of the set keeps a way for the whole hold.

An allocation whose own ways in the set are all held, some of them by older
operations still between issue and commit rather than by MSHRs, is sent back
NONE and issued again at once. With no other traffic in the set its first
retry allocates. Under traffic, such as a stream of hits from any partition
to the line in a partition's last own way, a retry can meet held ways again,
so its second send-back for held ways, and every later one, asks for a hold
on its set. One set is held this way at a time. The hold goes to the oldest
allocation that asks for it and can issue, once no other allocation holds a
set, and an allocation waits in the queue without issuing until it has the
hold. While it holds the set, no other chunk, host request or maintenance
step of the set is issued, and the allocation itself is issued once every
such operation of the set already issued has committed or been sent back.
Completions (write-back channel messages and the repairs of failed fetches)
are not held, as under a maintenance hold, so a write-back channel half of
the set keeps the bound of its write-back entry reservation. The retry under
the hold meets no way held in flight, except by a completion of its set that
was issued ahead of it and has not yet been recorded. The hold ends at the
allocation's next record, whatever it is, or when the allocation can no
longer issue (the same rule as for a woken waiter above), so a port that
holds its responses cannot keep a set held. A maintenance walk's hold on
the same set also keeps the allocation from issuing, so the allocation gives
its hold up and takes it again once the walk's hold has ended.

An operation holds its way in flight from its issue, four cycles before its
record in the commit stream, until that record. An allocation therefore finds
a way held in flight only when an older operation of its set that uses that
way, because its line is there or because it allocates the way, has its
record in one of the four cycles before the allocation's own record. An
operation recorded earlier holds nothing, even while its data are still on
the way to its port, because its data are those of its commit. Reads and
writes allocate alike. For example, under hits to the line in a partition's
last own way recorded every 8 cycles, an allocation of that partition
recorded 1 to 4 cycles after a hit is sent back NONE, and one recorded 5 to 7
cycles after it takes the way on its first pass.

This bounds the retries. An allocation that can issue is sent back NONE for
held ways at most twice, and its retry under the hold allocates or is sent
back with another reason. Each later record with another reason (NONE for a
bank without credit included), and each time the allocation loses the
ability to issue while it waits for the hold or holds it, allows one more
such send-back, and so does each retry under the hold that has a completion
of its set ahead of it in the pipeline. For example, under a stream of hits
to the line in partition 1's last own way, partition 1's write of another
line of the set is sent back NONE twice, then takes the hold, the hits already
issued commit, and the write's next record allocates the way. The hits behind
it wait for that record, but the write-back channel does not. If a
write-back channel half of the line in that way is issued just ahead of the
write's retry, the write is sent back NONE a third time, takes the hold again
and allocates on its next record.

Write-back entry reservations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two kinds of WBB_RES waiter have priority over every other operation that
needs a write-back entry: a write-back channel half of an absent line, and a
maintenance step. Such a waiter holds a reservation from its WBB_RES record
until it commits or is sent back to wait for something other than an entry
(WAY or MSHR for a step, MSHR for a half). A NONE send-back does not end it,
and neither does another WBB_RES send-back. While it holds it, the next
write-back entry that becomes free in the partition it is charged to is kept
for it (partition 0 for a half, and for a step the partition named in
Partitions). A half's reservation also keeps the next free host slot. An
operation or step without a reservation counts one entry fewer in a partition
for every reservation held in that partition, and one fewer in the buffer as
a whole for every reservation held, and is sent back WBB_RES instead of taking
a kept entry. The queue's WBB_RES waiters are not woken for a kept entry. The
wait of a half depends only on the memory port, because its host slot frees
with its entry.

At most two reservations are held at a time. The write-back channel issues
one operation at a time, so only its head half can hold one. Of the
maintenance steps, only the first that is sent back WBB_RES while no step
holds a reservation gets it. Another step sent back WBB_RES meanwhile waits
without priority, and gets the reservation at its first WBB_RES record after
that one has ended. When a half and a step both hold a reservation, the older
of the two is served first, and the younger waits for one more entry.

The step that holds the reservation is not issued again until its entry is
free. It then takes the hold on its set (see Held sets) and is issued under
it, ahead of the other steps of the walk, so no write of its line is in flight
at that issue and no operation can give the line to another owner before it. A
set step may still act on a line of another owner than at its WBB_RES record,
because traffic can replace the line before the hold. It is then charged to
that owner's partition, and if that partition has no entry for it, it is sent
back WBB_RES. The reservation moves to that partition and counts as taken at
that record, and the entry kept in the old partition goes back to its traffic.
The step keeps its hold. While it holds the reservation, a set step acts only
on the way it was charged for at its latest WBB_RES record, and its next issue
handles the other ways of the set as usual. The hold stops neither MSHR frees
nor completions, so another way can become ready for work meanwhile (a way
whose MSHR is freed, or a clean line that a write-back channel half makes
dirty), but it waits for that next issue. No operation can give the line of
the charged way to another owner under the hold, so the reservation moves at
most once. A half is always charged to partition 0, so its reservation never
moves. If software sets the write-back quota of the reserved partition to zero
while the step waits, the step is issued again without waiting for an entry
and is charged to partition 0 (see Partitions).

The reservation gives the following bounds, which hold while no write-back
quota is lowered. A waiter needs room for one more write in the quota of the
partition it is charged to, in the 16 entries of the buffer and in the 32
slots for writes awaiting B (of which a partition holds at most twice its
quota), beyond what the reservations ahead of it keep. An entry frees in the
cycle its last beat enters the memory port's four-beat W queue, up to four
beats ahead of the W handshake, and a slot in the cycle its B arrives,
whatever partition the write belongs to. Let a waiter be
sent back WBB_RES, and let f be the first cycle after its record in which
such room (and for a half also a host slot) is there for it. For example, if
partition 1 fills the whole buffer while partition 2 has room in its quota,
a step charged to partition 2 is sent back WBB_RES, and f is the cycle in
which the last beat of one of partition 1's writes enters the W queue.

* A half is issued again after f, and its next record is not WBB_RES and
  comes at most 12 cycles after f. Cycles in which the second half of an evict
  waits for room for its EvictAck do not count, because that room comes back
  only as the host takes grant channel beats.
* For the step that holds the reservation, let N be MNT_INTERVAL, or 1 when it
  is 0. Its next record comes at most 2N + 24 cycles after f, and is not
  WBB_RES unless the step is charged to another partition at that issue
  (above). After a NONE record of the step that follows f, the same bound
  runs from that record to its next one. Cycles in which another set is held
  for a step, and cycles in which the ordering queue issues a completion, do
  not count.

A waiter therefore takes one freed entry from the traffic of its partition.
The traffic gets the next one only if no other waiter has taken the
reservation by then. During a maintenance walk that writes back, each step
takes the reservation at its first WBB_RES record after the previous one
ended, so the walk can take every entry of the partition that frees, one
after another, and the partition's other WBB_RES waiters have no bound while
the walk has lines to write back. A step that takes the reservation at
its WBB_RES record, and still has a line to write back when it is issued
again, writes it back with the first entry of its partition that becomes free
after that record. If the reservation moves, the step uses the first entry of
the new partition that becomes free after that WBB_RES record.

For example, partition 0 has a write-back quota of 1 and a client of
partition 0 streams writes that each evict a dirty line. The host sends a
DirtyEvict of a line that is not cached. Half 0 is sent back WBB_RES while the
entry holds an eviction. From that record, every partition 0 write that
would evict is sent back WBB_RES too, and when the eviction's W beat enters
the memory port's W queue the half is issued again and commits as WRITE, at most 12
cycles later, whatever the client stream does.

In the same way, a clean of the whole cache runs with MNT_INTERVAL 16 while
partition 1, with a write-back quota of 1, streams writes that each evict a
dirty line, and the last way to handle in set X holds a dirty partition 1
line L that port 2 writes back to back. The step of X is sent back WBB_RES
and takes the reservation, and from that record every partition 1 write that
would evict is sent back WBB_RES. The step waits without issuing. When the
W beat of the eviction in the entry enters the W queue, the step takes the
hold on X and the writes of L already issued commit. The step's next record
comes within the bound above (56 cycles at MNT_INTERVAL 16, if no other set
is held and no completion issues), and it commits with the write-back of L
unless a data bank it reads has no credit. The next partition 1 write on the
memory port after that eviction is the write-back of L.

Figures
-------

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Figure
     - Target
     - Measured by
   * - Unloaded hit latency, handshake to first response beat
     - at most 14 cycles
     - ``make test`` (top/target_hit_latency)
   * - Lookups per cycle, eight ports of random sector reads that hit
     - at least 0.95
     - ``make test`` (top/target_lookups)
   * - Streaming misses, R bandwidth against a 200-cycle memory
     - at least 90 %
     - ``make test`` (top/target_stream)
   * - Shares of tag slots and of memory beats, partitions weighted 4:2:1:1
       with quotas in proportion, over 100,000 cycles
     - each within 2 % of its share
     - ``make test`` (top/fair_share)
   * - Added mean hit latency of a quiet partition beside one that hammers a
       line with atomics and thrashes its own ways
     - at most 4 cycles
     - ``make test`` (top/target_isolation)

The measured values are in the README.
