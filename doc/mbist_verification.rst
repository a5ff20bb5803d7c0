Memory BIST testbench
---------------------

The memory BIST block is verified in its own testbench ``kl_mbist_tb``
(``dv/mbist/tb``), a plain module around ``kl_mbist_top`` in the reference
configuration of three memories. Bus-functional models drive the APB port,
the system handshake and the three functional ports, and the macros are
behavioural models that can carry faults. A test from ``dv/mbist/tests``
runs the block and compares the registers, the outputs and the accesses that
the macros saw with the reference model ``kl_mbist_model_pkg``
(``dv/mbist/model``). The random repair tests also ask an exhaustive search,
``kl_mbist_solver_pkg``, whether any repair exists.

The clock period is 2,353 ps. Edge k starts cycle k, and 100 ps after every
edge the testbench records each change of ``mem_req_o``, ``done_o`` and
``memN_busy_o``, so a test compares edges with the names S, R, E, F and G of
the specification. It also records the edge that ends each APB setup phase,
which ``reg_write_at`` uses to place a write on an exact edge. ``pass_o``
high while ``done_o`` is low is an error in any cycle. With ``+trace`` the
testbench prints the resets, the handshake and the run outputs once a cycle.

The shared steps are static tasks of the classes ``mbist_steps``,
``ctrl_tests`` and ``repair_tests``, with plain-named wrappers after them.
Keep new steps in these classes, because Verilator builds a module task again
at every call site, which made a single test tens of megabytes of C++.

Bus-functional models
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Model
     - Drives
     - Reports as an error
   * - ``kl_apb_bfm`` (``u_apb``)
     - APB4 transfers after 0 to 2 random idle cycles, with random
       ``pprot_i`` and random write data on reads
     - A wait state outside the repair registers, more than 8 on them,
       ``pready_o`` high in reset or in the two cycles after it,
       ``pslverr_o`` without ``pready_o``, nonzero ``prdata_o`` outside a
       completing read
   * - ``kl_mbist_sys_bfm`` (``u_sys``)
     - ``mem_ack_i``, following ``mem_req_o`` after ``rise_latency`` and
       ``fall_latency`` edges (1 acts as a loop back)
     - ``mem_req_o`` rising while ``mem_ack_i`` is seen high
   * - ``kl_mbist_func_bfm`` (``u_func0`` to ``u_func2``)
     - One-cycle accesses that wait for ``memN_busy_o`` unless
       ``respect_busy`` is cleared, and random traffic
     - Read data without a taken read the cycle before, data from a refused
       read, a read that differs from the words written

The APB master is the one of the LBIST testbench. ``tb_defaults`` sets its
slow windows to the repair registers and puts every other setting back. The
system model can also wait for every ``busy_o`` to fall (``wait_busy``),
withdraw the acknowledge (``withdraw_edge``, ``withdraw_after``) or hang
(``hang_mode``, ``stick_high``), and its ``ack_high_edge`` is the edge E of
the last run.

Macro models and faults
~~~~~~~~~~~~~~~~~~~~~~~

``dv/mbist/tb.f`` compiles the ``fakeram7`` modules of ``dv/mbist/models``
in place of those of ``dv/models``. Each wraps ``kl_mbist_fault_ram``, whose
contents and faults are kept in the package ``kl_mbist_fault_pkg``, so a
test and the reference model reach them by memory index. The contents start
random. A read drives the word on ``rd_out`` at the next edge, and a write
leaves random data there, so a design that uses the read data of a write
fails.

You add a fault with ``add_fault(m, fault)`` and remove those of a memory
with ``clear_faults(m)``. Faults act on physical columns, so a fault in
columns D to P - 1 is a fault on a spare IO.

.. list-table::
   :header-rows: 1

   * - Constructor
     - Effect
   * - ``fault_stuck_at(addr, col, value)``
     - The cell holds and reads ``value``. It wins over every other fault.
   * - ``fault_transition(addr, col, value)``
     - A write of ``value`` leaves the cell unchanged while it holds the
       inverse.
   * - ``fault_coupling(FaultCouplingInv, ...)``
     - A write that takes the aggressor cell from the inverse of
       ``aggr_value`` to ``aggr_value`` inverts the stored victim cell.
   * - ``fault_coupling(FaultCouplingIdem, ...)``
     - The same write forces the victim to ``value``.
   * - ``fault_coupling(FaultCouplingState, ...)``
     - While the aggressor holds ``aggr_value``, the victim reads ``value``
       without changing.
   * - ``fault_decoder_alias(addr, other)``
     - An access to ``addr`` also reaches word ``other``. A write writes
       both and a read returns the AND of both. ``other`` does not reach
       ``addr``.
   * - ``fault_decoder_none(addr, value)``
     - ``addr`` reaches no word. A write is lost and a read returns ``value``
       in every column. It takes precedence over an alias.
   * - ``fault_retention(addr, col, value, cycles)``
     - The cell reads ``value`` once ``cycles`` edges or more have passed
       since its word was last written.

Coupling is not a write, so it does not restart the retention time of the
victim. ``poke``, ``peek`` and ``fill`` reach the contents directly (a poke
keeps the stuck cells), and ``snapshot`` copies a macro with its faults.

While ``log_on(m, 1)`` is set, which ``power_on`` does for every memory, each
access of macro m is appended to its access log with the edge, the direction,
the address and the word written or returned. The package counts the rising
edges of the macro clock once, whichever macro sees an edge first, and
``power_on`` checks that this count equals the testbench cycle. A slot that
is at the macro pins in cycle c is logged at edge c + 1. ``prepare_run``
clears the logs before every run, and ``log_size`` and ``log_entry`` read
them back.

Memory BIST reference model
---------------------------

``kl_mbist_model_pkg`` predicts a whole run at the level of the macro
accesses. You describe the run with a ``run_cfg_t``, starting from
``key_on_cfg()``, and the state before it with a ``run_state_t``, which
``state_from_live`` fills with a copy of every live macro with its faults and
with the repair registers read from the block. ``predict_run`` steps every
pass slot by slot on that copy through the fault code of the live macros,
with retention timed from the true edges. The verify test writes and reads
through the steering and spare rows of the new repair. Every read that
mismatches gives a record, and six sub-analyzers follow the records of the
raw test, with the early stop when it is on. The pass timing is that of the
run sequence in the specification.

The ``run_result_t`` holds the status, analysis, solution, repair register
and raw and verify records of every memory, and FAIL_COUNT, the captured
record, ``pass_o``, slot 0 of every pass and F of the run. After a run,
``predict`` starts from the state that ``prepare_run`` saved and from the
edge E that ``u_sys`` saw. ``check_results`` compares every RESULT and SOL
register, FAIL_COUNT, the CAPTURE registers, STATUS and the run outputs with
the register images of the prediction, and ``model_run`` in the repair tests
also compares the repair registers and F.

``check_clean_run`` checks a run without fails access by access. In the log
of each selected memory it requires the access of every slot at its edge,
with the address, direction and data of the program and background, taken
from ``slot_word`` in the test library and not from the model. It also checks
the edges S to G, ``busy_o`` from E to F, and that an unselected memory is
never accessed.

The model does not predict aborts, resets, ERROR, IRQ_STATUS or STATUS.STEP,
and the tests state those values themselves. After an abort,
``abort_expectation`` cuts the prediction of the whole run at the memory
under test. The spare rows have no reset, so the model marks a run whose
verify test reads a spare row that the run did not write, and ``model_run``
fails the test then.

Exhaustive solver
~~~~~~~~~~~~~~~~~

``kl_mbist_solver_pkg`` knows nothing of records or decision orders and takes
the failing cells as address and column pairs. ``solve_repair`` tries every
set of at most R failing words with every set of at most C failing columns,
padded with the lowest other columns to exactly C, and returns the first set
that covers every cell. ``repair_valid`` checks a given repair, which must
have at most R rows and exactly C distinct columns below P and cover every
cell.

The test ``repair_random`` uses it on one memory (``+mem``) for a number of
trials (``+trials``, 100 by default). Each trial starts from the default
repair and places random clusters of cells: single cells, two to six cells
of one column, two cells or three to five cells of one word, and one to
three cells on the spare IOs. A quarter of the cells fail one transition and
the others are stuck. The trial runs MATS+ or March C- on one random
background with REPAIR and VERIFY on and checks the run with ``model_run``.
When the raw records show every faulty cell, the verdict must equal the
solver's. A repairable memory must then have a solution that
``repair_valid`` accepts, a ROWS_USED equal to its valid rows, the status
repaired and a clean functional sweep. A trial whose program misses a cell,
as MATS+ can miss a cell that fails to fall, skips the solver and is
counted. The test fails unless both verdicts occur among the judged trials.

Memory BIST unit benches
------------------------

Each bench is built and run by the ``run.sh`` beside it, in
``build/<directory>``, and ``scripts/run_tests.py`` runs it as
``unit_<directory>``. A bench passes when it exits with 0 and ends with
``N passed, 0 failed``.

.. list-table::
   :header-rows: 1

   * - Entry
     - Checks
   * - ``unit_mbist_model``
     - The model and solver without RTL: program sizes against the tables of
       ``kl_mbist_pkg``, hand-worked records and timing, the solution fill,
       steering for every pair of removed columns, each fault kind on a
       four-word memory, verify reads, early stop, register images, the
       analysis against the solver on 2,000 random cell sets for each R and
       C from 0 to 2, and a live macro against the predicted accesses
   * - ``unit_mbist_bira``
     - ``kl_mbist_bira`` in every cycle against a cycle model written from
       the analysis rules, and each verdict against an exhaustive search of
       its own, on worked examples and random fail streams for R and C from
       0 to 2 on 34, 39 and 256 columns, with early stop, verify passes, the
       Nth capture, FAIL_COUNT saturation and ``valid_o`` timing
   * - ``unit_mbist_collar``
     - ``kl_mbist_collar`` at six geometries (256 x 32 R 2 C 2, 256 x 33 R 1
       C 1, 256 x 34 R 0 C 0, 64 x 254 R 1 C 2, 2048 x 39 R 2 C 0, 64 x 255
       R 2 C 1) against a cycle model that checks ``record_o``, ``busy_o``,
       ``repair_o`` and the read data in every cycle, through the functional
       port, records, steering, spare rows, stage and commit and both
       resets, with its own stuck-cell macros. ``kl_mbist_extract`` is
       checked on 4,000 random vectors of 512 and 300 columns.

Memory BIST top-level tests
---------------------------

``dv/tests/cases/mbist_regression.list`` names the control tests and
``mbist_repair.list`` beside it the repair tests. In the last column, the
specification stands for an edge or a rule that the test states itself.

.. list-table::
   :header-rows: 1

   * - Test
     - Drives
     - Checks
     - Against
   * - ``builtin_mats_plus``, ``builtin_march_cm``, ``builtin_march_ss``,
       ``builtin_retention``, ``backgrounds``
     - Each memory alone, all three, memories 0 and 2 on the stripes, and
       every background
     - Every access, edges, registers, then a functional sweep
     - Specification, model
   * - ``keyon_start``
     - ``start_i`` with the registers off key-on, START, no acknowledge
     - Key-on values used and registers kept, a 1,024-edge timeout
     - Specification, model
   * - ``user_programs`` (three seeds)
     - Directed and random user programs, junk in unused fields
     - As for a clean run, PROG read back
     - Specification, model
   * - ``user_fails``
     - Programs that read what they did not write, FAIL_INDEX up to 5,000
     - Raw accesses, F, every result register
     - Model
   * - ``registers``, ``register_errors``
     - Every register, partial strobes, unmapped addresses, repair ranges
     - Reset values, stored bits, ``pslverr_o``, refused writes
     - Specification
   * - ``busy_writes``, ``start_busy``, ``interrupts``, ``illegal_config``
     - Writes and starts while busy, interrupts, every illegal START
     - ``pslverr_o``, ERROR, values and results kept, ``irq_o``
     - Specification, model
   * - ``ack_rise_timeout``, ``ack_fall_timeout``
     - Acknowledges that never come, and answers at TIMEOUT and TIMEOUT + 1
     - Edges of ``mem_req_o`` and ``done_o``, ERROR
     - Specification
   * - ``ack_drop``, ``abort_points``
     - Withdrawn acknowledge, APB aborts from before R to the release
     - F = A + 5, no access after A + 2, statuses
     - Specification
   * - ``ack_wait_busy``, ``busy_edges``
     - Slow system, functional accesses from R to F
     - STATUS.STEP and MEM, accesses taken or refused at E and F
     - Specification, model
   * - ``meet_start_pair``, ``meet_start_abort``, ``meet_abort_ack``,
       ``meet_start_done``, ``meet_keyon_write``
     - Five pairs of requests that meet in one cycle
     - The outcome of each pair
     - Specification, model
   * - ``reset_rst_run``, ``reset_por_run``, ``reset_first_access``,
       ``test_enable``
     - Each reset in a run, the first accesses after it, ``test_en_i`` high
     - Outputs at once, registers, repairs, sweeps, a run after
     - Specification, model
   * - ``repair_cell_row``, ``repair_cell_column``, ``repair_column``,
       ``repair_word``, ``repair_spare_io``, ``repair_wide_word``,
       ``repair_last_address``
     - Stuck cells, columns, words, spare IOs, a fail in the last slot
     - Results, solutions, repair registers, F, a functional sweep
     - Model, hand-worked solutions
   * - ``unrepairable``, ``unrepairable_early_stop``
     - Faults beyond the spares, preset repairs
     - Repairs kept, FAIL_COUNT, F, capture of the last record
     - Model, hand-worked counts
   * - ``fault_retention``, ``fault_coupling``, ``fault_decoder``
     - Each fault kind under March C-, March SS or retention
     - Detection and repair
     - Model
   * - ``fail_capture_list``
     - The whole fail list of a run whose verify test fails, one record a
       run
     - CAPTURE, FAIL_COUNT, VALID past the end
     - Model
   * - ``status_steps``
     - Back-to-back STATUS reads over runs with repair, verify and neither
     - Every step in order at its first edge, MEM, no step value 7
     - Specification, model
   * - ``fail_count_saturation``
     - 65,534, 65,535, 65,536 and 284,160 failing reads
     - FAIL_COUNT saturates at 65,535, the record at FAIL_INDEX
     - Specification, hand-worked counts, model
   * - ``timeout_largest``, ``pause_largest``
     - TIMEOUT 65,535, PAUSE_CYCLES 65,537, 1,048,577 and 0xFFFFFFFF
     - Each wait at the limit and one past it, F - E to the cycle
     - Specification, model
   * - ``repair_random`` (ten runs)
     - Random fault sets on each memory
     - Verdicts and solutions
     - Solver, model
   * - ``repair_disabled``, ``repair_restore``
     - REPAIR or VERIFY off, repair writes idle, illegal and busy
     - Status, repair registers, faults seen on the functional port
     - Specification, model
   * - ``repair_reset_steps``, ``repair_reset_commit``,
       ``repair_reset_traffic``, ``repair_por``
     - ``rst_ni`` in each step and each cycle around a commit, ``por_ni``
     - Old or new repair and never a mix, functional reads
     - Specification
   * - ``repair_abort_verify``, ``repair_abort_analysis``
     - Aborts in the verify test, and from two edges before to three after
       the end of the analysis
     - VERDICT none and the old repair up to the end, the new one after
     - Specification, model

Running the memory BIST tests
-----------------------------

``make test`` runs the regression of both blocks. It builds the two
testbenches side by side while the unit benches run, starts the entries of
each list as soon as its testbench is built, uses one worker per usable core
(or ``KL_JOBS``), and prints one line per run and
``N passed, M failed`` at the end. The memory BIST runs are named with the
prefix ``mbist_`` and their plusargs, for example
``mbist_repair_random_mem_1_trials_72_seed_4``. To run some of them, give
their names or their test names::

    KL_JOBS=2 python3 scripts/run_tests.py --only mbist_repair_word repair_random
    KL_JOBS=2 python3 scripts/run_tests.py --only unit_mbist_bira

Note that ``registers``, ``illegal_config`` and ``test_enable`` are LBIST
tests as well, so give them with the prefix (``mbist_registers``) or both
blocks will run. ``--build-only`` builds the top-level testbenches, or only
those you name (``top``, ``mtop`` or ``ssn``), and ``--no-build`` reuses the
testbenches of the last build.

You can also run the binary from the repository root::

    build/mbist_tb/obj/Vkl_mbist_tb +test=repair_random +mem=2 +trials=20 +seed=5

``+test`` names the test (``registers`` by default), ``+seed`` seeds the test
process (1 by default), ``+max_cycles`` replaces every watchdog limit that
the test sets, and ``+trace`` prints the ports once a cycle. ``+mem`` and
``+trials`` apply to ``repair_random``. A run prints the test and seed, one
line per step and per error with its cycle, the error counts of the checks
and of each model, and ``TEST PASSED`` or ``TEST FAILED`` with the first
error. A failed test ends with ``$fatal`` and a non-zero exit code. The
regression writes the output of each run to ``build/logs/<name>.log`` and
the build output to ``build/mbist_tb/build.log``, and each unit bench keeps
``build.log`` and ``sim.log`` in its own folder.

The watchdog ends a test after 2,000,000 cycles with
``TEST FAILED: watchdog expired``. ``repair_random`` sets its limit from the
trial count, and ``fault_retention`` and ``fail_capture_list`` set their own.
The regression also stops a run after 1,500 s of wall time. The unit benches
use ``dv/unit/kl_watchdog.svh``, which ends a bench with ``0 passed,
1 failed`` at its own limit and takes ``+max_cycles`` too.

Measured run times
~~~~~~~~~~~~~~~~~~

The testbench was built with the command of ``scripts/run_tests.py`` and
``-j 2`` on 8 cores with a load of about 7 to 9 from other work, which took
86 s. The 62 runs of both lists, started two at a time, all passed in 249 s.
Each ``repair_random`` run on memory 1 took 55 to 76 s, and those on
memories 0 and 2 took 7 to 16 s. Every other test took 0.1 to 10 s, 69 s in
all. The ten ``repair_random`` runs made 1,210 trials, and the solver judged
the 913 whose raw test saw every faulty cell, of which 508 were repairable.
Built with the commands of their scripts, the benches ``unit_mbist_bira``,
``unit_mbist_collar`` and ``unit_mbist_model`` took 36, 177 and 50 s to build
and 3, 39 and 1 s to run, and all three passed.

What the memory BIST tests leave out
------------------------------------

* Only the reference configuration runs at the top level. The controller with
  other memory counts or geometries is not simulated, and the collar runs at
  six geometries of 64, 256 and 2,048 words.
* The model and the live macros share the fault code of
  ``kl_mbist_fault_pkg``, so an error in a fault cannot show as a mismatch
  between them. Only the hand-worked cases of ``unit_mbist_model`` check the
  fault kinds. The faults are the models' own choices, such as a decoder
  alias that reads the AND of both words and a retention time exact to the
  edge.
* The random sets of ``repair_random`` hold stuck and transition faults on
  one memory at a time, and a trial whose program misses a cell is not
  compared with the solver.
* Whether the records of the last four operations before an abort count is
  left open by the specification. The tests abort only where no record is
  in flight, so this is never looked at.
* A functional access in the cycle in which the repair register changes may
  use either value. ``meet_func_repair_write`` accepts either value only in
  the cycles the specification allows, and the collar bench accepts the old
  value, the new value, or the row match of the old repair with the steering
  of the new one.
* Runs with a repair are checked through F and the registers, not access by
  access, so the slot timing of a verify test is seen only through F.
* The analysis step lasts one cycle, so ``status_steps`` sees it only by
  polling STATUS every second cycle in two runs one edge apart. Software that
  polls more slowly will usually miss it.
* PAUSE_CYCLES of 0xFFFFFFFF is watched for 1,100,000 cycles of its pause and
  then aborted. The full pause is not simulated.
* A run with ``test_en_i`` high is not supported and not run, and the scan
  of the flops is left to the SoC.

Memory BIST coverage
--------------------

``make coverage`` reports the memory BIST block beside the LBIST block, from
the data that the regression leaves in ``build/coverage`` for the runs listed
in ``runs_mbist.txt``. It counts the RTL lines and branches of every
``kl_mbist_`` unit and of the shared wrappers, applies the exclusions of
``dv/tests/cases/mbist_coverage_exclusions.list`` (each with its reason),
and requires every cover point of ``dv/tests/cases/mbist_cover_points.list``
to be hit. The cover points sit in ``dv/mbist/tb/kl_mbist_cover.sv``, bound
into ``kl_mbist_top``: each built-in program on each memory, each background,
each memory status, each ERROR bit, early stop, each sub-analyzer order as
the chosen one, each meeting case of the specification and each reset
alone. A few of them read signals inside the RTL, so the file is left out of
the gate-level build.

Memory BIST formal proofs
-------------------------

``make formal`` runs five memory BIST proofs beside the LBIST ones, on a
small package (8 words, 16 columns, and 3-bit pause, timeout and fail-count
fields, with the key-on TIMEOUT and PAUSE_CYCLES set to 5 and 2 there). The
falling-edge input registers are clocked on the rising edge in the proofs,
which only delays the free inputs by one cycle. Every property is also a
concurrent assertion in ``dv/mbist/formal/kl_mbist_formal_sva.sv``, bound
into the RTL of the top-level testbench.

.. list-table::
   :header-rows: 1

   * - Proof
     - Design
     - Properties
   * - ``mbist_bira``
     - ``kl_mbist_bira``
     - A sub-analyzer never holds more than R rows or C columns, a record
       once covered stays covered, and an alive sub-analyzer covers every
       record it has seen in the pass (one free watched record).
   * - ``mbist_march``
     - ``kl_mbist_march``, 2 to 8 words, every program
     - The op bus follows a reference walk of the pass every cycle, one free
       (background, element, word, operation) is applied exactly once and
       before the marker, with free aborts and stops.
   * - ``mbist_collar``
     - ``kl_mbist_collar`` at R2/C2, R1/C1 and R1/C0 with an ideal macro
     - With any legal repair the functional port reads the last write to a
       tracked word, the two sides never reach the macro in one cycle, and
       ``busy_o`` covers every BIST access.
   * - ``mbist_commit``
     - ``kl_mbist_ctrl`` and a collar
     - The repair register holds its old or its new value when the BIST
       reset cuts a staging or a commit in any cycle. The reset is modelled
       as a cut cycle in which a stage enable or commit may be lost and the
       staged data may take any value.
   * - ``mbist_ctrl``
     - ``kl_mbist_ctrl`` with two memories and free analysis timing
     - The four-phase handshake, ``bist_sel`` only between E and F, and the
       abort bound (``mem_req_o`` falls within 5 edges, ``done_o`` rises
       within 5 + TIMEOUT + 1).

The ``mbist_commit`` proof assumes that an analysis comes at least 5 edges
after its pass starts, which the March engine and the collar pipeline give.


.. include:: mutant_proofs.rst
