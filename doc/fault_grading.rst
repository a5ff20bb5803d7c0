Fault grading of the sample circuit
===================================

The sample circuit (``dv/tb/kl_sample_circuit.sv``) is 400 scan chains of 8
flops around the combinational next-state function ``kl_sample_logic``. That
function holds 16 lanes of an 8 x 8 multiply whose product is registered and
then added to a 16-bit operand, two 16-bit equality comparators whose results
are captured, and a rule-30 mixer that gives every other flop a functional D
input. The bit layout is in the header of ``dv/tb/kl_sample_logic.sv``. The
fault grading measures how well the block's random patterns and top-off seeds
test this circuit.

Running it
----------

Run ``make grade`` from the top of the checkout. It is not part of the
per-landing CI. All output goes to ``build/grade``, and the run prints its
progress, every missed fault, a summary and its runtime. It exits non-zero when
a target is missed or when any step cannot run, including a miter proof that
does not finish with PASS.

You need Yosys, Verilator, SymbiYosys with yices, and Python 3.12 or later,
because kyupy 0.0.6 does not install on older versions. The script takes the
first of ``python3.13``, ``python3.12``, ``python3`` and ``/usr/bin/python3``
that is recent enough and creates ``build/grade/venv`` with kyupy and numpy
when it is missing.

Two environment variables change the run:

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
   are detected. At most 32 groups become seeds.
6. Every fault called undetectable is proven with one SymbiYosys miter of the
   gate netlist against a copy in which the fault index is a constrained free
   input. Only a PASS takes these faults out of the denominator.
7. The model exports the top-off run. Its last 32 loads must equal the GF(2)
   prediction cell for cell, and kyupy grades them against the faults left.

Stuck-at fault efficiency is detected faults over all faults less those proven
undetectable. Transition coverage is detected faults over all faults.

Results
-------

Measured with ``make grade`` on the default seed 0 and no masked chains. The
whole run took 348 s on an 8-core machine.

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
   * - Solve failures
     - 0
     -
   * - Faults without a cube
     - 2
     -
   * - Top-off seeds used
     - 32, from 37 merged groups
     - at most 32
   * - Transition faults (launch-on-capture)
     - 69,224
     -
   * - Transition faults detected (random, top-off)
     - 68,833, 50
     -
   * - Transition coverage
     - 99.51 %
     - at least 85 %

Every fault left by the random patterns sits in the two comparators. The
synthesis splits each a_i XOR b_i condition over two gates, so a cube carries
16 to 30 conditions rather than the ideal 16, and five merged groups did not
fit the 32 seeds. The six missed stuck-at faults are comparator faults of
those groups. All 341 missed transition faults are also in the
comparators, whose launch vectors come from the mixer and are almost never
equal.

Top-level checks
----------------

The top-off seeds are applied through the block: ``make grade`` builds the
top-level testbench and runs its ``topoff`` test, which loads seed 0 and the
top-off seeds into the seed table, runs one pattern per seed (RESEED_START = 1,
RESEED_PERIOD = 1) on the sample circuit in dump mode, checks every shift of
``scan_in_o`` against the reference model and compares each dumped signature
with the scoreboard's, which the model computes from the unload seen at
``scan_out_i``. With the 32 seeds of the grading run all of them match. The
block's own verdicts are checked on 200 patched faults (see `Block
verdicts`_). The ``patch`` step of ``dv/grade/kl_grade.py`` writes
copies of the gate netlist with one stuck-at fault each, as a drop-in module
``kl_sample_logic`` that replaces ``dv/tb/kl_sample_logic.sv``, together with
kyupy's verdict for the first few random patterns::

    build/grade/venv/bin/python dv/grade/kl_grade.py \
        --netlist build/grade/kl_sample_logic_gates.v patch \
        --patterns build/grade/export/random.txt --pattern-count 8 \
        --out-dir build/grade/patched

Block verdicts
--------------

``make grade`` ends with ``dv/grade/run_verdicts.sh``, which runs the block
itself on 200 patched faults in the four-state Icarus harness
(``dv/xtb/kl_xtb.sv``). The script writes the patched copies with the
``patch`` step shown above, dumps the fault-free signatures once, and then
builds and runs every copy in compare mode on all cores. A fault that the
block reports as FAIL must be one that kyupy detects in the same patterns.
You can run the step alone once the grading has left its netlist, patterns
and virtual environment in ``build/grade``.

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
   * - Mismatches
     - 0
   * - Runtime of ``run_verdicts.sh``
     - 472 s on 8 cores shared with other jobs

The top-off seeds have not been run through the block, because no prediction
of the sample circuit's signatures independent of the block exists yet.
