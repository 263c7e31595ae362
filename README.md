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

This is release 1.0 of `sag_top` with the corrections that followed it. A
decided switch now takes effect exactly in the output cycle that holds its
boundary after any time step, restart or `BASE_NS` write, the hold lead before
a switch comes from the new list's final hold run alone, a frame accepted
in the decided stretch is answered from the new schedule or dropped, and a
frame of the old list no longer runs past the boundary into a window that the
new list gives to another stream. A class that only the new list schedules,
and every class at the first switch after reset, gets no close time
extension past the boundary, so no frame runs into a window at slot 0 of the
new list. Beside it stand the first two companion blocks of the requirements,
the FRER unit `sag_frer_top` at release 1.0 and the gPTP core `sag_ptp_top`
(below). Every figure under measured results names the make target that
measured it. What is not met or not done is in
[doc/known_issues.rst](doc/known_issues.rst).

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
  in the output cycle that holds a PTP cycle boundary, compared as a full PTP
  time, with a late flag.
- Gate edges in exactly the cycle that holds their scheduled time,
  resynchronization after time steps, holdover and a safe state.
- Length-aware transmission selection with express and preemptable classes,
  deciding from registered queue heads.
- Every output of `sag_top` driven by a flop.
- Ingress filtering with stream gates, size and port checks, one frame per
  instance, blocking after repeated violations, and per-stream counters.
  Frames of the decided stretch whose old window lies past the boundary are
  answered from the new schedule or dropped as switched.

The interface, registers and every rule that a test needs are in
[doc/interface.rst](doc/interface.rst). How the block is verified is in
[doc/verification.rst](doc/verification.rst), and the findings of the design
review with their tests are in [doc/design_review.rst](doc/design_review.rst).
The register header for software is [sw/sag_tas_regs.h](sw/sag_tas_regs.h).

## FRER unit

`sag_frer_top` is the 802.1CB frame replication and elimination unit of the
same switch, at release 1.0, after IEEE 802.1CB-2017, clause 7.4, and is used alone. The
parser sends one request per frame on its port's channel, with the stream
handle, the R-TAG's sequence number if there is one, and a tag. The unit
answers on the same channel, in request order, with pass or drop, the
sequence number the frame carries on, the egress ports of the replicated
frame and the ports on which it keeps an R-TAG, echoing the tag so that a
requester recognises answers lost to a reset.

```
   8 request channels   APB4
        |                |
   +----v-----+     +----v-------------+       +-----------+
   | channel  |     | registers,       |<------| tick and  |
   | buffers  |     | command, staging |       | sweep     |
   +----+-----+     +----+-------------+       +-----+-----+
        |                | command                   | visits
   +----v----------------v---------------------------v-----+
   | arbiter: round robin over 10 sources, no skipping,    |
   | stream interlock, one issue every second cycle        |
   +----+--------------------------------------------------+
        | cycle 0: read                     cycle 7: write back
   +----v-----------------------------+    +--------------------+
   | recovery datapath, six stages:   |<-->| configuration,     |
   | generation, vector and match     |    | state and counter  |
   | recovery, timeout, latent error  |    | RAMs (256 streams) |
   +----+-----------------------------+    +--------------------+
        | cycle 8
        v
   8 answer ports
```

- 256 streams, each off, generate or recover, with its own configuration,
  state and eight 32-bit counters in three one-port RAMs behind the project's
  RAM wrapper.
- Sequence generation modulo 65,536 with split and tag masks.
- Vector recovery with a history of 2 to 32 and match recovery, the recovery
  timeout, frames without an R-TAG passed or dropped by stream, and no loss
  counted for numbers before the first one after a recovery reset.
- Latent error detection with its test and reset periods, a sticky error per
  stream and an interrupt.
- Software commands (write configuration, reset generation, reset recovery,
  clear counters, read) that are atomic with respect to frames.
- A sweep that visits every stream once per tick.
- A read-only `SIZES` register that gives `PORTS`, `STREAMS` and
  `HISTORY_MAX`.
- One read-modify-write pipeline with a stream interlock and no bypass. Its
  order rules were model-checked in Murphi (`make model`) before its RTL was
  written, which changed the arbiter to stop the issue, rather than skip the
  source, while the source found by its search waits for its stream.

Its stream interlock, per-channel answer order, arbiter wait bound and sweep
are proved at 2 ports and 16 streams (`make formal`), and the same properties
are checked in every FRER test. The FRER part of
[doc/interface.rst](doc/interface.rst) specifies the unit, the register header
is [sw/sag_frer_regs.h](sw/sag_frer_regs.h), the file list is
`rtl/sag_frer.f`, and the models are in [model/](model/README.rst).

## gPTP core

`sag_ptp_top` is the local PTP clock of the switch, with time-stamping of
gPTP event messages on its eight ports and a hardware servo, after IEEE
802.1AS-2020 for a time-aware bridge in two-step mode. It is used alone. Its
time output has the form of the time inputs of `sag_top` (48-bit seconds,
nanoseconds, valid) but shows the present time, while `sag_top` takes the time
that holds at its outputs `TIME_LEAD` cycles later. The time fed to `sag_top`
must therefore lead the core's output by `TIME_LEAD` cycles (8 nominal
increments), or every gate edge and switch lands 8 cycles late. The protocol
stays in software, which writes the Follow_Up words of every Sync and reads the
timestamp records.

```
  SFD pulses, 16 MAC clocks        APB4
        |                            |
  +-----v--------+           +-------v----------+
  | Gray event   |           | registers: clock |
  | counts and   |           | writes, samples, |
  | reset flags  |           | record port      |
  +-----+--------+           +--+-----+-----+---+
        | synchronizers         |     |     | samples
  +-----v--------+  time  +-----v---+ | +---v--------------+
  | capture,     |<-------| clock   |<--| servo: Sync table|
  | pairing with |        | s, ns,  |   | offset, step, PI,|
  | reports x 16 |        | fraction|   | lock, holdover   |
  +-----+--------+        +----+----+   +---^--------------+
        | records              |            | Sync times
  +-----v----------------------+------------+--+
  | record store: round robin, 64-record FIFO  |--> REC0 to REC3
  +--------------------------------------------+
                               |
                               v  o_ptp_sec, o_ptp_ns, o_ptp_valid, o_pps
```

- A clock of 48-bit seconds, nanoseconds and a 32-bit fraction of a
  nanosecond, advanced every cycle by a nominal increment and an adjustment
  clamped to 500 ppm of it, exact in every cycle, with sets and steps from
  software or the servo that lose no increment, a step count and a pulse per
  second.
- Per port and direction, a Gray-coded SFD count in the MAC's own clock
  domain that crosses through the project's synchronizer wrapper with a
  reset flag beside it, so a reset of one MAC domain alone gives no false
  event and pairs no time with another frame.
- Captures paired with the parser's frame reports by event number, a report
  that comes before its capture waiting up to 264 cycles, compensation per
  port and direction, and counters of reports without capture and captures
  without report.
- One FIFO of 64 records in a one-port RAM, filled round robin from the 16
  sources and read in four words with a pop, with an overflow count and an
  interrupt.
- A servo that takes the Follow_Up words from software, finds the Sync's
  receive time by sequenceId, steps the clock above a threshold, on the first
  sample and after the time went invalid, and otherwise runs a PI loop with
  a clamped integral. A Sync captured before the last step is counted and
  ignored. Lock, holdover and time valid follow the samples.

The gPTP part of [doc/interface.rst](doc/interface.rst) specifies the core,
the register header is [sw/sag_ptp_regs.h](sw/sag_ptp_regs.h) and the file
list is `rtl/sag_ptp.f`. Its coverage, proofs and layout are not done yet
(see [doc/known_issues.rst](doc/known_issues.rst)).

## Layout

| Folder | Content |
|---|---|
| rtl/ | RTL, file lists `sag.f`, `sag_frer.f` and `sag_ptp.f`, packages `sag_pkg.sv`, `sag_frer_pkg.sv` and `sag_ptp_pkg.sv` |
| dv/ | testbenches (`tb/` and `top_small/` for `sag_top`, `frer/` and `frer_small/` for the FRER unit, `ptp/` and `ptp_small/` for the gPTP core), reference models, unit testbenches, RAM macro models |
| model/ | Murphi models of the FRER unit's operations and pipeline |
| doc/ | specification, verification guide, design review and known issues |
| formal/ | reduced-size proofs |
| syn/ | synthesis constraints, input-to-output path report |
| pnr/ | layout settings, constraints and report script |
| sw/ | register headers |
| tools/ | everything that names the flow's tools (see tools/README.rst) |

## Running

The test command is `make test`. The continuous integration runs `.ci/run`,
which installs what the checks use and runs `make lint`, `make elab`,
`make formal`, `make mutants`, `make coverage` and `make test`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size and the reduced (2 ports) build of the three tops, the register headers, and the Verible format of every RTL file |
| `make elab` | synthesis elaboration of the three tops, refusing latches, loops, undriven and multiply driven nets |
| `make test` | every unit and top-level test of the three tops in the simulator, at full and reduced size, from a random initial register state |
| `make regress SEEDS=N` | the seeded tests of `dv/tests/regress.txt` on seeds 1 to N, failing a run on seed 2 or above that drew nothing from its seed |
| `make coverage` | line and branch coverage in Verilator, and the bins of the testbench covergroups |
| `make formal` | reduced-size proofs (2 ports, 16 streams) |
| `make mutants` | every mutant of `dv/mutants/mutants.tsv` applied to a copy and run against its test, failing on a survivor that `dv/mutants/known.txt` does not list |
| `make model` | the Murphi models of the FRER unit (needs the rumur package) |
| `make synth` | full-size synthesis of the three tops at the slow corner |
| `make io-paths` | synthesis, then a timing report of `sag_top` that must find no path from an input port to an output port and no output driven by logic |
| `make equiv` | proof that the full-size synthesized netlist of `sag_top` equals the RTL, with the RAM macros compared at their pins |
| `make pnr` | synthesis, the netlist tests, placement and routing at the slow and fast corners, the layout report and the proof that the routed netlist equals the RTL, for `sag_top` or, with `TOP=sag_frer_top` (`make pnr-frer`), for the FRER unit |

`.ci/run` runs coverage in one lane and the other checks in a second lane at
the same time, each with a job per core, so the lane that ends last keeps
every core, and it prints the wall and CPU seconds of each phase. On a clean
clone of commit 05cc259 with an empty HOME it passed in 28 minutes 43 seconds
on eight cores with 198 CPU-minutes (lint 14 CPU-s, elab 1, formal 318,
mutants 486, coverage 6,309, test 4,763). The top-level testbench's
coverage build is compiled at -O2, with the files of its long initial blocks
at -O0. No run on two cores was measured on this commit. By its CPU time it
needs at least 99 minutes there, more than the 100 minutes it aims at once
idle cores are counted, which is listed in
[doc/known_issues.rst](doc/known_issues.rst).
`make pnr` lays out
the whole block at full size, and `make pnr TOP=sag_frer_top` the whole FRER
unit at full size, each from `pnr/config.mk` and its own SDC in `pnr/`. The
layout of `sag_top` takes longer than the continuous integration
allows on two cores, so both run outside it, as do `make model`,
`make regress`, `make synth`, `make io-paths` and `make equiv`.

The tools and their versions are listed in [tools/README.rst](tools/README.rst).

## Measured results

Each figure names the make target and the test that measured it. Simulation
figures are from seed 1. Synthesis, layout and equivalence figures are from
the RTL on main.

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
| Synthesis, full size, slow corner | no negative slack | met with 0 ps to spare (layout estimate), worst ideal-clock slack -223.9 ps in the cycle timer's hypercycle start, through nets of fanout 63 and 67 that layout buffers | `make synth` |
| Cells, registers, RAM macros after synthesis | | 215,230 cells, 46,295 registers, 72 macros | `make synth` |
| Paths from an input port to an output port, outputs not driven by a flop | none | none of 1,299 output bits reached from an input port, every output driven by a flop | `make io-paths` |
| Synthesized netlist equal to the RTL | proved | proved for the whole block (215,230 cells) in 186 s | `make equiv` |
| Layout at 533 MHz, setup at the slow corner (WC) | no negative slack | WNS +116.6 ps, TNS 0 | `make pnr` |
| Layout, hold at the fast corner (BC) and at WC | no negative slack | WNS +4.2 ps at BC, +28.0 ps at WC | `make pnr` |
| Unrouted nets, routing DRC, antenna violations | none | 0, 0, 0 | `make pnr` |
| Layout size | | 302,396 cells and 72 macros in a 422,778 um2 core, 40.9 % used | `make pnr` |
| Routed netlist equal to the RTL | proved | proved (239,274 cells) in 78 s | `make pnr` |
| Synthesized netlist tests | pass | `tb_top.commit_one_stream` from random registers and `tb_top.reset_outputs_known` from X pass | `make pnr` |
| Mutants killed (rows M01 to M32 of `sag_top`) | 30, at most two waived | 28 killed, 2 waived as equivalent (commit 05cc259) | `make mutants` |
| Reduced-size proofs of `sag_top` units | | 8 of 8 proofs pass (3 unbounded by PDR, 4 by k-induction, one bounded at depth 48), and the 5 concurrent-assertion runs in the simulator pass | `make formal` |
| Line and branch coverage of the RTL of `sag_top` | 90 % | 98.4 % of lines (3,511 of 3,568), 98.3 % of branches (4,160 of 4,233) | `make coverage` on commit 05cc259, which leaves out the tests of `dv/tests/coverage_skip.txt` |
| Covergroup bins of the top-level testbench | | 88 of 129, every empty bin listed with its reason in the verification guide | `make coverage` |
| Unit and top-level tests of the three tops, at full and reduced size | all pass | 326 passed, 0 failed, and the test marked as a known failure (`tb_top.switch_old_wrap_flood`) fails as listed | `make test` on commit 05cc259 |

### FRER unit

| Quantity | Target | Measured | Where |
|---|---|---|---|
| Latency from acceptance to answer, one channel alone | 16 cycles | 9 cycles | `make test`, `tb_frer_top.frer_perf` |
| Largest latency, 8 ports at line rate with 64-byte frames on one stream, the sweep and commands running | 96 cycles | 66 cycles | `make test`, `tb_frer_top.frer_perf` |
| Longest time a ready stays low at that load | 96 cycles | 58 cycles | `make test`, `tb_frer_top.frer_perf` |
| Sweep of 256 streams from its tick, at that load | 4,096 cycles | 554 cycles, 581 at `TICK_CYCLES` 4,096, no overrun | `make test`, `tb_frer_top.frer_perf` |
| Largest latency and ready low with every channel and a command on one stream, back to back | 88 and 80 cycles (specified bound) | 79 and 71 cycles | `make test`, `tb_frer_top.frer_arb_turn` |
| Channels ready after reset | 300 cycles | 256 cycles | `make test`, `tb_frer_top.frer_reset_midtraffic` |
| Synthesis, full size, slow corner | no negative slack | met with 5 ps to spare (layout estimate), worst ideal-clock slack -42.5 ps on the sign of the latent difference | `make synth` |
| Cells, registers, RAM macros after synthesis | | 15,841 cells, 5,871 registers, 3 macros | `make synth` |
| Layout at 533 MHz, setup at the slow corner (WC) | no negative slack | WNS +141.4 ps, TNS 0 | `make pnr TOP=sag_frer_top` |
| Layout, hold at the fast corner (BC) and at WC | no negative slack | WNS +5.0 ps at BC, +26.6 ps at WC | `make pnr TOP=sag_frer_top` |
| Unrouted nets, routing DRC, antenna violations | none | 0, 0, 0 | `make pnr TOP=sag_frer_top` |
| Layout size | | 21,674 cells and 3 macros in a 23,793 um2 core, 41.4 % used | `make pnr TOP=sag_frer_top` |
| Routed netlist equal to the RTL | proved | proved (17,704 cells) in 5 s | `make pnr TOP=sag_frer_top` |
| Synthesized netlist tests | pass | `tb_frer_top.frer_first_frame` from random registers and `tb_frer_top.frer_reset_outputs_known` from X pass | `make pnr TOP=sag_frer_top` |
| Pipeline model (2 channels, 2 streams, command and sweep, full depth) | no error | 1,295,500 states, no error | `make model` |
| Operations model (with a reset in mid-traffic) | no error | 4,747,508 states, no error | `make model` |
| FRER mutants killed (rows M33 to M59 and M62 to M64) | 30, at most two waived | 28 killed, 2 waived as proved equivalent | `make mutants` |
| FRER proofs at 2 ports and 16 streams: stream interlock, per-channel answer order, arbiter wait bound, sweep | | 4 of 4 pass, the wait bound unbounded by PDR (239 s), the other three by k-induction at depths 10, 12 and 12 | `make formal` |
| Line and branch coverage of the FRER RTL | 90 % | 100 % of lines (659 of 659) and of branches (768 of 768) | `make coverage` on commit 05cc259 |
| Covergroup bins of the FRER testbench | | 108 of 137, every empty bin listed with its reason in the verification guide | `make coverage` |
| `frer_random` on seeds 1 to 20 | all pass | 20 of 20 | `make regress SEEDS=20 ONLY=frer.frer_random` |

### gPTP core

| Quantity | Target | Measured | Where |
|---|---|---|---|
| Time output against the model | exact in every cycle | 0 mismatches in every cycle of every test, across second wraps at +500, 0 and -500 ppm | `make test`, every `tb_ptp_top` test |
| Timestamp error after compensation, against the local time at the MAC edge of the SFD | within one core cycle (1.875 ns) | -1.201 to +1.645 ns over 488 records, with up to 200 ps of skew into the synchronizer | `make test`, `tb_ptp_top.ptp_timestamps_all_ports` |
| Record in the FIFO after the later of report and capture, every port and direction at line rate with 64-byte frames | 32 cycles | 5 cycles | `make test`, `tb_ptp_top.ptp_timestamps_all_ports` |
| The same with the report from 480 ns before the SFD to 2 us after it | 32 cycles, no record lost | at most 17 cycles, none lost | `make test`, `tb_ptp_top.ptp_report_timing` |
| Closed loop at the reset gains, 31.25 us Syncs, master 100 ppm off and 500 ns away | locked within 32 samples, then within 20 ns | locked after 9 samples, then within 0.93 ns over 16 samples | `make test`, `tb_ptp_top.ptp_servo_lock` |
| First adjustment with the local clock 100 ns ahead | negative | -4,026,532 (the 500 ppm limit) | `make test`, `tb_ptp_top.ptp_servo_lock` |
| Master time jump of 50 us, Follow_Up 0.5, 1.3 and 2.5 intervals late | one step, locked again within 32 samples | one step each, locked again after 9, 11 and 12 samples | `make test`, `tb_ptp_top.ptp_servo_jump` |
| Samples resumed 200 ns away after the time went invalid in holdover | valid within one sample, locked within 32 | valid after one sample, locked after 9 | `make test`, `tb_ptp_top.ptp_holdover` |
| Synthesis, full size, slow corner | no negative slack | met at 1,875 ps with 15 ps to spare (layout estimate), worst ideal-clock slack -112.9 ps in the servo's integral gain multiplier, and every MAC-domain count and flag bit within its 200 ps bound into the first synchronizer flop with 42.0 ps to spare, the five bits of a source at most 32.9 ps apart | `make synth` |
| Cells, registers, RAM macros after synthesis | | 96,051 cells, 27,679 registers, 1 macro | `make synth` |
| gPTP mutants killed (rows M65 to M75 and M77 to M95) | 30, at most two waived | 28 killed, 1 waived as proved equivalent (M71), M72 survives unproved and is listed | `make mutants` |

## Known issues

See [doc/known_issues.rst](doc/known_issues.rst).
