Host ownership protocol
=======================

The host caches lines of the slice's range and the slice tracks them in its
directory. The rules below were settled by model checking the protocol with
rumur before the directory was written (``make model``), and the directory
(``dsy_hod`` with the directory decision of the commit stage) is built to
them. The port-level view, with signal names, beats and commit-stream records,
is in the interface specification (section Host ownership channels).

Channels and messages
---------------------

There are four channels. Each one delivers its messages in order, and there is
no order between channels.

==========  =============  =====================  ==============================
Channel     Direction      Message                Fields
==========  =============  =====================  ==============================
Request     host to slice  ReadShared             line, transaction
Request     host to slice  ReadUnique             line, transaction
Write-back  host to slice  CleanEvict             line
Write-back  host to slice  DirtyEvict             line, 128 bytes of data
Write-back  host to slice  RecallAck              line
Write-back  host to slice  RecallAckData          line, 128 bytes of data
Write-back  host to slice  GrantAck               line
Recall      slice to host  RecallToInvalid        line
Recall      slice to host  RecallToShared         line
Grant       slice to host  GrantShared            line, transaction, data
Grant       slice to host  GrantExclusive         line, transaction, data
Grant       slice to host  EvictAck               line
==========  =============  =====================  ==============================

A line of data takes two 512-bit beats, with ``last`` on the second. Each beat
carries a poison bit per 64-bit word beside its data. Poison is part of the
data value, so it changes no rule below and no message or state of the
models.

Rules
-----

1. The host keeps at most one request per line outstanding. It acknowledges
   every grant with GrantAck on the write-back channel. It sends no request
   for a line while its evict of that line awaits EvictAck.
2. The slice sends no recall for a line until the latest grant of that line has
   been acknowledged. Without this rule a recall can overtake its grant on the
   other channel. The host then answers "not held", keeps the line when the
   grant arrives, and the directory no longer knows about an exclusive copy
   (the model finds this in a few steps with the rule switched off). A host
   request for a line whose latest grant is unacknowledged waits for that
   GrantAck too. The host may send the request as soon as the grant arrives,
   so it can overtake the GrantAck, and serving it would leave two grants
   behind one pending mark. The older GrantAck would then clear the mark, and
   a recall could overtake the newer grant.
3. The host answers every recall at once, whatever it has pending. It answers
   RecallAckData when it holds the line dirty, and RecallAck otherwise, also
   when it does not hold the line at all. A RecallToShared leaves a clean
   shared copy, and a RecallToInvalid leaves none.
4. A recall that crosses an evict needs no special case. The evict was sent
   first on the write-back channel, so the slice takes its data, then the
   RecallAck that says the line is not held completes the recall.
5. Write-back channel messages are completions. The slice takes them into a
   dedicated buffer and processes them in order. They never wait behind
   requests, and the buffer drains without help from the host because the
   write-back buffer drains to memory.
6. An operation of any kind on a line whose recall is outstanding waits for
   that recall (the directory and the recall record are looked up in the RAM
   stage). Without this rule a request for the victim of a directory eviction
   can be granted while the eviction's recall is still on its way, and the
   recall then takes the fresh copy without the directory knowing (found by
   the pipeline model). Since rule 12, the model with this rule switched off
   stops earlier: the request of the victim's line starts its fetch on the
   victim's entry, the answer hands that entry to the request that sent the
   eviction, and the request of the victim's line then waits for a directory
   entry after its fetch.
7. When a host request finds its directory set full, the slice recalls a victim
   entry to invalid and the request waits for that recall. The victim is never
   an entry with a recall outstanding or with an unacknowledged grant (rule 2
   would hold its recall back). The wait names a line that is not the
   request's own, so the ordering queue wakes recall waiters by directory set:
   the last record of every write-back channel message (a recall answer, a
   GrantAck or an evict, which may free an entry) wakes the waiters of its set,
   and a waiter woken for another line simply looks again.
8. Directory writes at commit and directory victim choices are forwarded to
   younger operations of the same set. Without forwarding two requests to one
   set in flight together both take the same way (review finding DR-5, found
   by the pipeline model with forwarding switched off). The victim is chosen
   in the commit cycle itself from the forwarded set, so forwarding the writes
   forwards the choices too.
9. The directory entry records an unacknowledged grant and an outstanding
   recall. An evict that arrives while its line's recall is outstanding
   therefore keeps the entry, marked as holding nothing, until the recall
   answer removes it. The recall channel keeps a second record of every
   outstanding recall (line and kind) in flops beside the directory, at most
   16 at a time, and frees it at the commit of the answer. The messages model
   keeps the same facts in separate variables.
10. A directory parity error loses the grant and recall bits of one entry, but
    never the recall record. An operation that meets the bad entry and whose
    line has a recall outstanding rebuilds the entry from the record, as
    exclusive with that recall, and waits for it. Without this rule the
    operation sends a second recall of the line while the first is
    outstanding. The proof of the directory decision found this on the first
    directory, after the rules above, and the messages model finds it at once
    with the rule switched off. The slice could then take the answer to the first recall for the
    answer to the second, and the host could end up holding the line with no
    entry. A recall in flight implies that no grant of the line is, because of
    rules 2 and 6, so the rebuilt entry is exact apart from its state, which is
    exclusive to be safe.

11. A host request that must bring its line in takes its directory entry at
    the commit that starts the fetch, as a pending entry: GPEND set and no
    host copy recorded. It keeps that entry through any later send-back or
    second fetch, and its grant turns it into an ordinary granted entry. The
    victim choice of rule 7 already passes over an entry with GPEND set, so no
    other request can recall or take it. Without this rule the entry that a
    directory eviction freed for the request can be taken by another request
    of the set during the fetch, the request must recall again after the fill,
    and for as long as the host keeps asking for new lines of the set it may
    never be granted. The pipeline model finds that steal at once with the
    rule switched off. A GPU operation of the line sees no host copy in a
    pending entry and sends no recall, and a write-back channel message leaves
    the entry alone, because the host holds nothing of the line until the
    grant.
12. The entry that a directory eviction frees goes to the request that sent
    it. The recall record keeps that request's line with the victim's recall,
    the request waits for that answer and takes no other entry meanwhile, and
    the commit of the answer writes the victim's entry as the request's
    pending entry of rule 11. Without this rule a request of another line of
    the set that issues between the answer and the waiter's retry takes the
    freed entry, the waiter recalls again, and this can repeat for as long as
    the host sends new requests of the set. The pipeline model finds it with
    the rule switched off, where a request sends a second directory eviction.

A GPU operation waits for the host as the architecture states: a sys-scope
read of an exclusive line recalls it to shared, a write or atomic of any scope
to a held line recalls it to invalid, and a gpu-scope read is served from the
slice's copy. Other operations never look at the host channel.

Models
------

``model/host_msgs.m`` models the messages: one host cache, two lines that share
a one-way directory set, in-order channels four deep, the host's requests,
writes, evicts and recall answers, and GPU sys-scope reads and writes at the
slice, with two GPU operations and one host write per run. It checks that the
directory records every host copy, that an exclusive host copy is exclusive in
the directory, that a shared copy and every sys-scope read return the latest
data, that no dirty data is lost, that a message a state does not expect is an
error, and that from every state every run can still finish (liveness). A host
request is served only when its line has no unacknowledged grant and no
outstanding recall, so the grant-pending bit always belongs to the line's only
unacknowledged grant.

``model/host_pipe.m`` models the tag pipeline cycle by cycle: four stages from
the RAM read to commit, an ordering queue of three entries with per-line order
and parking, a completion buffer issued first, the directory read in the RAM
stage and written at commit, and the forwarding of directory writes and of
recall events. A host request brings its line in before its grant: at its
first commit with an entry to take it takes the entry as pending and waits
for the fill, and the line may be replaced before the grant, after which the
request fetches again. The host acknowledges every grant with a GrantAck on
the completion path. Recall waiters are woken as the queue wakes them, by
directory set: the last record of every completion (an evict, a recall answer
or a GrantAck) wakes every waiter of the set, and a waiter whose recall is
still outstanding parks again. A request that finds the set full of a pending
entry waits for that wake-up too. The model checks the directory against the
host's copies, one operation per line between issue and commit, that a
pending entry belongs to a fetching request of its line that the host does
not hold, that a request that has fetched never waits for a directory entry,
that a host request sends at most one directory eviction, and that every run
can finish.

The messages model also covers a directory parity error when its constant
``PARITY_ERRORS`` is 1 (``make model`` runs it as ``host_msgs_parity``). The
error may hit the directory entry at any time. The first GPU operation or host
request of the set that meets the bad entry drops it, with the grant and
recall bits it held. When the operation's line has a recall outstanding in the
record, the entry is rebuilt from the record and the operation waits for that
recall. Otherwise the operation recalls its own line to invalid before it goes
on. The line whose entry was lost is left out of the ownership checks from the
error until its entry is rebuilt, or until a recall of it sent after the error
has been answered. It stays out for the rest of the run when that recall went
out while a grant of the line was still on the grant channel, because the
recall can then overtake the grant and the host keeps the line with no entry,
as the specification accepts, and when an operation of the other line met the
bad entry first, which forgets the line. Every other line is checked as
without the error. The rule of one recall per line is checked for every line,
lost or not, at every step, as an invariant over the recall and write-back
channels and as an assertion wherever the slice sends a recall. This run uses
channels of 5 messages, because the error recall on top of the other messages
can fill a channel of 4 (the write-back channel with a GrantAck and a
CleanEvict of each line and the answer to the error recall).
``host_msgs_parity_no_rebuild`` runs it with rule 10 switched off and expects
the second recall.

Both models leave out the data array, the MSHRs and the write-back buffer,
message payloads other than a small data value, and more than one host agent.
They also leave out the recall-wait pool of the ordering queue. The pool only
moves a waiting entry from its partition's queue quota to a separate count,
and neither model has partitions or quotas. It changes no issue order and no
wake-up, and nothing waits on the pool's room, because an entry that finds the
pool full simply waits in its quota. The messages model has no fetches and so
no pending entries, which the pipeline model covers. The pipeline model has no
parity errors
and no separate recall record, because dropping or rebuilding an entry is an
ordinary directory write that the forwarding already covers, and without an
error the record agrees with the recall bits of the directory. The messages
model finishes in about 5 seconds and the pipeline model in about 30 seconds
(about 77,000 and 290,000 states), and the parity run in under a minute on a
loaded machine (about 870,000 states). ``make model`` also runs each model
with one of its rules switched off and expects the counterexample, so the
rules above stay justified. Rule 12 is switched off in
``host_pipe_entry_at_retry``, where the request of the victim's line issues
again right after the answer, takes the freed entry, and the first request
sends a second directory eviction. For this rule the pipeline model now keeps
an evict that crossed a recall as rule 9 says, and picks no victim whose recall
is outstanding, as rule 7 says. Before, the evict freed the victim's entry
ahead of the answer, and a request could pick the same victim twice. Rule 11 is switched off in
``host_pipe_entry_at_grant``, where a second request takes the free entry
during the first one's fetch and the first then meets a full set after its
fill. Without forwarding, the pipeline model now stops at the same assertion,
because a younger request that read the set before the older one took its
pending entry takes the same way.

Counterexamples as tests
------------------------

Each counterexample is kept as a directed test case in ``dv/tests/cases``:
``host_recall_before_grant_ack.txt``, ``host_directory_set_race.txt``,
``host_request_under_recall.txt``, ``host_entry_steal_at_fetch.txt`` and,
from the parity runs,
``host_parity_recall_over_grant.txt`` and ``host_parity_second_recall.txt``.
The proof of the directory decision (``formal/hod``) adds
``host_request_before_grant_ack.txt``. The forwarding case is also run at unit
level (``hod/dir_forward`` and ``hod/dir_one_set``). The top-level tests that
replay the cases drive the host agent model of the top-level testbench and are
listed in the known-issues file until they run.
