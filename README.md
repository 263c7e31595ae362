# Saguenay-TAS

Saguenay-TAS (`sag_top`) is a time-aware scheduling engine for an eight-port
1 Gb/s TSN switch, written in SystemVerilog for one 533 MHz clock. Software
loads up to 256 periodic stream descriptors over APB4 and commits the list.
The block validates and sorts the list, places every instance of every stream
by greedy first fit on an 8 ms hypercycle of 256 ns slots, compiles a gate
control list of up to 256 entries per port, and switches every port to the new
lists at one PTP cycle boundary. Per-port executors drive the gate states and
the MAC merge hold request from PTP time, transmission selection starts only
frames that fit their window, and an ingress filter polices stream frames
against the same schedule.

This is release 1.0. Every feature below is built and tested, and every
target of the requirements is met in the tests and the layout listed under
measured results. What is not met or not done is in
[doc/known_issues.rst](doc/known_issues.rst). Note that it includes faults
found by the last design review and not yet fixed, in which a decided switch
can be taken away from its boundary after a large backward time step, a
`BASE_NS` write or a second step in quick succession.

```
            APB4                    PTP time
              |                         |
   +----------v-----------+      +------v--------+
   | registers and stream |      | cycle timer   |
   | store, commit        |      +------+--------+
   | sequencer            |             |
   +--+-------------------+      +------v--------+     gate states, hold
      |  validator -> sorter     | switchover    |     +----------------> MAC merge
      |        |                 +------+--------+     |
      |  allocator (8 lanes)            |              |
      |        | occupancy       +------v--------+     |
      |  GCL compiler (8 lanes)  | port executor |-----+
      |        |                 |     x 8       |     | time until close
      |  shadow banks ---swap--> | active banks  |  +--v---------------+
      |  (lists, records,        +------+--------+  | transmission     |<-- queue heads
      |   filter table)                 |           | selection x 8    |--> pops
      |                          +------v--------+  +------------------+
      +------------------------> | ingress filter|<-- parser requests
                                 +---------------+--> pass/drop, eligibility slots
```

## Features

- 256 stream descriptors in a 256 x 128 RAM, written over APB4 with open and
  modified entry tracking, generation numbers and an Ethernet CRC-32 that the
  block recomputes.
- Validation with a fault code per check, the first fault's index and a
  sticky fault-class bitmap. A rejected commit never reaches the allocator.
- Merge sort by ID (duplicate check) and by criticality, period, slack and ID.
- First fit over eight 512 x 64 occupancy RAMs, 64 slots per cycle per port,
  with rollback of a stream that fails on any egress port, and incremental add
  and remove that move no placed window.
- Gate control lists of up to 256 64-bit entries per port with hold lead for
  the MAC merge sublayer, and overflow rejection that keeps the old lists.
- One-cycle switch of every list, the placement records and the filter table
  at a PTP cycle boundary, with a late flag.
- Gate edges in exactly the cycle that holds their scheduled time,
  resynchronization after time steps, holdover and a safe state.
- Length-aware transmission selection with express and preemptable classes,
  deciding from registered queue heads.
- Every output of `sag_top` driven by a flop.
- Ingress filtering with stream gates, size and port checks, one frame per
  instance, blocking after repeated violations, and per-stream counters.

The interface, registers and every rule that a test needs are in
[doc/interface.rst](doc/interface.rst). How the block is verified is in
[doc/verification.rst](doc/verification.rst), and the findings of the design
review with their tests are in [doc/design_review.rst](doc/design_review.rst).
The register header for software is [sw/sag_tas_regs.h](sw/sag_tas_regs.h).

## Layout

| Folder | Content |
|---|---|
| rtl/ | RTL, file list `sag.f`, package `sag_pkg.sv` |
| dv/ | testbench, reference model, unit testbenches, RAM macro models |
| doc/ | specification, verification guide, design review and known issues |
| formal/ | reduced-size proofs |
| syn/ | synthesis constraints, input-to-output path report |
| pnr/ | layout settings, constraints and report script |
| sw/ | register header |
| tools/ | everything that names the flow's tools (see tools/README.rst) |

## Running

The test command is `make test`. The continuous integration runs `.ci/run`,
which installs what the checks use and runs `make lint`, `make elab`,
`make formal`, `make mutants`, `make coverage` and `make test`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size and the reduced (2 ports, 16 streams) build, and the Verible format of every RTL file |
| `make elab` | synthesis elaboration, refusing latches, loops, undriven and multiply driven nets |
| `make test` | every unit and top-level test in the simulator, from a random initial register state |
| `make regress SEEDS=N` | the random and traffic tests of `dv/tests/regress.txt` on seeds 1 to N |
| `make coverage` | line and branch coverage in Verilator, and the bins of the testbench covergroups |
| `make formal` | reduced-size proofs (2 ports, 16 streams) |
| `make mutants` | every mutant of `dv/mutants/mutants.tsv` applied to a copy and run against its test |
| `make synth` | full-size synthesis at the slow corner |
| `make io-paths` | synthesis, then a timing report that must find no path from an input port to an output port and no output driven by logic |
| `make equiv` | proof that the full-size synthesized netlist equals the RTL, with the RAM macros compared at their pins |
| `make pnr` | synthesis, the netlist tests, placement and routing at the slow and fast corners, the layout report and the proof that the routed netlist equals the RTL |

`.ci/run` took 46 minutes on eight cores for the released RTL, past the half
hour that the continuous integration aims at, mostly in the unoptimized
coverage build. `make pnr` lays out the whole block at full size. It takes longer than the
continuous integration allows on two cores, so it runs outside it, as do
`make regress`, `make synth`, `make io-paths` and `make equiv`.

The tools and their versions are listed in [tools/README.rst](tools/README.rst).

## Measured results

Each figure names the make target and the test that measured it. Simulation
figures are from seed 1. Layout, synthesis and proof figures are from the
released RTL.

| Quantity | Target | Measured | Where |
|---|---|---|---|
| Full commit, worst-case list (256 streams, 4,096 instances, every instance reading its whole range) | 250,000 cycles | 121,517 cycles | `make test`, `tb_top.perf_full_worst_scan` |
| Full commit, worst-case list with 21 streams rolled back | 250,000 cycles | 121,150 cycles | `make test`, `tb_top.perf_full_worst_rollback` |
| Full commit, dense list | 250,000 cycles | 50,081 cycles | `make test`, `tb_top.commit_full_dense` |
| Incremental add, worst case (255 streams placed, 256 entries per port) | 8,000 cycles | 5,475 cycles | `make test`, `tb_top.perf_incr_worst_add` |
| Incremental remove, worst case | 8,000 cycles | 5,082 cycles | `make test`, `tb_top.perf_incr_worst_remove` |
| Edges exact again after a forward step (3.5 us across an edge, 8.5 us across the boundary) | two slots (273 cycles) | 43 cycles | `make test`, `tb_top.step_forward_edge`, `tb_top.step_boundary` |
| Edges exact again after a 10 us backward step | two slots (273 cycles) | 0 cycles | `make test`, `tb_top.step_backward_edge`, `tb_top.step_boundary` |
| Scheduled frames in their windows, 16 streams, a babbling port and full preemptable queues | all | 32 of 32, latest start 7 ns after the window start | `make test`, `tb_top.target_babble_flood` |
| Scheduled frames in their windows, 208 streams on eight ports, a port babbling for 10 ms across a switch, full preemptable queues | all | 2,475 of 2,475 in each test, latest start 7 ns after the window start | `make test`, `tb_top.target_babble_full_own`, `_foreign`, `_unmatched` |
| Express window openings with a preemptable fragment on the wire | none | 0 of 35, and 0 of 600 in each full-load test | the same four tests |
| Gate and hold mismatches against the reference model | none | none in any top-level test | `make test`, every `tb_top` test |
| Synthesis, full size, slow corner | no negative slack | met with 45 ps to spare (layout estimate) | `make synth` |
| Cells, registers, RAM macros after synthesis | | 193,274 cells, 42,085 registers, 71 macros | `make synth` |
| Paths from an input port to an output port, outputs not driven by a flop | none | none of 1,291 output bits reached from an input port, every output driven by a flop | `make io-paths` |
| Synthesized netlist equal to the RTL | proved | proved for the whole block (193,274 cells) in 115 s | `make equiv` |
| Layout at 533 MHz, setup at the slow corner (WC) | no negative slack | WNS +167.3 ps, TNS 0 | `make pnr` |
| Layout, hold at the fast corner (BC) and at WC | no negative slack | WNS +4.4 ps at BC, +10.1 ps at WC | `make pnr` |
| Unrouted nets, routing DRC, antenna violations | none | 0, 0, 0 | `make pnr` |
| Layout size | | 277,463 cells and 71 macros in a 413,421 um2 core, 40.9 % used | `make pnr` |
| Routed netlist equal to the RTL | proved | proved (215,416 cells) in 100 s | `make pnr` |
| Synthesized netlist tests | pass | `tb_top.commit_one_stream` from random registers and `tb_top.reset_outputs_known` from X pass | `make pnr` |
| Mutants killed | 30, at most two waived | 28 killed, 2 waived as equivalent | `make mutants` |
| Reduced-size proofs | | 8 of 8 proofs pass (3 unbounded by PDR, 4 by k-induction, one bounded at depth 48), and the 5 concurrent-assertion runs in the simulator pass | `make formal` |
| Line and branch coverage of the RTL | 90 % | 98.2 % of lines (3,099 of 3,157), 98.1 % of branches (3,673 of 3,746) | `make coverage`, which leaves out the tests of `dv/tests/coverage_skip.txt` |
| Covergroup bins of the top-level testbench | | 84 of 129, every empty bin listed with its reason in the verification guide | `make coverage` |
| Unit and top-level tests | all pass | 163 passed, 0 failed, none marked as a known failure | `make test` |

## Known issues

See [doc/known_issues.rst](doc/known_issues.rst).
