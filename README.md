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
- Length-aware transmission selection with express and preemptable classes.
- Ingress filtering with stream gates, size and port checks, one frame per
  instance, blocking after repeated violations, and per-stream counters.

The interface, registers and every rule that a test needs are in
[doc/interface.rst](doc/interface.rst). The register header for software is
[sw/sag_tas_regs.h](sw/sag_tas_regs.h).

## Layout

| Folder | Content |
|---|---|
| rtl/ | RTL, file list `sag.f`, package `sag_pkg.sv` |
| dv/ | testbench, reference model, unit testbenches, RAM macro models |
| doc/ | specification and design review |
| syn/ | timing constraints |
| sw/ | register header |
| tools/ | everything that names the flow's tools (see tools/README.rst) |

## Running

The test command is `make test`. The continuous integration runs `.ci/run`,
which runs `make lint`, `make elab` and `make test`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size and the reduced (2 ports, 16 streams) build |
| `make elab` | synthesis elaboration, refusing latches, loops, undriven and multiply driven nets |
| `make test` | every unit and top-level test in the simulator, from a random initial register state |
| `make coverage` | line and branch coverage in Verilator |
| `make synth` | full-size synthesis at the slow corner |

The tools and their versions are listed in [tools/README.rst](tools/README.rst).

## Measured results

Not measured yet.

## Known issues

See [doc/known_issues.rst](doc/known_issues.rst).
