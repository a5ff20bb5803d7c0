Fault grading of the sample circuit
===================================

The sample circuit (``dv/tb/kl_sample_circuit.sv``) is 400 scan chains of 8
flops around the combinational next-state function ``kl_sample_logic``. That
function holds 16 lanes of an 8 x 8 multiply whose product is registered and
then added to a 16-bit operand, two 16-bit equality comparators whose results
are captured, and a rule-30 mixer that gives every other flop a functional D
input. The bit layout is in the header of ``dv/tb/kl_sample_logic.sv``. The
fault grading measures how well the block's random patterns and top-off seeds
test this circuit, and then applies the same seeds through the block.

Running it
----------

Run ``make grade`` from the top of the checkout. It is not part of the
per-landing CI. All output goes to ``build/grade``. The run prints its
progress, the wall time of every step as it finishes, every missed fault with
its class, a summary, the outcome of the block runs and a table of step times
with the total. It exits non-zero when a target is missed or when any step
cannot run or fails, including a miter that does not give its expected
result.

You need Yosys, Verilator, SymbiYosys with the abc engines, Icarus Verilog 13
and Python 3.12 or later, because kyupy 0.0.6 does not install on older
versions. The script takes the first of ``python3.13``, ``python3.12``,
``python3`` and ``/usr/bin/python3`` that is recent enough and creates
``build/grade/venv`` with kyupy and numpy when it is missing. Without numba,
kyupy falls back to plain Python, which is what the runtimes below assume.

The following environment variables change the run:

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``KL_GRADE_SEED0``
     - ``ace1246895bd1357``
     - Value of seed 0, in hex
   * - ``KL_GRADE_MASKED_CHAINS``
     - empty
     - Comma-separated chains that are masked for the whole run
   * - ``NUM_CORES``
     - all cores
     - Parallel miter proofs and patched copies
   * - ``KL_JOBS``
     - all cores
     - Verilator jobs for the top-level testbench build

What it does
------------

1. Yosys synthesizes ``kl_sample_logic`` into two-input gates
   (``dv/grade/kl_grade_synth.ys``).
2. A small Verilator top (``dv/grade/kl_grade_export.sv``) calls
   ``export_patterns`` of the reference model for three runs with L = 8: the
   16,384 random patterns from seed 0, one pattern for each of the 64 unit
   seeds, and later the run with RS = 16,384, RP = 1 and N = 33 that applies
   the top-off seeds. The bit shifted in at load edge j ends at position j of
   its chain.
3. kyupy fault-simulates every stuck-at fault and every launch-on-capture
   transition fault on the random patterns. Faults sit on gate outputs, flop
   outputs and fanout branches. A flop output that drives no gate carries no
   fault, because only the scan path reads it.
4. For each stuck-at fault left, a test cube is derived by the Boolean
   difference: the faulty line must take its good value, and a path to an
   observed flop must be activated. Conditions on lines that are XOR functions
   of cells, such as a_i XOR b_i = 0 for a compared bit pair, stay linear
   equations. When no path gives a cube, the fault derivative is evaluated by
   simulation over the whole support, which either yields a test or shows
   that the fault is undetectable. The method follows Kinoshita et al., "Fault
   testing of combinational circuits using structure description functions"
   (sections 3 and 4, path and fault derivatives and test generation), and
   Fujiwara, test generation chapter, section 9.1 (Boolean difference).
5. The cell equations are rewritten over the 64 seed bits. Each cell is the
   XOR of the seed bits whose unit-seed pattern has a 1 there. Compatible cubes
   are merged, each into the group it grows least, every group is solved over
   GF(2), and its free seed bits are filled so that the most cubes of the group
   are detected. The 32 largest groups become seeds.
6. The model exports the top-off run. Its last 32 loads must equal the GF(2)
   prediction cell for cell, and kyupy grades them against the faults left.
7. Every missed fault is classified (see `Missed faults`_). Transition faults
   get a launch-on-capture cube of their own at this point.
8. SymbiYosys runs one miter for every fault called undetectable and four
   checks of the miter itself (see `Miter proofs`_).
9. The report prints the missed faults, the class counts and the figures.
10. The top-level testbench is built and its ``topoff`` test applies the
    top-off seeds through the block (see `Top-off seeds through the block`_).
11. ``dv/grade/run_verdicts.sh`` compares the block's verdicts with kyupy's on
    200 patched faults (see `Block verdicts`_).

Stuck-at fault efficiency is detected faults over all faults less those whose
miter proved them undetectable. Transition coverage is detected faults over
all faults. When a transition fault is proven undetectable, the report also
prints the transition fault efficiency, which leaves it out of the
denominator. The targets apply to the efficiency for stuck-at faults and to
the coverage for transition faults.

Missed faults
-------------

Every fault that neither the random patterns nor the top-off patterns detect
is printed with one of three classes:

.. list-table::
   :header-rows: 1

   * - Class
     - Meaning
     - Printed with it
   * - a
     - A cube was found, but no top-off seed detects the fault
     - Care bits, cells and cube group
   * - b
     - No cube was found within the search limit
     -
   * - c
     - Undetectable by the Boolean difference
     - Miter name and result

Stuck-at cube groups are numbered in the order of the seed budget, so groups
1 to 32 have seeds and a class a fault in group 33 or above was left out by
the budget. A class a fault of a seeded group is one that the chosen fill of
its seed misses.

A launch-on-capture test needs the line at its initial value in the load and
a stuck-at test of the same line in the captured (launch) vector. The
transition cube starts from a stuck-at cube over the launch vector, rewrites
each of its equations over the loaded cells through the truth table of the
capturing cone, and solves it together with the initial value of the line.
The attempt ends when one captured cell depends on more than 6 loaded cells
or one equation on more than 12. A cube counts only when its fills detect the
fault in kyupy. The
transition cubes are grouped like the stuck-at cubes, in groups T1 and up,
but no top-off seed is spent on them. A transition fault whose line is
undetectable stuck at its initial value is class c.

Miter proofs
------------

A fault called undetectable leaves the denominator only when its own miter
proves it. The stuck-at miter compares the gate netlist with a copy in which
the fault is injected, on the observed flops, for every load. The
launch-on-capture miter feeds the capture of the load into both copies and
compares only when the fault line held its initial value in the load. Every
miter is a SymbiYosys prove job with the abc pdr engine and a limit of 900 s.
A miter that fails, times out or does not run keeps its fault in the
denominator, the report says so on the fault's line, and the run fails.

Four checks run on every grading, so that the step is known to work even
when no fault is called undetectable:

.. list-table::
   :header-rows: 1

   * - Miter
     - Expected
   * - Stuck-at, no fault injected
     - PASS
   * - Stuck-at, a fault that the random patterns detect
     - FAIL
   * - Launch-on-capture, no fault injected
     - PASS
   * - Launch-on-capture, a fault that the random patterns detect
     - FAIL

Results
-------

Measured with ``make grade`` from an empty ``build/grade`` and ``build/tb``,
on the default seed 0 and no masked chains, with ``NUM_CORES=2`` and
``KL_JOBS=2`` on an 8-core machine shared with other jobs.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Target
   * - Stuck-at faults
     - 69,224
     -
   * - Detected by the 16,384 random patterns
     - 68,882
     -
   * - Detected by the top-off patterns
     - 336
     -
   * - Proven undetectable
     - 0
     -
   * - Missed
     - 6
     -
   * - Stuck-at fault efficiency
     - 99.99 %
     - at least 98 %
   * - Test cubes, care bits per cube
     - 340 cubes, 16 to 30
     -
   * - Faults without a cube
     - 2
     -
   * - Top-off seeds used
     - 32, from 37 cube groups
     - at most 32
   * - Transition faults (launch-on-capture)
     - 69,224
     -
   * - Transition faults detected (random, top-off)
     - 68,833, 50
     -
   * - Transition faults missed
     - 341
     -
   * - Transition coverage
     - 99.51 %
     - at least 85 %

The missed faults fall into these classes:

.. list-table::
   :header-rows: 1

   * - Class
     - Stuck-at
     - Transition
   * - a, cube without a seed
     - 5
     - 71
   * - b, no cube within the limit
     - 1
     - 270
   * - c, undetectable
     - 0
     - 0

No fault was called undetectable, so no miter ran on a real fault. The four
miter checks gave their expected results.

Every stuck-at fault left by the random patterns and every missed transition
fault can be observed only at the two comparator results (flops 1088 and
1089). The synthesis splits each a_i XOR b_i condition over two gates, so a
cube carries 16 to 30 conditions rather than the ideal 16, and the five cube
groups 33 to 37 did not fit the 32 seeds. Each of them holds one of the five
class a stuck-at faults. The class b stuck-at fault is one of the two faults
without a cube.

The transition faults are missed because the comparator operands of the
launch vector come from the mixer and are almost never equal. The 71 class a
transition cubes carry 34 care bits each and fall into 32 groups. Most
missed transition faults are class b. The launch conditions of neighbouring
bit pairs share loaded cells through the mixer, and the cube search solves
them in separate groups of at most 14 cells, which is the likely reason. This
has not been analysed further.

Step times
----------

The steps of that run took the following wall times. Synthesis runs
beside the export build, and the transition fault simulation runs beside the
stuck-at simulation and the cube derivation, so the total is less than the
sum.

.. list-table::
   :header-rows: 1

   * - Step
     - Wall time
   * - Virtual environment
     - 17 s
   * - Synthesis, export build, export
     - 11 s, 20 s, 1 s
   * - Stuck-at fault simulation
     - 120 s
   * - Transition fault simulation
     - 120 s
   * - Cubes and top-off seeds
     - 212 s
   * - Top-off export
     - 1 s
   * - Top-off grading and classification
     - 209 s
   * - Miter proofs (four checks)
     - 175 s
   * - Report
     - 3 s
   * - Top-level testbench build
     - 201 s
   * - Top-off run through the block
     - under 1 s
   * - Block verdicts, 200 patched faults on 2 workers
     - 863 s
   * - Total
     - 1,822 s

Top-off seeds through the block
-------------------------------

The ``topoff`` test of the top-level testbench loads seed 0 and the top-off
seeds into the seed table and runs one pattern per seed (RESEED_START = 1,
RESEED_PERIOD = 1) on the sample circuit in dump mode. It checks every shift
of ``scan_in_o`` against the reference model and compares each dumped
signature with the scoreboard's, which the model computes from the unload
seen at ``scan_out_i``. The signatures are therefore not checked against
kyupy's responses of the circuit. The step fails when the test does not print
``TEST PASSED``, and its log is ``build/grade/topoff_block.log``.

In the run above, the 32 top-off seeds ran through the block in 390 cycles,
and every load and every dumped signature matched the model.

Block verdicts
--------------

``make grade`` ends with ``dv/grade/run_verdicts.sh``, which runs the block
itself on 200 patched faults in the four-state Icarus harness
(``dv/xtb/kl_xtb.sv``). The ``patch`` step of ``dv/grade/kl_grade.py`` writes
copies of the gate netlist with one stuck-at fault each, as a drop-in module
``kl_sample_logic`` that replaces ``dv/tb/kl_sample_logic.sv``, together with
kyupy's verdict for the first few random patterns::

    build/grade/venv/bin/python dv/grade/kl_grade.py \
        --netlist build/grade/kl_sample_logic_gates.v patch \
        --patterns build/grade/export/random.txt --pattern-count 8 \
        --out-dir build/grade/patched

The script dumps the fault-free signatures once and then builds and runs
every copy in compare mode on ``NUM_CORES`` workers. A fault that the block
reports as FAIL must be one that kyupy detects in the same patterns. You can
run the step alone once the grading has left its netlist, patterns and
virtual environment in ``build/grade``.

Every run uses L = 8, P = 8 and I = 1, with seed 0 from ``KL_GRADE_SEED0``
and the chains of ``KL_GRADE_MASKED_CHAINS`` blocked in mask set 0. The step
fails on any mismatch, on any copy that does not build or finish, and when
only one verdict occurs. The results are in ``build/grade/verdicts``.

Icarus Verilog 13 cannot read ``kl_regs_file``, ``kl_cmd_cdc``, ``kl_tdr`` and
``kl_sig``, so ``dv/xtb/build.sh`` passes these four modules through Yosys
(``read_slang`` and ``proc``) and compiles the rest of the RTL as written. Note
that the translated modules turn an unknown ``if`` condition into an unknown
result, where the RTL would take the ``else`` branch.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Patched faults
     - 200
   * - Block FAIL, kyupy detected
     - 175, 175
   * - Block PASS, kyupy not detected
     - 25, 25
   * - Copies that did not complete
     - 0
   * - Mismatches
     - 0
