Serchio-HNF design
==================

The node is built around one tag pipeline that decides everything about a request in a single
pass. A request comes in on the mesh REQ channel, gets one of 64 trackers, waits in the hazard
chain of its line until it is the oldest request for that line, and then asks for a pipeline pass.
The pass reads one SLC tag set and one snoop-filter set, works out the whole plan (snoops, data
source, grant, new SF entry, SLC fill and victim), writes both sets back and hands out commands to
the data array, the snoop engine, the memory interface and the response unit. Those units report
back to the tracker, which retires once every part is done. A second pass is needed only when the
outcome depends on a snoop answer or on write data, or when the first pass had to wait for a
resource (a replay).

What the ports and registers show is specified in the interface specification.

::

      mesh REQ ─► ingress ─► POC queue (64 trackers, hazard CAM, locks) ◄─────────────┐
                    │ RetryAck,        │ pass requests                                │ done
                    │ PCrdGrant        ▼                                              │
                    │            tag pipeline ◄──► snoop filter (16 banks)            │
                    │            (SLC tags, 8 banks, decide, victims)                 │
                    │              │        │          │                              │
                    ▼              ▼        ▼          ▼                              │
      mesh RSP ◄── data buffers ◄─ SLC data  snoop     memory interface ──► mem REQ/DAT
      mesh DAT ◄──  and responses  array     engine    (map, write-back queue)        │
                    ▲              (ECC,      │ SNP     ▲                             │
      mesh RSP/DAT in ──────────►  scrub)     ▼         └── mem RSP/DAT in            │
                                           mesh SNP                                   │
             atomics and monitors, partitioning, power controller, configuration ─────┘

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Unit
     - Module
     - Job
   * - Link ends
     - ``shn_link_rx``, ``shn_link_tx``, ``shn_mem_req_tx``, ``shn_link_watch``,
       ``shn_link_catch``
     - Receive buffers with credit return and link-up, outbound credit counters, the catch of a
       link-up fall while ``clk_i`` is stopped, and the watch for a partner's reset. They sit on
       the free-running clock so that nothing is lost while units are gated.
   * - Request ingress
     - ``shn_req_ingress``, ``shn_retry_table``
     - Decode, tracker allocation in the cycle a request reaches the buffer head, RetryAck, the
       retry table and PCrdGrant, the four reserved trackers, back-invalidation allocation.
   * - POC queue
     - ``shn_poc_queue``, ``shn_trk_entry`` (with ``shn_trk_plan``, ``shn_trk_done``,
       ``shn_trk_steps``, ``shn_trk_place`` and ``shn_trk_pkg``), ``shn_hazard_cam``,
       ``shn_poc_issue``, ``shn_poc_arb``, ``shn_poc_mux_arb``, ``shn_age_matrix``
     - The trackers and their state machines, the same-line chains, the way locks, and the
       schedulers towards the pipeline, snoops, memory and responses.
   * - Tag pipeline
     - ``shn_tag_pipe``, ``shn_tag_compare``, ``shn_rrip_victim``, ``shn_pipe_commit``,
       ``shn_pipe_decide``, ``shn_bi_turn``, ``shn_set_array``, ``shn_set_bank``,
       ``shn_set_ctrl``, ``shn_set_rd_mux``
     - One pass a cycle: tag read, compare, decision, victim choice, write-back. Also array
       initialization after reset, flush passes and scrub passes. ``shn_tag_pipe`` holds P0 to P2
       and ``shn_tag_compare`` the compare, victim and flush choice of P2. ``shn_pipe_commit``
       makes the decision, the write-back and the side requests of P3 and registers the result
       for P4, and ``shn_bi_turn`` keeps the back-invalidations' turns for the last write-back
       queue entry.
   * - Snoop filter
     - ``shn_snoop_filter``, ``shn_sf_lookup``
     - The SF rows, compare and NRU victim, merged into the pipeline's stages.
   * - SLC data array
     - ``shn_slc_data``, ``shn_slc_hit_path``, ``shn_slc_lb_engine``, ``shn_slc_rd_pipe``,
       ``shn_scrubber``, ``shn_slc_data_err``, ``shn_slc_data_pkg``, ``shn_secded_pkg``
     - Sixteen RAMs with each group's ways rotated over its four, SECDED, poison, the hit path
       with per-RAM waiting, the buffer path, fills, the patrol scrubber and the ECC error reports.
   * - Snoop engine
     - ``shn_snoop_engine``
     - Sends one snoop flit a cycle round robin between trackers, counts the answers and reports
       one summary per tracker from a registered pick (see Trackers). It judges each snoop data
       beat, and only a beat it accepts is written into a line buffer.
   * - Memory interface
     - ``shn_mem_if``, ``shn_mem_pick``, ``shn_mem_rd_arb``, ``shn_mem_wdat``, ``shn_wbq``,
       ``shn_mem_map``, ``shn_mem_map_pick``
     - Address map, DMT and node reads, the 16-entry write-back queue, per-node credits and the
       partition bandwidth arbiter.
   * - Data buffers and responses
     - ``shn_data_buf``
     - 32 line buffers, partial-write merge, RSP-out and DAT-out arbitration, the tracker check of
       inbound RSP and DAT flits, CompAck and write data routing to the trackers.
   * - Atomics
     - ``shn_atomics``
     - The far-atomic ALU (four stages, at most one 32-bit carry chain in each) and the 32 exclusive monitors.
   * - Partitioning
     - ``shn_partition``
     - Way masks, capacity limits, occupancy and bandwidth limits of the 64 partitions.
   * - Power controller
     - ``shn_power_ctrl``
     - Unit clock enables, the Q-channel, way-group flush and power states.
   * - Configuration
     - ``shn_cfg_regs``
     - The APB registers, error records, interrupts and event counters.

Pipeline
--------

Tags and SF entries are kept one set to a RAM row, in single-port RAMs banked by set (set modulo 8
for the SLC tags, set modulo 16 for the SF). Almost every pass writes its set back, so each bank
has a small write buffer that drains when the bank is not being read, and a read of a row with a
buffered write takes the buffered row. Each bank, with its buffer, its forwarding and its RAM, is
one ``shn_set_bank``, so that the layout can take a bank alone. The ``shn_set_array`` around the
banks holds what they share in two more modules. ``shn_set_ctrl`` has the initialization walk,
the write register and the count of reads in flight that decides whether a read is accepted, and
``shn_set_rd_mux`` selects the row of the bank read in the cycle before. The snoop filter keeps its
compare, NRU victim choice and row update in ``shn_sf_lookup``, beside its set array. We split
them this way because the SF array alone is far too large for one layout, and each part can be
laid out and timed on its own. The rows are registered at the
end of P1, the compare and the victim choice take P2, and the decision is made in P3. The updated
rows are registered once and enter the write buffers in the next cycle (P4), because the decision
is too deep to be merged into a buffer row in the same cycle. The result goes to the trackers in P4
too, from a register, because the decision and the exclusive-monitor check do not fit in one cycle
together with the fan-out to 64 trackers.

The exclusive-monitor check of a pass is made while the pass is in P2, and its answer is
registered into P3 with the rest of the lookup. The P2 line is compared with the monitors as they
will stand after the update of the pass in P3 (a monitor that P3 sets holds the P3 line), so the
answer is exactly the one a check in P3 would give, and the decision starts from a register
instead of from a 32-way line compare.

The compare itself is registered in the atomics unit. It takes the P1 line against the monitors
as they stand after the update of the current cycle, and the pipeline applies the next cycle's
update when the pass is in P2. This relies on P1 and P2 advancing together, which they do because
no stage after P0 stalls. The assertion ``a_p1_p2_together`` in the tag pipeline checks that the
pass in P2 is the one whose line was compared in the cycle before and that it moves on to P3.

A younger pass to a set that an older pass in P1 to P3 will write waits in P0 until the older
pass has left P3. It may then read the set while the older pass is in P4, and it still gets the
new row, because the buffer is searched in the cycle after the read, when the write has reached
it. The lock that the older result records is in place by then as well, since the trackers take
the result in P4 and the younger pass compares locks in P1. This interlock costs well under 1%
of passes with hashed set indexes and keeps the decision free of a same-cycle forwarding path,
which would not close at 2.5 ns.

The POC queue offers one tracker pass a cycle. Completing passes go first (a back-invalidation's
only pass is a completing one), then the passes of flush trackers, both oldest tracker first, and
then replays and first passes together, taking turns between the oldest tracker and a round robin
over tracker numbers (``pass_rr_turn_q``). The pipeline takes a tracker pass ahead of the flush walk,
which goes ahead of the scrubber, but the flush walk or the scrubber takes the slot once it has
waited ``FLUSH_RATE`` cycles (a value of 0 turns this off).

A replay must not go ahead of an older tracker's first pass. Take three or more misses of one
full SF set, each replaying on the line of an older tracker that has not had its first pass. The
SF set interlock lets one pass of the set in every four cycles, and if replays came first, one of
them would always take that slot and the older tracker would never get its pass. A flush
tracker's line would hang in the same way, because the victim search counts a flush tracker as
decided from allocation, which is why its pass goes ahead of every request pass.

Age order alone is not enough, because a younger tracker can hold what the older ones wait for.
Take an atomic waiting for its pair of line buffers, three reads younger than it whose SF victim
is its line, and write-backs younger still that each hold a buffer until their first pass. The
reads replay at once and, oldest first, one of them always takes the issue register, so no
write-back has its pass, gives its buffer back or frees it, and the atomic never gets two. The
round robin's turn issues every pass that asks within 64 of its turns, which breaks the cycle,
while the age turn still gets the oldest tracker's pass in at every other issue. Completing passes
keep strict age order, because the back-invalidations' bound on the write-back queue counts on it.
A simulation check in the queue (``a_poc_pass_wait_bound``) counts the issues of the lowest class
that pass a tracker by while it asks, and fails above 129.

The pass never reads data. A hit sends one read command for the hit way to the data array, and a
miss sends none, so a hit reads exactly one data way and a miss reads none.

A flush pass works on one way group of one set. It drops one clean, unlocked way of the group in
place, and it hands the lowest dirty, unlocked way to a flush tracker, which it asks for on the
same allocation port that back-invalidations use. The flush tracker then takes an ordinary pass
that moves the line to memory through the write-back queue. Before asking, the pass searches the
dirty line in the hazard CAM, so a line that already has a tracker (an earlier flush tracker, for
example) is not asked for twice. A pass that leaves anything of the group valid or locked reports
the set as not flushed whole, and the walk comes back to it. A set with two clean lines and one
dirty line in the group therefore takes three passes: the first drops a clean line and asks for
the flush tracker, the second drops the other clean line, and a later one finds the group empty.
Only one pass is in P3 at a time, so a back-invalidation and a flush request never meet on the
port.

Victims and locks
-----------------

A victim must never be a line that some tracker is working on. Every tracker records the SLC and
SF ways its passes used or allocated, and each pass masks the ways of its sets that are recorded.
A tracker that has not had its pass has no lock yet, so the victim line is also searched in the
hazard CAM in P3, and a match replays a deciding pass. A replay goes in age order with first
passes (see Pipeline), so it never overtakes the first pass of the older tracker it waits for.

A completing pass does not replay on a match. It takes the path of no candidate instead: an
instruction fill is not allocated, and kept dirty data goes to memory. We need this because the
tracker that holds the victim line may be waiting for a line buffer, and completing passes hold
buffers. With 32 instruction fills all picking the line of a waiting atomic as their victim, the
fills would replay until the atomic retired, and the atomic would wait for a buffer for ever.
In ``shn_pipe_decide`` the CAM's answer only takes the victim away (``vic_usable``).

A deciding pass that finds its line in the SF locks the entry, also when it leaves the entry
unwritten (a WriteCleanFull whose NRU bit is set, or a copy-back from a cluster not in the entry).
A WriteBackPtl locks its SLC hit way from the deciding pass, so that no flush writes the line back
while the partial data is on its way.

A model outside the node cannot tell when a tracker retires, because nothing bounds the data-array
and write-back queue steps after its last message. The testbench takes the retirement from the
pass monitor. A model without that view has to treat every lock as possibly held until it can tell
that the tracker has retired, which weakens its victim check.

For both victims of a pass, the search skips younger trackers that have not yet had their
deciding pass. If we matched them, a steady stream of new requests for the victim line could hold
the older miss back for as long as the stream lasts (protocol-model finding 18). The CAM reads the
age order of the pass arbiter, takes the row of the searching pass while that pass is in P2, and
keeps one bit per tracker that is set by its first result without a replay. A tracker allocated in
the cycle the row is taken is marked younger in it, because the slot's old owner may have been
older, and a completing pass that matched the new tracker would allocate nothing. Back-invalidation
and flush trackers count as decided from allocation, because each works on a line that the SF or the
SLC already holds. The flush walk's search matches every tracker.

For an SLC victim nothing more is needed. The interlock holds the younger tracker's pass until
the evicting pass has written the set, so that pass simply misses.

For an SF victim the younger tracker must not act before the back-invalidation, or its pass would
find no SF entry while clusters still hold the line. So the CAM puts the back-invalidation at the
head of the line's chain in the cycle it is allocated. The tracker that headed the line is made to
wait for the back-invalidation's retirement, and the rest of the chain stays behind it as it was.
The tail does not move, so later requests still link behind the youngest tracker. For example, with
reads A and B of line L waiting for their first pass (A at the head), a miss that takes L's SF
entry gives the chain BI, A, B, and a read C that arrives afterwards makes it BI, A, B, C. The CAM
goes by its own decided bits here too: should the head of the line be decided, the
back-invalidation links behind the tail instead, although the search never lets that happen.
In simulation the CAM's assertion ``a_cam_front_undecided`` fails if it does.

The search sees a tracker only from the cycle after it reaches the allocation port, when it shows
busy. In that cycle ingress compares the searched lines with the tracker at the port, and on a
match it refuses a back-invalidation or flush tracker to the searching pass. This covers a request
for the victim line, which would otherwise get ahead of the back-invalidation, and a
back-invalidation or flush tracker of that line, which would otherwise get a second decided
tracker of the line behind it. The evicting pass then replays, and the flush walk comes back to
the set.

An SLC victim in that cycle is not refused. A dirty one takes a write-back queue entry of its
line, and a back-invalidation has no deciding pass that would wait for the entry, only its
completing pass. That pass, when it carries dirty data, therefore replays while the queue holds
its line, so memory takes the older SLC copy before the cluster's data. The queue sends ready
entries in any order, and without the replay the two writes could swap.

When that entry retires, the freed entry would normally go to whichever pass needing one decides
first, and the passes already in P0 to P3 come before the back-invalidation's new pass. With a
queue kept full by dirty victims it could lose every time. We therefore keep the last free entry
for back-invalidations. The queue reports ``nearly_full_o`` with one entry or none free, and every
other pass replays on it. A back-invalidation's completing pass replays on a full queue, and on
the last entry when another waiting back-invalidation holds the turn.

Keeping the entry is not enough when several back-invalidations wait, because a younger one that
happens to reach P3 first would take it, and a stream of them could hold one off for ever. The
tag pipeline therefore keeps a bit for every back-invalidation that replayed for want of an entry
and a turn register that names one of them. The turn moves to the waiter with the next higher
tracker number after the holder, wrapping round to the lowest. It ends on the level of the
holder's cleared bit, whatever cleared it, because with two entries free a waiter can also be
served out of turn. The search for the next holder leaves out a waiter served in the same cycle,
so a new holder still waits when its turn starts. The decision's replay comes late in P3, so we
search twice from registers, once with the P3 tracker's bit and once without it, and the decision
only picks one. The 64-bit search is thus kept off the path from the decision to the turn
register and the tracker wake-up.

A back-invalidation that replays for want of an entry goes to sleep, as a tracker behind a queued
line does, instead of asking for a pass again at once. Every freed entry wakes every sleeping
back-invalidation, and the pipeline wakes the new holder when a turn starts, because it may have
gone to sleep after finding the turn held by another. The wake reaches the tracker on the same
input as a release. While memory holds write credit back, the sleeping trackers thus leave the
pipeline to other passes, such as reads of other memory nodes. The bound on a turn that this
gives is stated in *Serchio-HNF interface specification*, Ordering, and ``dv/tb_small/test_wbq_bound.py``
measures it. The checker ``dv/tb/shn_hnf_wbq_check.sv`` is bound into the top-level testbench and
asserts the bound in every top-level test (``a_bi_turn_bound``, ``a_bi_wait_bound``,
``a_bi_wait_turns``), counting only cycles in which the queue has a free entry. It is not bound
into the pipeline's unit testbench, because the bound holds only while every woken tracker asks
for its pass, which that testbench does not model.

The oldest live tracker replays only on ways and lines of trackers that have had their
deciding pass. Those retire without waiting for it, so it progresses. It may also wait for line
buffers, which trackers that have decided free as they retire and trackers whose deciding pass
replays give back at once (below).

The displaced head has decided nothing, but it may hold line buffers (a write takes one before its
first pass, and an atomic two) and its first pass may already sit in the pass issue register. That
pass cannot be in P1 to P4, because it works on the evicting pass's SF set and the interlock keeps
it out. The register keeps it, the pipeline takes it later, and the CAM flags in P3 that its tracker
is not a head, so the pass is replayed with nothing written. The tracker asks again only once it
heads the line again. DBIDResp and every other response follow the deciding pass, so a displaced
tracker has sent none and nothing has been written into its buffer.

A back-invalidation needs a line buffer for the snoop data, so a displaced tracker gives its
buffer back while it sleeps. It does so as soon as no pass names the buffer, that is once a pass
in the issue register or the pipeline has replayed, and it asks for a new buffer before its next
pass once it heads the line again, as a fresh tracker would. Without this, 32 back-invalidations,
each in front of a write, copy-back, CMO or atomic that had taken its buffer, would hold all 64
trackers while the 32 buffers stayed with the displaced trackers, and no back-invalidation could
snoop. The tracker checks in simulation that a sleeping tracker is undecided, that its buffer
holds no data, and that it offers the buffer back in the cycle after no pass names it.

Every deciding pass that replays gives its buffers back in the same way (``rpl_return`` in the
tracker), whatever it replayed on, and the tracker asks for no pass until a new grant has brought
them back. A copy-back, write, CMO, stash, flush tracker or atomic takes its buffer before the
deciding pass, and that pass can replay on the line or the ways of another tracker, or for want of
a free tracker for a back-invalidation. If it kept its buffer, the tracker it waits on could be
waiting for that very buffer. For example, an atomic to line X waits for its pair while 31
write-backs to other lines of X's SLC set hold one buffer each, and every write-back's pass picks X
as its victim and replays because the atomic is older. The atomic reserves the pool on its turn,
and if the write-backs kept their buffers it would wait for a second free one for ever. The same
holds for an older read that needs one buffer for its snoop data after its deciding pass. With the return, every
buffer is held either by a tracker that has decided, which waits for no other tracker, or by one
whose pass is on its way and gives it back if it replays. The tracker checks in simulation that a
tracker giving its buffers back after a replay wants its pass again, holds no data and offers
both buffers back.

The line-buffer arbiter does not keep its winner while the pool is empty. A head that waits for a
buffer withdraws its request when it is displaced, and a kept grant would hand it the next free
buffer.

An atomic asks for its two buffers as one pair (see Atomics and stashing writes). The pool grants
a pair from a second ready, "two or more free", which it registers from its next free set as it
does the first. Both readies are therefore exact in the cycle of a grant, because a buffer freed in
that cycle only counts from the next one and the single grant of the cycle is all that takes
buffers. A pair is the lowest and the highest free buffer. When a pair request wins the round
robin while fewer than two buffers are free, the arbiter is reserved for it: it sees only that
request until the pair is granted or its tracker stops asking. Without the reservation, single
requests could keep taking the one free buffer and the pair would wait for ever. The pool checks
in simulation that no grant takes more buffers than are free (``a_alloc_within_free``), and the
queue that a reserved pair is served first (``a_poc_lb_reserved``).

The same locks keep the scrubber and the flush walk away from ways in use.

Retry table
-----------

A request that finds no tracker of its type gets RetryAck and is counted in the retry table. An
entry holds one requester, QoS class and credit type, with a count of its waiters and a 16-bit age
that is cleared when the entry is made or granted. The table has 32 entries. When it has no
entry for a new requester, the request stays at the head of the REQ buffer, grants stop, and the
request takes the next freed tracker itself. Grants would otherwise hold every freed tracker for
resends that queue behind it.

The grant order of the specification needs the starvation compare, the top class and the age
matrix over all 32 entries, and applying a grant changes all three. Done in the grant's own cycle,
this loop does not meet 400 MHz, so we choose each grant a cycle ahead. The
table keeps two registered choices, one over every entry (for a free general tracker) and one
over the copy-back entries alone (for a free reserved tracker). The ingress offers the one that
the free trackers can serve.

.. list-table:: Retry table registers
   :header-rows: 1
   :widths: 28 72

   * - Register
     - Contents
   * - ``valid_q``, ``entry_q``
     - Requester, class, type, waiter count and age of each entry
   * - ``starve_next_q``
     - Set when the entry will be starving in the next cycle unless it is granted now. An age
       only grows, so the flag is exact a cycle early.
   * - age matrix of ``u_order``
     - Which entry was made or granted before which
   * - ``pick_q``
     - The next grant of each pool: the entry as a one-hot vector, its requester, class and type

Outside starvation we do not look for the top class first. A rank matrix, formed from the
classes and the age matrix, says for every pair of entries which one goes first, and the winner
is the entry that no other entry of the set outranks. Among starving entries the age matrix alone
decides. Each choice is then one AND-OR level over 32 entries.

In each cycle the table makes five such choices from registers alone. The general pool is chosen
with every entry, without its own current choice and without the copy-back pool's choice, and the
copy-back pool with and without its own choice. A general choice that is a copy-back entry is
always the copy-back choice too, so these cover every grant. The cycle's grant and new entry
arrive late, so they only steer a small final step. The granted entry leaves its pool, and if it
keeps waiters it comes back as the youngest entry, not starving. A new entry also comes in as the
youngest, not starving. Either one wins only where nothing else is starving and no other entry
has its class or a higher one. When both enter in one cycle the lower index is older, as in the
age matrix.

For example, a class-2 entry with two waiters starves and is granted in cycle 100, while a
class-12 entry waits. The choice made in cycle 100 sees the class-2 entry without its starving
flag and behind the class-12 one, so the grant of cycle 101 goes to class 12.

A waiter counts from the cycle after it is recorded, as the specification says, and the choice
registered at the end of that cycle already includes it. A new ``STARVE_THRESH`` reaches the
grants two cycles after it is written. In simulation every cycle checks that each registered
choice equals the one that the current registers give by the class-first order of the
specification (``a_rt_pick_all_now``, ``a_rt_pick_cb_now``).

A grant takes the highest free tracker of its pool and a new request the lowest, so the two meet
only on a pool's last tracker. There the request gives way (``grant_first``), or grants stop
because the request cannot be counted (``head_stuck``). A grant therefore fires without looking
at the request's tracker pick, and ``a_ing_gnt_holds`` checks that the two never take the same
tracker.

The tracker pick lies on the request's path from the REQ buffer to the tracker port, so it is
built from trees. The lowest and highest free tracker of each pool come from a log-depth prefix
OR, the test for a pool's last tracker from a tree over pairs of bits, and the index of the
candidate tracker from its own priority tree, all in parallel with the decision whether the
request is allocated. The decision then only sets the valid bit and a few control registers. The
tracker index and the request's fields load whenever the allocation slot is open and a request is
at the head, because they are read only while the valid bit is set. Each pick register is cleared
when its slot empties, so the mask of picked trackers that are not yet busy is a plain OR of the
two. The back-invalidation's fields and tracker index load on the pipeline's request alone, so
that the victim-line compare stays off their enables.

In the retry table the first free entry comes from a prefix OR of the free entries, and
a full table is registered a cycle early (``full_q``), since the insert's ready otherwise ended a
chain that synthesis shared with that prefix. The waiter count plus one and minus one are formed
bit by bit from the register, because written as sums they were merged into one adder behind the
late grant.

The PCrdGrant event (``EVT_PCRD_GRANT``) leaves a register of ingress in the cycle after the
grant, because the grant depends on the head request and on the RSP port's ready and the event
would otherwise run from port to port of the unit. The register counts as ingress work, so the
unit is clocked while the event is high and it is counted once.

Trackers
--------

A tracker is a set of pending commands and of waits, not a sequencer. The deciding pass sets the
first commands, and every completion sets the next ones, so a tracker can have a snoop, a memory
write and a response in flight at once. It retires when nothing is pending or awaited. A line
buffer is freed as soon as no pending command or pass needs it, which saves each flow from
tracking that itself.

The tracker's next state is worked out in four combinational stages, in this order, and each stage
starts from what the one before it left. A later stage can override an earlier one, so the order
matters when two events meet in one cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Stage
   * - ``shn_trk_plan``
     - Grants, the write-back queue's release and the pass result. A deciding pass records the
       plan and sets the first commands, and a completing pass places what it decided.
   * - ``shn_trk_done``
     - Snoop summaries, memory and data-array dones, CompAck and write data.
   * - ``shn_trk_steps``
     - The placement of a write's new line, the fill after a read's CompData has left, the offer
       of a stashing write's line, and the atomic's steps around the ALU.
   * - ``shn_trk_place``
     - The start of a data path to the requester, the placement of line-buffer data, Comp and
       DBIDResp, and the request for a completing pass.

Each tracker checks for itself that it expects a completion that carries its index, so the
check does not pick one of 64 expectations on the completion's way into the tracker.

Flits from the mesh are checked before they touch anything. The data buffers take every inbound
RSP flit and look up its ``txn_id`` in the POC queue's registered busy vector. A flit for a
tracker that is not live, or with a ``txn_id`` of 64 or more, is dropped with code 3. CompAck
goes on to its tracker as an event, and snoop responses go to the snoop engine. Both of these
report code 2 for a flit they do not expect, and the data buffers do so for any other opcode.

An inbound DAT flit first waits one cycle in a stage register of the data buffers, so that every
check works on registered values alone. There it is checked against the busy vector as above.
Write data and WriteDataCancel must also find their tracker's write-data expectation
(``trk_wdata_o`` of the POC queue) set and their beat not yet seen. The expectation is a cycle
late after a pair's second beat, whose event is still on its way, so a beat behind it for the
same tracker is refused. Snoop data goes to the snoop engine in the same cycle. It takes its bank
whenever its tracker has a snoop out (``active_o`` of the snoop engine), because the engine's check
(``dat_ok_o``) comes too late for the pool's arbitration. The check reaches the pool only as the
commit bit of the data buffers' write port, which gates the RAM write, the read-modify-write and
the valid bits, while the bank's arbitration takes the beat's own byte enables. A refused beat may
therefore cost its bank one read cycle and writes nothing, so a cluster that owes no data cannot
fill a buffer. For example, write data that arrives with the ``txn_id`` of a tracker that waits for a
SnpRespData is dropped with code 2, and the snoop data still lands in an empty buffer.

The staged beat leaves only in a cycle in which its bank finishes no merge
(``fixed_ready_o`` of the line-buffer pool). The data buffers have the pool's fixed-priority
write port, so a beat that leaves is always written in that cycle, and the snoop engine sees
each beat exactly once. Every dropped flit makes its own protocol-error report. When several come
in one cycle, the top level sends the first to the record and counts the others into it one a
cycle afterwards.

The snoop engine reports one complete entry a cycle, the lowest first, from a registered one-hot
pick. In the cycle in which the table shows the entry complete, its index and summary are an
AND-OR of the table over that pick. A complete entry takes no more answers and no new command, so
its row does not change while it is reported. The pick is formed a cycle ahead from the present
table and the answers of the cycle. The checks of the RSP and the DAT answer (``rsp_ok``,
``dat_ok``) come late, so we form four picks before them (no answer, the RSP answer alone, the
data answer alone, both), and the checks only choose one. Each entry tests the answers against
its own row, and it joins a pick when an answer names it and closes its last target, so no 64-way
row select sits behind an answer's tracker index. A command without targets joins at once. The
select leaves out the data check's duplicate test, which is safe because a duplicate beat closes
nothing (an accepted SnpResp needs the target's half flag clear, and a closing beat needs it set).
For example, when the last SnpResp of tracker 12 and the second beat of the last SnpRespData of
tracker 5 arrive together, the "both" pick names tracker 5 and the summary of 12 follows a cycle
later.

We register the pick alone because a summary picked from the present table missed the clock into
the trackers, and a registered summary missed it into its own register. In every simulation
``a_snp_pick_ahead`` compares the pick with the lowest complete entry of the table's next state,
and ``a_snp_done_summary`` and ``a_snp_done_lowest`` compare the report with the table.

``shn_trk_entry`` holds the state register, decodes the request kind for the stages, frees the
line buffer, retires and allocates. The state and the steps that one stage asks of a later one
are types of ``shn_trk_pkg``.

The pass, snoop, memory and response ports of the POC queue end in issue registers. In each cycle
such a port picks one tracker (passes in the order given under Pipeline, the others round robin),
and the register takes that tracker and its payload. The unit sees only the register, and the
tracker learns of its grant when the unit takes the command. While a tracker waits in the register
it is left out of the next pick. For the hazard CAM and the victim search it is still a tracker
whose pass has not come back. We added these registers because the pick among 64 trackers and the
payload multiplexer, in front of the SF lookup and the pipeline's first stage, were the worst paths
of the node. Each such command reaches its unit one cycle after the tracker asks.

On an idle node that cycle would land on every SLC hit, so the pass port has a second way in. A
request that is allocated while no tracker asks for a pass, heads its line and needs no line
buffer first is put into the register in its allocation cycle, with the payload that its tracker
will show from the next cycle. The register checks in simulation that the two agree. The
data-array port has no register, because one there would add a cycle to every hit. So do the
line-buffer ports, which are granted in the cycle they ask, and the atomics port.

A memory write hands the tracker's line buffer to the write-back queue and clears ``has_lb`` and the
data facts (``data_in_lb``, ``data_dirty``) that a completing pass decides on. So the tracker holds
that write while it wants a pass (also while the pass waits in the register) or has one in flight,
and it asks for no pass while the write runs. For example, a WriteBackFull whose data comes in UC
after its deciding pass chose a dirty victim sends its completing pass first, and the victim goes to
memory once the result is back. A pass sent after the handoff would take the data for state I and
drop the way that holds the new line. In every simulation ``a_issue_payload_current`` checks that
the pass register still matches its tracker.

The data-array port's arbiter (``shn_poc_mux_arb``) selects the command as well as the tracker.
It grants exactly as the round robin of ``shn_poc_arb`` does, but in two levels. The 64 trackers
form eight groups of eight, each group picks its own winner and command, and the pick among the
groups then chooses one of eight commands. The command therefore leaves two narrow selects soon
after the pick, where the flat form waited for the pick across all 64 and then drove a 64-way
select. This path, from a tracker's state through the pick into the data array's hit path, was
the data array's worst at 400 MHz.

Copy-backs, writes, CMOs, atomics and flush trackers take their line buffer before the deciding
pass (an atomic takes two). That pass can then take a write-back queue entry for a dirty victim or
for the line itself, and it never replays for want of a buffer. If it replays for another reason,
the buffer goes back and is taken again before the next pass (see Victims and locks). Other requests ask for one only
when they snoop or read memory into the node.

Most requests of the throughput mix need one pass. The second, completing pass runs only where the
outcome depends on what the deciding pass could not see: the snoop answers, the state of a
copy-back's data, a WriteDataCancel, a stash target's answer, an atomic's result or an instruction
fill's memory data. *Serchio-HNF interface specification*, Locks, lists the requests that take one.

The deciding pass of a copy-back already places the line as the request implies, and the data is
then written into the kept or allocated way with no further pass. When the data disagrees, the
completing pass sees what the deciding pass found (``prior_hit``, ``prior_dirty``) and whether the
data was already written (``data_placed``), and puts the dirty bit or the allocation right. A
dirty victim is swapped out of its way by the write of the new data, so it never needs a second
buffer. For example, a WriteEvictFull that allocates way 6 over a dirty victim swaps the arriving
clean data into way 6 and writes the victim from the buffer to memory.

Every write other than a partial stash that reads memory (see Atomics and stashing writes) sends
DBIDResp with its deciding pass, so its data, the snoop data and the old SLC
line can reach the line buffer in any order. The write data always overwrites its own bytes, and
snoop data only fills bytes that are not yet valid. The SLC line of a partial write that hits is
read in once the snoops are answered, and only if none brought dirty data, because dirty snoop
data is the newer old line. While that read is out, the tracker marks its buffer (``lb_fill_o`` of
the POC queue), and the line-buffer pool then lets the data-array port fill only bytes that are
not yet valid. An unmarked buffer is overwritten whole, which victim swaps and drops need. The
completing pass of a WriteBackPtl that hits reads the SLC line in the same way.

A partial write that hits therefore costs two line-buffer operations of the data array, the old
line in and the merged line out. Old-line reads, swaps and scrub steps share one engine, and
fills from a line buffer into a RAM have their own, so a burst of partial writes runs the two
halves side by side. A swap and a write both read the line buffers, so they take turns when both
are waiting. In the line buffers only a write that must keep valid bytes of its row reads the
row first and holds the bank for two cycles. Write data that lands in an empty buffer is written
in one cycle, which leaves the banks to the old lines. This matters for a burst of partial
writes, such as the 16 WriteUniquePtl of ``test_acceptance.py::clock_enables_low_when_idle``.
The inbound write data has fixed priority on the banks, so with one engine and a
read-modify-write of every partial beat it would keep both banks busy for the whole burst.

Comp of a write follows the write into the SLC way or the hand-over to the write-back queue. Comp
of CleanShared and CleanInvalid waits for memory, so their memory write carries ``wait_comp``
(see Memory interface below) and Comp follows its done. A flush tracker drops its line through the
same path without ``wait_comp`` and retires once the write is queued, with no response.

CleanShared of a dirty SLC line with a unique holder makes two writes of the same line. We write
the SLC line at the deciding pass and send SnpCleanShared only once memory has answered that
write, so the holder's dirty data, written by the completing pass, always reaches memory last.

A WriteBackFull or WriteCleanFull that found no way queues its memory write at the deciding pass,
before the data shows whether memory needs it. When the data comes clean or in state I, the
tracker sends the write command with ``drop`` set instead, and the write-back queue frees the
entry and its line buffer without a request to memory. A WriteDataCancel on a miss without dirty
snoop data drops its entry in the same way.

Atomics and stashing writes
---------------------------

An atomic needs its old line and its operand side by side, so its tracker holds two line buffers. A
legal atomic asks for both as one pair when it heads its line, and it has its deciding pass only
once it holds them. That pass sends DBIDResp together with the snoops or the read of the old line.
The write data lands in the operand's buffer (``alt`` in the tracker), which the data buffers look
up per tracker beside the buffer for snoop data, so it never merges into the old line. The old line
comes into the other buffer from snoop data, else from the SLC, else from memory. Once both are in,
the atomics unit reads the beat that holds the operand from both buffers, runs the four-stage ALU,
writes the new beat over the old line and, except for AtomicStore, copies the old line into the
operand's buffer. The tracker places the new line through a completing pass (kept dirty, as for
copy-backs), then swaps the two buffers and answers from the old line's copy. The buffer it no
longer needs (the operand's for AtomicStore, else the placed new line's, unless the write-back queue
has taken it) is freed through its own arbiter in the POC queue, in cycles in which no other buffer
is freed. An illegal atomic is decided from the request alone. It takes one buffer, its deciding
pass sends only DBIDResp, and the tracker answers with NDERR once the data is in.

No tracker holds a line buffer while it waits for another, and an atomic whose deciding pass
replays gives back both buffers (see Victims and locks). An atomic that read its old line into
one buffer and only then asked for a second could stop the node, because 32 atomics that miss would
hold every buffer and none could take its second. A head displaced by a back-invalidation gives
back both buffers as it gives back one (see Victims and locks). When it heads its line again after
only one has gone, the other goes too, and it asks for a new pair. The tracker checks in simulation
that one which needs a pair and still holds half of it is giving that half back.

For example, an AtomicStore to a line held by no cluster and absent from the SLC takes buffers 4
and 31, sends DBIDResp from its deciding pass and reads memory into buffer 4, while the write data
comes into buffer 31. The ALU writes the new line into buffer 4, and buffer 31 is freed.

When the memory read of the old line is done with an error, the tracker skips the ALU and the
placement once the operand is in. AtomicStore gets Comp with the done's error. The others get
CompData from the old line's buffer with DERR in the response command, which tells the data buffers
that every beat carries its own error. A beat without one goes out with the memory data and OK, an
NDERR beat with zero data, and a beat that never got any data (an unmapped line) with zero data and
NDERR.

A stashing write builds its new line in one buffer like a WriteUnique, but it places nothing at
its deciding pass. When the write data, every snoop answer and any old line are in, the tracker
sends SnpStash to the target. An accept is answered with CompData UD to the target and Comp to
the requester, and a completing pass drops the SLC copy. A decline takes a completing pass that
keeps the line dirty and removes the target from the SF entry, and Comp follows the placement.
The memory line of a partial stash cannot merge under write data that is already in the buffer,
so a partial stash that misses the SLC and gets no dirty snoop data sends DBIDResp only after
that read. For example, a WriteUniquePtlStash to a line held by no cluster and absent from the SLC
reads memory into its buffer, sends DBIDResp, merges the write data, and offers the line.

Memory interface
----------------

Each tracker has one memory slot, and the POC queue sends it one command at a time
(``shn_mem_cmd_t``). Commands are always taken. A command is registered, its line is mapped to a
memory node in the next cycle, and its slot takes it in the cycle after that. The completion
(``shn_mem_done_t``) is registered too, so the slot is already idle in the cycle the tracker sees
its done and the next command can follow at once. A read waits in its slot until its memory node
has a credit, and a write waits in its write-back queue entry.

A request takes three cycles from its slot to the wire, and one request can leave every cycle:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - Pick
     - Reads whose node has a credit and entries ready to send are the candidates. Candidates of
       partitions under their bandwidth limit go first, then reads and writes take turns, each
       class round robin. The pick spends its node's credit and moves its slot on in this cycle,
       so the next pick already sees both.
   * - Build
     - The picked slot or entry is multiplexed into the request flit, which is registered.
   * - Send
     - The flit is on ``mem_req`` together with the bandwidth event of its partition. A write's
       two beats are read from the line buffer after this and follow on ``mem_dat_out``.

The pick is a module of its own (``shn_mem_pick``) with the read and write arbiters and the turn
between them. It gets the waiting slots and entries with their nodes and over-limit flags, and
hands back the credit take, the slot or entry it moved on and the registered pick. A sent write's
entry index then queues in ``shn_mem_wdat``, which reads the two beats from the line buffer and
sends them.

The read arbiter (``shn_mem_rd_arb``) searches the 64 slots with balanced trees that carry the
lowest requester's index and node up to the root, and it grants as ``shn_rr_arb_yield`` does. We
do not use that arbiter for reads, because synthesis built its prefix OR as a chain of about 20
gates, and the chain sat on the loop from a node's credit flag through the pick to the same flag.
With the trees, ``make synth`` lists no endpoint of that loop. Each search's grant is formed
from the empty left siblings on a leaf's way to the root, beside the index, and a slot's state
takes its pick at the last select, since only a slot in RD_SEND is picked and nothing else moves
it. The writes keep ``shn_rr_arb_yield``, because their search is only 16 entries wide.

Note that synthesis rebuilds any prefix OR it finds in the search as a chain, also one written as
terms of the tree. For example, forming the next pointer from the empty left siblings, like the
grant, made the reduced netlist of ``make pnr`` miss by 127.7 ps on the credit flags, so the
pointer still comes from a compare with the winner's index. The margin of this loop moves by
more than 100 ps between such near variants, so it should be timed again after every change to
the pick.

The credit counters (``shn_mem_req_tx``) sit on the free-running clock. The pick does not read
the counts. It reads one registered flag per memory node that says whether the node has a credit
in the next cycle, so the pick starts from flops. A take is registered and subtracted a cycle
later, so the flag for the next cycle must count the take in flight, a credit returned now and
the pick of this cycle. The pick comes late, so it enters at the last gate before the flag's flop.
An earlier flag that left out the current take dropped to low every other cycle on a node's last
credit, and a read for that node could starve behind an even number of always-ready slots. The
counters and flags are cleared while link-up is low, so no port input reaches the pick. A request
picked in the two cycles before link-up falls is dropped like any flit in flight, and its tracker
waits.

The request flit goes from the memory interface's register straight to the port at the top, and
only its valid passes through the sender, to count credits. Flit-pending on ``mem_req`` is a
register of the interface's pending flag (``pend_i``), which is high from the cycle a request
starts to wait until the cycle after its pick. A flit leaves two cycles after its pick, so
flit-pending is high in the cycle before every flit, and no path runs from a unit input to the
port. The sender's idle comes from registers alone. The memory write data channel, which has no
credits, registers its flit-pending too (``shn_link_tx`` with ``PEND_REG``). It takes a beat only
once flit-pending is high, which costs the first beat after an idle cycle one cycle.

The link watch (``shn_link_watch``) takes a fall of either partner's outbound link-ups as that
partner's reset. It holds the partner's inbound link-ups low (``partner_down_i`` of
``shn_link_rx``) until the partner is back and each buffer has drained, so that every inbound
channel starts again with a full set of credits. We count the mesh side in the cycle after the
fall, from the tracker flags, flit-pending and each sender's owed flag. The owed flag is set by a
send and cleared once all 8 credits are back, and it is cleared while link-up is low, so a flit
counts only on the link it was sent on. The memory side is counted only once its receive buffers
are empty, so that a CompData or Comp that arrived before the fall is used and not reported. The
watch keeps the reads and writes that were open in the cycle after the fall and counts only
those, so a request picked after the fall is never counted. Holding the pick instead, by masking
the credit flags, puts an AND gate on the pick that cost it 58 ps at the slow corner of the
reduced synthesis, more than the pick can spare. DMT reads leave their slot
at the pick, so the watch keeps its own flag and node per tracker. It sees the pick a cycle late,
from the slot leaving the waiting state, because the pick itself is late in its cycle. Beats of
writes that were open at the fall are taken from the write data queue and never reach the port.
The queue goes on as if they had left, so its entry waits for a Comp that will not come, as the
record says.

Each outbound sender registers its flit, and a flit that is in that register when the receiver
drops its link-up is held off the port by an AND with ``lnkup_i``. Without it, a Comp whose credit
came two cycles before a mesh reset left in the cycle of the fall, on a link that had already
forgotten it. The AND is the only path from an input to an output of the sender, and it has the
whole period less the two port delays.

Each outbound flit register, and the memory request's, is built twice. Both copies load the same
value in every cycle, and the port copy, which synthesis is told to keep, drives the port and
nothing else. The layout's hold repair can then pad the path to a flit output without delaying
the other copy's enable loop or, on ``mem_req``, the partition's bandwidth event, which both read
the other copy. Keeping the port copy also keeps every bit in a flop of its own, such as opcode
bits 1 and 2 of the request flit, which are each other's inverse.

Read data that returns to the node is registered once on its way to the line buffer. The slot is
done when the line buffer has taken the last beat, so a tracker never reads its buffer before the
data is in it. This adds a cycle to reads into the node and none to reads by direct memory
transfer.

Each beat's ``resp_err`` is stored with the beat in the line buffer. The done carries NDERR when
both beats were NDERR, and for an unmapped line, which sends nothing. It carries DERR when any
other beat had an error, whatever order the beats arrive in. A tracker answers NDERR with zero data
on both beats, and DERR from the buffer, whose beats keep their own errors. For example, a read
answered OK on beat 0 and NDERR on beat 1 is done with DERR, and its buffer holds beat 0 with OK
and beat 1 with NDERR, which the data buffer sends with zero data. An AtomicStore's Comp takes the
done's code. An NDERR beat that is placed (the unwritten beat of a declined partial stash) goes into
the SLC or to memory as zero data in poisoned words. The SLC fill and the memory write data each
make this change as they read the beat, so the buffer itself keeps the NDERR for CompData.

The over-limit flags of the partitions are sampled into each slot and entry a cycle before the
pick. A partition can therefore send a request or two past its limit near the end of a window.
The limit only orders requests, so nothing else changes.

Writes
~~~~~~

A pass takes a write-back queue entry when it decides the write, and the MEM_WRITE or
MEM_WRITE_PTL command readies it. The entry's line is mapped to its memory node with the command,
which keeps the map off the allocation's path. MEM_WRITE goes out as WriteNoSnpFull with every byte enable set, and MEM_WRITE_PTL as
WriteNoSnpPtl with the line buffer's byte enables as they are. Memory answers Comp, and the entry
retires and frees its line buffer once the Comp and both beats are through.

A write is normally done as soon as the queue holds it, because the queue's search keeps every
later request for the line waiting until memory has answered. A cache maintenance request must
wait for memory itself, so its tracker sets ``wait_comp`` in the command. The write is then done
only when its entry retires, with the ``resp_err`` of memory's Comp, or NDERR if the line is
unmapped. For example, CleanShared of a dirty line sends MEM_WRITE with ``wait_comp`` set and
sends its Comp when the MEM_WRITE done comes back. The tracker keeps the worst error of all its
writes for that Comp, DERR over NDERR, because CleanShared of a dirty SLC line with a unique
holder writes twice.

A command with ``drop`` set retires its held entry at once with OK and sends nothing, which frees
the line buffer as a completed write would. It is used where the data shows that a queued write is
not needed after all.

SLC data array
--------------

The data array holds the 16 ways of the SLC in 16 single-port RAMs, four to a way group. Within a
group the ways are rotated over the group's RAMs by set: way w of set s is stored in RAM (w + s)
mod 4 of its group. A cold SLC fills the lowest-numbered invalid way, so without the rotation
nearly every hot line sat in way 0, one RAM, and every hit queued for it. With the rotation,
way 0 of sets 0, 1, 2 and 3 lands in RAMs 0, 1, 2 and 3. A group still owns exactly its four
RAMs, so way-group power-down, the flush walk and the SRAM power states see no difference, and a
hit still reads exactly one RAM. Each RAM row holds one beat (four 64-bit words, each with its
poison bit and 8 check bits), and row 2s + b holds beat b of set s.

Every RAM access is one of five kinds, and each RAM takes at most one a cycle, in this order:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Access
     - Source and rule
   * - Fill write
     - A line-buffer beat read two cycles earlier by the fill engine or a swap. It never waits.
   * - Second beat of a read
     - Beat 1 of a hit, a line read or a scrub read, in the cycle after beat 0. It never waits,
       because beat 0 only starts on a RAM with no fill write due in the next cycle.
   * - Fix-up write
     - A corrected or poisoned beat written back from the fix-up queue of either read path.
   * - First beat of a buffer read
     - Beat 0 of a line read, a swap's victim or a scrub read.
   * - First beat of a hit
     - Beat 0 of the oldest waiting hit whose RAM is free in this cycle and the next.

Hits wait in a pool of sixteen in the hit path (``shn_slc_hit_path``) rather than in one queue. In
each cycle the oldest hit whose RAM is open starts, so a hit to a RAM that is busy with a fill, a
victim read, a fix-up or another hit holds back nobody else, and hits to one RAM still start in
the order they came. A hit can also bypass the pool. It starts in the cycle it arrives when no
waiting hit can start, no RAM is due (see below), the path can start a line and its own RAM is
open, which keeps the first beat three cycles after the command on an idle node. The
order of CompData between transactions is free, and the two beats of one line leave DAT out
back to back and in order.

A hit yields its RAM to fill writes and to the buffer path, so a steady stream of fills and line
reads to one RAM would hold a hit back for as long as the stream lasts. Each RAM therefore has a
wait counter in the hit path. It counts the cycles in which a hit for the RAM waits in the pool,
and it clears when a hit of the RAM starts. Once it reaches 32, the RAM is held: the buffer path
starts no new first beat on it (line read, swap victim or scrub read) and the fill engine takes no
fill for it from its queue. While a RAM is held, only hits of held RAMs may start, the oldest
first, so hits to other RAMs cannot use up the output buffer's room while the held RAM drains.
The start choice reads the registered due flags for this, since a start needs that room anyway,
and in a cycle with room a due RAM is held. With two RAMs held and room for one line, the younger
hit waits for the next room (review row 32). Reads and fill writes already started finish, the RAM
opens, and the hit starts. The counter saturates at
32. A hit waits from the cycle after it is taken, the counter reads 32 in the cycle after the
32nd counted cycle, and the due flag is registered from that, so the RAM is due from the second
cycle after the 32nd counted cycle. Neither the cycle in which a hit starts nor the next one is
counted for the hits of the RAM still waiting, so a hit queued behind another closes the RAM 35
cycles after that start, against 34 cycles after a hit is taken (review row 34). The unit test
that streams fills and line reads to one RAM (``test_slc_data.py::test_hit_wait_bounded``)
requires the hit's first beat within 41 cycles of the command. That is the 32 cycles of the
limit, one for the cycle in which the hit enters its slot, one for the due register, four for a
fill that started just before the hold, and three from the hit's start to its first beat. A due
RAM is held only in
cycles in which the hit path has room for a line in its output buffer and fix-up queue, counting
the beats still in the read path. Corrected beats of earlier hits can therefore leave a due RAM
unheld for a few cycles while DAT out has room (review row 33). A hit that waits because DAT out is
back-pressured is not waiting for its RAM, and holding the fills back would not help it. The room
is taken from the counts of this cycle, not registered, because with DAT out freeing room for one
line at a time a hold one cycle late let another RAM's hit take the room each time it came back
(review row 31). Because the counter clears at each start, a stream of hits to one RAM still leaves
the fills at least 32 cycles between holds.

The start choice of the hit path is one of the data array's longest paths at 400 MHz, so what it
needs from the buffer path comes from registers. The buffer path registers the RAM of its next
read when it takes a command or moves on to the next way of a scrub step, instead of decoding it from
the step's remaining ways in the same cycle. A hit also treats the RAM that the buffer path wants
as taken, whether or not that read goes in this cycle. A buffer read only waits when a fill write,
a second beat or a fix-up holds its RAM now or a fill write is due there next cycle, and each of
these closes the RAM to hits as well, so no hit is held back by the rule.

The command from the POC queue arrives late in the cycle, so the hit path keeps it away from wide
enables. The lowest free slot of the pool takes the command and enters the age order in every
cycle, and only its valid bit depends on whether a hit arrived and whether it went straight to its
RAM. A free slot's contents and age are never read, and it enters again when it is taken. The
second-beat registers load in every cycle for the same reason, since they are read only in the
cycle after a start. The RAMs open to a direct start are decided before the command arrives, and
the command's RAM only indexes them. The pick among waiting hits is prepared in the same way.
For each slot, the RAMs of the older waiting hits come from registers, and the slot starts when
its own RAM is open and none of those RAMs is.

Reads leave the RAMs on two paths, each one beat a cycle through its own SECDED decoders: the hit
path to DAT out, and the buffer path (``shn_slc_lb_engine``) to the line buffers for line reads
(merges, atomics, flushes, drops), swap victims and scrub reads. A path starts a line only when
its output buffer and its fix-up queue have room for both beats, counting the beats still in the
read path, and each path is fed by one issuer that reads one RAM a cycle. Two RAMs therefore never
deliver to one path in the same cycle, which was the beat lost in review finding 17. The hit
path's output buffer holds six beats, so a stream of hits to different RAMs keeps DAT out busy in
every cycle.

The data array shows one ready for each of its three queues (hits, line reads and swaps, fills),
each from registers, and the POC queue takes the one that its command's operation needs, so no
path runs from the command port to a ready port. The hit path is ready while its pool has a free
slot.

Commands for the line buffers keep their own order. Every command other than a hit is first
written into one input register and goes into its queue in the next cycle. A command can follow a
DAT-in flit through a tracker and the POC queue's arbiter within one cycle, and written straight
into a queue entry it missed the clock at full size. The register counts as one more entry of the
queue that it goes to (a queue of eight takes a command while its count plus a held command of its
kind is below eight), so the ready comes from registers and the register always drains. It is
the tail of its queue, and when the queue is empty the engine takes the command straight from it.
Every command therefore starts in the same cycle as it would without the register, and the
register costs no line read, swap or fill a cycle. Hits do not pass through the register.

Line reads and swaps run one at a time in the main engine, and fills have an engine of their own,
so fills never wait behind reads. Trackers lock the ways they use, so commands of different
trackers never touch one line and the engines need no order between them. A few rules still order
the two engines:

* A fill or a swap starts only once every fix-up has reached its row, and never during a scrub
  step, so a scrub step's reads and write-backs of one set are one uninterrupted operation.
* A swap reads each victim beat before it reads the line-buffer beat that replaces it, and the
  victim beat enters the line buffer only after that.
* The done of a fill is sent after its last beat is written, so a later hit of the line (whose
  tracker waits in the hazard chain until then) reads the new data.

A single-bit error is corrected on the way out, counted and recorded. A double-bit error poisons
the word in the outgoing data and is recorded with an interrupt. Only a read that leaves its line
valid and in place (a hit, a merge, an atomic, a scrub step) writes the corrected or poisoned beat
back. A victim, flush or drop read poisons the outgoing copy only, because by the time its check
bits are known the row may already hold the next line (review finding 18). The command tells the
two apart. A swap never writes back, and ``line_leaves`` is set on a line read whose line leaves
the SLC. The tracker sets it for a flush, for every drop SLC of the request tables (ReadUnique
with snoop data, CleanUnique, CleanInvalid) and for a dirty victim that is read out for memory
without a swap (a copy-back whose data came in state I, a fill whose memory data had an error).
A pass result that copies the line into a buffer with neither a fill nor a clean bit is a drop.
Merges, atomics and CleanShared leave the line valid, so their reads still write back.

Each record holds the byte address of the lowest failing word of the beat, built from the line
address, the beat and the word. A victim read is issued by the tracker of the incoming line, so
the ``line`` of its command is the wrong one. For a swap and for a dirty victim read the tracker
sets ``victim`` and passes the write-back queue entry (``wbq_idx``) that the pipeline allocated
for the victim. The data array keeps the tag of every entry from the pipeline's allocation port
and rebuilds the victim's line from that tag and the command's set when the buffer path takes
the command. For example, when a WriteBackFull of line B swaps out dirty line A, a double-bit
error in A's beat 1 word 2 is recorded at A's line address plus 0x30, not at B's.

Note that the tags are written on the data array's gated clock. The power controller counts the
pipeline as a unit that feeds the data array, so the clock runs in every cycle in which the
pipeline allocates an entry. An assertion at the top (``a_top_wbq_tag_clocked``) checks on the
free-running clock that the data array's clock enable is high in every cycle with an allocation.
If that link is ever removed, the table must move to a running clock.

The patrol scrubber reads every way it is given in a set, one after the other, and the step ends
once their fix-ups have drained.

RAMs
----

.. list-table::
   :header-rows: 1
   :widths: 18 44 38

   * - Array
     - Organization
     - Wrapper
   * - SLC tags
     - 2,048 sets x 16 entries (valid, dirty, tag, PartID, RRIP), 8 banks
     - ``shn_set_bank`` per bank, with its write buffer and its ``shn_ram_sp``
   * - Snoop filter
     - 4,096 sets x 16 entries (valid, tag, presence, unique, NRU), 16 banks
     - ``shn_set_bank`` per bank, with its write buffer and its ``shn_ram_sp``
   * - SLC data
     - 16 RAMs, each 4,096 rows of four 64-bit words with poison and 8 check bits, way w of set s
       in RAM (w + s) mod 4 of its group
     - ``shn_ram_sp``, one RAM group per way group
   * - Line buffers
     - two banks (one per beat) of 32 x 256 bits, byte enables and poison in flops
     - ``shn_ram_1r1w``, two reads and two writes a cycle

The data array drives every RAM from registers (request, write enable, address and write data).
The RAM arbitration is several levels deep and each address bit fans out to all macros of its
RAM, and the two together do not fit in one cycle. The read paths get the cycle back by computing
the syndrome and correcting the words in the cycle the RAM returns the row, so a hit read still
returns its first beat three cycles after the data array takes the command.

The full-size arrays come to about 24 Mbit and are used for synthesis only. The layout run builds
with ``SHN_SMALL_ARRAYS`` (64 SLC sets, 128 SF sets), which keeps every width rule. The wrappers
map arrays over 4,096 bits to the PDK's SRAM macros and keep smaller ones in flops.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Target
     - Plan
   * - SLC read hit on an idle node, first DAT beat within 14 cycles
     - ingress 3 (the tracker pick is registered), tracker and CAM 1, pipeline 5, data read and
       ECC 3, DAT out 1, so 13 cycles. ``make test`` measures it (``test_hit_latency.py``).
   * - 0.9 requests a cycle at 80% read hits
     - one pass a cycle, 0.95 passes a cycle needed, under 5% interlock and replays, about 32
       busy trackers at 100 cycles of memory latency
   * - Streaming hit reads keep DAT out 85% busy
     - a hit path of its own in the data array and a one-cycle DAT-out arbiter
   * - Clock enables low within 32 idle cycles
     - hold of at most 15 cycles after the last activity of a unit or its feeders, plus one cycle
       for the enable register

The throughput figure assumes the mix of the acceptance test: 50% reads, 30% evictions, 10%
upgrades and 10% I/O writes, with 80% of reads hitting. At 0.9 requests a cycle that needs about
0.72 DAT-out beats, 0.63 DAT-in beats and up to 0.9 line-buffer writes a cycle, which is why the
line buffers have one RAM per beat.

Power
-----

Every unit runs on its own gated clock. The link ends and the power controller stay on the
free-running clock, so credits and flits are never lost and the Q-channel can answer while
everything else is gated.

Each enable comes straight from a flop in the power controller, because the wake sources are
spread over the whole node and a path from all of them into the gate's latch does not close at
400 MHz. So the enable for a cycle has to be known one cycle earlier. We open a unit's clock in
the next cycle when any of these holds in this one:

* the unit is busy, has a valid input, or was active within the last ``CTRL.CG_HOLD`` cycles;
* a unit that feeds it (``UNIT_FEEDS`` in ``shn_hnf_top``) is in that state, because a unit can
  only raise a new valid after a clock edge of its own;
* an early wake-up says work arrives next cycle: ``flitv`` on an inbound channel (the flit is in
  the receive buffer one cycle later), ``psel_i`` (the APB setup cycle comes before the access),
  the start of a flush walk, and the scrub timer one cycle before its due flag.

For example, a read request that arrives with ``req_flitv_i`` in cycle 0 opens ingress and the
units it feeds for cycle 1, when the request leaves the buffer, so the hit latency is the same as
with a combinational enable. The tag pipeline passes a lookup to the snoop filter in its first
stage, so the snoop filter also counts the pipeline's own sources as its feeders. The
configuration unit is fed by every unit (events and error records), but it feeds no one in this
sense, since an event counter on ``EVT_CYCLES`` keeps its clock open for good.

While the node is stopped, the configuration unit and the partition unit run in the access cycle of
an APB transfer and the cycle after it, and never otherwise, so the stopped node does
not count ``EVT_CYCLES`` or hold a clock open for a flit that was sent anyway. A partition-table
write is a pulse from the configuration unit into the partition unit, which is why that unit runs
too. The counters take every other event through a register, but ``EVT_CYCLES`` straight from
``qacceptn_o``. The configuration unit's clock closes at the edge that stops the node, so the last
running cycle must count at that edge and not at the next APB access.

A receive buffer hands a flit to its unit only in a cycle in which the unit's clock runs (the
valid and ready are both ANDed with the enable). A flit that lands while its unit sleeps, for
example one that a sender pushes into a stopped node, waits one cycle and is not lost. A flit
beyond its credits raises an error with no warning a cycle ahead, so it is held in a flag until
the configuration unit runs and records it. Every enable is low within ``CG_HOLD`` + 2 cycles of
the last activity of the unit and its feeders, well inside 32.

The pipeline's side requests (SF and tag writes, write-back queue entries, tracker requests,
monitor and partition updates) come late in the cycle from the decision, so in the wake-ups a
pass in P3 stands for them, from a register. The pipeline's event outputs are registered for the
same reason.

The clock gate wrapper builds the gate from a latch that is open while the clock is low and an
AND gate. The ASAP7 platform marks every integrated clock-gating cell as don't-use, and a cell
the layout may not touch could not be resized for the load of a unit's clock tree.

Synthesis flags every registered enable as clocking logic that reads registers of the same edge.
This is not a race in simulation. The wrapper's model derives the gated clock with a latch and a
continuous assignment, so the gated edge happens in the same time step as the ``clk_i`` edge and
before any nonblocking update, and a register behind the gate reads what the registers on
``clk_i`` held before the edge. The unit test in ``dv/unit/clk_gate`` checks this with a register
on each side of the gate under random enables, and it fails when the model delays the gated clock
through a nonblocking assignment. In the netlist the latch and the AND delay the gated clock,
which the clock tree and the hold check at the fast corner cover like any other clock skew.

Way groups are flushed through the pipeline before they go down, which reuses the locks and the
write-back queue and needs no second path into the data array. A group closes to allocation in
the cycle software asks. A pass that chose its victim in P2 just before the close checks the
victim's group again in P3 and replays if it has closed, so no fill is allocated in a closing
group. An instruction fill would otherwise hold a way for the whole memory latency, so it takes
its way only in a completing pass after CompData has left, and a group that starts going down
while memory answers never receives the line. A copy-back that was allocated before the close can
still be on its way. The closing state waits one extra cycle, because the lock of a pass decided
just before the close reaches the registered lock map only then, and the flush walk catches
anything later, since a pass that finds a valid or locked way of the group marks its set as not
whole. The group then goes OFF only from the drain state, once no tracker holds one of its ways,
no write-back queue entry still has its data there and the data array has no command, fix-up or
scrub step that may touch it. The data array checks that every fill it accepts goes to a group
whose RAMs are ON. Each write-back queue entry records the group of its data (a dirty victim or
a line dropped on a hit) until the data has been moved to a line buffer, so only write-backs of
the draining group hold it back, and the power controller checks that a group that is OFF has no
such entry. A node reset in the middle of
a flush returns every group to ON with the RAMs powered, and the pipeline's initialization then
writes every tag invalid, so no way of a group that was going down is left valid. Note that a group
that was OFF at the reset is powered at once, without ``PWR_UP_DELAY``, because the power state
resets to ON with everything else.

The scrub interval timer sits in the power controller, on the free-running clock, and the step
machine (``shn_scrubber``) stays in the data array. When the timer has counted the interval it
raises a due flag, which opens the data array's clock. The scrubber then asks the pipeline for
its set, gets back the valid ways that are neither locked nor in a group that is OFF or waking,
and reads and rewrites them in the line-buffer read engine as one operation. Between steps the
scrubber is idle and every unit clock falls as usual, which is why the timer cannot live behind
a gate (it would stop with the clock it is meant to wake). The timer stands still while the node
is stopped, and the due flag is hidden while a Q-channel request waits, so a step never starts in
the cycle the node accepts. A step in flight makes the node deny.

The system power controller sits in another clock domain, so ``qreqn_i`` goes through
``shn_sync`` (two flops) before the Q-channel state machine looks at it. Every decision uses the
synchronized copy, which adds two cycles to each answer. ``qactive_o`` stays combinational from
the flit-pending inputs, because it is how a stopped node gets the controller to raise its
request again, and the controller may have stopped ``clk_i`` by then. We OR those inputs in at
the top, outside every unit, so that no unit has a path from an input port to an output port.
The buffer and tracker terms come from a register in the power controller and show a cycle
later. The top-level paths from the flit-pending inputs to ``qactive_o`` are not one-cycle paths,
because the controller synchronizes ``qactive_o``, so the constraints hold them to two clock
periods with a max-delay exception.

Reset
-----

The node's reset comes from ``shn_rst_sync``. ``rst_ni`` clears a capture flop at once, and two
plain flops pass the capture on, so the reset net is asserted and released at rising edges of
``clk_i``. Until that edge the node runs as usual. We need this because a partner built like the
node decodes ``flitv`` and the link-ups in several registers. An output that fell with ``rst_ni``
could land inside their setup window and leave, for example, a receive buffer's count and write
pointer disagreeing, after which the partner serves stale entries as if they were new.

The capture flop stays clear until the first plain stage has taken it. A pulse of any width is
therefore kept, also while ``clk_i`` is stopped, and the reset lasts at least two cycles. Every
register keeps its asynchronous reset pin, which is driven from a net that changes only after a
clock edge, so a unit whose clock is gated is reset without an edge of its own. The plain stages have no
reset, so at power-on the node's reset is unknown until the second edge with ``rst_ni`` low. The
testbench holds the synchronizer's output low across those edges, because the RAM models would
otherwise flag the random accesses of that window.

The link outputs are ANDed at the top with a register copy of the reset (``run_o`` of the
synchronizer), because the timing analysis of the layout does not time the clear arcs of the
reset pins. With the AND, the fall of a link output at a reset is a timed path from the reset
edge. Any other register that clears late through an untimed arc can at most cause a stray RAM
access in the cycle after the reset edge, and every RAM is either written by array
initialization or never read before it is written.

A partner may lower and raise its link-ups while ``clk_i`` is stopped, and no edge of ``clk_i``
would see the fall. So each outbound link-up passes through ``shn_link_catch``, a flop that the
low level sets and that clears at the next edge while link-up is high. While the link-up was high
at the last edge and the flop is set, the node sees the link-up as low. While ``clk_i`` runs that
happens only in a cycle in which the link-up is low anyway, so the catch adds no cycle. After
a stop it makes the stretch in which the clock was stopped the cycle of the fall for the senders'
credit counters, the flit masks and the link watch, which all read the caught link-ups.

Testbench
---------

The top-level testbench drives and checks the node at its ports, and the transaction-level model
predicts every response, the SLC and SF rows, and memory. The ports do not show in which order the
node runs the passes of requests for different lines, nor when a tracker's locks are released, and
both decide victims, fill ways, RRIP values and NRU bits. So the testbench has one view inside the
node, the pass monitor (``dv/tb/shn_hnf_pass_monitor.sv``), which is bound into the testbench top and
reads the POC queue, the tag pipeline and the top's flush-walk and way-group signals by
hierarchical reference.
It reports these events and nothing else:

.. list-table:: Pass monitor events
   :header-rows: 1
   :widths: 24 76

   * - Event
     - Fields
   * - Tracker allocated
     - tracker, kind (request, back-invalidation, flush), source, transaction ID and address of the
       request (for a flush tracker, the dirty line it writes back)
   * - Pass result taken without a replay
     - tracker, pass kind (first, complete)
   * - Tracker retired
     - tracker
   * - Flush pass taken
     - SLC set, way group, the way whose clean line it invalidated, and the dirty way it handed to
       a flush tracker
   * - Way group closed or opened
     - for each group, whether it closed or opened, and whether the rules say that it must close
       or open in this cycle

Apart from the flush pass, the monitor carries no way, victim, state or data. The scoreboard ties
each tracker to its request
and applies the request's deciding pass when the tracker's first result is taken. An allocation of
a completing step (an instruction fill, dirty snoop data, an atomic's or a declined stash's new
line) waits for the tracker's completing pass. Each pass sees as locked the ways of every other
live tracker and of trackers that retired in the three cycles before the result, because a pass
compares locks in P1 and its result is taken in P4. A back-invalidation takes the trackers
allocated for back-invalidations in the order of the passes that made them. The model then
predicts every victim and every way exactly, and the array check compares the rows way by way.

The scoreboard closes a way group in the model when the monitor reports the group closed, and
from then on the model follows the walk pass by pass. A flush pass that drops a clean line takes it out of the model
at once, and the line leaves its partition's occupancy in that cycle. The scoreboard checks that the
way is the lowest clean way of the group that no tracker locks, with the lock rules above. A flush
pass that hands a dirty line on is matched with the flush tracker allocated for that line in the
same cycle, and the model writes the line to memory and invalidates its way when that tracker's
pass is taken. A read of a line of the group is therefore a hit before the pass that
takes the line out and a miss after it, and a request that arrives while a flush tracker holds the
line waits behind it as it would behind any other tracker of its line. When a power-down is
withdrawn, the group opens in the model when the monitor reports it open, and the lines that no
flush pass took out stay in the model. When ``sram_pwr_o`` shows the group OFF, the model must hold
no line of it.

A pass chooses its victim among the open groups in P2 and replays in P3 if the group has closed
since, so the monitor delays a closing by one cycle and an opening by two. Each then comes out in
the cycle of the first pass result that it governs, and the scoreboard applies it before that
result. Beside each event the monitor gives the cycle in which the rules of *Serchio-HNF interface
specification*, Power, want it, worked out from ``OFF_REQ`` and the flush walk's handshake alone
and not from the group's state. A group must close in the first cycle in which ``OFF_REQ`` is
set. A withdrawn power-down must open the group in the cycle after the later of the first cycle
in which ``OFF_REQ`` reads clear and the cycle in which the group's last flush pass writes its tag
row in P3, and a pass that was on offer when ``OFF_REQ`` cleared counts, because it is issued
anyway. The scoreboard fails a closing or opening that comes in another cycle than the rules give.
The opening at the end of a power-up has no such cycle in the monitor and is taken as reported
(``test_withdraw_fills.py::power_up_opens_after_delay`` checks its delay).

For example, if ``OFF_REQ`` of group 1 is cleared by a write whose access cycle is cycle 100 while
the walk offers a pass of the group, and the pipeline takes that pass in cycle 101, the pass
writes its tag row in cycle 104 and the group opens in cycle 105. Its opening is reported in cycle
107, with the result of the first pass that could fill the group.

A flush pass writes its tag row in P3, a cycle before a tracker's result is taken in P4. The monitor
holds the flush pass for that cycle, so that flush passes and pass results come out in the order in
which they wrote the tag array. Only one pass is in P3 at a time, so the two never share a cycle. A
flush pass that hands a dirty way comes out in the same cycle as the allocation of its flush
tracker. A pass that neither drops a clean way nor hands a dirty way changed nothing and is not
reported. This happens when the group's only unlocked lines are dirty and their line already has a
tracker, or no tracker is free for the flush.

The monitor's outputs are read by the testbench through the hierarchy. It is bound from its own
file, so the gate-level runs, whose netlist has none of the names it reads, leave it out.
Two checkers are bound into the testbench top in the same way and report nothing. The CAM check
(``dv/tb/shn_hnf_cam_check.sv``) asserts at every back-invalidation allocation that the evicting
pass decides on another line and that every busy tracker of the victim line is younger than it,
and at every flush allocation that no tracker holds the line. The write-back queue check is
described under Victims and locks.

.. list-table:: Pass monitor outputs
   :header-rows: 1
   :widths: 30 16 54

   * - Port
     - Width
     - Meaning
   * - ``alloc_valid_o``
     - 1
     - A tracker is allocated in this cycle
   * - ``alloc_trk_o``
     - ``TRK_W``
     - The tracker
   * - ``alloc_kind_o``
     - 2
     - ``shn_trk_kind_e``: request, back-invalidation or flush
   * - ``alloc_src_o``, ``alloc_txn_id_o``, ``alloc_addr_o``
     - ``NID_W``, ``TXN_W``, ``PA_W``
     - Source, transaction ID and address of the request (for a flush tracker, the dirty line it
       writes back)
   * - ``pass_valid_o``
     - 1
     - A pass result is taken without a replay
   * - ``pass_trk_o``
     - ``TRK_W``
     - Its tracker
   * - ``pass_kind_o``
     - 2
     - ``shn_pass_kind_e``: first or complete
   * - ``retire_o``
     - ``N_TRK``
     - One bit for each tracker that retires in this cycle
   * - ``flush_valid_o``
     - 1
     - A flush pass took effect
   * - ``flush_set_o``
     - ``SLC_SET_W``
     - SLC set of the pass
   * - ``flush_grp_o``
     - 2
     - Way group being flushed
   * - ``flush_clean_valid_o``
     - 1
     - The pass invalidated a clean line
   * - ``flush_clean_way_o``
     - 4
     - Its way, the lowest clean and unlocked way of the group
   * - ``flush_dirty_valid_o``
     - 1
     - The pass handed a dirty line to a flush tracker
   * - ``flush_dirty_way_o``
     - 4
     - Its way, the lowest dirty and unlocked way of the group
   * - ``grp_close_o``
     - ``N_WAYGRP``
     - One bit for each group that closed, a cycle late
   * - ``grp_close_due_o``
     - ``N_WAYGRP``
     - One bit for each group that the rules close, in the same cycle as ``grp_close_o``
   * - ``grp_open_o``
     - ``N_WAYGRP``
     - One bit for each group that opened, two cycles late
   * - ``grp_open_due_o``
     - ``N_WAYGRP``
     - One bit for each group whose withdrawn power-down the rules open, in the same cycle as
       ``grp_open_o``

The monitor checks four things itself. A tracker that sets its decided bit must be the one whose
result is taken in that cycle, or the scoreboard would tie the pass to the wrong tracker. A flush
pass's ways must lie in its own group, and no pass result may share its cycle. After a
power-down is withdrawn, the walk may finish the pass of the group that it was offering but must
offer no other. The flush passes that the monitor follows from the walk's handshake must reach P3
three cycles after the pipeline takes them, as the pipeline's own do, so the opening cycle that
the monitor works out follows the pipeline's timing.

The testbench hands each event to the callables in ``flush_pass_listeners`` as a ``FlushPass``
(SLC set, group, clean way, dirty way), with ``None`` for a way the pass did not touch. The
scoreboard is the first of them. For
example, when group 2 of a set holds clean lines in ways 8 and 10 and a dirty line in way 9, the
first pass reports clean way 8 and dirty way 9, and the next one clean way 10 and no dirty way.
``test_flush_pass_events.py`` places clean and dirty lines in four sets, powers the group down and
checks that every line placed comes out in exactly one event, with its set and way. The model's
side is exercised by ``test_flush_walk.py``, where reads of a group's clean and dirty lines, copy-backs
and instruction fills meet the walk in its sets, and by ``test_flush_clean_lines.py``, where a
power-down is withdrawn while its group holds clean lines and a partition at its capacity limit
sends copy-backs while the walk drops its lines.

A pass whose victim by the rule is the line of an older or decided live tracker fails the check,
because the node must replay it. A line that MakeUnique or MakeInvalid drops leaves its way
unlocked, as the node does. The gate-level run leaves the monitor out, so there the scoreboard
decides a request when the ports first show it, which is exact only for requests that do not overlap
in one set. It sees no flush pass and no group event either. The scoreboard then closes a group when
the testbench writes ``OFF_REQ`` and opens a withdrawn one at once, a power-down of a group that
holds lines fails the check when the group goes OFF, and no gate-level test powers a group down.
