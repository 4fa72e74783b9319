Formal proofs
=============

We prove with SymbiYosys, at small sizes, what random simulation is least
likely to hit: same-line order and nothing lost or duplicated in the ordering
queue, one MSHR per line and quotas in the MSHR file, quotas and bounded waits
at the arbiters, and exclusive ownership in the directory decision. Each proof
has a harness under ``formal/<unit>`` that instantiates the unit, drives its
inputs with free choices restricted only by what the rest of the slice
guarantees, and states the properties as assertions over registered history.
Every such property but one (the ingress wait bound, below) is also written as
a concurrent assertion in the unit's bound checker in ``dv/sva``, so it runs in
every simulation of the unit, at the full size.

``make formal`` runs every ``.sby`` file under ``formal/`` but the mutant
proofs in ``formal/mutants`` (see Mutant proofs, below), as many at a time
as there are cores, and prints one line per proof and a tally. It fails when
any proof fails, ends without a verdict or runs past its time limit (600 s
each, ``FORMAL_TIMEOUT``). A bounded proof (mode ``bmc``) shows that no
violation exists within the stated number of cycles from its start state. An unbounded
proof (mode ``prove``, by k-induction or PDR) covers every reachable state.

Proofs
------

Each proof is the ``.sby`` file of its name under ``formal/hnq``,
``formal/mshr``, ``formal/ingress``, ``formal/wfq`` or ``formal/hod``.

=========================  ================================  ===========  ==========================================================
Proof                      Unit and size                     Kind         Properties
=========================  ================================  ===========  ==========================================================
``hnq_order_bmc9``         ordering queue, 8 entries,        depth 9      one operation per line between issue and commit; a queue
                           2 partitions, 4 lines on 2 sets,               issue is the oldest entry of its line not yet done
                           two-cycle pipeline
``hnq_count_bmc12``        as above, four-cycle pipeline,    depth 12     no entry issued twice; free count follows admissions and
                           queue quotas 8 and 4                           done commits; each partition's entries are in its
                                                                          occupancy or in the recall-wait pool, within its pool share
``hnq_progress_bmc13``     as the order proof, one port      depth 13     while any entry is ready, an issue follows within six cycles;
                           may stall once, the others keep                waiters for recall room that can issue never spend two cycles
                           response space                                 in a row with room and neither a wake-up in progress nor a
                                                                          woken waiter outstanding; a woken resource waiter is never
                                                                          woken and not ready for more than three cycles in a row; while
                                                                          a woken way waiter is not ready, a way is given back or passed
                                                                          at a commit in every cycle, and no entry gives its way back
                                                                          twice before that waiter gives its own back
``hnq_cpl_pass_bmc13``     as the order proof                depth 13     a completion whose line has no queue entry in flight and no
                                                                          older slot of its line claims the next issue slot, also
                                                                          while an allocation holds its set
``hnq_rcl_order_bmc10``    as the order proof                depth 10     a recall-room wake-up never passes a waiter that can issue
                                                                          and was admitted earlier, whatever the order of their
                                                                          RCL_FULL records
``mshr_bmc16``             MSHR file, 4 entries,             depth 16     one MSHR per line; allocation, fill and free name the right
                           2 partitions, 4 lines, commit                  entries; every waiting read answered once and never lost
                           one to three cycles after the                  with its entry; MSHR quota never exceeded; a half with a
                           lookup, memory answering from                  waiting read shows both sectors pending; every failed half
                           the cycle of the request                       is named by a repair, and the entry frees only after that
                                                                          repair has committed
``ingress_quota``          ingress arbiter, 4 sources,       unbounded    queue capacity; at most one admission per cycle, only of a
                           2 partitions, abstract queue of                complete chunk; work conserving; queue quota at all times,
                           3 entries with the pool                        with recall waiters kept in the pool until they leave
``ingress_wait_bmc16``     as above, equal weights and       depth 16     a waiting complete chunk sees at most 8 other admissions
                           quotas
``wfq_n2``                 fair scheduler, 2 requesters      unbounded    one grant, only to a requester, and one whenever any
                                                                          requests; lookup and charge registers match the reciprocal
                                                                          table; virtual times within 2^17; a waiting requester sees
                                                                          at most 511 used grants to another
``dir_own``                directory decision, one set of    depth 5      a line has at most one good entry; every host copy has its
                           8 entries, 16 lines, from reset                entry, exclusive where the host may hold it exclusive; at
                           or from a full set                             most one unacknowledged grant per line, and the entry's
                                                                          grant and recall bits match the channels; no recall while
                                                                          a grant of the line is unacknowledged or while its recall
                                                                          is outstanding; a request that starts its fetch with no
                                                                          host copy holds a pending entry of its line until its
                                                                          grant, which no other operation takes or recalls; a
                                                                          request sends one directory eviction, takes no other
                                                                          entry until its answer, and holds the victim's entry as
                                                                          pending from the answer's commit
``dir_parity``             as above, one bit of one entry    depth 4      never a second recall of any line; the exact checks above
                           flips at any time                              for every line but a lost one until an operation of that
                                                                          line meets the bad entry; an operation that meets it
                                                                          without a good entry of its own line waits, and rebuilds
                                                                          the entry when its line has a recall outstanding or
                                                                          recalls the line to invalid otherwise
=========================  ================================  ===========  ==========================================================

The ordering-queue harness replaces the fair scheduler by a free choice, so
its properties hold for any grant order, and starts data flops at zero. It
reports held ways (``cmt_way_held``) freely with any send-back without a
reason, so the allocation hold can be taken and given up at any step of the
proofs, but no proof states the bound on those send-backs. A cover run by hand
reached the first allocation hold at step 12, which is why the completion
proof runs to depth 13. On the queue before completions passed the hold, that
proof fails at step 12, with a completion of the held set kept waiting. The
recall-room order proof stamps each admission by entry identifier, and a
cover run by hand reached a wake-up past a younger waiter recorded first at
step 9. Its
count proof also carries a cover statement, an entry in the recall-wait pool,
which is not part of ``make formal``. A cover run of the earlier queue, in
which a woken waiter went back into its partition's occupancy, reached it at
step 8. It has not been rerun on the current queue, where a waiter stays in
the pool until it leaves the queue.

The directory harness holds the set in registers and applies each write at once,
as the forwarding of the RAM shadow makes it visible to the next operation,
and it models the host side by the protocol rules: the host acknowledges only
grants it got, answers only recalls it got, and evicts only what it holds,
after acknowledging its grants of that line. Any operation that does not wait
for the host may still be sent back for another reason, which the harness
leaves free. A host request that goes on is either granted or, when the free
input ``op_fetch`` says so, starts the fetch of its line. The harness then
expects a pending entry of the line until the grant whenever the host held no
copy at the fetch, and it assumes that a request of a line with a fetch under
way keeps its kind, because the host keeps one request per line. It keeps the
same assumption for a request that waits for its victim, and assumes that no
chunk of that request's line issues meanwhile, which is the ordering queue's
per-line order.

The decision reads the recall record of the operation's line, and the harness
answers it from its own list of recalls outstanding, which is what a correct
record holds. The record itself is checked by its bound checker and the
unit bench ``hod/recall_record``.

With ``DIR_FV_PARITY`` one stored bit of one entry flips once, at any time.
The harness then marks the line that the entry held as lost and leaves it out
of the host-copy and entry-bit checks until an operation of that line meets
the bad entry, from when it is checked exactly again. It stays out for the
rest of the run when an operation of another line meets the bad entry first,
which forgets the lost line, or when the error recall goes out while a grant
of the line is unacknowledged, which the recall may overtake (the
specification accepts both as part of the uncorrectable error). The grant
rule for recalls exempts only that error recall. The rule of one recall per
line, and the agreement of every good entry's recall bit with the recalls
outstanding, are checked for every line at every step. Every other line is
checked exactly as in ``dir_own``. The proof does not check that the error is
logged, because the log is outside the decision.

The directory harness starts either from reset or from a full set of eight
lines that the host filled earlier, shared or exclusive with every grant
acknowledged, some of them with a recall outstanding, so that a directory
eviction is one request away and a lost recall one flip away. Tags above the
harness lines are zero, so it stores an entry in ten bits and checks that every
write fits.

The depths are chosen so that ``make formal`` stays within about five minutes
on two cores. The MSHR proof also passed at depth 17 on this RTL, outside CI,
in 694 s beside one other proof, and the ordering-queue progress proof at
depth 16 in 10,002 s. The directory proofs were also tried
unbounded, by PDR and by k-induction with the entry-bit checks as induction
aids, and neither finished within ten minutes. The three-partition proof of
the fair scheduler did not finish within 20 minutes and is not in the suite.
The MSHR harness commits an operation one to three cycles after its lookup and
passes it the MSHR events of the cycles between, as the tag pipeline does, so
that a read can join a half that closed after its lookup. Its memory may
answer a read in the same cycle as the read's request. The slice's memory port
always takes longer, so this only adds cases, and it takes a cycle off every
fetch of a trace, which brings a second failed fetch after a repair within the
depth. On the MSHR file before failed halves were repaired one by one and a
reopened half was made pending again, the proof fails the pending property at
step 14. With that property taken out, it fails the repair property at step
15: a read of half 1 joins the miss and adds its fetch in the cycle the repair
of half 0 is loaded, that fetch fails too, and the entry is freed with half 1
never repaired. On this RTL the proof took 117 s of wall time at depth 16,
beside one other proof at a load average near 8.

Checker twins
-------------

=========================  =====================================================
Proof                      Bound checker
=========================  =====================================================
ordering queue             ``dv/sva/hnq_sva.sv``
MSHR file                  ``dv/sva/mshr_sva.sv``
ingress arbiter            ``dv/sva/ingress_sva.sv``
fair scheduler             ``dv/sva/wfq_sva.sv``
directory decision         ``dv/sva/tag_host_sva.sv`` (bound into the commit
                           stage)
=========================  =====================================================

A checker states the same rule for the full-size unit in its real
surroundings, so a few differ in form. The wait bound of the ingress holds
only with equal weights and is not checked in simulation, where weights
differ. The directory checker sees one set per cycle, so it checks the host
copies of the line at commit against the set it reads. It leaves out a set
with a parity error, and, once an operation has dropped a bad entry, the other
lines of that set and a line whose grant the error recall may overtake. Its
check of one recall per line has no exception. It also checks that a good pending entry
is rewritten only by an operation of its own line, which is the proof's rule
that no other operation takes or recalls it.

Results
-------

The table gives one run of ``make formal`` with two proofs at a time, on a
shared machine under heavy load (load average about 30 on 8 cores). The whole
run took 255 s. The two directory rows are from a later run of the directory
proofs alone, two at a time at a load average of about 16, after the recall
record was added. The three ordering-queue rows were run again alone, one at
a time, after the recall-room wake-up and the way pass were added, and were
proved at the same depths in 22 s, 26 s and 12 s of process time. After the taking back of single wake-ups and the
failed-fetch marks by half were added, and the progress proof was given a
port that may stall, the three were proved again at the same depths, one at a
time at a load average near 17, in 109 s (count), 136 s (order) and 167 s
(progress) of wall time. The two newer ordering-queue rows are from a run of
the five queue proofs alone, one at a time at a load average near 24, on the
queue with the split issue side and the alternating way give-back, in which
the count, order and progress proofs took 44 s, 40 s and 78 s of wall time.
A whole ``make formal`` on the queue just before the alternating give-back
proved all eleven, two at a time, in 283 s of wall time and 118 s of process
time. On the queue with the plain way give-back turn, and with the turn rule
in the progress proof, the five ordering-queue proofs were run alone, two at
a time, and were proved at the same depths in 23 s (count), 29 s (order), 54 s
(progress), 13 s (completion pass) and 17 s (recall order) of wall time.
After the MSHR harness memory began to answer in the cycle of the request, a
whole ``make formal`` proved all eleven, two at a time at a load average near
7, in 151 s of wall time and 298 s of process time, 151 s of it in the MSHR
proof.

=========================  ===========  ==========================================  =======
Proof                      Kind         Result                                      Time
=========================  ===========  ==========================================  =======
``hnq_count_bmc12``        depth 12     proved                                      45 s
``hnq_order_bmc9``         depth 9      proved                                      63 s
``hnq_progress_bmc13``     depth 13     proved                                      34 s
``hnq_cpl_pass_bmc13``     depth 13     proved                                      24 s
``hnq_rcl_order_bmc10``    depth 10     proved                                      34 s
``dir_own``                depth 5      proved                                      32 s
``dir_parity``             depth 4      proved                                      49 s
``ingress_quota``          unbounded    proved                                      20 s
``ingress_wait_bmc16``     depth 16     proved                                      45 s
``mshr_bmc16``             depth 16     proved                                      78 s
``wfq_n2``                 unbounded    proved                                      48 s
=========================  ===========  ==========================================  =======

``dir_own`` failed at step 3 on the earlier decision, which granted a host
request for a line whose latest grant was still unacknowledged (test case
``host_request_before_grant_ack.txt``). The decision now makes such a request
wait for the GrantAck. ``dir_parity`` found one more effect of a lost entry
on the earlier decision. The error recall of the lost entry's line could go
out while an older recall of that line was outstanding, because the recall bit
was in the lost entry. The decision now rebuilds the entry from the recall
record instead (host ownership protocol, rule 10), and the proof checks one
recall per line for every line. A copy of the decision with the rebuild taken
out fails the proof at once, on its rebuild checks.

After the pending entry of a fetching host request was added, the two
directory proofs were run again alone, two at a time at a load average near
16, and were proved at the same depths in 31 s (``dir_own``) and 49 s
(``dir_parity``) of wall time. A copy of the decision that writes no entry at
the fetch, as the decision did before, fails ``dir_own`` at step 2, where the
request has fetched and its line has no entry.

After the answer of a directory eviction began to hand the victim's entry to
its request, the two proofs passed at the same depths in 51 s (``dir_own``)
and 43 s (``dir_parity``) of wall time, run two at a time beside a slice build
at a load average near 22. Two copies of the decision with one part of the
rule taken out fail ``dir_own``: without the hand-over the answer leaves the
victim's entry free (step 2), and without the wait the request takes a free
entry or a second victim while its first is out.

``make model`` on the RTL with the recall record passed in 110 s at a load
average of about 16, with every model free of errors and every model with a
rule switched off giving its expected counterexample. The parity run took
29 s of that (869,854 states).

Mutant proofs
-------------

A row of the mutant table that no test can catch may be proved equivalent to
the tree instead. Its test column then names a proof, ``eqy:`` for an eqy
equivalence check or ``sby:`` for a miter in SymbiYosys. ``make mutants``
applies the row to a copy of the tree, links the tree as ``gold`` and the copy
as ``gate``, and runs the proof with a limit of 1800 s. A proof that fails,
ends without a verdict or runs out of time leaves the row undecided, and the
target fails. Six rows are proved by eqy (M04, M18, M21, M23, M24 and M27),
and each ``.eqy`` file says why the changed logic is never observed.

M11 widens the generate condition of ``credit_seen`` in the MSHR file from
``gs < NUM_SRCS`` to ``gs <= NUM_SRCS``, so the mutated file also builds the
bit of source NUM_SRCS, from a select past the end of ``rsp_credit``. That bit
is read only for a deferred half whose source is NUM_SRCS, and no read from
such a source ever reaches a list of waiting reads. eqy cannot prove this,
because its induction starts from any state, including one in which a list
or ``half_dsrc_q`` already holds source NUM_SRCS. So we prove M11 with the
miter ``formal/mutants/M11.sby``, in the way mcy checks a mutant:

- Both MSHR files are built at 32 entries, with every other parameter at its
  default (8 client ports, so NUM_SRCS is 11). They get the same inputs, start
  in the same state and are reset in the first cycle.
- Every register of both copies is made an output (Yosys ``expose -dff``), and
  one assertion requires every output and every register of the two copies to
  agree in every cycle.
- The undefined bit of the mutated copy is replaced by a free value in every
  cycle (``setundef -anyseq``), so both readings of it are covered.
- A checker bound into each copy (``formal/mutants/dsy_mshr_src_fv.sv``)
  asserts that every occupied slot of the waiting-read lists, the read just
  taken from a list and every deferred half (``half_wait_q`` set) hold a
  source below NUM_SRCS. These are the invariants that the induction needs.
- The only assumption is that a read stored by an allocation or a merge
  (``ma_valid`` and ``ma_rd_valid``) comes from a source below NUM_SRCS
  (``ma_rd_src``). ``cmt_src`` is left free, because it also carries the
  slice's own sources, such as the repair (15), and the MSHR file only compares
  it. The MSHR checker ``dv/sva/mshr_sva.sv`` asserts the same rule on
  ``ma_rd_src`` in every simulation.

The proof is a k-induction of depth 2 from reset, solved by bitwuzla, because
yices had not finished the first step after ten minutes. Boolector, run by
hand on a mutant copy, had not finished the induction step after seven
minutes, where bitwuzla took three and a half in ``make mutants`` on the same
loaded machine. To show that the
miter can fail, we ran it as a bounded check with the source assumption and
the checker's assertions removed. It failed at step 5, after a read of source
11 was stored in the first cycle out of reset.

=========================  ===========  ==========================================  =======
Proof                      Kind         Result                                      Time
=========================  ===========  ==========================================  =======
``M11`` (32 MSHRs)         unbounded    proved equivalent                           277 s
=========================  ===========  ==========================================  =======

The time is from ``MUTANTS=M11 make mutants`` on the shared machine (load
average about 13 on 8 cores). Building the model took 67 s of it. The base case
then passed in 10 s and the induction step in 210 s, run side by side. In the whole ``make mutants`` run, with two
rows at a time, the same proof took 423 s.
