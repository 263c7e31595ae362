Verification
============

The block is verified by one top-level testbench against a transaction-level
reference model, by unit testbenches for the units with the most internal
state, by reduced-size proofs, and by a table of planted faults. The
reference model and the top-level tests are written from the interface
specification alone. Every test runs from a random initial register state
with assertions on, on a fixed seed.

Top-level testbench
-------------------

``dv/tb/tb_top.sv`` instantiates ``sag_top`` with 8 ports and 256 streams and
these models behind its ports. ``dv/top_small`` builds the same testbench at
2 ports and 16 streams and runs a smoke set of seven tests there: a commit, a
stream end to end with its gate edges, two switches, a time step, the filter
reasons, and ``port_range_fault``, which is rejected with ``F_PORT_RANGE``
and keeps the active lists.

.. list-table::
   :header-rows: 1

   * - Model
     - Role
   * - ``tb_apb_master``
     - APB4 transfers with wait states and back-to-back accesses
   * - ``tb_ptp_source``
     - PTP time ``TIME_LEAD`` cycles ahead of the outputs, with drift in ppb,
       steps in either direction and valid dropout, and the time of every
       output cycle for the monitors
   * - ``tb_qm_model``
     - class queues per port, scheduled frames held until their eligibility
       slot and discarded when not started within ``START_GUARD``, full
       best-effort queues on demand, and best-effort frames of a class
       dropped on demand, as when a new list schedules the class
   * - ``tb_parser_model``
     - filter requests with SFD timestamps, early, late, duplicated, on the
       wrong port, and babbling at line rate
   * - ``tb_mm_model``
     - express and preemptable channels, fragments of preemptable frames,
       hold and the worst-case non-preemptable remainder
   * - ``sag_ref_pkg``
     - reference model: validator, both sorts, first fit, incremental add and
       remove, compiler, filter table and placement records
   * - ``sag_gen_pkg``
     - sprayer lists from module counts and section states, dense lists, and
       malformed and torn lists

After each commit every shadow list word, list length, filter table word and
placement record of a placed stream is read back and compared with the
model. The gate monitor checks every output cycle's gate states and hold
against the model's active lists and the time of that cycle. Between the
decision and the boundary, hold must be set wherever the old list holds or
the new list's lead is set, with the start of the lead taken from the
reference model, and a hold that rises earlier is only counted.
``tb_top.switch_new_tail_hold`` also requires hold wherever any entry of the
new list holds, and ``tb_top.switch_hold_large_margin`` fails on any early
hold. In every output cycle the gate monitor also compares the
block's internal switch signal with the switch of the model, which it takes in
the output cycle that holds the boundary in PTP time, so a switch in any other
cycle fails the test. A netlist has no such signal, so the netlist runs leave
this comparison out. A switch that falls inside a resynchronization window
extends the window to 68 cycles after the switch, because it can restart the
lookup. The wire monitor checks that every scheduled frame starts
inside its own window and that no preemptable fragment is on the wire when an
express window opens.

A resynchronization starts where the time input steps outside ``INC_RANGE``,
where ``i_ptp_valid`` rises, and with every ``BASE_NS`` write that is not
refused. From the last output cycle ahead of the step or the rise, or from the
cycle after the setup phase of the write, the gate monitor requires every port
to keep the gate states and hold of the cycle before until
``o_cur_slot_valid`` rises again at the end of the resynchronization. A port
may take its exact state up to two cycles before that rise. No express pop may
be decided in the same stretch, because both times until close read zero.
From the rise on, every port must show its exact state, also where the
monitor's resynchronization window runs on. Only ``o_cur_slot`` may turn
invalid earlier, from the cycle in which the cause reaches the input. The end
must come within 140 cycles of that cycle, and each kept stretch prints one
line with its first and last cycle and the number of events against the rule.

The wire monitor also follows every express frame through the windows of the
list in force, one output cycle at a time and in the whole ns that the block
reckons in, from the first bit at the start of the cycle after the pop to
``8 * (bytes + 20)`` ns later. A stream frame must stay inside a window of its
own stream, and a frame of no stream must touch no window, whatever its class.
In the cycle of a switch, the part before the boundary is held against the old
list and the rest against the new one. A frame that meets a
resynchronization is not followed further, because the step moves the
schedule under it, and a summary line of every test gives the number of frames
followed, flagged and left unfollowed. Only express frames are followed,
because hold keeps preemptable fragments out of the windows, which the check at
every window opening covers.

With this check, 42 existing top-level tests were run on the RTL of commit
26bf610 (``make test`` with ``ONLY``, two jobs, 44 runs): every ``switch_``,
``step_`` and ``stream_`` test, ``traffic_random`` on seeds 1 to 3, the four
``target_babble`` tests, ``babbler_own_gate``, ``review_wrong_port_babble``,
``review_stranded_frame``, both ``review_`` express cap tests,
``overrun_hold_advance``, ``zero_slack``, both ``inversion_`` tests,
``reset_mid_traffic`` and ``filter_after_reject``, with the seven tests of the
2-port testbench. The 8-port runs followed 8,204 express frames. All passed
except ``switch_old_wrap_flood``, whose express frames of class 7 belong to no
stream and are sent in the window of stream 1. The other top-level tests were
not run with it. On the RTL of commit e4433de, from before the close time extension
needed the same stream on both sides of the boundary, the check fails
``switch_wrap_same_class`` and ``switch_wrap_closed_class`` on the frame of
stream 0 in the window of stream 1. The same 44 runs were repeated on the RTL
of commit 59e498f, which gives no class an extension at the first switch, with
the same result.

The filter monitor checks every response against the model's active filter
table and placement records. A request accepted before the switch cycle whose
response comes in or after it may take the old or the new schedule, but its
pass decision and its eligibility slots must come from the same one, and no
such request may take the old schedule after an earlier one took the new. For a
request accepted in the decided stretch of a switch, the monitor applies the
rule for frames across a switch from the model's tables of both schedules, and
it takes either answer for a request accepted within one cycle of the
decision.

Test plan
---------

The cover points of the plan are the cases below. Each names the tests that
reach it.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Cover point
     - Tests
   * - One stream from APB load to a gate edge
     - ``tb_top.commit_one_stream``
   * - 256 streams and 4,096 instances, commit time against 250,000 cycles
     - ``tb_top.commit_full_dense``, ``tb_top.perf_full_worst_scan``,
       ``tb_top.perf_full_worst_rollback``
   * - Every validator fault code, the active lists untouched
     - ``tb_top.commit_faults``, ``tb_validator.val_codes``,
       ``tb_validator.val_multi``
   * - A multicast stream full on one port only
     - ``tb_top.commit_multicast_rollback``, ``tb_alloc.multicast``
   * - A window wrapping the hypercycle end
     - ``tb_top.commit_wrap_window``, ``tb_alloc.wrap``, ``tb_alloc.wrap_edge``
   * - A commit arriving just before the change time
     - ``tb_top.switch_late``, ``tb_gate_unit.ready_late``
   * - A backward time step across a gate edge
     - ``tb_top.step_backward_edge``, ``tb_gate_unit.steps``
   * - Exactly 256 entries on a port, and 257
     - ``tb_top.commit_gcl_limit``, ``tb_gcl.gcl_limits``
   * - Incremental add and remove, time against 8,000 cycles
     - ``tb_top.commit_incremental``, ``tb_top.perf_incr_worst_add``,
       ``tb_top.perf_incr_worst_remove``
   * - Align that copies only the streams written since the last align
     - ``tb_alloc.incremental``
   * - Add that does not fit, add and remove whose compile overflows
     - ``tb_top.commit_add_nofit``, ``tb_top.commit_add_overflow``,
       ``tb_top.commit_remove_overflow``
   * - Steps across the boundary and across a pending switch
     - ``tb_top.step_boundary``, ``tb_top.step_pending_switch``,
       ``tb_gate_unit.step_over_boundary``, ``tb_gate_unit.step_back_boundary``
   * - Steps of 10 us across the boundary of a decided switch, forward and
       backward, with filter requests around the boundary
     - ``tb_top.switch_step_forward_boundary``,
       ``tb_top.switch_step_backward_boundary``
   * - A decided switch kept to its boundary across a 10 us backward step
       with the largest margin, backward steps of 3.94 ms and one second, a
       restart of the time 5 ms earlier, and two steps before one lookup,
       the second landing 1,500 ns and 20 ns before the boundary and on it.
       A forward step over the decision point and the boundary.
     - ``tb_top.switch_step_back_large_margin``,
       ``tb_top.switch_step_back_far``, ``tb_top.switch_time_restart``,
       ``tb_top.switch_second_step_near_end``,
       ``tb_top.switch_step_over_decision``
   * - A switch decided inside a resynchronization: the first switch after
       reset with a step to 500 ns past its decision point and to 3 ns before
       it, a step from before the decision point to 4 to 68 ns before the
       boundary, a step onto the new list's lead from an old window, also
       too soon after the commit to switch on time, and a forward step over
       the boundary from the first 24 ns of a hypercycle
     - ``tb_top.switch_first_step_margin``, ``tb_top.switch_step_into_lookup``,
       ``tb_top.switch_resync_lead_hold``,
       ``tb_top.switch_carry_hypercycle_start``
   * - A second forward step past the boundary 1 to 25 input cycles after a
       first step, a step past the next boundary 1 to 15 cycles after the
       wrap at which the boundary of a late commit moves, steps that land in
       the window of another boundary, forward and backward, and drawn pairs
       of steps around a pending commit checked against the switchover
       rules
     - ``tb_top.switch_second_step_carry``, ``tb_top.switch_wrap_late_step``,
       ``tb_top.switch_land_other_window``, ``tb_top.switch_step_random``,
       ``tb_gate_unit.carry_after_step``, ``tb_gate_unit.carry_after_wrap``
   * - A rise of ``i_ptp_valid`` into the window of a later boundary, a step
       1 to 24 input cycles after a rise past the boundary, and backward
       steps soon after an acceptance in the window and after a change time
       in the past
     - ``tb_gate_unit.rise_into_later_window``,
       ``tb_gate_unit.step_after_rise``, ``tb_gate_unit.back_after_accept``,
       ``tb_gate_unit.back_past_change``
   * - A scheduled express frame behind a preemptable frame in a window whose
       hold rose late, at the end of a resynchronization after a step, a
       ``BASE_NS`` write and a rise of ``i_ptp_valid``, with an abutting
       window and with drawn landings, and windows with full hold leads of
       1,280 to 65,535 ns beside a pending or rejected commit with another
       ``HOLD_ADVANCE``
     - ``tb_top.late_hold_step_express``, ``tb_top.late_hold_base_write``,
       ``tb_top.late_hold_valid_rise``, ``tb_top.late_hold_abutting``,
       ``tb_top.late_hold_random``, ``tb_top.late_hold_rejected_commit``,
       ``tb_top.hold_lead_full``, ``tb_top.hold_lead_full_30000``,
       ``tb_top.hold_lead_full_65535``, ``tb_top.hold_lead_pending_commit``,
       ``tb_top.hold_lead_rejected_commit``, ``tb_tx_sel.late_hold``
   * - ``BASE_NS`` written while a commit is computed, pending and decided,
       and ``HOLD_ADVANCE`` at or above ``SWITCH_MARGIN``
     - ``tb_top.base_write_pending``, ``tb_top.hold_advance_above_margin``
   * - Valid dropout shorter and longer than holdover, a switch decided and
       taken in holdover
     - ``tb_top.dropout_short``, ``tb_top.dropout_long``,
       ``tb_top.switch_decide_holdover``, ``tb_gate_unit.holdover_switch``
   * - New list hold lead over several entries before a switch, with runs
       close together at its end
     - ``tb_top.switch_new_tail_hold``, ``tb_gate_unit.tail_hold``,
       ``tb_gate_unit.tail_hold_long``, ``tb_gate_unit.wrap_lead``
   * - A ``SWITCH_MARGIN`` of 4 ms before switches to lists with windows
       through their last 4 ms and at slot 0, every preemptable queue full,
       and a list that holds up to its end but not at offset 0
     - ``tb_top.switch_hold_large_margin``, ``tb_gate_unit.tail_open_head``
   * - Filter requests in every cycle around a switch that moves their gates
       and windows
     - ``tb_top.switch_filter_inflight``
   * - Babbling port with full preemptable queues
     - ``tb_top.target_babble_flood``
   * - Filter requests in every slot from 32 cycles before to 32 cycles
       after a switch that moves every window, answered from one schedule
     - ``tb_filter.switch``
   * - Frames of the decided stretch with windows after the boundary, one
       moved behind a window that the new list gives to another stream of the
       same class and one removed, under full preemptable queues, and every
       outcome of the rule at unit level
     - ``tb_top.switch_frame_across_boundary``, ``tb_filter.across``
   * - Babbling port for a whole hypercycle and across a switch, every port
       loaded and every preemptable queue full
     - ``tb_top.target_babble_full_own``, ``tb_top.target_babble_full_foreign``,
       ``tb_top.target_babble_full_unmatched``
   * - Every filter drop reason, blocking, counters
     - ``tb_top.filter_reasons``, ``tb_top.block_unblock``,
       ``tb_top.counter_readback``, ``tb_filter.reasons``
   * - Reset in mid-traffic and mid-commit, access in the first cycle after
       reset
     - ``tb_top.reset_mid_traffic``, ``tb_top.reset_mid_commit``,
       ``tb_top.reset_first_access``, ``tb_filter.reset_mid``,
       ``tb_filter.sweep_access``
   * - Cancel and commit in the output cycle of a switch, no placement in the
       20 cycles after it
     - ``tb_regs.switch_cycle``
   * - Sprayer and random lists
     - ``tb_top.commit_sprayer``, ``tb_top.commit_random``
   * - A random configuration, list, traffic, sequence of incremental and
       full commits and small time step, with every counter read back
     - ``tb_top.traffic_random``
   * - An old window that runs over the boundary of a switch whose new list
       gives slot 0 to another stream of the same class, of a class that the
       new list closes, or of another class
     - ``tb_top.switch_wrap_same_class``, ``tb_top.switch_wrap_closed_class``,
       ``tb_top.switch_wrap_other_class``
   * - A class that only the new list schedules, with a window at new slot 0
       of port 1 and its queue full of express frames in the old list's free
       time, and the first switch after reset to windows at slot 0 with
       their class queued under the default gates, under full preemptable
       queues
     - ``tb_top.switch_new_class_head``, ``tb_top.first_switch_head_window``
   * - A backward step of 2 to 30 us in the cycle after the boundary cycle of
       a decided switch, with that cycle starting on the boundary or up to
       one cycle before it
     - ``tb_top.switch_step_back_after_boundary_cycle``
   * - Every output known after reset, in the netlist from an unknown state
     - ``tb_top.reset_outputs_known``
   * - A class 5 express frame of an unscheduled class shown 60 ns after a
       1,522-byte preemptable frame starts, about 10 us before a window, with
       56 to 3,000 ns to spare in the length check
     - ``tb_top.express_behind_fragment``
   * - Steps, returns of valid time and ``BASE_NS`` writes just before a hold
       rise, a window opening and a window close, and express heads around
       steps, with the outputs kept until the resynchronization ends
     - ``tb_top.step_hold_rise_back``, ``tb_top.step_hold_rise_forward``,
       ``tb_top.step_gate_open_back``, ``tb_top.step_window_close_back``,
       ``tb_top.base_write_hold_rise``, ``tb_top.valid_rise_hold_rise``,
       ``tb_top.step_express_pop``, ``tb_gate_unit.step_edges``

The findings of the design review and their tests are in the design review
table.

``tb_top.express_behind_fragment`` opens class 5 as express in the free time
of port 1, ahead of a 200-byte stream window every 500 us. Before each of five
windows it starts a 1,522-byte preemptable frame about 10 us ahead, and 60 ns
later it shows a class 5 head whose wire time leaves about 56, 300, 600,
1,100 or 3,000 ns of the time until close at its pop (the byte count rounds
each to 8 ns). The MAC merge model then makes the express frame wait for a
fragment of 64 bytes, its mCRC and the inter-packet gap (638 ns). A class 5 frame that starts before the window
must end by the window start, one that waits must start after the window, and
the window's own frame must start within ``START_GUARD``. With 3,000 ns to
spare the frame must go out before the window, because it fits behind any
non-preemptable remainder that ``HOLD_ADVANCE`` (1,024 ns) allows for.

The three ``target_babble_full`` tests load a sprayer list of 208 streams on
all eight ports. Each egress port has seven clusters of abutting windows with
periods from 500 us to 8 ms, and a stream from every port to all the others
adds a run of 500 us. The frame sizes make every frame end 64 ns before its
window end (144 ns for 1,522 bytes), so a frame that starts late by more than
``START_GUARD`` does not fit. Port 3 babbles 64-byte frames at line rate from
the first switch until 2 ms after the second, so for more than a whole
hypercycle. A second list that drops the lowest-priority cluster on ports 0
to 3 and adds it on ports 4 to 7 is committed during the babble, and the test
checks that no stream common to both lists moved. The babbler sends frames
of its own stream (which must be blocked), frames of a stream whose ingress
is port 0 (which must only count as wrong-port drops), or unmatched frames of
a scheduled class (which must match ``UNMATCHED_DROPS``). Every on-time frame
of the other ports must start inside its window, and no preemptable fragment
may be on the wire when an express window opens.

``tb_top.switch_hold_large_margin`` sets ``SWITCH_MARGIN`` to 4,000,000 ns and
``HOLD_ADVANCE`` to 4,096 ns, and keeps every preemptable queue full of
1,522-byte frames. It switches from reset to a list of isolated 1,522-byte
express windows every 768 us from slot 16,000 to slot 31,000 and at slot 0,
then to a list with windows between the old ones whose final hold run starts
before a window at slot 31,190 and spans three entries. On every port a
preemptable frame must start at least every 40 us from the decision threshold
to the new list's lead and in every free stretch of 20 us or more between the
new list's windows, none may start after the lead, and no fragment may be on
the wire when the windows at slot 0 open.

The four tests of switch decisions inside a resynchronization read
``STATUS`` in an access whose setup phase falls in a chosen output cycle, so
that ``STATUS.decided`` is checked in the exact cycle of the decision. That
is the first cycle at or past the decision point, which after a step landing
there is the first cycle after the step. The same read is checked on every
ordinary switch that precedes a case. Each case starts from reset and the
landings and positions are fixed lists, so the tests draw nothing. Every case
must switch in the output cycle that holds the boundary, count once in
``SWITCH_COUNT`` and not in ``LATE_COUNT``, and leave ``IRQ_STATUS[3]``
clear, except the late case of ``switch_resync_lead_hold`` below.

``switch_first_step_margin`` steps from 20 us before the decision point to
500 ns past it and to 3 ns before it at the first switch after reset, and to
500 ns past it at a second switch. ``switch_step_into_lookup`` commits for a
boundary 2.1 ms ahead, steps to 20 us before its decision point, and then to
62, 4, 20, 40 and 68 ns before the boundary. The outputs must be exact again
within 128 cycles of the step reaching the input.

``switch_resync_lead_hold`` switches to a list with one window of stream 0x61
at 7 ms on port 1 and commits a list that adds a window over the boundary
(slots 31,240 to 22), with ``HOLD_ADVANCE`` at 1,024 ns and ``ARRIVAL_LATE``
and ``FWD_LATENCY`` at 0. It steps into the old window at 7,000,300 ns and,
1,500 cycles later, to 3,500, 2,500 and 1,400 ns before the boundary, where
the old list is free and the new list's lead holds. Within a
resynchronization window the gate monitor accepts any gate state and hold,
which is looser than the rule that they keep their state, so the test itself
requires hold of port 1 in every cycle from the last one ahead of the step
to the boundary.

Two more cases take the second step as soon as the first resynchronization
has ended. With the steps right after the commit, the landing comes about 120
cycles after the acceptance, less than the 528 cycles that the block needs, so
the switch must wait for the next boundary and count as late, with
``STATUS.decided`` clear and port 1 on the old list up to the first boundary.
With the commit accepted 600 cycles before the steps, port 1 must hold and the
switch must come at the first boundary. The gate monitor places the switch
again once the steps are scheduled.

``switch_carry_hypercycle_start`` commits with its change time on the
boundary, steps back to 3 us before the hypercycle that ends there, and steps
over the boundary from positions 0 to 24 ns of that hypercycle. The switch
must be decided in the cycle before the last one ahead of the step and come
in the last cycle ahead of the step.

``tb_top.switch_new_class_head`` and ``tb_top.first_switch_head_window``
require that every express frame of a class that the new list schedules and
the old one does not, or of any class at the first switch after reset, which
starts before the boundary also ends by it. The queue managers stop filling
those classes and drop their best-effort frames from 100 ns before the
boundary, so that a stream frame at slot 0 is not queued behind them. In the
first test the stream's frame of new slot 0 must start in its window. In the
second no stream frame can reach the first list's slot 0, because the filter
passes none before the first switch, so the test checks the queued frames only.
On the RTL of commit 59e498f, ``make regress SEEDS=4`` of these two tests and
``switch_step_back_after_boundary_cycle`` passed 11 of the 12 runs. Seed 3 of
``first_switch_head_window`` fails, because an express frame waits behind a
preemptable fragment (see the known issues).

The four tests ``tb_top.step_hold_rise_back``, ``step_hold_rise_forward``,
``step_gate_open_back`` and ``step_window_close_back`` load one 8 ms window of
200 bytes on port 1 with ``HOLD_ADVANCE`` at 2,000 ns. For each distance from
1 to 11 ns, the time is restarted so that the last output cycle ahead of a
step starts that far before the hold rise, the window opening or the window
close. The step then moves the time back by 6 us, forward by 6 us past the
window, back by 6 us, or back by 500 ns into the window.
``tb_top.base_write_hold_rise`` writes ``BASE_NS`` plus 1 ms with the hold
rise due 3 to 11 output cycles after the setup phase of the write, and
``tb_top.valid_rise_hold_rise`` brings ``i_ptp_valid`` back after 500 cycles
1 to 11 ns before the hold rise, with the time unchanged or 6 us back. The
gate monitor checks the kept outputs and the exact state after them.

``tb_top.step_express_pop`` sets every ``PORT_CFG`` to 0xCFC0_FFFF, so class 3
is express and open in free time, and keeps class 3 of port 1 full of
64-byte frames. Both busy inputs of port 1 stay high, except that the express
channel is free in the single input cycle c + d, where c is the input cycle
of a step of 8 us forward or back in free time. For d from 2 to 24, and from
28 to 64 in steps of 4, the test requires one pop in the cycle after c + d
where c + d falls before the last output cycle ahead of the step or at or
after the end of the resynchronization, and none in between. In the two
cycles before the end either is taken.

Seeds
-----

A test runs on seed 1 unless its row in a ``tests.txt`` file names another
seed (``commit_random seed=2``). The seed sets the initial register state and
the test's own choices. A row may also carry the flag ``known``, in either
order with the seed. ``make test`` runs ``commit_random``,
``commit_sprayer`` and ``traffic_random`` on more than one seed.

A top-level test draws its choices through ``draw`` and ``draw_one``
(``dv/tb/tb_seed.svh``). On seed 1 they return the value the test was written
with, so seed 1 runs the written case, and on any other seed they draw from
the range that keeps that case (a step that still crosses the boundary, a
frame that still reaches into the next window). Every drawn value is printed
as a ``draw`` line, so a failing seed can be read from its log. The FRER
testbench prints the frame count and a digest of the traffic of each port in
the same form. ``traffic_random`` is random on every seed, seed 1 included.

``make regress SEEDS=N`` runs the tests of ``dv/tests/regress.txt`` on seeds 1
to N, ``JOBS`` at a time. A row names a testbench of ``dv/benches.sh`` and a
test, as ``top.switch_at_change`` or ``frer.frer_random``, and a ``*`` takes
every matching test of that testbench. A run on seed 2 or above whose log
holds no ``draw`` line fails, because a test that draws nothing would repeat
one run N times. The run prints one line per test and seed, then
``regress: P passed, F failed of T runs`` and the failing test and seed
pairs, and exits with 1 when any run failed. A test marked ``known`` counts
as failed there too.

The list holds the seeded tests of the switch, time step, flood, babble and
random traffic cases, and the FRER tests whose traffic the seed changes. The
long tests (``step_boundary``, the three ``target_babble_full`` tests,
``switch_slot_zero``, ``switch_late``, ``switch_step_back_large_margin``,
``switch_step_back_far``, ``switch_time_restart`` and
``switch_hold_large_margin``) draw nothing and run once in ``make test``.
``overrun_hold_advance`` is not seeded either, because its check that an
overrun happens at all holds for its written phases only.

``make regress SEEDS=50 JOBS=6`` was started on the RTL of commit 76b1deb,
with 36 tests in the list (1,800 runs), on six of the eight cores while a
layout and a two-core CI run shared the machine. At about 410 s of wall time
per seed it would have needed about 5.7 hours, so it was stopped after 542
runs, with seeds 1 to 15 complete. 540 runs passed and 2 failed, both on
drawn values that the written cases do not reach:

* Seed 11 of ``switch_second_step_near_end``. A second step 28 cycles after
  the first started the lookup again, and the port executor's assertion of
  the lookup bound counted across the restart. The assertion now counts from
  the last seek start, as the specification bounds a resynchronization from
  the last step.
* Seed 14 of ``switch_step_backward_boundary``. The step went back 27 us in
  the cycle after a boundary cycle whose time was exactly the boundary. The
  block switched in that cycle, which no longer held the boundary, so the
  ports ran on the new lists for the 27 us until the time reached the
  boundary again, and the gates of port 1 differed from the old list there.
  The boundary swap now also waits for the compared time sample. The test
  draws its step from two cycles after the boundary cycle on, because a step
  in the next cycle is another case, which
  ``switch_step_back_after_boundary_cycle`` covers.

After both fixes, ``make regress SEEDS=4 JOBS=4 ONLY=top.s`` (the 18
switch, step and single-stream tests of the list) passed all 72 runs on the
RTL of commit 6ff1cca, which is the RTL on main. The other tests of the
list, and every seed after 4, were not run again on it.

``make regress SEEDS=20 ONLY=frer.frer_random`` passed all 20 runs on
commit 7b01c5a, whose FRER RTL is that of commit 26bf610 (the ``SIZES``
register) with the RAM wrapper of commit c759439.

Unit testbenches
----------------

Each unit testbench has its own model written from the specification.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Unit
   * - ``tb_regs``
     - registers, stream store and commit sequencer
   * - ``tb_validator``, ``tb_sorter``
     - validator and sorter
   * - ``tb_alloc``
     - allocator
   * - ``tb_gcl``
     - GCL compiler, filter table writer and banks
   * - ``tb_gate_unit``
     - cycle timer, switchover and port executors
   * - ``tb_tx_sel``, ``tb_filter``
     - transmission selection and ingress filter

Netlist tests
-------------

``make pnr`` runs two top-level tests on the full-size synthesized netlist,
with the platform's cell models, the RAM models of ``dv/ram_models`` and
timing checks off. The file list is ``dv/tb/files_gate.f``, and
``GATE_NETLIST`` leaves out the parameters of ``sag_top``, which the netlist
does not have.

.. list-table::
   :header-rows: 1

   * - Test
     - Start state
     - What it shows
   * - ``tb_top.commit_one_stream``
     - random registers, as in ``make test``
     - one stream from APB load through a gate edge, checked by the monitors
   * - ``tb_top.reset_outputs_known``
     - every register and RAM unknown (X)
     - no output of ``sag_top`` holds X or Z in any cycle after reset

``tb_top.reset_outputs_known`` checks the control outputs in every cycle from
the release of reset on. It checks ``o_prdata`` on a completed read,
``o_cur_slot`` while ``o_cur_slot_valid`` is high and each port's
``o_flt_rsp`` while its ``o_flt_rsp_valid`` is high, because these data
outputs are defined only then. The test reads registers and a descriptor
word and waits for time synchronization, so that each of them is sampled. It
also runs in RTL in ``make test``.

``make pnr TOP=sag_frer_top`` runs two tests of the FRER testbench on the
FRER netlist in the same way, from ``dv/frer/files_gate.f``.

.. list-table::
   :header-rows: 1

   * - Test
     - Start state
     - What it shows
   * - ``tb_frer_top.frer_first_frame``
     - random registers, as in ``make test``
     - first frames of a vector and a match stream, before and after a reset,
       checked by the monitors and the reference model
   * - ``tb_frer_top.frer_reset_outputs_known``
     - every register and RAM unknown (X)
     - the reset values of the specification, and no output of
       ``sag_frer_top`` holding X or Z in any cycle after reset

``frer_reset_outputs_known`` checks from the first clock edge in reset that
``o_pready``, ``o_pslverr``, ``o_irq``, every ``o_req_ready`` and every
``o_rsp_valid`` are low and every other output is known. From the release of
reset on it checks every output, data outputs included, in every cycle. It
reads every register against its reset value in the register map, and reads
back the first and the last stream against the state that the
initialisation walk leaves. The log says whether the outputs were unknown
before the first edge in reset, which shows that the run started from X. It
also runs in RTL in ``make test``.

Layout
------

``make pnr`` synthesizes the full-size block, runs the two netlist tests
above, places and routes the netlist at the slow (WC) and fast (BC) corners of
ASAP7 and prints the layout figures from ``pnr/report.py``, which fails on a
missing section, an unparsed line or a missed target. It then proves the
routed netlist equal to the RTL. The settings are ``pnr/config.mk`` and the
constraints ``pnr/sag_top.sdc``. Before the clock tree is built the ports
are timed as in synthesis. After it, each port delay counts from the clock's
arrival at the register of median latency at each corner, because a
neighbouring block on the same tree launches and captures at that time. The
clock period and the separate minimum and maximum port delays are the
synthesis values. The whole block is laid out at full size, and no unit or
reduced size is laid out separately. The run on the RTL on main took 19 min
17 s on eight threads of a machine busy with other jobs.

``make pnr TOP=sag_frer_top`` (or ``make pnr-frer``) does the same for the
whole FRER unit at full size, with the same settings, which pick the FRER
macros by the top's name, and the constraints ``pnr/sag_frer_top.sdc``, which
hold the clock, uncertainty and port delays of ``pnr/sag_top.sdc``. Its
build folder is ``$(BUILD)/pnr_frer``. The run on commit dcfa626 took 69 s
with four layout threads and two synthesis threads.

Proofs and planted faults
-------------------------

``make formal`` proves properties of the filter arbiter, the ingress filter,
the commit sequencer and the banks at 2 ports and 16 streams, and of the FRER
top at the same size: the stream interlock, the answer order of each channel,
the arbiter's wait bound and the sweep. Their methods and depths are in
``formal/README.rst``. The FRER properties are also bound into both FRER
testbenches as concurrent assertions (``dv/frer/sag_frer_props.sv``), so every
FRER test checks them. ``make mutants`` applies each row of
``dv/mutants/mutants.tsv`` to a copy of the design and runs the row's test.
These are deliberate test bugs, never applied to the product. Each row's test
first runs on the unchanged design, and a row whose test fails there is not
judged. The table and its results are in ``dv/mutants/README.rst``. The gPTP
rows are M65 to M75 and M77 to M95. On seed 1, 28 of them are killed, M71 is
proved equivalent, and M72 survives (see the known issues). A surviving row
listed in ``dv/mutants/known.txt`` with its reason is reported as a known
survivor and does not fail ``make mutants``, and any other survivor does. The
runner keeps the first 2 MB and the last 200 kB of each row's log and deletes
the row's copy once it has its verdict, because a row that makes a test print
an error in every cycle until the watchdog wrote a log of over 10 GB.

Coverage
--------

``make coverage`` builds every testbench in Verilator with line and branch
coverage and runs the listed tests. It reports two figures, each against the
90 % target, and fails when either misses it: the RTL of ``sag_top`` (the
files of ``rtl/sag.f``) and the FRER unit's own RTL (the files of
``rtl/sag_frer.f`` that ``sag_top`` does not use, the ``sag_frer_*`` files).
No RTL line or branch is excluded. The tests left out of the coverage runs
are listed beside the figures with their reasons. One generated
make file builds the testbenches and runs their tests, ``JOBS`` at a time,
so the runs of a small testbench start while the top level still compiles.

A testbench whose coverage runs in ``dv/tests/durations.txt`` add up to more
than 600 s is compiled at -O2, today the top-level testbench alone. The
files that hold its long initial blocks stay at -O0, because they hold the
test bodies, which run once, and gcc takes minutes over each of them at -O2
(``dv/coverage_build.sh``). Every other testbench is compiled at -O0, and the
Verilator library always at -O2. Built this way, ``tb_top.stream_64`` ran in
50 CPU-seconds against 185 at -O0, and the build with its translation took
14.1 CPU-minutes against 5.4 at -O0.

Top-level tests that run far longer in the coverage build than they add to
the figure are left out. A test is left out when its coverage run takes more
than four CPU-minutes and the remaining tests reach all but at most one of
its lines and branches and every covergroup bin it hits. Each is listed in
``dv/tests/coverage_skip.txt`` with its run time at -O0 as the reason, and
a row without a reason fails the run. Four newer switch tests, of 4 to 8.4 ms of
simulated time, are left out on their simulator times, because their
coverage runs were not measured, and so is the 2-port testbench, whose own
unoptimized build takes about 30 minutes on two cores. The last six rows
were added after a CI run on the present RTL, from its per-test coverage
data: together they reached no line, branch or covergroup bin that the other
tests missed. They still run in ``make test``, and
``make coverage FULL=1`` runs them too. A test that leaves no coverage data
fails the run, with its name and log.

Functional coverage
~~~~~~~~~~~~~~~~~~~

The top-level testbench holds the covergroups of ``dv/tb/tb_coverage.svh``.
They are sampled from the reference model after every commit it computes,
from the switch monitor and from the time source, and they run in the
simulator as well as in Verilator. ``make coverage`` merges the runs of
each testbench on its own, and for every testbench that holds covergroups it
prints the bins hit of each covergroup and coverpoint and lists every empty
bin. It fails when no testbench holds a covergroup bin.

.. list-table::
   :header-rows: 1
   :widths: 20 35 45

   * - Covergroup
     - Sampled
     - Bins
   * - ``cg_commit_fault``
     - every commit of modes 0 to 2
     - mode, result code (0 for an accepted commit, else the fault code) and
       their cross
   * - ``cg_corner``
     - after every commit, at every accepted switch and at every time step
     - a placed window that wraps the hypercycle end, an unplaced multicast
       stream that would fit on every egress port but one against the windows
       placed ahead of it, a switch that is late because the commit was
       accepted inside the switch margin before its change time, a backward
       step over a gate edge of an active list, and a port with exactly 256
       entries
   * - ``cg_entries``
     - every port after an accepted commit
     - 1, 2 to 16, 17 to 64, 65 to 128, 129 to 255 and 256 entries
   * - ``cg_stream``
     - every placed stream after an accepted commit
     - window length of 3, 4 to 8, 9 to 16, 17 to 32, 33 to 48 and 49 to 57
       slots, and 1 to 7 egress ports
   * - ``cg_step``
     - every time step of the source
     - direction, size below 1 us, below 10 us, exactly 10 us and above
       10 us, and their cross

A ``make coverage`` run without ``FULL`` on the RTL of commit 05cc259 gave
98.4 % of lines (3,511 of 3,568), 98.3 % of branches (4,160 of 4,233) and 88
of 129 covergroup bins.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Bins hit
   * - ``cg_commit_fault``
     - 52 of 91 (mode 3 of 3, code 21 of 22, cross 28 of 66)
   * - ``cg_corner``
     - 5 of 5
   * - ``cg_entries``
     - 6 of 6
   * - ``cg_stream``
     - 12 of 13 (length 6 of 6, egress ports 6 of 7)
   * - ``cg_step``
     - 13 of 14 (direction 2 of 2, size 4 of 4, cross 7 of 8)

The 41 empty bins and their reasons follow. The cross bins of
``cg_commit_fault`` are named mode, then code.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Empty bins
     - Reason
   * - ``cp_code.port_range``, ``full_x_port_range``, ``add_x_port_range``,
       ``remove_x_port_range``
     - Unreachable at 8 ports, because a 3-bit ingress port and an 8-bit
       egress mask never name a port at or above ``PORTS``. ``tb_validator``
       reaches the code at 2 and 5 ports, and ``tb_top_small.port_range_fault``
       at the top level at 2 ports, which the coverage run leaves out.
   * - ``full_x_stale``, ``full_x_modified``, ``full_x_add_state``,
       ``full_x_remove_state``
     - Unreachable, because these checks apply to incremental commits only.
   * - ``add_x_remove_state``, ``remove_x_add_state``
     - Unreachable, because each state check belongs to the other mode.
   * - ``remove_x_unplaced``
     - Unreachable, because a remove places nothing.
   * - ``remove_x_dup_id``, ``remove_x_mask``, ``remove_x_frame_bytes``,
       ``remove_x_period``, ``remove_x_offset``, ``remove_x_bound_high``
     - Unreachable. These checks read only descriptor words. A remove that
       passes the modified check has every other entry unchanged since the
       last accepted commit, which checked them, and the removed entry is
       invalid, so it is not checked.
   * - ``add_x_gen``, ``add_x_torn``, ``add_x_config_bad``, ``add_x_crc``,
       ``add_x_load``, ``add_x_mask``, ``add_x_port_disabled``,
       ``add_x_class_unscheduled``, ``add_x_frame_bytes``, ``add_x_period``,
       ``add_x_offset``, ``add_x_bound_low``, ``add_x_bound_high``
     - Reachable, but no test does it. ``tb_top.commit_faults`` plants these
       faults in full commits only. An add whose generation, CRC or
       registers are wrong, or whose added entry carries the fault, would
       reach each bin.
   * - ``remove_x_gen``, ``remove_x_torn``, ``remove_x_config_bad``,
       ``remove_x_crc``, ``remove_x_load``, ``remove_x_port_disabled``,
       ``remove_x_class_unscheduled``, ``remove_x_bound_low``,
       ``remove_x_modified``
     - Reachable, but no test does it. A remove with a wrong generation or
       CRC, a reopened named entry, a second modified entry, or registers
       changed since the last commit (``HOLD_ADVANCE``, ``LOAD_CEILING``,
       ``PORT_ENABLE``, ``PORT_CFG``, ``START_GUARD``) would reach each bin.
   * - ``cg_step.forward_x_under_1us``
     - Reachable, but no test steps forward by less than 1 us. A forward step
       just outside ``INC_RANGE`` would reach it.
   * - ``cg_stream.cp_width.four``
     - Reachable, but no list of seed 1 places a stream on exactly four
       ports. ``commit_random`` draws 2 to 7 egress ports for one stream in
       ten, so another seed can reach it.

Continuous integration
----------------------

``.ci/run`` runs its phases in two lanes at the same time. Coverage runs in
one lane, and the other lane runs the lint, the elaboration, the proofs, the
mutants and ``make test`` one after another. Each lane starts a job per core
that ``nproc`` reports, so the lanes share the cores while both run, and the
lane that ends last keeps every core. With one core, every phase runs in one
lane.
Each phase writes its own log under ``build/ci``, which is printed when the
phase ends, with its exit code, time and job count. The log of ``make test``
is printed last, so the run closes with its count of passed and failed
tests. The run fails when any phase fails or does not run.

Inside each phase the longest jobs start first, by the run times of
``dv/tests/durations.txt`` (seconds, phase and name on each line). A test,
mutant or proof with no recorded time starts ahead of all others, because a
new one may be long. Each run writes its own times, longest first, to
``seconds.txt`` in its build folder, and these lines can replace the
phase's lines of the list when the suite changes.

FRER unit
---------

The FRER unit has its own top-level testbench, ``dv/frer/tb_frer_top.sv``,
and one transaction-level reference model, ``dv/frer/sag_frer_ref_pkg.sv``,
both written from the FRER part of the interface specification alone. The
model applies one operation (a frame, a command or a sweep visit) to one
stream's configuration, state and counters and returns the answer. The
testbench drives every channel from a parser model that sends the frames of
replicated streams over two or more paths with skew, loss, reordering,
duplication, sequence-number wrap and babbling, plus untagged frames and
frames of unconfigured streams.

The scoreboard applies each frame to the model when its answer appears,
because answers leave in issue order, and matches the answer with the
channel's oldest outstanding request by its tag. A command is applied in the
cycle before ``o_irq`` rises for its ``CMD_DONE``. Sweep visits are applied at
the tick for streams without traffic in the sweep's window, so tests that
need timers keep the frames of those streams away from that window. Every
answer field is compared, and after each test and each mid-traffic command
every stream in use is read back and its configuration, state and eight
counters are compared with the model. The model gives the state as a read
shows it, with the history bits at and above ``HISTORY`` as zero in every
mode. The monitors also check the answer
bound of 88 cycles, the parity of the issue cycles and the order of answers
per channel.

``dv/frer_small`` runs the same bench at 2 ports and 16 streams, with a
smoke set of eight tests.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``frer_generate_split``
     - generate streams split to two and seven ports, numbers through the wrap
       at 65,535, the tag mask
   * - ``frer_vector_paths``
     - two and three paths with skew up to the history, every number passed
       once, duplicates dropped
   * - ``frer_vector_loss_reorder``
     - loss on one path and on all paths, reordering in the history, the out
       of order and lost counts
   * - ``frer_match``
     - the cases of the match algorithm
   * - ``frer_rogue_outage``
     - one path down longer than the history, rogue numbers, recovery timeout
       and TakeAny
   * - ``frer_tagless_unconfigured``
     - frames without an R-TAG on a recover stream, frames of off streams
   * - ``frer_same_cycle``
     - the copies of each frame on 2 to 8 channels in one cycle
   * - ``frer_babble``
     - one port babbling with repeated, future and random numbers, the other
       channels within the latency budget and losing nothing
   * - ``frer_latent_error``, ``frer_latent_irq``
     - a silently failed path raises the latent error within one test period,
       a healthy pair never does, latent resets count, and ``o_irq`` follows
       ``IRQ_STATUS.LATENT``
   * - ``frer_cmd_midtraffic``
     - every command on a stream with frames in flight and on a stream
       without frames beside that traffic, and a command refused while
       another runs
   * - ``frer_reset_midtraffic``
     - reset with requests in flight on every channel, answers checked
       against their tags, an APB access in the first cycle after reset, and
       the channels ready after the walk
   * - ``frer_perf``
     - the latency budgets, the longest ready low and the sweep length, at
       ``TICK_CYCLES`` 4,096 as well
   * - ``frer_first_frame``, ``frer_config_ranges``,
       ``frer_latent_after_clear``
     - the review findings FR1, FR3, FR4 and FR5
   * - ``frer_arb_turn``
     - the model check's cases: channels on a shared stream all answered
       within the bound, and no stale read or lost write under every source
       on one stream
   * - ``frer_random``
     - random streams, modes, algorithms, paths and commands on seeds 1 to 3
   * - ``frer_history_edges``
     - frames just inside and just outside both edges of the vector window,
       at histories 2 and 32 across the wrap and at one history from 3 to 31,
       with the reasons and counts of the specification's vector table
   * - ``frer_sizes``
     - ``SIZES`` against the bench's size, in the walk and after it, writes
       refused with ``ADDR`` and with ``STRB``, and the last handle
       configured with the path count and history it gives, one above each
       being refused
   * - ``frer_reset_outputs_known``
     - the reset values of the outputs, registers and streams, also run on
       the netlist from X (see Netlist tests)
   * - ``frer_history_shrink``
     - a vector stream with ``HISTORY`` 28 passes 40 numbers over two paths,
       then is written into generate mode with ``HISTORY`` 8, back to 28,
       and into off mode with 0, with a read after each write, so that
       ``RB5`` shows only the history bits below ``HISTORY`` of the kept
       recovery state
   * - ``frer_overrun_full_load``
     - every channel requests in every cycle that its ready is high, on one
       generate stream each, with ``TICK_CYCLES`` 4,096 for eight ticks. A
       sweep then waits a round of nine sources at each visit, at least
       4,608 cycles at 256 streams, so ``STATUS.OVERRUN`` and
       ``IRQ_STATUS.OVERRUN`` must be set, no assertion may fail, and every
       request must be answered as the model gives

``tb_frer_recover`` runs the recovery datapath alone against the same model
on random and directed operation sequences, at 8 and at 2 ports.
``tb_frer_regs`` runs the registers and the sweep against a cycle-by-cycle
model of their own.

``make model`` checks the two Murphi models of ``model/`` (see
``model/README.rst``). It runs outside CI, because it needs the rumur package
and several minutes. The FRER rows of the mutant table are M33 to M59 and
M62 to M64.

FRER functional coverage
~~~~~~~~~~~~~~~~~~~~~~~~

The FRER testbench holds the covergroups of ``dv/frer/tb_frer_coverage.svh``.
They are sampled from the reference model and from what the ports give: every
answer once it matches the model, every sweep visit of a recover stream as
the model applies it, every command in the cycle it takes effect, and every
refusal whose code ``APB_ERR`` gave as expected. They run in the simulator
as well as in Verilator.

.. list-table::
   :header-rows: 1
   :widths: 20 35 45

   * - Covergroup
     - Sampled
     - Bins
   * - ``cg_frer_answer``
     - every answer
     - mode, algorithm, reason and their cross, whose bins
       ``recover_x_vector_x_tagless_pass`` to ``recover_x_match_x_tagless_drop``
       hold the frames without an R-TAG
   * - ``cg_frer_history``
     - every tagged frame that vector recovery decides with ``TAKE_ANY``
       clear
     - history of 2, 3 to 31 and 32, ``delta`` inside the window, at
       ``H-1``, at ``H``, at ``-(H-1)`` and at ``-H``, the reason (passed,
       duplicate, rogue), and history crossed with each
   * - ``cg_frer_wrap``
     - every frame whose number crosses from 65,535 to 0
     - a generated 65,535, a vector frame ahead and one behind across the
       wrap, and a match frame ahead across it
   * - ``cg_frer_timeout``
     - every visit of a recover stream
     - ``TAKE_ANY`` set, a countdown, a timeout reset, crossed with the
       algorithm
   * - ``cg_frer_latent``
     - every visit of a recover stream with ``LATENT_EN`` set
     - latent test passed, test failed, latent error reset
   * - ``cg_frer_command``
     - every command
     - opcode, and whether accepted frames wait for their answer on its own
       stream, only on other streams or on none, and their cross
   * - ``cg_frer_refusal``
     - every refused access
     - ``BUSY``, ``OPCODE``, ``RANGE`` of ``CMD`` and of ``TICK_CYCLES``,
       ``STRB``, and ``ADDR`` of a read and of a write

``BENCHES=frer make coverage`` on commit 7b01c5a gave 108 of 137 bins. It
runs ``frer_random`` on seed 1 only.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Bins hit
   * - ``cg_frer_answer``
     - 25 of 54 (mode 3 of 3, algorithm 2 of 2, reason 7 of 7, cross 13 of
       42)
   * - ``cg_frer_history``
     - 35 of 35
   * - ``cg_frer_wrap``
     - 4 of 4
   * - ``cg_frer_timeout``
     - 11 of 11
   * - ``cg_frer_latent``
     - 3 of 3
   * - ``cg_frer_command``
     - 23 of 23
   * - ``cg_frer_refusal``
     - 7 of 7

``frer_history_edges`` reaches the four edge bins at history 32, which no
other test reached, and the extended ``frer_cmd_midtraffic`` reaches reset
generation beside the traffic of other streams, which only ``frer_random``
on seeds 2 and 3 reached before. The 29 empty bins are all cross bins of
``cg_frer_answer``, named mode, then algorithm, then reason, and none can
be reached.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Empty bins
     - Reason
   * - the 12 bins ``off_x_vector_x_*`` and ``off_x_match_x_*`` of every
       reason but ``off``
     - A stream in off mode answers every frame with ``RSN_OFF``.
   * - the 12 bins ``generate_mode_x_vector_x_*`` and
       ``generate_mode_x_match_x_*`` of every reason but ``generated``
     - A stream in generate mode answers every frame, with an R-TAG or
       without, with ``RSN_GENERATED``.
   * - ``recover_x_vector_x_off``, ``recover_x_vector_x_generated``,
       ``recover_x_match_x_off``, ``recover_x_match_x_generated``
     - These reasons belong to the other two modes.
   * - ``recover_x_match_x_rogue``
     - Match recovery drops only duplicates and counts no rogue frame.

At 2 ports and 16 streams, ``BENCHES=frer_small make coverage`` gave 97 of
137 bins. Beside the 29 bins above, 11 bins stay empty there because the
smoke set leaves out the full-size tests that reach them:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Empty bins at 2 ports
     - Reached at full size by
   * - ``off_x_match_x_off``, ``recover_x_vector_x_tagless_pass``,
       ``recover_x_match_x_tagless_drop``
     - ``frer_tagless_unconfigured``
   * - ``clear_cnt_x_other_stream``, ``reset_gen_x_other_stream``,
       ``clear_cnt_x_same_stream``, ``reset_gen_x_same_stream``,
       ``reset_rcvy_x_same_stream``, ``write_cfg_x_same_stream``
     - ``frer_cmd_midtraffic``
   * - ``cg_frer_refusal.cp_kind.busy``
     - ``frer_cmd_midtraffic`` and ``frer_reset_midtraffic``
   * - ``cg_frer_wrap.cp_kind.generate_wrap``
     - ``frer_generate_split``

gPTP core
---------

The gPTP core has its own top-level testbench, ``dv/ptp/tb_ptp_top.sv``, and
one reference model, ``dv/ptp/sag_ptp_ref_pkg.sv``, both written from the
gPTP part of the interface specification and the port list of
``sag_ptp_top`` alone. The model holds the clock cycle by cycle (increment,
limit, sets, steps, step count, validity and the pulse per second), one
time-stamp unit per source with its capture list, waiting report, quiet
windows and miss counters, and the servo with its Sync table, offset, step
decision, PI loop, lock and holdover timer.

The testbench drives the core from these models:

.. list-table::
   :header-rows: 1

   * - Model
     - What it does
   * - MAC model, one per source (``tb_ptp_mac.sv``)
     - Runs its own 125 MHz clock at an offset of up to ±100 ppm and a phase
       drawn from the seed. It sends SFD pulses at line rate (672 ns) or
       slower and presents the report of every frame in frame order, from
       480 ns before to 2 µs after the SFD (later, or not at all, where a
       test fills a capture list), with gPTP event messages among errored
       and non-PTP frames. It resets its own domain on request, at a
       given event count.
   * - Synchronizer model (``dv/ptp/sag_sync.sv``)
     - Stands in for ``rtl/sag_sync.sv`` in the file list, the way
       ``dv/ram_models`` stand in for the RAM macros. Every input bit change
       reaches the first flop after a skew of up to 1,700 ps, drawn per bit
       when several bits change at once. The draw is a hash of the change
       time, so the testbench repeats it and knows the capture cycle exactly.
   * - Grandmaster (``tb_ptp_grandmaster.sv``)
     - Keeps master time with a rate offset and jumps. The Follow_Up words of
       each Sync (origin, correction with its fraction, link delay) are formed
       from the master time at the Sync's SFD.
   * - Software
     - Accesses the registers through the project's APB master, writes each
       Sync's sample after a lag of 0.5 to 2.5 Sync intervals, and reads the
       records.

The monitors compare, in every cycle, ``o_ptp_sec``, ``o_ptp_ns``,
``o_ptp_valid``, ``o_pps``, every report ready and ``o_irq`` with the model,
and every APB answer (``o_pslverr``, the refusal code and the read data) with
the model's registers. Every servo result is applied to the model's clock, so
each adjustment and step shows in the time output, and the tests also read
``ADJUST_IN_FORCE``, ``LAST_OFFSET`` and ``SERVO_DROPS`` after each sample.
Every record read must be the next one of its source in the model, and a read
that finds the FIFO empty while a record is more than 32 cycles past the later
of its report and capture fails the test. Independently of the model, each
record's time must lie 0 to 16 ns after the local time at its own frame's SFD
(before compensation, and unless a set or step came between the two), so a
time paired with another frame is caught even where the model agrees. A test ends at its fifth mismatch, and a cycle
watchdog ends every test.

``dv/ptp_small`` runs the same testbench at 2 ports, a FIFO of 16 and 2 Sync
slots, with a smoke set of seven tests. Closed-loop tests use Syncs every
31.25 µs and the reset gains, and park the MAC clocks of the unused sources.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``ptp_clock_exact``
     - the time in every cycle across second wraps and the 2^48 s wrap, at
       adjustments of 0, ±500 ppm and beyond the limit, and at other nominal
       increments, with ``CLAMP`` and ``ADJUST_IN_FORCE``
   * - ``ptp_set_step``
     - sets and steps forward and back across second boundaries, at
       2^47 - 1 s, a command at S + 9 refused and at S + 10 taken, a software
       step that reaches the clock with a servo step, and captures and the
       pulse per second around them
   * - ``ptp_timestamps_all_ports``
     - every source at line rate with minimum frames, every record, the
       timestamp error within one core cycle, and the record entry latency
       measured from ``STATUS.REC_COUNT``
   * - ``ptp_report_timing``
     - the report delay swept from 480 ns before to 2 µs after the SFD on all
       sources, the entry latency at both ends, and no record lost from 470 ns
       before the SFD on (review finding G4)
   * - ``ptp_capture_list_full``
     - reports up to 5.2 µs late or missing on both sources of the first and
       last port, in bursts of four captures waiting, then one, four and six
       more on the full list, with reports arriving while it is full and six
       unreported frames ahead, each capture on the full list dropping the
       oldest as a capture without report and the report of a dropped frame
       counted without capture. Then the report of the oldest and of the
       newest of five frames swept in thirds of a cycle from 8 cycles before
       to 8 after the fifth capture, which finds the list full, with at
       least one point on every source in that capture's own cycle. The
       oldest pairs only before that cycle, and the newest pairs in every
       cycle.
   * - ``ptp_fifo_full``
     - ``OVERFLOW_COUNT`` against the records made, the interrupt bits, a
       Sync that the full FIFO drops still found by a sample, reads while
       full, and no record corrupted
   * - ``ptp_mac_reset_alone``
     - each MAC domain reset alone at counts 1, 5 and 15 with reports in
       flight and full skew, and a core reset at MAC count 9 (G1)
   * - ``ptp_servo_open_loop``
     - drawn offsets across second boundaries, corrections and gains, each
       step and adjustment bit exact, saturation of the limit, missing and
       stale samples
   * - ``ptp_servo_lock``
     - master 100 ppm off and 500 ns away: lock within 32 samples, then the
       offset against the grandmaster within ±20 ns, and the first adjustment
       negative with the local clock 100 ns ahead (G3)
   * - ``ptp_servo_jump``
     - a 50 µs master jump with Follow_Up lags of 0.5, 1.3 and 2.5 intervals:
       exactly one step and lock within 32 samples (G2)
   * - ``ptp_holdover``
     - samples stopped for twice the holdover limit, then resumed 200 ns
       away: the time valid after one sample and lock within 32 (G5)
   * - ``ptp_servo_mode``
     - software frequency writes, servo on and off without a frequency jump,
       ``ADJUST`` refused while on, the step of the first sample, and a
       sample abandoned by servo off
   * - ``ptp_register_ranges``
     - every refusal code at and beyond each limit, the order of the checks,
       and the busy windows of ``CLOCK_CMD``, ``NOMINAL_NS`` and
       ``SAMPLE_SEQ``
   * - ``ptp_reset_midtraffic``
     - a core reset in mid-traffic with a write in the first cycle after it,
       and each MAC domain reset with an SFD in the first MAC cycle after it
   * - ``ptp_random``
     - traffic, steps, adjustments, MAC resets, ``COMP`` and ``PPS_WIDTH``
       writes drawn from the seed, every draw printed, on seeds 1 to 3

You run the tests with ``make test ONLY=ptp``. On the RTL on main every test
passes at both sizes. The longest, ``ptp_servo_jump``, runs for 12 s. The testbench also builds and runs in Verilator, which
``make coverage`` uses.

.. list-table:: Figures measured by ``make test ONLY=ptp`` on seed 1
   :header-rows: 1

   * - Figure
     - Budget
     - Measured
     - Test
   * - timestamp error after ``COMP`` (6 ns), skew up to 200 ps
     - ±1 core cycle (±1.875 ns)
     - -1.201 to 1.645 ns over 488 records
     - ``ptp_timestamps_all_ports``
   * - record entry after the later of report and capture, every source at
       line rate
     - 32 cycles
     - 5 cycles (16 cycles with reports 2 µs after the SFD)
     - ``ptp_timestamps_all_ports``, ``ptp_report_timing``
   * - lock, master 100 ppm off and 500 ns away
     - 32 samples
     - 9 samples
     - ``ptp_servo_lock``
   * - offset against the grandmaster over 16 samples after lock
     - ±20 ns
     - within 0.93 ns
     - ``ptp_servo_lock``
   * - lock after a 50 µs jump at Follow_Up lags of 0.5, 1.3 and 2.5
       intervals
     - 32 samples, one step
     - 9, 11 and 12 samples, one step each
     - ``ptp_servo_jump``
   * - lock after holdover past its limit and a 200 ns offset
     - valid after one sample, lock within 32
     - valid after one sample, lock after 9
     - ``ptp_holdover``

The entry latency is read from ``STATUS.REC_COUNT`` every other cycle while no
record is popped, holding the k-th record into the FIFO against the k-th
record that the model made, because the order between sources is the
arbiter's.

The servo also has a unit testbench, ``dv/unit/ptp_servo/tb_ptp_servo.sv``.
It drives ``sag_ptp_servo`` as the registers, the record store and the clock
would. The model's clock stands in for the real one and takes the expected
steps, adjustments and invalidations, so the step count, limit, adjustment in
force and time valid follow them. Every output is compared in every cycle
with the model's servo: the step or adjustment of each result cycle X + 40,
``o_invalidate``, ``o_busy``, ``o_locked``, ``o_holdover``, the drop counters,
``o_last_offset`` and every event pulse. Two instances, at 4 and 2 Sync
slots, take the same inputs, and a test with the suffix ``_slots2`` checks the
smaller one. The sample and record inputs carry random bits outside their
valid cycles, and gains and thresholds change while samples run. Busy after a
sample abandoned by servo off and the sign of a step of zero are not specified
and not checked.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``servo_offsets``
     - 160 samples with drawn origins, corrections, delays and Sync times, at
       the range limits and across second and 2^48 s boundaries, with the step
       threshold met exactly and missed by 2^-16 ns
   * - ``servo_saturation``
     - gains at shifts 0 and 47, offsets 2^-16 ns below the step threshold,
       the integral and the adjustment at ±L, and limits of 0, 2,147,484 and
       34,359,743 changed during samples
   * - ``servo_table``, ``servo_table_slots2``
     - replacement of the oldest slot, overwrite of a sequenceId, records of
       another port, direction, messageType or domain, ``SLAVE`` writes,
       stale and missing Syncs, and records taken in the start cycle, the
       cycle before and the cycle of a ``SLAVE`` write
   * - ``servo_lock_holdover``
     - lock after ``LOCK_COUNT`` samples, lost by a large sample, a step and
       holdover, holdover and the invalid pulse at their exact cycles, the
       step after the time went invalid, a timeout or limit reached in the
       cycle before a result, a timeout written below the elapsed time, and
       the timer stopped while the servo is off
   * - ``servo_enable``
     - the integral loaded from the adjustment in force, the first sample's
       step, servo off in the result cycle (applied) and a cycle earlier
       (abandoned), and servo off while locked and in holdover
   * - ``servo_drop_saturation``
     - 65,540 missing and 65,540 stale samples, with both counters held at
       65,535
   * - ``servo_random``
     - 400 drawn operations of every kind, core resets included, every draw
       printed, on seeds 1 to 3 and seed 1 of ``servo_random_slots2``

You run them with ``make test ONLY=tb_ptp_servo``. The longest,
``servo_drop_saturation``, runs for 7 s. Every test passes on the RTL on main,
which shows the lock, holdover, drop counts and last offset from X + 41, and the
top-level gPTP tests pass with the same model. The testbench also builds and
runs in Verilator with coverage.
