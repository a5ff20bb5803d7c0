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

Top-level tests
---------------

The top-level testbench ``kl_tb`` (``dv/tb``) runs one test per simulation,
chosen with ``+test=<name>``. Every test sets its own cycle watchdog and ends
with ``TEST PASSED`` or ``TEST FAILED``. ``dv/tests/cases/regression.list``
names the tests that ``make test`` runs, and
``dv/tests/cases/known_failures.list`` names those that fail on the current
design, each with its reason. You can run a few of them without the rest::

    KL_JOBS=2 python3 scripts/run_tests.py --build-only
    KL_JOBS=2 python3 scripts/run_tests.py --no-build --only intervals_64 reset_alone

The tests below cover requests that meet, resets of one domain and the longest
seed streams.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``tap_seed_stream``
     - 1,024 patterns in deterministic mode with one TAP seed each, 64 of them
       queued before START and the rest sent during the run, against the
       model's signatures. It prints the cycles spent waiting for seeds as
       ``MEASURE tap_seed_stream_stall_cycles``.
   * - ``intervals_64``
     - Runs of 64 intervals with corrupted goldens in intervals 0 and 63, and
       in interval 63 alone with a one-pattern last interval. FAIL_MAP,
       FIRST_FAIL and the time at which the fail interrupt rises are checked.
   * - ``end_abort_meet``
     - An APB abort one cycle before, on and one cycle after the edge on which
       the run ends, and a TAP abort swept across that edge one core cycle per
       run. An abort on or after the end edge leaves a passed run.
   * - ``irq_clear_meet``
     - An IRQ_STATUS clear swept from three cycles before to two cycles after
       the rise of ``irq_o`` for DONE, FAIL and ERROR. The bit must stay set
       when the clear comes before or with the event, and a clear after the
       rise of ``irq_o`` must clear it.
   * - ``reset_alone``
     - A core reset during a run with APB and TAP reads. An APB read held
       through the reset must complete on the third to fifth edge after the
       release, and a TAP read updated inside the reset must be dropped. TCK
       resets during a run with APB traffic are each followed by a capture on
       the third to eighth TCK edge after the release, which must show the
       counters from the fifth edge on. A TCK reset just after the Update-DR
       of a write must leave the write either done and counted or not done.
   * - ``quiesce_ack_stuck``
     - ``quiesce_ack_i`` held high at START. The run must end with
       QUIESCE_TIMEOUT and the ERROR interrupt within QUIESCE_TIMEOUT + 32
       cycles, without raising ``quiesce_req_o`` or a reset request. A clean
       run and an acknowledge that falls before the timeout follow.
   * - ``seed_overrun_start``
     - A seed pushed into a full FIFO with its Update-DR at each TCK edge from
       8 before to 12 after START. Every dropped seed must show DROPPED and
       OVERRUN in the first seed capture without PENDING, and OVERRUN must be
       clear in the capture after that.

The four-state harness (``dv/xtb``) also runs with all 400 chains masked and
driving X, 0 or 1. The dumped signatures must be known, zero and equal for
the three values, and a compare run with zero goldens must pass.
