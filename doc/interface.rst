Konya-LBIST interface specification
===================================

Konya-LBIST is a logic BIST and seed-compression controller for one core
partition with 400 scan chains of up to 512 flops. It loads the chains from a
64-bit PRPG through a phase shifter, masks unknown values per chain, compacts
the unload into a 64-bit GLFSR signature per interval, and compares each
interval signature with a golden value. Software reaches it through APB4, a
tester through two IEEE 1149.1 test data registers. This document specifies
what you see at the ports and registers. Every number that a testbench needs
is given here once.

Overview of a run
-----------------

You program the configuration registers and the three tables while the block
is idle, then write START. The block quiesces and isolates the partition,
enters scan mode, and applies ``PATTERN_COUNT`` patterns. Each pattern is
loaded by ``CHAIN_LEN`` shifts and captured by one request to the clock
controller. The response captured by pattern *p* is unloaded while pattern
*p + 1* is loaded, and the last response is unloaded by a final unload of
``CHAIN_LEN`` shifts. The unloads of ``INTERVAL_LEN`` consecutive patterns
form an interval, and each interval produces one signature. When the last
interval has been compared (or dumped), the block leaves scan mode, asks the
SoC to reset the partition, releases isolation and quiesce, and reports done
and pass or fail.

Ports
-----

All ports except the TAP group and ``tck_i``/``trst_ni`` belong to ``clk_i``.
Outputs are driven from flops unless noted. The synchronous core inputs
(the APB4 request, ``cc_ack_i``, ``quiesce_ack_i``, ``part_rst_ack_i`` and
``scan_out_i``) are registered on the falling edge of ``clk_i`` before any
logic reads them, which gives them half a cycle of hold margin against the
clock insertion delay inside the block. Each of them must therefore settle
within half a cycle of the rising edge that launches it. The block then
treats it as the value of that cycle, exactly as if it were read at the next
rising edge. ``part_reset_i`` is asynchronous and passes a synchronizer.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Core clock, 425 MHz
   * - ``rst_ni``
     - in
     - 1
     - Core reset, active low, taken on edges of ``clk_i`` (see Clocks and
       resets below)
   * - ``tck_i``
     - in
     - 1
     - Test clock, 50 MHz
   * - ``trst_ni``
     - in
     - 1
     - TCK-domain reset, asynchronous, active low
   * - ``test_en_i``
     - in
     - 1
     - Test enable of every clock gate and reset synchronizer in the block, static. It must be low
       in functional mode and during every BIST run, and is set by the SoC
       only while it scans the flops of this block.
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - APB4 byte address, bits 1:0 ignored
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``
     - in
     - 4
     - APB4 byte strobes
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection, ignored
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data, 0 unless a read completes
   * - ``pready_o``
     - out
     - 1
     - APB4 ready
   * - ``pslverr_o``
     - out
     - 1
     - APB4 error, valid with ``pready_o``
   * - ``tdi_i``
     - in
     - 1
     - TAP data in
   * - ``tdo_o``
     - out
     - 1
     - TAP data out, bit 0 of the selected TDR
   * - ``tap_capture_dr_i``, ``tap_shift_dr_i``, ``tap_update_dr_i``
     - in
     - 1
     - TAP controller state decodes, sampled on the rising edge of ``tck_i``
   * - ``tap_sel_access_i``, ``tap_sel_seed_i``
     - in
     - 1
     - TDR selects from the chip instruction register
   * - ``scan_in_o``
     - out
     - 400
     - Scan data into chain *c* (bit *c*)
   * - ``scan_out_i``
     - in
     - 400
     - Scan data out of chain *c* (bit *c*)
   * - ``scan_en_o``
     - out
     - 1
     - Scan enable of the partition flops
   * - ``scan_shift_en_o``
     - out
     - 1
     - Shift strobe, high for one core cycle per shift
   * - ``scan_mode_o``
     - out
     - 1
     - Partition in scan mode
   * - ``cc_req_o``
     - out
     - 1
     - Capture request to the clock controller
   * - ``cc_loc_o``
     - out
     - 1
     - Capture type with the request, 1 for a launch and capture pair
   * - ``cc_ack_i``
     - in
     - 1
     - Capture acknowledge from the clock controller
   * - ``quiesce_req_o``
     - out
     - 1
     - Request to the partition to stop its traffic
   * - ``quiesce_ack_i``
     - in
     - 1
     - Partition quiesced
   * - ``iso_en_o``
     - out
     - 1
     - Isolation of the partition outputs
   * - ``part_rst_req_o``
     - out
     - 1
     - Request for a partition reset after the test
   * - ``part_rst_ack_i``
     - in
     - 1
     - Partition reset done
   * - ``part_reset_i``
     - in
     - 1
     - Partition reset is asserted by the SoC, asynchronous
   * - ``irq_o``
     - out
     - 1
     - Interrupt, level, ``|(IRQ_STATUS & IRQ_ENABLE)``
   * - ``bist_done_o``
     - out
     - 1
     - Copy of ``STATUS.DONE``
   * - ``bist_fail_o``
     - out
     - 1
     - ``STATUS.DONE`` and not ``STATUS.PASS``

The partition clocks its scan flops with the core clock gated by
``scan_shift_en_o`` during shift and by the clock controller during capture.
A shift edge is the rising edge of ``clk_i`` that ends a cycle in which
``scan_shift_en_o`` is high.

Clocks and resets
-----------------

``clk_i`` carries everything except the TDRs and the TCK half of the command
crossing. The TCK reset is asserted asynchronously and released through a
two-flop synchronizer in the TCK domain.

The core reset passes two synchronizers. The first asserts at once and
releases at the second rising edge of ``clk_i`` after ``rst_ni`` rises, so it
stretches any low pulse of ``rst_ni``, also one given while ``clk_i`` is
stopped. The second takes the first one's output on edges of ``clk_i`` in both
directions and resets the core logic. The core logic therefore enters reset
at the second rising edge of ``clk_i`` after ``rst_ni`` falls, or after
``clk_i`` starts, and leaves it at the fourth rising edge after ``rst_ni``
rises. Every core flop apart from the PRPG state changes only at an edge of
``clk_i``, also when the reset comes, and the table macros never see their
enable, write enable or address change between two rising edges.

A core reset alone returns every core-domain register to its reset value and
empties the TAP seed FIFO. The first synchronizer drives ``scan_en_o``,
``scan_shift_en_o``, ``scan_mode_o``, ``cc_req_o``, ``cc_loc_o``,
``quiesce_req_o``, ``iso_en_o``, ``part_rst_req_o``, ``irq_o``,
``bist_done_o``, ``bist_fail_o``, ``pready_o`` and ``pslverr_o`` to 0 from the
fall of ``rst_ni`` until the core logic has left reset, and it clears the PRPG
state, so ``scan_in_o`` is 0 from the first rising edge of ``clk_i`` after
``rst_ni`` falls. An APB access that starts before the core logic has left
reset waits. The APB master may be reset with the block and change its
outputs at any time after ``rst_ni`` falls, because the block holds the
address, data and strobes of a table access from its start until the table
answers. The tables are not cleared by any
reset. The SoC must reset the partition whenever it resets this block. The
TCK half of the crossing sees the core reset as a synchronized clear and
reports a command in flight as dropped (see `Drops`_).

A TCK reset alone returns the TDR control state and the TCK half of the
crossing to their reset values. The TDR shift registers are not reset,
because every scan loads them at Capture-DR first. A run in progress continues. A command that the core half had
already accepted completes in the core domain, and its result is lost; the
tester recovers it from the counters (see `TAP test data registers`_).

No port accepts a transfer while the logic behind it is in reset. APB waits
with ``pready_o`` low, and a TAP command that arrives while the core domain is
in reset is dropped and flagged in the next capture.

Test enable
-----------

Many registers of the block load through clock gates rather than enable
multiplexers. While ``test_en_i`` is high, every clock gate passes every
rising edge of its clock, so every register behind a gate loads on each edge
of ``clk_i`` or ``tck_i`` and can be scanned by the SoC. No reset reaches a
clock gate. Every reset synchronizer is bypassed while ``test_en_i`` is
high, so ``rst_ni`` and ``trst_ni`` reach their flops directly and the SoC
controls every reset from the pins.

The configuration registers then load the APB write data merged with the
addressed register on every edge, and the counters and shadow registers of a
run load on every edge too. You must therefore keep ``test_en_i`` low for the
whole of a BIST run, and reset both domains after a scan before you program
the block.

Registers
---------

Addresses are byte offsets. All registers are 32 bits wide. Reserved bits
read as 0 and ignore writes. The access types are RW (read and write), RO
(read only; a write ends with PSLVERR and has no effect), W1P (write 1 to
pulse, reads 0), and W1C (write 1 to clear).

ID holds "KL" in its upper half and the version in its lower half, major
then minor (0x0102 is version 1.2).

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Locked in a run
   * - 0x000
     - ID
     - RO
     - 0x4B4C0102
     - n/a
   * - 0x004
     - CTRL
     - W1P
     - 0
     - no
   * - 0x008
     - STATUS
     - RO
     - 0
     - n/a
   * - 0x00C
     - IRQ_ENABLE
     - RW
     - 0
     - no
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - no
   * - 0x014
     - MODE
     - RW
     - 0x100
     - yes
   * - 0x018
     - CHAIN_LEN
     - RW
     - 1
     - yes
   * - 0x01C
     - PATTERN_COUNT
     - RW
     - 1
     - yes
   * - 0x020
     - INTERVAL_LEN
     - RW
     - 1
     - yes
   * - 0x024
     - RESEED_START
     - RW
     - 0
     - yes
   * - 0x028
     - RESEED_PERIOD
     - RW
     - 1
     - yes
   * - 0x02C
     - SEED_COUNT
     - RW
     - 1
     - yes
   * - 0x030
     - MASK_RANGES
     - RW
     - 1
     - yes
   * - 0x034
     - CC_TIMEOUT
     - RW
     - 256
     - yes
   * - 0x038
     - QUIESCE_TIMEOUT
     - RW
     - 4096
     - yes
   * - 0x03C
     - RESET_TIMEOUT
     - RW
     - 4096
     - yes
   * - 0x040
     - HOLDOFF
     - RW
     - 16
     - yes
   * - 0x044
     - FAIL_MAP_LO
     - RO
     - 0
     - n/a
   * - 0x048
     - FAIL_MAP_HI
     - RO
     - 0
     - n/a
   * - 0x04C
     - FIRST_FAIL
     - RO
     - 0
     - n/a
   * - 0x050
     - LAST_SIG_LO
     - RO
     - 0
     - n/a
   * - 0x054
     - LAST_SIG_HI
     - RO
     - 0
     - n/a
   * - 0x058
     - PATTERNS_DONE
     - RO
     - 0
     - n/a
   * - 0x05C
     - TAP_CMD_COUNT
     - RO
     - 0
     - n/a
   * - 0x060
     - TAP_SEED_COUNT
     - RO
     - 0
     - n/a
   * - 0x064
     - SEED_FIFO
     - RO
     - 0
     - n/a
   * - 0x200-0x3FF
     - Golden table window
     - RW
     - none
     - yes
   * - 0x400-0x5FF
     - Seed table window
     - RW
     - none
     - yes
   * - 0x800-0xFFF
     - Mask table window
     - RW
     - none
     - yes

Every other address is unmapped. An access to it ends with PSLVERR, and a read
returns 0. Byte strobes apply to every write, and a write changes only the
strobed bytes of a register or table word. A bit of CTRL or IRQ_STATUS acts
only when byte 0 is strobed. A write with ``pstrb_i`` = 0 therefore has no
effect, and it ends with PSLVERR only at an RO or unmapped address, or at a
locked register or a table while BUSY is 1.

Register fields
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Description
   * - CTRL
     - 0
     - START
     - Start a run (see `Run start and end`_)
   * - CTRL
     - 1
     - ABORT
     - Abort the run in progress; no effect while idle
   * - STATUS
     - 0
     - BUSY
     - A run is in progress, from START until the edge after the partition
       is released
   * - STATUS
     - 1
     - DONE
     - The last run has ended; cleared by a legal START
   * - STATUS
     - 2
     - PASS
     - The last run ended with no miscompare, abort or timeout
   * - STATUS
     - 3
     - FAIL
     - At least one interval miscompared in the last run
   * - STATUS
     - 4
     - CFG_ERR
     - The last START was refused for an illegal configuration
   * - STATUS
     - 5
     - ABORTED
     - The last run was aborted
   * - STATUS
     - 6
     - CC_TIMEOUT
     - A capture acknowledge timed out
   * - STATUS
     - 7
     - QUIESCE_TIMEOUT
     - The quiesce acknowledge timed out
   * - STATUS
     - 8
     - RESET_TIMEOUT
     - The partition reset acknowledge timed out
   * - STATUS
     - 9
     - ABORT_APB
     - Abort source: APB write to CTRL.ABORT
   * - STATUS
     - 10
     - ABORT_TAP
     - Abort source: TAP write to CTRL.ABORT
   * - STATUS
     - 11
     - ABORT_PART
     - Abort source: ``part_reset_i``
   * - STATUS
     - 12
     - ABORT_CC
     - Abort source: capture acknowledge timeout
   * - STATUS
     - 13
     - SEED_OVERRUN
     - A TAP seed was dropped with the FIFO full, or a TAP command or seed
       was updated while one was in flight. Cleared by a legal START
   * - STATUS
     - 17:16
     - PHASE
     - 0 idle, 1 entry, 2 scan, 3 exit. PHASE is 0 from the edge at which
       the partition is released
   * - IRQ_ENABLE, IRQ_STATUS
     - 0
     - DONE
     - A run ended (passed, failed or aborted)
   * - IRQ_ENABLE, IRQ_STATUS
     - 1
     - FAIL
     - An interval miscompared
   * - IRQ_ENABLE, IRQ_STATUS
     - 2
     - ERROR
     - Configuration error or any timeout
   * - MODE
     - 1:0
     - SHIFT_RATE
     - 0 full, 1 half, 2 quarter rate; 3 is illegal
   * - MODE
     - 2
     - CAPTURE
     - 0 single capture (stuck-at), 1 launch and capture pair
   * - MODE
     - 3
     - SEED_SOURCE
     - 0 seed table, 1 TAP seed FIFO (deterministic mode)
   * - MODE
     - 4
     - DIAG_MODE
     - 0 compare, 1 dump
   * - MODE
     - 9:8
     - SE_SETTLE
     - Scan-enable settle time S in slots, 1 to 3; 0 is illegal
   * - CHAIN_LEN
     - 9:0
     - L
     - Shifts per pattern, 1 to 512
   * - PATTERN_COUNT
     - 20:0
     - P
     - Patterns per run, 1 to 2^20
   * - INTERVAL_LEN
     - 20:0
     - I
     - Patterns per interval, at least 1, with P <= 64 I
   * - RESEED_START
     - 20:0
     - RS
     - Pattern of the first reseed
   * - RESEED_PERIOD
     - 20:0
     - RP
     - Patterns between reseeds, at least 1
   * - SEED_COUNT
     - 20:0
     - N
     - Seeds used by the run, seed 0 included
   * - MASK_RANGES
     - 4:0
     - R
     - Mask range descriptors in use, 1 to 16
   * - CC_TIMEOUT
     - 15:0
     -
     - Cycles to wait for each edge of ``cc_ack_i``, at least 1
   * - QUIESCE_TIMEOUT
     - 15:0
     -
     - Cycles to wait for ``quiesce_ack_i``, at least 1
   * - RESET_TIMEOUT
     - 15:0
     -
     - Cycles to wait for ``part_rst_ack_i``, at least 1
   * - HOLDOFF
     - 7:0
     -
     - Cycles after ``quiesce_req_o`` falls in which a late acknowledge can
       still arrive
   * - FAIL_MAP_LO, FAIL_MAP_HI
     - 31:0
     -
     - Bit *i* set when interval *i* miscompared in the last run
   * - FIRST_FAIL
     - 5:0
     - INDEX
     - First failing interval of the last run
   * - FIRST_FAIL
     - 31
     - VALID
     - INDEX is valid
   * - LAST_SIG_LO, LAST_SIG_HI
     - 31:0
     -
     - The most recent interval signature, bits 31:0 and 63:32
   * - PATTERNS_DONE
     - 20:0
     -
     - Patterns captured so far in the current or last run
   * - TAP_CMD_COUNT
     - 15:0
     -
     - TAP access commands accepted since the last START or core reset
   * - TAP_SEED_COUNT
     - 20:0
     -
     - TAP seeds accepted into the FIFO since the last START or core reset
   * - SEED_FIFO
     - 6:0
     - LEVEL
     - Seeds in the TAP seed FIFO, 0 to 64

STATUS bits 1 to 13 keep their value until the next legal START, except
CFG_ERR, which is set or cleared by every START. A legal START clears DONE,
PASS, FAIL, ABORTED, the timeouts, the abort sources, SEED_OVERRUN,
FAIL_MAP, FIRST_FAIL and PATTERNS_DONE. LAST_SIG keeps its value until the
next interval signature.

APB behaviour
~~~~~~~~~~~~~

A register access is carried out on the rising edge that ends its setup
phase, and the transfer completes on the next edge with ``pready_o`` high. A
write therefore takes effect one edge before it completes, and a read returns
the value the register held before that edge. In this document an APB write
"executes" on the edge that ends its setup phase.

Register accesses complete in the access phase with no wait states, except in
the two cycles after the core logic leaves reset and when a TAP access wins the
arbiter in the same cycle, which adds one wait state. Table accesses insert wait states
(see `Tables`_). ``pslverr_o`` is high only in the cycle in which
``pready_o`` is high. ``prdata_o`` is 0 except in the completing cycle of a
read.

An access ends with PSLVERR and has no effect in these cases:

* an unmapped address;
* a write to an RO register;
* a write to a locked register or any table access while BUSY is 1;
* a write of START while BUSY is 1 (the run continues);
* a write of START and ABORT together while idle (nothing starts).

CTRL.ABORT, IRQ_ENABLE and IRQ_STATUS writes are always accepted. A write of
START and ABORT together while busy aborts the run without an error.

Illegal configuration
~~~~~~~~~~~~~~~~~~~~~

A START with any of the following is refused. No output moves, STATUS.CFG_ERR
and IRQ_STATUS.ERROR are set, and the results of the previous run stay as
they were.

* L = 0 or L > 512;
* P = 0 or P > 2^20;
* I = 0, or P > 64 I;
* N = 0; N > 64 with SEED_SOURCE = 0; N > 2^20 with SEED_SOURCE = 1;
* RP = 0;
* RS = 0 with N > 1;
* R = 0 or R > 16;
* SHIFT_RATE = 3 or SE_SETTLE = 0;
* any timeout of 0.

Tables
------

The tables live in three single-port SRAM macros that belong to the block
while a run is in progress and to the APB window while idle. Each window is
addressed in 32-bit words. A table access inserts wait states until the
owning unit has finished it, at most 8. A write into a wider macro word is a
read, merge and write inside the owning unit. The contents are undefined after power-up and kept through every
reset.

A table write that meets a core reset is made whole when its macro write
comes at or before the edge at which the core logic enters reset, and is not
made otherwise. Its word then holds its old or its new value, and no other
word changes. This holds for APB and TAP writes to the windows, TAP seeds
written into the FIFO and dump writes.

.. list-table::
   :header-rows: 1

   * - Window
     - Macro
     - Layout
   * - Golden, 0x200 + 8 i + 4 h
     - 128 x 64
     - Interval *i* (0 to 63) golden signature, h = 0 for bits 31:0 and
       h = 1 for bits 63:32
   * - Seed, 0x400 + 8 k + 4 h
     - 128 x 64
     - Seed *k* (0 to 63), h as above. Macro words 64 to 127 hold the TAP
       seed FIFO and are not visible
   * - Mask, 0x800 + 32 w + 4 b
     - 64 x 256
     - Bits 32 b + 31 to 32 b of macro word *w* (0 to 63)

Mask set *s* (0 to 15) occupies macro words 2 s and 2 s + 1. Bit *c* of word
2 s is the mask bit of chain *c* for c < 256, and bit c - 256 of word 2 s + 1
is the mask bit of chain *c* for c >= 256. Bits 144 to 255 of the odd words
are unused. A mask bit of 1 blocks its chain.

Range descriptor *d* (0 to 15) is the 32-bit lane d mod 8 of macro word
32 + d div 8, so descriptor *d* is at 0x800 + 0x400 + 4 d. Bits 20:0 hold
the first pattern of the range and bits 27:24 the mask set.

Scan timing
-----------

Slots
~~~~~

All scan activity is counted in slots. A slot lasts *K* core cycles, where K
is 1, 2 or 4 for SHIFT_RATE 0, 1 or 2. A shift slot ends with a shift edge:
``scan_shift_en_o`` is high in its last core cycle only. Shift edges are
therefore at least K cycles apart. A pattern is L shift slots followed by a
capture window. S is MODE.SE_SETTLE.

Capture window
~~~~~~~~~~~~~~

The window between the last shift edge of pattern *p* and the first shift edge
of pattern *p + 1* runs as follows, with cycles numbered from the cycle after
the last shift edge.

1. ``scan_en_o`` falls on the last shift edge, so it is low from cycle 0.
2. ``cc_req_o`` rises at the start of cycle S K - 1 and ``cc_loc_o`` is
   valid with it and stays stable while ``cc_req_o`` is high. It rises only
   if ``cc_ack_i`` has been sampled low since the previous request fell;
   otherwise it waits for that, and the wait counts toward CC_TIMEOUT.
3. The clock controller may pulse the partition clock from cycle S K on.
   For CAPTURE = 0 it gives one capture pulse, for CAPTURE = 1 a launch and
   capture pair. It raises ``cc_ack_i`` no earlier than the cycle of its last
   pulse, and drops it after it has seen ``cc_req_o`` low.
4. On the rising edge that ends the first cycle in which ``cc_ack_i`` is high,
   ``cc_req_o`` falls and ``scan_en_o`` rises.
5. ``scan_en_o`` stays high for at least S K cycles before the first shift
   slot of pattern *p + 1* begins. The window is longer only when the next
   seed has not arrived in deterministic mode (see `seed loading`_).

With S = 1 and a clock controller that raises ``cc_ack_i`` in the cycle after
it first sees ``cc_req_o`` (after the second pulse for a pair), the distance
between the first shift edges of two patterns is:

.. list-table::
   :header-rows: 1

   * - SHIFT_RATE
     - Single capture
     - Pulse pair
     - Limit, L + 4 slots
   * - full (K = 1)
     - L + 3 cycles
     - L + 4 cycles
     - L + 4 cycles
   * - half (K = 2)
     - 2 L + 5 cycles
     - 2 L + 6 cycles
     - 2 L + 8 cycles
   * - quarter (K = 4)
     - 4 L + 9 cycles
     - 4 L + 10 cycles
     - 4 L + 16 cycles

A wait for ``cc_ack_i`` (high in step 4, or low in step 2) that lasts
CC_TIMEOUT cycles ends the run as an abort with STATUS.CC_TIMEOUT and
STATUS.ABORT_CC. ``cc_req_o`` then falls.

Run start and end
~~~~~~~~~~~~~~~~~

When the partition has entered scan mode, ``scan_en_o`` rises and stays high
for at least S K cycles before the first shift slot of pattern 0. After the
capture of pattern P - 1 and its window, L final unload shifts follow.
``scan_en_o`` falls on the last shift edge of the final unload and stays low
while the block is idle. The PRPG keeps stepping through the final unload.

A run of P patterns therefore takes P (L + window) slots, plus L slots of final
unload, plus the drain of the unload pipeline (5 cycles) and the last compare
or dump write.

Load path
---------

PRPG
~~~~

The PRPG is a 64-bit Fibonacci LFSR. Its state is ``S[63:0]``, and one step
is::

    S' = { ^(S & PrpgFeedback), S[63:1] }

where ``PrpgFeedback`` has bit j set for each term x^j (j < 64) of the
primitive polynomial x^64 + x^4 + x^3 + x + 1. Bit i of the state at step k is
therefore element k + i of one maximal-length sequence.

The PRPG steps on every shift edge of a run, final unload included, and on no
other edge. On the edge that loads a seed (see `seed loading`_), S becomes the seed.

Phase shifter
~~~~~~~~~~~~~

Chain *c* receives ``S[a] ^ S[b] ^ S[d]``, where a, b and d are
``phase_tap(c, 0)`` to ``phase_tap(c, 2)`` of the package ``kl_tables_pkg``.
The phase shifter and compactor tap tables are the constant tables of that
package, which ships with the RTL and is part of this specification. Its
generator checks that any two chains are more than 2^20 x 516 steps apart on
the PRPG sequence.

``scan_in_o`` is loaded on every core edge with the phase-shifted next state
of the PRPG, so at all times ``scan_in_o[c]`` equals the phase shifter output
of chain c for the current state S. At a shift edge the partition therefore
takes the phase shifter output of the state before the step. ``scan_in_o`` is
0 from the first clock edge of a core reset until the first seed is loaded.

Which state lands in which cell
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Number the shift edges of pattern *p* j = 0 to L - 1, and the cells of a chain
of exactly L flops by their distance from the scan output, position 0 being
the flop that drives ``scan_out_i``. The bit shifted in at edge j ends in
position j when the load completes, so the first bit of a load ends next to
the scan output. If pattern *p* begins with
PRPG state T (the seed itself after a reseed), edge j shifts in the phase
shifter output of T stepped j times. Without a reseed, pattern p + 1 begins
with T stepped L times.

.. _seed loading:

Seeds
~~~~~

The run uses N seeds. Seed 0 is loaded before the first shift of pattern 0.
Seed k, for 1 <= k < N, is loaded before the first shift of pattern
RS + (k - 1) RP, unless that pattern is P or later, in which case it is never
loaded and the final unload does not wait for it. Between reseeds the PRPG
runs on.

With SEED_SOURCE = 0, seed k is entry k of the seed table. With SEED_SOURCE = 1
the seeds are taken in order from the head of the TAP seed FIFO. A reseed
never adds a cycle when the seed is available. In deterministic mode a seed
that has not arrived when it is due holds the window in step 5 with
``scan_en_o`` high until it arrives or the run is aborted. This wait is paced
by the tester and is not part of the per-pattern cost.

For example, RS = 16,384, RP = 1 and N = 33 apply 16,384 random patterns from
seed 0 and then 32 patterns that each begin with their own seed.

Unload path
-----------

Unload order
~~~~~~~~~~~~

The response of pattern *p* is unloaded at the L shift edges that load
pattern p + 1, or at the final unload for p = P - 1. At unload edge j the bit
leaving chain c is the value of ``scan_out_i[c]`` in the cycle that ends with
the edge, which is position j of the captured response. The shifts that load
pattern 0 carry no response.

Masking
~~~~~~~

Mask range *d* covers patterns from its first pattern F_d up to F_(d+1) - 1,
and the last range in use (d = R - 1) runs to the end. F_0 is taken as 0
whatever descriptor 0 holds. The response of pattern *p* is masked with the
set of the range that contains *p*. The block moves to range d + 1 in the
window after the capture of pattern F_(d+1), before the unload of its
response. A descriptor whose first
pattern is not greater than the first pattern of the range before it (0 for
range 0) is never reached, so
that range and all later ones are not used. A mask that blocks every chain is
legal; the compactor then sees zeros.

A masked chain contributes 0 to the compactor whatever ``scan_out_i[c]``
carries, including X.

Compactor
~~~~~~~~~

The compactor turns the 400 masked bits of one unload edge into a 64-bit
vector v. Bit o of v is the XOR of the masked bits of every chain c for
which one of ``compactor_tap(c, 0)`` to ``compactor_tap(c, 2)`` of
``kl_tables_pkg`` equals o. Each chain drives three outputs, and no two
chains drive the same three, so an error on one chain, on two chains, or on
any odd number of chains in one shift changes v.

GLFSR
~~~~~

v is read as four symbols of GF(2^16): bits 16 j + 15 to 16 j form symbol u_j,
and bit 16 j + k is the coefficient of z^k. The field is GF(2)[z] / p(z) with
p(z) = z^16 + z^5 + z^3 + z^2 + 1 (``FieldPoly`` = 0x1002D). The GLFSR state
is R(x) = r_3 x^3 + r_2 x^2 + r_1 x + r_0 with r_j in GF(2^16), held as the
64-bit signature with r_j in bits 16 j + 15 to 16 j. For every unload edge of
an interval, in order, it takes::

    R' = (x^4 R + u_0 x^3 + u_1 x^2 + u_2 x + u_3) mod Phi(x)

with Phi(x) = x^4 + g_3 x^3 + g_2 x^2 + g_1 x + g_0 = x^4 + z x^2 + z^3 x + z^2,
which is primitive over GF(2^16). In ``kl_tables_pkg``, ``PhiG<i>`` holds g_i,
so ``PhiG3`` to ``PhiG0`` are 0x0000, 0x0002, 0x0008 and 0x0004. Each
interval starts from R = 0. The interval signature is R after the last unload
edge of the interval, which is the remainder of the symbol stream u_0, u_1,
u_2, u_3 of the first edge, then those of the next edge, and so on, read as a
polynomial whose earliest symbol is the highest power, modulo Phi.

Intervals
~~~~~~~~~

Interval *i* holds the responses of patterns i I to min((i + 1) I, P) - 1.
Its signature is complete after the last unload edge of its last pattern. A
run has ceil(P / I) intervals, at most 64, and the last one may be shorter.

Diagnosis
---------

In compare mode (DIAG_MODE = 0) each interval signature is compared with
golden entry *i*. A mismatch sets bit *i* of FAIL_MAP, sets STATUS.FAIL and
IRQ_STATUS.FAIL, and, for the first mismatch of the run, sets FIRST_FAIL to
i with VALID. In dump mode (DIAG_MODE = 1) each interval signature is written
to golden entry *i* and nothing is compared. In both modes LAST_SIG takes each
signature as it completes. The run ends only after the last interval's compare
or write has finished.

Partition handshake
-------------------

Entry
~~~~~

After a legal START the block raises ``quiesce_req_o``, waits for
``quiesce_ack_i``, raises ``iso_en_o`` on the next edge and ``scan_mode_o``
on the edge after that, and then starts the scan run. ``quiesce_req_o`` is
raised only when both of these hold:

* ``quiesce_ack_i`` is low;
* at least HOLDOFF cycles have passed since ``quiesce_req_o`` last fell.

If ``quiesce_ack_i`` does not arrive within QUIESCE_TIMEOUT cycles of the
rise of ``quiesce_req_o``, the block drops ``quiesce_req_o``, sets
STATUS.QUIESCE_TIMEOUT and IRQ_STATUS.ERROR, and ends the run without a reset
request. HOLDOFF must cover the longest time between the fall of
``quiesce_req_o`` and the last change of ``quiesce_ack_i`` that it can cause.

The wait before the request is bounded as well. If ``quiesce_ack_i`` is
sampled high on QUIESCE_TIMEOUT consecutive rising edges of ``clk_i`` while
the block waits to raise ``quiesce_req_o``, the run ends with
STATUS.QUIESCE_TIMEOUT, IRQ_STATUS.ERROR and DONE. ``quiesce_req_o`` never
rises in that run, and no reset is requested. A low sample restarts the
count. An abort accepted before the edge that takes the last of those samples
ends the run without QUIESCE_TIMEOUT.

The count starts on the first edge after the one that completes the APB write
of START. When the acknowledge is high from START on, BUSY falls and DONE
rises on the edge QUIESCE_TIMEOUT + 1 cycles after the edge that completes
the write. A START written through the TAP takes effect on the edge at which
the core domain executes it, and BUSY then falls QUIESCE_TIMEOUT + 2 cycles
after that edge.

Exit
~~~~

After the last compare or dump write, or after an abort once ``scan_mode_o``
has risen and the scan run has stopped, ``scan_mode_o`` falls, then
``part_rst_req_o`` rises on the next edge. When ``part_rst_ack_i`` is seen
high, ``part_rst_req_o``, ``iso_en_o`` and ``quiesce_req_o`` fall together.
If the acknowledge is not seen in the RESET_TIMEOUT cycles that follow the
rise of ``part_rst_req_o``, the same three outputs fall RESET_TIMEOUT cycles
after that rise, and STATUS.RESET_TIMEOUT and IRQ_STATUS.ERROR are set. The
run ends on the next edge, at which BUSY falls and STATUS.DONE and
IRQ_STATUS.DONE are set. Every way a run can end (also a quiesce timeout or
an abort during entry) ends it on the edge after the partition outputs are
released, in the same way. In that case you must reset the partition before
it is used again, because its flops hold scan data. ``part_rst_req_o`` is
raised only while ``part_rst_ack_i`` is low.

If ``part_rst_ack_i`` is still high from an earlier reset when
``scan_mode_o`` falls, the request waits for it to fall. That wait counts
toward the same RESET_TIMEOUT, which then runs from the fall of
``scan_mode_o``. If the stale acknowledge never falls, the three outputs fall
RESET_TIMEOUT cycles after ``scan_mode_o`` without a request. Whether or not
the acknowledge was stale, the three outputs fall at most RESET_TIMEOUT + 1
cycles and BUSY at most RESET_TIMEOUT + 2 cycles after ``scan_mode_o`` falls.

Abort
~~~~~

A run is aborted by a write of 1 to CTRL.ABORT from APB or the TAP, by
``part_reset_i``, or by a capture acknowledge timeout. ``part_reset_i`` counts
as an abort only from the rise of ``quiesce_req_o`` until the rise of
``part_rst_req_o``; afterwards it is the expected answer to the reset request.
Aborts that arrive while one is being handled are the same abort, and
STATUS records every source.

An abort is accepted on the edge at which the APB write of CTRL.ABORT
executes (one edge before it completes),
on the edge at which the core domain executes the TAP write of CTRL.ABORT, on
the edge at which a capture acknowledge wait times out, and on the fourth
rising edge of ``clk_i`` after ``part_reset_i`` rises. That asynchronous input
passes two synchronizer flops and a registered edge detector, and its rise
counts only if ``quiesce_req_o`` is high and ``part_rst_req_o`` is low in the
cycle that ends with the third edge after its rise. A capture request raised
on or before the edge at which the abort is accepted is a request in flight.
No request is raised after that edge.

After an abort:

* no shift edge occurs later than 2 cycles after the abort is accepted;
* a capture request in flight is finished, or ended by its timeout, and
  ``scan_en_o`` stays low at an acknowledge seen after the edge at which the
  abort is accepted;
* during entry, before ``scan_mode_o`` has risen, ``quiesce_req_o`` is held
  until ``quiesce_ack_i`` arrives or times out, and the partition is then
  released without a reset request;
* otherwise the exit sequence runs as above.

The time from an accepted abort to BUSY = 0 is at most
CC_TIMEOUT + max(QUIESCE_TIMEOUT, RESET_TIMEOUT) + 16 cycles.

Error outcomes
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Condition
     - Outcome
   * - START with an illegal configuration
     - Not started, CFG_ERR, ERROR interrupt
   * - START while busy
     - Ignored, PSLVERR
   * - Configuration or table access while busy
     - No effect, PSLVERR
   * - Unmapped address, write to an RO register
     - No effect, PSLVERR, read data 0
   * - Quiesce acknowledge timeout
     - Not started, partition released, QUIESCE_TIMEOUT, ERROR interrupt
   * - Quiesce acknowledge high for QUIESCE_TIMEOUT cycles before the request
     - Not started, no request, QUIESCE_TIMEOUT, ERROR interrupt
   * - Capture acknowledge timeout
     - Abort, CC_TIMEOUT and ABORT_CC, ERROR interrupt
   * - Partition reset acknowledge timeout
     - Everything released, RESET_TIMEOUT, ERROR interrupt
   * - ``part_reset_i`` during a run, also during a pulse pair
     - Abort, ABORT_PART
   * - TAP seed with the FIFO full, TAP command or seed while one is in flight
     - Dropped, SEED_OVERRUN and OVERRUN
   * - Seed FIFO empty when a seed is due
     - Wait in the capture window until it arrives or the run is aborted
   * - TAP command or seed during a core reset
     - Dropped, RESULT 3 or DROPPED, with OVERRUN in the next capture from
       the fourth TCK edge of the reset on (see `Drops`_)

Every run that ends, for whatever reason, sets STATUS.DONE and
IRQ_STATUS.DONE. STATUS.PASS is set only when the run completed with no
miscompare, no abort and no timeout.

TAP test data registers
-----------------------

Both TDRs are 64 bits wide and shift toward bit 0, ``tdi_i`` entering bit 63
and ``tdo_o`` showing bit 0. On a rising edge of ``tck_i`` with the TDR's
select high, ``tap_capture_dr_i`` loads the capture value, ``tap_shift_dr_i``
shifts, and ``tap_update_dr_i`` takes the shifted value as a command.

Access TDR
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Update (command)
     - Capture (status)
   * - 31:0
     - Write data
     - Read data of the last finished command
   * - 43:32 / 32
     - Byte address (43:32)
     - PENDING (32): a command is in flight
   * - 44 / 34:33
     - WRITE (44)
     - RESULT (34:33): 0 none, 1 done, 2 error, 3 dropped
   * - 45 / 35
     - VALID (45): 0 shifts status only
     - OVERRUN (35): a command or seed was dropped (see `Drops`_)
   * - 51:36
     -
     - TAP_CMD_COUNT
   * - 63:52
     - reserved, 0
     - 0

A command performs one APB-equivalent access with all byte strobes set, and
RESULT 2 stands for PSLVERR. PENDING is also set after a reset of either
domain until the TCK side holds a copy of the core counters made after that
reset. After a TCK reset with no command in flight, the counters are valid
in every capture from the fifth rising edge of ``tck_i`` after ``trst_ni`` is
released. A command is in flight from its Update-DR until
its result has returned to the TCK domain. A command updated while one is in
flight is dropped. A register access result is valid in a
capture that comes at least 8 rising edges of ``tck_i`` after the Update-DR,
so you need at least 6 Run-Test/Idle cycles on the shortest path. Table
accesses and an APB access that wins the arbiter can take longer, and
PENDING tells you to capture again.

Seed TDR
~~~~~~~~

An Update-DR with ``tap_sel_seed_i`` sends the 64-bit shifted value as one
seed to the TAP seed FIFO. Capture bits 0 PENDING, 1 DROPPED (last seed was
dropped because the FIFO was full), 2 OVERRUN, 9:3 the FIFO level including a
seed in flight, 52:32 TAP_SEED_COUNT, other bits 0. A seed updated while one
is in flight is dropped.

Drops
~~~~~

OVERRUN is one sticky flag in the TCK domain, shown in bit 35 of the access
capture and bit 2 of the seed capture. It is set when a drop becomes known in
the TCK domain:

* at the Update-DR of a command or seed that is dropped there, because one is
  in flight or because the crossing is still closed after a reset of either
  domain;
* when the acknowledge returns for a seed that the core domain dropped
  because the FIFO was full.

A Capture-DR of either TDR that loads OVERRUN as 1 clears it. A set and a
clear on the same TCK edge leave it set, so that capture shows 1 and the next
one shows 1 again. A TCK reset clears the flag. START has no effect on it.

Every drop therefore shows as OVERRUN = 1 in the first capture after the drop
is known in the TCK domain, whatever the phase between TCK and ``clk_i``. A
seed dropped for a full FIFO is known only when its acknowledge returns, so a
capture that shows PENDING = 1 for the dropped seed's own transfer may still
show OVERRUN = 0, and the next capture with PENDING = 0 shows 1. If an access
capture falls in between and shows the flag, that capture clears it.

The core reset reaches the TCK side through a synchronizer. A command or
seed that the core acknowledged before it entered reset can still be
reported as done (RESULT 1 or 2, or DROPPED = 0), and such a seed is lost
with the FIFO all the same. Any other command or seed in flight when the
core logic enters reset, or updated at one of the first two rising edges of
``tck_i`` after that edge, is reported by RESULT 3 or DROPPED only. One
updated at the third edge is reported either way, and from the fourth edge on
a command or seed is dropped at its Update-DR with OVERRUN as well.

STATUS.SEED_OVERRUN records a seed dropped for a full FIFO and a command or
seed updated while one was in flight. A drop of the second kind reaches it
through the crossing a few TCK cycles after its Update-DR.

Crossing
~~~~~~~~

Commands and seeds cross from TCK to the core domain through a four-phase
handshake with bundled data. APB and TAP register accesses meet in one
arbiter in the core domain; on a collision they alternate, the first
collision after reset going to APB. Each half of the crossing is reset only
by its own domain. The other domain's reset reaches it as a synchronized
clear that is applied between commands.

A core reset raises a notice to the TCK side, which drops the command or seed
in flight and echoes the notice back. The core clears its notice when it sees
the echo high. The echo can still be high from an earlier notice when two
core resets come close together, so the TCK side takes no command or seed
after a core notice until it has received the first status copy sent after
the notice fell. The core sends that copy only after it has seen the echo
fall, which completes the four-phase exchange. A command or seed sent before
that copy is dropped as during the reset (RESULT 3, or DROPPED and OVERRUN).
PENDING stays set in both captures until that copy has arrived, so wait for
PENDING to clear after a core reset before you send. A status copy that is
still waiting when the echo rises again is withdrawn and sent anew.

The exchange relies on ``clk_i`` running at least twice as fast as
``tck_i`` whenever TCK runs. Keep ``clk_i`` running while you use the TAP,
because with a stopped core clock the TCK side can take an old echo as the
answer to a second TCK reset.

TAP seed FIFO
~~~~~~~~~~~~~

The FIFO holds 64 seeds in words 64 to 127 of the seed macro. Seeds written
while idle are kept for the next START. The FIFO is emptied at the end of
every run, at an abort and at a core reset (a seed accepted just before
the reset included), so no seed of one run is used by
the next. A seed that arrives while 64 are held, the one in flight included,
is dropped with SEED_OVERRUN. A FIFO write and a seed prefetch that meet on
the macro port are served in turn, the prefetch first, and the other waits
one cycle.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - APB and TAP register access in the same cycle
     - Alternate, APB first after reset
   * - CTRL.ABORT from APB and from the TAP in the same cycle
     - One abort, ABORT_APB and ABORT_TAP both set
   * - ``part_reset_i`` and an APB abort in the same cycle
     - One abort, both sources set
   * - START and ABORT in one write
     - See `APB behaviour`_
   * - START from APB and from the TAP in the same cycle
     - The arbiter serves APB first; the later START ends with PSLVERR or
       RESULT 2
   * - Run end and an abort in the same cycle
     - An abort accepted on the edge at which the run ends (DONE is set) or
       later is ignored, and the run ends as it would have. An abort
       accepted one edge earlier, on the edge at which the partition outputs
       fall, is recorded: STATUS.ABORTED and the source are set and PASS is
       0, although the exit has already finished
   * - TAP seed write and a seed prefetch on the seed macro
     - Prefetch first, the write one cycle later
   * - Capture acknowledge timeout and an abort
     - One abort, both sources set
   * - Capture acknowledge seen on the edge at which an abort is accepted
     - ``scan_en_o`` rises as in step 4 of `Capture window`_ and falls on the
       next edge. No shift follows
   * - IRQ_STATUS clear and a new event in the same cycle
     - The event wins and the bit stays set. The two meet when the clear
       executes on the edge that sets the bit, which is the edge at which
       ``irq_o`` rises, so a clear that completes one edge after ``irq_o``
       rises leaves the bit set
   * - Abort accepted on the edge at which a held quiesce acknowledge times
       out before the request
     - One end, with ABORTED, the abort source and QUIESCE_TIMEOUT
   * - TAP drop and a legal START
     - OVERRUN keeps the drop. STATUS.SEED_OVERRUN is cleared by the START
       and set again if the drop reaches the core domain after it
   * - TAP drop and a Capture-DR on the same TCK edge
     - The capture shows OVERRUN = 1 and the flag stays set

.. include:: mbist_interface.rst

.. include:: ssn_interface.rst
