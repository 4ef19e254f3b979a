Protocol models
===============

We check the coherence protocol and the SLC tag pipeline with two Murphi
models before their RTL is written. Both live in ``dv/murphi`` and are checked
with rumur, whose generated C is compiled with ``-O2 -mcx16``. ``make model``
builds and runs every configuration below and fails on any error, deadlock,
liveness failure or a run past five minutes. It is not part of CI.

Message model
-------------

``shn_messages.m`` models three clusters, one I/O requester and two lines at
the home node. A cluster holds each line in I, SC, UC or UD and has at most one
request outstanding. The home keeps one snoop filter entry, shared by both
lines so that they contend for it, with a presence bit per cluster and the
unique flag. It also keeps an SLC line (valid, dirty, data) and a memory copy
per line, one exclusive monitor per cluster, and one hazard chain per line.
The chain holds the requests for its line in arrival order, and only its head
acts. The head takes one deciding pass that writes the final SF state and sends
its snoops, responses and data, then retires once every snoop response, write
data and CompAck it waits for has arrived.

The four channels are credited and independent, and nothing in the protocol
may depend on the order of two flits, not even two flits between the same pair
of nodes on the same channel. We therefore give every message its own slot,
indexed by node, line and kind, and let any filled slot be delivered next.
The protocol never has two messages of one kind in flight for one node and
line, and the model asserts this whenever it fills a slot. Credits are not
modelled, because the receive buffers of RSP and DAT always accept and the
model has no REQ retry.

The cluster requests are ReadShared, ReadClean, ReadUnique, CleanUnique,
MakeUnique, Evict, WriteBackFull, WriteBackPtl, WriteCleanFull,
WriteEvictFull, and the exclusive ReadShared and CleanUnique. The I/O
requester sends WriteUniqueFullStash, WriteUniquePtlStash, WriteUniqueFull,
WriteUniquePtl, WriteNoSnpFull, WriteNoSnpPtl, CleanShared, CleanInvalid,
MakeInvalid, AtomicStore and AtomicLoad, one at a time, and may cancel the data
of a partial write. AtomicSwap and AtomicCompare send the same messages as
AtomicLoad, so the model has AtomicLoad stand for them. A cluster may also drop
a clean line silently and store to a line it holds UC. After MakeUnique it
writes the whole line at once. Snoops may find a cluster that
has lost the line, or one whose own request for the line is still in flight,
which is how a copy-back ends up with its data marked invalid and how a
back-invalidation races a request from the same cluster. A pass that needs the
SF way for its line while the other line holds it back-invalidates that entry,
but only when no tracker at all waits on the victim line.

Data is kept as its age: 0 is the last write and 1 is any older value. A
store or an I/O write makes every other copy in the caches, the SLC, memory and
the messages in flight old. This is as strong as a version counter for the
check that every read returns the last write, and it keeps the state small.
A partial write and an atomic merge new bytes into an old line, so the result
is current only if that old line was. The model therefore gives the result the
age of the old line it picked, which checks that the node picks the right one.
WriteBackPtl is the exception: its data is treated as a whole line, so only its
placement is checked.

Every state and message combination the protocol does not define is an
assertion failure. The invariants are:

* single writer or many readers for each line;
* every cluster copy, and the data of every completed read, is the last write;
* SF inclusion: every cluster copy is present in the SF entry or has an
  invalidating snoop on its way;
* a UC or UD copy is the unique SF holder, or has a snoop on its way;
* while a cluster holds a line UC or UD the SLC holds no copy of it;
* an atomic reads a current old line;
* when CleanShared or CleanInvalid completes, memory holds the last write (or,
  for CleanShared, a cluster holds it UD again);
* an exclusive CleanUnique passes only if no other requester has written the
  line since the cluster's exclusive read;
* no deadlock (rumur's stuttering check).

Eleven runs check the message model, each with part of the requests, because
all of them together run past the time limit. Every run has silent drops and
stores, and all but ``messages_excl`` and ``messages_atomics`` have ReadShared. ReadClean and the plain
ReadShared beside the exclusive requests are in the model but in no run.

.. list-table::
   :header-rows: 1

   * - run
     - DCT
     - further requests
   * - ``messages_dct``
     - on
     - CleanUnique, ReadUnique, WriteBackFull
   * - ``messages_stash``
     - on
     - CleanUnique, WriteBackFull, WriteUniqueFullStash
   * - ``messages_excl``
     - off
     - exclusive ReadShared and CleanUnique only
   * - ``messages_evict``
     - on
     - CleanUnique, Evict, WriteEvictFull, SLC write-back of an idle dirty line
   * - ``messages_copyback``
     - on
     - WriteBackFull, WriteBackPtl, WriteEvictFull
   * - ``messages_clean``
     - off
     - MakeUnique, WriteCleanFull
   * - ``messages_writes``
     - off
     - WriteCleanFull, WriteUniqueFull, WriteUniquePtl, WriteNoSnpFull, WriteNoSnpPtl,
       with and without cancelled data
   * - ``messages_cmo``
     - off
     - WriteCleanFull, CleanShared
   * - ``messages_inval``
     - off
     - WriteCleanFull, CleanInvalid, MakeInvalid
   * - ``messages_atomics``
     - off
     - exclusive ReadShared and CleanUnique, AtomicLoad
   * - ``messages_stash_ptl``
     - off
     - CleanUnique, WriteUniquePtlStash with and without cancelled data

Tag pipeline model
------------------

``shn_tag_pipe.m`` fires one rule per clock for the pipeline and lets the
environment act between clocks: a free tracker takes a request for any line, a
tracker that has had its pass retires, the oldest write-back queue entry
completes, and a back-invalidation's snoops come back. It has two sets of two
ways, three trackers, four lines (three in set 0, one in set 1), a write-back
queue of one entry and one SF way a set. Lines 0 and 2 are written (their fill
is dirty), the others are read.

Passes run through four stages. Arbitration puts one pass into the issue
register, replays first, oldest first, then first passes, oldest first. This
is the order the node had when the model was written. The node now issues
completing passes first, then the passes of flush trackers, then replays and
first passes together, oldest first, and the model was not changed to match
(see What the models leave out). P0 takes the register's pass unless its set
is in P1, P2 or P3, and the register then keeps it and blocks the others, as
in the node. P0 reads the tag bank and
the SF bank, P1 carries the read data, P2 compares, builds the locked-way mask
from the lock table, picks the victim and searches the write-back queue, and
P3 searches the hazard CAM for the victims, decides, records the locks and
writes both rows. Both sets share one single-port tag bank, and each set has
its own SF bank, as the SF has twice the banks of the tags. Every bank has a
one-row write buffer that drains in a cycle in which the bank is not read and
that feeds a read of its set. Victims are the lowest-numbered unlocked way,
invalid ways first. P3 searches the hazard CAM for the victim's line among the
trackers that are older than the pass or have had their pass, and a match puts
the pass to sleep until that tracker has had its pass. A pass whose line is in
the write-back queue, or that finds every way locked, also sleeps until the
entry completes or a lock in its set is released, and a full write-back queue
makes the pass replay.

The SF row holds one line and a version number that each writing pass
increments, and every deciding pass hits the SF or allocates its line there,
so that the requester then holds the line. The SF way is locked by the
tracker that decided on it. An SF victim goes through the same victim search
as an SLC victim. When it is taken, a back-invalidation is placed in front of
the victim line's chain, and the line's head, which the search has shown to
be younger and undecided, sleeps behind it. Should the head's pass already be
in the issue register or the pipeline, it is replayed at P3 because its tracker
no longer heads the line. The line's other trackers stay behind the head, and
a new request links behind the tail, or behind the back-invalidation if the
line has no tracker. Once the snoops are back the clusters no longer hold the
line, and the head wakes.

The properties are:

* no victim is a line that a tracker holds (has had its pass for);
* a locked way holds its tracker's line, and a locked SF entry its tracker's
  line;
* no miss goes ahead while its line is in the write-back queue;
* a pass never reads a stale tag or SF row, checked at P2 against the rows
  left by the last completed pass;
* SF inclusion: a line that clusters hold has its SF entry or a live
  back-invalidation;
* a head whose pass misses the SF finds no cluster copy of its line, so it
  is never served data that a cluster has overwritten;
* no pass decides while a back-invalidation of its line lives, and a
  displaced head waits for its own line's back-invalidation;
* the tag write buffer never overflows;
* every tracker can always still get its pass (a rumur liveness property), and
  no tracker replays more than three times, where a sleep on the tracker of its
  victim line counts as a replay.

Results
-------

Each run below passed with no error and no deadlock and, for the pipeline,
every liveness property proved, on the models as they are now. The verifiers
come from rumur 2025.02.02. The runs were taken by ``make model`` with the
verifiers built for three threads (``RUMUR="rumur --threads 3"``), on an
eight-core machine shared with other jobs, so the times vary from run to run and
are not a measure of the model alone. The ``tag_pipe`` run is near the five
minute limit, and a heavily loaded machine can push it past. With AtomicStore
beside AtomicLoad, ``messages_atomics`` ran past the limit once on a loaded
machine and passed once (2,013,537 states in 257 s), so the run leaves
AtomicStore out, which sends the same messages up to its Comp.

.. list-table::
   :header-rows: 1

   * - run
     - states
     - rules fired
     - time
   * - ``messages_dct``
     - 947,761
     - 4,225,338
     - 52 s
   * - ``messages_stash``
     - 1,625,402
     - 7,619,732
     - 81 s
   * - ``messages_excl``
     - 505,982
     - 2,009,346
     - 30 s
   * - ``messages_evict``
     - 1,736,611
     - 7,408,827
     - 105 s
   * - ``messages_copyback``
     - 579,554
     - 2,279,105
     - 46 s
   * - ``messages_clean``
     - 680,327
     - 3,064,421
     - 60 s
   * - ``messages_writes``
     - 1,121,632
     - 5,279,940
     - 80 s
   * - ``messages_cmo``
     - 976,601
     - 4,266,569
     - 55 s
   * - ``messages_inval``
     - 705,874
     - 3,182,105
     - 35 s
   * - ``messages_atomics``
     - 1,257,670
     - 5,425,814
     - 51 s
   * - ``messages_stash_ptl``
     - 986,861
     - 4,953,472
     - 48 s
   * - ``tag_pipe``
     - 3,920,173
     - 11,125,689
     - 279 s

Runs with more requests did not finish in five minutes. The new runs were cut
down until they did, as follows.

* ``messages_copyback`` lost CleanUnique, and MakeUnique and WriteCleanFull
  moved to ``messages_clean`` (580,000 states without an error when it was
  stopped).
* ``messages_clean`` lost DCT and WriteBackFull.
* ``messages_writes`` and ``messages_cmo`` lost DCT, ReadUnique and
  WriteBackFull, and CleanInvalid and MakeInvalid moved from ``messages_cmo``
  to ``messages_inval``.
* ``messages_atomics`` lost WriteBackFull, the plain ReadShared and
  AtomicStore (840,000 states without an error when it was stopped with the
  first two still in).
* ``messages_stash_ptl`` lost DCT and WriteBackFull.

The findings below can be seen again by setting a switch at the top of a
model: ``STASH_FIX`` to false in ``messages_stash`` (finding 12),
``SLEEP_RECHECK`` to false (finding 17, a deadlock after 441,268 states),
``SF_FRONT`` to false (finding 18, SF part, 38,983 states) and both
``VICTIM_WAIT`` and ``VICTIM_OLDER_ONLY`` to false (finding 20, the replay bound
after 598,961 states) in ``tag_pipe``, ``BACK_INV_FIX`` to false in ``messages_clean``
(finding 23, 43,572 states), ``CLEAN_SHARED_FIX`` to false in ``messages_cmo``
(finding 24, 118,291 states) and ``UNIQUE_GRANT_FIX`` to false in
``messages_atomics`` with ``READ_SHARED_EN`` and ``ATOMIC_STORE_EN`` set
(finding 28, 2,303,929 states).

``VICTIM_OLDER_ONLY`` false alone shows the SLC part of finding 18 again.
The run ``tag_pipe_all_victims`` in ``dv/murphi/model.mk`` sets it, is not
part of ``make model``, and is run with ``make model
MODEL_RUNS=tag_pipe_all_victims``, which must fail. In three runs it stopped
on the replay bound after 1,267,410 to 1,722,505 states, in 34 to 50 s. The
count varies from run to run because the verifier runs three threads.

Since finding 19 a match on an undecided tracker of the victim line puts the
miss to sleep until that tracker's pass instead of replaying it, so a sleep
must count against the replay bound, or the following loop is missed.
The miss picks line 0 as its victim, a new tracker for line 0 arrives before
P3, and the miss sleeps on it. The new tracker has its pass and retires, the
miss's next pass picks line 0 again, and the next new tracker for line 0
arrives before that pass reaches P3. No step replays, and the liveness property holds, because rumur
only checks that a pass can still be reached from every state, and it can
whenever new requests stop. A sleep on the victim's tracker now counts as a
replay. With ``VICTIM_OLDER_ONLY`` set, such a sleep waits only for an older
tracker, so the bound still holds.

What the models leave out
-------------------------

* At most two requests are in flight at once (cluster and I/O requests
  together), and a cluster has one. Races among three requests, such as two
  requests and a back-invalidation on both lines at once, are not explored.
* Silent drops and the SLC write-back of an idle dirty line happen only while
  nothing is in flight. A drop that races a snoop looks the same to the
  snoop as a drop just before it (the answer is I), so the DCT fallback and
  the stale presence bits are still reached.
* CompAck reaches the home in the same step as the data reaches the
  requester. The model has a switch (``ACK_IN_FLIGHT``) that sends it as a
  message of its own, but the runs leave it off for size.
* No run has every request. The table above gives what each run leaves out.
* REQ retry, credits, QoS, tracker and line buffer limits.
* ReadOnce, ReadNoSnp, poison and errors.
* Writes, CMOs and atomics come from the I/O requester only. A cluster's own
  atomic, which snoops the cluster itself and keeps its monitor, is left to the
  testbench. AtomicSwap and AtomicCompare are stood in for by AtomicLoad, and a
  UC holder answers SnpUnique without data, so an atomic never takes its old
  line from clean snoop data.
* WriteNoSnp is sent only while no cluster holds the line, and clusters send no
  request for the line while it is in flight. Otherwise the write would make
  cluster copies stale, which is allowed for WriteNoSnp but breaks the check
  that every copy is current.
* After MakeInvalid the model takes memory's copy as the current line, because
  the discarded dirty data is lost by definition.
* WriteBackPtl data is a whole line in the model (see above).
* No run that passes has the plain ReadShared beside the exclusive requests,
  which is what finding 28 needs. The fix for it was therefore checked only up
  to the time limit (840,000 states without an error, with WriteBackFull as
  well), and the finding itself is shown by its switch.
* The SLC in the message model has room for both lines, so it never evicts
  one for the other. An idle dirty SLC line may be written back at any time.
  Back-invalidation data always goes to memory.
* The write-back queue in the message model is instantaneous, so a dirty victim
  reaches memory in the pass that evicts it. The pipeline model checks the
  ordering against the queue.
* The pipeline model's write-back queue has one entry and keeps none for
  back-invalidations, and its back-invalidation carries no data. The node keeps
  the last free entry for back-invalidations, gives it to waiting
  back-invalidations in turn, lets a waiting one sleep until a release or its
  turn, and holds a back-invalidation's dirty data while the queue holds an
  earlier write of its line. These are checked in simulation only (review
  rows 36 to 45).
* The pipeline model issues replays ahead of first passes. The node issues
  replays and first passes together in age order, because with replays first
  three or more misses of one full SF set could keep an older tracker's first
  pass out for good (review row 55). The case found takes four trackers, one
  more than the model has, and the model was not run with the node's order.
* The pipeline model has no RRIP, no partitions or way groups, no completing
  passes, no flush passes and no scrubber. Its SF has one way a set and its
  requesters hold a line from the deciding pass on, with no data. It has room
  for one back-invalidation, and a pass that needs a second one sleeps until
  the first retires, where the node takes another tracker. A back-invalidation
  does not block an SLC victim in the model, and line buffers are not
  modelled, so the return of a displaced head's buffer is checked in
  simulation only.
* Neither model covers more than three clusters, two lines or three trackers.

Decisions and findings
----------------------

The table lists what we had to decide where the architecture and the
protocol decisions left it open, and what the checker found. Every finding has
a directed case in ``dv/tests/cases`` (files ``murphi_*.yaml``), and the fix is
in the model.

.. list-table::
   :header-rows: 1
   :widths: 4 10 60 26

   * - #
     - kind
     - rule
     - case
   * - 1
     - decision
     - Channels are unordered, even between one pair of nodes. The protocol
       relies only on the hazard chain and on CompAck.
     -
   * - 2
     - decision
     - Every CompData and every Comp to a CleanUnique expects CompAck, and the
       tracker retires only after it, so a later snoop cannot overtake the
       grant. Evict and copy-backs take no CompAck.
     -
   * - 3
     - decision
     - CleanUnique from a cluster that is not present in the SF gets Comp with
       resp I, with no snoop and no SF change. The cluster stays I and must
       send ReadUnique to write.
     -
   * - 4
     - decision
     - An exclusive CleanUnique whose monitor no longer holds the line gets
       Comp with resp SC and resp_err OK and changes nothing. A passing one
       gets Comp UC with EXOK, and its monitor is cleared.
     -
   * - 5
     - decision
     - CleanUnique finding the SLC line dirty writes it to memory through the
       write-back queue and drops it, and grants UC. Dirtiness is not passed on
       a dataless grant.
     -
   * - 6
     - decision
     - Exclusive reads are never forwarded. Forwarded CompData cannot carry
       EXOK, so an exclusive read with a unique holder sends SnpShared and the
       node sends CompData with EXOK.
     -
   * - 7
     - decision
     - When a forwarding snoop comes back without forwarding, ReadShared and
       ReadClean are granted SC from the SLC or memory, matching the SF state
       already written. ReadUnique is granted UD if the SLC line was dirty,
       else UC, and the SLC line is dropped.
     -
   * - 8
     - decision
     - A copy-back whose data carries resp SC or UC (the line was shared by a
       snoop while the request waited) is a clean eviction. It fills the SLC
       clean unless the SLC already holds the line dirty, and clears the
       requester's presence bit. Data marked I changes nothing.
     -
   * - 9
     - decision
     - A UC holder answers SnpUnique and SnpCleanInvalid without data. Only a
       UD holder returns data.
     -
   * - 10
     - decision
     - An SF entry whose presence vector becomes empty is invalidated by the
       same pass, so it never needs a back-invalidation.
     -
   * - 11
     - decision
     - WriteUniqueFullStash sends DBIDResp and SnpMakeInvalid to every present
       cluster from its first pass and writes the SF entry as the target alone,
       unique. Once the data and every snoop response are in, the write is
       ordered and SnpStash goes to the target. An accepting target gets
       CompData UD from the node and returns CompAck. A target that is not in I
       or has a request pending on the line declines.
     -
   * - 12
     - finding
     - A declined stash left the target's presence bit set. A CleanUnique
       from that target, which had lost the line to the stash's
       SnpMakeInvalid, then passed the holder test and was granted UC without
       data. Fix: the completing pass of a declined stash fills the SLC dirty
       and clears the target's presence bit.
     - ``murphi_stash_decline_clean_unique``
   * - 13
     - decision
     - An SF allocation whose victim line has any tracker in the hazard chain
       replays. Back-invalidation data goes to memory.
     -
   * - 14
     - decision
     - The tag bank write buffer holds one row. It drains in any cycle in which
       the bank is not read, and P0 reads past a full buffer only when P1 to
       P3 are empty, so a P3 write never finds it full with another set.
     -
   * - 15
     - decision
     - The same-set interlock compares the P0 candidate with P1, P2 and P3,
       because the P3 write lands at the end of its cycle and has no bypass to
       a read in that cycle. A held candidate lets the next one in arbitration
       order go.
     -
   * - 16
     - decision
     - A pass that finds its line in the write-back queue, or every candidate
       way locked, sleeps until an entry completes or a lock in its set is
       released, rather than replaying every few cycles. A full write-back
       queue still replays.
     -
   * - 17
     - finding
     - Lost wake-up. A pass saw its line in the write-back queue at P2, the
       entry completed before P3, and the pass then went to sleep waiting for
       a completion that had already happened. The same holds for a lock
       released between P2 and P3. Fix: P3 checks the condition again and
       replays if it has cleared.
     - ``murphi_pipe_wbq_lost_wakeup``
   * - 18
     - finding
     - Starvation of a miss by younger requests to its victim. With every other
       way locked, each new tracker for the victim line arrived between P2 and
       P3 of the older miss, matched the victim search, passed with a hit and
       retired, and the miss replayed again. Replaying oldest first does not
       help, because the younger tracker needs its first pass. Fix: the victim
       search matches only trackers older than the pass or that have had their
       pass. A younger tracker's first pass reads the set after the eviction
       (interlock) and misses. For an SF victim that is not enough, because a
       back-invalidation queued behind the younger tracker would let its pass
       find no SF entry while clusters still hold the line. The node therefore
       puts the back-invalidation at the head of the line's chain, and replays a
       pass of the displaced head that was already on its way. The pipeline
       model checks both parts. With ``SF_FRONT`` false the back-invalidation
       links behind the younger read, whose pass then misses the SF while a
       cluster still holds the line.
     - ``murphi_pipe_victim_younger_stream``,
       ``murphi_pipe_sf_victim_younger_read``,
       ``test_pipe_cases.py::victim_busy_replay_under_new_requests``
   * - 19
     - decision
     - A pass whose victim matches an older tracker that has not had its pass
       sleeps until that tracker's pass, instead of replaying. For the SF this
       means a back-invalidation may also take a victim whose line has only
       younger waiting trackers, and those must then wait behind the
       back-invalidation in the hazard chain. The message model does not cover
       this case (it replays while any tracker waits on the victim line).
     -
   * - 20
     - finding
     - Review finding 1 comes back as a livelock. With the victim search
       matching every tracker and a match replaying, a miss whose victim is the
       line of a younger tracker that has not had its pass replays at once,
       because replays win arbitration over first passes, and the interlock
       then holds the younger first pass behind it, every time. Fix: as in row
       18, since the younger tracker no longer blocks the victim.
     - ``murphi_pipe_victim_replay_livelock``
   * - 21
     - decision
     - A copy-back's deciding pass removes R from the SF entry (WriteCleanFull
       keeps it) before R has seen CompDBIDResp. R still holds the line then,
       but no later request for the line can act before the copy-back retires,
       so nothing can snoop it. The model allows a copy without SF presence
       while CompDBIDResp is on its way.
     -
   * - 22
     - decision
     - The way that a copy-back's deciding pass places is only a placeholder
       until the data arrives, and the hazard chain keeps every other request
       for the line away from it. Data in state I invalidates an allocated way
       and restores a hit line's dirty bit.
     -
   * - 23
     - finding
     - A back-invalidation wrote the dirty data of a cluster to memory while the
       SLC still held the older copy that WriteCleanFull had left there. The
       next read found no SF entry and was served the old copy from the SLC.
       Fix: dirty back-invalidation data is written into the SLC line when the
       SLC holds the line (``BACK_INV_FIX``).
     - ``murphi_write_clean_back_invalidation``
   * - 24
     - finding
     - CleanShared sent the dirty data of a UD holder to memory and left the
       SLC line, which WriteCleanFull had left there and which the holder had
       since overwritten, clean with its old data. After the holder dropped the
       line silently, a read was served the old SLC copy. Fix: the snoop data
       also replaces the data of the SLC line (``CLEAN_SHARED_FIX``).
     - ``murphi_write_clean_clean_shared``
   * - 25
     - decision
     - A partial write merges into the dirty snoop data, else the SLC line, else
       memory, and an atomic takes its old line from any snoop data first. The
       model gives the merged line the age of the line it merged into, so a
       wrong choice shows as a stale read.
     -
   * - 26
     - decision
     - A WriteUniquePtlStash whose data is cancelled is not offered. Dirty snoop
       data is kept in the SLC and the target's presence bit is cleared, as for
       a decline, for the reason of finding 12.
     -
   * - 27
     - decision
     - The exclusive property is checked from the moment the exclusive read's
       data arrives, not from its deciding pass. A store by the unique holder
       that lands before the holder answers the read's snoop is seen by the read
       and does not break the exclusive sequence.
     -
   * - 28
     - finding
     - A cluster lost its line to a back-invalidation during its exclusive
       sequence and kept its monitor. Another cluster's ReadShared was then
       granted UC, it wrote the line without asking the node again, and the
       first cluster's exclusive CleanUnique still passed. Fix: a ReadShared
       granted UC clears every other monitor on the line
       (``UNIQUE_GRANT_FIX``). An Evict in place of the back-invalidation
       leads to the same case.
     - ``murphi_unique_grant_monitor``
