Register specification
======================

Software configures the slice and reads its error log and statistics through a
32-bit APB slave with a 12-bit byte address. Every register is one 32-bit word
at a word-aligned offset. The C header ``sw/dsy_l2_regs.h`` carries the same
map.

Access rules
------------

PREADY is low while the register block is in reset and for one cycle after,
and rises at the third rising clock edge after ``rst_n`` rises (two edges in
the reset synchronizer and one in the register block). From then on it is
always high, so every transfer takes exactly the setup and the access phase.
A transfer started earlier waits in its access phase and completes once
PREADY is high, on the registers out of reset: a read returns their values and
a write takes effect. Its PSLVERR checks, the partition 0 rule among them,
are made again in every waiting cycle, so a refused write that waited still
gets PSLVERR and changes nothing.

The value returned by a read is the register contents at the end of the setup
phase, or at the end of the last waiting cycle for a transfer that waited. A
write takes effect at the end of its access phase, so the configuration
outputs show the new value from the next cycle on, also under traffic.

An unaligned address, or an offset that is not in the tables below, gets
PSLVERR. Such a read returns zero and such a write has no effect. The
registers of partitions at or above NUM_PARTS are not built and are unmapped in
the same way. A write to a read-only register is ignored without an error.
Reserved bits read as zero, and writes to them are ignored.

Access types used below:

======  ===========================================================
Type    Meaning
======  ===========================================================
RO      read only
RW      read and write
W1C     read; writing 1 to a bit clears it, writing 0 has no effect
WO      write only, reads return zero
======  ===========================================================

Register map
------------

======================  ============  ======  ===========  =========================================
Offset                  Name          Access  Reset        Description
======================  ============  ======  ===========  =========================================
0x000                   ID            RO      0x44534C32   Block identification ("DSL2")
0x004                   VERSION       RO      0x00010000   Release 1.0, major and minor number
0x008                   BUILD0        RO      build        Capacity, ways and client ports
0x00C                   BUILD1        RO      build        MSHRs, partitions, write-back entries
0x010                   BUILD2        RO      build        Ordering-queue entries
0x014                   STATUS        RO      0            Initialization status
0x018                   MNT_INTERVAL  RW      16           Maintenance issue interval
0x020                   IRQ_STATUS    W1C     0            Interrupt status
0x024                   IRQ_ENABLE    RW      0x1          Interrupt enable
0x030                   ERR_CTRL      WO      0            Error log control
0x034                   ERR_CORR      RO      0            Correctable error count
0x038                   ERR_UNCORR    RO      0            Uncorrectable error count
0x03C                   ERR_REQ       RO      0            Malformed request count
0x040                   ERR_ADDR_LO   RO      0            Last error address, bits 31:0
0x044                   ERR_ADDR_HI   RO      0            Last error address, bits 47:32
0x048                   ERR_INFO      RO      0            Last error source, syndrome and kind
0x050                   STAT_CTRL     WO      0            Statistics control
0x060                   MNT_CMD       RW      0            Maintenance command, a write starts it
0x064                   MNT_BASE_LO   RW      0            Range base address, bits 31:7
0x068                   MNT_BASE_HI   RW      0            Range base address, bits 47:32
0x06C                   MNT_LINES     RW      0            Range length in lines
0x070                   MNT_STATUS    RO      0            Maintenance status
0x074                   MNT_PROGRESS  RO      0            Lines or sets finished
0x078                   MNT_WB        RO      0            Lines written back
0x07C                   MNT_DROP      RO      0            Lines invalidated
0x080                   DIR_GRANTS    RO      0            Host grants
0x084                   DIR_RECALLS   RO      0            Recalls sent
0x088                   DIR_EVICTS    RO      0            Directory evictions
0x100 + 0x10 * p        PART_CTRL     RW      see below    Partition p enable
0x104 + 0x10 * p        PART_WAYS     RW      see below    Partition p way mask
0x108 + 0x10 * p        PART_QUOTA    RW      see below    Partition p quotas
0x10C + 0x10 * p        PART_WEIGHT   RW      see below    Partition p weights
0x200 + 0x20 * p        STAT_SLOTS    RO      0            Partition p tag slots
0x204 + 0x20 * p        STAT_HITS     RO      0            Partition p hits
0x208 + 0x20 * p        STAT_MISSES   RO      0            Partition p read misses
0x20C + 0x20 * p        STAT_RBEATS   RO      0            Partition p memory read beats
0x210 + 0x20 * p        STAT_WBEATS   RO      0            Partition p memory write beats
======================  ============  ======  ===========  =========================================

Here p runs from 0 to NUM_PARTS-1.

Identification and status
-------------------------

``VERSION`` names the release of the slice and of this register map. The
major number changes when a register or field changes meaning or moves, and
the minor number when one is added. The build registers report the parameters
the slice was built with, so one driver can serve every build.

========  =======  ============  ====================================
Register  Bits     Field         Value
========  =======  ============  ====================================
VERSION   15:0     MINOR         0
VERSION   31:16    MAJOR         1
BUILD0    15:0     CAPACITY_KIB  capacity in KiB (1024 by default)
BUILD0    23:16    NUM_WAYS      ways per set
BUILD0    31:24    NUM_PORTS     client ports
BUILD1    15:0     NUM_MSHRS     MSHRs
BUILD1    23:16    NUM_PARTS     partitions
BUILD1    31:24    WBB_ENTRIES   write-back buffer entries
BUILD2    15:0     HNQ_ENTRIES   ordering-queue entries
STATUS    0        INIT_DONE     1 once the reset walk is done
========  =======  ============  ====================================

Ports stay not ready until INIT_DONE is 1. Configuration registers can be
written before that.

``MNT_INTERVAL`` (bits 15:0) is N in the rule that maintenance gets at most one
issue slot in every N cycles. A value of 0 acts as 1.

Partition configuration
-----------------------

Each partition below NUM_PARTS has four registers. Reset gives every built
partition the same share of every resource, as in this table for the default
build (NUM_PARTS = 8, NUM_WAYS = 16, NUM_MSHRS = 128).

===========  =======  ==========  ===============================  ========================
Register     Bits     Field       Reset                            Default build
===========  =======  ==========  ===============================  ========================
PART_CTRL    0        ENABLE      1                                1
PART_WAYS    W-1:0    WAY_MASK    all NUM_WAYS ways                0xFFFF
PART_QUOTA   7:0      HNQ         HNQ_ENTRIES / NUM_PARTS          16
PART_QUOTA   15:8     MSHR        NUM_MSHRS / NUM_PARTS            16
PART_QUOTA   23:16    WBB         WBB_ENTRIES / NUM_PARTS          2
PART_WEIGHT  7:0      ING         1                                1
PART_WEIGHT  15:8     MEM         1                                1
===========  =======  ==========  ===============================  ========================

W is NUM_WAYS, and a quota that would come out as zero is reset to 1.

A disabled partition gets error responses at the ports. A partition allocates
only in the ways of its mask, and the change applies to the next allocation.
The quotas bound the ordering-queue entries, the MSHRs and the write-back
entries that the partition may hold. Lowering a quota below what the
partition holds stops its new allocations until the count falls below the new
quota. Nothing that is already held is taken away.

Partition 0 must always keep at least one way and one write-back entry,
because the host's requests allocate in partition 0's ways, the host's
write-back data (DirtyEvict and RecallAckData) of lines that are not cached
go to memory under partition 0's write-back quota, and the maintenance
write-backs of partitions whose write-back quota is zero are charged to it.
A write of zero to partition 0's ``WAY_MASK``, or a ``PART_QUOTA`` write of
partition 0 with ``WBB`` at zero, gets PSLVERR and changes nothing, so no
way-mask walk starts and the other quota fields keep their values too. The
other partitions take zero in every field. With an entry the host's
write-back data and those maintenance write-backs wait only for the
write-back buffer, which drains to memory without help from the host or a
client. For example, to give every way to partitions 1 to 7, software keeps
one way for partition 0 (``PART_WAYS`` of 0x0001) and gives the other fifteen
away. Host requests also need MSHR and ordering-queue quota in partition 0,
and a zero quota there stops only the host's own requests.

``ING`` weights the partition at ingress admission and at ordering-queue issue,
and ``MEM`` weights it at the memory port. Weights run from 1 to 255, and a
weight of 0 acts as 1. Shares follow the weights only while no partition is
held back by its own quotas first, so quotas should be set in the same
proportion. For example, weights 4:2:1:1 on partitions 0 to 3 of the default
build go with ordering-queue quotas 56:28:14:14 (out of the 112 entries left
beside the recall-wait pool), MSHR quotas 64:32:16:16 and write-back quotas
8:4:2:2:

.. code-block:: c

   dsy_write(DSY_PART_WEIGHT(0), DSY_WEIGHT(4, 4));
   dsy_write(DSY_PART_WEIGHT(1), DSY_WEIGHT(2, 2));
   dsy_write(DSY_PART_WEIGHT(2), DSY_WEIGHT(1, 1));
   dsy_write(DSY_PART_WEIGHT(3), DSY_WEIGHT(1, 1));
   dsy_write(DSY_PART_QUOTA(0), DSY_QUOTA(56, 64, 8));
   dsy_write(DSY_PART_QUOTA(1), DSY_QUOTA(28, 32, 4));
   dsy_write(DSY_PART_QUOTA(2), DSY_QUOTA(14, 16, 2));
   dsy_write(DSY_PART_QUOTA(3), DSY_QUOTA(14, 16, 2));

Partitions 4 to 7 keep their reset quotas here, so the quota sums exceed the
resources. To isolate the first four, software also lowers the quotas of the
others or disables them.

A new weight is used by the schedulers within nine cycles of the
register write. They drop the partition's fractional credit at that point,
which moves its share by less than one grant.

Error log
---------

Every error event from the slice is counted, and one per cycle is kept as the
last error. The sources are numbered as follows.

======  ==========  ===============================================  ====================================
Source  Name        Events                                           Kind
======  ==========  ===============================================  ====================================
0       REQ         malformed client request or unsupported burst    malformed request
1       DATA        data-array ECC error                             correctable for a single-bit error,
                                                                     otherwise uncorrectable
2       TAG         tag parity error                                 uncorrectable if the line may have
                                                                     been dirty, otherwise correctable
3       DIR         directory parity error                           uncorrectable
4       MEMRD       memory read error (RRESP other than OKAY)        uncorrectable
5       MEMWR       memory write error (BRESP other than OKAY)       uncorrectable
======  ==========  ===============================================  ====================================

``ERR_CORR`` and ``ERR_UNCORR`` count correctable and uncorrectable events of
sources 1 to 5. Sources 2 to 5 report at most one event per cycle. The data
array reports one event for every bank access that finds an error, so up to
eight DATA events can arrive in one cycle, and every one of them is counted.
An access that finds several bad words in its sector is one event, uncorrectable
if any word is. ``ERR_REQ`` counts malformed requests, all ports together, so it
can also grow by more than one in a cycle. The counters stop at 0xFFFFFFFF.
No event is dropped: each is counted in the cycle after it is found, however
many arrive together.

When several events arrive in one cycle, the last-error registers take one of
them: an uncorrectable event before a correctable one, a correctable one before
a malformed request, and the lowest source number within a kind. Among DATA
events of one cycle the lowest bank wins within a kind. A later event
overwrites the log. For example, two banks that find a correctable error in the
same cycle add 2 to ``ERR_CORR`` and log the address of the lower bank.

A correctable data error is also repaired. Every bank keeps up to four rows
waiting for a scrub, and a read that could add a fifth waits before it reads
until a scrub has gone, so every corrected word is rewritten and a later read
of it does not find the error again.

The scrub is a bank access of its own. It reads again the words that the
queuing read corrected, and it reports an event only when it finds one of
them uncorrectable, because that read has already counted the correctable
error. So a word that gains a second flipped bit between the read and its
scrub adds 1 to ``ERR_CORR`` at the read and 1 to ``ERR_UNCORR`` at the
scrub, and the scrub rewrites it as the poison codeword. A scrub that finds
its words still correctable, or rewritten with good data since, reports
nothing. Its event is logged from source DATA with the word's address in the
line of the latest read that queued the scrub.

========  =====  ========  ==========================================
Register  Bits   Field     Meaning
========  =====  ========  ==========================================
ERR_INFO  7:0    SYNDROME  syndrome of the logged event, 0 if none
ERR_INFO  10:8   SOURCE    source number from the table above
ERR_INFO  16     UNCORR    the logged event was uncorrectable
ERR_INFO  31     VALID     an event has been logged since the clear
ERR_CTRL  0      CLEAR     write 1 to zero the three counters and VALID
========  =====  ========  ==========================================

A clear takes priority over the events of the same cycle, which are not counted.
The address and syndrome keep their last values until the next event.

The address and syndrome that each source logs are as follows.

======  =========================================  ===================================
Source  ``ERR_ADDR``                               ``SYNDROME``
======  =========================================  ===================================
REQ     address of the request, or AxADDR of the   0
        burst; the lowest source number wins
        among ports in one cycle (client ports,
        then the copy engine, then host I/O)
DATA    byte address of the logged 64-bit word     SECDED syndrome of that word
TAG     the line the way held (below)              way number
DIR     line of the operation that met the entry   directory way of the entry
MEMRD   the half line of the failed read           0
MEMWR   the line of the failed write               0
======  =========================================  ===================================

A TAG event describes the way in error, not the lookup that found it, because
that lookup can be for any line of the set. ``ERR_ADDR`` holds the line the way
held as stored, ``{tag field as read, set, 7'b0}``, and ``SYNDROME`` holds the
way number. The set bits are exact, and a flipped tag bit shows in the tag
bits. For example, a flip of tag bit 0 of a line at byte address 0x8FC3C00 in a
1 MiB, 16-way slice logs 0x8FD3C00 (address bit 16 differs).

Interrupt
---------

``irq`` is high while any bit set in both ``IRQ_STATUS`` and ``IRQ_ENABLE`` is
set. A status bit is set by its event and cleared by writing 1 to it. If an
event arrives in the same cycle as the clear, the bit stays set.

===========  ====  ======  ============================================
Register     Bit   Name    Set by
===========  ====  ======  ============================================
IRQ_STATUS   0     UNCORR  an uncorrectable event of sources 1 to 5
IRQ_STATUS   1     CORR    a correctable event of sources 1 to 5
IRQ_STATUS   2     MNT     a maintenance command finishes, one cycle after DONE
                           rises
IRQ_STATUS   3     MNTERR  a maintenance command finishes with ERROR, with MNT
IRQ_ENABLE   0     UNCORR  enables bit 0, set at reset
IRQ_ENABLE   1     CORR    enables bit 1
IRQ_ENABLE   2     MNT     enables bit 2
IRQ_ENABLE   3     MNTERR  enables bit 3
===========  ====  ======  ============================================

Maintenance
-----------

Software starts a clean, invalidate or clean-invalidate by writing
``MNT_CMD``. What each command does to the cache and when it counts as done
is specified in the interface specification (section Maintenance). For a range
scope, the base and length are written first, because they are taken when the
command is accepted:

.. code-block:: c

   dsy_write(DSY_MNT_BASE_LO, (uint32_t)base);
   dsy_write(DSY_MNT_BASE_HI, (uint32_t)(base >> 32));
   dsy_write(DSY_MNT_LINES, bytes / 128);
   dsy_write(DSY_MNT_CMD, DSY_MNT_CMD_CLEAN | DSY_MNT_SCOPE_RANGE);
   while (!(dsy_read(DSY_MNT_STATUS) & DSY_MNT_STATUS_DONE))
     ;

============  =======  ========  ================================================
Register      Bits     Field     Meaning
============  =======  ========  ================================================
MNT_CMD       1:0      KIND      CLEAN (0), INVALIDATE (1), CLEAN_INVALIDATE (2)
MNT_CMD       3:2      SCOPE     RANGE (0), PARTITION (1), ALL (2)
MNT_CMD       6:4      PART      partition of a PARTITION scope
MNT_CMD       W+15:16  WAYS      ways of a PARTITION scope, 0 for all ways
MNT_BASE_LO   31:7     BASE      byte address bits 31:7 of the first line
MNT_BASE_HI   15:0     BASE      byte address bits 47:32 of the first line
MNT_LINES     31:0     LINES     lines in the range, 0 for none
MNT_STATUS    0        BUSY      a command is accepted and not yet done
MNT_STATUS    1        DONE      the last accepted command is done
MNT_STATUS    2        ERROR     a write-back of that command got an error
MNT_STATUS    3        REJECT    a command was refused since the last accepted one
MNT_STATUS    4        SHRINK    a way-mask walk is running or waiting
MNT_STATUS    5        SETWALK   the command walks set by set (valid once its walk
                                 has started, 0 before)
============  =======  ========  ================================================

W is NUM_WAYS. A write to ``MNT_CMD`` is accepted when BUSY is 0, KIND and
SCOPE are not 3, and PART is below NUM_PARTS. An accepted command sets BUSY,
clears DONE, ERROR and REJECT, zeroes ``MNT_PROGRESS``, ``MNT_WB`` and
``MNT_DROP``, and takes a copy of the range registers. A write that is not
accepted changes nothing but REJECT, which it sets, and the command in
progress runs on. ``MNT_CMD`` reads back the last accepted command. Bits 6:0
of ``MNT_BASE_LO`` read as zero.

When the command is done, BUSY falls and DONE rises in the same cycle, and
ERROR is valid from then on. ``MNT_PROGRESS`` counts the steps of the walk that
are finished: lines for a range walked line by line, and sets (out of
NUM_SETS) for every other walk. ``MNT_WB`` counts the lines of which the walk
wrote back at least one sector, and ``MNT_DROP`` the lines it invalidated. All
three keep their values after the command until the next one is accepted.
Way-mask walks (SHRINK) change none of these registers and raise no interrupt.

Statistics
----------

Each partition has five 32-bit counters. A tag slot is counted for every
ordering-queue operation that reaches the commit stage of the tag pipeline,
retries included, and a hit or a read miss is counted when such an operation
commits as one. The memory counters count 64-byte beats of the memory port: a
read beat at its AR handshake, because each read is one beat, and a write beat
at its W handshake. Over a window, STAT_RBEATS can therefore differ from the R
beats seen by the reads in flight at its two ends. A write-back counts for the partition whose
write-back quota its entry takes (for an eviction, the evicting partition).
The counters stop at 0xFFFFFFFF, which is
far beyond a 100,000-cycle measurement.

Writing 1 to ``STAT_CTRL`` bit 0 zeroes every counter of every partition in the
next cycle, and events of that cycle are not counted. To measure shares over a
window, clear the counters, wait, and read them:

.. code-block:: c

   dsy_write(DSY_STAT_CTRL, DSY_STAT_CTRL_CLEAR);
   wait_cycles(100000);
   for (p = 0; p < 4; p++)
     slots[p] = dsy_read(DSY_STAT_SLOTS(p));

The counters are read one at a time, so counters read later have run a few
cycles longer. Over a long window the difference is negligible.

Directory counters
------------------

The three directory counters count grants (GrantShared and GrantExclusive),
recalls (RecallToShared and RecallToInvalid, directory evictions included) and
directory evictions, each when the commit stage decides it. They stop at
0xFFFFFFFF and are zeroed together with the partition statistics by
``STAT_CTRL``.
