Design review
=============

The plan of the block was reviewed before design work by reviewers who had no
part in it. They worked concrete cases through the plan and reported only
faults that they could show with a failing case. A second review of the plan
added six cases later. Each finding below was fixed in the plan or the
specification, and each names the test that covers it. Tests are named
``testbench.test``. ``tb_top`` tests run at the top level against the
reference model, the others are unit tests.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A 1,522-byte stream with offset 1,000 ns was given the window from
       1,024 ns to 13,568 ns, but its last bit arrives at 13,240 ns, so the
       frame could never fit and left a period late.
     - high
     - A window starts no earlier than the queue time ``e``, which adds the
       late arrival, the reception and the forwarding latency to the
       release, and the validator checks the bound against it.
     - ``tb_top.stream_64``, ``tb_top.stream_1522``
   * - R2
     - A 108-byte frame has a wire time of exactly four slots, so the cycles
       between gate open and the first bit made the length check refuse it
       in every window.
     - high
     - The window length includes ``START_GUARD``.
     - ``tb_top.zero_slack`` (76, 108 and 1,516 bytes)
   * - R3
     - Two class-6 streams with abutting windows merged into one run. The
       frame queued first left first and the other one ended 4.9 us past
       its deadline. Strict priority across classes did the same.
     - high
     - The filter returns each passed frame's eligibility slot per egress
       port from the active placement records, which are banked like the
       lists, and the queue manager appends the frame at that slot.
     - ``tb_top.inversion_same_class``, ``tb_top.inversion_cross_class``
   * - R4
     - The new list's hold lead for a run at slot 0 sat in the last entry of
       that list while the old list still ran, so a preemptable frame was on
       the wire when the express window opened. An old run that wraps the
       boundary admitted a frame that overran into the new cycle.
     - high
     - After the decision, hold is the old list's hold OR the new list's
       lead, and the time until close is capped at the boundary plus the
       time that entry 0 of the new list keeps the gates open. For the
       port's scheduled classes that extension applies only where the old
       list's last window and the new list's first window belong to the same
       stream, because a frame that runs on past the boundary otherwise
       takes the window of another stream (found later by
       ``tb_top.switch_wrap_same_class``). The lead
       covers only the new list's final hold run, which reaches the end of
       the list and goes on into entry 0, from the decision threshold at the
       earliest, so earlier windows of the new list hold nothing back before
       the switch. The same applies to the first switch after reset. The
       classes that the port does not schedule take no extension when the
       new list schedules one of them, and no class takes one at the first
       switch after reset, because a frame of such a class otherwise runs
       into a slot-0 window of the new list (found later by
       ``tb_top.switch_new_class_head`` and
       ``tb_top.first_switch_head_window``).
     - ``tb_top.switch_new_slot0_flood``, ``tb_top.switch_old_wrap_flood``,
       ``tb_top.switch_slot_zero``, ``tb_top.review_switch_express_cap``,
       ``tb_top.switch_hold_large_margin``,
       ``tb_gate_unit.ready_ontime``, ``tb_gate_unit.wrap_lead``,
       ``tb_gate_unit.tail_hold``, ``tb_gate_unit.tail_hold_long``,
       ``tb_gate_unit.tail_open_head``, ``tb_top.switch_wrap_same_class``,
       ``tb_top.switch_wrap_closed_class``, ``tb_top.switch_wrap_other_class``,
       ``tb_top.switch_new_class_head``, ``tb_top.first_switch_head_window``
   * - R5
     - Placement records were never cleared, and a remove read the
       descriptor that software had already zeroed, so windows leaked or a
       neighbour's slot was freed.
     - high
     - Per-stream placement metadata (placed flag, egress mask, period, L)
       is kept at placement. A full commit clears the placed flags. Remove
       and rollback never read the descriptor.
     - ``tb_top.commit_module_swap``
   * - R6
     - A window over slots 31,249, 0 and 1 was never found, because bits 18
       to 63 of word 488 counted as occupied and no run carried into word 0.
     - medium
     - Those bits do not exist, and a run ending at bit 17 of word 488
       carries into word 0 in the search and in the compiler.
     - ``tb_top.commit_wrap_window``, ``tb_alloc.wrap``,
       ``tb_alloc.wrap_edge``, ``tb_gcl.gcl_wrap``
   * - R7
     - The occupancy clear overlapped the ID sort. A duplicate-ID rejection
       left the maps zeroed but not stale, and the next incremental add
       overlapped a live window.
     - high
     - The clear starts only after every validator check has passed, and
       the maps are stale from the start of the clear until a full commit
       is accepted.
     - ``tb_top.commit_dup_stale``
   * - R8
     - Valid time dropped for 1 ms with 100 ppm drift and came back with
       normal increments, so no resynchronization started and every edge
       stayed 53 cycles late. Past holdover the safe state never ended.
     - medium
     - The valid bit rising and the end of holdover start a
       resynchronization.
     - ``tb_top.dropout_short``, ``tb_top.dropout_long``,
       ``tb_gate_unit.holdover``
   * - R9
     - A babbler sending its own stream inside its open stream gate passed
       six frames, which took another stream's window.
     - high
     - At most one frame passes per stream instance, and any extra frame is
       a violation.
     - ``tb_top.babbler_own_gate``, ``tb_filter.duplicate``
   * - R10
     - Three entries per isolated window allowed only 85 windows per port,
       and eleven 1 ms streams overflowed.
     - medium
     - Entries are 64 bits and carry the hold rise, so an isolated window
       costs two entries and a list holds 127 of them. The specification
       states the entry cost.
     - ``tb_top.commit_gcl_limit``, ``tb_gcl.gcl_limits``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A scheduled frame whose window was removed at a switch, or skipped by
       a forward time step, stayed queued and took the windows of later
       frames of the same class.
     - high
     - The queue manager discards and counts a scheduled frame that has not
       started within ``START_GUARD`` of its eligibility slot. The
       specification states this rule for the queue manager, and the
       testbench's queue manager follows it.
     - ``tb_top.review_stranded_frame``,
       ``tb_top.review_stranded_frame_full``
   * - S2
     - A babbler on another port sent frames matching a healthy stream.
       Each counted as a violation and blocked the stream, so its correct
       frames were dropped.
     - high
     - A wrong-port frame counts only in its own counter and never toward
       the block.
     - ``tb_top.review_wrong_port_babble``, ``tb_filter.wrong_port``
   * - S3
     - A frame arriving within ``ARRIVAL_EARLY`` before its release got the
       previous instance's number, and the stored instance repeated every
       hypercycle, so an 8 ms stream passed only once.
     - high
     - The filter adds ``ARRIVAL_EARLY`` before the reduction and keeps the
       hypercycle number with the last passed instance.
     - ``tb_top.review_early_instance``, ``tb_filter.early_instance``,
       ``tb_filter.stream_8ms``
   * - S4
     - At a switch an unscheduled express frame admitted by the old list ran
       through a window of the new list, because entry 0 of the new list
       kept its gate open and no cap applied.
     - high
     - The time until close before the boundary is the distance to the
       boundary plus the time that entry 0 of the new list keeps that gate
       group open.
     - ``tb_top.review_switch_express_cap``
   * - S5
     - A pending switch with a distant change time, for example after the
       time source stepped back one hour, locked out every commit until
       reset.
     - medium
     - A cancel command, accepted until the switch is decided, drops the
       pending switch, keeps the active lists and marks the occupancy
       stale.
     - ``tb_top.commit_cancel``, ``tb_top.review_cancel_step_back``,
       ``tb_regs.cancel``, ``tb_gate_unit.cancel``
   * - S6
     - An incremental remove whose compile overflowed left the allocator
       with the stream's windows freed while the active lists still held
       them.
     - medium
     - After a compile overflow of a remove, the stream's windows are set
       again from its records and metadata and its placed flag is restored.
     - ``tb_top.commit_remove_overflow``

Review of the filter change
---------------------------

The change that answers each filter request from the schedule active at its
acceptance was reviewed in the same way. Each row gives the outcome in the
RTL and the specification.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - F1
     - At ``STREAMS`` = 16 an incremental commit written right after a switch
       validated 16 entries and could write shadow placement records before
       the filter had read the previous schedule's records from them, 19
       cycles after the switch.
     - high
     - The commit sequencer starts no placement in the 20 cycles after the
       output cycle of a switch, whatever the mode and size, and the
       specification states the number.
     - ``tb_regs.switch_cycle``, proof ``commit_seq``
       (``a_place_settled``)
   * - F2
     - A frame accepted before a full-commit switch kept an old-schedule
       eligibility slot after the boundary, which the new schedule had given
       to another stream of the same class, and that stream's frame missed
       its window.
     - high
     - From the decision on, a pass with a window at or after the boundary is
       answered from the new schedule, and drops as ``SWITCHED`` when the new
       schedule has no window for it after the boundary. The specification
       states the rule and which frames it reaches. A frame accepted before
       the decision is listed as a known issue.
     - ``tb_top.switch_frame_across_boundary``, ``tb_filter.across``,
       ``tb_top.review_stranded_frame``,
       ``tb_top.review_stranded_frame_full``
   * - F3
     - An unmatched frame of a class scheduled only by a pending commit was
       dropped as ``UNMATCHED`` while the active schedule did not gate that
       class, because the filter read the live ``PORT_CFG``.
     - medium
     - ``UNMATCHED`` uses the classes scheduled by the active schedule,
       sampled at acceptance. ``BASE_NS`` and ``BLOCK_THRESHOLD`` are live,
       and the specification gives the cycle in which each is sampled.
     - ``tb_filter.unmatched_sched``
   * - F4
     - A ``COMMIT`` write in the cycle after a switch might overwrite the
       early and late values that a request accepted before the switch still
       used.
     - medium
     - None needed. The values reach the active set only at a switch, and the
       filter keeps one copy per bank. The specification states it.
     - ``tb_filter.switch`` (new early and late values at every switch)
   * - F5
     - A reset five cycles after a request was accepted left undefined
       whether its response appeared.
     - medium
     - A reset empties the filter pipeline, so no response appears. The
       specification states it, and an assertion checks it.
     - ``tb_filter.reset_mid``, assertion ``a_reset_discards``
   * - F6
     - A counter read-back written in the first cycle after reset waited for
       the 256-cycle sweep, past the 40-wait-state limit.
     - medium
     - A counter read-back during the sweep completes at once with zero
       data. An ``UNBLOCK`` during the sweep has no effect, since the sweep
       clears every block.
     - ``tb_filter.sweep_access``
   * - F7
     - An ``UNBLOCK`` written while a blocked stream's requests were in
       flight had no stated order against them.
     - medium
     - None needed. Requests and unblocks share one ordered read-modify-write
       pipeline. The specification states the order.
     - ``tb_filter.unblock_inflight``, ``tb_filter.random``
   * - F8
     - In the output cycle of a switch ``STATUS.pending`` still read high, so
       a cancel there was accepted after the switch had happened, and a
       ``COMMIT`` there was refused.
     - low
     - ``STATUS.pending`` is low from the output cycle of a switch, so that
       ``COMMIT`` is accepted and the cancel is refused. The specification
       states both cases and the cancel in the decision cycle.
     - ``tb_regs.switch_cycle``
   * - F9
     - A record or list read-back written just before a switch could return
       either schedule.
     - low
     - None needed. The specification states that the read returns the bank
       that is shadow at its RAM read, which is the bank of the ``RB_ADDR``
       write while ``STATUS.decided`` is low.
     - none

Review of the pipelined selection and the align
-----------------------------------------------

A later review read the specification of the pipelined transmission
selection and of the align that copies only the records written since the
last align, without the RTL. Its findings and their outcome follow.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - Preemptable classes 0 and 1 queued, hold low, and a MAC merge
       sublayer that raises busy two cycles after a pop. Class 1 pops in
       cycle k, and class 0 popped in k + 2 while the channel still held
       class 1's frame, because only one cycle after a preemptable pop was
       masked.
     - medium
     - Both channels now mask the two cycles after their own pop, and the
       specification states that busy rises one or two cycles after the pop
       and when it falls.
     - ``tb_tx_sel.pre_spacing``, ``tb_tx_sel.random``
   * - P2
     - Before the first switch, a 1,522-byte express frame of class 5 at the
       head 5 us before the boundary. One sentence called the time until
       close unbounded, the switchover section capped it at the boundary
       plus the open time of entry 0.
     - medium
     - None in the RTL, which applies the cap from the decision of every
       switch. The transmission selection section now says so.
     - ``tb_top.review_first_switch_express_cap``
   * - P3
     - A 68-byte frame with ``START_GUARD`` 64 in a window without slack,
       popped in the last allowed cycle. The length check measured to the
       pop, but the first bit leaves at the end of the pop cycle, so a frame
       that passed could end up to one cycle after the close.
     - medium
     - The length check measures to the first bit, at the end of the pop
       cycle, and the specification states that delay. The overrun count
       keeps its one-cycle resolution, which is now stated.
     - ``tb_tx_sel.length_limit``, ``tb_top.zero_slack``,
       ``tb_top.review_min_start_guard``
   * - P4
     - ``START_GUARD`` 4 ns was accepted, but every scheduled frame was
       withdrawn by the queue manager before its earliest pop.
     - medium
     - ``START_GUARD`` below 16 ns is rejected with ``F_CONFIG``, and the
       specification states the queue manager latency behind that minimum.
     - ``tb_top.review_min_start_guard``, ``tb_validator.val_codes``
   * - P5
     - A remove of a background stream in the middle of a run on a list of
       256 entries was rejected with ``F_OVERFLOW``. The specification did
       not say whether the stream stayed placed, so the outcome of the next
       remove or add was open.
     - medium
     - None in the RTL, which marks the windows again and restores the
       placed flag. The commit protocol now states it for every rejected
       incremental commit.
     - ``tb_top.commit_remove_overflow``
   * - P6
     - A cancel whose access phase starts in the cycle in which the switch is
       decided could be read as meeting either an undecided or a decided
       switch, so the switch could be dropped or go ahead after an
       ``OKAY`` response.
     - low
     - The same outcome as F8 of the review of the filter change. The
       specification states that a cancel is checked against the state of
       the first cycle of its access phase, that a cancel starting in the
       cycle before the decision is accepted and the switch is not decided,
       and that a later one is refused.
     - ``tb_regs.cancel`` (a cancel before and after the decision input rises),
       ``tb_regs.switch_cycle``
   * - P7
     - A cancel written while a full commit was computed could be read as
       ``ERR_BUSY`` with no wait state or ``ERR_CANCEL`` with one.
     - low
     - None in the RTL, which refuses it with ``ERR_CANCEL`` after one wait
       state and leaves the commit running. The refusal table now says so.
     - ``tb_regs.cancel``
   * - P8
     - 200 streams with ``ARRIVAL_EARLY`` and ``ARRIVAL_LATE`` of 65,535 ns
       passing frames during an align. The stated delay counted only gates
       that opened during the align, so it counted none of them.
     - low
     - None in the RTL. The performance section bounds the delay by one
       cycle per passed frame whose records are read, at most ``STREAMS``.
     - none, no commit time test sends traffic during an align

Review of the switchover changes
--------------------------------

The last changes to the switchover were reviewed from the specification
alone: the new list's hold lead from the decision threshold, the decision in
holdover, and the switch in the cycle that holds the boundary when a step
carries the time past it. The cases were worked by hand. Rows W1 to W6 are
now fixed, and each names the test that runs its case.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - W1
     - With ``SWITCH_MARGIN`` 4,000,000 and a switch decided, a backward step
       of 10 us at position 4,000,100 lands at 3,990,100, in the first half,
       so the step rule takes the switch about 4 ms before the boundary. At
       the default margin a backward step of about 3.94 ms, or a rise of
       ``i_ptp_valid`` after a restart of the time source, does the same.
     - high
     - A decided switch keeps its boundary as a full PTP time and swaps only
       in the output cycle that holds it, whatever steps or restarts come
       between. Steps no longer use the position to take a switch.
     - ``tb_top.switch_step_back_large_margin``,
       ``tb_top.switch_step_back_far``, ``tb_top.switch_time_restart``
   * - W2
     - With a switch decided, a second step before the first one's lookup
       (or a ``BASE_NS`` write or a rise of ``i_ptp_valid``) whose lookup
       finds a position within 2,048 ns of the end of the hypercycle takes
       the switch when the lookup starts, up to 8 slots before the boundary.
     - high
     - The clause is gone. A boundary that falls in a lookup restarts the
       lookup on the new lists, so the swap stays in its own cycle.
     - ``tb_top.switch_second_step_near_end`` (second step 1,500 ns and
       20 ns before the boundary)
   * - W3
     - A ``BASE_NS`` write while a switch is decided starts a lookup whose
       position can lie in the first half, so the switch is taken at once, on
       no boundary and possibly before the change time.
     - medium
     - A ``BASE_NS`` write while a commit is computed or a switch is pending
       is refused with ``ERR_BUSY`` and changes nothing.
     - ``tb_top.base_write_pending``
   * - W4
     - ``HOLD_ADVANCE`` larger than ``SWITCH_MARGIN`` (12,000 ns against
       4,096 ns) is accepted, and the new list's lead is searched only from
       the decision threshold, so hold for a window at slot 0 of the new list
       rises late and a preemptable fragment can be on the wire at the
       boundary.
     - medium
     - A commit whose latched ``HOLD_ADVANCE`` is not below its
       ``SWITCH_MARGIN`` is rejected with ``F_CONFIG``.
     - ``tb_top.hold_advance_above_margin``
   * - W5
     - A forward step larger than ``SWITCH_MARGIN`` from before the decision
       threshold leaves no output cycle past the threshold, so the switch
       waits a hypercycle and counts as late.
     - low
     - A forward step that carries a commit ready for its decision from
       before the decision point to past the boundary decides one cycle
       before the last cycle ahead of the step and switches in that cycle,
       which holds the boundary. The switch is not late.
     - ``tb_top.switch_step_over_decision``
   * - W6
     - For a step that lands exactly on the boundary the specification names
       two switch cycles, the last before the step and the first after it.
     - low
     - The specification names the output cycle that holds the boundary,
       which for a step landing exactly on it is the first cycle after the
       step, and the block switches there.
     - ``tb_top.switch_second_step_near_end`` (second step onto the
       boundary), and the switch cycle check of the gate monitor in every
       top-level test

Review of the resynchronization changes
---------------------------------------

The changes that keep the outputs from the last cycle ahead of a step, decide
a switch inside a resynchronization and add the remainder allowance to the
express length check were reviewed against the specification by a reviewer
with no part in them. Cases were worked by hand and run in a copy of the gate
and transmission selection unit benches. Rows S1, S2, S3 and S6 are fixed,
S5 is settled in the specification, and S4 is listed in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - S1
     - A commit accepted 522 to 530 cycles before a forward step that lands
       in the decision window was decided ten cycles after the step, with
       both times until close unbounded 2.8 us before the boundary at the
       first switch, or, below 528 cycles, decided for this boundary.
     - medium
     - A crossing of the decision point is followed from the arm count at
       which the boundary compares belong to the commit, so an armed commit
       decides in the exact cycle, and a crossing before the commit is armed
       marks it missed, so it waits for a later boundary.
     - ``tb_gate_unit.decide_step_lead`` (leads 521 to 531)
   * - S2
     - A step longer than the rest of the hypercycle within about 22 ns
       after a wrap, for a commit accepted too late for the previous
       decision point, or a second step within about 34 ns of a first, does
       not carry the pending commit, which then switches a hypercycle late.
     - low
     - The boundary of a pending commit is held as the commit's own and
       moves only forward, so a pair of time samples decides from its
       compares with that boundary and its decision point alone, without
       waiting for the start of the hypercycle to settle.
     - ``tb_gate_unit.carry_after_step``, ``tb_gate_unit.carry_after_wrap``,
       ``tb_top.switch_second_step_carry``, ``tb_top.switch_wrap_late_step``,
       ``tb_top.switch_land_other_window``, ``tb_top.switch_step_random``
   * - S3
     - A ``BASE_NS`` write before time had ever been valid froze the gates
       at the old default gates and both times until close at zero until
       time became valid, so ``PORT_CFG`` writes had no effect meanwhile.
     - medium
     - A ``BASE_NS`` write keeps the outputs only once time has been valid
       since reset.
     - ``tb_gate_unit.base_write_no_time``
   * - S4
     - With ``HOLD_ADVANCE`` at 60,000 and the time until close unbounded,
       a 1,522-byte express frame behind a preemptable frame fails the
       length check, which compares with the saturated 65,535 ns.
     - low
     - None. The frame waits for the preemptable frame to end. Listed in
       the known issues.
     - a run of the transmission selection unit bench in the review copy,
       not in the suite
   * - S5
     - A forward step past the boundary from the first cycle in the
       decision window: the specification named that cycle for both the
       decision and the switch.
     - low
     - The specification now states that the switch is decided in the cycle
       before, as for a carry, which the block does.
     - a run of the gate unit bench in the review copy, not in the suite
   * - S6
     - A rejected commit with a smaller ``HOLD_ADVANCE`` shrinks the
       remainder allowance of the active schedule, because the allowance
       takes the value of the last ``COMMIT`` write.
     - low
     - The allowance and the wait of a scheduled class under a late hold
       take the value of the active lists, swapped at the switch, and from
       the decision to the boundary the larger or the smaller of the active
       and the new value.
     - ``tb_top.hold_lead_rejected_commit``,
       ``tb_top.late_hold_rejected_commit``, ``tb_top.hold_lead_pending_commit``

Review of the late-hold and boundary changes
--------------------------------------------

The wait of a scheduled express class under a late hold and the boundary held
by a pending commit were reviewed against the specification by reviewers with
no part in them. Cases were worked by hand and run in copies of the
top-level, gate and transmission selection unit benches, and their scenarios
were then added to the suite. Rows T1, T2, T3, T4, T6, B1, B3, B4, B5 and B6
are fixed, B2 is stated in the specification and listed in the known issues,
and T5, B7 and B8 need no change.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - T1
     - The wait took the ``HOLD_ADVANCE`` of the last ``COMMIT`` write. A
       pending or rejected commit with a larger value kept back and lost the
       frames of windows with a complete hold lead, and a rejected commit
       with 0 brought back the overrun behind a fragment.
     - high
     - The wait and the allowance take the value of the active lists, and
       from the decision to the boundary the smaller or the larger of the
       active and the new value.
     - ``tb_top.hold_lead_pending_commit``,
       ``tb_top.hold_lead_rejected_commit``,
       ``tb_top.late_hold_rejected_commit``
   * - T2
     - The wait counted 1.875 ns a cycle against a hold lead in PTP time at
       the clock's 1.876 ns, so with ``HOLD_ADVANCE`` of 30,000 ns or more a
       frame with a complete lead waited past ``START_GUARD`` and was
       withdrawn.
     - medium
     - The wait sums the increments of the output cycles, so a complete lead
       passes in the first cycle of the window.
     - ``tb_top.hold_lead_full_30000``, ``tb_top.hold_lead_full_65535``,
       ``tb_tx_sel.late_hold``
   * - T3
     - The specification described only windows after a resynchronization
       as waiting, and did not state what the wait relies on.
     - medium
     - Transmission selection states the wait in PTP time, its values and
       the MAC merge sublayer's hold that it relies on.
     - specification
   * - T4
     - The known issues still listed the late-hold case as open.
     - low
     - Removed.
     - none, documents
   * - T5
     - A new value reached the wait one cycle before the allowance.
     - low
     - None. Both values now change only at a decision and at a switch, and
       the wait still takes a new value one cycle before the allowance.
     - by reading
   * - T6
     - The unit bench counted the wait in the RTL's own units and drew
       ``HOLD_ADVANCE`` only up to 4,063 ns.
     - medium
     - The bench counts its own cycle lengths, draws the wait value apart
       from the allowance, and runs 65,535 ns.
     - ``tb_tx_sel.late_hold``, ``tb_tx_sel.random``
   * - B1
     - A rise of ``i_ptp_valid`` into the window of a later boundary decided
       in the same cycle as the boundary moved, and switched about 19 cycles
       later in a cycle that holds no boundary.
     - high
     - A decision waits until the boundary has caught up with the time, and
       an assertion checks every swap on valid time against the samples.
     - ``tb_gate_unit.rise_into_later_window``
   * - B2
     - A forward step 1 to 17 input cycles after a rise of ``i_ptp_valid``
       past the boundary does not carry the commit.
     - medium
     - None. The moved boundary comes from the recomputed start of the
       hypercycle. The specification states the limit, and it is listed in
       the known issues.
     - ``tb_gate_unit.step_after_rise`` checks the stated limit
   * - B3
     - The boundary was not fixed at the acceptance. A backward step within
       8 input cycles after an acceptance in the window, or a change time
       hypercycles in the past, switched at an earlier boundary.
     - medium
     - The boundary starts from the start of the hypercycle at the
       acceptance, one hypercycle on where the acceptance is past the
       decision point, except near a boundary or in a resynchronization,
       which the specification states.
     - ``tb_gate_unit.back_after_accept``, ``tb_gate_unit.back_past_change``
   * - B4
     - The known issues still described the old limits of the carry.
     - low
     - Replaced by the limits that remain.
     - none, documents
   * - B5
     - The specification moved the boundary at its decision point whatever
       the arming, and a decision after a late move could fall up to 4
       cycles into the window.
     - low
     - The specification now says that the boundary moves there only before
       the commit is armed, and states the 4 cycles.
     - specification
   * - B6
     - After a landing from an earlier hypercycle, the lead and the cap
       could be cut until the start was recomputed.
     - low
     - A landing holds the flag until the start is next recomputed.
     - by reading, no test aims at it
   * - B7
     - Registers of the boundary arithmetic have no reset.
     - low
     - None. They are data registers, used only under flags that are reset.
     - by reading
   * - B8
     - The window compare feeds the load enable of the boundary register
       through two levels of logic.
     - low
     - Timed by synthesis and layout, which meet the clock.
     - ``make pnr``

Review of the FRER plan
-----------------------

The plan of the FRER unit was reviewed before design work, with concrete
cases worked through ordinary operation, limits, errors, mode changes and the
budgets. The budgets were recomputed and fit: about 81 cycles for the tenth
operation queued on one stream against 96, a sweep of at least 512 cycles
against 4,096, an initialisation walk of 256 writes against 300, and every
datapath step within one stage at 533 MHz. The findings FR1 to FR5 were fixed
in the plan before the specification was written. The rows MC1 and MC2 come
from the model check of the pipeline (``make model``), which ran before the
pipeline's RTL was written. ``tb_frer_top`` tests run at the FRER top level
against the reference model.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - FR1
     - After reset the walk left stream 7 with TakeAny clear and RecovSeqNum
       0. Written as recover with history 8, both copies of number 12,000
       were dropped as rogue, no pass ever reloaded RemainingTicks, and the
       stream stayed dead. The same happened after recover, off, recover.
     - high
     - The walk writes the SequenceRecoveryReset state. A configuration write
       that enters recover mode or changes the algorithm or the history
       performs SequenceRecoveryReset, and one that enables latent detection
       or changes the path count performs LatentErrorReset.
     - ``tb_frer_top.frer_first_frame``, ``tb_frer_recover.rcv_commands``
   * - FR2
     - Port 2 accepted frame F1, the unit was reset and F1's answer was lost.
       The next answer was paired by the queue manager with F1, and every
       later frame on that port took the answer of the next.
     - high
     - Every request carries a tag that its answer echoes.
     - ``tb_frer_top.frer_reset_midtraffic``
   * - FR3
     - History length 1 was legal, and a delta of 1 is then rogue, so every
       in-order frame after the first was dropped.
     - medium
     - The history is 2 to 32, and 1 is refused.
     - ``tb_frer_top.frer_config_ranges``, ``tb_frer_regs.range``
   * - FR4
     - After clear counters, with a base difference of 500 from before, a
       healthy pair flagged a latent error at the next test. A change of the
       path count did the same.
     - medium
     - Clearing counters performs LatentErrorReset, as do the configuration
       writes of FR1.
     - ``tb_frer_top.frer_latent_after_clear``
   * - FR5
     - ``TICK_CYCLES`` 2,000 let a tick land in a sweep at full load, and
       below 512 even with no traffic, so the overrun assertion fired at a
       setting the register accepted.
     - medium
     - ``TICK_CYCLES`` is at least 4,096, and a smaller value is refused.
     - ``tb_frer_top.frer_perf`` (4,096 at full load, no overrun),
       ``tb_frer_top.frer_config_ranges`` (4,095 refused)
   * - MC1
     - Channels 0 and 1 on stream S and channel 2 on stream T, each with a
       new request as soon as its ready rises. Under the planned arbiter,
       which skipped a source whose stream was in flight and passed the turn
       on, channel 0 took S again at every eighth cycle and channel 1 was
       never granted.
     - high
     - A source found by the search that waits for its stream stops the
       issue of that cycle instead of being skipped, and the next issue cycle
       searches again from the last source granted. Every source then issues
       within 8 x (``PORTS`` + 1) + 7 cycles, which the model proves at its
       size.
     - ``make model`` (pipeline model), ``tb_frer_top.frer_arb_turn``
   * - MC2
     - With every channel requesting in every cycle that its ready is high,
       each on its own stream, round robin over ten sources gives the sweep
       one issue in ten, so a sweep of 256 streams takes about 4,600 cycles
       and a tick at ``TICK_CYCLES`` 4,096 overruns.
     - medium
     - The sweep bound is stated for the rate at which ports can bring
       frames, one request per 358 cycles on each channel, where a sweep
       takes well under 4,096 cycles. Faster input is held by the handshake
       and is never lost.
     - ``tb_frer_top.frer_perf`` (sweep length at full load)

Review of the gPTP plan
-----------------------

One reviewer read the plan of ``sag_ptp_top`` before design work and worked
cases through ordinary operation, limits, errors, mode changes and the
budgets. The budgets that were recomputed fit: 16 record sources bring at most
16 records per 358 cycles against one FIFO write per cycle, at most four
captures wait for reports within 2 µs against a 4-bit event number, ±500 ppm
of 1.875 ns is ±4,026,532 units of 2^-32 ns, and a 100 ppm error moves the
time by 3.1 ns per 31.25 µs sample. The findings G1 to G5 were fixed in the
plan before the specification was written. ``tb_ptp_top`` tests run at the
gPTP top level against the reference model. Every test below passes on the
RTL on main (``make test ONLY=ptp``). ``ptp_mac_reset_alone`` showed that
the first fix of G1 did not cover a report that comes after a short quiet
window, so the window was made longer than the latest report.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - Port 3's receive count was 5 (Gray 0111) when its MAC domain alone
       reset to 0000. The synchronizer showed 0111, 0001, 0000, so the core
       captured two false events, and the first frame after the reset,
       numbered 1, paired with a false capture and got a time 672 ns early.
       A core reset alone at MAC count 9 did the same with report 9.
     - high
     - A reset flag crosses beside the count. While it is set, for the
       synchronizer depth after it and after the core reset, count changes
       are ignored, waiting captures and reports are flushed, and the core
       reloads its copy of the count. The MAC's numbering restarts with its
       count. The quiet window lasts 1,100 cycles, longer than the 2 µs by
       which a report can follow its SFD, so the report of a frame before the
       reset never waits for a capture after it.
     - ``tb_ptp_top.ptp_mac_reset_alone``,
       ``tb_ptp_top.ptp_reset_midtraffic``
   * - G2
     - A 50 µs master jump with Syncs every 31.25 µs and Follow_Up written
       1.3 intervals late: sample n stepped the clock, sample n + 1 used a
       Sync captured before that step and stepped again, and the offsets
       cycled without end.
     - high
     - Each Sync time keeps the clock's step count at its capture, every set
       and step advances it, and a sample whose Sync is older than the last
       step is counted and ignored.
     - ``tb_ptp_top.ptp_servo_jump`` (passes: one step at each lag, lock
       again 9, 11 and 12 samples after the jump at lags 0.5, 1.3 and 2.5)
   * - G3
     - With the local clock 100 ns ahead the offset is +100 ns, and an
       adjustment of KP × offset plus the integral grew the increment, so
       the loop ran away to the limit.
     - medium
     - integral ← sat(integral − KI × offset), adjustment ← sat(integral −
       KP × offset) with unsigned gains, and a positive offset means that
       the local clock is ahead.
     - ``tb_ptp_top.ptp_servo_lock`` (passes: first adjustment -4,026,532 at
       an offset of 100 ns), ``tb_ptp_top.ptp_servo_open_loop`` (passes)
   * - G4
     - A transmit report given at frame start reached the core before its
       SFD had crossed the synchronizer and found no capture, and a receive
       report comes at least 368 ns after its SFD, so a budget of 32 cycles
       from capture to record failed on every received message.
     - medium
     - A report whose event number is ahead of the copy waits up to 264
       cycles for its capture, which covers a report 256 cycles before its
       SFD, and the budget is 32 cycles from the later of the report and its
       capture.
     - ``tb_ptp_top.ptp_report_timing`` (passes, no record lost from 480 ns
       before the SFD to 2 µs after it),
       ``tb_ptp_top.ptp_timestamps_all_ports`` (passes)
   * - G5
     - With the grandmaster gone for 2 s and a holdover limit of 1 s the
       time went invalid. Samples that resumed with a 200 ns offset, below
       the step threshold, ran the PI loop and never stepped, so the time
       stayed invalid.
     - medium
     - The first sample after the time went invalid steps the clock and
       makes the time valid. The holdover timer runs only while the servo is
       on.
     - ``tb_ptp_top.ptp_holdover`` (passes: valid after the first sample,
       lock after 9)
