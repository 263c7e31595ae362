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
       development machine. It was stopped after 42 distinct runs on the RTL of release 1.0
       (seed 1 of all 20 tests and seed 2 of 19, all passed) and was not run
       on the present RTL, so no figure for 50 seeds is claimed.
   * - Top-level tests at the reduced size (2 ports, 16 streams)
     - Seven smoke tests run at that size in ``make test``. The other
       top-level tests name ports 2 to 7 or streams above 15 and run at full
       size only, and the coverage run leaves the reduced-size bench out.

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
   * - A switch whose boundary falls in a lookup
     - The lookup of the resynchronization starts again on the new lists, so
       the gates and hold keep their state for up to 64 more cycles.
   * - A forward step in the first cycles of a hypercycle
     - A step whose last cycle ahead lies within 16 cycles of the start
       of a hypercycle does not carry a commit over its decision point,
       because the start of the hypercycle is still being updated, so such a
       switch waits a hypercycle and counts as late.
   * - Frames accepted before the decision with a window after the boundary
     - The filter answers a frame from the new schedule only from the
       decision on. A frame accepted earlier keeps its old slots, which can
       lie after the boundary when the stream's bound plus ``ARRIVAL_EARLY``
       exceeds ``SWITCH_MARGIN``. The specification tells you to keep below
       that, and nothing checks it.
   * - An old run that wraps the boundary, at a switch that gives the slots
       after it to another stream of the same class
     - Found by reading, not run. A frame that starts in the old run before
       the boundary passes the length check against the boundary plus the time
       that entry 0 of the new list keeps its class open, so it can run into a
       window of another stream of that class, whose frame then misses it.
   * - Filter table copy and request rate in the decided stretch
     - The filter keeps its own copy of the last compiled filter table (one
       256 x 64 RAM), because the banks have no read port of the shadow table
       for it. It takes at most one request every four cycles while a switch
       is decided.
   * - ``SWITCHED`` counter width
     - The per-stream count of ``SWITCHED`` drops has 11 bits, in the spare
       bits of the state word, and wraps after 2,047.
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
     - ``.ci/run`` took 34 minutes on eight cores with 192 CPU-minutes, past
       the half hour it aims at, while a layout run shared the machine for
       its first 20 minutes. Six tests have left the coverage run since, about
       34 CPU-minutes. A run on two cores was not measured, and from the
       CPU-minutes it would take about 80 minutes.
   * - Testbench lint
     - The testbench is linted by slang, but not clean under Verilator
       ``-Wall`` (width and blocking-assignment warnings in test code).
   * - Mutants run on one seed
     - Each mutant row ran with seed 1 only.

FRER unit
---------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Coverage, proofs and layout of ``sag_frer_top``
     - Not built yet. ``make coverage`` runs the FRER testbenches and counts
       their RTL lines, but no FRER figure is held against the target, no
       FRER property is proved in ``make formal``, and ``make pnr`` lays out
       ``sag_top`` only.
   * - Four of the 30 FRER mutant rows waived
     - M38, M39, M60 and M61 are proved equivalent to the design by
       ``dv/mutants/equiv``, so no test can catch them, and the waivers pass
       the limit of two for the draw. Each is redundant logic (a zero padding
       cut on assignment, a read default that a refusal replaces, and a mask
       of all ones at 8 ports).
   * - The sweep's no-overrun assertion assumes the ports' rate
     - The assertion in ``sag_frer_sweep`` holds while no channel brings more
       than one request per 358 cycles. A testbench that sends faster with
       ticks running can fire it although no request is lost, so the tests
       that do so keep the traffic away from the sweeps.
   * - Timing margin of the FRER top
     - Synthesis at the slow corner meets 533 MHz by its layout estimate with
       12 ps to spare, while its ideal-clock report, which leaves out the
       buffering of layout, shows -21.7 ps on the 32-bit latent difference
       of the datapath (``make synth``). No layout of the FRER top was run.
   * - Read-back delay line in the datapath
     - The datapath carries the words it read through six stages for the
       read command, about 3,300 of the 7,458 registers, although the words it
       writes back for a read command are the same.
   * - No register gives ``PORTS`` or ``STREAMS``
     - Software must know the size to choose legal ``PATHS`` values and
       handles.
