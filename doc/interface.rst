Saguenay-TAS interface specification
=====================================

``sag_top`` is a time-aware scheduling engine for an eight-port 1 Gb/s TSN
switch. You load up to 256 periodic stream descriptors over APB4 and commit
the list. The block validates the list, sorts it, places every instance of
every stream by greedy first fit on an 8 ms hypercycle of 256 ns slots,
compiles one gate control list per port and the ingress filter table into
shadow banks, and switches every bank to active in one clock cycle at a PTP
cycle boundary that you choose. From then on each port drives its eight gate
states and the MAC merge hold request from PTP time, transmission selection
starts only frames that fit, and the ingress filter polices stream frames
against the same schedule.

This document states what is seen at the ports and registers. Every number
that a test needs is given here once.

Parameters and constants
------------------------

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - ``PORTS``
     - 8 (2 to 8 legal)
     - ports, each with 8 traffic classes
   * - ``STREAMS``
     - 256 (16 is also legal)
     - descriptor entries
   * - ``GCL_DEPTH``
     - 256
     - gate control list entries per port
   * - ``SLOT_NS``
     - 256
     - slot length in ns
   * - ``CYCLE_NS``
     - 8,000,000
     - hypercycle length in ns
   * - ``SLOTS``
     - 31,250
     - slots per hypercycle
   * - ``OCC_WORDS``
     - 489
     - occupancy words per port, word 488 holds slots 31,232 to 31,249
   * - ``TIME_LEAD``
     - 8
     - cycles by which the PTP time input leads the gate outputs
   * - ``MAX_INST``
     - 16
     - instances of a 500 us stream per hypercycle

Clock and reset
---------------

The block has one clock, ``i_clk`` (533 MHz, 1.876 ns), and one synchronous
active-low reset, ``i_rst_n``, which covers the whole block. Every output
takes its reset value at the first rising edge of ``i_clk`` at which
``i_rst_n`` is low, and keeps it until reset ends. From that edge on,
``o_pready``, ``o_q_pop`` and every filter channel's ``o_flt_req_ready`` are
low, so no transfer is accepted and no frame is started. The queue manager,
the MAC merge sublayer, the frame parser and the APB master are reset with the
block, so they must ignore the outputs in a cycle in which ``i_rst_n`` is low.
A handshake in such a cycle transfers nothing. After reset
every control register holds its reset value, no schedule is active, each
port drives its default gate-state register with hold released, and an APB
transfer is accepted in the first cycle after ``i_rst_n`` rises. RAM contents
are never relied upon after reset. The filter counter RAM is cleared by a
sweep of ``STREAMS`` cycles after reset, and only the filter channels stay
not ready during the sweep.

Top-level ports
---------------

Packed types are defined in ``sag_pkg``. ``[P]`` marks a packed array with one
element per port. Every output of ``sag_top`` is driven by a flop, and no
combinational path runs from an input port to an output port, so the
neighbouring blocks see a full clock cycle minus their own delays on every
port. ``make io-paths`` checks this on the synthesized netlist.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - clock
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1
     - APB4 control
   * - ``i_paddr``
     - in
     - 16
     - byte address, bits 1:0 ignored
   * - ``i_pwdata``
     - in
     - 32
     - write data
   * - ``i_pstrb``
     - in
     - 4
     - byte strobes, must be ``4'hf`` on writes
   * - ``i_pprot``
     - in
     - 3
     - ignored
   * - ``o_pready``, ``o_pslverr``
     - out
     - 1
     - APB4 completion and error
   * - ``o_prdata``
     - out
     - 32
     - read data
   * - ``o_irq``
     - out
     - 1
     - level interrupt, OR of enabled ``IRQ_STATUS`` bits
   * - ``i_ptp_sec``
     - in
     - 48
     - PTP seconds that will hold at the outputs ``TIME_LEAD`` cycles later
   * - ``i_ptp_ns``
     - in
     - 32
     - PTP nanoseconds of the same instant, 0 to 999,999,999
   * - ``i_ptp_valid``
     - in
     - 1
     - time is valid
   * - ``o_gate_state``
     - out
     - [P] 8
     - gate state per class, 1 is open
   * - ``o_hold``
     - out
     - [P] 1
     - MAC merge hold request, 1 holds preemptable traffic
   * - ``o_cur_slot``
     - out
     - 15
     - slot of the current output cycle, 0 to 31,249
   * - ``o_cur_slot_valid``
     - out
     - 1
     - ``o_cur_slot`` is valid (time synchronized, not in safe state)
   * - ``i_q_valid``
     - in
     - [P] 8
     - queue head present, per class
   * - ``i_q_len``
     - in
     - [P][8] 11
     - frame bytes of each queue head (64 to 1,522)
   * - ``o_q_pop``
     - out
     - [P] 8
     - one-hot, starts the head frame of that class shown two cycles before
   * - ``o_tx_express``
     - out
     - [P] 1
     - the frame started by ``o_q_pop`` goes to the express channel
   * - ``i_mm_exp_busy``
     - in
     - [P] 1
     - MAC merge express channel busy
   * - ``i_mm_pre_busy``
     - in
     - [P] 1
     - MAC merge preemptable channel holds an unfinished frame
   * - ``i_flt_req_valid``
     - in
     - [P] 1
     - filter request valid
   * - ``o_flt_req_ready``
     - out
     - [P] 1
     - filter request accepted
   * - ``i_flt_req``
     - in
     - [P] ``flt_req_t``
     - match, stream handle, class, length, SFD ns timestamp
   * - ``o_flt_rsp_valid``
     - out
     - [P] 1
     - filter response valid, one cycle
   * - ``o_flt_rsp``
     - out
     - [P] ``flt_rsp_t``
     - 136 bits: pass, reason (4 bits), egress mask, class, eligibility slot
       per port

APB4 access
-----------

Every register is 32 bits wide. A write with ``i_pstrb`` other than ``4'hf``
completes with ``o_pslverr`` and changes nothing. The block takes a transfer
in its setup phase and drives ``o_pready``, ``o_pslverr`` and ``o_prdata``
from flops.

.. list-table:: APB access latency
   :header-rows: 1

   * - Access
     - Wait states
   * - register read or write, and any refused access other than a cancel
     - 0
   * - cancel (``COMMIT`` write with mode 3 and full strobes), accepted or
       refused with ``ERR_CANCEL``
     - exactly 1
   * - descriptor window
     - at most 8
   * - ``RB_ADDR`` write with a known target
     - at most 40

A read returns the register value of the setup phase. A register write
takes effect at the end of the setup phase. A cancel is checked against the
pending and decided state of the first cycle of its access phase and takes
effect in that cycle, and its response follows in the next. A refused access completes with
``o_pslverr``, changes nothing, and writes its reason to ``APB_ERR``.

``STATUS.pending`` is low from the output cycle of a switch on. A ``COMMIT``
or descriptor write whose setup phase falls in that cycle is therefore
accepted, and a cancel whose access phase starts there is refused with
``ERR_CANCEL``. A cancel whose access phase starts in the cycle before
``STATUS.decided`` would rise is accepted, and the switch is then not
decided.

.. list-table:: APB refusal reasons (``APB_ERR``)
   :header-rows: 1

   * - Code
     - Name
     - Cause
   * - 1
     - ``ERR_BUSY``
     - descriptor read or write, commit other than a cancel, or GCL, filter table or record read-back while a commit is computed, and a ``BASE_NS`` write while a commit is computed or a switch is pending
   * - 2
     - ``ERR_PENDING``
     - descriptor write or commit (other than a cancel) while a switch is pending
   * - 3
     - ``ERR_ADDR``
     - unmapped address, or write to a read-only register
   * - 4
     - ``ERR_CANCEL``
     - cancel with no pending switch, also while a commit is computed, or after the switch was decided
   * - 5
     - ``ERR_STRB``
     - write with partial byte strobes

Register map
------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x5341_4701
     - block identifier
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - [0] partial policy
   * - 0x008
     - ``STATUS``
     - RO
     - 0x0000_0008
     - [0] busy, [1] pending, [2] active, [3] stale, [4] safe, [5] synced,
       [6] holdover, [7] sweeping, set while the counter sweep after reset
       runs, [8] decided, [23:16] last result code
   * - 0x00C
     - ``COMMIT``
     - WO
     - 
     - [1:0] mode (0 full, 1 add, 2 remove, 3 cancel), [15:8] stream index,
       [31:16] generation. The write starts the commit.
   * - 0x010
     - ``COMMIT_CRC``
     - RW
     - 0
     - CRC-32 of the descriptor list
   * - 0x014
     - ``CHANGE_NS``
     - RW
     - 0
     - change time, ns [29:0]
   * - 0x018
     - ``CHANGE_SEC_LO``
     - RW
     - 0
     - change time, seconds [31:0]
   * - 0x01C
     - ``CHANGE_SEC_HI``
     - RW
     - 0
     - change time, seconds [47:32] in [15:0]
   * - 0x020
     - ``LAST_GEN``
     - RO
     - 0
     - [15:0] last accepted generation
   * - 0x024
     - ``FAULT``
     - RO
     - 0
     - [7:0] first fault code of the last rejected commit, [23:16] its index
   * - 0x028
     - ``FAULT_CLASSES``
     - RW1C
     - 0
     - bit k set when fault code k was found, sticky
   * - 0x02C
     - ``COMMIT_CYCLES``
     - RO
     - 0
     - cycles from the ``COMMIT`` write to ready or rejection of the last commit
   * - 0x030
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - [0] commit ready, [1] commit rejected, [2] switched, [3] late switch,
       [4] safe state entered, [5] stream blocked
   * - 0x034
     - ``IRQ_ENABLE``
     - RW
     - 0
     - enables for ``IRQ_STATUS``
   * - 0x038
     - ``APB_ERR``
     - RO
     - 0
     - [7:0] reason of the last refused access
   * - 0x040
     - ``PORT_ENABLE``
     - RW
     - 0xFF
     - [7:0] enabled ports
   * - 0x048
     - ``ARRIVAL_EARLY``
     - RW
     - 500
     - [15:0] ns
   * - 0x04C
     - ``ARRIVAL_LATE``
     - RW
     - 500
     - [15:0] ns
   * - 0x050
     - ``FWD_LATENCY``
     - RW
     - 1,000
     - [15:0] ns
   * - 0x054
     - ``START_GUARD``
     - RW
     - 64
     - [10:0] ns
   * - 0x058
     - ``HOLD_ADVANCE``
     - RW
     - 1,024
     - [15:0] ns, 64 or more and below ``SWITCH_MARGIN``
   * - 0x05C
     - ``SWITCH_MARGIN``
     - RW
     - 65,536
     - [22:0] ns, 4,096 to 4,000,000
   * - 0x060
     - ``BASE_NS``
     - RW
     - 0
     - [29:0] hypercycle base, below 1,000,000,000. A write starts a
       resynchronization, and is refused while a commit is computed or a
       switch is pending.
   * - 0x064
     - ``NOMINAL_INC``
     - RW
     - 0x01E0_418A
     - ns per cycle, 8 integer and 24 fraction bits (1.876 ns)
   * - 0x068
     - ``INC_RANGE``
     - RW
     - 0x0000_0301
     - [7:0] minimum, [15:8] maximum ns per cycle
   * - 0x06C
     - ``HOLDOVER``
     - RW
     - 533,000
     - cycles of holdover before the safe state
   * - 0x070
     - ``BLOCK_THRESHOLD``
     - RW
     - 16
     - [7:0] violations that block a stream, 0 never blocks
   * - 0x074
     - ``UNBLOCK``
     - WO
     - 
     - [7:0] stream index whose block and violation count are cleared
   * - 0x078
     - ``LATE_COUNT``
     - RO
     - 0
     - switches later than their change time
   * - 0x07C
     - ``STEP_COUNT``
     - RO
     - 0
     - resynchronizations caused by time steps
   * - 0x080
     - ``SWITCH_COUNT``
     - RO
     - 0
     - bank switches
   * - 0x084
     - ``RB_ADDR``
     - RW
     - 0
     - [31:28] target, [26:24] port, [11:0] index. A write reads the word into ``RB_DATA``.
   * - 0x088 + 4k
     - ``RB_DATA[k]``
     - RO
     - 0
     - read-back data, k = 0 to 7
   * - 0x0C0 + 4p
     - ``PORT_CFG[p]``
     - RW
     - 0xFF00_00FF
     - [7:0] default gates, [15:8] safe gates, [23:16] scheduled classes,
       [31:24] express classes
   * - 0x0E0 + 4p
     - ``LOAD_CEILING[p]``
     - RW
     - 31,250
     - [14:0] slots per hypercycle
   * - 0x100 + 4p
     - ``ENTRY_COUNT[p]``
     - RO
     - 0
     - [8:0] shadow list entries, [24:16] active list entries
   * - 0x120 + 4p
     - ``OVERRUN_COUNT[p]``
     - RO
     - 0
     - express frames on the wire when their gate closed
   * - 0x140 + 4p
     - ``UNMATCHED_DROPS[p]``
     - RO
     - 0
     - frames without a stream match dropped because their class is scheduled
   * - 0x180 + 4w
     - ``UNPLACED[w]``
     - RO
     - 0
     - bit i is stream 32w + i, not placed by the last full commit
   * - 0x1000 + 16i + 4w
     - ``DESC[i][w]``
     - RW
     - 
     - descriptor word w of entry i

Registers for ports at or above ``PORTS`` read as zero and ignore writes.
The reset value of ``PORT_CFG`` makes scheduled and express classes empty, so
you must set them before a commit that uses a port.

Descriptors
-----------

An entry is four words. Word 3 holds the valid bit and is written last.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [15:0]
     - stream ID
   * - 0
     - [23:16]
     - egress mask
   * - 0
     - [26:24]
     - ingress port
   * - 0
     - [30:28]
     - class
   * - 1
     - [13:0]
     - period in us (500, 1,000, 2,000, 4,000 or 8,000)
   * - 1
     - [26:16]
     - frame bytes (64 to 1,522)
   * - 1
     - [30:28]
     - criticality, higher is more critical
   * - 2
     - [22:0]
     - arrival offset in ns, below the period
   * - 3
     - [19:0]
     - residence bound in ns
   * - 3
     - [31]
     - valid

Other bits are stored and covered by the CRC, and have no other effect.
An entry that was never written since reset reads as zero. A read of the
window returns the stored word.

The block keeps three vectors of one bit per entry. *Written* is set by any
write to the entry and cleared only by reset. *Open* is set by a write of
word 0, 1 or 2 and cleared by a write of word 3. *Modified* is set by any
write to the entry and cleared when a commit is accepted.

Commit protocol
---------------

You write the descriptors, ``COMMIT_CRC``, the change time and then
``COMMIT``. ``COMMIT_CRC`` is the Ethernet CRC-32 (reflected polynomial
0xEDB88320, initial value 0xFFFF_FFFF, final complement) over all ``STREAMS``
entries in index order, 16 bytes each, words in order 0 to 3 and each word
little-endian, so byte 0 is bits [7:0] of word 0 of entry 0. The generation
must equal ``LAST_GEN`` plus one, modulo 2^16.

A full commit (mode 0) validates every valid entry, places every valid
stream, and compiles every port. An incremental add (mode 1) places the one
named stream against the current occupancy without moving any placed window.
An incremental remove (mode 2) frees the windows of the named stream, read
from its placement records and the metadata kept at placement, never from
the descriptor. Both incremental modes recompile every port and the whole
filter table.

The commit is *accepted* when the shadow banks are ready. ``STATUS.pending``
then rises, ``LAST_GEN`` takes the generation, the modified vector is
cleared, ``IRQ_STATUS[0]`` is set, and the switch is awaited. A rejected
commit sets ``IRQ_STATUS[1]``, writes ``FAULT`` and ``STATUS[23:16]``, ORs its
fault classes into ``FAULT_CLASSES``, and leaves the active banks, ``LAST_GEN``
and the modified vector unchanged. ``STATUS[23:16]`` is 0 after an accepted
commit.

A rejected incremental commit also leaves the occupancy, the placement
metadata and the placed flags as they were. A rejected add frees the windows
that it placed, and a rejected remove marks its windows again from its
placement records. A stream whose remove was rejected with ``F_OVERFLOW``
therefore stays placed: the same remove is rejected again with
``F_OVERFLOW`` and an add of it is rejected with ``F_ADD_STATE``. A
rejected full commit that reached placement leaves the occupancy stale.

While ``STATUS.busy`` is set, descriptor reads are refused as well. While
``STATUS.busy`` or ``STATUS.pending`` is set, descriptor writes and a
new commit are refused (``ERR_BUSY`` or ``ERR_PENDING``) and the running work
is not disturbed. Register reads are always accepted, and configuration
registers are always writable except ``BASE_NS``. A ``BASE_NS`` write while
``STATUS.busy`` or ``STATUS.pending`` is set is refused with ``ERR_BUSY`` and
changes nothing, because the change time is reduced with the base of the
acceptance cycle and the boundary must stay on that grid until the switch. A
commit latches ``CTRL``, ``PORT_ENABLE``, ``ARRIVAL_EARLY``, ``ARRIVAL_LATE``,
``FWD_LATENCY``, ``START_GUARD``, ``HOLD_ADVANCE``, ``SWITCH_MARGIN``,
``PORT_CFG`` and ``LOAD_CEILING`` in the cycle of the ``COMMIT`` write. The
reference model uses the latched values.

A cancel (mode 3) is accepted while a switch is pending and not yet decided
(``STATUS.decided`` low). It drops the pending switch, keeps the active
banks, and sets ``STATUS.stale``, so the next commit must be a full one.
``LAST_GEN`` keeps the cancelled generation. A cancel written while a commit
is computed finds no pending switch, so it is refused with ``ERR_CANCEL``
after its one wait state, and the commit runs on undisturbed.

Commit phases
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Phase
     - Full
     - Add or remove
   * - Validate pass
     - every entry, CRC, ranges, load
     - every entry, CRC, ranges, load, the added ID against all others
   * - Duplicate IDs
     - sort by ID, compare neighbours
     - in the pass
   * - Priority sort
     - sort valid streams by priority key
     - none
   * - Clear occupancy
     - after every validator check has passed, sets ``STATUS.stale``
     - none
   * - Align records
     - none
     - copy into the shadow bank the active records of every placed stream whose records
       were written since the last align
   * - Place
     - every valid stream in priority order
     - the named stream
   * - Compile
     - every port, and the filter table
     - every port, and the filter table

The occupancy is stale from the start of its clear until a full commit is
accepted, and after a cancel. ``STATUS.stale`` is 1 after reset.

Fault codes
~~~~~~~~~~~

Each fault has a code. ``FAULT`` holds the first fault in the order below and
its index. ``FAULT_CLASSES`` bit k is set for every code k found by the
commit. The validate pass always runs to its end, so every commit-level,
entry, CRC and load fault of a rejected commit is in ``FAULT_CLASSES``. The
duplicate check, that of an add included, runs only when the pass found no
other fault. With ``F_STALE``, codes 6 and 7 may or may not also be found.
Placement and compile faults occur only after validation passed.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Index
     - Set when
   * - 1
     - ``F_GEN``
     - 0
     - generation is not ``LAST_GEN`` + 1
   * - 2
     - ``F_TORN``
     - first open entry
     - any entry is open
   * - 3
     - ``F_CONFIG``
     - 0
     - ``HOLD_ADVANCE`` below 64 or not below ``SWITCH_MARGIN``, ``START_GUARD``
       below 16, ``SWITCH_MARGIN`` outside 4,096 to 4,000,000, or a scheduled
       class that is not express on an enabled port
   * - 4
     - ``F_STALE``
     - 0
     - incremental commit while the occupancy is stale
   * - 5
     - ``F_MODIFIED``
     - first differing entry
     - incremental commit and the modified vector is not exactly the named entry
   * - 6
     - ``F_ADD_STATE``
     - named entry
     - add of an invalid or already placed entry
   * - 7
     - ``F_REMOVE_STATE``
     - named entry
     - remove of a valid or unplaced entry
   * - 8
     - ``F_PORT_RANGE``
     - entry
     - ingress port or an egress mask bit at or above ``PORTS``
   * - 9
     - ``F_MASK``
     - entry
     - egress mask empty or containing the ingress port
   * - 10
     - ``F_PORT_DISABLED``
     - entry
     - ingress port or an egress port disabled in ``PORT_ENABLE``
   * - 11
     - ``F_CLASS``
     - entry
     - class not scheduled on an egress port
   * - 12
     - ``F_BYTES``
     - entry
     - frame bytes outside 64 to 1,522
   * - 13
     - ``F_PERIOD``
     - entry
     - period not 500, 1,000, 2,000, 4,000 or 8,000
   * - 14
     - ``F_OFFSET``
     - entry
     - offset not below the period
   * - 15
     - ``F_BOUND_LOW``
     - entry
     - bound below ``(e - r) + L * 256``
   * - 16
     - ``F_BOUND_HIGH``
     - entry
     - bound above the period
   * - 17
     - ``F_CRC``
     - 0
     - CRC mismatch
   * - 18
     - ``F_LOAD``
     - port
     - sum of instances times L over the port's valid streams above ``LOAD_CEILING``
   * - 19
     - ``F_DUP_ID``
     - entry
     - two valid entries share an ID
   * - 20
     - ``F_UNPLACED``
     - first unplaced entry
     - a full commit left a stream unplaced without the partial policy, or an add did not fit
   * - 21
     - ``F_OVERFLOW``
     - port
     - a port needs more than 256 list entries

The order for ``FAULT`` is: codes 1 to 7 by code; then entry faults (8 to
16) by entry index and, within an entry, by code; then 17; then 18 by port;
then 19; then 20 and 21. Entry checks 11, 14, 15 and 16 are skipped for an
entry with a fault among 8, 12 and 13, because their inputs are meaningless
then, and such an entry adds nothing to the port loads. An incremental commit checks every valid entry. For a duplicate ID the
index is the second smallest entry index that carries the smallest duplicated
ID. For an add, the added ID is compared with every other valid entry, and
the index is the added entry. For ``F_UNPLACED`` after a full commit the
index is the smallest unplaced entry index.

Time and window arithmetic
--------------------------

All arithmetic is in integer ns. For a stream with period ``P = 1000 *
period_us``, offset ``o``, frame bytes ``b`` and bound ``B``, using the
latched registers:

* instances ``N = 8,000,000 / P`` and release ``r(n) = o + n * P`` for n = 0 to N - 1;
* earliest queue time ``e = r + ARRIVAL_LATE + 8 * (b + 8) + FWD_LATENCY``;
* window length ``L = ceil((8 * (b + 20) + START_GUARD) / 256)`` slots;
* deadline ``d = r + B``;
* slack ``B - (e - r) - L * 256``.

A window starting at slot s is legal when ``s * 256 >= e`` and ``(s + L) *
256 <= d``, both evaluated before reduction modulo the hypercycle. The
window covers slots ``(s + k) mod 31,250`` for k = 0 to L - 1 and may wrap
from slot 31,249 to slot 0. The earliest legal start is ``ceil(e / 256)`` and
the latest is ``floor(d / 256) - L``. ``START_GUARD`` is at most 2,047 ns, so
L is at most 57 and a window touches at most two occupancy words, or three
when it covers all of word 488.

First fit places instance n on each egress port at the smallest legal s
(taken before reduction) whose L slots are all free on that port. Each port
searches on its own, so a multicast stream may start at different slots on
different ports. When any port has no legal free run for any instance, every
window of the stream placed so far is freed and the stream is unplaced. The
next stream then starts.

The priority order is: criticality higher first, then period shorter first,
then slack smaller first, then ID smaller first.

Occupancy word w holds slots 64w to 64w + 63 in bits 0 to 63. Bits 18 to 63
of word 488 do not exist, so a free run that ends at bit 17 of word 488
continues at bit 0 of word 0.

Gate control lists
------------------

A list holds 1 to 256 entries of 64 bits. Entry j starts at its start offset
and ends where entry j + 1 starts. The last entry ends at 8,000,000.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [22:0]
     - start offset in ns from the hypercycle start
   * - [24]
     - hold, the hold level from the entry start
   * - [25]
     - rise, hold rises inside the entry
   * - [54:32]
     - rise offset in ns from the hypercycle start, zero when rise is clear
   * - [63:56]
     - gate states
   * - others
     - zero

The compiler splits the hypercycle into segments at every change of the
port's occupancy and at offset 0. An occupied segment has the port's
scheduled classes open and the other classes closed, and hold set. A free
segment has the scheduled classes closed and the others open. Each segment
is one entry, in time order. A port with no occupied slot has one free entry
with hold and rise clear.

Hold is released after each run and rises ``HOLD_ADVANCE`` ns before the next
run, taken cyclically. For a free gap from run end ``x`` to the next run start
``y`` (cyclic), the rise is at ``y - HOLD_ADVANCE``. When the gap is
``HOLD_ADVANCE`` ns or shorter, every entry of the gap has hold set and rise
clear. Otherwise the entry of the gap that holds the rise instant has rise
set with that offset, an entry of the gap after the rise has hold set, and an
entry before it has hold and rise clear. A rise later than 64 ns before the
end of its entry moves to 64 ns before the end. A rise then earlier than 64
ns after the start of its entry becomes hold set from the entry start, with
rise clear. A gap that crosses offset 0 is two entries, so a run at slot 0
takes its hold lead from the last entry of the list.

An isolated window costs two entries (its run and the gap after it), and
abutting windows merge into one run. A list with k runs that touch neither
offset 0 nor the hypercycle end has 2k + 1 entries, so 127 isolated windows
fit. A port that needs more than 256 entries rejects the commit with
``F_OVERFLOW`` and its port as index. Exactly 256 entries is legal.

List end owners
~~~~~~~~~~~~~~~

Beside each list the compiler records the stream whose window holds the last
slot (31,249) of the hypercycle, the tail owner, and the stream whose window
holds slot 0, the head owner. Both are kept per port in registers of the bank,
written with the list length and swapped with it. An owner is all zero when no
window holds its slot, and after reset.

.. list-table:: Owner encoding
   :header-rows: 1

   * - Bits
     - Field
   * - [11]
     - valid, a placed window holds the slot
   * - [10:8]
     - class of the stream
   * - [7:0]
     - stream index

The offset is below the period and the bound at most the period, so only the
last instance of a stream, ``N - 1``, can reach the end of the hypercycle. For
every placed stream and egress port the compiler reads that instance's
placement record, alongside the filter table walk. With ``s`` the start slot
of the record and ``L`` the window length, the window is the tail owner when
``s >= 31,250 - L`` and the head owner when ``s > 31,250 - L`` or ``s = 0``.
A head owner is therefore also the tail owner of its list, unless its window
starts at slot 0. A window at slot 0 of an earlier instance is not recorded,
so such a list has no head owner and the scheduled classes take no extension
at a switch to it. Nothing is lost by that, because such a window continues no
window of the old list.

Each port executor compares the tail owner of the active bank with the head
owner of the new bank in a register stage of its own, and the result applies
from the decision of a switch to its boundary. The two match when the tail
owner is valid and all 12 bits are equal.

.. list-table:: Owner signals
   :header-rows: 1
   :widths: 25 25 50

   * - Signal
     - From, to
     - Meaning
   * - ``o_tail``, ``o_head``
     - compiler, banks
     - owners of the list just compiled, per port, valid with ``o_done``
   * - ``o_rec_en``, ``o_rec_addr``
     - compiler, banks
     - shadow placement record reads, one cycle latency, shared with the
       allocator, which is idle during the compile
   * - ``o_act_tail``
     - banks, port executor
     - tail owner of the active bank
   * - ``o_new_head``
     - banks, port executor
     - head owner of the shadow bank, the new list while a switch is pending

Performance
-----------

``COMMIT_CYCLES`` counts the cycles after the setup phase X of the ``COMMIT``
write and before cycle X + ``COMMIT_CYCLES`` + 1, in which the commit is
accepted or rejected. The 528 cycles of the switchover count from that cycle,
and ``STATUS`` and ``IRQ_STATUS`` show the result from cycle X +
``COMMIT_CYCLES`` + 2, in which ``STATUS.busy`` is low. The phases run one
after the other, and only the occupancy clear overlaps another phase, the
priority sort. The tables below give the cycles of each phase as a function
of the list, so that you can bound the commit time of your own list. S is
``STREAMS`` and n the number of valid entries, which the merge sort takes in
ceil(log2 n) passes.

.. list-table:: Full commit
   :header-rows: 1
   :widths: 30 35 35

   * - Phase
     - Cycles
     - Rate
   * - Validation with CRC
     - S + 9
     - one entry per cycle
   * - ID sort and duplicate check
     - at most ceil(log2 n) * (n + 10) + 2
     - one item per cycle in each merge pass
   * - Priority key pass
     - S + 10
     - one entry per cycle
   * - Priority sort and occupancy clear
     - the larger of the ID sort time and 493
     - the clear writes one word per cycle on every port
   * - Placement with rollback
     - 2 + the sum over valid streams of (14 + the sum over instances of (W + 6 + R))
     - one occupancy word per cycle on every egress port
   * - Compile of eight lists and the filter table
     - at most 507 + the sum of (c - 1) over the words with c > 1 segment starts, on the
       slowest port
     - one word or one segment start per cycle, the filter table alongside
   * - Arming
     - 1
     -

W is the number of occupancy words that the search of one instance reads. It
counts from the word that holds the earliest legal start to the word that
holds the end of the placed window, or the end of the latest legal window when
no run fits, and word 488 counts as one word. All egress ports search at the
same time, so W is taken on the port that reads the most words. R is the time
to write the window on the slowest port, 3 cycles when it lies in one word, 4
in two words and 6 in three. When an instance finds no run on some port, R is replaced by the
rollback, 1 + the sum of (v + 3) over the windows on the longest undo log,
where v is the number of words that a window touches, and the stream ends
there. A stream that fails in its instance k therefore rolls back k windows on
every egress port at 4 to 7 cycles each.

.. list-table:: Incremental commit
   :header-rows: 1
   :widths: 30 35 35

   * - Phase
     - Cycles
     - Rate
   * - Validation with CRC
     - S + 10
     - one entry per cycle
   * - Align
     - S + 15 * A + 4, plus one cycle for each record read of the ingress filter
     - one stream skipped or one record copied per cycle on every port
   * - Add
     - 14 + the sum over instances of (W + 6 + R)
     - as placement
   * - Remove
     - 4 + the sum over instances of (4 + R)
     - one record read and one window cleared on every egress port
   * - Restore after ``F_OVERFLOW``
     - at most 5 + the sum over instances of (4 + R), for an add as for a
       remove
     - one record read and one window cleared or set on every egress port
   * - Compile
     - as for a full commit
     -
   * - Arming
     - 1
     -

A is the number of placed streams whose records were written since the last
align. It counts every placed stream after a full commit, the added stream
after an add and no stream after a remove. The ingress filter reads the
active records only for a passed stream frame, and it delays the align by at
most one cycle for every passed stream frame whose records it reads during the align.
A stream passes at most one frame per instance, and the gates of two
instances of one stream lie more than 360 us apart while an align takes less
than 10 us, so the delay is at most ``STREAMS`` cycles.

The formulas are largest for 256 streams of 500 us with 16 instances each and
a bound equal to the period, 64-byte frames, and ``ARRIVAL_LATE`` and
``FWD_LATENCY`` at 0, so that the legal range of every instance spans 33
words. Suppose that every instance read its whole range, that every window
took the longest write (two words, and three for the one window of a stream
that covers word 488), and that every stream failed in its last instance with
15 windows to roll back. Placement would then take 199,170 cycles and the full
commit 204,724 cycles. Without a restore, the largest incremental commit
follows a full commit of 255 such streams and takes 5,892 cycles for an add
that fails in its last instance and 5,248 cycles for a remove. A restore after
``F_OVERFLOW`` adds at most 135 cycles to an add or remove of such a stream. No
list reaches these sums, because the first streams of a list meet empty ports
and the load ceiling keeps the ports from being overbooked, but they bound
every list below the targets of 250,000 and 8,000 cycles.

The commit time tests build the longest lists that the first fit allows. With
``ARRIVAL_LATE`` and ``FWD_LATENCY`` at 65,535, the legal ranges of two
instances of a 500 us stream leave a gap of at least 515 slots between them.
Apart from the blockers, every list below uses 500 us streams from port 0 to
ports 1 to 7 with a bound equal to the period, and instance 15 of its first
background stream starts at slot 0.

.. list-table:: Commit time lists
   :header-rows: 1
   :widths: 25 45 30

   * - Test
     - List
     - Phase it loads
   * - ``perf_full_worst_scan``
     - 84 background streams of 484 bytes fill each period in eight runs
       with one free slot between them. 172 staircase streams of 64 bytes
       follow, each released three slots after the one before, so every
       staircase instance reads the whole background before its window. Every
       port from 1 to 7 ends with exactly 256 entries.
     - validation, both sorts, placement, compile of 256 entries
   * - ``perf_full_worst_rollback``
     - The scan list with its last three staircase streams replaced by three
       8 ms blockers of 1,522 bytes on port 7 over the staircase of the last
       period. From step 148 on, 21 steps find no run on port 7 in instance 15
       and roll back 15 windows on each of 7 ports.
     - rollback
   * - ``perf_incr_worst_add``
     - The scan list without its last step, 255 streams and 4,080 instances
       with 256 entries on every port from 1 to 7, committed in full. The last
       step is then added, and each of its 16 instances reads the whole
       background on 7 ports.
     - align of 255 streams, search
   * - ``perf_incr_worst_remove``
     - The same 255 streams, then the last of them is removed.
     - align of 255 streams, remove

Each test fails when ``COMMIT_CYCLES`` is above its target or above the sum of
the formulas evaluated on the reference model's placement.

Filter table and placement records
----------------------------------

The filter table has one 64-bit entry per stream.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [0]
     - active: descriptor valid and stream placed
   * - [3:1]
     - ingress port
   * - [11:4]
     - egress mask
   * - [14:12]
     - class
   * - [25:15]
     - frame bytes
   * - [48:26]
     - offset in ns
   * - [51:49]
     - period code k, period 500 us times 2^k
   * - others
     - zero

An inactive entry is all zero. Each port has a placement record per (stream,
instance), at record index ``16 * stream + instance``, holding the window's
start slot in bits [14:0]. Records are defined only for placed streams, their
egress ports and their instances.

Read-back
---------

A write to ``RB_ADDR`` reads one word and completes when ``RB_DATA`` holds it.
GCL, filter table and record reads return the shadow bank, which after a
switch holds the previous schedule until the next commit. Read-back never
delays an executor or the filter. A read-back of a shadow GCL waits while a
port executor fetches from it, and a read-back of a shadow placement record
waits while the filter reads the previous schedule's records after a switch or
the pending schedule's records while a switch is decided (see the ingress
filter section).

A read of targets 0 to 2 returns the bank that is shadow in the cycle in which
its RAM read is made, and the word is held in ``RB_DATA`` across a later
switch. Because ``STATUS.decided`` rises at least ``SWITCH_MARGIN`` ns before
the switch unless time steps forward, an ``RB_ADDR`` write accepted while
``STATUS.decided`` is low returns the shadow bank of its own cycle. One accepted while
``STATUS.decided`` is set can return the pending or the previous schedule, so
read lists and records back only while no switch is decided.

.. list-table::
   :header-rows: 1

   * - Target
     - Content
     - Index
     - Data
   * - 0
     - shadow GCL of port
     - entry
     - ``RB_DATA[0]`` bits [31:0], ``RB_DATA[1]`` bits [63:32]
   * - 1
     - shadow filter table
     - stream
     - as target 0
   * - 2
     - shadow placement record of port
     - 16 * stream + instance
     - ``RB_DATA[0]`` [14:0]
   * - 3
     - filter counters
     - stream
     - ``RB_DATA[0..6]`` counters, ``RB_DATA[7]`` state

Targets 0 to 2 are refused with ``ERR_BUSY`` while a commit is computed.
A write with another target completes at once and clears ``RB_DATA``.

Switchover
----------

A commit carries an 80-bit change time C (``CHANGE_SEC``, ``CHANGE_NS``). A
*boundary* is an instant whose ns field equals ``BASE_NS`` modulo 8,000,000.
The switch happens at the first boundary B with B at or after C whose
*decision point*, ``SWITCH_MARGIN`` ns before B, is at or after the cycle in
which the commit was accepted. The decision is taken in the first output cycle
whose position is at least ``8,000,000 - SWITCH_MARGIN``, also inside a
resynchronization and before the first switch, and ``STATUS.decided`` then
rises. A forward step that lands in that stretch before B decides in the first
output cycle after the step, or in the last cycle ahead of the step where the
first one after it already holds B. After a rise of ``i_ptp_valid`` into that
stretch the decision follows once the resynchronization has recomputed the
start of the hypercycle, at most 10 cycles later, or at most 16 cycles later
where the rise took the time past B. The block needs 528 cycles
after the acceptance to reduce the change time, fetch the first entries of the
new lists and find their hold leads, so a commit accepted less than 528 cycles
before that cycle waits for the next boundary. If B is later than the first
boundary at or after C, the switch is late: ``LATE_COUNT`` counts and
``IRQ_STATUS[3]`` is set. In the output cycle that holds B, every port's list,
the placement records and the filter table become active together,
``STATUS.pending`` and ``STATUS.decided`` fall, ``STATUS.active`` rises,
``SWITCH_COUNT`` counts and ``IRQ_STATUS[2]`` is set. A backward time step
never undoes a switch.

Between the decision and the boundary each port drives hold as its old list's
hold OR the new list's lead. An entry asks for hold from its start when its
hold bit is set, and from the later of its start and its rise offset when its
rise bit is set and that instant lies before the entry ends. The lead covers
the new list's final hold run, which is the stretch that ends at 8,000,000 and
in which the list asks for hold without a break. It is taken only when entry 0
also asks for hold at offset 0, so that the run goes on across the boundary.
The lead is set from position H up to the boundary, where H is the start of
that run or ``8,000,000 - SWITCH_MARGIN``, whichever is later, and it stays
clear when the list has no such run. Hold requests of the new list before its
final run are not driven, because they belong to its windows in a hypercycle
that still runs on the old list. Hold is therefore at least what the new list
asks for in its final run, however many entries the run spans, and preemptable
traffic continues between the new list's earlier windows for any
``SWITCH_MARGIN``.
The time until a gate group closes is capped at the distance to the boundary.
The cap of the port's scheduled classes is extended by the time for which
entry 0 of the new list keeps them open only when the window that holds the
last slot of the active list and the window that holds slot 0 of the new list
belong to the same stream, with the same stream index and class (see list end
owners), because only then does a window go on across the switch. Otherwise a
frame that ran past the boundary would end in the window of another stream.
The classes that the port does not schedule are capped at the distance to the
boundary plus the time for which entry 0 of the new list keeps them open,
which is zero when entry 0 closes them. They take no extension when the new
list schedules one of them on the port, because they share one time until
close, and a frame of that class that ran past the boundary could reach a
window that the new list gives to a stream of its class. No class takes an
extension at the first switch after reset. Until that switch no class of the
port counts as scheduled, so every class is capped at the distance to the
boundary, with the default gate register and hold released as the old state.

The decision, the late flag and the switch follow the time of the output
cycles as defined under time and gate execution, so in holdover they use the
extrapolated time, and a switch whose boundary falls in holdover takes place
in the cycle that holds the extrapolated boundary. The time inputs are
ignored while ``i_ptp_valid`` is low.

Once decided, a switch is bound to its boundary B as a full PTP time. It
takes place in the output cycle that holds B, the cycle k with ``t(k) <= B <
t(k+1)``, and in no other. After a backward step, or when ``i_ptp_valid``
rises again with an earlier time, the switch stays decided and
``STATUS.decided`` stays set until the time reaches B again, however many
boundaries of the same position pass on the way. A forward step that carries
the time past B switches in the last output cycle before the step, which holds
B, and a step that lands exactly on B switches in the first cycle after the
step, whose time is B. The lead and the cap of the previous paragraphs apply
only in the hypercycle that ends at B.

The lists, the placement records and the filter table always swap in that
cycle, once and together. Where the outputs run on exact time, every port
also moves to entry 0 of its new list in that cycle. Where the cycle falls in
a resynchronization, or is the last cycle before a step, the gates and hold
keep their state until the resynchronization ends, and its lookup reads the
new lists. When B falls after the lookup of a resynchronization has started,
the lookup starts again on the new lists. A backward step from after the
switch does not repeat it.

A forward step can also carry a commit that was accepted at least 528 cycles
earlier and is not yet decided from before its decision point to past its
boundary B. The switch is then decided in the output cycle before the last one
ahead of the step, with ``STATUS.decided`` set for that one cycle, and takes
place in the last cycle ahead of the step, which holds B. The same holds when
that last cycle is the first cycle whose position is in the window, so the
decision then falls in the cycle before the window. It is late only when B is
later than the first boundary at or after C. A commit whose decision
point in the current hypercycle has already passed waits for the decision of a
later boundary. A rise of ``i_ptp_valid`` carries no commit that is not yet
decided, so such a commit waits for a later boundary and counts as late.

The boundary B of a commit is fixed in PTP time when the commit is accepted.
The time of the acceptance is the time of the output cycle that follows the
clock cycle in which the commit is accepted. Where the time is then not valid,
the outputs are resynchronizing or that output cycle lies within 256 ns of a
boundary, B is found from the time of the output cycles that follow instead,
so a backward step within 16 input cycles after the acceptance can then leave B
one or more hypercycles early. While the commit is pending and not decided, B
only moves forward. When the time of the output cycles passes the decision
point of B before the commit is armed, B moves to the next boundary. When the
time passes B itself without a switch, by a step that carries no commit or a
rise of ``i_ptp_valid``, B moves to the end of the hypercycle that holds the
time, and a time in the window of that boundary is decided there as a
landing. The block takes this move from the recomputed start of the
hypercycle and waits 5 cycles after it before it decides, so the decision can
fall up to 4 output cycles after the first cycle of the window where the move
comes less than 5 cycles before it. For the same reason a forward step
presented within 17 input cycles after the input cycle in which the time
passed B without a switch may not carry the commit. One that is not carried
waits for the decision of a later boundary and counts as late. A backward
step never moves B back, so after a backward step the commit is decided only
in the window of its own B, however many boundaries of the same position the
time passes on the way. The window of B is the stretch from position
``8,000,000 - SWITCH_MARGIN`` to B in the hypercycle that ends at B, and the
decision, the landing of a step, the carry and the late flag of the previous
paragraphs all refer to this B. A switch happens only in the output cycle
that holds B.

Time and gate execution
-----------------------

The PTP time presented in cycle c holds at the outputs in cycle c +
``TIME_LEAD``. Write t(k) for the time of output cycle k. An output cycle
holds scheduled time T when ``t(k) <= T < t(k+1)``. Every gate edge, hold
edge and the switch appear in exactly the cycle that holds their scheduled
time.

The hypercycle position of t is ``(t.ns - BASE_NS) mod 8,000,000``, with the
ns difference taken modulo 10^9. The block takes the per-cycle increment
from the ns field, allowing the rollover into the next second. A
resynchronization starts when the increment lies outside ``INC_RANGE``, when
the seconds field changes other than with that rollover, when ``BASE_NS``
is written, when ``i_ptp_valid`` rises, and after reset once time is valid.
Steps count in ``STEP_COUNT``. A resynchronization recomputes the position
and looks up the active entry on every port. From the last output cycle ahead
of a step or a rise of ``i_ptp_valid`` (c + ``TIME_LEAD`` - 1 for one
presented in cycle c), and from the cycle after the setup phase of a
``BASE_NS`` write, the gates and hold keep their state and both times until
close read zero until the resynchronization ends, so no express frame is
chosen. A ``BASE_NS`` write before time is first valid after reset does not
freeze the outputs, which follow the rule for no valid time given below.
Each port resumes its exact gates, hold and times until close when its own
lookup ends, at most two cycles before ``o_cur_slot_valid`` rises. A
window that opens less than ``HOLD_ADVANCE`` after a resynchronization ends
has a shorter hold lead. While a preemptable frame is in progress, a
scheduled express frame there waits until hold has been high for
``HOLD_ADVANCE``, so it starts late within ``START_GUARD`` or is withdrawn by
the queue manager. The
resynchronization ends at most 64 cycles after the step appears at the input,
or 128 cycles when a switch restarts its lookup, so every edge is back in its
exact cycle within two slots. ``STATUS.synced``
is set while no resynchronization is in progress and time is valid or in
holdover.

While ``i_ptp_valid`` is low after time was valid, the position advances by
``NOMINAL_INC`` per cycle for up to ``HOLDOVER`` cycles
(``STATUS.holdover``). In holdover the time of output cycle k is ``t(k) =
t(v) + (k - v) * NOMINAL_INC / 2^24`` ns, where v is the last output cycle
with valid time. An edge or boundary at T appears in the cycle with ``t(k) <=
T < t(k+1)``, the time until a gate closes counts from the first whole ns at
or after t(k), and the decision and ``o_cur_slot`` use the whole ns at or
below t(k). With no valid time since reset, the block is neither synced nor
in holdover and every port drives its default gate states. After that every
port drives its safe gate states with hold released, ``STATUS.safe`` is
set and ``IRQ_STATUS[4]`` is set, until time is valid again and a
resynchronization ends.

Before the first switch after reset every port drives its default gate states
with hold released. ``o_cur_slot`` is ``floor(position / 256)`` of the
output cycle.

Time until close
~~~~~~~~~~~~~~~~

Each port executor gives transmission selection one time until close for the
classes that the port schedules and one for the other classes. A group is
open in an entry when the entry opens any class of the group. The executor
keeps the current entry and the three entries after it, and for each group it
holds the close offsets below. An offset is a time in ns, saturated at 65,536,
which means that the group does not close within the entries held.

.. list-table:: Close offsets of a gate group
   :header-rows: 1
   :widths: 22 78

   * - Offset
     - Meaning
   * - current
     - Time from the start of the next entry to the first entry start, from
       that one on, at which the group is closed. It applies while the
       current entry runs on.
   * - next
     - Time from the start of the next entry to the first later entry start
       at which the group is closed. It applies in the cycle in which the
       next entry starts.
   * - second
     - Time from the start of the entry after the next to the first entry
       start, from that one on, at which the group is closed. It becomes the
       current offset when the next entry starts.
   * - capped current, next and second
     - The same offsets, each no larger than the time from its starting
       entry to the boundary plus the extension of the group given under
       switchover. They apply from the decision of a switch to its boundary.

The time until close of an output cycle is zero while the group is closed in
the entry that runs in it. Otherwise it is the time until the start of the
next entry plus the offset that applies, and it reads 65,535 when that sum
reaches 65,536 ns. In the output cycle of a switch it is the distance to the
boundary plus the length of entry 0 of the new list plus the new list's
current offset.

Transmission selection
----------------------

Each port starts at most one frame per cycle by raising one bit of
``o_q_pop``, and ``o_tx_express`` says whether it goes to the express
channel. A class is express when its bit in ``PORT_CFG.express`` is set.
Express classes and the default and safe gates come from the live
``PORT_CFG``, and the scheduled classes from the active schedule's commit.
Selection is pipelined. The queue heads (``i_q_valid``, ``i_q_len``) of cycle
k - 2 are registered, the frame is chosen in cycle k - 1 from them and from
the gate states, hold, time until close and MAC merge busy signals of cycle
k - 1, and ``o_q_pop`` and ``o_tx_express`` rise in cycle k from a register.
The conditions below are those of cycle k - 1 for a pop in cycle k.

An express frame of class c starts when its head was valid, its gate is
open, ``i_mm_exp_busy`` is low, no express frame was started in the two
cycles before cycle k, and ``8 * (bytes + 20)`` ns is at most the time until
its gate closes as it stands at the first bit, at the end of cycle k. That
time is the time until close of cycle k - 1 less the lengths in ns of cycles
k - 1 and k, so a frame that passes the check ends at or before the close.
While a preemptable frame is in progress, an express frame can wait for its
non-preemptable remainder, so the check then needs ``8 * (bytes + 20) +
HOLD_ADVANCE`` ns instead. ``HOLD_ADVANCE`` is here the value of the active
lists, and from the decision of a switch to its boundary the larger of the
values of the active and the new lists. A preemptable frame is in progress in
cycle k - 1 when ``i_mm_pre_busy`` is high in it or a preemptable frame was
started in cycle k - 1 or k - 2.

A scheduled class takes no allowance while ``o_hold`` is high in cycle k - 1.
Instead, while a preemptable frame is in progress, it does not start until
hold has been high for ``HOLD_ADVANCE``, here the value of the active lists,
or from the decision of a switch to its boundary the smaller of the two
values. With ``o_hold`` high from cycle j through cycle k - 1, that is when
``t(k) - t(j) >= HOLD_ADVANCE``, where a cycle with a step counts the
increment that the block takes for it, ``NOMINAL_INC`` rounded down. A window
with its full hold lead therefore starts its frame as it would without the
wait. A window whose hold rose later, as after a resynchronization, keeps its
frame back for at most ``START_GUARD``, after which the queue manager
withdraws it. The wait relies on the MAC merge sublayer holding a preemptable
frame from ``HOLD_ADVANCE`` after hold rises, which you must allow for when
you choose ``HOLD_ADVANCE``. An allowance would not serve here, because
abutting windows of different streams share one time until close.

The highest class that passes starts. A preemptable frame starts when its
head was valid, its gate is open, ``o_hold`` is low, ``i_mm_pre_busy`` is low, no
preemptable frame was started in the two cycles before cycle k and no express
frame starts in cycle k, highest class first. A preemptable frame needs no
length check because hold preempts it. A class popped in cycle k - 1 or
k - 2 is not popped in cycle k, because its registered head is the one
already started.

In the safe state, and before the first switch after reset is decided, the
time until close is unbounded. From the decision of a switch, the first one
included, to its boundary, the cap given under switchover applies.

The MAC merge sublayer takes a pop at the end of cycle k. When the channel
is free, it sends the first bit of the frame at that edge, at ``t(k+1)``,
and this is the delay that the length check assumes. It must raise the busy
signal of the channel in cycle k + 1 or k + 2, and keep it high until the
channel can take the next frame. Selection starts no frame on a channel in
the two cycles after its own pop, so either latency is safe. Express busy
falls in the first cycle that starts at or after the end of the frame, its
first bit plus ``8 * (bytes + 20)`` ns. Preemptable busy falls after the
last fragment of the frame.

When the gate of the class of an express frame in progress closes in a cycle
in which ``i_mm_exp_busy`` is high, ``OVERRUN_COUNT`` counts once per frame. Note that busy
resolves the end of the frame only to one cycle, so a frame that ends by its
close but after the start of the output cycle that holds the close is
counted as well.

Note that the gates of cycle k can differ from those the decision saw only
where the time until close does not cover it: at the entry into the safe
state, and for a preemptable class, whose gate can close in cycle k while
hold keeps the MAC merge sublayer from starting it.

The queue manager must keep to this handshake:

* A pop in cycle k removes the head that ``i_q_valid`` and ``i_q_len``
  showed in cycle k - 2, at the end of cycle k, and the next head of that
  class is shown from cycle k + 1.
* A head is changed only by a pop. To discard a head that was not started in
  time, the queue manager lowers ``i_q_valid`` of the class and removes the
  frame two cycles later. A pop in those two cycles starts that frame. A
  scheduled frame that must be discarded ``START_GUARD`` ns after its
  eligibility slot is therefore withdrawn two cycles earlier.
* A scheduled frame whose eligibility slot ``o_cur_slot`` first shows in
  cycle j is shown as a head from cycle j + 1 at the latest.

``o_cur_slot`` first shows a slot in the cycle after the one that holds the
slot start, so with this handshake the earliest pop of a scheduled frame
comes in the fourth cycle after the one that holds the gate edge, less than
7.5 ns after it, and its first bit one cycle later. ``START_GUARD`` must
therefore be at least 16 ns, which leaves room for the two cycles of
withdrawal. A commit with a lower value is rejected with ``F_CONFIG``.

Frame dispatch and ingress filter
---------------------------------

Each channel p carries one request per parsed frame with a valid-ready
handshake. A round-robin arbiter takes at most one request every two cycles,
and a waiting channel is served before any other channel is served twice. The
filter takes a frame request only in the first cycle of a two-cycle slot. A
slot that follows a frame request accepted while a switch is decided stays
empty, so in that stretch the filter takes at most one request every four
cycles, which is still several times the rate of eight ports at line rate. The
response appears on ``o_flt_rsp_valid`` of the same channel exactly 22 cycles
after the request was accepted, in request order per channel.

.. list-table:: Drop reasons
   :header-rows: 1

   * - Code
     - Name
     - Cause, in order of precedence
   * - 0
     - ``PASS``
     - 
   * - 1
     - ``UNMATCHED``
     - no stream match and the class is scheduled on any port by the active
       schedule
   * - 2
     - ``INACTIVE``
     - the stream's active filter entry is not active
   * - 3
     - ``BLOCKED``
     - the stream is blocked
   * - 4
     - ``WRONG_PORT``
     - the frame arrived on a port other than the entry's ingress port
   * - 5
     - ``TOO_LONG``
     - length above the entry's frame bytes
   * - 6
     - ``GATE_CLOSED``
     - the stream gate is closed at the SFD time
   * - 7
     - ``DUPLICATE``
     - a frame of the same instance has already passed
   * - 8
     - ``SWITCHED``
     - passed by the old schedule in the decided stretch of a switch with a
       window at or after the boundary, and no window for it in the new
       schedule after the boundary (see below)

A frame without a stream match and of an unscheduled class passes with an
empty egress mask. For a matched frame, let ``h`` be the hypercycle number
within the second and ``q`` the position of the SFD time ``ts``: with ``a =
(ts - BASE_NS) mod 10^9``, ``h = floor(a / 8,000,000)`` and ``q = a mod
8,000,000``. Let ``v = q + ARRIVAL_EARLY - offset``. When v is negative, add
8,000,000 and use hypercycle ``h - 1`` (modulo 125). When v is 8,000,000 or
more, subtract 8,000,000 and use ``h + 1`` (modulo 125). The instance is
``n = floor(v / P)`` and the gate is open when ``v - n * P`` is at most
``ARRIVAL_EARLY + ARRIVAL_LATE``. A frame is a duplicate when the stream's
last passed or switched frame had the same ``(h, n)``.

Every request is answered from one schedule, the one active in the cycle in
which the request is accepted. Its filter table entry, the scheduled classes
of ``PORT_CFG``, ``ARRIVAL_EARLY`` and ``ARRIVAL_LATE`` as latched by that
schedule's commit, and the placement records of its eligibility slots all come
from that schedule. A request accepted before the output cycle in which a switch
takes place is therefore answered from the previous schedule,
although its response appears up to 21 cycles after the switch, and a request
accepted in that cycle or later from the new one. Before the first switch
after reset no schedule is active, so every matched frame drops as
``INACTIVE`` and no class counts as scheduled for ``UNMATCHED``.

The latched values of a commit become the active ones only at its switch. A
``COMMIT`` write changes only the values of the next schedule, so a write in
the cycle after a switch does not alter the values that a request accepted
before the switch still uses. The live registers are sampled as follows:
``BASE_NS`` in the cycle in which the request is accepted, and
``BLOCK_THRESHOLD`` 19 cycles after it, when its violation is counted.

The previous schedule's placement records stay in the shadow bank, and the
filter reads them up to 19 cycles after the output cycle of the switch. The
commit sequencer starts no placement, and so writes no placement record, in
the ``FLT_REC_LAG + 1`` = 20 cycles after the output cycle of a switch,
whatever the commit mode and the size. A commit that reaches placement sooner
waits, which adds at most 20 cycles to it.

Frames across a switch
~~~~~~~~~~~~~~~~~~~~~~

After the boundary B of a switch, no passed frame has an eligibility slot that
the new schedule gives to another stream. The rule below applies to every
switch. It matters where a full commit moves a window or any commit removes
one.

A frame request is in the decided stretch when ``STATUS.decided`` is high, or
the switch takes place, in the cycle after its acceptance. Such a request is
answered from the old schedule as above. When that answer is a pass, the
filter also finds whether a window of the frame starts at or after B, on any
egress port. For instance n of the old schedule, with release ``r = offset +
n * P``, the window lies at or after B when the instance belongs to the next
hypercycle (v was 8,000,000 or more above), or when it belongs to the
hypercycle of the SFD time and its start slot s has ``s * 256 < r``, that is,
the window wrapped past the end of the hypercycle. An instance of the previous
hypercycle has its windows before B.

A pass with a window at or after B is answered from the new schedule instead.
The frame passes when the new filter entry is active, its ingress port is the
channel, the length is at most its frame bytes, the stream gate of the new
offset, period, ``ARRIVAL_EARLY`` and ``ARRIVAL_LATE`` is open at the SFD
time, and every window of the new instance lies at or after B by the same
test. The response then carries the egress mask, class and eligibility slots
of the new schedule. Otherwise the frame drops as ``SWITCHED``. Either way the
frame counts as the last passed frame of its old instance, so a second frame
of that instance is a duplicate, and it is never a violation. The test takes
B as the end of the hypercycle that holds the SFD time, so it assumes that
the switch takes place at its boundary and that the SFD time lies within that
hypercycle.

The rule therefore reaches two kinds of frames: a frame of the last instance
of a hypercycle whose window wraps past the end of the hypercycle, and a frame
that arrives up to ``ARRIVAL_EARLY`` before the release of an instance at the
start of the next hypercycle. A frame accepted before the decision keeps its
old slots, even where its window lies at or after B. A window starts at most
the stream's bound after its release, the release lies at most
``ARRIVAL_EARLY`` after the SFD time, and the decision comes at least
``SWITCH_MARGIN`` ns before B. Such a frame therefore exists only for a stream
whose bound plus ``ARRIVAL_EARLY`` exceeds ``SWITCH_MARGIN``, and you avoid it
by keeping every bound at or below ``SWITCH_MARGIN`` less ``ARRIVAL_EARLY``. In the decided stretch the filter reads
placement records of the pending schedule, which nothing else writes then.

Reasons 3 and 5 to 7 count as violations. A wrong-port frame counts only in
its own counter and never toward the block, so a babbler on another port
cannot block a healthy stream. When a stream's violation count reaches
``BLOCK_THRESHOLD`` it is blocked and ``IRQ_STATUS[5]`` is set, until you
write its index to ``UNBLOCK``. A switch does not clear blocks.

Requests and ``UNBLOCK`` writes meet on one stream in the order of their
cycles. An ``UNBLOCK`` write reaches the filter in the cycle after its setup
phase. Every request accepted up to and including that cycle is counted first,
even if its violation count or block is written after the ``UNBLOCK`` cycle,
and the ``UNBLOCK`` then clears both. Every request accepted later sees the
stream unblocked.

A passed matched frame carries its egress mask, its class, and for every
egress port p the eligibility slot, which is the start slot of the active
placement record of (stream, n) on port p. The queue manager appends the
frame to its class queue when ``o_cur_slot`` reaches that slot. The queue
manager must discard, and count, a scheduled frame that has not started
within ``START_GUARD`` ns of its eligibility slot, including a slot skipped
by a time step or by a switch, so that a stranded frame never takes a later
window.

Counter read-back (target 3) gives, per stream, ``RB_DATA[0]`` passes and
``RB_DATA[1..6]`` drops for reasons 2 to 7, 32 bits each and wrapping, and
``RB_DATA[7]`` with the violation count in [7:0], the block flag in [8] and the
``SWITCHED`` drops in [19:9], 11 bits and wrapping.
The violation count stops at 255.
A counter read-back counts every request accepted up to and including the
cycle after the setup phase of its ``RB_ADDR`` write, and none accepted later.

During the sweep after reset every counter reads zero. A counter read-back
then completes without waiting for the sweep and returns zero, and an
``UNBLOCK`` write has no effect, because the sweep clears every block.

A reset discards every request in the filter. When ``i_rst_n`` is low in any
cycle after the acceptance of a request and up to its response, no response
appears for it.

Interrupt
---------

``o_irq`` is high while any bit of ``IRQ_STATUS`` AND ``IRQ_ENABLE`` is set.
Writing 1 to a bit of ``IRQ_STATUS`` clears it. When an event and the clear
meet in one cycle, the event wins.

FRER unit interface specification
=================================

``sag_frer_top`` is the frame replication and elimination unit of the
switch, after IEEE 802.1CB-2017 (Frame Replication and Elimination for
Reliability), clause 7.4, for a relay system. It works on frame descriptors.
For each frame the parser identifies the stream, decodes the R-TAG if there is
one, and sends one request on its ingress port's channel. The unit answers
with what to do: pass or drop, the sequence number that the frame carries on,
the egress ports to which it is replicated, and the ports on which it leaves
with an R-TAG. The queue manager and the egress frame editor act on the
answer. Stream identification and the frame editing are outside the unit.

The unit builds sequence generation, sequence recovery with the vector and
the match recovery algorithms, the recovery timeout, latent error detection,
stream splitting and the sequence encode decision. Individual recovery, HSR
and PRP are not built. The unit is used alone and has no signal to or from
``sag_top``. Its package is ``sag_frer_pkg`` and its file list is
``rtl/sag_frer.f``.

Parameters and constants
------------------------

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - ``PORTS``
     - 8 (2 to 8 legal)
     - request channels, one per ingress port, and width of the egress masks
   * - ``STREAMS``
     - 256 (16 is also legal)
     - stream handles, each with its own configuration, state and counters
   * - ``SEQ_W``
     - 16
     - sequence number width, numbers are modulo 65,536
   * - ``HISTORY_MAX``
     - 32
     - longest vector recovery history, the shortest is 2
   * - ``OP_WRITE_LAG``
     - 7
     - cycles from an operation's issue to its write-back
   * - ``OP_ANSWER_LAG``
     - 8
     - cycles from an operation's issue to its answer on the response port
   * - ``TICK_CYCLES_MIN``
     - 4,096
     - smallest legal ``TICK_CYCLES``

A handle is ``$clog2(STREAMS)`` bits wide at the ports (8 at full size).

Clock and reset
---------------

The unit has one clock, ``i_clk`` (533 MHz), and one synchronous active-low
reset, ``i_rst_n``. Every output takes its reset value at the first rising
edge at which ``i_rst_n`` is low and keeps it while ``i_rst_n`` is low. In
such a cycle ``o_pready`` and every ``o_req_ready`` are low, no answer is
given, and a handshake transfers nothing.

After reset the APB slave accepts a transfer in the first cycle. The unit then
runs its initialisation walk, which writes every stream in one cycle each:
mode off, the configuration all zero, the state of a SequenceRecoveryReset
(below) with every other state field zero, and every counter zero. The walk
takes ``STREAMS`` cycles. ``STATUS.INIT_DONE`` rises when it ends, and every
request channel becomes ready in the same cycle, at most 300 cycles after
``i_rst_n`` rises. Until then a ``CMD`` write is refused with ``BUSY``.

A reset in mid-traffic loses every stream's configuration, state and
counters, the global counter, and the answers to requests in flight. A
requester recognises a lost answer because every answer echoes its request's
tag. Register values return to their reset values.

Ports
-----

``[P]`` marks one element per channel. Every output is driven by a flop.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction and width
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in, 1
     - clock and synchronous active-low reset
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in, 1
     - APB4 control
   * - ``i_paddr``
     - in, 12
     - byte address, bits [1:0] ignored
   * - ``i_pwdata``, ``o_prdata``
     - in and out, 32
     - APB4 data
   * - ``i_pstrb``
     - in, 4
     - write strobes, a write needs ``4'hf``
   * - ``i_pprot``
     - in, 3
     - ignored
   * - ``o_pready``, ``o_pslverr``
     - out, 1
     - APB4 response
   * - ``o_irq``
     - out, 1
     - interrupt, high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero
   * - ``i_req_valid[P]``, ``o_req_ready[P]``
     - in and out, 1 each
     - request handshake
   * - ``i_req_tag[P]``
     - in, 8
     - requester tag, echoed by the answer
   * - ``i_req_stream[P]``
     - in, handle width
     - stream handle
   * - ``i_req_has_seq[P]``
     - in, 1
     - the frame carries an R-TAG
   * - ``i_req_seq[P]``
     - in, 16
     - the R-TAG's sequence number, ignored without an R-TAG
   * - ``o_rsp_valid[P]``
     - out, 1
     - an answer in this cycle, no back-pressure
   * - ``o_rsp_tag[P]``
     - out, 8
     - the request's tag
   * - ``o_rsp_pass[P]``
     - out, 1
     - forward the frame (1) or drop it (0)
   * - ``o_rsp_edit[P]``
     - out, 1
     - the editor applies the fields below (1) or leaves the frame as it came
       (0)
   * - ``o_rsp_seq[P]``
     - out, 16
     - the sequence number the frame carries on
   * - ``o_rsp_split[P]``
     - out, ``PORTS``
     - egress ports of the replicated frame, zero leaves the choice to the
       forwarding
   * - ``o_rsp_rtag[P]``
     - out, ``PORTS``
     - egress ports on which the frame leaves with an R-TAG carrying
       ``o_rsp_seq``, on other ports any R-TAG is removed
   * - ``o_rsp_reason[P]``
     - out, 3
     - why (``frer_reason_e``)

Requests and answers
--------------------

Each channel holds at most one request. ``o_req_ready`` is high while the
channel is empty, and a request is accepted in a cycle in which
``i_req_valid`` and ``o_req_ready`` are both high. Once it raises
``i_req_valid``, the requester keeps it high and the request fields steady
until the request is accepted. To recognise the answers that a reset of the unit
has lost, the requester numbers its requests with consecutive tags, keeps
counting across the reset, pairs each answer with the outstanding request
whose tag it echoes, and drops every older outstanding request as lost. Fewer
than 256 requests may be outstanding on one channel, counted from the oldest
unanswered one, so that no tag is in use twice. ``o_req_ready`` is low from
the next cycle until the request's operation has issued, and high again in
the cycle after the issue. Every accepted request gets exactly one answer on
its own channel's response port, in request order, unless a reset comes
first. ``o_rsp_pass``, ``o_rsp_edit``, ``o_rsp_seq``, ``o_rsp_split``,
``o_rsp_rtag`` and ``o_rsp_reason`` are zero in a cycle without an answer.

.. list-table:: Answers
   :header-rows: 1

   * - Case
     - pass
     - edit
     - seq
     - split
     - rtag
     - reason
   * - stream in off mode
     - 1
     - 0
     - 0
     - 0
     - 0
     - ``RSN_OFF``
   * - generate mode, tagged or not
     - 1
     - 1
     - ``GenSeqNum``
     - split mask
     - tag mask
     - ``RSN_GENERATED``
   * - recover mode, passed by the algorithm
     - 1
     - 1
     - received number
     - split mask
     - tag mask
     - ``RSN_PASSED``
   * - recover mode, no R-TAG, ``TAKE_NO_SEQ`` set
     - 1
     - 0
     - 0
     - 0
     - 0
     - ``RSN_TAGLESS_PASS``
   * - recover mode, duplicate
     - 0
     - 0
     - 0
     - 0
     - 0
     - ``RSN_DUPLICATE``
   * - recover mode, vector algorithm, outside the history window
     - 0
     - 0
     - 0
     - 0
     - 0
     - ``RSN_ROGUE``
   * - recover mode, no R-TAG, ``TAKE_NO_SEQ`` clear
     - 0
     - 0
     - 0
     - 0
     - 0
     - ``RSN_TAGLESS_DROP``

Only bits below ``PORTS`` of the split and tag masks exist.

Stream configuration
--------------------

A stream's configuration is written from the four staging words
``CFG0`` to ``CFG3`` by the write-configuration command. It reads back in
``RB0`` to ``RB3`` in the same layout. Reserved bits and mask bits at and above
``PORTS`` are ignored and read as zero.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning and legal range
   * - ``CFG0``
     - [1:0]
     - ``MODE``
     - 0 off, 1 generate, 2 recover, 3 refused
   * - ``CFG0``
     - [2]
     - ``ALG``
     - 0 vector recovery, 1 match recovery
   * - ``CFG0``
     - [3]
     - ``TAKE_NO_SEQ``
     - pass frames without an R-TAG in recover mode (frerSeqRcvyTakeNoSequence)
   * - ``CFG0``
     - [4]
     - ``LATENT_EN``
     - latent error detection
   * - ``CFG0``
     - [13:8]
     - ``HISTORY``
     - vector history length, 2 to 32
   * - ``CFG0``
     - [19:16]
     - ``PATHS``
     - paths for the latent error test, 2 to ``PORTS``
   * - ``CFG1``
     - [7:0]
     - ``SPLIT_MASK``
     - egress ports of a passed frame
   * - ``CFG1``
     - [15:8]
     - ``TAG_MASK``
     - egress ports on which a passed frame carries an R-TAG
   * - ``CFG1``
     - [31:16]
     - ``RESET_TICKS``
     - recovery timeout in ticks, 1 to 65,535
   * - ``CFG2``
     - [15:0]
     - ``LATENT_TEST_TICKS``
     - latent error test period in ticks, 1 to 65,535
   * - ``CFG2``
     - [31:16]
     - ``LATENT_RESET_TICKS``
     - latent error reset period in ticks, 1 to 65,535
   * - ``CFG3``
     - [31:0]
     - ``LATENT_DIFF``
     - largest tolerated latent difference

The ranges are checked when the command is written. ``MODE`` 3 is always
refused. In recover mode ``HISTORY``, ``PATHS`` and ``RESET_TICKS`` must be in
range, and with ``LATENT_EN`` set both latent periods must be in range too. In
off and generate mode the other fields are stored unchecked. A refused
command writes nothing.

Stream state
------------

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - ``ST0`` (``RB4``)
     - [15:0]
     - ``REC_SEQ``
     - RecovSeqNum
   * - ``ST0``
     - [16]
     - ``TAKE_ANY``
     - TakeAny
   * - ``ST0``
     - [17]
     - ``LATENT_ERROR``
     - sticky latent error
   * - ``ST0``
     - [29:24]
     - ``FILL``
     - history positions filled since the last SequenceRecoveryReset, 0 to
       ``HISTORY``
   * - ``ST1`` (``RB5``)
     - [31:0]
     - ``HISTORY_BITS``
     - SequenceHistory, bit 0 stands for ``REC_SEQ`` and bit n for
       ``REC_SEQ`` minus n
   * - ``ST2`` (``RB6``)
     - [15:0]
     - ``REMAINING``
     - RemainingTicks
   * - ``ST2``
     - [31:16]
     - ``GEN_SEQ``
     - GenSeqNum
   * - ``ST3`` (``RB7``)
     - [31:0]
     - ``BASE_DIFF``
     - CurBaseDifference
   * - ``ST4`` (``RB8``)
     - [15:0]
     - ``TEST_COUNT``
     - ticks until the next latent error test
   * - ``ST4``
     - [31:16]
     - ``RESET_COUNT``
     - ticks until the next latent error reset

The counters read back in ``RB9`` to ``RB16`` in this order: passed,
discarded, out of order, rogue, lost, tagless, resets, latent error resets.
Each is 32 bits and wraps.

Sequence generation
-------------------

A frame of a stream in generate mode is passed with ``GenSeqNum`` as its
number, and ``GenSeqNum`` then increments modulo 65,536. An R-TAG already on
the frame is replaced. The passed counter counts it.

Sequence recovery
-----------------

A frame of a stream in recover mode with an R-TAG is decided by the stream's
algorithm. ``delta`` is the received number minus ``REC_SEQ``, modulo 65,536,
read as a signed number from -32,768 to 32,767. ``H`` is ``HISTORY``.
*Passing* a frame increments the passed counter and loads ``REMAINING`` with
``RESET_TICKS``.

A SequenceRecoveryReset sets ``TAKE_ANY``, and clears ``REC_SEQ``,
``HISTORY_BITS``, ``FILL`` and ``REMAINING``.

With ``TAKE_ANY`` set, both algorithms pass the frame, clear ``TAKE_ANY``, set
``REC_SEQ`` to the received number, set ``HISTORY_BITS`` to 1 and ``FILL`` to 1.

Vector recovery, with ``TAKE_ANY`` clear, takes the first case that applies:

.. list-table::
   :header-rows: 1

   * - Case
     - Action
     - Counters
   * - ``delta`` at least ``H``, or at most ``-H``
     - drop as rogue
     - rogue
   * - ``delta`` from ``-(H-1)`` to 0, bit ``-delta`` of the history set
     - drop as duplicate
     - discarded
   * - ``delta`` from ``-(H-1)`` to 0, bit ``-delta`` clear
     - set the bit, pass
     - passed, out of order
   * - ``delta`` from 1 to ``H-1``
     - shift the history up by ``delta``, set bit 0, ``REC_SEQ`` takes the
       number, pass
     - passed, out of order unless ``delta`` is 1, lost

The shift moves history positions ``H-delta`` to ``H-1`` out of the window.
Each such position that is clear and below ``FILL`` counts one lost number.
``FILL`` then becomes the smaller of ``FILL + delta`` and ``H``. So a number
older than the first one accepted after a SequenceRecoveryReset is never
counted as lost, and a number that falls out of the window unseen is counted
exactly once. History bits at and above ``H`` read as zero, and ``FILL``
reads as at most ``H``.

Match recovery, with ``TAKE_ANY`` clear, drops a frame whose ``delta`` is 0 as
a duplicate (discarded), and passes every other frame, setting ``REC_SEQ`` to
its number and counting out of order unless ``delta`` is 1. Match recovery
leaves ``HISTORY_BITS`` and ``FILL`` as they are, apart from the ``TAKE_ANY``
case above, and counts no rogue or lost frames.

A frame without an R-TAG in recover mode counts in the tagless counter only.
It passes if ``TAKE_NO_SEQ`` is set and is dropped otherwise. It changes no
state.

A frame of a stream in off mode changes no stream state or counter, and
increments ``UNCONF_COUNT``.

Ticks and the sweep
-------------------

The tick prescaler counts clock cycles while ``CTRL.TICK_EN`` is set and the
initialisation walk has ended. The count starts in the first cycle in which
both hold, and again in the access cycle of every accepted write of
``TICK_CYCLES`` or ``CTRL``, even one that keeps the value. A sweep starts
``TICK_CYCLES`` cycles after the count starts and every ``TICK_CYCLES``
cycles after that, so a write whose setup phase is in cycle S gives its first
tick in cycle S + 1 + ``TICK_CYCLES``. Clearing ``TICK_EN`` stops further
ticks and lets a running sweep end. A tick in the cycle of the last visit's
write-back is taken, although ``STATUS.SWEEP_BUSY`` reads 1 up to and
including that cycle. At each tick the sweep visits every stream once, in
increasing handle order. A sweep ends when the write-back of its last visit is
done. A tick that comes while a sweep runs is not taken, and sets
``STATUS.OVERRUN`` and ``IRQ_STATUS.OVERRUN``.

The sweep ends within 4,096 cycles of its tick, so an overrun never happens
with a legal ``TICK_CYCLES``, while no channel brings more than one request
per 358 cycles. That is the rate of back-to-back 64-byte frames at 1 Gb/s, so
it holds for every frame that a port can receive. Requests faster than that
are never lost, because the handshake holds them, but with every channel
requesting in every cycle that its ready is high the sweep gets one issue in
ten and can take over 5,000 cycles.

A visit changes only streams in recover mode. The latent steps run whether
``TAKE_ANY`` is set or not. In that order it does:

#. Recovery timeout. With ``TAKE_ANY`` clear, a ``REMAINING`` of zero performs
   a SequenceRecoveryReset and counts a reset, and any other value is
   decremented. With ``TAKE_ANY`` set nothing happens. A stream therefore
   resets at the visit that follows the one that took ``REMAINING`` to zero,
   between ``RESET_TICKS`` and ``RESET_TICKS`` + 1 ticks after its last
   passed frame.
#. Latent error test, with ``LATENT_EN`` set. A ``TEST_COUNT`` of 0 or 1
   runs the test and reloads ``LATENT_TEST_TICKS``, any other value is
   decremented.
#. Latent error reset, with ``LATENT_EN`` set. A ``RESET_COUNT`` of 0 or 1
   performs a LatentErrorReset, counts a latent error reset and reloads
   ``LATENT_RESET_TICKS``, any other value is decremented.

Latent error detection
----------------------

``V`` is (``PATHS`` - 1) times the passed counter, minus the discarded
counter, modulo 2^32. A LatentErrorReset sets ``BASE_DIFF`` to ``V``. The test
takes ``BASE_DIFF - V`` modulo 2^32 as a signed 32-bit number and fails when
its magnitude is larger than ``LATENT_DIFF`` (the magnitude of -2^31 is 2^31).
A failed test sets the stream's ``LATENT_ERROR``, sets
``IRQ_STATUS.LATENT`` and writes the handle to ``LATENT_STREAM``.

On a healthy stream of ``PATHS`` paths every number passes once and is
discarded ``PATHS`` - 1 times, so ``V`` stays constant between resets.

Commands
--------

A command is written to ``CMD`` with the opcode in bits [2:0] and the handle
in bits [15:8]. It runs as one operation in the pipeline, atomic with respect
to the frames of the stream: each frame sees the stream wholly before or
wholly after it. ``STATUS.CMD_BUSY`` is set from the ``CMD`` write until the
operation writes back. ``IRQ_STATUS.CMD_DONE`` is set in the write-back
cycle, ``OP_WRITE_LAG`` cycles after the issue, so it reads 1 from the cycle
in which the command's answer would appear if it were a frame request.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Command
     - Effect
   * - 1
     - write configuration
     - stores ``CFG0`` to ``CFG3`` as the stream's configuration, with the
       resets below
   * - 2
     - reset generation
     - ``GEN_SEQ`` becomes 0
   * - 3
     - reset recovery
     - SequenceRecoveryReset, not counted
   * - 4
     - clear counters
     - all eight counters and ``LATENT_ERROR`` become 0, then a
       LatentErrorReset with both latent countdowns reloaded, not counted
   * - 5
     - read
     - copies the configuration, state and counters into ``RB0`` to ``RB16``,
       changes nothing

A write of the configuration with new configuration ``N`` over old ``O`` also
does, in this order:

- a SequenceRecoveryReset, not counted, when ``N`` is in recover mode and
  either ``O`` was not in recover mode or ``ALG`` or ``HISTORY`` differs;
- a LatentErrorReset with both latent countdowns reloaded from ``N``, not
  counted, when ``N`` is in recover mode with ``LATENT_EN`` set and either
  ``O`` was not in recover mode with ``LATENT_EN`` set or ``PATHS``,
  ``LATENT_TEST_TICKS`` or ``LATENT_RESET_TICKS`` differs;
- ``GEN_SEQ`` becomes 0 when ``N`` is in generate mode and ``O`` was not.

A write into off or generate mode therefore resets nothing of the recovery
state. The LatentErrorReset of a write takes ``V`` with the new ``PATHS``.
Clear counters reloads both latent countdowns from the stored configuration
in every mode, also with ``LATENT_EN`` clear. A LatentErrorReset never changes ``LATENT_ERROR``. Only frames passed
by the recovery algorithm (``RSN_PASSED``) load ``REMAINING``.

Counters and ``LATENT_ERROR`` are kept by a configuration write.

A ``CMD`` write is refused with ``o_pslverr``, writes its code to
``APB_ERR`` and starts nothing, when a command is still running or the walk
has not ended (``BUSY``), when the opcode is 0, 6 or 7 or the handle is not
below ``STREAMS`` (``OPCODE``), or when a write-configuration command finds
``CFG0`` to ``CFG3`` out of range (``RANGE``).

Registers
---------

Every register is 32 bits wide. The slave takes a transfer in its setup phase
and answers in the first access cycle, with ``o_pready``, ``o_pslverr`` and
``o_prdata`` from flops. A write with ``i_pstrb`` other than ``4'hf`` is refused
with ``STRB``. An access to an unmapped address, or a write to a read-only
register, is refused with ``ADDR`` and reads zero. A refused access changes
nothing else and writes its code to ``APB_ERR``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4652_0100
     - unit identifier and version 1.0
   * - 0x004
     - ``CTRL``
     - RW
     - 0x1
     - [0] ``TICK_EN``
   * - 0x008
     - ``STATUS``
     - RO
     - 0x0
     - [0] ``INIT_DONE``, [1] ``CMD_BUSY``, [2] ``SWEEP_BUSY``, [3]
       ``OVERRUN`` (sticky until reset)
   * - 0x00C
     - ``TICK_CYCLES``
     - RW
     - 533,333
     - cycles per tick, a write below 4,096 is refused with ``RANGE``
   * - 0x010
     - ``CMD``
     - RW
     - 0x0
     - [2:0] opcode, [15:8] handle, reads the last accepted command
   * - 0x014
     - ``APB_ERR``
     - RO
     - 0x0
     - [3:0] code of the last refused access
   * - 0x018
     - ``IRQ_STATUS``
     - W1C
     - 0x0
     - [0] ``CMD_DONE``, [1] ``LATENT``, [2] ``OVERRUN``
   * - 0x01C
     - ``IRQ_ENABLE``
     - RW
     - 0x0
     - [2:0]
   * - 0x020
     - ``UNCONF_COUNT``
     - RO
     - 0x0
     - frames of streams in off mode, wraps
   * - 0x024
     - ``LATENT_STREAM``
     - RO
     - 0x0
     - [7:0] handle of the last failed latent error test
   * - 0x028
     - ``SIZES``
     - RO
     - 0x2001_0008
     - [7:0] ``PORTS``, [23:8] ``STREAMS``, [31:24] ``HISTORY_MAX``
   * - 0x040 to 0x04C
     - ``CFG0`` to ``CFG3``
     - RW
     - 0x0
     - staging words of the write-configuration command
   * - 0x080 to 0x0C0
     - ``RB0`` to ``RB16``
     - RO
     - 0x0
     - read-back words of the read command

``SIZES`` gives the sizes that the unit was built with, so that software can
choose handles below ``STREAMS``, a path count from 2 to ``PORTS`` and a
history up to ``HISTORY_MAX``. Its reset value is that of the full size (it is
0x2000_1002 at 2 ports and 16 streams), and it never changes. A write to it
with all four strobes is refused with ``ADDR``, a write with fewer strobes with
``STRB``, and neither changes it.

The staging words and ``CMD`` keep only their defined fields, and the other
bits read as zero. Reserved state bits read as zero in ``RB4``. When several
refusals apply to one access, the first of ``STRB``, ``ADDR``, ``BUSY``,
``OPCODE`` and ``RANGE`` is given. A refused read also writes ``APB_ERR``, and
an accepted access leaves it unchanged. A ``CMD`` write is refused as ``BUSY``
up to and including the write-back cycle of the running command, and accepted
from the next cycle on.

A set of an ``IRQ_STATUS`` bit by the unit in the setup cycle of a write of 1
to it leaves the bit set (a bit set in cycle X reads 1 from cycle X + 1).
``o_irq`` follows ``IRQ_STATUS & IRQ_ENABLE`` one cycle later. Refusal codes:
1 ``BUSY``, 2 ``OPCODE``, 3 ``RANGE``, 4 ``STRB``, 5 ``ADDR``.

Pipeline and order
------------------

Every action on a stream is an operation in one read-modify-write pipeline
over the configuration, state and counter RAMs: a frame request, a command,
or a sweep visit. An operation issues in cycle 0 and reads the three RAMs at
its handle, writes them back in cycle ``OP_WRITE_LAG`` (7), and its answer is
on the channel's response port in cycle ``OP_ANSWER_LAG`` (8).

An arbiter issues at most one operation every second cycle, because the RAMs
have one port and every operation needs a read and a write. Issue cycles are
the even cycles counted from the end of the initialisation walk. The sources
are the channels (0 to ``PORTS`` - 1), the command port (``PORTS``) and the
sweep (``PORTS`` + 1). In an issue cycle the arbiter looks at the first source
with an operation waiting, in source order after the last source granted
(after reset the search starts at channel 0). If no operation on that
source's stream is in flight, that is issued and not yet past its write-back
in cycle 7, the operation issues. Otherwise nothing issues in that cycle, and
the next issue cycle searches again from the last source granted, so a source
that starts to wait ahead of the blocked one goes first.
There is no bypass, so the next operation on a stream issues at the earliest
in cycle 8. Operations on different streams issue two cycles apart unless the
source found by the search waits for its stream.

A blocked source stops the issue instead of being skipped, because a source
that is skipped while its stream is busy can be overtaken for ever by another
source on the same stream that comes earlier in the search order. The search
starts after the last source granted, which moves only on a grant, so every
waiting source issues within 8 x (``PORTS`` + 1) + 7 cycles of the first cycle
in which it waits (79 cycles at ``PORTS`` 8), since each source ahead of it
issues at most once, at most 8 cycles after the one before.

What is seen of the order:

- Operations on one stream take effect one after the other, in issue order.
- Answers leave in issue order across all channels, at most one every second
  cycle, so the order of the answers is the order in which frames took
  effect.
- A command takes effect between the answers before and the answers after the
  cycle in which it sets ``IRQ_STATUS.CMD_DONE``.
- Among requests that wait at the same time, the order is the arbiter's and
  is not otherwise specified. Two copies of one frame on two channels in the
  same cycle both get an answer, exactly one of them passes, and which one is
  free.
- A sweep visit of a stream falls between its tick and the end of the sweep,
  and its order against frames of the stream answered in that stretch is
  free.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Budget
   * - latency from the acceptance cycle to the answer, one channel alone
     - at most 16 cycles
   * - latency with all channels at line rate, 64-byte frames, every frame on
       one stream, the sweep and a command running
     - at most 96 cycles, and no ``o_req_ready`` low for more than 96 cycles
   * - sustained rate
     - every channel at 1 Gb/s indefinitely (one request per 358 cycles on
       each channel, one per 44.8 cycles for the eight together), with no
       request lost
   * - wait of a source from its first waiting cycle to its issue
     - at most 8 x (``PORTS`` + 1) + 7 cycles (79 at ``PORTS`` 8) at any
       load, so an answer comes at most 88 cycles after its acceptance
   * - sweep
     - every stream visited within 4,096 cycles of the tick, at full load
   * - initialisation walk
     - channels ready at most 300 cycles after reset


gPTP core interface specification
=================================

``sag_ptp_top`` is the local PTP clock of the switch, with the time-stamping of
gPTP event messages on every port and a hardware servo that keeps the clock on
the grandmaster's time. It follows IEEE 802.1AS-2020 for a time-aware bridge in
two-step mode. The protocol itself runs in software: best master selection,
message formats, peer delay and rate ratio, and Follow_Up parsing. The core
gives software exact timestamps, a clock that can be set, stepped and tuned in
steps of 2^-32 ns per cycle, and a servo loop that runs on every Sync without
software timing in the loop.

The MAC of each port marks the start-of-frame delimiter (SFD) of every frame it
receives or sends with a pulse, and the frame parser reports every frame in
order. The core captures the time of every SFD, pairs each capture with its
frame's report, and keeps a record of every event message (Sync, Pdelay_Req,
Pdelay_Resp) in a FIFO that software reads. The time output has the form of the
time inputs of ``sag_top`` (``i_ptp_sec``, ``i_ptp_ns``, ``i_ptp_valid``), but
it shows the present time, while ``sag_top`` takes the time that will hold at
its outputs ``TIME_LEAD`` cycles later. The time fed to ``sag_top`` must
therefore lead the core's output by ``TIME_LEAD`` cycles (8 nominal
increments). Neither block depends on the other. The core's package is
``sag_ptp_pkg``, its file list ``rtl/sag_ptp.f`` and its register header
``sw/sag_ptp_regs.h``.

Units

======================  =======================================================
Module                  Job
======================  =======================================================
``sag_ptp_regs``        APB4 slave, every register of the core, refusal checks
``sag_ptp_clock``       time of day, increment, sets and steps, step count,
                        time valid, pulse per second, the ±500 ppm limit
``sag_ptp_event_sync``  one per port and direction: Gray event count and reset
                        flag in the MAC domain, their synchronizers, change
                        detection and quiet window in the core domain
``sag_sync``            plain synchronizer of ``SYNC_STAGES`` flops and a
                        parameterized width, beside ``sag_ram_sp`` and
                        ``sag_ram_1r1w``
``sag_ptp_tsu``         one per port and direction: capture, compensation,
                        pairing, record offer, miss counters
``sag_ptp_records``     round robin over the record sources, record FIFO in one
                        single-port RAM, pop, overflow count
``sag_ptp_servo``       Sync table of the slave port, offset, step decision, PI
                        loop, lock and holdover
``sag_ptp_top``         wiring, reset, RAM instance
======================  =======================================================

Parameters and constants
------------------------

=================  =====================  =====================================
Name               Value                  Meaning
=================  =====================  =====================================
``PORTS``          8 (2 to 8 legal)       ports, each with a receive and a
                                          transmit event source
``FIFO_DEPTH``     64 (16 is also legal)  records held for software
``SYNC_SLOTS``     4 (2 to 8 legal)       Sync receive times kept for the slave
                                          port
``SYNC_STAGES``    2 (2 or 3 legal)       flops of each synchronizer
``QUIET_CYCLES``   1,100                  core cycles of the quiet window after
                                          a reset flag falls or the core reset
                                          ends, more than the 2 µs by which a
                                          report can follow its SFD
``CLOCK_LAG``      8                      cycles from a clock input to the
                                          first time output that shows it
``NOMINAL_LAG``    48                     the same for a new nominal increment
                                          and its limit
``SERVO_LAG``      40                     cycles from a sample's start at the
                                          servo to its result
``REPORT_WAIT``    264                    cycles a report waits for its capture
``CAPTURE_SLOTS``  4                      captures that can wait per source
``CLAMP_FACTOR``   2,147,484              500 ppm in units of 2^-32, rounded up
=================  =====================  =====================================

The record sources are numbered ``2 * port + direction``, with direction 0 for
receive and 1 for transmit. The reduced size for proofs and layout is ``PORTS``
2, ``FIFO_DEPTH`` 16 and ``SYNC_SLOTS`` 2.

Clock domains and reset
-----------------------

The core clock ``i_clk`` (533.33 MHz) runs everything but the event flops. Each
port has a receive clock ``i_rx_clk[p]`` and a transmit clock ``i_tx_clk[p]``
(125 MHz, each from its own oscillator) that run only the event count and the
reset flag of that port and direction. Each of the three kinds of domain has
its own synchronous active-low reset: ``i_rst_n`` for the core,
``i_rx_rst_n[p]`` and ``i_tx_rst_n[p]`` for the MAC domains. No multi-bit value
but the Gray event count crosses a domain, and it crosses only through
``sag_sync``.

The core reset clears the time to zero (seconds, nanoseconds and fraction).
The first cycle after ``i_rst_n`` rises shows T = 0 and the clock runs from
it, so the next cycle shows one nominal increment. The reset also makes the
time invalid, clears the step count, turns the servo off with a zero
integral and adjustment, empties the FIFO and the Sync table, clears every
counter, and returns every register to its reset value. While ``i_rst_n`` is
low, ``o_pready`` and every report ready are low, so APB transfers and reports
wait, and ``o_pps`` and ``o_ptp_valid`` are low. The APB slave accepts a
transfer in the first cycle after ``i_rst_n`` rises. A core reset loses every
record in the FIFO and every capture and report in flight, so each source's
first report after it is counted as a report without capture if its capture was
made before the reset ends.

A MAC-domain reset clears only the Gray count and the event flop of its port
and direction. Its count returns to zero, so the MAC's numbering restarts with
it. The core sees the reset flag, flushes that source's waiting captures and
reports, and loses only the records of the frames whose SFD or report falls
between the last event before the reset and the end of its quiet window. No
other source and no register is touched, and no time is ever paired with
another frame. The quiet window outlasts the latest report of a frame sent or
received before the reset, so every such report is dropped and counted in the
window and can never wait for a capture numbered after the reset. Without
that, the report of frame 1 in flight across a reset at count 1 would pair
with the first frame after the reset.

Ports
-----

``[P]`` marks one element per port. Every output is driven by a flop.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction and width
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in, 1
     - core clock and reset
   * - ``i_rx_clk[P]``, ``i_rx_rst_n[P]``
     - in, 1
     - receive MAC clock and reset
   * - ``i_tx_clk[P]``, ``i_tx_rst_n[P]``
     - in, 1
     - transmit MAC clock and reset
   * - ``i_rx_sfd[P]``
     - in, 1, receive domain
     - one-cycle pulse per received SFD
   * - ``i_tx_sfd[P]``
     - in, 1, transmit domain
     - one-cycle pulse per sent SFD
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in, 1
     - APB4 control
   * - ``i_paddr``
     - in, 12
     - byte address, bits [1:0] ignored
   * - ``i_pwdata``, ``o_prdata``
     - in and out, 32
     - APB4 data
   * - ``i_pstrb``
     - in, 4
     - write strobes, a write needs ``4'hf``
   * - ``i_pprot``
     - in, 3
     - ignored
   * - ``o_pready``, ``o_pslverr``
     - out, 1
     - APB4 response
   * - ``o_irq``
     - out, 1
     - interrupt, high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero
   * - ``i_rx_report_valid[P]``, ``o_rx_report_ready[P]``
     - in and out, 1
     - receive report handshake, core domain
   * - ``i_rx_report[P]``
     - in, 33 (``ptp_report_t``)
     - receive frame report
   * - ``i_tx_report_valid[P]``, ``o_tx_report_ready[P]``
     - in and out, 1
     - transmit report handshake, core domain
   * - ``i_tx_report[P]``
     - in, 33 (``ptp_report_t``)
     - transmit frame report
   * - ``o_ptp_sec``
     - out, 48
     - seconds of the time
   * - ``o_ptp_ns``
     - out, 32
     - nanoseconds, 0 to 999,999,999, bits [31:30] always zero
   * - ``o_ptp_valid``
     - out, 1
     - time is valid
   * - ``o_pps``
     - out, 1
     - pulse per second

The report fields, from bit 0 up, are ``seq_id`` (16), ``domain`` (8),
``msg_type`` (4), ``is_event`` (1) and ``event_num`` (4). ``is_event`` is 1 for
a gPTP event message, that is EtherType 0x88F7 with messageType 0 (Sync), 2
(Pdelay_Req) or 3 (Pdelay_Resp), and the parser decides it. Other fields are
ignored when ``is_event`` is 0.

Internal interfaces
-------------------

Each table lists the signals between two units, named at the driving unit.
Types are from ``sag_ptp_pkg``. A ``valid`` pulse carries its fields in the
same cycle. Software writes reach the other units in the cycle after the
write's setup cycle S, that is in cycle S + 1.

Registers to clock

=====================  ===================  ===================================
Signal                 Width                Meaning
=====================  ===================  ===================================
``o_clock_cmd_valid``  1                    an accepted ``CLOCK_CMD`` write,
                                            pulse in S + 1
``o_clock_cmd``        ``ptp_clock_cmd_t``  ``op`` (``CLK_SET`` or
                                            ``CLK_STEP``), ``negative``,
                                            ``sec`` (48), ``ns`` (30) from the
                                            staging words
``o_nominal_valid``    1                    an accepted ``NOMINAL_NS`` write,
                                            pulse in S + 1
``o_nominal``          36                   ``{NOMINAL_NS, NOMINAL_FRAC}`` in
                                            2^-32 ns
``o_adjust_valid``     1                    an accepted ``ADJUST`` write, pulse
                                            in S + 1
``o_adjust``           32, signed           the written adjustment in 2^-32 ns
``o_pps_width``        24                   ``PPS_WIDTH``, from cycle S + 1
=====================  ===================  ===================================

Clock to registers, servo and time-stamp units

=====================  ==============  ========================================
Signal                 Width           Meaning
=====================  ==============  ========================================
``o_time``             ``ptp_time_t``  ``sec`` (48) and ``ns`` (30) of T(n) in
                                       cycle n, the same flops as ``o_ptp_sec``
                                       and ``o_ptp_ns``
``o_time_valid``       1               the same as ``o_ptp_valid``
``o_step_count``       8               step count, changes in the cycle that
                                       shows a set or step
``o_adjust_in_force``  32, signed      in cycle n, clamp(A, -L, L) of the last
                                       adjustment A that reached the clock in
                                       cycle n - 2 or earlier and the limit L
                                       of inc(n - 1)
``o_clamp``            32              in cycle n, the limit L of inc(n)
``o_cmd_busy``         1               high from cycle X + 1 to X +
                                       ``CLOCK_LAG`` after a command in cycle X
``o_nominal_busy``     1               high from cycle X + 1 to X +
                                       ``NOMINAL_LAG`` after a nominal write in
                                       cycle X
=====================  ==============  ========================================

Servo to clock

==================  ==============  ==========================================
Signal              Width           Meaning
==================  ==============  ==========================================
``o_step_valid``    1               a servo step, pulse
``o_step``          ``ptp_step_t``  ``negative``, ``sec`` (48), ``ns`` (30) of
                                    the step magnitude
``o_adjust_valid``  1               a new adjustment, pulse
``o_adjust``        32, signed      adjustment in 2^-32 ns, within ±L
``o_invalidate``    1               the holdover limit is reached, pulse
==================  ==============  ==========================================

Registers to servo

==================  ===================  ======================================
Signal              Width                Meaning
==================  ===================  ======================================
``o_servo_enable``  1                    ``CTRL.SERVO_EN``, from cycle S + 1
``o_servo_cfg``     ``ptp_servo_cfg_t``  gains, thresholds, lock count,
                                         holdover timeout and limit, slave port
                                         and domain, from cycle S + 1
``o_slave_write``   1                    an accepted ``SLAVE`` write, pulse in
                                         S + 1
``o_sample_valid``  1                    an accepted ``SAMPLE_SEQ`` write,
                                         pulse in S + 1
``o_sample``        ``ptp_sample_t``     the sample words and the sequenceId
                                         written with ``SAMPLE_SEQ``
==================  ===================  ======================================

.. list-table:: Servo to registers
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``o_busy``
     - 1
     - high from cycle X + 1 to X + ``SERVO_LAG`` after a sample in cycle X
   * - ``o_locked``, ``o_holdover``
     - 1 each
     - ``STATUS.LOCKED`` and ``STATUS.HOLDOVER``, showing a sample's result
       from cycle X + ``SERVO_LAG`` + 1
   * - ``o_miss_count``, ``o_stale_count``
     - 16 each
     - samples without a Sync time, samples with a stale one, counted from
       cycle X + ``SERVO_LAG`` + 1
   * - ``o_last_offset``
     - 32, signed
     - ``LAST_OFFSET``, from cycle X + ``SERVO_LAG`` + 1
   * - ``o_event``
     - ``ptp_servo_event_t``
     - one-cycle pulses ``step``, ``lock_gained``, ``lock_lost``,
       ``holdover``, ``invalid`` and ``drop`` for ``IRQ_STATUS``

Event synchronizer to time-stamp unit, per source

===============  =====  =====================================================
Signal           Width  Meaning
===============  =====  =====================================================
``o_event``      1      the synchronized count changed, pulse in the capture
                        cycle
``o_event_num``  4      binary value of the count in that cycle
``o_quiet``      1      high during the quiet window
``o_reload``     1      last cycle of the quiet window, ``o_event_num`` holds
                        the reloaded copy
===============  =====  =====================================================

.. list-table:: Clock and registers to time-stamp unit, per source
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``i_time``, ``i_step_count``
     - ``ptp_time_t``, 8
     - the clock's ``o_time`` and ``o_step_count``
   * - ``i_comp``
     - 16
     - the source's ``COMP`` register
   * - ``o_report_miss``, ``o_capture_miss``
     - 16 each
     - the source's two counters of ``MISS``

.. list-table:: Time-stamp unit to record store, per source
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``o_rec_valid``, ``i_rec_ready``
     - 1 each
     - record offer, taken in a cycle in which both are high
   * - ``o_rec``
     - ``ptp_record_t``
     - the record, with the step count of its capture

.. list-table:: Record store to registers and servo
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``o_grant_valid``, ``o_grant``
     - 1, ``ptp_record_t``
     - the record taken from a source in this cycle, whether the FIFO has room
       or not, to the servo's Sync table
   * - ``o_count``
     - 8
     - records in the FIFO
   * - ``o_overflow_count``
     - 32
     - ``OVERFLOW_COUNT``
   * - ``o_pop_done``
     - 1
     - answer to a pop, pulse in the cycle after ``i_pop``
   * - ``o_pop_hit``, ``o_pop_record``
     - 1, ``ptp_record_t``
     - a record was popped and its contents, zero when the FIFO was empty
   * - ``o_record_event``, ``o_overflow_event``
     - 1 each
     - a record entered the FIFO, a record was dropped, pulses

Registers to record store

=========  =====  ==========================================
Signal     Width  Meaning
=========  =====  ==========================================
``o_pop``  1      pulse in cycle S + 1 of a read of ``REC0``
=========  =====  ==========================================

Clock arithmetic
----------------

The time T is held as 48-bit seconds, 30-bit nanoseconds below 10^9 and a
32-bit fraction in units of 2^-32 ns. Seconds are taken modulo 2^48. The time
output is registered. In cycle n it shows T(n), and

    T(n + 1) = T(n) + inc(n)

where the fraction carries into the nanoseconds and 10^9 ns carry into the
seconds, so T is an ideal accumulator, exact in every cycle. The increment is

    inc(n) = N(n) + clamp(A(n), -L(n), L(n))

in units of 2^-32 ns, with N the nominal increment (36 bits, 4-bit ns and
32-bit fraction), A the adjustment register (32 bits, signed) and L the limit,
all as they count in cycle n. The limit is 500 ppm of the nominal increment,
rounded down:

    L = floor(N * 2,147,484 / 2^32)

It is at most 34,359,743 (26 bits). The increment is always positive and its ns
part is at most 16. The reset values are N = 0x1_E000_0000 (1.875 ns), A = 0
and L = 4,026,532.

A value that reaches the clock in cycle X first shows in the time output of
cycle X + ``CLOCK_LAG``:

- a set makes T(X + 8) = (V.sec, V.ns, f), where f is the fraction that
  T(X + 7) + inc(X + 7) would have, so the fraction runs on and its carry in
  that cycle is dropped;
- a step makes T(X + 8) = T(X + 7) + inc(X + 7) + D, where D is ±(sec * 10^9 +
  ns) in whole nanoseconds and leaves the fraction as it runs;
- a new adjustment counts first in inc(X + 7), so T(X + 8) is the first time
  that contains it.

A nominal write reaching the clock in cycle X counts, with its new limit, first
in inc(X + 47), so T(X + 48) is the first time that contains it. Until then the
old nominal and the old limit hold. The clock gets the limit without a wide
multiply: after the write it forms ``floor(frac * 2,147,484 / 2^32)`` by a
shift-and-add over the 32 fraction bits, one bit and one 23-bit add per cycle,
adds ``ns * 2,147,484`` over four more cycles, and loads N and L together.
``o_nominal_busy`` covers the whole time.

The running update holds at most one 32-bit add in a stage. The fraction is
added a cycle ahead of the nanoseconds and its carry is registered. The
nanoseconds keep a second register that holds ns - 10^9, so the wrap into the
next second is known from a sign bit a cycle before it is used, and the seconds
use a precomputed seconds + 1. A set or step is prepared during its
``CLOCK_LAG`` cycles and loads these registers in one cycle. These are the
clock's own choices. Only T(n) as defined above is seen.

Sets and steps
~~~~~~~~~~~~~~

Software writes the staging words ``TIME_SEC_LO``, ``TIME_SEC_HI`` and
``TIME_NS``, then ``CLOCK_CMD``. Opcode 1 sets the time to the staged value,
opcode 2 steps it forward and opcode 3 backward by the staged value. The
``CLOCK_CMD`` write latches the staging words, and a command written with setup
cycle S first shows in T(S + 9). The staged nanoseconds must be below 10^9, and
a step must have ``TIME_SEC_HI`` bit 15 clear, so a step is below 2^47 s. A
``CLOCK_CMD`` write is refused with ``BUSY`` when its setup cycle is at most 9
cycles after that of the last accepted ``CLOCK_CMD`` write, that is while
``STATUS.CMD_BUSY`` is set and the earlier command has not shown yet. A second
command therefore never overtakes or replaces the first.

A servo step reaches the clock in its result cycle and shows ``CLOCK_LAG``
cycles later in the same way. When a software command and a servo step reach
the clock in the same cycle X, the software command shows in T(X + 8) and the
servo step in T(X + 9), each counted in the step count. The clock takes at most
one set or step per cycle, and no other meeting can happen.

Every set and step, from software or the servo, of any size including zero,
advances the 8-bit step count (modulo 256) and makes the time valid in the
cycle that shows it. The time goes invalid in the cycle after an
``o_invalidate`` pulse reaches the clock, unless that cycle shows a set or
step. It is invalid after reset until the first set or step.

Pulse per second
~~~~~~~~~~~~~~~~

``o_pps`` rises in cycle n when T(n).sec differs from T(n - 1).sec because the
running increment crossed the second, the time is valid in cycle n, and cycle n
shows no set or step. It stays high for ``PPS_WIDTH`` cycles, the width latched
when it rises. A set or step during a pulse changes neither the pulse nor its
length, and a set or step that crosses a second gives no pulse for it.
``PPS_WIDTH`` is at most 2^24 - 1 cycles, so pulses never overlap.

Event counts and synchronization
--------------------------------

Each SFD pulse advances a 4-bit Gray count in its MAC domain at the end of the
pulse's cycle. The MAC must space the pulses of one source at least 8 MAC
cycles apart, which a legal frame always does. Beside the count, a reset flag
is set in every MAC cycle in which the domain's reset is low and cleared at the
first edge with the reset high. The count and the flag cross through
``sag_sync`` of ``SYNC_STAGES`` flops. In the core the count takes one more
flop than the flag, so no count bit that changed with the reset arrives before
the flag even with one cycle of skew per bit.

The core keeps a copy of the count. A cycle in which the delayed synchronized
count differs from the copy, outside a quiet window, is the capture cycle of
one event. The copy takes the new value, and the event's number is that value
in binary, so the first SFD after a reset is numbered 1. The capture takes
``o_time`` and ``o_step_count`` of that cycle.

Number the core edges after the MAC edge at which the count changes 1, 2, 3
and so on. The capture cycle begins at edge ``SYNC_STAGES`` + 2 (edge 4 at the
defaults), or at the next edge when the first synchronizer flop misses the
change. The time of the capture is therefore 3 to 5 cycles after the MAC edge
at the defaults, and ``COMP`` removes that latency and the PHY's.

A quiet window is every cycle in which the synchronized flag is set, and the
``QUIET_CYCLES`` cycles after it falls. A quiet window also covers the first
``QUIET_CYCLES`` cycles after the core reset ends. In a quiet window no capture
is made. In its first cycle the source's waiting captures are dropped
uncounted, and its waiting report is dropped and counted as a report without
capture. Every report accepted during the window is counted the same way. In
the last cycle of the window the copy is reloaded from the synchronized count.

Captures wait in a list of ``CAPTURE_SLOTS`` per source. A report comes at most
2 µs after its SFD and SFDs are at least 672 ns apart, so at most four captures
wait. A capture made while the list is full drops the oldest, which is counted
as a capture without report. The drop comes before the judgement of a report
accepted in the same cycle, so that report never pairs with the dropped
capture.

Frame reports and pairing
-------------------------

The parser presents reports of each source in frame order. ``o_*_report_ready``
is high in every cycle except while the core is in reset and while a report of
that source waits for its capture. A report is accepted in a cycle in which
valid and ready are both high, and is judged in that cycle against the copy and
the captures, including a capture made in the same cycle.

For a report with event number e and copy c, let d = (e - c) mod 16:

.. list-table::
   :header-rows: 1

   * - Case
     - Action
   * - d from 1 to 7
     - the report waits, and ready is low from the next cycle
   * - d = 0 or from 8 to 15, a capture numbered e waits
     - pair, and drop every older waiting capture, each counted as a capture
       without report
   * - d = 0 or from 8 to 15, no capture numbered e
     - no record, count a report without capture

A waiting report pairs with a capture numbered e in the cycle that makes it. A
capture with another number made while it waits is a capture without report,
counted. If no capture comes by the end of cycle R + 264 (R being the
acceptance cycle), the report is dropped and counted. The wait covers a
report given 256 cycles before its SFD and the 3 to 5 cycles from the SFD to
the capture. Ready is high again in
the cycle after the report pairs or is dropped.

A pair of a report with ``is_event`` 1 makes one record. A pair of any other
report makes nothing. A capture numbered k is older than a report numbered e
when (e - k) mod 16 is from 1 to 7. Every waiting capture older than a report
is dropped and counted as a capture without report when that report is paired
or judged.

Both miss counters of a source are 16 bits, saturate at 65,535 and are cleared
only by the core reset.

Records
-------

The compensation of a source (``COMP``, unsigned ns, 16 bits) is subtracted
from its capture:

    ns' = ns - COMP, and if that is negative, ns' + 10^9 with sec - 1

The fraction of the time is not captured, so the record holds the whole
nanoseconds of the capture cycle. A record holds port, direction, messageType,
domainNumber, sequenceId, the compensated seconds and nanoseconds, and the step
count of the capture, which software does not see. ``COMP`` is read in the
capture cycle.

A time-stamp unit offers its records to the record store in event order and
holds at most one. The store takes one record per cycle, from the first
offering source after the last one taken (round robin, starting at source 0
after reset). A record taken while the FIFO holds ``FIFO_DEPTH`` records is
dropped, counted in ``OVERFLOW_COUNT`` and sets ``IRQ_STATUS.OVERFLOW``.
Otherwise it enters the FIFO, which sets ``IRQ_STATUS.RECORD``. Records of one
source enter in event order, and the order between sources is the arbiter's and
not otherwise specified. Every record enters the FIFO at most 32 cycles after
the later of its report's acceptance and its capture.

The FIFO sits in one single-port RAM of ``FIFO_DEPTH`` words of 110 bits behind
``sag_ram_sp``. At 64 words it maps to the platform macro ``fakeram7_64x256``,
which needs a wrapper branch for 64 words of up to 256 bits and a simulation
model in ``dv/ram_models``. At 16 words it is built of flops. A pop has the RAM
port before a write.

Software reads a record in four words. A read of ``REC0`` pops the oldest
record into the read words and returns its first word. ``REC1`` to ``REC3``
return the rest of the same record and pop nothing. A ``REC0`` read has two
wait states: its setup cycle is S, ``o_pready`` rises in S + 3, and it pops a
record that entered the FIFO in cycle S or earlier. On an empty FIFO it returns
zero, and ``REC1`` to ``REC3`` then read zero.

.. list-table:: Record words
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - ``REC0``
     - [15:0] ``SEQ_ID``, [23:16] ``DOMAIN``, [27:24] ``MSG_TYPE``, [30:28]
       ``PORT``, [31] ``VALID``
     - ``VALID`` is 1 for a popped record
   * - ``REC1``
     - [31:0]
     - seconds [31:0]
   * - ``REC2``
     - [15:0] seconds [47:32], [16] ``TX``
     - ``TX`` is 1 for the transmit direction
   * - ``REC3``
     - [29:0]
     - nanoseconds

Sync table
----------

The servo keeps ``SYNC_SLOTS`` slots of the slave port's Sync receive times.
Every record that the store takes (``o_grant_valid``), whether the FIFO has
room or not, with the port ``SLAVE.PORT``, the receive direction, messageType 0
and domainNumber ``SLAVE.DOMAIN`` is written into the table with its
sequenceId, seconds, nanoseconds and step count, at the end of the cycle in
which the store takes it. A valid slot with the same sequenceId is
overwritten. Otherwise the slot at the write pointer is written
and the pointer advances by one modulo ``SYNC_SLOTS``, so the oldest Sync is
replaced. A slot is valid from its first write until the core reset or an
accepted ``SLAVE`` write, which clear every slot and the pointer. A record
taken in cycle S + 1 of a ``SLAVE`` write is cleared with the table and is
not kept.

Servo
-----

The servo runs while ``CTRL.SERVO_EN`` is set. Software writes per Sync of the
slave port the Follow_Up's preciseOriginTimestamp (``SAMPLE_SEC_LO``,
``SAMPLE_SEC_HI``, ``SAMPLE_NS``), its correction (``SAMPLE_CORR_NS``, a signed
32-bit integer, and ``SAMPLE_CORR_FRAC``, its 16-bit fraction), the mean link
delay (``SAMPLE_DELAY_NS`` and ``SAMPLE_DELAY_FRAC``), and then the Sync's
sequenceId in ``SAMPLE_SEQ``. That last write starts the sample and latches the
other words. The correction is ``CORR_NS + CORR_FRAC / 2^16`` ns.

A ``SAMPLE_SEQ`` write is refused with ``SERVO_OFF`` while the servo is off,
with ``BUSY`` up to and including the result cycle of the previous sample, and
with ``RANGE`` when ``SAMPLE_NS`` or ``SAMPLE_DELAY_NS`` is not below 10^9 or
``SAMPLE_CORR_NS`` is outside -999,999,999 to 999,999,999.

A sample starts at the servo in cycle X = S + 1 and gives its result in cycle X
+ ``SERVO_LAG`` (S + 41), whatever the outcome. In cycle X it looks up the Sync
table, seeing writes of cycles before X, and reads the clock's step count. If
no valid slot holds the sequenceId, the sample is counted in
``SERVO_DROPS.MISS``. If the slot's step count differs from the clock's, it is
counted in ``SERVO_DROPS.STALE``. Either sets ``IRQ_STATUS.DROP`` in the result
cycle and does nothing else. The step count wraps at 256, so a Sync exactly 256
steps old is not recognised as stale.

Offset
~~~~~~

With t2 = (s2, n2) the Sync's time, (s1, n1) the origin, C the correction and D
the delay in 2^-16 ns, the servo computes in 2^-16 ns

    x = (n2 - n1) * 2^16 - C - D, and ds = (s2 - s1) mod 2^48

and takes ds as a signed 48-bit number. The offset is ds * 10^9 + x / 2^16 ns,
exact, positive when the local clock is ahead. x lies between -3 * 10^9 and 2 *
10^9 ns, so the servo normalises the pair with at most three additions of ±10^9
ns and no divide. ``LAST_OFFSET`` takes floor(offset) saturated to a signed
32-bit number in the result cycle of every sample that is not dropped.

Step
~~~~

The sample steps the clock when the magnitude of the offset is at least
``STEP_THRESHOLD`` ns, when it is the first sample not dropped since the servo
was enabled, or when the time is invalid in cycle X. The step is by
-floor(offset) ns, given to the clock as its sign and magnitude (seconds and
nanoseconds below 10^9), so the offset after it lies in [0, 1) ns. A step sets
``IRQ_STATUS.STEP``, loses lock, leaves the integral and the adjustment as they
are, and ends the sample.

PI loop
~~~~~~~

Otherwise the magnitude of the offset is below ``STEP_THRESHOLD``, so below
2^24 ns. With o = offset * 2^16, an integer below 2^40 in magnitude, and L the
clock's limit in cycle X, the loop computes

    p = floor(o * KP_MANT / 2^KP_SHIFT)

    i = floor(o * KI_MANT / 2^KI_SHIFT)

    integral = clamp(integral - i, -L, L)

    adjustment = clamp(integral - p, -L, L)

The floor is an arithmetic shift toward minus infinity. The products are exact,
below 2^56 in magnitude, and the integral is clamped like the adjustment, so it
never winds up. The result cycle sends the adjustment to the clock, even when
it is unchanged. Each multiply is built of 16 x 8 products over several
stages, and no stage holds more than one multiply or one 32-bit add.

Lock and holdover
~~~~~~~~~~~~~~~~~

A PI sample whose offset is below ``LOCK_THRESHOLD`` ns in magnitude adds one
to the run count, which saturates at 255, and any other PI sample clears it.
Lock is gained, and ``IRQ_STATUS.LOCK_GAINED`` set, in the result cycle of the
sample that brings the run count to ``LOCK_COUNT`` or above while the servo is
not locked. It is lost by a PI sample at or above the lock threshold, a step,
holdover entry or servo off, and every loss while locked sets
``IRQ_STATUS.LOCK_LOST``. A step or holdover entry clears the run count.

The holdover timer counts cycles while the servo is on. It is 0 in its restart
cycle and counts up by one per cycle. It restarts in the first cycle of the
servo being on and in the result cycle of every sample not dropped. When the
timer has reached ``1024 * HOLDOVER_TIMEOUT`` in a cycle n outside holdover,
the servo is in holdover from cycle n + 1, which is the timer's restart cycle
and the cycle of the servo's ``holdover`` event. When the timer has reached
``1024 * HOLDOVER_LIMIT`` in a cycle m in holdover, ``o_invalidate`` and the
``invalid`` event pulse in cycle m + 1, the timer stops, and the servo stays in
holdover. The timer compares with the register values of the cycle, so a
timeout written below the elapsed time takes effect at once. The result cycle
of a sample not dropped leaves holdover and restarts the timer, and a timeout
or limit reached in the cycle before it is ignored. A dropped sample changes
neither. After the time went invalid, the next sample not dropped steps
because the time is invalid. The adjustment is kept throughout.

Enable and disable
~~~~~~~~~~~~~~~~~~

Setting ``SERVO_EN`` loads the integral from the clock's adjustment in force
(``o_adjust_in_force`` in cycle S + 1, which includes every earlier ``ADJUST``
write), so the frequency does not move. Clearing it in setup cycle S abandons a
sample in progress (no result, no count), clears lock, holdover and the run
count (``o_locked`` and ``o_holdover`` low from cycle S + 2, with the
``lock_lost`` pulse of a locked servo in cycle S + 2), and keeps the
adjustment in the clock. While the servo is on, ``ADJUST`` writes are
refused with ``SERVO_ON``. Software sets and steps are allowed with the servo
on, and a servo step still in progress is applied after them.

Default gains
~~~~~~~~~~~~~

With c cycles per Sync interval, an adjustment of one unit moves the offset by
c / 2^32 ns per sample, so the proportional gain per sample is ``KP_MANT *
2^(16 - KP_SHIFT) * c / 2^32`` and the integral gain likewise. The reset values
serve a Sync interval of 31.25 µs (c = 16,667): KP 32,212 / 2^14 gives 0.5 and
KI 12,885 / 2^15 gives 0.1, with ``STEP_THRESHOLD`` 10,000 ns,
``LOCK_THRESHOLD`` 16 ns and ``LOCK_COUNT`` 8. A master 100 ppm off drifts 3.1
ns per sample, which the integral takes up within a few samples. For a Sync
interval of 2^k times 31.25 µs, add k to each shift.

Registers
---------

Every register is 32 bits wide. The slave takes a transfer in its setup phase
and answers in the first access cycle, with ``o_pready``, ``o_pslverr`` and
``o_prdata`` from flops, except a ``REC0`` read, which has two wait states. A
write takes effect at the end of its setup cycle S, and the other units see it
from cycle S + 1. A write with ``i_pstrb`` other than ``4'hf`` is refused with
``STRB``. An access to an unmapped address, to a per-source register of a port
at or above ``PORTS``, or a write to a read-only register is refused with
``ADDR`` and reads zero. A refused access changes nothing else and writes its
code to ``APB_ERR``. Undefined bits read as zero and are ignored on write.
``o_prdata`` is zero in the access cycle of every write, accepted or refused,
and of every refused read.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x5054_0100
     - core identifier and version 1.0
   * - 0x004
     - ``CTRL``
     - RW
     - 0x0
     - [0] ``SERVO_EN``
   * - 0x008
     - ``STATUS``
     - RO
     - 0x0
     - [0] ``TIME_VALID``, [1] ``SERVO_ON``, [2] ``LOCKED``, [3]
       ``HOLDOVER``, [4] ``CMD_BUSY``, [5] ``NOMINAL_BUSY``, [6]
       ``SAMPLE_BUSY``, [15:8] ``STEP_COUNT``, [23:16] ``REC_COUNT``
   * - 0x00C
     - ``APB_ERR``
     - RO
     - 0x0
     - [3:0] code of the last refused access
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0x0
     - sticky events, below
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0x0
     - [7:0]
   * - 0x018
     - ``PARAMS``
     - RO
     - 0x0004_0408
     - [3:0] ``PORTS``, [15:4] ``FIFO_DEPTH``, [19:16] ``SYNC_SLOTS``
   * - 0x020
     - ``TIME_SEC_LO``
     - RW
     - 0x0
     - staged seconds [31:0]
   * - 0x024
     - ``TIME_SEC_HI``
     - RW
     - 0x0
     - [15:0] staged seconds [47:32]
   * - 0x028
     - ``TIME_NS``
     - RW
     - 0x0
     - [29:0] staged nanoseconds
   * - 0x02C
     - ``CLOCK_CMD``
     - RW
     - 0x0
     - [1:0] opcode: 1 set, 2 step forward, 3 step backward, reads the last
       accepted command
   * - 0x030
     - ``NOMINAL_FRAC``
     - RW
     - 0xE000_0000
     - staged fraction of the nominal increment
   * - 0x034
     - ``NOMINAL_NS``
     - RW
     - 0x1
     - [3:0] ns of the nominal increment, a write loads both words
   * - 0x038
     - ``ADJUST``
     - RW
     - 0x0
     - signed adjustment in 2^-32 ns, reads the last accepted write
   * - 0x03C
     - ``ADJUST_IN_FORCE``
     - RO
     - 0x0
     - the clock's ``o_adjust_in_force``
   * - 0x040
     - ``CLAMP``
     - RO
     - 0x003D_70A4
     - the limit L in force (4,026,532)
   * - 0x044
     - ``NOW_NS``
     - RO
     - 0x0
     - [29:0] ns of T(S), a read latches the seconds below
   * - 0x048
     - ``NOW_SEC_LO``
     - RO
     - 0x0
     - seconds [31:0] latched by the last ``NOW_NS`` read
   * - 0x04C
     - ``NOW_SEC_HI``
     - RO
     - 0x0
     - [15:0] seconds [47:32] latched by the last ``NOW_NS`` read
   * - 0x050
     - ``PPS_WIDTH``
     - RW
     - 53,333
     - [23:0] pulse length in cycles, 1 to 2^24 - 1
   * - 0x060
     - ``KP``
     - RW
     - 0x000E_7DD4
     - [15:0] ``KP_MANT``, [21:16] ``KP_SHIFT`` 0 to 47 (32,212 and 14)
   * - 0x064
     - ``KI``
     - RW
     - 0x000F_3255
     - [15:0] ``KI_MANT``, [21:16] ``KI_SHIFT`` 0 to 47 (12,885 and 15)
   * - 0x068
     - ``STEP_THRESHOLD``
     - RW
     - 10,000
     - [23:0] ns, 1 to 2^24 - 1
   * - 0x06C
     - ``LOCK_THRESHOLD``
     - RW
     - 16
     - [15:0] ns, 1 to 65,535
   * - 0x070
     - ``LOCK_COUNT``
     - RW
     - 8
     - [7:0] samples, 1 to 255
   * - 0x074
     - ``HOLDOVER_TIMEOUT``
     - RW
     - 128
     - [23:0] units of 1,024 cycles, 1 to 2^24 - 1
   * - 0x078
     - ``HOLDOVER_LIMIT``
     - RW
     - 520,834
     - [23:0] units of 1,024 cycles, 1 to 2^24 - 1
   * - 0x07C
     - ``SLAVE``
     - RW
     - 0x0
     - [2:0] ``PORT``, below ``PORTS``, [15:8] ``DOMAIN``
   * - 0x080
     - ``SAMPLE_SEC_LO``
     - RW
     - 0x0
     - origin seconds [31:0]
   * - 0x084
     - ``SAMPLE_SEC_HI``
     - RW
     - 0x0
     - [15:0] origin seconds [47:32]
   * - 0x088
     - ``SAMPLE_NS``
     - RW
     - 0x0
     - [29:0] origin nanoseconds
   * - 0x08C
     - ``SAMPLE_CORR_NS``
     - RW
     - 0x0
     - signed whole ns of the correction
   * - 0x090
     - ``SAMPLE_CORR_FRAC``
     - RW
     - 0x0
     - [15:0] fraction of the correction
   * - 0x094
     - ``SAMPLE_DELAY_NS``
     - RW
     - 0x0
     - [29:0] whole ns of the link delay
   * - 0x098
     - ``SAMPLE_DELAY_FRAC``
     - RW
     - 0x0
     - [15:0] fraction of the link delay
   * - 0x09C
     - ``SAMPLE_SEQ``
     - RW
     - 0x0
     - [15:0] sequenceId, a write starts the sample
   * - 0x0A0
     - ``OVERFLOW_COUNT``
     - RO
     - 0x0
     - records dropped on a full FIFO, wraps
   * - 0x0A4
     - ``SERVO_DROPS``
     - RO
     - 0x0
     - [15:0] ``MISS``, [31:16] ``STALE``, each saturating at 65,535
   * - 0x0A8
     - ``LAST_OFFSET``
     - RO
     - 0x0
     - floor of the last sample's offset in ns, signed, saturated
   * - 0x0C0 to 0x0CC
     - ``REC0`` to ``REC3``
     - RO
     - 0x0
     - record words, a ``REC0`` read pops
   * - 0x100 + 8p + 4d
     - ``COMP[p][d]``
     - RW
     - 0x0
     - [15:0] compensation in ns of port p, direction d
   * - 0x180 + 8p + 4d
     - ``MISS[p][d]``
     - RO
     - 0x0
     - [15:0] reports without capture, [31:16] captures without report, each
       saturating

A register write is checked in its setup cycle, in this order, and the first
refusal that applies is given: ``STRB``, ``ADDR``, ``BUSY``, ``OPCODE``,
``RANGE``, ``SERVO_ON``, ``SERVO_OFF``. A refused read also writes ``APB_ERR``,
and an accepted access leaves it unchanged.

Refusal codes

====  =============  ==========================================================
Code  Name           Condition
====  =============  ==========================================================
1     ``BUSY``       ``CLOCK_CMD`` while ``STATUS.CMD_BUSY`` is set,
                     ``NOMINAL_NS`` while ``STATUS.NOMINAL_BUSY`` is set,
                     ``SAMPLE_SEQ`` while ``STATUS.SAMPLE_BUSY`` is set
2     ``OPCODE``     ``CLOCK_CMD`` with opcode 0
3     ``RANGE``      ``CLOCK_CMD`` with ``TIME_NS`` at or above 10^9, or a step
                     with ``TIME_SEC_HI`` bit 15 set; ``NOMINAL_NS`` and
                     ``NOMINAL_FRAC`` both zero; a shift above 47;
                     ``STEP_THRESHOLD``, ``LOCK_THRESHOLD``, ``LOCK_COUNT``,
                     ``HOLDOVER_TIMEOUT``, ``HOLDOVER_LIMIT`` or ``PPS_WIDTH``
                     zero; ``SLAVE.PORT`` at or above ``PORTS``; a sample out
                     of range
4     ``STRB``       a write with ``i_pstrb`` other than ``4'hf``
5     ``ADDR``       an unmapped address, a missing port, a write to a read-
                     only register
6     ``SERVO_ON``   ``ADJUST`` while ``CTRL.SERVO_EN`` is set
7     ``SERVO_OFF``  ``SAMPLE_SEQ`` while ``CTRL.SERVO_EN`` is clear
====  =============  ==========================================================

Range checks look at the written word, and for ``CLOCK_CMD`` and ``NOMINAL_NS``
at the staging words as they are in the setup cycle. A write of a staging word
(``TIME_*``, ``NOMINAL_FRAC``, ``SAMPLE_*`` but ``SAMPLE_SEQ``) is never
refused for its value and never busy, because only the command latches it. The
writes that act do so as follows:

.. list-table::
   :header-rows: 1

   * - Write in setup cycle S
     - Effect
   * - ``CLOCK_CMD``
     - shows in T(S + 9)
   * - ``NOMINAL_NS``
     - the nominal and its limit count first in inc(S + 48), so T(S + 49) is
       the first time that contains them
   * - ``ADJUST``
     - counts first in inc(S + 8)
   * - ``SAMPLE_SEQ``
     - result in cycle S + 41, adjustment counts first in inc(S + 48) or the
       step shows in T(S + 49)
   * - ``CTRL``
     - the servo is on or off from cycle S + 1
   * - ``SLAVE``
     - the Sync table is cleared in cycle S + 1
   * - ``COMP``, gains, thresholds and ``PPS_WIDTH``
     - used from cycle S + 1

The gains, thresholds, ``LOCK_COUNT`` and holdover registers can be written
with the servo on. A sample uses their values in its start cycle X, and the
holdover timer compares with the present values in every cycle.

Accesses that meet
~~~~~~~~~~~~~~~~~~

- A ``NOW_NS`` read in setup cycle S returns T(S), including a set or step
  that shows in S.
- A ``REC0`` read pops only records that entered in cycle S or earlier. A
  record that the store takes meanwhile waits for the RAM port.
- ``STATUS`` and the counters read in cycle S show the values of cycle S. A
  sample result in S is not yet seen.
- A ``CTRL`` write that clears ``SERVO_EN`` in setup cycle S abandons a
  sample whose result cycle is S + 2 or later. A result in cycle S + 1 or
  earlier is applied.
- A write of 1 to an ``IRQ_STATUS`` bit in the cycle in which the core sets
  it leaves the bit set.

Interrupt
---------

``IRQ_STATUS`` holds sticky event bits, cleared by writing 1. An event that a
unit signals in cycle n (a servo event pulse, a record entering or dropped)
sets its bit from cycle n + 1. ``o_irq`` follows ``IRQ_STATUS & IRQ_ENABLE``
one cycle later.

===  ===============  ===========================================
Bit  Name             Set when
===  ===============  ===========================================
0    ``RECORD``       a record enters the FIFO
1    ``OVERFLOW``     a record is dropped on a full FIFO
2    ``STEP``         the servo sends a step, in its result cycle
3    ``LOCK_GAINED``  lock is gained
4    ``LOCK_LOST``    lock is lost
5    ``HOLDOVER``     the servo enters holdover
6    ``INVALID``      the holdover limit is reached
7    ``DROP``         a sample is counted in ``SERVO_DROPS``
===  ===============  ===========================================

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Budget
   * - timestamp error, against the local time at the MAC clock edge that
       carries the SFD, after compensation
     - within ±1 core cycle
   * - report or capture to record in the FIFO, whichever is later, every
       source at line rate with minimum frames
     - at most 32 cycles
   * - record loss while the FIFO has room
     - none
   * - ``SAMPLE_SEQ`` write to adjustment or step in force
     - 49 cycles (at most 64)
   * - closed loop at the reset gains, 31.25 µs Syncs, master 100 ppm off and
       500 ns away
     - locked within 32 samples, then offset within ±20 ns
   * - master time jump of 50 µs
     - stepped in the next sample, locked again within 32 samples
   * - local clock 100 ns ahead, PI sample
     - first adjustment negative
   * - clock and time output
     - exact in every cycle against the model, for every increment and
       adjustment
   * - 533 MHz in ASAP7
     - no negative slack at the slow and fast corners
