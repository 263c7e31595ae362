Known issues
============

This list holds every failing test kept in the suite, every missed target,
every feature that is not built yet and every weakness found by a test, a
proof or by reading the design. Each has one line and its reason.

Failing tests
-------------

No test listed in the suite fails. A test marked ``known`` in a
``tests.txt`` file would be listed here.

Not built yet
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - The 50-seed regression
     - ``make regress SEEDS=50`` takes about seven hours at two jobs on the
       development machine. It was stopped after 42 distinct runs (seed 1 of
       all 20 tests and seed 2 of 19, all passed), so no figure for 50 seeds
       is claimed.
   * - Top-level testbench at the reduced size (2 ports, 16 streams)
     - The reduced build is linted and four units are proved at that size,
       and the validator's unit testbench runs at 2 and 5 ports, but the
       top-level tests run at full size only, so ``F_PORT_RANGE`` is checked
       at unit level only.

Missed or unmeasured targets
----------------------------

None is listed. The commit time targets are measured on the lists of the
performance tests, and the formulas of the specification bound them for every
list.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Weakness
     - Reason
   * - A switch taken when a lookup starts
     - After a rise of ``i_ptp_valid``, a write of ``BASE_NS`` or a second
       step before the lookup of the first, a decided switch whose boundary
       has passed takes place when the lookup starts, so filter requests
       accepted in the cycles before it still take the old schedule.
   * - A backward step or a time restart while a switch is decided
     - Found by reading the specification (review row W1), not yet run: a
       step whose new position lies in the first half of the hypercycle takes
       a decided switch at once, so a large backward step, or a backward step
       of 10 us with ``SWITCH_MARGIN`` near 4 ms, switches the lists away
       from a boundary.
   * - A switch taken within 2,048 ns before the boundary
     - Review row W2, not yet run: after a second step, a ``BASE_NS`` write
       or a rise of ``i_ptp_valid`` whose lookup finds a position within
       2,048 ns of the end of the hypercycle, a decided switch is taken when
       the lookup starts, up to 8 slots early.
   * - ``BASE_NS`` written while a switch is decided
     - Review row W3, not yet run: the lookup it starts can take the switch
       at once, on no boundary.
   * - ``HOLD_ADVANCE`` above ``SWITCH_MARGIN``
     - Review row W4, not yet run: the commit is accepted, and hold for a new
       window at slot 0 can rise late at the first switch to that list.
   * - A forward step over the whole decision stretch
     - Review row W5, not yet run: the switch waits a hypercycle and counts
       as late.
   * - Hold lead from a large ``SWITCH_MARGIN``
     - Before a switch the new list's lead is raised from its first hold
       request after the decision threshold, so with a margin of several
       milliseconds preemptable traffic can be held back for that long.
   * - Frames passed before a switch with a window after the boundary
     - A frame accepted before the boundary of a full-commit switch is
       answered from the old schedule, so its eligibility slot after the
       boundary belongs to the old placement. Where the new schedule gives
       that slot to another stream of the same class, the two frames meet in
       one window and one of them can miss it. The specification states the
       behaviour (ingress filter section); no port carries the schedule of a
       response to the queue manager.
   * - Time until close looks ahead three entries
     - It is exact for every list that the compiler produces, but not for a
       list in which one gate group stays open over three or more entries.
   * - Duplicate detection keys on the hypercycle within the second
     - Two frames of one instance exactly one second apart, with every frame
       between them lost, count as duplicates.
   * - Change times within one hypercycle of 2^48 s
     - The boundary after such a change time wraps to zero and the switch
       counts as late at once.
   * - The first incremental commit after a full commit copies the records
       of every placed stream
     - The align step copies only the streams whose records were written
       since the last align, and after a full commit that is every placed
       stream. ``tb_top.perf_incr_worst_add`` takes 5,475 cycles of the
       8,000-cycle target, about 4,080 of them in the align.
   * - The commit time lists stop short of the formula bound
     - The longest list that first fit allows takes 121,517 cycles in
       ``tb_top.perf_full_worst_scan``, while the formulas bound a full
       commit at 204,724 cycles, because no list can make every instance read
       its whole range.
   * - ``OVERRUN_COUNT`` resolves a frame's end only to one cycle
     - The counter works from the MAC merge busy level, so an express frame
       that ends inside the cycle holding its close, before the close, still
       counts as an overrun. The specification states it.
   * - Continuous integration time
     - ``.ci/run`` took 46 minutes on eight cores, past the half hour it aims
       at, mostly in the unoptimized coverage build of the top-level tests.
   * - Testbench lint
     - The testbench is linted by slang, but not clean under Verilator
       ``-Wall`` (width and blocking-assignment warnings in test code).
   * - Mutants run on one seed
     - Each mutant row ran with seed 1 only.
