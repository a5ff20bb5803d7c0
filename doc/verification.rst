Konya-LBIST verification model
==============================

The expected behaviour of the scan datapath is computed by a transaction-level
model, the SystemVerilog package ``kl_model_pkg`` in ``dv/model``. It takes
the PRPG polynomial, the phase shifter taps, the compactor columns, the field
polynomial and the GLFSR feedback from ``kl_tables_pkg``, and it derives
everything else from them. The GLFSR is computed with GF(2^16) arithmetic and
never from the generated state matrix, so an error in that matrix is caught.
A scoreboard module checks the scan ports of a run against the model, and a
Python script recomputes every interval signature with the galois library as
a third, independent opinion.

Reference model
---------------

You describe a run with a ``run_cfg_t`` value. Start from
``run_cfg_default()``, which holds the register reset values, and set the
fields that your test needs.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``chain_len``, ``pattern_count``, ``interval_len``
     - L, P and I
   * - ``reseed_start``, ``reseed_period``, ``seed_count``
     - RS, RP and N
   * - ``seed_source``, ``diag_mode``, ``capture_mode``, ``shift_rate``, ``se_settle``
     - MODE fields
   * - ``seeds``
     - Queue of 64-bit seeds. Entry k is seed k, which is table entry k in
       table mode and the k-th seed sent to the FIFO in deterministic mode
   * - ``mask_sets[16]``
     - 400-bit mask sets, bit c set to block chain c
   * - ``range_first[16]``, ``range_set[16]``, ``mask_ranges``
     - Range descriptors and R

The functions of the package are listed below. Those that take a
configuration take it by ``const ref``.

.. list-table::
   :header-rows: 1

   * - Function
     - Result
   * - ``cfg_is_legal(cfg)``
     - 1 when START would accept the configuration
   * - ``prpg_step(s)``, ``prpg_advance(s, n)``
     - PRPG state after one step or after n steps (matrix powers)
   * - ``phase_shift(s)``
     - 400-bit ``scan_in`` vector of PRPG state s
   * - ``seed_due(cfg, p, k)``
     - 1 when seed k is loaded before the first shift of pattern p
   * - ``run_iter_start(it)``, ``run_iter_next(cfg, it, v)``
     - Expected ``scan_in`` of every shift edge of the run in order, final
       unload included. ``it.pattern`` and ``it.shift`` name the edge, and the
       function returns 0 after the last one
   * - ``load_vector(cfg, p, j)``
     - ``scan_in`` at load edge j of pattern p, p = P being the final unload
   * - ``range_of_pattern(cfg, p)``, ``mask_for_pattern(cfg, p)``
     - Mask range and mask set applied to the response of pattern p
   * - ``compact(m)``
     - 64-bit compactor vector of 400 masked bits
   * - ``gf16_mul(a, b)``, ``glfsr_step(r, v)``
     - Field product and one GLFSR update
   * - ``interval_of(cfg, p)``, ``num_intervals(cfg)``, ``total_shifts(cfg)``
     - Interval of pattern p, interval count and (P + 1) L
   * - ``predict_hold_signatures(cfg, sigs)``
     - Every interval signature of a partition with chains of exactly L
       cells whose capture keeps the loaded values
   * - ``export_patterns(cfg, path)``
     - Writes every load of the run for fault grading (see below)

Mask range 0 starts at pattern 0 whatever its descriptor holds. A descriptor
whose first pattern is not greater than that of the range before it ends the
list, so that range and all later ones are never used.

Note that the model places the bit of load edge j in position j of a chain of
exactly L cells, position 0 being the cell that drives ``scan_out_i``, as a
shift register does. A partition that holds its load therefore unloads each
pattern in load order, and ``predict_hold_signatures`` absorbs the loads of
pattern p in that order.

Pattern file
~~~~~~~~~~~~

``export_patterns`` writes two comment lines that begin with ``#`` and then
one line per pattern, pattern 0 first. A line holds L fields separated by one
space. Field j is the ``scan_in`` vector of load edge j as 100 hex digits,
chain 399 first. After the load, bit c of field j sits in position j of
chain c.

Scoreboard
----------

``kl_scoreboard`` (``dv/tb``) watches the scan ports of the block. Connect it
to ``clk_i``, ``rst_ni``, ``scan_in_o``, ``scan_out_i``, ``scan_en_o``,
``scan_shift_en_o`` and ``scan_mode_o``, and call ``configure(cfg)`` before
every START. A configuration that START must refuse leaves the scoreboard
disarmed, so any shift edge is then an error.

At every shift edge (``scan_shift_en_o`` high in scan mode, outside core
reset) the scoreboard checks the following:

* ``scan_in_o`` equals the model for that pattern and shift;
* ``scan_en_o`` is high;
* the edge lies inside the configured (P + 1) L edges;
* no unmasked unload bit is unknown (four-state simulators only).

A high ``scan_shift_en_o`` outside scan mode is an error as well. The first
five errors are printed with the pattern, shift and failing chains, and every
error is counted. The scoreboard never stops the simulation.

The unload of pattern p is taken from ``scan_out_i`` at the shift edges of
pattern p + 1, or of the final unload for p = P - 1. It is masked with the
set of its range, compacted and absorbed into the GLFSR, which gives the
predicted signature of each interval. A run that ends early (an abort) causes
no error. Its complete intervals keep their signatures, and the others have
none.

.. list-table::
   :header-rows: 1

   * - Call
     - Result
   * - ``configure(cfg)``
     - Arms the scoreboard for the next run and clears its counters
   * - ``error_count()``
     - Errors since ``configure``
   * - ``shifts_seen()``
     - Shift edges since ``configure``, extra ones included
   * - ``intervals_done()``
     - Intervals whose last unload edge has been seen
   * - ``predicted_signature(i)``
     - Signature of interval i computed from the observed unload
   * - ``write_streams(path)``
     - Writes the symbol streams of the complete intervals
   * - ``report()``
     - Prints a one-line summary

Compare ``predicted_signature(i)`` with the golden value that your partition
model implies (``predict_hold_signatures`` for a holding partition) and with
LAST_SIG or the dumped golden table of the block.

Signature check
---------------

``write_streams`` writes one block per complete interval. The block begins
with a line ``interval <i> shifts <n> signature <16 hex digits>`` and holds n
lines ``symbols <u0> <u1> <u2> <u3>``, one per unload edge in order, each
symbol as 4 hex digits. Lines that begin with ``#`` are comments.

``scripts/check_signatures.py`` reads such a file, builds GF(2^16) with
``FieldPoly`` and Phi from ``PhiG0`` to ``PhiG3`` as found in
``rtl/kl_tables_pkg.sv``, and divides each stream by Phi with the earliest
symbol as the highest power. The remainder must equal the predicted
signature. You can also pass the signatures read from the block with
``--observed FILE``, one ``<interval> <hex>`` pair per line, and each of them
must then equal the remainder too::

    python3 scripts/check_signatures.py build/tb/smoke.streams --observed sigs.txt

The script prints one line per check and a final ``N passed, M failed``. It
exits with 1 when any check fails, a line cannot be parsed, an interval has
the wrong number of symbols or an observed interval has no stream.

Model self-test
---------------

Run ``dv/model/run_selftest.sh`` from the repository root. It builds
``kl_model_selftest`` with Verilator in ``build/model``, runs it, checks its
streams with the signature script, and confirms that the script rejects a
wrong signature and an unparsed line. The self-test uses known answers that do
not depend on the design.

.. list-table::
   :header-rows: 1

   * - Group
     - Checks
   * - PRPG
     - Feedback polynomial, the state after 1 and 64 steps from seed 1,
       matrix jump against stepping, period exactly 2^64 - 1
   * - Phase shifter
     - Unit states reach the chains that tap them, three distinct taps,
       linearity
   * - Compactor
     - Weight-3 columns, no two alike, linearity, every odd and every
       two-chain error changes the vector
   * - GF(2^16) and GLFSR
     - Rabin's irreducibility test, products against a slow multiplier,
       single-symbol answers, linearity, signatures against polynomial long
       division, Phi primitive, a one-bit error on any chain changes the
       signature
   * - Schedule
     - Reseed pattern numbers, unreachable mask ranges, interval membership
   * - Load stream
     - Iterator against ``load_vector``, hold signatures against a separate
       rebuild, pattern file read back
   * - Scoreboard
     - Clean run, unload error confined to its interval, load error, early
       end, extra shifts, ``scan_en_o`` low, FIFO seeds with a blocking mask

Coverage
--------

``make test`` builds the top-level testbench and the unit benches with
Verilator line, branch and user coverage, and every run leaves its data file
in ``build/coverage``. ``make coverage`` then merges the files with
``verilator_coverage``, prints line and branch figures per unit and for
``rtl/`` as a whole, and checks the cover points of the test plan. It runs
``make test`` first when no regression has left data. A code point counts as
hit when any instance of its module hit it in any run, so the unit benches
and the top-level tests add up. Verilator gives a line point to each block
of statements and a branch point to each arm of an ``if``, a case item and a
conditional operator. The annotated sources are written to
``build/coverage/annotated`` and the points that no run hit to
``build/coverage/uncovered.txt``.

The target fails in any of these cases:

* the rtl/ line or branch figure is under 90%;
* a cover point of the test plan is not hit, or has no data at all;
* a run of the last regression left no data file, unless it is a known
  failure;
* a unit has no line or branch point, or a module belongs to no unit;
* a line of a data file cannot be parsed;
* an exclusion matches no point.

A regression started with ``--only`` runs part of the tests, and its data
gives no figure. ``python3 scripts/coverage_report.py --partial`` reports on it
anyway while you develop a test.

Figures
~~~~~~~

The figures below come from one full regression (47 runs, all passing) and
``make coverage``. kl_regs includes kl_regs_apb, kl_arbiter, kl_regs_file,
kl_cmd_cdc and kl_tdr. The shared wrappers are kl_sync, kl_rst_sync,
kl_clock_gate, kl_ram_sp and kl_tbl_seq, and the packages hold the table
functions of kl_tables_pkg. All 62 cover points of the test plan and all 12
cover properties of the RTL were hit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Line points hit
     - Branch points hit
     - Points excluded
   * - kl_regs
     - 70 of 70
     - 222 of 226
     - 2
   * - kl_part
     - 23 of 23
     - 22 of 22
     - 1
   * - kl_seq
     - 60 of 60
     - 38 of 38
     - 1
   * - kl_prpg
     - 20 of 20
     - 14 of 14
     - 0
   * - kl_xmask
     - 21 of 21
     - 20 of 20
     - 0
   * - kl_sig
     - 12 of 12
     - 10 of 10
     - 0
   * - kl_diag
     - 6 of 6
     - 22 of 22
     - 0
   * - Shared wrappers
     - 8 of 8
     - 12 of 12
     - 1
   * - Packages
     - 3 of 3
     - none
     - 0
   * - rtl/ as a whole
     - 223 of 223 (100%)
     - 360 of 364 (98.9%)
     - 5

The four branches that no run takes are in the TCK half of kl_regs: a command
or seed request that waits for the acknowledge of the previous one to fall
(two in kl_tdr), a core reset notice that reaches kl_tdr while a seed is
pending, and a TCK reset notice in the finish step of the command channel of
kl_cmd_cdc.

Exclusions
~~~~~~~~~~

``dv/tests/cases/coverage_exclusions.list`` holds the code that no test can
reach. A line names the file, the kind of point (``line``, ``branch`` or
``any``), the source line as it reads without indentation, and the reason,
separated by ``|``. The match is on the text, so an exclusion survives edits
above it. Only unreachable code is excluded, such as the default arm of a
case whose state register only ever holds the named states. Assertions and
cover properties produce no line or branch points.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are covergroups in ``dv/tb/kl_cover.sv``,
which ``kl_tb`` instantiates. The module watches the ports and a few unit
signals and samples each covergroup when its event occurs. The names that
``make coverage`` expects, one per line as covergroup, coverpoint and bin,
are in ``dv/tests/cases/cover_points.list``.

.. list-table::
   :header-rows: 1

   * - Covergroup and coverpoint
     - Bins
     - Sampled at
   * - ``scan_cg.rate``, ``scan_cg.capture``
     - ``full``, ``half``, ``quarter``; ``single``, ``pair``; the cross
       ``rate_x_capture`` of both
     - Every rise of ``cc_req_o``
   * - ``scan_cg.settle``
     - ``s1``, ``s2``, ``s3``, and the cross ``rate_x_settle`` with the rate
     - Every rise of ``cc_req_o``
   * - ``scan_cg.length``
     - ``l1``, ``l8``, ``l512`` (chain length)
     - Every rise of ``cc_req_o``
   * - ``diag_cg.mode``
     - ``compare``, ``dump``
     - The end of every scan run that completes
   * - ``abort_cg.source_phase``
     - ``apb_``, ``tap_`` and ``part_`` with ``entry``, ``scan`` and
       ``exit``, and ``cc_scan``
     - An abort source while BUSY, with STATUS.PHASE at that edge
   * - ``error_cg.error``
     - One bin per row of the error outcome table (see below)
     - The edge at which the error occurs
   * - ``fifo_cg.state``
     - ``empty_seed_due``, ``full_push_waiting``
     - A seed due with the TAP seed FIFO empty, a push waiting with the FIFO
       full
   * - ``switch_cg.boundary``
     - ``interval_end``, ``reseed``, ``last_pattern``
     - A mask range switch whose pattern starts an interval, comes with a
       reseed, or is the last pattern
   * - ``reset_cg.alone``
     - ``core_in_run``, ``core_in_apb``, ``tck_in_scan``, ``tck_in_command``
     - A core reset alone during a run or an APB transfer, a TCK reset alone
       during a TDR scan or within 8 TCK cycles of an access command's
       Update-DR

An abort source is an APB or TAP write of CTRL.ABORT, a ``part_reset_i``
rise inside its abort window, or a capture acknowledge timeout, which can
only occur in the scan phase. The error bins follow the error outcome table
of the specification:

.. list-table::
   :header-rows: 1

   * - Bin
     - Condition
   * - ``illegal_config``
     - START refused for an illegal configuration
   * - ``start_busy``
     - START while busy
   * - ``config_busy``, ``table_busy``
     - Configuration write or table access while busy
   * - ``unmapped``, ``read_only``
     - Unmapped address, write to an RO register
   * - ``quiesce_timeout``, ``cc_timeout``, ``reset_timeout``
     - The three acknowledge timeouts
   * - ``part_reset``, ``part_reset_pair``
     - ``part_reset_i`` during a run, and its rise inside a pulse pair
   * - ``seed_fifo_full``, ``command_in_flight``
     - TAP seed dropped with the FIFO full, access command updated while the
       capture of its own scan showed PENDING
   * - ``seed_fifo_empty``
     - Seed due with the FIFO empty, so the capture window waits
   * - ``tap_in_core_reset``
     - Access command updated while the core reset is asserted

Continuous integration
----------------------

``make ci`` is the test command of the repository, and ``.ci/run`` calls it
on a clean clone. It starts ``make lint``, ``make elab``, ``make formal`` and
``make test`` together, then runs ``make coverage`` on the data that the
regression left and ``make mutants-ci``. Every target runs even when an
earlier one fails, each prints ``ci: <target> passed in <n> s`` or
``FAILED``, and ``make ci`` fails when any of them fails. Every target can
also be run alone.

The regression is built once, with coverage, and the same build runs every
test. ``scripts/run_tests.py`` starts the runs marked ``+long`` in
``regression.list`` first, because the key-on run bounds the regression.
``KL_JOBS`` sets the number of parallel runs and the build jobs, and
``KL_COVERAGE=0`` builds the top-level testbench without coverage.

The top-level build passes ``--unroll-count 400`` to Verilator, so the loop
over the 400 chains in the compactor of ``kl_sig`` is unrolled and its table
lookups fold to constants. Without it the loop runs on every shift and takes
a third of the key-on run. The sample circuit holds its state while a test
uses the ring chains, because nothing reads it then.

One run of ``.ci/run`` on a clean clone, with ``KL_JOBS=2`` and a stand-in
for ``make formal`` that sleeps 300 s and occupies no core, took 29.2
minutes. The machine was
shared with other jobs, at a one-minute load of 10 to 33 (mean 18) on 8
cores, so the times are upper bounds. In that run the regression and the
coverage target failed, because ``abort_phases`` was too short and a
parameterized copy of kl_sync belonged to no unit. Both were fixed after it.
The full regression (47 of 47 passing) and ``make coverage`` then passed,
but ``make ci`` has not been run again.

.. list-table::
   :header-rows: 1

   * - Target
     - Wall time
     - Runs beside
   * - ``lint``
     - 124 s
     - elab, formal, test
   * - ``elab``
     - 3 s
     - lint, formal, test
   * - ``formal`` (stand-in)
     - 300 s
     - lint, elab, test
   * - ``test``
     - 817 s, of which 400 s build and 403 s key-on run
     - lint, elab, formal
   * - ``coverage``
     - 1 s
     - alone
   * - ``mutants-ci``
     - 933 s
     - alone

The key-on run (``measure_keyon``) took 449 s of CPU time before the
unrolling and the idle sample circuit, and 233 s after them on a build
without coverage. With coverage it took 263 s and 335 s in two regressions
on the loaded machine. A second, plain build of the testbench would cost
about 360 s of CPU time, more than coverage adds to the run, so the
regression is built once.
