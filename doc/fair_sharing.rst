Weighted fair sharing
=====================

Three places in the slice share a resource between partitions by weight: the
ingress arbiter admits one chunk per cycle into the ordering queue, the
ordering queue issues one operation per cycle into the tag pipeline, and the
memory-port scheduler sends one 64-byte beat per cycle. All three use the same
scheduler, ``dsy_wfq``, and differ only in what they charge for a grant.

========================  ================  ===================  ==========
User                      Weight register   Unit of charge       Cost
========================  ================  ===================  ==========
Ingress admission         PART_WEIGHT.ING   one admitted chunk   1
Ordering-queue issue      PART_WEIGHT.ING   one tag slot         1
Memory port               PART_WEIGHT.MEM   one 64-byte beat     1 or 2
========================  ================  ===================  ==========

How the scheduler works
-----------------------

Every partition has a virtual time, which you can think of as the service it
has received divided by its weight. Each cycle the scheduler looks at the
partitions that are eligible (``req``), and grants the one with the smallest
virtual time. When two virtual times are equal, the lower partition number
wins, so the grant is a pure function of the state and the requests. The grant
``gnt`` is combinational from the registered virtual times and ``req``, and it
is zero when nothing is requested. If the user raises ``take`` in the same
cycle, the grant is used and the partition is charged.

A grant of cost c charges c x 2^16 / w to a partition of weight w. The integer
part of 2^16 / w comes from a constant table of 255 entries (a script
generates it, and the generated file is committed with it). The remainder
r = 2^16 mod w is not dropped. Each partition carries a residue below w, and
every grant adds c x r to it. When the residue reaches w, it loses w and the
virtual time gains one, which can happen twice for a cost of 2. Take weight 3
as an example: 2^16 / 3 is 21845 with remainder 1. Three grants add
3 x 21845 = 65535 plus one carry from the residue, so exactly 65536, and the
partition is charged exactly three weight-3 grants worth.

The residue matters because dropping the remainder is a truncation, and a
truncation bias adds up linearly with the number of grants (Fixed-point and
rounding, "Why does truncation hurt so much more than its magnitude
suggests?"). At weight 171, for instance, the remainder is 43, so a truncating
scheduler would undercharge every grant by a quarter of a unit out of 383 and
give that partition 0.07% more than its share, growing without limit over a
run. With the residue carried, the charge over any run of grants is exact.

A partition that is not eligible must not collect credit while it is idle.
Every cycle in which something is granted, each partition that is not
eligible and has a smaller virtual time than the granted one is raised to the
granted one (which is the smallest eligible virtual time). A partition that
comes back after a long idle period therefore starts level with the others:
it gets its share at once, and it cannot starve them by spending credit it
collected while away.

Width of the virtual time
-------------------------

The largest single charge is 2 x 2^16 (cost 2 at weight 1), which needs
W = 18 bits. Because of the raising, no virtual time is ever more than one
largest charge above the smallest one, and none is below it. A comparison
between two virtual times must therefore resolve a spread of one increment on
either side of a reference, N = 2 increments. Following the accumulator-width
rule W + ceil(log2 N) (Fixed-point and rounding, "The core mental model"), the
virtual times are 19 bits wide.

The virtual times themselves wrap around freely. Only differences are used,
and a 19-bit signed difference is correct as long as the two values are less
than 2^18 apart, which the spread bound guarantees with a factor of two to
spare. The slice can therefore run for any length of time without a
renormalization step. Without the raising, an idle partition would fall behind
by 2^17 per grant of a busy weight-1 partition, and after 2^17 such grants the
signed comparison would wrap and starve it.

Timing
------

The loop that must close in one 3.0 ns cycle is compare, grant and select. We
compare every pair of virtual times with one 19-bit adder each (28 at eight
partitions), and a partition is granted when it is requested and ahead of every
other requested partition. The same comparison matrix tells which idle
partitions lie below the granted one, so the raising needs no second compare.

Everything else is computed ahead. For each partition the charge for cost 1
and for cost 2, and the residue after each, sit in registers. The two charged
virtual times (the old value plus each charge) are added in parallel with the
compare, and the grant only selects among them. The registers for the next
cycle are prepared from the three residues the partition can end the cycle
with (uncharged, charged 1, charged 2), and the grant selects one of those as
well. The table lookup is off the loop, one cycle ahead of its use. It is
written as decoded logic, not as a ROM, so synthesis does not treat it as a
memory.

We synthesized the scheduler alone at eight partitions in ASAP7 with the
OpenROAD flow (configuration and constraints in ``syn/wfq``) and timed the
netlist at the slow corner without layout. Inputs arrive and outputs leave at
30% of the 3.0 ns period.

==========================================  ===========  ==========
Path                                        Arrival      Slack
==========================================  ===========  ==========
``req`` to ``gnt`` (input to output)        1364 ps      +736 ps
Weight lookup to prepared charge            1108 ps      +1858 ps
Virtual time to virtual time (the loop)     991 ps       +1974 ps
==========================================  ===========  ==========

The netlist has 16,131 cells (1976 um^2). Placement and routing were not run.

Weight changes and reset
------------------------

The quotient and remainder come from one table shared by all partitions of a
scheduler, because the table is large next to the rest of a partition's logic.
A scan reads one partition's weight per cycle, in turn, and the result reaches
that partition in the next cycle. If the weight differs from the one in force,
the partition takes the new quotient and remainder, its residue is cleared
(which moves its service by less than one grant), and its charges are rebuilt.
A grant in that cycle is still charged at the old weight, so a new weight is
charged from at most N + 1 cycles after the register changes, N being the
number of partitions of the scheduler.

After reset every virtual time and residue is zero, and every partition holds
the charges of weight 1 until the first scan reaches it, which takes at most
N + 1 cycles. The scheduler grants from the first cycle, so a grant in that
window is charged as weight 1. This costs nothing in practice, because the
slice is still walking its tags and no request arrives that early, and it
keeps the grant work-conserving (a request is always granted something),
which the users of the scheduler rely on. Note that a measurement of shares
should not start in the first few thousand cycles after reset in a test that
requests from the first cycle, since such an early weight-1 charge puts a
partition up to 2^16 ahead and the others take a while to catch up.

Guarantees
----------

These numbers hold from any reachable state, for any weights from 0 (taken as
1) to 255 and any costs of 1 or 2, with weights allowed to change at any time.

========================================  ==========================================
Property                                  Bound
========================================  ==========================================
Spread of the virtual times               at most 2^17 between any two partitions
Wait of a requesting partition            at most 511 used grants to each other
                                          partition before its own grant
Share over any window, all backlogged     error below the bound given next
========================================  ==========================================

The wait bound comes from the smallest charge. A grant costs at least
floor(2^16 / 255) = 257, and a partition that starts waiting is at most 2^17
ahead of any other, so another partition can be granted at most 511 times
before it has passed the waiting one. Extreme weights set this bound. With
equal weights and equal costs, a requesting partition waits for at most two
grants to each other partition.

For the share, let S_i be the service (in cost units) that a continuously
backlogged partition i receives in a window, T the total over the backlogged
partitions, w_i the weights, W their sum, and inc_i = c_max x (2^16 / w_i + 1)
the largest charge of i. Partition i is only granted while it holds the
smallest virtual time, so its exact virtual time (residue included) stays
below the smallest one plus inc_i + 1. Over the window, the difference
S_i / w_i - S_j / w_j therefore moves by less than (inc_i + inc_j + 2) / 2^16,
and

  | S_i - w_i T / W | < sum over j of w_i w_j (inc_i + inc_j + 2) / (W 2^16)

whatever the length of the window. For weights 4:2:1:1 with cost 1 this gives
2.0, 1.5, 1.25 and 1.25 tag slots, so over 100,000 cycles the shares are
exact to better than 0.01%.

Verification
------------

The unit testbench drives eight requesters and checks every grant, cycle by
cycle, against an independent model of the rules above, and then checks each
share against the bound. Separately bound assertions check the grant shape,
the spread and the wait bound in every simulation that instantiates the
scheduler. The ingress testbench checks admission shares at 4:2:1:1 to 2%.

================  ======================================================  ======
Test              What it checks                                          Result
================  ======================================================  ======
weights_low       weights 1 and 2 (and 0 as 1), 200,000 cycles            pass
weights_high      weights 254 and 255, 10% of grants not taken            pass
weights_mixed     weights 1 to 255, random cost 1 or 2, 20% not taken     pass
cost_two          cost 2 everywhere, weights 1 to 255                     pass
idle_return       a partition returns after 300,000 idle cycles           pass
churn             random requests, weights, costs and take                pass
================  ======================================================  ======

At the top level, partitions 0 to 3 run at ingress and memory weights 4:2:1:1
with queue, MSHR and write-back quotas and way masks in the same proportion,
each offering a mix of hits, misses and writes on two client ports. Their tag
slots are counted on the commit stream over 100,000 cycles, and their memory
data beats over another 100,000 cycles with the memory model accepting a
command in about one cycle in five, so that the memory port is the
bottleneck. Both must be within 2% of each weight's share (``make test``,
top/fair_share; the figures are in the README). A second test changes the
weights to 1:1:2:4 under traffic and back, and the shares follow within the
same 2% (top/fair_reweight). A third keeps three partitions busy at weight 1
for 300,000 cycles while the fourth is idle, and then checks that the
returning partition's first hit and first miss wait for no more than two
grants to each other partition at each scheduler, plus the grants that fit in
the unloaded path (top/fair_idle_return).

The grant shape, the spread bound and the wait bound of 511 are also proved
with SymbiYosys at two partitions, by k-induction, so from any reachable
state and for any weights, costs and take. The proof at three partitions was
tried and did not finish within 20 minutes, so it is not part of the suite.
The ingress proofs run at one client port (four sources with the copy engine,
host I/O and host requests) and two partitions, with an abstract ordering queue
of three entries that may also move an entry to the recall-wait pool and back.
They show by k-induction that the queue capacity is never exceeded, that at
most one chunk is admitted per cycle and only a complete one, and that a
complete chunk whose partition and queue have room is always admitted in the
next cycle. A partition holds at most its queue quota in occupancy, in flight
and in the port registers, except after one of its recall waiters has come
back from the pool. It may then be over its quota by at most its pool share,
and it gets no new chunk until it is under the quota again. A bounded check to
depth 16 (``make formal``) shows that, with equal weights, a waiting chunk
sees at most eight other chunks admitted before its own. The previous release
ran this check to depth 22 with three sources, which now takes far longer than
the time CI allows.
