Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and who read only the
requirements and the plan. They worked concrete cases through it and recomputed its budgets, and
every finding below comes with the case that fails. Rows 1 to 12 are from the first review of the
plan and rows 13 to 16 from a second review of the plan as fixed. Later changes to the
architecture had reviews of their own, in the sections below: rows 17 to 20 for the data array
and the retry grant, rows 21 to 24 for the SF victim rule, rows 25 to 28 for the data
array's input register and the bound on a hit's wait, rows 29 and 30 for the registered
snoop summary and PCrdGrant event, and rows 32 to 34 for the hold of a due RAM in the cycle
that has room. Row 31 came from a failing test and rows 35 and 36 from a reading of the RTL, not
from a review, rows 37 to 40 from the review of row 36's change, rows 41 and 42 from a reading of the RTL and a
test, rows 43 to 45 from the review of the turns for the kept write-back queue entry, rows 46 to
49 from the review of the through-path change, rows 50 and 51 from failing tests, rows 52 to 54 from the review of the memory request credits, row 55 from the reduced-size mix, row 56 from the random mixes, rows 57 to 62 from the review of the locks table, row 63 from the test of the kept entry under replays and rows 64 to 69 from the review of a change for it that was not built, rows 70 to 78 from the review of the link-drop record and row 79 from its tests, rows 80 to 84 from the review of the reset and link timing change, rows 85 to 87 from the review of the atomics' line-buffer pair, row 88 from a reading of the RTL after it, rows 89 to 96 from the review of its fix and rows 97 to 103 from the review of the pass issue's round robin. No requirement was eased by any fix. A row that names no
passing test says so.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 28 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - Two head trackers for different lines both miss in one full SF (or SLC) set before either
       had its pass. Each locks the whole set for the other and both replay forever.
     - livelock
     - Only trackers that had their pass lock ways. The victim is also searched in the hazard CAM
       and the pass replays on a match. Replays go oldest first.
     - ``dv/unit/pipe/test_tag_pipe.py::set_lock_livelock``,
       ``dv/tb/test_back_invalidation.py::two_misses_in_one_full_set`` (SF),
       ``dv/tb/test_murphi_cases.py::murphi_pipe_victim_replay_livelock``, ``make model``. The
       livelock came back at the top level under random traffic (two passes replaying on each
       other's victim). The SLC victim search now skips younger trackers that have not had their
       pass (protocol-model finding 18), and ``dv/tb/test_random_reads.py`` and
       ``dv/tb/test_pipe_cases.py::victim_busy_replay_under_new_requests`` cover it.
   * - 2
     - A way-group flush meets a hit that holds a dirty way of the closing group (DAT-out credits
       at zero), skips it, and the group goes OFF with a valid dirty tag.
     - data corruption
     - A flush pass that finds a locked way of its group replays the set. OFF only after every
       set was flushed whole.
     - ``dv/unit/power/test_power_ctrl.py`` (re-walks until every set is flushed whole) and
       ``dv/tb/test_waygroups.py::flush_meets_dirty_way_locked_by_hit`` (a dirty way of the
       closing group held by a hit with no DAT-out credits).
   * - 3
     - WriteBackFull X evicts dirty SLC line V. Before V's data reaches the write-back queue, a
       ReadShared V misses SLC and SF and reads stale memory by DMT. A WriteUniqueFull V could
       also overtake V's write-back.
     - data corruption
     - The write-back queue entry is allocated at the deciding pass. Every pass searches the queue
       and a matching request waits.
     - ``dv/unit/pipe/test_tag_pipe.py`` and ``dv/unit/poc/test_poc_order.py::replay_waits_for_write_back_release``
       (a pass that finds its line in the queue waits), ``dv/unit/mem/test_mem_if.py::write_back_queue``,
       ``dv/tb/test_review.py::read_waits_for_dirty_victim_write_back`` (a ReadShared or WriteUniqueFull
       of the victim sent around the WriteBackFull that evicts it, with slow memory writes).
   * - 4
     - The node accepts the Q-channel request while the mesh holds link credits or a requester
       holds a PCrdGrant. A flit then lands in a gated buffer and is lost.
     - lost message
     - Held trackers count as busy. Receive buffers and credit logic are outside the unit clock
       gates, so a flit that arrives is kept and raises active. The sender holds its flits and
       raises flit-pending while the node is stopped.
     - ``dv/tb/test_qchannel.py::accept_when_idle_and_wake_by_flit_pending``,
       ``dv/tb/test_power.py::qchannel_deny_while_tracker_busy``,
       ``dv/tb/test_power.py::qactive_follows_flit_pending``
   * - 5
     - A freed reserved tracker is granted by QoS to a retried read. Four reads fill the reserved
       pool, each needs a back-invalidation that only the reserved pool could serve, and
       write-backs wait behind reads. A freed tracker can also go to a grant while a
       back-invalidation waits.
     - deadlock
     - Two credit types. Reserved trackers are granted only to copy-backs. A waiting
       back-invalidation gets a freed tracker before any grant.
     - ``dv/tb/test_back_invalidation.py::back_invalidation_uses_a_reserved_tracker``,
       ``dv/tb/test_review.py::reads_never_take_reserved_trackers``
   * - 6
     - CleanUnique from A with B and C sharing writes presence {A, B, C} without the unique flag
       and no later pass narrows it. A writes the line, and a ReadShared from D is served stale
       from memory.
     - stale data
     - The deciding pass writes the final SF state with the unique flag exactly as granted.
       Inclusion is stated as SF plus outstanding snoop targets.
     - ``make formal`` (``dv/formal/shn_inclusion.sby``: every decision keeps other holders
       unless it invalidates them), ``make model`` (messages model),
       ``dv/tb/test_review.py::clean_unique_leaves_requester_alone_and_unique`` (three sharers, one
       CleanUnique and a write, then a reader, with and without a clean SLC copy) and the CleanUnique
       rows of ``dv/tb/test_flows_dataless.py``.
   * - 7
     - ReadUnique from B with A and C sharing under DCT. A forwards UC data to B, B writes, while
       C's invalidating snoop is still queued and C reads the old value. A forwarding snoop to
       the whole target vector also gives B two CompData.
     - coherence violation
     - DCT only when the SF shows a single unique holder, which is then the only target.
       Otherwise invalidate first and take the data from the SLC or memory.
     - ``dv/tb/test_more_reads.py::read_unique_from_sharers_and_owner``, ``make model``
       (messages model with DCT)
   * - 8
     - Tag and SF arrays as 1R1W need 720 small macros with wide muxes, and one single-port RAM
       cannot take a read and a write for 0.95 passes a cycle.
     - cannot be built
     - Single-port RAMs banked by set (8 tag banks, 16 SF banks), each with a small write buffer
       that drains in idle cycles and forwards to reads.
     - ``dv/unit/sf/test_snoop_filter.py::forwarding_from_write_buffer``, synthesis at full size
       (``make synth``)
   * - 9
     - Same-set forwarding with no bubble puts compare, decision, lock mask, RRIP victim and row
       rebuild in one cycle, about 3.1 ns against 2.5 ns at the slow corner.
     - misses the clock
     - Same-set interlock: a younger pass to a set that an older pass will still write waits.
     - ``dv/unit/pipe/test_tag_pipe.py::back_to_back_and_interlock``,
       ``dv/tb/test_review.py::same_set_passes_back_to_back``, timing of ``make synth`` and
       ``make pnr``
   * - 10
     - Snoop-outcome narrowing passes on 30% of the mix push the pipeline past one pass a cycle
       (0.87 requests a cycle at half of them finding a holder).
     - target missed
     - As 6: the final SF state is written at the deciding pass, so no narrowing pass exists.
     - ``dv/tb/test_throughput.py::random_mix_rate``, which checks the accepted rate over 20,000
       requests and logs the passes by kind
   * - 11
     - One 1R1W line-buffer RAM needs about 0.9 writes and 0.8 reads a cycle before snoop and
       memory data are counted.
     - target at risk
     - Two 1R1W banks, one per beat, for two reads and two writes a cycle.
     - ``dv/unit/dbuf/test_data_buf.py::test_concurrent_traffic``,
       ``dv/tb/test_acceptance.py::streaming_hit_reads``
   * - 12
     - A patrol scrub step keeps the pipeline and data array enabled past 32 idle cycles, and a
       Q-channel that denies while scrubbing is enabled never accepts.
     - target missed
     - Scrub timer in the always-on part, paused while stopped. A scrub step counts as activity.
       The Q-channel denies only while a step is in flight.
     - ``dv/tb/test_scrub.py::scrub_finds_errors_within_one_walk``,
       ``scrub_lets_clock_enables_drop`` and ``scrub_waits_while_stopped``, with the timer in the
       power controller on the free-running clock
   * - 13
     - Write-back queue entries and line buffers wait on each other forever: every queue entry
       waits for a line buffer to move its data, and every line buffer belongs to a pass waiting
       for a queue entry.
     - deadlock
     - A pass, a flush pass included, takes a write-back queue entry only when a line buffer for
       that data is already allocated.
     - ``dv/tb/test_corner_cases.py::write_back_queue_and_line_buffers_full``,
       ``dv/unit/pipe/test_tag_pipe.py`` (no queue entry without a line buffer)
   * - 14
     - Quiescence is accepted while outbound credits are still due, so a credit returns to a
       stopped node and the counts of the two link ends no longer agree.
     - lost message
     - Also deny until the write-back queue is empty and every outbound credit counter is back at
       its full value.
     - ``dv/tb/test_power.py::qchannel_deny_while_credit_owed``,
       ``dv/tb/test_power.py::qchannel_deny_while_write_back_queued``
   * - 15
     - A way group is switched OFF before its flushed dirty data has left the RAM, so the
       write-back reads a powered-down way.
     - data corruption
     - OFF only when, in addition, no write-back queue entry still has its data in the group and
       no data-array operation on the group is pending.
     - ``dv/tb/test_power.py::power_down_during_miss_fill`` and
       ``power_down_while_line_buffers_busy``, with dirty lines written back by flush trackers,
       and the power controller's assertion ``a_off_after_drain``
   * - 16
     - A reset of the node in mid-traffic leaves the two ends of a link with different credit
       counts.
     - deadlock or lost message
     - A link-up signal per channel that drops with reset. While it is low the
       sender sends nothing and both ends discard their credits. The receiver issues a full set
       after it rises.
     - ``make formal`` (``dv/formal/shn_credit.sby``: credit conservation across resets),
       ``dv/tb/test_links.py::reset_alone_in_mid_traffic``,
       ``dv/tb/test_reset.py::reset_in_mid_traffic``, ``dv/unit/links/test_link_rx.py``

Review of the data-array and retry-grant changes
------------------------------------------------

A reviewer who had no part in the changes read the requirements and the changed plan: ways
rotated over their group's RAMs by set, hits waiting per RAM, and the retry grant chosen a cycle
ahead. Rows 17 and 18 concern the data array, rows 19 and 20 the retry grant.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 28 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 17
     - A hit to RAM 3 reads its beats in cycles 21 and 22, and a hit to idle RAM 9, no longer held
       back, reads in 22 and 23. Two beats reach the one hit output in cycle 22 and one is lost.
       Pushing every read through one path instead caps reads at one beat a cycle, below the 0.85
       to 1.05 beats a cycle that hits, victims and merges need.
     - data loss, or target missed
     - Two read paths, each one beat a cycle with its own decoders: hits to DAT out, and victim,
       merge, atomic, flush and scrub reads to the line buffers. Each path has one issuer, which
       starts a line only with room for both beats (for a hit, in the DAT-out buffer), and the
       second beat has its RAM in the next cycle.
     - ``dv/unit/data/test_slc_data.py::test_two_paths_back_to_back`` (hits to two idle RAMs in
       consecutive cycles beside a line read), ``test_hit_passes_busy_ram``, ``test_way_rotation``
       and ``test_streaming_hits``, ``dv/tb/test_review.py::hits_to_two_idle_rams_back_to_back``
   * - 18
     - A WriteBackFull swaps dirty victim A out of set 100 way 5 beat by beat. A's beat 0 shows a
       double-bit error after B's beat 0 is written, and the poison write-back lands on B's row.
     - data corruption
     - Only reads that leave their line in place (hit, merge, atomic, scrub) write corrections
       back. Victim, flush and drop reads poison the outgoing copy only. The tracker sets the
       command's ``line_leaves`` on flush reads, drop SLC reads and dirty victim reads, and
       ``victim`` with the write-back queue entry on swaps and dirty victim reads, so that the
       error record carries A's address and not B's.
     - ``dv/unit/data/test_slc_data.py::test_leaving_line_not_written_back`` (a drop read and a
       swap with a double-bit error, each followed by a fill of the way, and a merge read that
       does write back), ``test_victim_record_address`` (records of swaps and victim reads
       against the line of the queue entry),
       ``dv/unit/poc/test_poc_line_leaves.py::line_leaves_and_victim_marks`` and
       ``dv/tb/test_review.py::double_bit_error_in_a_way_filled_next``
   * - 19
     - The retry table has 32 entries for 64 requesters, two credit types and 16 classes, so a
       33rd waiter finds no entry.
     - hang, if nothing else serves it
     - As the specification already says, the request waits at the head of the REQ buffer, grants
       stop, and it takes the next freed tracker. Grants resume after it.
     - ``dv/unit/ingress/test_req_ingress.py::full_table_next_requester_completes`` and
       ``retry_table_full``, ``dv/tb/test_retry.py::retry_table_full_request_waits_at_head``
   * - 20
     - A starving class-2 entry is granted in cycle t. With a stale starving flag the choice made
       in t grants class 2 again ahead of a waiting class 12, and a stale turn order gives one
       requester two grants in a row within its class.
     - QoS order broken for one grant
     - The choice made in the grant cycle applies the grant's whole effect: the granted entry
       leaves its pool and comes back, if it keeps waiters, as the youngest and not starving. A
       new waiter is applied in the same way. Simulation checks every cycle that the registered
       choice equals the one that the registers give.
     - ``dv/unit/ingress/test_req_ingress.py::starving_entry_granted_with_higher_class_waiting``,
       ``starvation_crossed_in_the_cycle_of_a_grant``, ``two_requesters_of_one_class_take_turns``,
       ``many_waiters_of_one_requester_beside_a_lower_class``,
       ``back_to_back_grants_of_both_types``, ``waiter_counted_a_cycle_before_the_free``,
       ``waiter_counted_in_the_cycle_of_the_free`` and
       ``waiter_arriving_in_the_cycle_of_the_free``, each checked against a model of the
       specification's grant order, and at the top level ``dv/tb/test_retry.py::grant_waiter_counted_just_before_a_free``,
       ``grant_many_top_class_waiters_of_one_requester``, ``grant_back_to_back_both_credit_types``,
       ``grant_starvation_crossed_at_a_grant`` and ``grant_two_requesters_of_one_class_take_turns``

Review of the SF victim change
------------------------------

A reviewer who had no part in the change read the requirements and the changed rule: an SF
victim whose line only younger trackers without their deciding pass hold is taken, and its
back-invalidation goes in front of those trackers. Rows 21 to 24 are its findings.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 28 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 21
     - A back-invalidation placed in front of the younger trackers of its line is the youngest
       tracker of the line by age. A request for the line that arrives next links behind it, so
       once it retires two trackers of the line are heads, and a second unique grant can follow.
     - coherence violation
     - The hazard CAM links a new tracker behind the line's tail flag, not behind the youngest
       tracker. A back-invalidation placed in front takes the tail only when the line had no
       tracker.
     - ``dv/unit/poc/test_poc_demote.py::back_invalidation_goes_in_front`` (a read that arrives
       after the back-invalidation links behind the last read), the CAM's assertion of one head a
       line, and ``make model`` (the tag pipeline model with SF victims and same-line chains)
   * - 22
     - A write that is the displaced head has already sent DBIDResp and taken a cluster's dirty
       data before its deciding pass, so its pass misses the SF and the only copy is dropped.
       Displaced heads that keep their line buffers can also leave none for the
       back-invalidations in front of them.
     - data corruption, deadlock
     - No response leaves a tracker before its deciding pass, so a displaced head has sent
       nothing and holds no data. A displaced head gives its line buffer back while it sleeps and
       asks for one again when it heads its line.
     - ``dv/unit/poc/test_poc_demote.py::displaced_write_holds_its_line_buffer`` (DBIDResp only
       after the back-invalidation retires), ``displaced_heads_give_back_line_buffers`` (32
       back-invalidations in front of 32 buffer-holding heads) and
       ``displaced_heads_with_few_line_buffers``
   * - 23
     - The oldest miss finds an SF victim it may take, but no tracker is free for the
       back-invalidation, because copy-backs keep the reserved trackers busy and the general
       ones are full. It replays, and the next freed tracker goes to a waiting copy-back.
     - livelock
     - A back-invalidation that finds no free tracker makes ingress hold the next freed tracker
       for a back-invalidation, ahead of grants and new requests, while the pipeline asks again.
       Replays go oldest first, so the oldest miss takes it.
     - ``dv/tb/test_back_invalidation.py::sf_victim_line_kept_busy_with_reserved_trackers_taken``
       (copy-backs hold the reserved trackers while a stream of reads keeps the victim line busy)
   * - 24
     - If the same-set interlock ordered passes by tracker age, an older pass that takes an SF
       victim would not wait for a younger pass of the set that has just added a cluster to the
       victim's presence vector, and that cluster would never be snooped.
     - coherence violation
     - None needed. The interlock holds a pass behind every pass ahead of it in the pipeline,
       whatever their ages.
     - ``dv/unit/pipe/test_tag_pipe.py::back_to_back_and_interlock``, ``make formal``
       (``shn_inclusion``)

Review of the input register and hit-wait changes
-------------------------------------------------

Rows 25 to 28 are the findings of the review of the data array's input register in front of its
line-buffer queues and of the bound on a hit's wait for its RAM.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 28 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 25
     - A swap in the data array's input register is counted in neither queue's ready, so the
       line-read queue takes a line read while it holds 7 entries and a swap waits in the
       register, and the register then cannot drain.
     - low (wording)
     - None needed. Swaps go to the line-read queue, and its ready counts any command for that
       queue in the register. The change note now says so.
     - ``test_slc_data.py::test_full_read_queue_swap_then_read`` (the queue and register full,
       then a swap and a line read back to back), and assertion ``a_in_drains`` in every test of
       the data array
   * - 26
     - A hit whose RAM is held finds the output buffer's room taken by a hit to another RAM
       while its own RAM drains, and with a steady stream of such hits the hold comes and goes
       and the held hit never starts.
     - unbounded wait
     - While any RAM is held, only hits of held RAMs may start, so the room stays for the held
       hit until its RAM has drained.
     - ``test_slc_data.py::test_hit_wait_bounded_beside_hits`` (hits to three other RAMs beside
       the stream, 39 cycles). It also passed before the fix, so it does not reproduce the case.
       ``test_slc_data.py::test_hit_wait_paced_dat_out`` reproduces it with DAT out freeing room
       for one line at a time. It failed while the hold was set a cycle after the room came back
       (row 31) and passes now.
   * - 27
     - A wait counter that wraps past 63 while DAT out is back-pressured sets the hold only in
       one cycle of every 64.
     - unbounded wait
     - None needed. The counter saturates at 32, which the design description now states.
     - ``test_slc_data.py::test_hit_wait_after_dat_backpressure`` (DAT out withheld for 70, 100 and
       133 cycles of the hit's wait, then freed). A copy whose counter wraps, and so holds only at a
       count of 32, failed it and the other two hit-wait tests, with the hit starting 26 to 252
       cycles after room came back. A copy that wraps and holds at any count from 32 to 63 passes
       those two and failed this one, the hit starting 26 and 28 cycles after room came back in two
       of the three rounds. The test failed on the design too, by a cycle, until the fix of row 31.
   * - 28
     - The hold is a register set from the counter, so a fill can still start in the cycle after
       the 32nd cycle of waiting, against the rule as first worded.
     - low (figure)
     - The rule gives the cycle in which the RAM closes: the second after the 32nd cycle of
       waiting.
     - ``test_slc_data.py::test_hit_wait_bounded`` (41 cycles from the command to the first
       beat, against 32 and 9 to drain)

Review of the snoop summary and ingress event changes
-----------------------------------------------------

A reviewer who had no part in the changes read the requirements and the change note: the snoop
summary registered from the snoop table's next state, the next SNP flit through an AND-OR over
the grant, and the PCrdGrant event of ingress registered. Rows 29 and 30 are its findings.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 28 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 29
     - A grant goes to the last waiter, and nothing else keeps ingress busy. Its clock enable
       drops, the event register keeps its 1, and the configuration unit counts one grant in every
       gated cycle until the requester resends.
     - medium
     - The event register is part of ingress's busy term, and the configuration unit wakes on
       every event input. ``a_top_pcrd_event_clocked`` checks on the free-running clock that
       ingress is clocked whenever the event is high. The case does not arise as described,
       because a grant holds its tracker for the requester and a held tracker keeps ingress busy
       until the resend: with the event register taken out of the busy term on a copy, the test
       below still passed.
     - ``dv/tb/test_retry.py::grant_counted_once_with_a_late_resend`` (the requester resends 100
       cycles after its grant, and the counter must read one)
   * - 30
     - The registered summary moves the answers' decode, the snoop table's next state, the
       completion pick and the 64-way AND-OR in front of the summary registers, and the change
       gave no slack for that path. (The answers reach the snoop engine from registers of the
       data buffer, not from the mesh ports.)
     - low
     - Full-size synthesis of the registered summary missed the clock into the summary registers
       and into the registered tracker index. Only the one-hot pick is registered now, and the
       index and summary are AND-ORs over it. The path into the pick is timed by ``make synth``.
     - ``make synth``, ``dv/unit/snoop/test_snoop_engine.py`` with ``a_snp_done_summary`` and
       ``a_snp_done_lowest``, and every seed of ``dv/tb/test_random_mix.py`` and
       ``dv/tb/test_random_reads.py``. The pick was later formed ahead of the answer checks, and
       ``test_snoop_engine.py::last_two_targets_close_together`` and
       ``::answers_for_two_trackers_together`` cover that form with ``a_snp_pick_ahead``.

Found by a failing test
-----------------------

Row 31 came from a failing test, not from a review.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 28 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 31
     - The hold is registered from the room for a line, so in the cycle in which DAT out frees room
       the held RAM is not yet closed. A hit to another RAM, a fill or a line read takes the room,
       and with DAT out freeing room for one line at a time the held hit waits for as long as the
       stream of fills and line reads lasts (622 cycles in the test).
     - unbounded wait
     - The counter's limit is registered as the RAM being due, and a due RAM is held in every
       cycle that has room for a line, the same cycle included. The RAM still closes in the second
       cycle after the 32nd cycle of waiting when there is room.
     - ``test_slc_data.py::test_hit_wait_paced_dat_out`` and
       ``test_slc_data.py::test_hit_wait_after_dat_backpressure`` (both failed before the fix),
       with ``test_hit_wait_bounded`` and ``test_hit_wait_bounded_beside_hits``

Review of the hit-wait hold and exclusive monitor changes
---------------------------------------------------------

A reviewer who had no part in the changes read the requirements and the change note: a due RAM
held in the same cycle as the hit path has room for a line, and the exclusive monitor check moved
from P3 to P2 with the answer registered into P3. Rows 32 to 34 are its findings. All three are
gaps in the wording of the ordering rule for the data-array RAMs, and the design was left as it
was. The reviewer found no fault in the exclusive monitor change.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 28 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 32
     - Hits of RAM 3 and RAM 7 wait behind a full output buffer until both RAMs are due, and DAT
       out then frees room for one line. Only one of the two can start, and the rule forbade a
       hit of another RAM to start while a held hit waited, so no design could meet it. Nor did
       it say which of the two goes first.
     - medium (spec gap)
     - The rule now lets only hits of held RAMs start while any RAM is held, the oldest first
       among those whose RAM is free. A hit of a RAM that is not held waits even when it is
       older. This is what the design does.
     - ``test_slc_data.py::test_hit_wait_two_held_rams`` (two hits of RAM 9, then one each of
       RAMs 3 and 7 in either order, with room for one line every 14 cycles. The first hit of
       RAM 9 goes first and the RAM 3 and RAM 7 hits follow in age order. The second hit of RAM
       9 is older than both but its count started again, so it goes last.)
   * - 33
     - A RAM is due while corrected beats of earlier hits take up the fix-up queue and DAT out
       has room. The design does not hold the RAM, because its room counts the fix-up queue, and
       a line read starts on it. A model of the rule as worded, with room on DAT out alone, flags
       that read.
     - low (wording)
     - The rule defines room as the design computes it: the output buffer (6 beats) and the
       fix-up queue (4 beats) can each take two more beats, counting the beats still in the
       read path.
     - ``test_slc_data.py::test_hit_wait_fixup_queue_full`` (two hits with a single-bit error in
       every beat are taken 3 and 2 cycles before the due RAM closes. A line read starts on it in
       the closing cycle, before the last fix-up is written, and the hit starts 2 cycles later.
       The same run without errors, with the same beats on DAT out, starts nothing on the RAM
       from its close to the hit.)
   * - 34
     - Hits A and B wait for RAM 2 and A starts in cycle 100. The rule did not say whether that
       cycle counts for B, so a model could expect B's hold one or two cycles before the design
       gives it and flag a fill that the design takes.
     - low (figure)
     - The rule now says that a hit waits from the cycle after it is taken, and after a start in
       cycle s from cycle s + 2. The RAM therefore closes in cycle a + 34 for a hit taken in
       cycle a and in cycle s + 35 after a start in cycle s, as measured on the design.
     - ``test_slc_data.py::test_hit_wait_hold_first_cycle`` (a RAM streaming fills, in two rounds
       one cycle apart. For both starting points no fill is taken from the close to the hit's
       start, and one round takes a fill in the cycle before the close. Moving either expected
       close by one cycle, earlier or later, makes the test fail.)

Found by reading the RTL
------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 28 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 35
     - A pass evicts line L from the SF and is given a back-invalidation tracker, and the flush
       pass one cycle behind it hands L, dirty in the SLC, to a flush tracker. The first tracker is
       at the allocation port in that cycle and not yet busy, so the flush pass's CAM search misses
       it, and ingress compared only a request's line with the searched lines. The flush tracker
       was allocated next and linked behind the decided back-invalidation through the CAM's
       fallback, which the hazard proof leaves out. The mirror case (an evicting pass one cycle
       behind the flush pass of its SF victim) is the same. Two cycles apart, the first tracker is
       busy and the search finds it.
     - medium
     - Ingress also compares the back-invalidation or flush tracker at its allocation port with
       the lines searched in that cycle, and refuses a second tracker of that line. The flush walk
       comes back to the set and the evicting pass replays. Other lines and ordinary requests do
       not wait.
     - ``dv/unit/ingress/test_req_ingress_bi_line.py::flush_refused_beside_back_invalidation_of_its_line``
       and ``::back_invalidation_refused_beside_flush_of_its_line`` (both failed before the fix),
       with ``::other_lines_not_held``. At the top level
       ``dv/tb_small/test_review_races.py::flush_and_back_invalidation_meet_on_one_line`` times an
       evicting read against the flush walk at five offsets and must see the refusal in both
       orders. It logs the flush pass refused one cycle behind the evicting pass, and the evicting
       pass refused one cycle behind the flush pass. On a copy without ingress's comparison it
       failed, with the scoreboard's victim check and the CAM checks ``a_cam_front_undecided`` and
       ``a_cam_flush_line_idle``.
   * - 36
     - Line L is dirty in the SLC after WriteCleanFull and dirty again in its cluster. A pass
       evicts L from the SF and is given a back-invalidation tracker, and the pass one cycle
       behind it takes L as its SLC victim. The victim search misses the tracker, which is not
       busy yet, and the victim's write-back takes a write-back queue entry of L. The tracker's
       completing pass misses in the SLC and queues the cluster's data as a second entry of L.
       A completing pass did not search the queue, and the queue sends ready entries in any
       order, so the older SLC data could reach memory last. A victim write-back that is still
       queued when L is chosen as SF victim later gives the same pair of entries.
     - high
     - A back-invalidation's completing pass with dirty data replays while the queue holds its
       line, as a deciding pass does, and asks again when an entry is released. The queue's
       ``a_wbq_line_once`` checks that no line has two entries.
     - ``dv/unit/pipe/test_tag_pipe_bi_wbq.py::back_invalidation_waits_for_victim_write_back``
       (failed before the fix), and at the top level
       ``dv/tb_small/test_review_races.py::back_invalidation_waits_for_queued_victim_of_its_line``,
       which queues the victim write-back while memory holds credit back and logs the
       back-invalidation's replays on it. That test takes the later variant, not the one-cycle
       race. On a copy without the fix it failed, with ``a_wbq_line_once``.

Review of the write-back ordering change
----------------------------------------

A reviewer who had no part in the change read the requirements and its change note: a
back-invalidation's completing pass with dirty data replays while the write-back queue holds its
line (row 36). Rows 37 to 40 are the findings. The first three depended on pipeline details that
the note left out, so we worked each one through the RTL cycle by cycle. Rows 37 and 38 cannot
happen, row 39 can and is fixed, and row 40 corrected the wording of the retirement bound.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 28 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 37
     - A pass takes dirty line L as its SLC victim in cycle c. If its queue entry were written
       only once the data had been read, a WriteNoSnp of L deciding in c + 1 would miss in the
       queue, and its write would become a second entry of L behind the victim's.
     - none (cannot happen)
     - No change. The entry is allocated at P3 in the cycle the tag is written, before the data
       is read, and the queue's search counts an allocation of the same cycle, so even the pass
       one cycle behind finds L (the P0 interlock keeps a pass of L three cycles behind anyway).
       WriteNoSnp and WriteUnique take their entry at the deciding pass, and any other entry
       taken by a completing pass, apart from a back-invalidation's (row 36), belongs to a
       tracker whose deciding pass searched the queue and which then blocks both victim searches
       and the flush walk on its line. The new ``a_wbq_victim_with_tag`` checks that a dirty
       victim's entry comes with its tag write.
     - ``dv/unit/mem/test_mem_if.py`` checks searches of a line allocated in the same cycle, and
       ``a_wbq_victim_with_tag`` held in the pipeline unit tests and the five top-level modules
       run. No test writes L in the cycle after its eviction, because the pipeline testbench
       stands in for the queue's search.
   * - 38
     - Back-invalidation B's completing pass replays on a queue hit of L, and memory's Comp
       retires the entry in the same cycle. Had B then waited for a release that had already
       passed, it would never ask again, L would stay held and quiescence would be refused.
     - none (cannot happen)
     - No change. A pass that hits at P2 finds an entry not yet released, and the tracker counts
       every release from its pass grant to its result, so a release before or in the result's
       cycle makes it ask again at once, and only a tracker that has seen none waits for the
       next one. Any release wakes it, and a wasted pass just replays again. No assertion was
       added, because the tracker cannot see the queue's entries cheaply.
     - ``dv/unit/poc/test_poc_order.py::back_invalidation_wakes_on_release_near_replay``
       (release one cycle before the result, in its cycle, one after and five after). With the
       release in the result's cycle ignored, it hangs.
   * - 39
     - The queue is full of dirty victims of instruction fills and copy-backs, whose passes
       follow each other through the pipeline. When L's entry retires, B asks for its completing
       pass, which is issued ahead of replays and first passes, but the passes already in P0 to
       P3 decide first and take the freed entry. B replays on the full queue, and the same can
       happen at every release, so its wait had no bound. Any back-invalidation that met a full
       queue had the same wait before the change.
     - medium
     - The last free entry is kept for back-invalidations. Every other pass that needs an entry
       replays on a full queue while one entry or none is free (the queue's ``nearly_full_o``),
       and a back-invalidation replays only when none is. B then competes only with other
       back-invalidations, whose completing passes are issued oldest first. The pipeline's
       ``a_wbq_last_kept`` checks the rule.
     - ``dv/unit/pipe/test_tag_pipe_bi_wbq.py::back_invalidation_keeps_last_write_back_entry``
       (failed before the fix), and ``dv/unit/mem/test_mem_if.py`` checks ``nearly_full_o``
       every cycle. At the top level
       ``dv/tb_small/test_review_races.py::back_invalidation_takes_kept_entry_beside_waiting_writes``
       logs the back-invalidation taking the last free entry while writes replay on it. On a
       copy without the kept entry it failed, with ``a_wbq_last_kept``. Other back-invalidations
       could still hold B off until row 41's turns.
   * - 40
     - The retirement bound given with the proof results (50 cycles once a tracker heads its
       line) did not say whether it covers the new wait for an older write of the line.
     - low (figure)
     - The proof reads the pipeline's decision as changed, so its back-invalidation task now
       includes a replay on a queue hit. Its environment counts the queue's release as an answer
       within two cycles, like every other grant and answer, so the 50 cycles leave out memory's
       write latency and the queue's drain, and the proof results now say so. We did not derive a
       bound that includes memory's Comp.
     - The nine bounded tasks of ``dv/formal/shn_retire.sby`` (its job in ``make formal``),
       ``back_inv_flush`` among them, passed again at depth 54 after the change

Turns for the kept write-back queue entry
-----------------------------------------

Rows 41 and 42 came from a reading of the RTL and from the top-level test of the kept entry, not
from a review. Rows 43 to 45 came from a design review of the change.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 28 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 41
     - The queue is full and back-invalidation B waits for an entry. Its completing pass replays
       at once and reaches P3 about once in eight cycles, between the passes of other trackers.
       A freed entry went to the first back-invalidation pass at P3, so a younger one whose
       completing pass came just after each release took it every time, and a stream of them
       could hold B off without limit.
     - medium
     - A back-invalidation whose pass replays on the queue is marked as waiting, and while any
       waits the last free entry goes only to the one whose turn it is. Turns go by tracker
       number after the one served last, so at most 63 come before B's (Ordering, last free
       write-back queue entry). The pipeline's ``a_wbq_turn_kept`` checks the rule.
       ``a_bi_turn_bound``, ``a_bi_wait_bound`` and ``a_bi_wait_turns`` check the bound in
       ``dv/tb/shn_hnf_wbq_check.sv``, which is bound into the top-level testbench only, because
       the bound needs every waiting tracker to be woken and ask for its pass, which the
       pipeline's own testbench does not model. Rows 43 and 44 changed the turn and the bound.
     - ``dv/tb_small/test_wbq_bound.py::back_invalidations_wait_for_write_credit``, whose check of
       the turn order failed on the RTL before the change (single credits went to trackers 57,
       55, 58 and 56). On copies of the design with the turn's own tracker refused the entry,
       and with the turn never passed on, the assertions above failed in the same test.
   * - 42
     - While memory holds write credit back and the queue is full, every waiting
       back-invalidation replays at once, and completing passes are issued before replays and
       first passes. In an early version of ``test_wbq_bound.py`` four of them kept out of the
       pipeline the first passes of four reads of lines on other memory nodes, which need no
       queue entry, for the 5,000 cycles in which credit was held. Three younger
       back-invalidations asked for their first completing pass in the 40 cycles traced and got
       none. The retirement bound assumes a pass grant within two cycles of its first chance, and
       this breaks it. A turn's pass can be kept out in the same way by enough older completing
       passes (Ordering).
     - medium
     - Fixed with row 44.
     - ``dv/tb_small/test_wbq_bound.py::back_invalidations_wait_for_write_credit``, in which eight
       reads of lines on memory nodes 0 to 3 must finish within 2,000 cycles beside 11 waiting
       back-invalidations (see row 44).
   * - 43
     - Three entries free at once. Holder H takes one in cycle 0, and its waiting bit clears in
       cycle 1. In cycle 1 the turn still names H, and the next waiter N, one cycle behind, takes
       a second entry out of turn. The search read the registered bits, so in cycle 2 the turn
       named N, whose bit had just cleared, and a third waiter one cycle behind N replayed on the
       last entry. A turn that ended only on the clearing of its holder's bit would never end
       then. A round-robin pointer loaded from the live pick instead of the turn could skip
       tracker 0 after 63 with waiters 63, 0 and 5.
     - medium
     - A turn ends on the level of its holder's cleared bit, the search starts after the turn's
       own tracker and leaves out a waiter served in the same cycle, and a stale holder counts as
       another tracker's turn for that cycle. ``a_wbq_turn_waits`` checks that a turn names a
       waiting tracker within one cycle, and ``a_wbq_turn_advance`` that each advance lands on
       the first waiter after the old holder.
     - ``dv/unit/pipe/test_tag_pipe_turns.py``, once with holder 63 and waiter 0 behind it and
       once with holder 20 and waiter 21. The top level cannot place tracker numbers, so the case
       is tested at the pipeline. On a copy with the served waiter left in the search both cases
       failed and ``a_wbq_turn_waits`` fired. On a copy whose search always took the lowest
       waiter, ``a_wbq_turn_advance`` fired in ``test_wbq_bound.py``.
   * - 44
     - The queue is full, and the back-invalidations of trackers 10 to 19 wait with the turn at
       17. Each replay asked again at once, so the older completing passes of trackers 10 to 16
       filled the issue slots of the pass loop and kept 17 out, while releases went to 10, 11
       and 12 out of turn. A turn then lasted several releases, and the stated 16 cycles a turn
       did not hold. Row 42 is the same effect on other trackers.
     - high
     - A back-invalidation whose completing pass replays for want of an entry sleeps, as after a
       queued-line replay, and is woken by the next release or by the start of its turn. The
       pipeline sends the new holder's tracker number to the tracker queue in the cycle the turn
       moves. The bound is now 80 cycles with a free entry a turn and 5,120 a waiter (Ordering),
       which ``a_bi_turn_bound``, ``a_bi_wait_bound`` and ``a_bi_wait_turns`` check. The
       retirement proof's environment gives a sleeping back-invalidation its release as after a
       queued-line replay.
     - ``test_wbq_bound.py`` with 11 back-invalidations waiting at once and eight reads of lines
       on memory nodes 0 to 3 beside them, which must finish within 2,000 cycles. On the RTL
       before the fix a read was not finished after 2,000 cycles and the test failed. On a copy
       that refused the holder its entry, ``a_bi_turn_bound`` fired. A copy without the turn wake
       still passed this test, because no release in it leaves a free entry for a sleeping
       holder. The pipeline test of row 43 checks the wake and failed on that copy.
   * - 45
     - A check that a turn holder which sees a free entry at P3 takes it would also fire when the
       holder's pass replays for another reason, such as a queued write of its own line. The
       length of a turn was also not a stated number.
     - low
     - ``a_wbq_turn_taken`` checks only that such a holder never replays for want of an entry.
       A turn's length is stated in Ordering as 80 cycles with a free entry.
     - ``test_tag_pipe_turns.py``. On a copy that refused the holder the last entry,
       ``a_wbq_turn_taken`` fired in both cases.

Review of the through-path change
---------------------------------

The through-path change removes paths that run straight from an input port of a unit to one of
its output ports where the port budgets leave little room. A reviewer who had no part in it read
the requirements and its change note, and rows 46 to 49 are the findings. Row 46 could deadlock
the node and is fixed, row 48 cannot happen, and rows 47 and 49 corrected a test and the wording
of the timing results. Row 50 was found by a test that came with the way-group work on main.


.. list-table::
   :header-rows: 1
   :widths: 4 34 12 28 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 46
     - The system controller stops ``clk_i`` once the node has accepted. With ``qactive_o`` taken
       from a register, a sender's ``flitpend_i`` reaches no edge, ``qactive_o`` stays low and the
       controller never restarts the clock, so the sender holds ``flitpend_i`` forever.
     - deadlock
     - The inbound ``flitpend_i`` inputs are ORed into ``qactive_o`` at the top, outside every
       unit, and the power controller registers only the receive-buffer and tracker terms. The
       constraints hold the top-level paths from those inputs to ``qactive_o`` to two clock
       periods, because the controller synchronizes ``qactive_o`` and a wake-up is not a one-cycle
       path. The Power section of the specification gives the combinational term again.
     - ``dv/tb/test_qchannel.py::flit_pending_wakes_node_with_clock_stopped`` holds ``clk_i`` low
       after accept, raises each inbound ``flitpend_i``, expects ``qactive_o`` with no clock edge,
       then restarts the clock and serves a held request. It fails on the registered
       ``qactive_o`` of the change, and mutant m39 (the top without the flit-pending term) is
       killed by it.
   * - 47
     - A check that after every edge ``qactive_o`` equals the flit-pending of the cycle before
       ignores the buffer and tracker terms, which also keep ``qactive_o`` high. It passed only
       because a stopped, idle node has neither.
     - low (test)
     - ``dv/tb/test_power.py::qactive_follows_flit_pending`` compares ``qactive_o`` after every
       edge with the flit-pending of that cycle or the buffer and tracker terms of the cycle
       before, read at the power controller.
     - That test passes. ``dv/unit/power/test_power_ctrl.py`` checks the registered terms a
       cycle late (``q_deny``, ``q_active_for_kept_flit``), and mutant m40 (no buffer term) is
       killed by it.
   * - 48
     - If a pass could stay in P2 while P1 holds another pass, the registered exclusive match
       would load the match of the P1 pass (another line) and a waiting StoreExcl would see a
       false success, or, with the register held, miss a monitor update made during the stall.
     - none (cannot happen)
     - No change to the match. The stage registers after P0 shift every cycle and P2 loads
       whenever P1 holds a pass, so a pass spends exactly one cycle in P2. The tag pipeline's
       ``a_p1_p2_together`` asserts that a pass in P2 was in P1 in the cycle before, with the line
       the atomics unit compared then, and that it moves on to P3.
     - The assertion runs in every pipeline unit test and top-level test, and
       ``dv/unit/pipe``, ``dv/unit/atomics`` and ``dv/tb/test_exclusives.py`` passed with it.
       No directed stall test was written, because P2 cannot stall, and no mutant breaks the
       assertion, because a stall needs a change of more than one line.
   * - 49
     - The change's row for ``tag_pwr_i`` and ``sf_lk_ready_i`` to ``pass_ready_o`` read as if
       the path had been removed. It only takes both readies at the last gate, and synthesis gave
       the same logic delay before and after (59.6 ps), so the gain came from the new budgets.
     - low (wording)
     - We record here that the change only shortens this path. The through-path timing of the reduced
       netlist after the change gives these least margins: ``u_pwr`` 670.6 ps over all its
       paths, with no path left from ``rx_pending_i`` or to ``grp_closed_o``, ``u_dbuf`` 189.1 ps
       with ``alloc_gnt_o`` gone, ``u_pipe`` 114.4 ps (``sf_lk_ready_i`` to ``pass_ready_o``)
       with ``sf_lk_line_o`` gone, and no through-path in ``u_atom`` or ``u_data``. The same run
       found ``u_ingress`` ``vcam_valid_i`` to ``bi_avail_o`` at 89.9 ps. The search valids now
       enter ``bi_avail_o`` after the line compares, but synthesis gave that path almost the same
       logic (91.7 ps of margin), so it is still under the 100 ps asked and is not fixed.
     - ``tools/through_paths.py`` on the reduced netlist under the budgets of the change, before
       and after the ingress change. Mutant m42 (one search valid left out of ``bi_avail_o``) is
       killed by ``dv/unit/ingress/test_req_ingress_bi_line.py``.
   * - 50
     - A powered-up way group opened ``PWR_UP_DELAY`` + 1 cycles after ``sram_pwr_o`` showed it
       ON, one cycle later than the Power section of the specification gives.
     - low
     - The wake count starts at ``PWR_UP_DELAY`` - 1, and with a delay of 0 the group goes from
       OFF to ON in one step.
     - ``dv/tb/test_withdraw_fills.py::power_up_opens_after_delay`` (delays 8 and 0), which
       failed before the fix. Mutant m41 (the old count) is killed by it.

Found by the reduced-size mix
-----------------------------

Row 51 came from a directed replay of a failure in the reduced-size random mix.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 28 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 51
     - An AtomicLoad to a mapped line misses, and its SLC fill evicts a dirty line of an unmapped
       address. The victim's write-back is commanded by the atomic's own tracker, and the memory
       interface reported the unmapped write in that tracker's done as NDERR. The tracker took it
       as its own error and sent CompData with zero data and NDERR. AtomicCompare and AtomicStore
       failed the same way, and so did a declined stash, whose Comp also waits for the placement.
       An instruction read and a WriteBack answer before the victim is written, so they were not
       affected.
     - medium
     - The memory interface reports NDERR for a write only when the queue entry holds the
       tracker's own line. A victim's unmapped write-back still makes its unmapped-address
       record and is dropped.
     - ``dv/unit/mem/test_mem_if.py::unmapped_victim_write`` (failed before the fix), and
       ``dv/tb_small/test_small_mix_cases.py`` with one case each for AtomicLoad, AtomicCompare,
       AtomicStore, an allocating instruction ReadShared, a WriteBackFull and a declined
       WriteUniqueFullStash, each checked by the scoreboard and against the model's record count.
       The four atomic and stash cases failed before the fix. The read and WriteBack cases
       passed before and after it.

Review of the memory request credits
------------------------------------

The memory request sender's credit flag and the flit-pending outputs of the memory channels were
made registered. A reviewer who had no part in the change read the requirements and its change
note, and rows 52 to 54 are the findings.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 28 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 52
     - Memory node 3 holds its last credit and its read sits in slot 0, while slots 1 to 4 hold
       reads for nodes with credits to spare that are always ready. The registered availability
       flag of a node with one credit and no take was low every other cycle. With an even number
       of competing slots the read arbiter came back to slot 0 only in cycles when the flag was
       low, so the read never issued.
     - unbounded wait
     - The flag for the next cycle now counts this cycle's take as well. A node stays available
       with two or more credits left after the take in flight and the returned credit, or with
       one and no take for it in this cycle. The take enters at the last gate before the
       register. The flag is then high exactly while the node holds a credit
       (``a_mem_avail_no_credit`` and ``a_mem_avail_held_back``). In full-size synthesis
       (``make synth NUM_CORES=4``, run twice) no endpoint of the credit path or the snoop
       engine was within 100 ps of the clock.
     - ``dv/unit/mem_tx/test_mem_req_tx.py::last_credit_against_two_slots`` and
       ``::last_credit_against_four_slots``. The testbench picks round-robin over the slots as
       the read arbiter does, places the read four times at different cycles and allows a wait
       of one cycle per competing slot. Both failed with the old flag (the read was never
       picked). ``make formal`` (``shn_credit_mem``, ``a_avail_held``) also fails with the old
       flag.
   * - 53
     - Link-up falls while a node's flag is high with three credits. If the flag, made from the
       old count, stayed high for a cycle after the counters cleared, a read would be picked
       with no credit.
     - lost credit
     - No RTL change. The flag has been cleared with the counters while link-up is low since it
       became a register, so after the cycle in which link-up falls it is low. A pick in that
       cycle spends a credit of the old link, and its flit is dropped.
     - ``dv/unit/mem_tx/test_mem_req_tx.py::link_down_with_requests_waiting`` now checks that
       a waiting request's node is available with two or more credits when link-up falls. The
       testbench compares the flag with its own count in every cycle, and the sender's
       assertions run through link-up low. With the clear removed, this test and
       ``short_link_drops`` fail. ``make formal`` (``shn_credit_mem``) covers it, because
       ``a_avail_credit`` holds in every cycle with link-up low included, and it fails with the
       clear removed.
   * - 54
     - Flit-pending on ``mem_req`` is now a register of ``pend_i`` alone. A pick in a cycle with
       ``pend_i`` low, such as the arrival cycle of a request, would send a flit with no
       flit-pending the cycle before.
     - none (cannot happen)
     - No RTL change. The memory interface can pick only a read slot that waits to send or a
       write-back entry that asks to send, and both are registers that also drive ``pend_i``.
       A request is therefore pending from its first cycle of waiting, and the pick register
       keeps ``pend_i`` high the cycle after. New assertions in the sender
       (``a_mem_take_not_pending`` and ``a_mem_picked_pending``) check both cycles for reads and
       writes, because every pick spends a credit through ``take_i``.
     - The assertions run in every top-level test. With the write-back term taken out of
       ``pend_i`` (on a copy), ``dv/tb/test_coherence_cases.py`` fails on
       ``a_mem_take_not_pending`` and ``dv/tb/test_links.py`` still passes. No proof covers the
       memory interface's side of the rule.

Pass order under a hot SF set
-----------------------------

Row 55 came from the reduced-size random mix and a trace of its pass results, not from a review.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 28 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 55
     - Three or more misses of one full SF set replay with ``RPL_VICTIM_BUSY``, because their SF
       victim is the line of a tracker that the victim search counts as busy: an older request
       that has not had its first pass, or a flush tracker, which counts as decided from
       allocation. Replays were issued ahead of every first pass, and the SF set interlock lets
       only one pass of the set into the pipeline every four cycles, so a replay always waited
       and that tracker's own pass was never issued. In seed 3 of the reduced-size mix, trackers
       7, 14 and 40 of SF set 0x53 replayed in turn on victim line 0x816216 of the older tracker
       4, whose first pass never came, and 40 requests stayed open. With replays and first
       passes in age order alone, seed 7 hung in the same way on the line of flush tracker 59.
     - livelock
     - Completing passes go first, then passes of flush trackers, then replays and first passes
       together, oldest tracker first (Ordering).
     - ``dv/tb_small/test_small_mix.py``, whose hang watch fired at seed 3 on the RTL before
       the fix and at seed 7 with age order alone, and
       ``dv/unit/poc/test_poc_order.py::older_first_pass_beats_replays`` and
       ``flush_pass_beats_older_replays``, which did not finish within 2,000 cycles on the RTL
       before the fix.

Unmapped old line of a partial stash
------------------------------------

Row 56 came from the random mixes, which ended with one unmapped-address record more than the model.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 28 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 56
     - A WriteUniquePtlStash to an unmapped line misses in the SLC and gets no dirty snoop data, so
       it reads its old line from memory. The read is refused at once with a record and NDERR, and
       no data reaches the line buffer. The tracker ignored the error, merged the write data over
       whatever the buffer last held, sent Comp OK and offered that line to T. An accepting target
       would have got another transaction's bytes as UD with OK.
     - high
     - An old-line read that ends in NDERR puts NDERR in the Comp and marks the write data as
       cancelled. The stash then ends as a cancelled one, so it is not offered, T's presence bit
       goes as after a decline, and nothing is written. The read makes the only record. The model
       now does the same.
     - ``dv/tb_small/test_small_mix_cases.py::partial_stash_to_unmapped_line``, which failed
       before the fix on the SnpStash. The small mix at seed 9 (``make test SEED=9``) and
       ``dv/tb/test_random_mix.py::seed_25_every_kind_reset`` failed before the fix on the record
       count and pass after it.

Locks of every pass
-------------------

The specification's Locks rule named only the ways of a deciding pass, while the RTL also locked
on completing passes, so a model written from it could not predict some victims. The rule became
one table of every pass kind, and one reviewer read the table with the requirements. Rows 57 to
62 are that review's findings.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 28 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 57
     - With instruction allocation on, 32 instruction fills of set S hold all 32 line buffers and
       each completing pass finds line A as its victim. A belongs to a CleanUnique that waits for
       CompAck and to an AtomicStore behind it, so every completing pass replays. Once the
       CleanUnique retires, the AtomicStore's deciding pass needs a line buffer, which only a fill
       can give back.
     - deadlock
     - A completing pass whose SLC victim is the line of a live tracker does not replay. It takes
       the path of no candidate: an instruction fill is not allocated and kept dirty data goes to
       memory. Deciding passes still replay (Locks).
     - ``dv/unit/pipe/test_tag_pipe_locks.py::completing_pass_with_a_held_victim_takes_no_way``,
       and at the top level the reduced-size random mix at seeds 2 and 3, whose atomics reach it.
   * - 58
     - Line L is dirty in an SLC way of group 0 when a WriteBackPtl for L has its deciding pass,
       which locked no SLC way. A power-down of group 0 flushes L's way and queues its old data.
       The WriteBackPtl's completing pass then misses and queues the partial write, and nothing
       orders it behind the flush's write to memory.
     - data corruption
     - A WriteBackPtl's deciding pass locks its SLC hit way, and the completing pass merges into
       that locked way.
     - ``dv/unit/pipe/test_tag_pipe_locks.py::write_back_ptl_locks_its_hit_way_between_passes``
       (planted fault m48), and ``dv/tb_small/test_locks.py::write_back_ptl_merge_locks_way``.
   * - 59
     - A CleanInvalid invalidates its SF entry and keeps the way locked until it retires. A
       ReadShared for a new line of that set could take the invalid way or count the set as full
       and back-invalidate another entry, and the specification did not say which.
     - model cannot predict
     - A new entry takes the lowest-numbered invalid way whether or not a tracker locks it, as the
       node does. Locks decide only in a full set, and a full set with every way locked replays.
     - ``dv/tb_small/test_small_mix.py`` at seeds 1 to 20, whose model follows the rule (a model
       that skipped locked invalid ways failed all 20). No directed test makes a fully locked set.
   * - 60
     - The Locks table names flush trackers, which the specification never defined, so a model
       could not tell whether a request met a full tracker pool during a power-down.
     - model cannot predict
     - Flush trackers are defined under Power (pool, line, retirement) and in the tracker-pool
       row of Ordering.
     - ``dv/tb/test_flush_walk.py`` and ``dv/tb/test_waygroups.py``, which run the power-down
       under the model's check.
   * - 61
     - A lock lasts until its tracker retires, and retirement has no bound at the ports, so a
       model must take a way as possibly locked for ever.
     - model cannot predict
     - None in the RTL. The specification says a model takes the lock as possible until it sees
       the tracker retire, which the pass monitor reports.
     - None. The scoreboard without the pass monitor keeps a fixed grace period (known issues).
   * - 62
     - "Every later pass of the set" did not say which array's set. Two passes sharing only an
       SF set could both take one SF way if the interlock covered SLC sets alone.
     - wording
     - The interlock holds a pass behind an older pass of the same SLC set and, between tracker
       passes, of the same SF set. The specification says each array's own set.
     - The assertion ``a_set_distinct`` of ``shn_tag_pipe``, which runs in every simulation.

The table's rows that a victim choice can reach have directed tests in
``dv/tb_small/test_locks.py``. Each holds a tracker live, sends a victim-taking request into the
same set while the lock is held and again after the tracker retires, and checks the way under the
model's exact check. Planted faults m47 to m55 remove one row's lock each.

Replays on a full write-back queue
----------------------------------

Row 63 came from ``dv/tb_small/test_wbq_replays.py``, and rows 64 to 69 from the review of a
change that would have fixed it. The change was not built, for the reasons in row 64.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 28 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 63
     - Memory node 5 holds its write credit back, so the write-back queue fills. Three older
       copy-backs whose victims are dirty replay on the full queue on almost every cycle (498 to
       612 replays each in 2,000 cycles), and 23 younger trackers, reads to other memory nodes
       among them, get no pass until credit returns.
     - starvation while memory withholds credit
     - None in this release (known issues). The bound on a back-invalidation's wait for the kept
       entry still holds, because its turn is measured in cycles with a free entry.
     - ``dv/tb_small/test_wbq_replays.py``, which measures waits of 6 to 164 cycles against the
       bound of 5,120 and 28 at most against 80 a turn, and counts the replays.
   * - 64
     - Proposed change: every pass that replays on a full queue sleeps until an entry is released.
       A sleeper is never in the pipeline when an entry frees, so a younger pass issued in the
       cycles before each release takes it, and the oldest tracker can lose every time.
     - livelock
     - A freed entry would have to be claimed for the oldest sleeper, with only that one woken.
       Not built.
     - None
   * - 65
     - Entries can be freed without a memory answer (a copy-back whose data comes clean or in
       state I, an unmapped write, a cancelled partial write). If only answers woke sleepers, they
       would sleep beside an empty queue.
     - hang
     - Every way an entry frees would count as a release. Not built.
     - None
   * - 66
     - The flush walk is not a tracker. Flush passes that slept would never be woken, and flush
       passes that did not sleep would bring the starvation back during a power-down.
     - hang or livelock
     - Not built.
     - None
   * - 67
     - Waking every sleeper at each release lets 50 older sleepers go ahead of the turn's holder
       at every release, so a turn could last over 600 cycles with a free entry.
     - bound broken
     - Only trackers that can use a release would be woken. Not built.
     - None
   * - 68
     - Partial write-backs that miss would sleep holding their line buffers, and passes that find
       no buffer still replay at once, so the starvation comes back through line buffers.
     - livelock
     - Not built.
     - None
   * - 69
     - The proposed wording ignored the kept entry, claimed that a woken sleeper takes no slot, and
       left the bound's old assumption in place.
     - wording
     - Not built.
     - None

Link drop with work outstanding
-------------------------------

A link partner that drops link-up has reset, and until this change the node left the requests it
had outstanding there waiting for ever with nothing to tell software. The change makes such a drop
a link-drop record (error kind 5) and relinks the partner's inbound channels. One reviewer read the
change with the requirements, and rows 70 to 78 are the findings. Row 79 came from the change's
top-level tests. The tests named below are in ``dv/tb_small/test_link_drop.py`` unless another
file is given.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 28 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 70
     - The memory partner resets and forgets the credits it held for the node's inbound channels.
       The node's inbound link-ups stay high, so it never issues those credits again, and the
       partner can never answer a later request.
     - hang
     - A fall of a side's link-up is that partner's reset. The node lowers its inbound link-ups
       from the partner, uses the flits already in its buffers, and raises them again with 8
       credits once the buffers are empty and the partner's link-ups are high.
     - ``idle_memory_partner_reset``, ``idle_mesh_partner_reset``,
       ``answers_in_buffer_are_used_first``, and ``dv/unit/links/test_link_rx.py``.
   * - 71
     - A memory request picked in the two cycles before the fall is dropped before the port and
       is lost, though no partner saw it.
     - hang until reset
     - None. The request counts as outstanding, so the record is made and software resets the
       node. The specification states the window and what a model must accept in it.
     - ``no_memory_request_in_the_cycle_of_the_fall``.
   * - 72
     - Write beats on ``mem_dat_out`` after a fall were not defined, nor whether the partner's two
       link-ups fall together.
     - model cannot predict
     - The side's link-up is the AND of its outbound link-ups, so one reset makes one report. Every
       beat of a write picked by the fall that has not left is dropped.
     - ``lost_write_beats_are_dropped``, ``staggered_memory_fall``.
   * - 73
     - Two mesh channels that fall together could be named for their own work or for the side.
     - model cannot predict
     - One report a side, naming the side's channels that were low in the cycle of the fall.
     - ``both_sides_fall_in_one_cycle``, ``mesh_partner_reset_in_mid_traffic``.
   * - 74
     - A credit returned in the cycle of the fall had no rule, and a flit lost at one fall was
       counted again at a second fall during the credit issue.
     - wrong record
     - Flits count only if sent since the link last rose, and a credit counts up to the cycle
       before the fall.
     - ``mesh_flits_without_their_credits``, ``later_falls_overflow_and_count``.
   * - 75
     - Whether a record is made depended on tracker retirement, which the ports do not show, and a
       flush walk alone made a mesh record.
     - wrong record
     - Flush trackers do not count. A tracker retires within 16 cycles of its last message, and a
       model accepts a record or none within that window.
     - ``mesh_partner_reset_in_mid_traffic`` accepts both inside the window. The 16-cycle bound
       itself has no assertion (known issues), and no test makes a fall during a flush.
   * - 76
     - The DMT row counted a read that had not yet spent its credit.
     - wording
     - The row counts a DMT read picked by the fall.
     - ``request_waiting_for_credit_is_not_lost``.
   * - 77
     - "The node goes on working" is false once lost work holds shared resources (15 lost writes
       hold the write-back queue, 32 lost reads the line buffers, or a lost tracker's line is an
       SF set's victim).
     - wording
     - The specification says which work stops and that only a reset clears it.
     - ``memory_partner_reset_in_mid_traffic`` checks that the Q-channel denies until the reset
       and that a clean run follows it. No test fills the queue with lost writes.
   * - 78
     - The unused address bits of the record were not given.
     - wording
     - They read 0.
     - The record checks of every test above.
   * - 79
     - A Comp waiting for ``rsp_out`` leaves in the cycle in which the mesh lowers
       ``rsp_out_lnkup_i``, while the port table says nothing is sent while link-up is low.
     - lost message
     - The sender holds a flit off the port while the receiver's link-up is low. The flit counts
       as owed, so the record names it.
     - ``no_flit_in_the_cycle_of_the_fall``, and ``mesh_partner_reset_in_mid_traffic`` at seed 2,
       which failed before the fix.

Review of the reset and link timing change
------------------------------------------

The node's reset is now asserted and released at clock edges, the link outputs are masked with a
register copy of it, and each outbound link-up passes through a catch flop. A reviewer who had no
part in the change read the requirements and its plan, and rows 80 to 84 are the findings.

An earlier form of the change, which only synchronized the assertion of reset, had a review of
its own, whose five findings the present form answers: a pulse while ``clk_i`` is stopped was
lost (the capture register keeps it, ``test_reset.py::reset_pulse_while_clock_stopped``), the
synchronizer had no power-on state (the specification bounds the power-on window, and
``make gate-reset`` starts the netlist from unknown values), the reset edge was one of two and not
one (the reset table gives both, row 83), outputs could still change between edges
(``link_outputs_move_only_at_edges``) and a link drop while the clock was stopped went unseen
(the catch flop, ``link_drop_while_clock_stopped``).

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 28 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 80
     - The memory partner's link-up falls and rises while ``clk_i`` is stopped, and the rise lands
       just before the edge at which the clock restarts. The catch flop's release and the flop
       that samples the link-up can settle differently, so the link watch and a sender's credit
       counter can disagree about the drop. ``flitpend_i`` has the same window.
     - data loss
     - The specification makes ``clk_i`` a gated copy of the partners' clock that restarts at one
       of its rising edges, and partners change their link-ups and flit-pending only just after
       those edges, also while ``clk_i`` is stopped. No change then lands in a setup window.
     - ``test_reset.py::link_drop_while_clock_stopped``. RTL simulation cannot reach the window
       itself.
   * - 81
     - The layout's timing analysis does not time the clear arcs of reset pins. A slow reset net
       would move the link outputs' fall at a reset into the partner's setup window, unreported.
     - timing
     - Every link output is ANDed with a register copy of the reset, so its fall is a timed path
       from the reset edge. Other registers that clear late can only cause a stray RAM access in
       that cycle, and every RAM is initialized or written before it is read. The non-link
       outputs still fall through the clear arcs.
     - ``test_reset.py::link_outputs_move_only_at_edges`` checks the logic. Synthesis joined
       the register copy with the last stage, so the copy is kept apart, and the reduced netlist
       of ``make pnr`` times the mask as a path from one register.
   * - 82
     - A reset of the node alone while it is stopped, or during a quiescence request, returns
       ``qacceptn_o`` high while ``qreqn_i`` is low.
     - protocol violation
     - The specification has the Q-channel controller reset with the node. It raises
       ``qreqn_i`` while the node is in reset, and a handshake under way may still be answered
       before the reset edge.
     - ``test_reset.py::reset_while_stopped`` and ``reset_during_quiescence_request``
   * - 83
     - The later edge of each range (setup window at the fall, recovery window at the rise) never
       occurs in RTL simulation, and what ``pready_o`` does in reset was unclear.
     - protocol violation
     - The specification gives both ranges, and ``pready_o`` is low in reset and in the first
       cycle after it.
     - ``test_reset.py::apb_read_started_at_each_edge_after_release``, with a read set up at
       each of the first four edges after ``rst_ni`` rises, once with the capture register
       forced clear through the first edge (the later release), and
       ``link_outputs_move_only_at_edges_with_the_later_reset_edge``, with the first stage held
       through the first edge (the later reset edge).
   * - 84
     - The rule that link signals change only at edges contradicted the link-up changes allowed
       while ``clk_i`` is stopped. The power-on window had no bound, and "any pulse" had no
       minimum width.
     - wording
     - Reworded as the fixes of rows 80 and 81 need. Outputs are unknown after power-on until
       the node takes its first reset, at the edge that the reset table gives, and a pulse must
       meet the capture register's minimum pulse width in the cell library.
     - None, wording only.

Review of the atomics' line-buffer pair
---------------------------------------

An atomic to a line that misses took its first line buffer before its first pass and asked for
the second, for the operand, only after its old line had come back, so 32 such atomics held every
buffer while each waited for another and the node hung. The change has an atomic ask for both
buffers as one pair before its deciding pass, which then sends DBIDResp. No tracker holds a buffer
while it waits for another. One reviewer read the change with the requirements, and rows 85 to
87 are the findings. Row 88 came from a reading of the RTL after the change.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 28 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 85
     - A pair waits for two free buffers while single requests keep taking each buffer that
       frees, so the atomic never gets its pair.
     - starvation
     - A waiting pair reserves the buffer arbiter until it is granted or withdraws, and singles
       are not granted meanwhile.
     - ``dv/unit/poc/test_poc_buffers.py::pair_reserves_pool_against_single_requests`` and the
       assertion ``a_poc_lb_reserved``
   * - 86
     - A registered flag that two buffers are free grants a pair in a cycle in which a single
       grant or a free in flight leaves only one.
     - data loss
     - The pair is granted on the pool's free count of that cycle. The assertion
       ``a_alloc_within_free`` checks that no grant takes more buffers than are free.
     - ``dv/unit/dbuf/test_data_buf.py::test_pair_alloc``, whose bench checks both readies
       against its own count every cycle
   * - 87
     - A tracker that sleeps behind an older one for the same line asks for its pair, and holds
       two buffers that it cannot use while the older one waits for one.
     - hang
     - Only the head of a line's chain asks, as for a single buffer.
     - ``dv/unit/poc/test_poc_buffers.py::pair_asked_only_by_line_head`` and the assertion
       ``a_poc_lb_head``. ``dv/tb_small/test_atomic_buffers.py`` (40 atomics that miss, and
       AtomicCompare beside stashing writes) hung before the change and passes.
   * - 88
     - A request that takes its buffer before its deciding pass keeps it while that pass replays.
       If 31 such requests (write-backs to one SLC set, say) replay because their victim is the
       line of an older atomic that still waits for its pair, one buffer stays free and the atomic
       never gets two.
     - hang
     - A deciding pass that replays gives its buffers back, and the tracker takes them again
       before its next pass (rows 89 to 96).
     - ``dv/tb_small/test_atomic_buffers.py`` and ``dv/tb/test_buffer_replays.py``: an atomic behind
       31 write-backs or 31 stashing writes that replay on its line, and a back-invalidation
       behind 40 write-backs. All six hung before the fix and pass.

Review of the buffer return on a replay
---------------------------------------

A request that takes its line buffer before its deciding pass kept it while that pass replayed, so
write-backs that replayed on the line of an older atomic could hold every buffer but one while the
atomic waited for its pair (row 88). The change has every deciding pass that replays give its
tracker's buffers back, and the tracker takes them again before it asks for its next pass. One
reviewer read the change with the requirements, and rows 89 to 96 are the findings. The reviewer
could not see the tracker's states, and rows 89, 90 and 92 were settled against the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 28 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 89
     - A tracker that gave its buffers back after a replay waits in a state other than wanting its
       pass or sleeping on the write-back queue, so a free grant does not set its need again, and
       it asks for a pass without a buffer or holds half of a pair.
     - hang
     - None needed. A replay always leaves the tracker wanting its pass or asleep on the queue,
       and both set the need again on the free grant. The assertion ``a_trk_replay_waits`` checks
       it.
     - ``a_trk_replay_waits`` in every test, and the atomic cases of
       ``dv/tb_small/test_atomic_buffers.py``, where an atomic gives back its pair
   * - 90
     - A pass that is not a completing pass runs after data has come into the buffer, and a
       replay of it gives the data away.
     - data loss
     - None needed. A tracker has three pass kinds, and after a deciding pass that decides it only
       ever asks for a completing pass, which keeps its buffers. The assertion
       ``a_trk_replay_empty_lb`` checks that a returning tracker holds no data and waits for none.
     - ``a_trk_replay_empty_lb`` in every test, among them ``dv/tb/test_stash.py`` and
       ``dv/tb_small/test_atomic_buffers.py``
   * - 91
     - The oldest tracker replays on the only candidate way of a set while younger trackers keep
       deciding and locking it, and after each replay it waits for a buffer behind them.
     - starvation
     - Not fixed. The node gives no bound on the replays of one pass, and the return adds the
       buffer wait to each. Listed in the known issues.
     - None
   * - 92
     - A decided read snoops a dirty owner before it holds a buffer, and the snoop data blocks the
       inbound data channel while decided write-backs hold every buffer.
     - hang
     - None needed. Snoops and memory reads that bring data to the node are sent only once the
       tracker holds its buffer, which the specification now states under Locks.
     - ``back_invalidation_behind_replaying_copy_backs`` in ``dv/tb_small/test_atomic_buffers.py``
       and ``dv/tb/test_buffer_replays.py``, a decided tracker that needs one buffer
   * - 93
     - Every replay on a full write-back queue now frees and retakes the buffer, which costs
       grants, passes and clock-enable time under write storms.
     - performance
     - Kept for every replay, so that the rule has no exception. The budget mix, which is 25%
       copy-backs, reaches 0.921 a cycle against 0.923 before, and mixes A and B move by under
       0.01.
     - ``make test`` (``test_throughput``, ``test_throughput_mixes``), README Measured results
   * - 94
     - Reads waiting on memory hold every buffer, and a write-back or back-invalidation waits
       behind them, although the requirements reserve trackers so that these never wait behind
       reads.
     - performance
     - Not fixed. The pool has no buffers reserved by class. Listed in the known issues.
     - None
   * - 95
     - The first checks of the change restated its own logic and could not fail.
     - verification
     - Replaced by ``a_trk_replay_waits``, ``a_trk_replay_empty_lb`` and ``a_trk_replay_frees``,
       and a mutant that keeps the buffers on a replay must be killed.
     - mutant m63, killed by ``dv/tb_small/test_atomic_buffers.py``, and the retirement proof
       (``dv/formal/shn_retire.sby``), in which a tracker whose deciding pass replays once gives
       its buffers back, takes them again and retires within 50 cycles
   * - 96
     - The specification's claim did not list every kind of buffer holder.
     - documentation
     - Locks now says when a tracker holds buffers, that a replay gives them back and that data is
       asked for only with a buffer held. The argument also needs a tracker that holds its buffer
       to have its pass issued, which age order alone did not give: older passes that replay at
       once could take every issue. Replays and first passes now take turns between age order
       and a round robin (rows 97 to 103).
     - ``dv/unit/poc/test_poc_order.py::newer_pass_among_endless_replays``, which does not finish
       in age order alone, and ``dv/tb_small/test_pass_turns.py`` (an atomic behind write-backs and
       reads that replay on its line), whose first case hung in age order alone

Review of the pass issue's round robin
--------------------------------------

Row 96 left a cycle that the buffer return does not break. Reads that replay at once on the line
of an older tracker waiting for buffers took every issue in age order, so the write-backs that held
those buffers never had their passes. The change has replays and first passes take turns between
the oldest tracker that asks and a round robin over tracker numbers, while completing passes and
flush trackers keep age order. One reviewer read the change with the requirements, and rows 97 to
103 are the findings. Rows 97 and 100 were settled against the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 28 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 97
     - A load of the issue register that the pick did not fill (a new request's fast path) still
       flips the turn or moves the round robin, so a waiting tracker loses its turn unseen.
     - starvation
     - None needed. The fast path loads only when the pick is empty, the turn flips only on a
       load while a pass of the class asks, and the round robin moves only when it picked. The
       check ``a_poc_pass_wait_bound`` resets a tracker's count only on the load that takes it.
     - ``a_poc_pass_wait_bound`` in every test, and the mutant that ties the pick to age order
   * - 98
     - No test built the hang, and the bound cannot see a tracker that replays for ever or a
       lowest class starved by completing passes.
     - verification
     - A unit test of endless replays around a newer pass, a top-level test of the hang, and a
       mutant that removes the round robin. A tracker that replays for ever is row 91, and
       completing passes that replay on a full write-back queue are a known issue.
     - ``dv/unit/poc/test_poc_order.py::newer_pass_among_endless_replays``,
       ``dv/tb_small/test_pass_turns.py`` and mutant m62, which both kill
   * - 99
     - The oldest tracker and a younger one ask together for the only candidate way of a set. On
       the round robin's turn the younger one decides and locks it, and the oldest replays, which
       age order used to prevent.
     - starvation
     - Not fixed. The age turn still comes at every other issue, but no bound is given on the
       replays of one pass (row 91). Listed in the known issues.
     - None
   * - 100
     - A younger pass of a line, an SF set or a back-invalidation's line now goes ahead of an older
       one, and ordering on one line or SF inclusion could depend on issue order.
     - ordering
     - None needed. Only the head of a line's chain asks for a pass, a back-invalidation's pass is
       a completing one and keeps age order, and the pipeline holds a pass while an earlier pass
       of its SLC or SF set is in P1 to P3, whichever tracker is older.
     - the top-level suites and ``dv/tb_small/test_small_mix.py`` at seeds 1 to 20
   * - 101
     - The pick adds a round-robin arbiter, a class reduction and a select in front of the
       64-way payload multiplexer of the issue register, at 400 MHz.
     - timing
     - The round robin works beside the age matrix and adds one select level to the pick.
       Full-size synthesis meets 400 MHz with 22.6 ps to spare, and the layout meets setup by
       109.1 ps at WC, where the paths into the pass issue register are among the closest.
     - ``make synth`` and ``make pnr`` on the present RTL (README, Measured results)
   * - 102
     - The throughput figures have no margin, and a round-robin pick that waits behind a pass of
       its set can hold the register.
     - performance
     - Measured on the present RTL: the budget mix reaches 0.921 a cycle, reads alone 0.625 (the
       DAT-out bound), mixes A and B 0.600 and 0.840 as before within 0.01, and a hit on an idle
       node still gives its first beat in 13 cycles.
     - ``make test`` (``test_throughput``, ``test_throughput_mixes``, ``test_throughput_reads``,
       ``test_hit_latency``)
   * - 103
     - Placeholders in the review table, a stale known issue and no specification text for the new
       order.
     - documentation
     - Ordering and Locks give the new order and its bound, the table names its tests, and the
       README lists only what remains.
     - None
