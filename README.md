# Konya-LBIST

Konya-LBIST is the design-for-test IP of an automotive SoC with eight core
partitions. It holds three blocks, each usable on its own, written in
SystemVerilog for ASAP7 at 425 MHz (core) and 50 MHz (TCK):

Release 1.2 holds all three blocks, and every ID register reads version
1.2:

- The LBIST block (`kl_top`, ID register 0x4B4C0102): an at-speed logic
  BIST and seed-compression controller for one core partition of up to 400
  scan chains of 512 flops. It takes the write data of its three macros
  from falling-edge registers for hold at BC, and its core logic takes the
  core reset on clock edges, so that a reset never moves a macro's port
  between edges.
- The memory BIST block (`kl_mbist`, ID register 0x4B4D0102), first released
  as 1.1: a March-based memory BIST controller with built-in redundancy
  analysis and repair for ASAP7 SRAM macros. Release 1.2 decodes the
  collar's removed columns once each.
- The streaming-scan network (`kl_ssn`, ID register 0x4B530102), first
  released as 1.2: a packetized 16-bit ring on the test clock that delivers
  seeds to eight LBIST instances through their TDRs and collects their
  results and interval signatures.

## LBIST block

The LBIST block loads the chains from a 64-bit reseedable PRPG through a
phase shifter, masks unknown values per chain, compacts the unload into a
64-bit GLFSR signature over GF(2^16) for each interval, and compares every
interval with a golden value. Software reaches it through APB4, a tester
through two IEEE 1149.1 test data registers.

```
            APB4 (clk_i)                 TAP TDRs (tck_i)
                 |                             |
           +-----------+    four-phase    +-----------+
           |  kl_regs  |<----crossing---->| TDR side  |   (both in kl_regs)
           +-----------+                  +-----------+
             | configuration, start/abort, status, table windows
   +---------+--------+-----------+-------------+------------+
   |         |        |           |             |            |
+------+ +-------+ +--------+ +--------+   +---------+  +---------+
|kl_seq| |kl_prpg| |kl_xmask| | kl_sig |   | kl_diag |  | kl_part |
+------+ +-------+ +--------+ +--------+   +---------+  +---------+
 strobes  seed RAM  mask RAM   compactor    golden RAM   quiesce, iso,
 window   PRPG, PS  capture,   GLFSR        compare,     scan mode,
 tags     scan_in   gating                  dump, fail   reset request
   |         |         |          ^             ^
   |         v         v          |             |
   |  scan_in_o[399:0] scan_out_i[399:0] -------+ interval signatures
   +--> scan_en_o, scan_shift_en_o, cc_req_o/cc_ack_i (clock controller)

   Every synchronous core input passes kl_input_stage (falling edge) first.
```

### Features

- 400 scan chains of 1 to 512 flops, up to 2^20 patterns a run, both set at
  run time.
- Shift at full, half or quarter core rate with 1 to 3 slots of scan-enable
  settle; stuck-at capture or a launch-on-capture pulse pair through a
  four-phase request and acknowledge with the clock controller, with a
  timeout. A pattern costs at most L + 4 slots with one slot of settle, and
  two slots more for each further slot of settle.
- 64-bit PRPG on x^64 + x^4 + x^3 + x + 1, a three-tap phase shifter with every
  pair of chains more than 2^20 x 516 steps apart, and a shadow seed register
  that reseeds without a stall cycle on a RESEED_START, RESEED_PERIOD,
  SEED_COUNT schedule.
- Seeds from a 64-entry seed table, or in deterministic mode from a 64-entry
  TAP seed FIFO that the tester preloads and tops up during the run, for up
  to 2^20 seeds a run.
- 16 mask sets of 400 bits, applied by up to 16 pattern ranges through a
  double-buffered mask register.
- Space compactor of 400 distinct weight-3 columns onto 64 outputs, and a
  four-symbol GLFSR over GF(2^16) absorbing four symbols per shift, with a
  sparse primitive feedback polynomial.
- Up to 64 interval signatures compared with a golden table, with a fail map,
  a sticky first failing interval, an interrupt, and a dump mode that writes
  the observed signatures into the golden table.
- Partition entry and exit: quiesce, isolation, scan mode and a post-test
  partition reset request, each acknowledge with a timeout, and aborts from
  APB, the TAP, the partition reset and a capture timeout.
- APB4 register port and two IEEE 1149.1 test data registers joined by a
  four-phase crossing, with pending flags, a sticky overrun flag and counters
  for tester recovery.
- A static test enable (`test_en_i`) that opens every clock gate and bypasses
  every reset synchronizer while the SoC scans the flops of the block.
- Every synchronous core input is registered on the falling edge of `clk_i`,
  which gives the ports half a cycle of hold margin against the clock
  insertion delay.
- A core reset that the core logic takes on edges of `clk_i`, so that a
  table write that meets it is made whole or not at all. The outputs that a
  core reset sends to 0 fall at once.

## Memory BIST block

The memory BIST block tests one-port SRAM macros with March programs at the
core clock, one memory after another. A collar beside each macro runs the
operations, compares every read and returns fail records. Six parallel
sub-analyzers find a repair with spare rows and spare IOs while the raw test
runs, the repair is loaded into the collar, and a verify test runs through
it. The repair outlives a controller reset, because the functional users of
the memories keep running on the repaired memories. The reference
configuration `kl_mbist_top` tests a 256 x 32 memory (2 spare rows, 2 spare
IOs), a 2048 x 39 memory (2 spare rows) and a 64 x 254 memory (1 spare row, 2
spare IOs).

```
      APB4 (clk_i)      start_i, done_o, pass_o     mem_req_o / mem_ack_i
           |                     |                          |
   +---------------+     +---------------+                  |
   | kl_mbist_regs |<--->| kl_mbist_ctrl |------------------+
   +---------------+     +---------------+
           ^               |           ^
   repair  |               v           | verdict, solution
   windows |   +----------------+  +---------------+
           |   | kl_mbist_march |  | kl_mbist_bira |
           |   +----------------+  +---------------+
           |          | op bus            ^ fail records
           |          v (broadcast)       |
   +-------+----------------------------------+------+
   | kl_mbist_collar x 3 (one beside each macro)     |
   |  op stage, BIST/functional multiplexer, macro,  |
   |  compare and extraction, staged repair register,|
   |  spare rows, shift steering                     |
   +-------------------------------------------------+
           ^ functional port per memory (ce, we, addr, wdata, rdata, busy)
```

### Features

- Built-in MATS+, March C-, March SS and a retention program, and a user
  program of up to 16 elements of 1 to 8 operations or a pause, up or down.
- Solid, checkerboard, row-stripe and column-stripe backgrounds under a
  mask; one operation per cycle with no idle cycle other than pauses, and a
  fixed overhead of 4 to 10 cycles per pass.
- Fail records with the address, the count of failing columns (saturated at
  three), the first two failing columns and the tag of the read; a fail count
  and the capture of the Nth record of a run.
- Redundancy analysis by six sub-analyzers (RRCC to CCRR) on one record per
  cycle, complete for up to two spare rows and two spare IOs, with the
  fewest-spares choice and an optional early stop.
- Repair registers loaded whole or not at all through a staged commit, kept
  across a controller reset, cleared by the power-on reset, and readable and
  writable over APB for fuse restore.
- Spare rows in flops behind clock gates and shift redundancy for spare IOs
  on the functional and verify paths, with no added cycle of latency.
- A four-phase system handshake with timeouts, a key-on run from `start_i`
  with the register reset values, aborts from APB and from the handshake, an
  interrupt, and `done_o` and `pass_o`.
- Every synchronous input, the functional ports included, is registered on
  the falling edge of `clk_i`, as in the LBIST block.

## Streaming-scan network

The network carries the tester's slots around one ring of a host and eight
nodes. The host sends a six-word slot every six cycles, and each node drives
the two TDRs of its LBIST instance in place of the chip TAP, so all eight
instances take seeds at once. Seeds are credit-based, each node holds one
command at a time, and responses travel in empty slots that the host
schedules, some of them reserved for nodes that owe responses.

```
   source (16 b, first, valid/ready)                sink (16 b, first, valid)
        |                                                   ^
   +----v------------------- kl_ssn_host -------------------+-----+
   | framing, two slot buffers, credits,   tail: credits,         |
   | owed responses, slot schedule,        responses, strays      |
   | host registers, wait limit, err_o                            |
   +----+----------------------------------------------------^----+
        | ring: 16-bit word and first bit, one register a hop     |
        v                                                         |
   +-----------+    +-----------+              +-----------+      |
   | kl_ssn_   |--->| node 1    |---- ... ---->| node 7    |------+
   | node 0    |    +-----------+              +-----------+
   | (kl_ssn_  |
   |  tdr)     |---> TDR port of LBIST instance 0, or the chip TAP
   +-----------+     while ssn_en_i is low
```

### Features

- Slots of a header, a tag and 64 data bits: SEED, WRITE, READ, COLLECT,
  CONFIG and FLUSH requests to one node, a group of nodes or the host, and
  RESULT, SIGNATURE and ERROR responses. Nodes 0 to 3 form group 0 and
  nodes 4 to 7 group 1.
- Two seed credits per node carried back in every header, one outstanding
  command per node with its owed responses counted by the host, and a frame
  of 16 slots with three EMPTY slots reserved round robin for owing nodes
  and one free EMPTY slot.
- A TDR engine per node that updates a TDR only after a capture of the
  same transfer showed PENDING clear, confirms every seed and command by
  the instance's TAP_SEED_COUNT and TAP_CMD_COUNT, streams seeds at one per
  73 TCK cycles, chains the reads of a COLLECT, and gives up after a wait
  limit.
- Errors for framing, unknown kinds, addresses outside the ring, a wait
  past the host's limit, lost, timed-out and flushed seeds, and dropped or
  timed-out accesses, with sticky host flags on `err_o`.
- Port hand-over to the chip TAP on `ssn_en_i` only between whole
  accesses, and instance-side outputs that change only on tck edges, also
  when the network reset is asserted.

## Using it

The specification is [doc/interface.rst](doc/interface.rst): ports, register
map, scan timing cycle by cycle, the PRPG, phase shifter, masks, compactor and
GLFSR definitions, and the outcome of every error and of every pair of
requests that meet. The signals between the units are in
[doc/units.rst](doc/units.rst), the verification environment in
[doc/verification.rst](doc/verification.rst), the fault grading in
[doc/fault_grading.rst](doc/fault_grading.rst) and the design review in
[doc/design_review.rst](doc/design_review.rst). Software includes
[sw/kl_regs.h](sw/kl_regs.h).

The memory BIST block is specified in
[doc/mbist_interface.rst](doc/mbist_interface.rst), which the interface
specification includes: ports, registers, programs and backgrounds, the op
bus and fail records, the analysis and the choice of a solution, the steering
map, the pass timing, the errors and every meeting case. Its unit interfaces
are in [doc/mbist_units.rst](doc/mbist_units.rst) and its verification in
[doc/mbist_verification.rst](doc/mbist_verification.rst). Software includes
[sw/kl_mbist_regs.h](sw/kl_mbist_regs.h). An integrator instantiates the
controller units once and a `kl_mbist_collar` beside each macro, as
`kl_mbist_top` does.

The streaming-scan network is specified in
[doc/ssn_interface.rst](doc/ssn_interface.rst), also included by the
interface specification: ports, slot format, kinds, codes, the host's
schedule and registers, the nodes, the TDR engine's transfers and their
cycle counts, resets, and every meeting case. Its unit interfaces are in
[doc/ssn_units.rst](doc/ssn_units.rst), its protocol models in
[doc/ssn_model.rst](doc/ssn_model.rst) and its verification in
[doc/ssn_verification.rst](doc/ssn_verification.rst). Tester software
includes [sw/kl_ssn.h](sw/kl_ssn.h). `kl_ssn_top` is the reference configuration of
one host and eight nodes.

| Folder | Contents |
|---|---|
| rtl/ | RTL, one module per file, with the file lists rtl/kl_rtl.f (LBIST), rtl/kl_mbist_rtl.f (memory BIST) and rtl/kl_ssn_rtl.f (streaming-scan network) |
| dv/ | Reference models, testbenches, BFMs, sample circuit, unit benches, tests, fault grading, gate-level runs, concurrent copies of the proofs; the memory BIST testbench, model, solver and faulty macro models under dv/mbist/; the network testbench of eight LBIST instances and its slot model under dv/ssn/ |
| formal/ | SymbiYosys proofs and their harnesses, and the Rumur models of the network under formal/model/ |
| doc/ | Specification and user documentation |
| syn/ | OpenROAD flow configuration, constraints and report scripts for ASAP7 |
| sw/ | C register header |
| scripts/ | Table generator, regression, coverage, formal and mutant runners, elaboration check |

## Build and test

The tools are Verilator 5, slang, Yosys with read_slang, Verible, Icarus
Verilog 13, SymbiYosys with yices and abc, and the OpenROAD flow scripts in
`$FLOW_HOME`. `make model` needs Rumur (Debian package `rumur`). The signature check needs galois 0.4.11, which `.ci/run`
installs with pip. The builds use ccache when it is on the path, and
`.ci/run` installs it with apt-get. `make grade` needs Python 3.12 or later, because kyupy
0.0.6 does not install on 3.11; it builds its own virtual environment with
kyupy and numpy under `build/grade`.

The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It starts `make lint`, `make elab`, `make formal`, `make mutants-ci` and
`make test` side by side, then runs `make coverage` on the data that the
regression left, and prints the time of each. It fails when any of them
fails. The targets share one CPU slot per usable core (the cores that
`nproc` reports), so every build, test, proof and mutant waits for a free
core instead of slowing down the others. `KL_JOBS` caps the workers of one
target.

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the simulation build and the ASAP7 build of each block |
| `make test` | Unit benches, model self-tests, four-state X test, the three top-level regressions, galois signature check, with coverage data |
| `make coverage` | Line and branch coverage per unit and the test plan's cover points of each block, from the data of `make test` |
| `make elab` | Yosys reads each block; no latch outside the clock gate, no loop, undriven or multiply driven net |
| `make formal` | The SymbiYosys proofs of the three blocks at small sizes (six LBIST, five memory BIST, four network), one result line each |
| `make mutants-ci` | The one-line RTL mutants of dv/mutants.tsv of the units listed for CI, each against its test |
| `make synth` | ASAP7 synthesis and floorplan timing of each block with the stock flow (`synth-lbist`, `synth-mbist`, `synth-ssn`); cells per unit and worst slack (outside CI) |
| `make pnr` | Each whole block through the stock flow to a routed layout (`pnr-lbist`, `pnr-mbist`, `pnr-ssn`), with sign-off timing at both corners in functional and scan mode (outside CI) |
| `make model` | The two Rumur models of the network's slot protocol (outside CI) |
| `make gls` | Gate-level runs on the synthesized netlists, and a reset from X in Icarus (outside CI) |
| `make grade` | Fault grading of the sample circuit, the top-off seeds through the block and the 200-fault verdicts (outside CI) |
| `make tables` | Regenerates rtl/kl_tables_pkg.sv |

## Measured results

Every figure names the make target that measured it. Targets are the
customer's figures.

### LBIST block

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Cells without macros, flat synthesis | under 12,000 | 11,833 | `make synth-lbist` |
| Worst setup slack at the slow corner (WC), 425 MHz, floorplan | not negative | +19.6 ps (the unbuffered core reset net into the output gate's flop; the next path +440.6 ps) | `make synth-lbist` |
| Worst hold slack at the fast corner (BC), floorplan | not negative | +7.9 ps | `make synth-lbist` |
| Worst slack of the TAP crossing's data, bounded to 2,353 ps, floorplan, TCK to core / core to TCK (WC) | not negative | +1,625.8 / +1,767.2 ps | `make synth-lbist` |
| Layout of the shipped RTL: routed, router DRC, setup and hold slack at WC and BC, functional and scan mode | all routed, no DRC violation, no negative slack | passed: 0 unrouted nets, 0 DRC violations, setup +36.5 ps functional and +49.2 ps scan (WC), hold +15.6 ps functional and +19.1 ps scan (BC), clock-gate enables +36.5 / +103.8 ps, 14,087 cells at 43.1 % utilization | `make pnr-lbist` |
| Layout: TAP crossing's data against its bound, TCK to core / core to TCK | not negative | +1,427.0 / +1,678.4 ps (WC, functional) | `make pnr-lbist` |
| Layout: core reset synchronizer through the flops' clear arcs into the table macros' `ce_in`, `we_in` and `addr_in` | not negative | setup +801.6 ps (WC), hold +201.2 ps (BC) | `make pnr-lbist` |
| Cycles between patterns, L = 1, full rate, single capture / pair | L + 4 = 5 | 4 / 5 | `make test` (measure_pattern_cost) |
| Cycles between patterns, L = 8, full rate, single / pair | 12 | 11 / 12 | `make test` (measure_pattern_cost) |
| Cycles between patterns, L = 8, half rate, single / pair | 2 (L + 4) = 24 | 21 / 22 | `make test` (measure_pattern_cost) |
| Cycles between patterns, L = 8, quarter rate, single / pair | 4 (L + 4) = 48 | 41 / 42 | `make test` (measure_pattern_cost) |
| Key-on run, L = 250, 32,768 patterns, half rate | under 8.4 million shift cycles | 8,274,181 | `make test` (measure_keyon) |
| Stall of a deterministic run fed by the TAP, one seed per pattern, 1,024 patterns | reported apart from the pattern cost | 596,678 cycles, 621 per TAP seed | `make test` (tap_seed_stream) |
| Stuck-at fault efficiency, 16,384 random patterns and at most 32 top-off seeds | at least 98% | 99.99% (6 of 69,224 missed, 32 seeds) | `make grade` |
| Transition-fault coverage, launch-on-capture | at least 85% | 99.51% (341 missed) | `make grade` |
| Top-off seeds through the block | loads and signatures as the model | passed, 32 seeds | `make grade` |
| Block verdict against kyupy, 200 patched faults | all equal | 200 of 200 equal (175 fail, 25 pass) | `make grade` |
| RTL line / branch coverage, whole regression | at least 90% each | 100% / 99.2% (231 of 231, 363 of 366) | `make coverage` |
| Test plan cover points hit | all | 62 of 62 (and 13 of 14 RTL cover properties) | `make coverage` |
| Formal proofs | all pass | 6 of 6 pass (`cdc` bounded at 58 steps, `fifo` at 18 cycles, the others unbounded) | `make formal` |
| Mutants | 30, at most 2 waived | 28 killed, 2 waived (M15, M35) | `make mutants-ci` |
| Gate-level `smoke` / reset from X, on the netlist of the shipped RTL | pass | TEST PASSED / 59 of 59 checks | `make gls` |

Per-unit cells from the hierarchical run of `make synth-lbist` (port buffers
included, so the sum is above the flat figure):

| Unit | Cells |
|---|---|
| kl_regs | 2,969 |
| kl_xmask | 2,872 |
| kl_prpg | 2,092 |
| kl_sig | 1,485 |
| kl_seq | 1,134 |
| kl_diag | 925 |
| kl_input_stage | 463 |
| kl_part | 384 |
| three kl_rst_sync | 17 |
| Top level (output gates and their flop) | 17 |
| Sum, hierarchical | 12,358 |

The flat run is the instance figure. `make synth-lbist` takes about 2 to 8
minutes. The GLFSR update takes 288 two-input XORs with the chosen feedback
polynomial, as reported by `make tables`.

### Memory BIST block

No cell figure is required of this block, so its cell count is compared
with the budget that its architecture set. The other targets are those that
bind every block and those of its specification.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Cells without macros, flat synthesis | planned about 10,000 | 23,176 (see known issues) | `make synth-mbist` |
| Worst setup slack at WC, 425 MHz, floorplan, flat / hierarchical | not negative | +185.4 ps / +348.9 ps | `make synth-mbist` |
| Worst hold slack at BC, floorplan, flat | not negative | +6.9 ps | `make synth-mbist` |
| Overhead of a pass, clean runs of every built-in program on every memory alone and on all three | at most 16 cycles, exactly as specified | 6 cycles a pass and 2 for the run start, every pass exactly as the formula | `make test` (builtin_mats_plus, builtin_march_cm, builtin_march_ss, builtin_retention) |
| Overhead of a raw test followed by a repair load, without and with a following pass | 8 and 10 cycles | 8 and 10, as specified | `make test` (repair_no_verify) |
| Random fault sets judged by the exhaustive solver: 2/2, 2/0 and 1/2 spares | at least 300 each, every verdict equal | 306, 302 and 305 judged, all equal, every solution valid, verify and functional sweep clean | `make test` (repair_random) |
| Top-level tests | all pass | 75 runs of 64 tests pass | `make test` |
| RTL line / branch coverage, whole regression | at least 90% each | 100% / 99.6% (170 of 170, 275 of 276, 11 points excluded with their reasons) | `make coverage` |
| Test plan cover points hit | all | 57 of 57 (and 25 of 26 RTL cover properties) | `make coverage` |
| Formal proofs at small sizes | all pass | 5 of 5 pass, all unbounded (`mbist_bira` and `mbist_march` by induction at depth 2) | `make formal` |
| Mutants, 30 rows | at most 2 waived | 25 killed, 4 proved equivalent (M43, M50, M58, M62), 1 waived (M44) | `make mutants-ci` |
| Gate-level test on the flat netlist / reset from X | pass | repair_cell_row TEST PASSED / 57 of 57 checks | `make gls` |
| Layout of the shipped RTL: routed, router DRC, setup and hold slack at WC and BC, functional and scan mode | all routed, no DRC violation, no negative slack | passed: 0 unrouted nets, 0 DRC violations, setup +31.4 ps (WC), hold +16.4 ps (BC), clock-gate enables +298.8 / +169.3 ps, the same in both modes | `make pnr-mbist` |

### Streaming-scan network

No cell figure is required of this block, so its cell count is compared
with the plan's budget of about 16,000 cells.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Seed interval per node, all eight nodes fed interleaved, no command outstanding | at most 80 TCK cycles | 73 on every node (65 + GAP of 8) | `make test` (ssn_seed_rate) |
| Deterministic runs of all eight instances fed only through the network, every interval signature against the LBIST model | all equal | passed | `make test` (ssn_deterministic_all) |
| Port hand-over after a fall of `ssn_en_i`, seed / command | at most 2 (65 + GAP) + WAIT_LIMIT + 65 edges | 38 to 118 / 72 to 128 edges | `make test` (ssn_ssn_en_fall_push, ssn_ssn_en_fall_cmd) |
| Network reset at every cycle of a seed transfer and of a register write | the update whole or not at all, outputs only on tck edges | passed at 96 and 89 reset points | `make test` (ssn_net_reset_seed_sweep, ssn_net_reset_access_sweep) |
| Top-level tests of the network testbench | pass | 34 of 34 | `make test` |
| Network resets over one and two TCK edges in traffic, 60 resets at every cycle of a slot and five release phases, assertions on | no assertion fails, every answer and seed right afterwards | passed | `make test` (ssn_net_reset_short) |
| TDR engine unit bench / ring bench | pass | 938 / 199 checks passed | `make test` (unit_ssn_tdr, unit_ssn_ring) |
| Protocol models | no error, each under 300 s | message model 6,339,820 states, head and tail model 2,616,510 states, no error | `make model` |
| Mutants, 20 rows | at most 2 waived | 17 killed, 1 proved equivalent (M78), 2 waived (M76, M77) | `make mutants-ci` |
| RTL line / branch coverage, whole network regression | at least 90% each | 99.2% / 99.6% (117 of 118, 255 of 256, 6 points excluded with their reasons) | `make coverage` |
| Test plan cover points hit | all | 85 of 85, and 3 meeting cases that cannot occur with eight nodes waived with their reason (45 of 46 RTL cover properties, counted over every copy of their module) | `make coverage` |
| Formal proofs at small sizes, host and two nodes or one engine | all pass | 4 of 4 pass, unbounded by k-induction at depth 4 (`ssn_credit`, `ssn_slots`, `ssn_tdr`, `ssn_order`), 3 to 46 s each | `make formal` |
| Gate-level `deterministic_all` on the flat netlist / reset from X | pass | TEST PASSED / 97 of 97 checks | `make gls-ssn` |
| Layout at 50 MHz: routed, router DRC, setup slack at WC, hold slack at BC | all routed, no DRC violation, no negative slack | passed: 0 unrouted nets, 0 DRC violations, setup +7,669.5 ps (WC), hold +31.2 ps (BC, +67.7 ps at WC), 26,693 cells at 41.5 % utilization (layout of the release 1.2 RTL, see known issues) | `make pnr-ssn` |
| Cells, hierarchical / flat synthesis | about 16,000 | 28,939 / 26,845 (over, see known issues) | `make synth-ssn` |
| Worst setup slack at WC / hold slack at BC, 50 MHz, floorplan | not negative | +7,976.3 ps / +30.8 ps | `make synth-ssn` |

Per-unit cells from the hierarchical run of `make synth-ssn`:

| Unit | Cells |
|---|---|
| kl_ssn_node with its kl_ssn_tdr, each of eight | 3,202 to 3,316 |
| kl_ssn_node, all eight | 26,137 |
| kl_ssn_host (with kl_ssn_host_src) | 2,779 |
| kl_rst_sync, kl_sync and the top level | 23 |
| Sum, hierarchical | 28,939 |

All three blocks share one CI run:

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Clean-clone CI of the shipped code, empty HOME, all 8 cores of an otherwise idle machine | under 120 minutes | 16.3 minutes (980 s), passed: 177 runs passed, 80 mutant rows killed, proved or waived, 15 proofs, coverage of all three blocks | `.ci/run` (`make ci`) |
| Clean-clone CI of the shipped code before the review fixes of the core reset, empty HOME, 2 cores (`taskset -c 0,1`) of a machine running a layout and other builds | under 90 minutes on 2 cores | 41.5 minutes (2,488 s), passed: 172 runs passed, 80 mutant rows killed, proved or waived, 15 proofs, coverage of all three blocks | `.ci/run` (`make ci`) |

Per-unit cells from the hierarchical run of `make synth-mbist` (port buffers
included):

| Unit | Cells |
|---|---|
| kl_mbist_collar, memory 2 (64 x 254) | 9,766 |
| kl_mbist_regs | 4,768 |
| kl_mbist_bira | 4,666 |
| kl_mbist_collar, memory 0 (256 x 32) | 2,104 |
| kl_mbist_collar, memory 1 (2048 x 39) | 1,610 |
| kl_mbist_march | 1,570 |
| kl_mbist_ctrl | 1,184 |
| two kl_rst_sync and the top level | 65 |
| Sum, hierarchical | 25,733 |

## Known issues

Each line is a missed target, a feature not yet built, or a known weakness.
None of them is a known data corruption or hang in any block.

### LBIST block


- The layout's margins are thin. Its worst WC setup slack, +36.5 ps, is the
  half-cycle path from the falling-edge APB address register, whose clock
  passes the clock gate that holds the APB data through a table access,
  into the enables of the configuration registers' clock gates. With the
  smallest gate cell on that clock the path missed setup by 36.3 ps, so the
  gate uses the x4 cell. The worst BC hold slack, +15.6 ps, is on the
  kl_xmask shadow-to-active mask registers. Routing took 17 minutes on the
  8 cores of a machine that ran other builds.
- A TCK reset that falls about 80 ps before a rising edge of `tck_i`, while
  a TAP table write is in flight and the tester is in Update-DR with the next
  command, can load that command into the bundled command register while
  the core still writes the first one, and so move the table write. The TCK
  reset clears the pending flag, which opens the load, before it sets the
  notice that closes it, and the clock gate can pass the pulse. This was
  found by reasoning in the review of the core reset change (design review
  row DR-21), existed before it, and is not mended. No test reaches it.
- A TAP command or seed updated at the third TCK edge after the core logic
  enters a core reset is reported with or without OVERRUN, depending on the
  phase of the clocks, and one acknowledged just before the core takes the
  reset can be reported as done. No test times an update against those
  edges.
- The clear arcs of the flops are timed only by the sign-off check of the
  paths from the core reset synchronizer into the table macros. The same
  paths into other flops and outputs are not timed. A flop with a reset is
  held by it, a data flop without one is read only under control flops that
  the reset clears, and the outputs are gated by the reset that asserts at
  once.
- The RTL cover property OverrunSetOnCapture_C in kl_tdr (a drop and the
  capture that clears OVERRUN on the same TCK edge) is not hit by any test.
- The flat cell count moves with small RTL changes, because the mapping of
  the XOR trees changes. It is 11,833 on the shipped RTL, 167 under the
  target, against 11,819 on release 1.2. Steps of the core reset work that
  differed by a flop or a clock gate cell gave 11,879, 11,905 and 11,974.
  Release 1.1 gave 11,895, and an intermediate commit of release 1.0 gave
  12,682, over the target. `make synth-lbist` fails at 12,000 cells.
- The 2-core CI time was measured on the shipped code before the review
  fixes of the core reset, which changed five RTL files and added four
  tests that take about 30 s together: 41.5 minutes (2,488 s) in a clean
  clone with an empty HOME, on 2 cores (`taskset -c 0,1`) of a machine
  whose other cores ran a layout and other builds. The targets ran side by
  side: elab 4 s, formal 1,116 s, lint 1,133 s, mutants-ci 2,073 s and test
  2,482 s, then coverage 3 s. The final code was run on all 8 cores only.
  A mutant whose line changes the variables that Verilator declares
  recompiles its whole bench, because every generated file includes the
  changed header.
- The crossing proof (`cdc`) is bounded at 58 steps, which covers the first
  command and seed after two core resets but not a second one. It assumes
  at least two core clock edges per TCK cycle (the specification requires
  it), and it would miss one replay after a command that a TCK reset
  withdrew before the core saw it. The TAP seed FIFO proof (`fifo`) is
  bounded at 18 cycles.
- After a core reset the TDR side drops every command and seed until the
  first status copy from the core arrives, so a tester must wait for
  PENDING to clear before it sends. A status copy withdrawn in that exchange
  can, in a narrow race around a core reset, lose a TCK-side overrun report;
  the tester then sees the loss only in TAP_SEED_COUNT.
- No test reaches four branches of the TCK half of kl_regs: two request
  waits in kl_tdr, a core reset notice while a seed is pending, and a TCK
  reset notice in the finish step of the kl_cmd_cdc command channel.
- The seed push that waits behind a seed prefetch on the seed macro is not
  a cover point, because no test makes the two meet reliably.
- Icarus 13 does not compile four RTL files (kl_regs_file, kl_cmd_cdc,
  kl_tdr, kl_sig). The four-state test (`dv/xtb`) passes them through Yosys
  first, which is more pessimistic about X than the RTL. X on the chains is
  checked only there, because Verilator has two states.
- `make grade` called no fault undetectable, so its miter step ran only on
  its four checks (fault-free stuck-at and launch-on-capture miters prove,
  miters on a detectable fault fail). Of the 6 missed stuck-at faults, 5 have
  a cube that no seed within the 32 solves and 1 has no cube; of the 341
  missed transition faults, 71 have a cube without a seed and 270 have no
  cube within the search limit. All are comparator faults.
- The sample-circuit response check needs chains of exactly 8 flops, and no
  sample-circuit run has a core reset or abort in the middle.
- A TDR capture in the first two TCK edges after the core logic enters a
  core reset can still show the counters from before the reset, because
  the reset reaches the TCK side through a synchronizer.
- An abort accepted on the edge at which a held quiesce acknowledge times
  out is not tested at any level; the kl_part unit bench covers an abort one
  edge earlier.
- `make gls` runs only `smoke` on the netlist, at zero delay and without
  SDF, and its Verilator build uses the project's own models of the four
  sequential cells, because the PDK's flop models race in Verilator. The
  reset from X runs in Icarus on the PDK models.
- Two mutants are waived, each with its reason in
  dv/tests/cases/mutant_waivers.list: M15 changes a reset value that only
  matters before the first START, and M35 adds a loop iteration on a chain
  that does not exist. Neither was proved equivalent with eqy.

### Memory BIST block

- The layout's worst WC setup slack is +31.4 ps. The routed design has
  24,490 cells without fill and tap cells at 22.4 % utilization of the
  fixed 196 um core, which the 2048 x 39 macro's height sets. Routing took
  35 minutes on the 8 cores of a machine shared with another layout. The
  layout was made before the shared clock gate and reset synchronizer
  wrappers gained their generate branches, and `make synth-mbist` of the
  shipped RTL gives the same flat netlist apart from source-line attributes
  and the clock gates' instance names.
- The flat synthesis gives 23,176 cells on release 1.2 (23,034 before the
  ID register changed, within the spread of nearly the same RTL) against
  the architecture's budget of about 10,000, down from 23,805 after two
  attempts. In the first, the
  collar decodes each removed column once, into a thermometer of its
  16-column group and one of its offset that one AND-OR per column joins,
  and the extraction joins flags for at least one, two and three failing
  columns instead of saturating counts. That gave 22,964 cells flat and took
  collar 2 from 10,376 to 9,766. In the second, the registers read the
  repair of a present memory only for a REP write, which takes them from
  5,320 to 4,768 cells in the hierarchical run and leaves the flat count
  within the spread of a few hundred cells that runs of nearly the same RTL
  show. The saving is in the extraction. The per-column comparators that
  the decode replaced were already shared by synthesis, and a run of the
  current RTL with them put back gave 23,026 cells flat.
- The stock flow maps with ABC's delay script, which adds buffer trees on
  nets of high fanout, and the flat netlist holds 2,684 flops and clock
  gates, 2,267 buffers and 1,523 inverters. Collar 2 spends its cells on its
  256 columns: 697 flops and clock gates (the 254-bit falling-edge input
  stage, the spare row, the repair registers and the pipeline), the
  extraction (2,414 cells in the hierarchical netlist), two 3-to-1 steering
  multiplexers per column, the compare with its raw or repaired select, the
  read data gate, and the buffers for the selects that reach every column.
  No path fails at the floorplan. Before the ID change the worst setup
  path (+114.0 ps flat) was the half-cycle path from the falling-edge APB
  data register through the REP_COLS check to the enables of the program
  registers. On release 1.2 it is the functional reset synchronizer through
  an unbuffered inverter of fanout 262 to the `memN_busy_o` ports (+185.4
  ps), a placement-free figure that the layout would buffer.
- Four mutants (M43, M50, M58 and M62) survive every test and are proved
  equivalent instead (doc/mutant_proofs.rst). The proof of M58 has two
  parts, one at the controller's ports and one at the registers' ports, and
  joining them into a statement about the top's ports is reasoning, not a
  run. M44 is waived with its reason.
- The faulty macro models and the reference model share the fault
  functions of one package, so a wrong fault behaviour cannot show as a
  mismatch between them. Only the model self-test's hand-worked cases check
  the fault kinds.
- No top-level test runs a configuration other than the reference one (the
  collar unit bench runs six geometries). The analysis step shows in
  STATUS.STEP for one cycle only, so software polling STATUS will usually
  miss it, and PAUSE_CYCLES of 0xFFFFFFFF is watched for 1,100,000 cycles and
  then aborted, not run to its end.
- Whether the records of the last four operations before an abort are
  counted is left open by the specification, and no test looks at it.
- The shared APB BFM's 200 ps drive delay rounds to zero under the memory
  BIST testbench's 1 ns time unit, so there it drives at the clock edge. The
  block samples on the falling edge, so no result changes.
- Icarus cannot compile the fault package, so the reset from X in `make gls`
  runs the netlist with the plain macro models of dv/models.
- The RTL cover property AbortAtStart_C of kl_mbist_march, and the branch
  that ends a pass at its start (an empty program, no background, or an
  abort in the start cycle), are not reached at the top level, because the
  registers refuse those configurations and the controller never aborts in
  that cycle. `abort_pass_start` sweeps an APB abort over every cycle around
  each pass start and still does not reach it.

### Streaming-scan network

- Verilator 5.052 drops a `tck` edge for every process when a process that
  waited on `tck` wakes from a delay in that time step. The sweeps
  `net_reset_seed_sweep`, `net_reset_access_sweep` and
  `first_access_after_reset` assert the network reset exactly at a falling
  edge of `tck` and so run with that edge dropped, and the shared
  `core_reset` task of the network testbench releases an instance's core
  reset 1 ps after a `tck` edge, which can meet a core clock edge. They pass
  and were left as they are. `net_reset_short` times its releases clear of
  both.
- Three meeting cases of the specification (a credit or the last owed
  response reaching the tail in the cycle of a decision, and a SEED taking
  a credit in the cycle the tail returns one) cannot occur with eight
  nodes, because every header reaches the tail two cycles into a slot and
  every decision falls in a slot's last cycle. Their cover points are
  waived with that reason, `make coverage` fails if one is ever hit, and
  the RTL cover property CreditAndTakeTogether_C of kl_ssn_host is not hit.
  They occur only in a host built for five nodes, which no bench runs.
- One line of kl_ssn_node (the second seed entry chosen while the first is
  free) and the test-enable branch of kl_rst_sync are not reached by any
  test. The line looks unreachable, but no proof says so. The kl_sync
  exclusion matches by source text and also takes out the normal arm.
- The test `stray_at_tail` forces the host's ring input to bring a request
  back to the tail, because no working node lets one through. It is the
  only test that forces a signal inside the design. `flags_meet` and
  `wait_limit_goes` show their meeting only in coverage, and
  `scan_reset_bypass` checks little, because the specification gives no
  timing for the bypassed reset.
- The ring proofs (`ssn_credit`, `ssn_slots`) run a host and two nodes with
  the TDR engines cut to their interface rules, which the proofs assume.
  Only the concurrent copies in the network testbench check the eight-node
  ring, and simulation does not check the rule that no seed update, seed
  release or `cmd_start_o` comes while the engine is idle. The harnesses
  read registers of the host and nodes by name.
- The gate-level test runs from zeros rather than from a random state,
  because a random start fails the LBIST instances' own reset assertions
  before any reset. The flat netlist drives `sink_valid_o` before the first
  network reset, so the sink monitor checks only after it. Only the Icarus
  reset check starts from X, and it has no LBIST instance attached. Both
  run at zero delay. The netlist build of the testbench took 54 minutes on
  2 jobs of a loaded machine. That run predates the slot-stream cover
  module, which a netlist build now leaves out; after it the netlist build
  was checked with Verilator's lint only.
- The layout was made of the release 1.2 RTL and not again. The shipped
  RTL of the network differs from it in assertions and in the source lines
  of kl_rst_sync only, and `make synth-ssn` gives the same flat netlist for
  both, apart from the source-line attributes. The layout's detailed
  routing took 6,210 s on 3 threads of a machine shared with other builds,
  and the whole `make pnr-ssn` about 2 hours.
- The synthesized network is about 1.8 times the plan's budget of about
  16,000 cells. A node with its TDR engine takes about 3,300 cells against
  the plan's 1,700: its two seeds, command, response and shift registers
  load through enables, and ASAP7 has no enable flop, so each such bit
  costs a multiplexer as well. Clock gating the seed and command registers
  would save about 580 cells a node by a trial synthesis of the node alone,
  but the plan keeps the network free of clock gates. The engine also
  holds its response until the node takes it, so the response is held
  twice. No path fails timing.
- The plan kept a seed's buffer entry and credit until its update was
  confirmed. With two credits that gave one seed every 146 TCK cycles with
  all eight nodes streaming, against 80, so the node frees the entry and
  returns the credit at the Update-DR, and the engine keeps only the
  sequence number until the confirmation (design review row SR-2).
- The seed turnaround of the LBIST crossing, 3 TCK edges with a 425 MHz
  core clock, was measured in a bench outside the regression. The
  regression runs at the reset GAP of 8 and only shows that every seed is
  confirmed at its first capture.
- A core reset of an instance that reaches it less than about three TCK
  edges before the capture that confirms a seed lets that seed count as
  delivered, and the FIFO that the reset emptied no longer holds it. The
  tester sees this only from TAP_SEED_COUNT. A seed whose confirming
  capture keeps PENDING set past the wait limit is reported as SEED_TIMEOUT
  although the instance may have taken it.
- Of the two cases the protocol models raised, a FLUSH followed at once by
  a SEED to the same node is a top-level test (`flush`). The other, a seed
  whose confirming capture keeps PENDING set past the wait limit after the
  instance took it, is tested only in the engine's unit bench
  (`unit_ssn_tdr`), because the LBIST instance clears PENDING within a few
  edges unless its core is held in reset, which also clears the count.
- The message model keeps one slot in flight and one credit per node, and
  it leaves out WRITE, READ, host registers, resets, framing and
  `ssn_en_i`. The head and tail model does not hold the engine's updated
  seed (a version that did ran past 300 s), and it has SEED and COLLECT
  requests only (doc/ssn_model.rst).
- Two of the 20 mutant rows are waived: M76 and M77 change reset values
  that the first slot at the node loads before any use. M78 is proved
  equivalent with eqy. M66 left the table because its mutated loop does not
  elaborate, and M86 was drawn in its place.
- The network testbench takes about 5 minutes to build on 4 cores, most of
  it the C++ of the eight LBIST instances and of one long coroutine that
  holds every test, which is compiled without optimization.
