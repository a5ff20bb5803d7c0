# Konya-LBIST

Konya-LBIST is an at-speed logic BIST and seed-compression controller for one
core partition of up to 400 scan chains of 512 flops. It loads the chains
from a 64-bit reseedable PRPG through a phase shifter, masks unknown values
per chain, compacts the unload into a 64-bit GLFSR signature over GF(2^16)
for each interval, and compares every interval with a golden value. Software
reaches it through APB4, a tester through two IEEE 1149.1 test data
registers. The RTL is SystemVerilog for ASAP7 at 425 MHz (core) and 50 MHz
(TCK).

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
```

## Features

- 400 scan chains of 1 to 512 flops, up to 2^20 patterns a run, both set at
  run time.
- Shift at full, half or quarter core rate with 1 to 3 slots of scan-enable
  settle; stuck-at capture or a launch-on-capture pulse pair through a
  four-phase request and acknowledge with the clock controller, with a
  timeout. A pattern costs at most L + 4 slots.
- 64-bit PRPG on x^64 + x^4 + x^3 + x + 1, a three-tap phase shifter with every
  pair of chains more than 2^20 x 516 steps apart, and a shadow seed register
  that reseeds without a stall cycle on a RESEED_START, RESEED_PERIOD,
  SEED_COUNT schedule.
- Seeds from a 64-entry seed table, or in deterministic mode from a 64-entry
  TAP seed FIFO that the tester preloads and tops up during the run.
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
  four-phase crossing, with pending flags and counters for tester recovery.
- A static test enable (`test_en_i`) that opens every clock gate while the
  SoC scans the flops of the block.

## Using it

The specification is [doc/interface.rst](doc/interface.rst): ports, register
map, scan timing cycle by cycle, the PRPG, phase shifter, masks, compactor and
GLFSR definitions, and the outcome of every error. The signals between the
units are in [doc/units.rst](doc/units.rst), the verification environment in
[doc/verification.rst](doc/verification.rst), the fault grading in
[doc/fault_grading.rst](doc/fault_grading.rst) and the design review in
[doc/design_review.rst](doc/design_review.rst). Software includes
[sw/kl_regs.h](sw/kl_regs.h).

| Folder | Contents |
|---|---|
| rtl/ | RTL, one module per file, with the file list rtl/kl_rtl.f |
| dv/ | Reference model, testbench, BFMs, sample circuit, unit benches, tests, fault grading |
| doc/ | Specification and user documentation |
| syn/ | OpenROAD flow configuration and constraints for ASAP7 |
| sw/ | C register header |
| scripts/ | Table generator, regression runner, elaboration check, mutant runner |

## Build and test

The tools are Verilator 5, slang, Yosys with read_slang, Verible, Icarus
Verilog 13, SymbiYosys, and the OpenROAD flow scripts in `$FLOW_HOME`. The
signature check needs galois (`pip install galois`). `make grade` needs Python
3.12 or later, because kyupy 0.0.6 does not install on 3.11; it builds its own
virtual environment with kyupy and numpy under `build/grade`.

The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs `make lint`, `make elab`, `make formal` and `make test` side by side,
then `make coverage` on the data of the regression and `make mutants-ci`, and
prints the time of each. It fails when any of them fails.

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the simulation build and the ASAP7 build |
| `make test` | Unit benches, model self-test, top-level regression, galois signature check, with coverage data |
| `make coverage` | Line and branch coverage per unit and the test plan's cover points, from the data of `make test` |
| `make elab` | Yosys reads the design; no latch outside the clock gate, no loop, undriven or multiply driven net |
| `make mutants-ci` | The mutants of the units whose own tests pass |
| `make formal` | Six SymbiYosys proofs at small sizes, one result line each (outside CI) |
| `make synth` | ASAP7 synthesis and floorplan timing with the stock flow; cells per unit and worst slack |
| `make grade` | Fault grading of the sample circuit (outside CI) |
| `make tables` | Regenerates rtl/kl_tables_pkg.sv |

## Measured results

Every figure names the make target that measured it. Targets are the
customer's figures.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Cells without macros, flat synthesis | under 12,000 | 11,353 | `make synth` |
| Worst setup slack at the slow corner (WC), 425 MHz, floorplan | not negative | +630.6 ps | `make synth` |
| Cycles between patterns, L = 1, full rate, single capture / pair | L + 4 = 5 | 4 / 5 | `make test` (measure_pattern_cost) |
| Cycles between patterns, L = 8, full rate, single / pair | 12 | 11 / 12 | `make test` (measure_pattern_cost) |
| Cycles between patterns, L = 8, half rate, single / pair | 2 (L + 4) = 24 | 21 / 22 | `make test` (measure_pattern_cost) |
| Cycles between patterns, L = 8, quarter rate, single / pair | 4 (L + 4) = 48 | 41 / 42 | `make test` (measure_pattern_cost) |
| Key-on run, L = 250, 32,768 patterns, half rate | under 8.4 million shift cycles | 8,274,181 | `make test` (measure_keyon) |
| Stuck-at fault efficiency, 16,384 random patterns and at most 32 top-off seeds | at least 98% | 99.99% (6 faults missed) | `make grade` |
| Transition-fault coverage, launch-on-capture | at least 85% | 99.51% (341 faults missed) | `make grade` |
| Block verdict against kyupy, 200 patched faults | all equal | 200 of 200 equal (175 fail, 25 pass) | `make grade` |
| RTL line / branch coverage, whole regression | at least 90% each | 100% / 98.9% (223 of 223, 360 of 364) | `make coverage` |
| Test plan cover points hit | all | 62 of 62 | `make coverage` |
| Mutants killed | 30, at most 2 waived | 28 killed, 2 waived (M15, M35) | `make mutants-ci` |

Per-unit cells from the hierarchical run of `make synth`:

| Unit | Cells |
|---|---|
| kl_regs | 2,935 |
| kl_xmask | 2,615 |
| kl_prpg | 1,937 |
| kl_sig | 1,502 |
| kl_seq | 1,165 |
| kl_diag | 811 |
| kl_part | 392 |
| two kl_rst_sync | 10 |
| Sum, hierarchical (port buffers included) | 11,367 |

The flat run is the instance figure. Its worst hold slack is +67.2 ps at the
slow corner and +14.2 ps at the fast corner, both at the floorplan with
ideal clocks. `make synth` takes about 4 minutes.

The GLFSR update takes 288 two-input XORs with the chosen feedback
polynomial, as reported by `make tables`.

## Known issues

Each line is a missed target, a feature not yet built, or a known weakness.

- The per-landing CI took 18.5 minutes on 8 cores against the ten-minute
  aim (`bash .ci/run`): lint about 2 minutes, the top-level testbench about 3
  minutes to compile, the key-on run about 8 minutes, and the 30 mutants
  about 5 minutes.
- The coverage target and `make pnr` are not built yet.
- The crossing proof (`cdc`) is bounded at 58 steps, which covers the first
  command and seed after two core resets but not a second one. It assumes
  at least two core clock edges per TCK cycle, and it misses one replay
  after a command that a TCK reset withdrew before the core saw it.
- `make ci` took 29.2 minutes on a clean clone (`.ci/run`, `KL_JOBS=2`) on a
  machine shared with other jobs (load 10 to 33 on 8 cores), with a 300 s
  stand-in for `make formal`. The regression took 13.6 minutes and the 30
  mutants 15.6 minutes. doc/verification.rst gives the time of each target.
- No test reaches four branches of the TCK half of kl_regs: two request
  waits in kl_tdr, a core reset notice while a seed is pending, and a TCK
  reset notice in the finish step of the kl_cmd_cdc command channel.
- The seed push that waits behind a seed prefetch on the seed macro is not
  a cover point, because no test makes the two meet reliably.
- The formal target and `make pnr` are not built yet.
- Icarus 13 does not compile four RTL files (kl_regs_file, kl_cmd_cdc,
  kl_tdr, kl_sig). The X test (`dv/xtb`) passes them through Yosys first,
  which is more pessimistic about X than the RTL.
- The miter step of `make grade` has not run on a real fault, because the
  grading has called no fault undetectable so far. It was checked on
  hand-made miters only (a fault-free miter proves, a detectable fault fails).
- No top-level run uses 64 intervals; the kl_diag unit bench does.
- The top-off step of `make grade` (the `topoff` test through the block) was
  run by hand with the command the script uses; no complete `make grade` run
  has included it yet. The grading and the 200 verdicts ran in full before.
- `make grade` could not fit 5 of the 37 merged cube groups into the 32
  top-off seeds; all 6 missed stuck-at faults and all 341 missed transition
  faults are comparator faults.
- No top-level run uses more than 64 TAP seeds, although deterministic mode
  accepts up to 2^20.
- A TDR capture in the first two TCK edges after a core reset is asserted can
  still show the counters from before the reset, because the reset reaches
  the TCK side through a synchronizer.
- The block uses about 30 clock gates (mask banks, shadow seed, GLFSR,
  configuration and crossing registers). Timing is checked at the floorplan
  only, before clock tree synthesis.
- Not tested at the top level: a run end and an abort in the same cycle,
  an IRQ_STATUS clear meeting a new event (covered in the kl_regs unit bench
  only), and the X-injection feature of the ring chains in Verilator. An
  abort accepted on the edge at which a held quiesce acknowledge times out
  is not tested at any level; the kl_part unit bench covers an abort one
  edge earlier.
- The sample-circuit runs are checked against signatures that the scoreboard
  builds from the observed unload, not against an independent model of the
  circuit's responses.
- Two mutants are waived, each with its reason in
  dv/tests/cases/mutant_waivers.list: M15 changes a reset value that only
  matters before the first START, and M35 adds a loop iteration on a chain
  that does not exist. Neither was proved equivalent with eqy. M04, M06 and
  M29 left the table when their lines moved into kl_tbl_seq, M05 and M12
  because they do not elaborate; M31 to M35 replaced them.
