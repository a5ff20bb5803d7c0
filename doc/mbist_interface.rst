Memory BIST interface specification
===================================

kl_mbist tests a set of one-port SRAM macros with March programs at the core
clock, analyzes the failures of each macro while its test runs, and repairs
the macro with the spare rows and spare IOs of its collar. It is used on its
own, without the LBIST block. One controller serves every macro, and each
macro sits behind a collar that holds its repair. This part specifies what
you see at the ports and registers of the reference configuration
``kl_mbist_top`` and at the ports of the collar, and every number that a
testbench needs. The shared definitions are in ``rtl/kl_mbist_pkg.sv`` and
the register offsets in ``sw/kl_mbist_regs.h``.

Overview of a run
-----------------

You select the memories, the program, the backgrounds and the repair options
while the block is idle and write START, or the system pulses ``start_i``,
which runs the key-on configuration. The controller asks the system for the
memories with ``mem_req_o`` and waits for ``mem_ack_i``. It then takes the
selected memories one after another in index order. For each memory it runs
the program once per selected background over every physical column with the
repair bypassed (the raw test), analyzes the fail records of that test, loads
the repair into the collar when the memory is repairable and repair is on,
and runs the program again through the repair (the verify test) when a new
repair was loaded and verify is on. It then releases the memories, raises
``done_o`` and sets ``pass_o`` when every selected memory passed or was
repaired.

The repair outlives a reset of the controller, because the functional users
of the memories keep running on the repaired memories. Only the power-on
reset ``por_ni`` clears it.

Reference configuration
-----------------------

``kl_mbist_top`` holds the controller and three collars.

.. list-table::
   :header-rows: 1

   * - Memory
     - Macro
     - Words
     - Data bits
     - Spare rows (R)
     - Spare IOs (C)
     - Physical columns
   * - 0
     - fakeram7_256x34
     - 256
     - 32
     - 2
     - 2
     - 34
   * - 1
     - fakeram7_2048x39
     - 2048
     - 39
     - 2
     - 0
     - 39
   * - 2
     - fakeram7_64x256
     - 64
     - 254
     - 1
     - 2
     - 256

A memory has *W* words and *D* data bits. Its macro has *P = D + C*
physical columns, numbered from 0. Columns *D* to *P - 1* are the spare IOs.
The collar accepts 2 to 65,536 words, 8 to 512 physical columns and R and C
from 0 to 2. The controller takes up to eight memories, described by a
constant table of ``kl_mbist_geom_t`` entries (last address, last physical
column, R, C).

Ports
-----

Every port belongs to ``clk_i``. Outputs are driven from flops, except
``busy_o`` and ``irq_o``, which are a gate away from flops, and the
functional read data ``memN_rdata_o``, which comes from the macro through the
read steering. The synchronous inputs (the APB4 request, ``start_i``,
``mem_ack_i`` and every functional port input) are registered on the falling
edge of ``clk_i`` before any logic reads them. Each of them must therefore
settle within half a cycle of the rising edge that launches it, and the block
treats it as the value of that cycle. In this document an input is *seen* at
a rising edge when it had that value at the falling edge before.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Core clock, 425 MHz, also the clock of the macros
   * - ``rst_ni``
     - in
     - 1
     - Controller reset, asynchronous, active low
   * - ``por_ni``
     - in
     - 1
     - Power-on reset, asynchronous, active low
   * - ``test_en_i``
     - in
     - 1
     - Static scan test enable: opens every clock gate and bypasses both reset
       synchronizers
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 request
   * - ``paddr_i``
     - in
     - 12
     - APB4 byte address; bits 1 and 0 are ignored
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``, ``pprot_i``
     - in
     - 4, 3
     - Ignored: a write always writes the whole register
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data, zero outside the cycle that completes a read
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1 each
     - APB4 response
   * - ``start_i``
     - in
     - 1
     - Start of a key-on run; a run starts at the edge after it is first
       seen high after being seen low. A reset counts as seen low, so a
       level held high over a reset release starts a run
   * - ``done_o``
     - out
     - 1
     - The last run has ended; cleared by the next start
   * - ``pass_o``
     - out
     - 1
     - The last run passed; valid while ``done_o`` is high, low otherwise
   * - ``irq_o``
     - out
     - 1
     - Interrupt, level, ``|(IRQ_STATUS & IRQ_ENABLE)``
   * - ``mem_req_o``
     - out
     - 1
     - Request for the memories, four-phase
   * - ``mem_ack_i``
     - in
     - 1
     - The system has stopped using the memories
   * - ``memN_ce_i``
     - in
     - 1
     - Functional access of memory N
   * - ``memN_we_i``
     - in
     - 1
     - Write (1) or read (0)
   * - ``memN_addr_i``
     - in
     - 8, 11, 6
     - Word address of memories 0, 1, 2
   * - ``memN_wdata_i``
     - in
     - 32, 39, 254
     - Write data
   * - ``memN_rdata_o``
     - out
     - 32, 39, 254
     - Read data, in the cycle after a read that was taken, zero otherwise
   * - ``memN_busy_o``
     - out
     - 1
     - The functional port takes no access

Clocks and resets
-----------------

There is one clock. The controller, the collars and the macros run on
``clk_i`` at 425 MHz (2,353 ps).

There are two resets, both asynchronous and active low, each released
through a reset synchronizer two edges after the pin rises. Each collar has a
functional side (its repair register and the staging of a new repair, the
row match and read select of the functional path, and ``busy_o``), which
``por_ni`` alone resets, and spare-row flops, which have no reset. Its BIST
side and the whole controller are reset by either pin.

.. list-table::
   :header-rows: 1

   * - Reset
     - What it does
   * - ``rst_ni`` alone
     - Stops a run at once. ``mem_req_o``, ``done_o`` and ``pass_o`` fall,
       every collar returns its macro to the functional port, ``busy_o``
       falls, and ``pready_o`` stays low until two edges after the release.
       Every register of the controller returns to its reset value, so the
       results read "not tested". Every repair register and spare row keeps
       its value, so functional reads of repaired words stay correct during
       and after the reset. Memory contents are undefined after a run is cut.
   * - ``por_ni``
     - Everything that ``rst_ni`` does, and it also returns every repair
       register to its reset value (no spare row, the spare IOs removed).
       ``busy_o`` of every memory is high from the assertion until two edges
       after the release, so the functional ports take no access while the
       logic behind them is in reset.

An access in the first cycle in which ``busy_o`` is low after ``por_ni`` is
taken. The functional port is not affected by ``rst_ni`` alone, so it takes
accesses in every cycle of that reset. The first APB access after either
reset can start in the cycle after ``pready_o`` may rise, which is the third
edge after the release.

``test_en_i`` is static. It is low in functional use and high only while the
SoC scans the flops of the block, when it opens the clock gate of every spare
row and passes both reset pins straight to the flops. A run with
``test_en_i`` high is not supported.

Registers
---------

Registers are 32 bits wide at word addresses. A write executes on the rising
edge that ends its setup phase, and ``pready_o`` is high in the first cycle of
the access phase, so an access has no wait state. The exception is a write to
a repair register, which holds ``pready_o`` low until the repair register of
the collar holds the new value, for at most eight wait states. A read returns
the value at the edge that ends the setup phase.

``pslverr_o`` is returned with ``pready_o`` for an unmapped address (reads
return zero), a write to a read-only register, START while a run is busy, a
write to a configuration, program or repair register while a run is busy,
and a repair register write with an illegal value. A write that returns
``pslverr_o`` has no effect, except that a CTRL write with START and ABORT
while busy still aborts. A run is busy from the edge at which it starts until
the edge at which ``done_o`` rises (``STATUS.BUSY``).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4B4D0102
     - Block "KM", version 1.2
   * - 0x004
     - CTRL
     - WO
     - 0
     - [0] START, [1] ABORT; write 1 to act, reads 0
   * - 0x008
     - STATUS
     - RO
     - 0
     - [0] BUSY, [1] DONE, [2] PASS, [6:4] MEM (memory under test, or the
       last one tested), [10:8] STEP (0 idle, 1 request, 2 raw test,
       3 analysis, 4 repair load, 5 verify test, 6 release)
   * - 0x00C
     - IRQ_ENABLE
     - RW
     - 0
     - [0] DONE, [1] ERROR
   * - 0x010
     - IRQ_STATUS
     - RW1C
     - 0
     - [0] DONE (set when ``done_o`` rises), [1] ERROR (set by every event
       that sets an ERROR bit, even one already set)
   * - 0x014
     - ERROR
     - RW1C
     - 0
     - [0] CONFIG, [1] START_BUSY, [2] ACK_RISE_TIMEOUT, [3] ACK_DROP,
       [4] ACK_FALL_TIMEOUT
   * - 0x018
     - MEM_SELECT
     - RW
     - 0xFF
     - [7:0] one bit per memory; bits of absent memories are ignored
   * - 0x01C
     - MODE
     - RW
     - 0x331
     - [2:0] PROGRAM (0 MATS+, 1 March C-, 2 March SS, 3 retention,
       4 user), [7:4] BACKGROUNDS (bit 0 solid, 1 checkerboard, 2 row stripe,
       3 column stripe), [8] REPAIR, [9] VERIFY, [10] EARLY_STOP
   * - 0x020
     - PAUSE_CYCLES
     - RW
     - 4096
     - [31:0] length of a pause element in cycles
   * - 0x024
     - TIMEOUT
     - RW
     - 1024
     - [15:0] edges that each wait of the system handshake may take
   * - 0x028
     - PROG_LENGTH
     - RW
     - 0
     - [4:0] elements of the user program, 1 to 16
   * - 0x02C
     - FAIL_INDEX
     - RW
     - 1
     - [15:0] N of the Nth-fail capture; 0 captures nothing
   * - 0x030
     - FAIL_COUNT
     - RO
     - 0
     - [15:0] fail records of the last run, saturating at 65,535
   * - 0x034
     - CAPTURE_ADDR
     - RO
     - 0
     - [15:0] ADDR, [18:16] MEM, [19] REPAIRED (the record came from a verify
       test), [31] VALID
   * - 0x038
     - CAPTURE_COLS
     - RO
     - 0
     - [8:0] COL0, [24:16] COL1, [29:28] COUNT
   * - 0x03C
     - CAPTURE_TAG
     - RO
     - 0
     - [2:0] OP, [7:4] ELEMENT, [9:8] BACKGROUND
   * - 0x040 + 4k
     - PROG[k], k = 0 to 15
     - RW
     - 0
     - User program element k, see below
   * - 0x100 + 0x20m
     - RESULT[m]
     - RO
     - 0
     - [2:0] STATUS, [5:4] VERDICT, [9:8] ROWS_USED, [13:12] IOS_USED
   * - 0x104 + 0x20m
     - SOL_ROW0[m]
     - RO
     - 0
     - [15:0] ADDR, [31] VALID: first row of the solution
   * - 0x108 + 0x20m
     - SOL_ROW1[m]
     - RO
     - 0
     - Second row of the solution, same fields
   * - 0x10C + 0x20m
     - SOL_COLS[m]
     - RO
     - 0
     - [8:0] COL0, [24:16] COL1: removed columns of the solution
   * - 0x110 + 0x20m
     - REP_ROW0[m]
     - RW
     - 0
     - [15:0] ADDR, [31] VALID: first spare row of the repair register
   * - 0x114 + 0x20m
     - REP_ROW1[m]
     - RW
     - 0
     - Second spare row, same fields
   * - 0x118 + 0x20m
     - REP_COLS[m]
     - RW
     - the spare IOs
     - [8:0] COL0, [24:16] COL1: removed columns of the repair register
   * - 0x11C + 0x20m
     - GEOMETRY[m]
     - RO
     - constant
     - [15:0] LAST_ADDR (W - 1), [24:16] LAST_COL (P - 1),
       [27:26] SPARE_ROWS, [29:28] SPARE_IOS

Every other address is unmapped, and so is the window of a memory index at
or above the number of memories (three in the reference configuration).
Fields of a spare that the memory does not have read 0 and ignore writes: row
1 of a memory with R = 1, COL1 of a memory with C = 1, and every column field
of a memory with C = 0.

The RESULT, SOL and CAPTURE registers, FAIL_COUNT, DONE and PASS are cleared
when a run starts, so they always describe the last run. The repair registers
are not.

STATUS values of RESULT:

.. list-table::
   :header-rows: 1

   * - Value
     - Status
     - Meaning
   * - 0
     - not tested
     - not selected, or not reached
   * - 1
     - passed
     - the raw test saw no fail
   * - 2
     - repaired
     - repairable, the repair was loaded, and the verify test passed or was
       off
   * - 3
     - repairable, not loaded
     - repairable with REPAIR off; the solution is in the SOL registers
   * - 4
     - unrepairable
     - no repair within R rows and C IOs covers the fails
   * - 5
     - failed after repair
     - the verify test saw a fail
   * - 6
     - aborted
     - the run was aborted while this memory was under test

VERDICT values: 0 none (no analysis ended), 1 no fail, 2 repairable,
3 unrepairable. ROWS_USED and IOS_USED give the spares of the chosen
solution before the unused columns are filled. The SOL registers are zero
unless the verdict is repairable. RESULT.VERDICT, the used spares and the SOL
registers are written at the end of the analysis, and RESULT.STATUS when the
memory's last step ends or when the run is aborted.

A repair register write is legal when every row address is at most
LAST_ADDR and the columns are in range and ascending: COL0 < COL1 <= LAST_COL
for C = 2, COL0 <= LAST_COL for C = 1. A row address is checked whether or
not VALID is set. The register of the collar takes the written field, with
the other fields unchanged.

Key-on configuration
--------------------

The key-on configuration is the set of reset values: every memory, March C-,
the solid and checkerboard backgrounds, REPAIR and VERIFY on, EARLY_STOP off,
TIMEOUT 1024, FAIL_INDEX 1. A run started by ``start_i`` uses these values
whatever the registers hold, and leaves the registers as they are. A run
started by START uses the registers.

A START is checked first. A configuration is illegal when no present memory
is selected, no background is selected, PROGRAM is above 4, TIMEOUT is 0, or
the selected program has a pause element while PAUSE_CYCLES is 0. With the
user program, it is also illegal when PROG_LENGTH is 0 or above 16, or when
one of its elements is not a pause and has a COUNT of 0 or above 8. An
illegal START sets ERROR.CONFIG (and so IRQ_STATUS.ERROR) and starts
nothing. It returns no ``pslverr_o``.

Programs
--------

A program is a list of up to 16 elements. An element is either a pause or a
March element. A March element has an address order and one to eight
operations, and it applies all of its operations, in order, to one word
before it moves to the next word. Up order runs from address 0 to W - 1 and
down order from W - 1 to 0. An operation writes or reads data 0 or data 1,
where data 0 is the background and data 1 its inverse. A pause element leaves
every macro idle for PAUSE_CYCLES cycles.

.. list-table::
   :header-rows: 1

   * - Program
     - Elements (u up, d down, P pause)
     - Operations per word
   * - MATS+
     - u(w0); u(r0,w1); d(r1,w0)
     - 5
   * - March C-
     - u(w0); u(r0,w1); u(r1,w0); d(r0,w1); d(r1,w0); u(r0)
     - 10
   * - March SS
     - u(w0); u(r0,r0,w0,r0,w1); u(r1,r1,w1,r1,w0); d(r0,r0,w0,r0,w1);
       d(r1,r1,w1,r1,w0); u(r0)
     - 22
   * - Retention
     - u(w0); P; u(r0,w1); P; u(r1)
     - 4, and two pauses

A user program register PROG[k] holds element k:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [2j+1:2j], j = 0 to 7
     - OP j
     - bit 2j+1 write (1) or read (0), bit 2j data 1 or data 0; OP 0 is
       applied first
   * - [19:16]
     - COUNT
     - operations, 1 to 8; OP j for j >= COUNT is not used
   * - [20]
     - DOWN
     - down order
   * - [21]
     - PAUSE
     - a pause element; the other fields are not used

Bits [31:22] read 0. The user program is elements 0 to PROG_LENGTH - 1.

Backgrounds
-----------

A background gives one bit for a word address *a* and a column *c*. In the
raw test *c* is the physical column, in the verify test the data bit.

.. list-table::
   :header-rows: 1

   * - Background
     - Bit at (a, c)
   * - 0, solid
     - 0
   * - 1, checkerboard
     - a[0] XOR c[0]
   * - 2, row stripe
     - a[0]
   * - 3, column stripe
     - c[0]

An operation with data *d* writes, or expects, bit *background(a, c) XOR d*
in every column. A run applies the whole program once for each background
selected in MODE.BACKGROUNDS, in the order of the background numbers, in the
raw test and again in the verify test.

Operations, slots and the op bus
--------------------------------

The March engine issues one operation per cycle. A pass (the raw test or the
verify test of one memory) is a sequence of *slots*, one per cycle: one slot
for each operation on each word for each March element, and PAUSE_CYCLES
empty slots for each pause element, for every selected background. A pass
of a program with *A* operations per word and *Q* pause elements on *B*
backgrounds and *W* words has

   S = B x (A x W + Q x PAUSE_CYCLES)

slots, with no empty slot between words, elements or backgrounds other than
the pauses. Slot *k* of a pass reaches the macro pins in cycle *t0 + k*,
where *t0* is the cycle of slot 0. An empty slot leaves the macro idle.

The op bus (``kl_mbist_op_t``) goes from the March engine to every collar,
which registers it. A slot on the op bus in cycle *b* is at the macro pins in
cycle *b + 1*. Its fail record leaves the collar in cycle *b + 3*. The bus
carries the memory index, raw or repaired mode, write or read, the data
polarity *d*, the word address and the tag (background, element index, and
operation index inside the element). Only the collar with that memory index
acts on it. One more bus cycle follows the last slot of a pass, with valid
low and the pass-end marker set. It reaches the controller through the fail
record port of the collar, in the order of the records, so the controller
knows that every record of the pass has arrived.

Compare and fail records
------------------------

Each read compares every column of the word with the expected bit: all P
physical columns in the raw test, the D data bits after steering in the
verify test. A read with at least one mismatch gives one fail record
(``kl_mbist_fail_t``):

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``mem``
     - memory index
   * - ``repaired``
     - 1 in the verify test
   * - ``addr``
     - word address
   * - ``count``
     - failing columns, 1, 2, or 3 for three or more
   * - ``col0``
     - lowest failing column
   * - ``col1``
     - second lowest failing column, or ``col0`` when one column fails
   * - ``tag``
     - background, element and operation index of the read

Writes and passing reads give no record. Records reach the analysis in the
order of their reads.

Redundancy analysis
-------------------

A repair of a memory is a set of at most R word addresses (spare rows) and
exactly C removed physical columns. It is valid for a raw test when every
failing cell of that test lies in a repaired word or a removed column.

The analysis follows the fail records of the raw test with six
sub-analyzers, one for each order of two row (R) and two column (C)
decisions:

.. list-table::
   :header-rows: 1

   * - Index
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
   * - Order
     - RRCC
     - RCRC
     - RCCR
     - CRRC
     - CRCR
     - CCRR

Every sub-analyzer starts a raw test with no row and no column and alive. For
each record it does the following, in record order:

1. The record is covered when its address equals one of the sub-analyzer's
   rows, or when its count is at most 2 and ``col0`` and ``col1`` are both
   among the sub-analyzer's columns. A covered record changes nothing.
2. Otherwise the sub-analyzer takes its next decision. After four decisions it
   fails.
3. An R decision adds the record's address as a row when the sub-analyzer has
   fewer than R rows, and fails it otherwise.
4. A C decision adds those of ``col0`` and ``col1`` that it does not hold yet
   when the count is at most 2 and the columns it then holds are at most C,
   and fails it otherwise.

A failed sub-analyzer ignores the rest of the records. At the end of the raw
test the verdict is *no fail* when there was no record, *repairable* when a
sub-analyzer is alive, and *unrepairable* otherwise. The chosen sub-analyzer
is the alive one with the fewest rows plus columns, and the lowest index
among equals.

The solution holds the chosen sub-analyzer's rows, in the order they were
added (row 0 first), and its columns filled up to exactly C with the highest
physical columns that it does not hold, all C in ascending order. For
example, with P = 34 and C = 2 a solution with column 5 removes columns 5 and
33, and a solution with column 33 removes 32 and 33.

With EARLY_STOP on, a raw test stops when every sub-analyzer has failed. The
record that fails the last sub-analyzer belongs to slot *k*. The engine then
issues slots *k + 1* to *k + 4* if the pass has them, and ends the pass
after them, so the pass has S = min(S, k + 5) slots. Records after that
record are not counted or captured. The verdict is unrepairable.

Fail count and capture
----------------------

FAIL_COUNT counts every fail record of the run, in the raw and the verify
tests of every memory, saturating at 65,535. The Nth record of the run, for N
= FAIL_INDEX, is captured with its memory index and mode in the CAPTURE
registers, and CAPTURE_ADDR.VALID is set. Programs are deterministic, so you
can read the whole fail list of a memory with hard faults by running again
with N = 1, 2, 3 and so on.

Repair
------

The repair register of a memory holds R row entries (VALID and ADDR) and C
column entries. The column entries are always in force. At ``por_ni`` the
rows are invalid and the columns are the spare IOs, P - C to P - 1.

The repair is applied on every functional access and in the verify test.
Data bit *i* is stored in physical column

   p(i) = i + [i >= r0] + [i >= r1 - 1]

where r0 < r1 are the removed columns (for C = 1 only the first term counts,
for C = 0 p(i) = i). A write drives physical column *c* with data bit
*c - [c > r0] - [c > r1]*, so a removed column takes a copy of a
neighbouring bit, and a column whose bit index comes out at D or above takes
0. A read takes data
bit *i* from column *p(i)*.

A write to a word that matches a valid row entry also writes the data word
into that spare row, and a read of such a word returns the spare row instead
of the macro data. When both row entries are valid with the same address,
row 0 is used. The macro is written as well, so a spare row changes only what
is read.

A new repair is loaded whole or not at all. The controller, or an APB write
to a repair register, first stages the new value on the functional side of
the collar. A one-cycle commit request from the BIST side then passes a
two-flop synchronizer on the functional side and copies the staged value
into the repair register. An ``rst_ni`` that cuts the staging also cuts the
request, so the repair register holds either its old or its new value
whenever ``rst_ni`` asserts. The repair register changes three edges after
the commit request rises. A functional access in the cycle in which the
repair register changes may use either value. The read data of the access
before it may also combine the old row match with the new steering.

Functional port
---------------

A functional access is one cycle with ``memN_ce_i`` high. The collar takes it
when ``memN_busy_o`` is low in that cycle. A write stores the word. A read
returns the word on ``memN_rdata_o`` in the next cycle. ``memN_rdata_o`` is
zero in every cycle that does not follow a read that was taken. An access
while ``memN_busy_o`` is high has no effect and its read returns zero. The
port adds no cycle to the macro's own latency.

``memN_busy_o`` is high while ``por_ni`` is asserted and for two edges after
its release, and while the controller owns memory N: from the edge at which
``mem_ack_i`` is first seen high in a run until the edge at which
``mem_req_o`` falls, for every selected memory. An access in the cycle in
which ``busy_o`` rises is refused, and one in the cycle in which it falls is
taken.

Run sequence and timing
-----------------------

The edges of a run are named as follows.

.. list-table::
   :header-rows: 1

   * - Edge
     - Event
   * - S
     - the run starts: the START write's setup phase ends, or the edge after
       ``start_i`` is seen rising. STATUS.BUSY rises and DONE, PASS,
       ``done_o``, ``pass_o``, the results, FAIL_COUNT and the capture clear.
   * - R
     - ``mem_req_o`` rises: the first edge after S at which ``mem_ack_i``
       is seen low, normally S + 1
   * - E
     - ``mem_ack_i`` is first seen high after R. ``busy_o`` of every selected
       memory rises.
   * - F
     - ``mem_req_o`` and ``busy_o`` fall
   * - G
     - ``done_o`` rises, ``pass_o`` is set, STATUS.BUSY falls: the first edge
       after F at which ``mem_ack_i`` is seen low

The passes follow one another without a gap other than the fixed overheads:

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - E
     - slot 0 of the first pass (*t0*)
     - t0 = E + 2
   * - a pass of S slots starting at *t0*
     - slot 0 of the next pass, no repair load between
     - t0 + S + 6
   * - a raw test of S slots starting at *t0*, followed by a repair load
     - slot 0 of the next pass (its verify test, or with VERIFY off the next
       memory's raw test)
     - t0 + S + 10
   * - the last pass of S slots starting at *t0*
     - F
     - t0 + S + 4, or t0 + S + 8 when a repair load follows it

When a repair load follows a raw test, the repair register takes its new
value at edge t0 + S + 8. The overhead of a pass is therefore 6 cycles, 10
when a repair load follows it, and 4 (8 with a load) for the last pass, always at most 16. A repair
register is always loaded before ``busy_o`` falls. The run takes F - E = 2 + the sum over
its passes of (S + overhead) cycles. The end of the analysis of a raw test is
the edge *t0 + S + 4*, at which the controller takes the verdict.

A memory is under test from the edge before slot 0 of its raw test until
its last step ends, at edge *t0 + S + 4* of its last pass, or *t0 + S + 8*
when that pass is a raw test followed by a repair load with VERIFY off. The
next memory is under test from the edge after it.

The steps of each selected memory, in index order:

1. Raw test: a pass in raw mode over all P physical columns, with the repair
   bypassed and the spare rows unused.
2. Analysis: the verdict, the used spares and the solution are written to
   the memory's RESULT and SOL registers. No fail gives the status passed.
   Unrepairable gives unrepairable. Repairable with REPAIR off gives
   repairable, not loaded.
3. Repair load: with REPAIR on and a repairable verdict, the solution
   replaces the repair register.
4. Verify test: with VERIFY on after a repair load, a pass in repaired mode
   over the D data bits through the repair. A fail record gives failed after
   repair, no fail gives repaired. With VERIFY off the status is repaired.

``pass_o`` and STATUS.PASS are set at G when the run ended without an abort
or a handshake error and every selected memory is passed or repaired. IRQ_STATUS.DONE is set
at G.

System handshake
----------------

``mem_req_o`` rises only while ``mem_ack_i`` is seen low, and after it falls
the controller waits for ``mem_ack_i`` to be seen low before it raises
``done_o``. A system whose memories have no functional user can loop
``mem_req_o`` back to ``mem_ack_i``. Each wait checks TIMEOUT edges:

* If ``mem_ack_i`` is not seen low at any of the edges S + 1 to S + TIMEOUT,
  the run ends at edge S + TIMEOUT + 1 with ACK_RISE_TIMEOUT set, without
  raising ``mem_req_o`` (G = S + TIMEOUT + 1).
* If ``mem_ack_i`` is not seen high at any of the edges R + 1 to
  R + TIMEOUT, ``mem_req_o`` falls at F = R + TIMEOUT + 1 with
  ACK_RISE_TIMEOUT set, and the release follows. No memory is tested.
* If ``mem_ack_i`` is seen low at an edge after E while ``mem_req_o`` is
  high, the run is aborted at that edge with ACK_DROP set.
* If ``mem_ack_i`` is not seen low at any of the edges F + 1 to F + TIMEOUT,
  ACK_FALL_TIMEOUT is set and G = F + TIMEOUT + 1.

Abort
-----

An abort is taken at the edge that ends the setup phase of a CTRL write with
ABORT, or at the edge at which ``mem_ack_i`` is seen low during a run. An
ABORT while the block is idle or releasing has no effect. When an abort is
taken at edge A between S and F:

* the op stream stops: the engine issues no slot after edge A, so the last
  slot is at the macro at most in cycle A + 1;
* ``mem_req_o`` and ``busy_o`` fall at F = A + 5, and the release follows;
  an abort taken at or before R ends the run at A + 1 without raising
  ``mem_req_o``;
* the memory under test gets the status aborted, the memories after it stay
  not tested, and the memories before it keep their status; an abort taken at
  or before E leaves every memory not tested, because no pass has started;
* an abort taken at or before the end of the analysis of a raw test discards
  the analysis (VERDICT none) and leaves the repair register unchanged; an
  abort taken after it, while the repair loads or during the verify test,
  keeps the new repair;
* FAIL_COUNT and the capture hold the records of the operations issued up to
  four cycles before A; whether the records of the last four are counted is
  not specified.

``done_o`` therefore rises at most 5 + TIMEOUT + 1 edges after an abort. An
abort gives ``pass_o`` low.

Errors
------

.. list-table::
   :header-rows: 1

   * - Condition
     - Outcome
   * - START while busy
     - ignored, ``pslverr_o``
   * - ``start_i`` while busy
     - ignored, ERROR.START_BUSY
   * - START with an illegal configuration
     - not started, ERROR.CONFIG, IRQ_STATUS.ERROR
   * - configuration, program or repair register write while busy
     - no effect, ``pslverr_o``
   * - repair register write with an illegal value
     - no effect, ``pslverr_o``
   * - write to a read-only register, unmapped address
     - no effect, ``pslverr_o``; a read returns 0
   * - ``mem_ack_i`` does not rise within TIMEOUT
     - no memory tested, ERROR.ACK_RISE_TIMEOUT
   * - ``mem_ack_i`` falls during a run
     - abort, ERROR.ACK_DROP
   * - ``mem_ack_i`` does not fall within TIMEOUT after the release
     - ERROR.ACK_FALL_TIMEOUT, the controller goes idle
   * - functional access while ``busy_o`` is high
     - no effect, read data 0

Every ERROR bit sets IRQ_STATUS.ERROR, and a run that sets one of
ACK_RISE_TIMEOUT, ACK_DROP or ACK_FALL_TIMEOUT ends with ``pass_o`` low.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests in one cycle
     - Outcome
   * - a START whose setup phase ends at edge S and a ``start_i`` seen
       rising at S - 1, which would start a run at the same edge
     - the START run starts with the register configuration; ``start_i`` is
       ignored and sets ERROR.START_BUSY
   * - CTRL write with START and ABORT while idle
     - a run starts; the ABORT is ignored
   * - APB ABORT and ``mem_ack_i`` seen low at the same edge
     - one abort at that edge, and ERROR.ACK_DROP is set
   * - an abort at the edge that ends the analysis of a raw test
     - the abort wins: VERDICT none, status aborted, repair register unchanged
   * - an abort at the edge at which a memory's last step ends, after a
       verify test or a repair load
     - the abort wins: the memory reads aborted and keeps the VERDICT, SOL
       and repair register of its analysis, and the next memory stays not
       tested
   * - an abort at the edge after that, one edge before the next memory's
       slot 0
     - the next memory reads aborted, although only its slot 0 reaches the
       macro
   * - an IRQ_STATUS or ERROR clear that executes at the edge at which an
       event sets the same bit
     - the bit stays set
   * - an ABORT whose setup phase ends at the edge at which a ``start_i``
       run starts
     - the block counts as idle there, so the ABORT is ignored and the run
       completes
   * - ``rst_ni`` in any cycle around a repair commit
     - the repair register holds either the old or the new value
   * - a functional access in the cycle ``busy_o`` rises
     - refused, read data 0
   * - a functional access in the cycle ``busy_o`` falls
     - taken
   * - ``start_i`` at the edge at which ``done_o`` rises
     - ignored, ERROR.START_BUSY (the run was still busy)
   * - a configuration or repair write whose setup phase ends at the edge a
       ``start_i`` run starts
     - taken without error; the key-on run does not use the registers, and a
       repair write lands before the first repair load, because the raw test
       bypasses the repair
   * - a functional access while a repair write lands
     - uses the old or the new repair, see Repair

Collar and controller parameters
--------------------------------

An integrator builds a configuration like ``kl_mbist_top``: the controller
units once, a ``kl_mbist_collar`` beside each macro with its geometry
parameters, and a constant table of the geometries for the controller.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Unit
     - Meaning
   * - ``NumMems``
     - controller units
     - memories, 1 to 8
   * - ``Geometry``
     - controller units
     - ``kl_mbist_geom_t`` table, entry m for memory m
   * - ``MemIndex``
     - collar
     - index of the memory, matched against the op bus
   * - ``Words``, ``DataBits``, ``SpareRows``, ``SpareIos``
     - collar
     - geometry of the memory; the macro has DataBits + SpareIos columns

The signals between the units are in the memory BIST part of the unit
description.
