Known issues
============

This list holds every failing test kept in the suite, every missed target,
every feature that is not built yet and every weakness found by a test, a
proof or by reading the design. Each has one line and its reason.

Failing tests
-------------

Each test below is marked ``known`` in its ``tests.txt`` file.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - ``tb_top.switch_old_wrap_flood``
     - Its express frames of class 7 on port 1 belong to no stream and are
       sent in the old run of stream 1, so the wire monitor fails the test,
       although the block keeps every rule. The filter drops such frames
       (``UNMATCHED``), so they cannot reach a queue in the switch.

Not built yet
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - The 50-seed regression
     - ``make regress SEEDS=50`` on the 36 tests of its list needs about 5.7
       hours at six jobs on the development machine. On the RTL of commit
       76b1deb it was stopped after seeds 1 to 15 (542 runs), with two
       failures that are fixed (see the verification guide), and the
       seeds after 15 were not run on the RTL on main. Release 1.0 had
       stopped after 42 runs, so this is the second attempt, and no figure
       for 50 seeds is claimed.
   * - Top-level tests at the reduced size (2 ports, 16 streams)
     - Seven smoke tests run at that size in ``make test``. The other
       top-level tests name ports 2 to 7 or streams above 15 and run at full
       size only, and the coverage run leaves the reduced-size bench out.
   * - The 802.3br MAC merge sublayer
     - The third companion block of the requirements has no RTL yet. The
       tests of ``sag_top`` use the testbench's model of it behind its
       digital interface.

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
   * - A step soon after the time passes a boundary without a switch
     - Where a rise of ``i_ptp_valid``, or a step that carries nothing, takes
       the time past the boundary of a pending commit, the boundary follows
       the recomputed start of the hypercycle and is used 5 cycles later. A
       forward step presented within 17 input cycles after that may not
       carry the commit. One that is not carried waits a hypercycle and
       counts as late, and a decision in the window of the moved boundary
       can come up to 4 cycles after its first cycle. The specification
       states both. ``tb_gate_unit.step_after_rise`` checks the 17 cycles
       after a rise of ``i_ptp_valid``.
   * - An acceptance near a boundary or in a resynchronization
     - The boundary of a commit is found from the time of the output cycle
       after its acceptance, except where that time is not valid, the outputs
       are resynchronizing or the cycle lies within 256 ns of a boundary.
       There it is found from the cycles that follow, so a backward step
       within 16 input cycles after the acceptance can leave the boundary a
       hypercycle or more early. The 16 cycles follow from runs of the
       previous logic, which took every boundary this way, and were not
       measured on the present one.
   * - Frames accepted before the decision with a window after the boundary
     - The filter answers a frame from the new schedule only from the
       decision on. A frame accepted earlier keeps its old slots, which can
       lie after the boundary when the stream's bound plus ``ARRIVAL_EARLY``
       exceeds ``SWITCH_MARGIN``. The specification tells you to keep below
       that, and nothing checks it.
   * - A backward step in the cycle after a boundary cycle
     - A decided switch whose boundary cycle is followed by a step back
       before the boundary now waits until the time reaches the boundary
       again, as the specification asks. This was seen in one run of
       ``tb_top.switch_step_backward_boundary`` on seed 14 before its draw
       range left that case out.
       ``tb_top.switch_step_back_after_boundary_cycle`` now covers it and
       passes on seeds 1 to 4 (``make regress``) on the RTL of commits
       26bf610 and 59e498f.
   * - Classes that a port does not schedule, at a switch that schedules one
       of them
     - They share one time until close, so all of them stop at the boundary
       when the new list schedules one of them, and at the first switch after
       reset. An express frame of a class that neither list schedules then
       waits for the boundary even where entry 0 of the new list is free.
   * - A window that goes on across a switch
     - Found by reading, not run. Where the old list's last window and the
       new list's first window belong to the same stream, the extension is
       the whole of entry 0 of the new list. If that entry also holds an
       abutting window of another stream of the same class, a frame at the
       head of the class queue that started late can reach into it. As
       inside a hypercycle, this relies on the queue manager discarding a
       frame not started within ``START_GUARD``.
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
   * - Continuous integration time on two cores
     - Not met after three attempts. The third compiled the top-level
       coverage build at -O2 (its coverage runs took 41 CPU-minutes against
       about 86 at -O0) while the gPTP core, the FRER proofs and the mutant
       baselines were added. On a clean clone of commit 05cc259 the run
       passed in 28 minutes 43 seconds on eight cores with 198 CPU-minutes
       (coverage 105, test 79, mutants 8, formal 5), so it needs at least 99
       minutes on two cores and more than the 100 it aims at once idle cores
       are counted. No two-core run finished: one pinned to two CPUs on
       commit a9cdede was stopped after 32 minutes beside an eight-core run.
       The earlier attempts (commits 363c225 and 9525c82) were stopped after
       80 and 76 minutes. Coverage and the top-level tests, which run every
       test twice between them, must cost less.
   * - Remainder allowance with a saturated time until close
     - The check compares the frame's wire time plus ``HOLD_ADVANCE`` with
       the time until close, which saturates at 65,535 ns. With
       ``HOLD_ADVANCE`` above about 53 us, a 1,522-byte express frame behind
       a preemptable frame therefore waits for that frame to end even where
       the time until close is unbounded. This was seen in a run of a test
       added to a copy of the transmission selection unit bench, which is
       not in the suite.
   * - ``HOLD_ADVANCE`` below the MAC merge sublayer's remainder
     - The specification accepts 64 ns or more, but a preemptable frame can
       only be held once its non-preemptable remainder has gone out (about
       1,080 ns at 1 Gb/s in the testbench's MAC merge model), so a smaller
       value lets a fragment reach into an express window. The length check
       of an express frame behind a preemptable frame adds the same value,
       and a scheduled class under a late hold waits for it, so both fall
       short as well. The seeded tests draw it from 1,280 ns.
   * - Reach of the random tests
     - ``tb_top.traffic_random`` sends one frame per instance of each placed
       stream in stretches under 1 ms, 4 to 71 scheduled starts per seed. In
       20 seeds a ``SWITCHED`` drop never occurred and its branch for a
       rejected commit was never taken. The regression checks that a test
       drew a value on each seed, not that the value changed its stimulus.
   * - ``overrun_hold_advance`` is not seeded
     - Its check that at least one overrun happens holds for its written
       phases only (2 overruns in 32 windows), so drawn phases could fail it
       without a design fault.
   * - Testbench lint
     - The testbench is linted by slang, but not clean under Verilator
       ``-Wall`` (width and blocking-assignment warnings in test code).
   * - The wire monitor sizes a window by the frame
     - The monitor's check of a scheduled start takes the window length
       from the bytes of the frame that was sent, not from its stream's
       descriptor, so a frame shorter than its stream's size can fail a
       start that its window allows. The late-hold tests send full-size
       frames.
   * - Fragments at a window opening after a resynchronization
     - The monitor fails a preemptable fragment on the wire when a window
       opens, which the specification allows where the window opens less
       than ``HOLD_ADVANCE`` after a resynchronization ends. The late-hold
       tests excuse it within two cycles of such openings and check their
       frames' wire times themselves.
   * - Two steps 35 or more cycles apart
     - The specification does not say how a step inside a resynchronization
       moves the end of that resynchronization. With two steps 37 to 44
       input cycles apart, the monitor's allowance for an invalid slot and
       for kept outputs did not follow the block, so
       ``tb_top.switch_step_random`` draws gaps of at most 30 cycles.
   * - Mutants run on one seed
     - Each mutant row ran with seed 1 only.
   * - Ideal-clock report of ``sag_top``
     - ``paths.txt`` of ``make synth`` gives -223.9 ps in the cycle
       timer's hypercycle start, through nets of fanout 63 and 67 that
       synthesis leaves to layout to buffer and that the report times
       unbuffered. The layout estimate of synthesis meets with 0 ps to
       spare, and ``make pnr`` meets setup with 116.6 ps to spare at WC.

FRER unit
---------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Empty covergroup bins of the FRER testbench
     - 29 of 137 bins stay empty, all in the cross of mode, algorithm and
       answer reason, because no stream can give those answers (an off
       stream answers only ``RSN_OFF``, a generating one only
       ``RSN_GENERATED``). The verification guide lists each.
   * - Limits of the FRER proofs
     - ``make formal`` proves the interlock, the answer order, the wait bound
       and the sweep at 2 ports and 16 streams only. The answer latency and
       the sweep's end are bounded by combining two proofs, not by one
       property, and at legal ``TICK_CYCLES`` no overrun is reached. The
       wrapper reads four internal registers of the arbiter and the sweep by
       name.
   * - Ideal-clock margin of the FRER top depends on the build
     - Synthesis trades spare time for area, so the worst slack of its
       ideal-clock report (``paths.txt`` of ``make synth``) moves between
       builds of nearly the same RTL. The build on main ends with -42.5 ps on
       the sign of the latent difference, where an earlier build of nearly
       the same RTL ended with +21.0 ps. The layout of
       ``make pnr TOP=sag_frer_top`` meets setup with 141.4 ps to spare at
       WC.

gPTP core
---------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Item
     - Reason
   * - Coverage, proofs and layout of ``sag_ptp_top``
     - Not built yet. ``make coverage`` builds and runs the gPTP benches, but
       no gPTP figure is held against the target, no property of the core is
       proved, and ``make pnr`` does not take the core (its macro
       ``fakeram7_64x256`` is not in the layout's macro list).
   * - Ideal-clock report of ``sag_ptp_top``
     - ``paths.txt`` of ``make synth`` gives a worst slack of -112.9 ps at
       the 1,875 ps clock in the servo's integral gain multiplier and
       -35.6 ps in the clock's nanoseconds stage, while the layout estimate
       of synthesis meets with 15 ps to spare. No layout has timed the core.
   * - Mutant row M72 survives
     - Its change acts only when a backward step of 10^9 ns or more reaches
       the clock, which the registers refuse and the servo never forms, so no
       test at the core's ports can catch it. A proof on the registers and
       the clock together (abc pdr) was undecided after 12 minutes, so the
       row is not waived. It is listed in ``dv/mutants/known.txt``, and
       ``make mutants`` runs it and reports it as a known survivor without
       failing. The gPTP draw has 28 rows killed and one waived of 30, short
       of the requirement that every row is killed or proved.
   * - Timestamp error with a slow first synchronizer flop
     - The capture lies 3 to 5 cycles after the MAC edge, and the record holds
       whole nanoseconds, so the error after ``COMP`` stays within one cycle
       only while the delay into the first flop stays well below a cycle. The
       synthesis constraints hold each Gray count bit and reset flag between 0
       and 200 ps from its MAC flop's clock pin, the range of skew that the
       time-stamp tests model (the reset tests draw up to 1,700 ps), so the
       five bits of a source are at most 200 ps apart. Synthesis meets the
       bound with 42.0 ps to spare, but it does not time the lower limit of
       0 ps, which only the router takes. The core has no layout, so no layout
       constraint file carries the bound, and no placed wire has been timed
       against it. The bound leaves out clock latency, so a difference between
       the MAC clock's insertion delay at the count flops and the core clock's
       at the synchronizer adds to the timestamp unchecked.
   * - Errored frames
     - The specification leaves ``is_event`` of an errored frame to the
       parser. The testbench reports errored frames as frames that are not
       event messages.
   * - The testbench's file list names the RTL files
     - ``dv/ptp/files.f`` lists the files of ``rtl/sag_ptp.f`` but
       ``sag_sync.sv``, in whose place it takes the synchronizer model, so a
       file added to the RTL list must be added there too.
   * - Open in the specification: busy of an abandoned sample
     - Whether ``o_busy`` ends when servo off abandons a sample is not
       specified, so the servo testbench leaves it unchecked up to X + 40.
   * - Open in the specification: sign of a step of zero
     - The sign that a step of zero is sent with is not specified, so the
       servo testbench takes either.
