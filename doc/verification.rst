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
these models behind its ports:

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
       best-effort queues on demand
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
decision and the boundary, hold must be set wherever the old list or the last
two entries of the new list hold, and a hold that rises earlier is only
counted. ``tb_top.switch_new_tail_hold`` requires hold wherever any entry of
the new list holds. The wire monitor checks that every scheduled frame starts
inside its own window and that no preemptable fragment is on the wire when an
express window opens.

The filter monitor checks every response against the model's active filter
table and placement records. A request accepted before the switch cycle whose
response comes in or after it may take the old or the new schedule, but its
pass decision and its eligibility slots must come from the same one, and no
such request may take the old schedule after an earlier one took the new.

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
   * - Valid dropout shorter and longer than holdover, a switch decided and
       taken in holdover
     - ``tb_top.dropout_short``, ``tb_top.dropout_long``,
       ``tb_top.switch_decide_holdover``, ``tb_gate_unit.holdover_switch``
   * - New list hold lead over several entries before a switch, with runs
       close together at its end
     - ``tb_top.switch_new_tail_hold``, ``tb_gate_unit.tail_hold``,
       ``tb_gate_unit.tail_hold_long``, ``tb_gate_unit.wrap_lead``
   * - Filter requests in every cycle around a switch that moves their gates
       and windows
     - ``tb_top.switch_filter_inflight``
   * - Babbling port with full preemptable queues
     - ``tb_top.target_babble_flood``
   * - Filter requests in every slot from 32 cycles before to 32 cycles
       after a switch that moves every window, answered from one schedule
     - ``tb_filter.switch``
   * - Every filter drop reason, blocking, counters
     - ``tb_top.filter_reasons``, ``tb_top.block_unblock``,
       ``tb_top.counter_readback``, ``tb_filter.reasons``
   * - Reset in mid-traffic and mid-commit, access in the first cycle after
       reset
     - ``tb_top.reset_mid_traffic``, ``tb_top.reset_mid_commit``,
       ``tb_top.reset_first_access``, ``tb_filter.reset_mid``
   * - Sprayer and random lists
     - ``tb_top.commit_sprayer``, ``tb_top.commit_random``

The findings of the design review and their tests are in the design review
table.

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

Proofs and planted faults
-------------------------

``make formal`` proves properties of the filter arbiter, the ingress filter,
the commit sequencer and the banks at 2 ports and 16 streams. Their methods
and depths are in ``formal/README.rst``. ``make mutants`` applies each row of
``dv/mutants/mutants.tsv`` to a copy of the design and runs the row's test.
These are deliberate test bugs, never applied to the product. The table and
its results are in ``dv/mutants/README.rst``.

Coverage
--------

``make coverage`` builds every testbench in Verilator with line and branch
coverage, runs the listed tests and reports the figures of the RTL files
against the 90 % target. No RTL line or branch is excluded. The build is
unoptimized, because the compiler takes too long on the optimized C++, so
the eight longest top-level tests are left out by default, as listed with the
reason in ``dv/tests/coverage_skip.txt``. They still run in ``make test``,
and ``make coverage FULL=1`` runs them too. The data of a full run gave 98.0 %
of lines and 97.8 % of branches, with and without those eight tests.
