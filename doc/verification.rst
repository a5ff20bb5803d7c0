Konya-LBIST verification model
==============================

The block is verified in the top-level testbench ``kl_tb`` (``dv/tb``), which
drives ``kl_top`` through four bus-functional models in ``dv/bfm``: an APB4
master (``kl_apb_bfm``), a TAP controller for the test data registers
(``kl_tap_bfm``), a clock controller (``kl_cc_bfm``) and a partition
handshake model (``kl_part_bfm``). The scan ports are connected either to
ring-buffer chain models (``kl_ring_chains``) or to a sample circuit with
real logic (``kl_sample_circuit``).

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
   * - ``sample_next_state(s)``
     - State of the sample circuit after one capture
   * - ``sample_response(s, capture)``
     - Response to load s, one capture for ``CaptureStuck`` and two (launch,
       then capture) for ``CaptureLoc``
   * - ``sample_put_position(s, j, v)``
     - Writes the 400-bit vector v into position j of every chain

Mask range 0 starts at pattern 0 whatever its descriptor holds. A descriptor
whose first pattern is not greater than that of the range before it ends the
list, so that range and all later ones are never used.

Note that the model places the bit of load edge j in position j of a chain of
exactly L cells, position 0 being the cell that drives ``scan_out_i``, as a
shift register does. A partition that holds its load therefore unloads each
pattern in load order, and ``predict_hold_signatures`` absorbs the loads of
pattern p in that order.

Sample circuit
~~~~~~~~~~~~~~

The sample circuit is modelled at word level in ``kl_model_pkg``, with no
code shared with the circuit in ``dv/tb``. A state is a ``sample_state_t``, in which
``s[c][j]`` is position j of chain c (flop 8 c + j of the circuit). Every cell
takes rule 30 of its neighbours in flop order around the ring of 3,200 flops,
except the cells below, which hold words with bit 0 in the lower chain.

.. list-table::
   :header-rows: 1

   * - Chains
     - Next value
   * - 8 k + 4 and 8 k + 5, lane k = 0 to 15
     - Product of the bytes in chains 8 k and 8 k + 1
   * - 8 k + 6 and 8 k + 7
     - Sum modulo 2^16 of the product word (8 k + 4) and the addend word
       (8 k + 2)
   * - 136, positions 0 and 1
     - 1 when word 128 equals word 130, and when word 132 equals word 134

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

Response check
--------------

``kl_response_check`` (``dv/tb``) compares every unload of a sample-circuit
run with the model, so a capture on the wrong edge or a wrong number of
capture pulses fails the test even though the signatures are built from the
observed unload. It watches ``scan_out_i``, ``scan_shift_en_i``,
``scan_mode_i`` and the core reset. The testbench arms it in
``prepare_models`` with ``configure(cfg, use_sample)``, and it stays idle for
runs on the ring chains.

The load of each pattern is taken from the model's ``run_iter_next``, not
from ``scan_in_o``, with the bit of load edge j in position j. After the last
load edge the expected response is ``sample_response(load, capture_mode)``.
At unload edge j, bit c of ``scan_out_i`` must equal position j of chain c.
Masked chains are checked too, because masking acts inside the block. The
sample circuit has chains of 8 flops, so an armed run with another chain
length is an error.

The check runs in every test that selects the sample circuit:
``stuck_at_full``, ``stuck_at_half``, ``stuck_at_quarter``, ``loc_sample``,
``sample_masked`` and ``topoff``.

Each chain that differs in a pattern is one error, and the first eight are
printed with the pattern, the chain and both values, position 7 first::

    kl_response_check: ERROR at 1252972: pattern 0 chain 0: expected 01001110, seen 01110010 (positions 7 to 0)

The errors of every run in the test are added to the test's total, and the
first one gives the ``TEST FAILED: response:`` reason. When scan mode falls
the checker prints how many responses it compared. ``do_sample_run`` requires
that count to equal P.

.. list-table::
   :header-rows: 1

   * - Call
     - Result
   * - ``configure(cfg, enable)``
     - Arms the check for the next run when enable is 1
   * - ``error_count()``
     - Errors since the start of the test
   * - ``responses_checked()``
     - Responses compared in the current or last run

Capture count faults
~~~~~~~~~~~~~~~~~~~~

``dv/unit/bfm_faults/run.sh`` shows that the response check catches a wrong
capture count. It copies ``kl_cc_bfm`` into ``build/bfm_faults`` and plants a
deliberate test bug in the copy only. With ``+cc_swap_capture`` the copy
answers a pulse-pair request with one capture pulse and a single-capture
request with a pair of two, each with the acknowledge timing of the type it
pretends to serve, so the window checks of the model stay quiet. The script
builds the testbench from the copy and runs the following.

.. list-table::
   :header-rows: 1

   * - Run
     - Must end with
   * - ``loc_sample``
     - TEST PASSED with 256 of 256 responses compared
   * - ``loc_sample +cc_swap_capture``
     - TEST FAILED with the response check as the reason
   * - ``stuck_at_full +cc_swap_capture``
     - TEST FAILED with the response check as the reason

``scripts/run_tests.py`` runs the script as the entry ``unit_bfm_faults``,
which reads its ``N passed, M failed`` line. The script builds a second
testbench and takes several minutes.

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

The table below lists every test of the regression. The later entries cover
requests that meet, resets of one domain and the longest seed streams.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``smoke``
     - One table-seed run (L 8, P 16, I 4, three seeds) with the goldens read
       back, checked against the model and the scoreboard. Its symbol streams
       are kept for the signature script.
   * - ``stuck_at_full``, ``stuck_at_half``, ``stuck_at_quarter``
     - 256 single-capture patterns of 8 shifts in 16 intervals on the sample
       circuit at full, half and quarter rate. A dump over a golden table
       filled with junk is compared with the scoreboard, then a compare run
       uses the dumped table.
   * - ``loc_sample``
     - The same sample-circuit runs with pulse pairs at full rate.
   * - ``sample_masked``
     - 96 pulse-pair patterns on the sample circuit at half rate with three
       seeds, under three mask ranges that block a quarter of the chains,
       then every chain, then half of them.
   * - ``chain_len_1``, ``chain_len_512``
     - Chains of 1 and 512 cells, at full rate with single captures and at
       quarter rate with pulse pairs and the longest settle.
   * - ``random_configs``
     - Random legal configurations within a shift budget, with random
       latencies in the clock controller, partition and APB models. The
       regression runs it twice (``+seed=1``, and ``+seed=7 +configs=10``).
   * - ``slow_ack``
     - A capture acknowledge that falls 2 and 3 cycles after the request and
       rises late, for pulse pairs and single pulses at L = 1.
   * - ``cc_hang``
     - A capture acknowledge that never rises, which must end in a capture
       timeout, followed by a clean run.
   * - ``cc_stuck_ack``
     - A capture acknowledge that never falls, which must end in a capture
       timeout, followed by a clean run once the model lets go.
   * - ``core_reset``
     - A core reset in the middle of a scan run and a read started in the
       cycle of the release. The registers must hold their reset values and
       the tables must survive.
   * - ``illegal_config``
     - START of a refused configuration changes only CFG_ERR and the error
       interrupt, and keeps the results of the previous run. A legal START
       clears CFG_ERR.
   * - ``seed_schedule``
     - RS 0 with 33 seeds is refused, a seed for every pattern after the
       first, a reseed on the last pattern of an interval and seeds due past
       P.
   * - ``measure_pattern_cost``
     - Distance between the first shift edges of two patterns, at L = 1 and 8
       for every rate and capture type and with a new table seed before every
       pattern, against the limit of (L + 4) K cycles. The distances are
       printed as ``MEASURE`` lines.
   * - ``measure_keyon``
     - The key-on run (32,768 patterns of 250 shifts at half rate in 512
       intervals), timed from START to done against a limit of 8,400,000
       shift slots.
   * - ``registers``
     - Unmapped addresses, read-only registers, reserved bits and byte
       strobes, CTRL while idle, locking while busy, and the interrupt and
       result registers that stay accessible.
   * - ``mask_ranges``
     - One pattern per mask range with a reseed before every pattern. Errors
       on masked chains must not reach the signature, and a descriptor that
       does not increase ends the list.
   * - ``all_masked``
     - Every chain masked with errors injected. Every signature must be 0.
   * - ``miscompare``
     - One, two and an odd number of chain errors in intervals 2, 5 and 7
       with only the fail interrupt enabled. A clean run then clears the
       diagnosis.
   * - ``linearity``
     - Random error vectors on distinct unload edges. Each dumped signature
       must equal the clean signature plus the signature of its errors alone.
   * - ``dump_compare``
     - A dump over a junk golden table, then a compare run against the dump.
   * - ``abort_apb``
     - APB aborts in entry (quiesce acknowledge outstanding), in shift, in
       capture (slow acknowledge) and in exit (partition reset acknowledge
       outstanding), then a clean run.
   * - ``abort_part_pair``
     - ``part_reset_i`` during a pulse pair, during shift and in the same
       cycle as an APB abort. An APB abort alone records only its own
       source.
   * - ``part_reset_answer``
     - A partition that asserts ``part_reset_i`` before it acknowledges the
       reset request and holds it past the release. The run must end as
       passed.
   * - ``quiesce_timeout``
     - A quiesce acknowledge 20 cycles after the request was dropped, an
       immediate restart in which the late acknowledge must not count, and
       an acknowledge held high from before START for two timeouts, then a
       clean run.
   * - ``tables_after_quiesce_timeout``
     - Tables rewritten while idle after a quiesce timeout, then a run.
   * - ``reset_timeout``
     - A partition reset acknowledge that never comes. The run must end with
       DONE and RESET_TIMEOUT and release the partition, and a clean run
       follows.
   * - ``restart_after_abort``
     - Three APB aborts in the scan, each followed at once by a START whose
       run must pass.
   * - ``tap_access``
     - Reads, writes and errors through the access TDR, a START through the
       TAP, a TCK reset in mid-run, a command dropped in core reset, PENDING
       on a capture right after Update-DR, and TAP reads while APB table
       writes hold the arbiter.
   * - ``tap_abort_same_cycle``
     - An APB abort swept from 0 to 120 cycles after the arrival of a TAP
       abort. Both sources must be recorded.
   * - ``tap_deterministic``
     - Deterministic seeds all preloaded, and half preloaded with the rest
       sent during the run. The 65th seed overflows the FIFO, and after an
       abort with seeds queued the next run starts from fresh seeds.
   * - ``tap_seed_schedule``
     - P 32, RS 1, RP 1 and N 33, so the last seed is never due, and
       preloaded top-off seeds that keep the pattern cost.
   * - ``tap_reset_seed``
     - One TCK reset per seed at a different step of its transfer, the seed
       being sent again when the counter shows it was lost.
   * - ``start_collision``
     - An APB START swept across the arrival of a TAP START. Exactly one must
       start the run, and a losing TAP START must give an error result.
   * - ``test_enable``
     - Every clock gate opened with ``test_en_i`` while idle and its edges
       counted, then both resets and a run with the gates closed.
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
   * - ``abort_phases``
     - TAP aborts while the quiesce acknowledge is outstanding, in the middle
       of the scan and while the partition reset acknowledge is outstanding,
       and ``part_reset_i`` while the quiesce acknowledge is outstanding and
       while the exit waits for a stale reset acknowledge to fall.
   * - ``reset_traffic``
     - A core reset while an APB table read waits for its data and a TCK reset
       while an access command crosses to the core. Both ports must work
       afterwards.
   * - ``table_write_reset``
     - A core reset asserted 0.3 to 2 ns before the edge that ends a table
       write: an APB write into each of the three windows, a TAP seed written
       into the FIFO while idle and during a deterministic run, and a dump
       write of the golden table. ``ce_in``, ``we_in`` and ``addr_in`` of the
       macro must hold still between the two edges of the write cycle. After
       the reset the written word must hold its old or its new value, and
       every other word of the three macros must keep its own.
   * - ``table_write_reset_bus``
     - The APB writes of ``table_write_reset`` with the reset 0.3 to 2 ns
       before the write edge, close to either side of the falling edge among
       them, while the APB master is reset with the block. The master drops
       PSEL, PENABLE, PADDR, PWDATA and PSTRB 0 or 100 ps after the fall of
       ``rst_ni`` and PWRITE 150 ps after them (the ``drop_at_reset`` option
       of ``kl_apb_bfm``). TAP access commands that write each table follow,
       and each must be reported as dropped. The macro pins and the table
       contents are checked as in ``table_write_reset``.
   * - ``reset_glitch``
     - A 1 ns low pulse of ``rst_ni`` between two rising edges during a
       scan shift, then a 20 ns pulse while ``clk_i`` is stopped (the
       ``clk_stop`` control of the testbench). The reset outputs, ``pready_o``
       and ``pslverr_o`` must fall at once and stay low up to the fourth
       rising edge after the rise of ``rst_ni``. The registers must then read
       their reset values, the run must not continue, and a new run must pass
       against the model.
   * - ``reset_reseed_edge``
     - A run with L = 4 and a table seed for every pattern. The edges that
       load a seed are found in an uncut run, and ``rst_ni`` then falls 400 ps
       before each of 20 consecutive edges around one of them, in a new run
       each time. ``scan_in_o`` must be 0 from the first rising edge after the
       fall until the next START.
   * - ``reset_release``
     - Core resets released at six phases of ``clk_i``, half of them during a
       run, with an ID read started at the release. ``pready_o`` must stay low
       up to the fourth rising edge after the rise of ``rst_ni``, and the read
       must then complete with the right data.

Unit benches
------------

Every unit has its own testbench in ``dv/unit/<unit>``, built and run by the
``run.sh`` beside it. ``scripts/run_tests.py`` runs each of these scripts,
the model self-test and the four-state X test as the entry
``unit_<directory>`` (for example ``unit_regs`` or ``unit_xtb``) while the
top-level testbenches build. A script must exit with 0 and end with a
``N passed, M failed`` line in which N is greater than 0 and M is 0.

.. list-table::
   :header-rows: 1

   * - Entry
     - Unit and simulators
   * - ``unit_diag``
     - ``kl_diag`` in Verilator and Icarus
   * - ``unit_part``
     - ``kl_part``
   * - ``unit_prpg``
     - ``kl_prpg`` in Verilator
   * - ``unit_regs``
     - ``kl_regs``
   * - ``unit_seq``
     - ``kl_seq``
   * - ``unit_sig``
     - ``kl_sig``, its signatures then recomputed with galois
   * - ``unit_xmask``
     - ``kl_xmask`` in Verilator and Icarus
   * - ``unit_bfm_faults``
     - Capture count faults in a copy of ``kl_cc_bfm`` (see above)

Four-state X test
-----------------

``dv/xtb/run.sh`` builds the four-state harness ``kl_xtb`` (``dv/xtb``) in
Icarus and runs its reset and masking checks, one ``xtb: PASS`` or
``xtb: FAIL`` line per check. A run that ends without its summary line counts
as a failure. Icarus cannot read ``kl_regs_file``, ``kl_cmd_cdc``,
``kl_tdr`` and ``kl_sig``, so ``dv/xtb/build.sh`` translates these four
modules with Yosys first. Note that the translation is more pessimistic about
X than the RTL.

The harness checks that the outputs are known after a reset from X, and that
chains driving X under a mask give known signatures equal to those of chains
driving 0 or 1. It also runs with all 400 chains masked and driving X, 0 or 1.
The dumped signatures must be known, zero and equal for the three values, and
a compare run with zero goldens must pass.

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

Formal proofs
-------------

The proofs check the properties that simulation misses most easily: order
and loss in the TAP seed FIFO, replay across the TCK crossing, the capture
handshake, the abort bound, masking and the pattern spacing. Each one is a
SymbiYosys job in ``formal/`` with a harness module that drives the unit from
free inputs, constrained only by the protocol of the units around it. Run
them with::

    make formal

The target runs the six jobs four at a time and prints one line per proof
with its result (PASS, FAIL or UNKNOWN), its depth and its time. It fails
unless every proof passes. A proof that times out after 600 s counts as
UNKNOWN and fails the target. Logs and traces are kept in ``build/formal``.

Small sizes
~~~~~~~~~~~

The datapath units take their sizes from ``kl_pkg``. The script writes a copy
of ``rtl/kl_pkg.sv`` into ``build/formal`` with the values below and stops if
any of them is no longer defined there, so the product package is never
changed. The PRPG, compactor and GLFSR keep their full widths, because their
tables are generated for 64 bits.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Product
     - Proofs
   * - ``NumChains``
     - 400
     - 72
   * - ``LenWidth``, ``PatWidth``, ``IntvWidth``
     - 10, 21, 6
     - 3, 4, 2
   * - ``TimeoutWidth``, ``HoldoffWidth``, ``TapCountWidth``
     - 16, 8, 16
     - 5, 3, 4
   * - ``TableSeeds``, ``FifoSeeds``, ``FifoLevelWidth``
     - 64, 64, 7
     - 4, 4, 3
   * - ``SeedRamWords``, ``FifoBaseWord``
     - 128, 64
     - 8, 4
   * - ``MaskSets``, ``MaskRanges``
     - 16, 16
     - 2, 2
   * - ``MaskRamWords``, ``MaskRamDataWidth``, ``MaskDescWord``
     - 64, 256, 32
     - 8, 64, 4

The mask word stays wider than one 32-bit lane and narrower than the chain
count, so ``kl_xmask`` keeps two descriptors per word and splits a mask set
over two words as in the product.

The proofs replace ``kl_ram_sp`` with ``formal/kl_ram_sp.sv``, a single-port
RAM of any size whose output is free after a write and whose contents are 0
at power-up. All jobs except the crossing run on one clock. Yosys turns every
``kl_clock_gate`` into a clock enable (``formalff -declockgate``), so the
gated registers keep their behaviour. The crossing job runs ``clk_i`` and
``tck_i`` as two clocks of free phase (``multiclock on``) with both resets
free, each asserted at once and released through ``kl_rst_sync``. In
``kl_top`` the core half takes its reset on an edge of ``clk_i``, which is
one of the times a free assertion can take. Between two
rising edges of ``tck_i`` there are at least two rising edges of ``clk_i``.
The product has 8.5, and with fully free clocks the solver stalls ``clk_i``
for several TCK cycles, which the block never sees (FR-3 in the design
review). Every harness starts in reset and holds a free legal configuration
for the whole proof. Once
``test_en_i`` reaches the units, each harness ties it to 0 in the unit's port
list.

Proofs
~~~~~~

.. list-table::
   :header-rows: 1

   * - Job
     - Units
     - Properties
     - Engine and depth
   * - ``fifo``
     - ``kl_prpg``
     - A seed of free choice, accepted into the FIFO, is the seed that the
       PRPG loads once every seed accepted before it has been loaded. No
       reseed happens with nothing accepted. A seed is dropped only when the
       FIFO held 4 seeds. Pushes, table accesses, reseeds, starts, aborts,
       run ends and resets are free within their protocols.
     - smtbmc (yices), bounded, 18 cycles
   * - ``cdc``
     - ``kl_cmd_cdc``, ``kl_tdr``
     - The core starts a command or pushes a seed only when the TCK side has
       sent a new one since the last take and since the last core reset. The
       TCK side takes an answer only after the core took the command or seed.
       The bundled data stays stable while the TCK request is up and while the
       core works on it.
     - smtbmc (yices), bounded, 58 steps of either clock
   * - ``capture``
     - ``kl_seq``
     - ``cc_req_o`` rises only on an edge that sampled ``cc_ack_i`` low, is
       held until the acknowledge or the timeout flag, falls on the
       acknowledge, lasts at most CC_TIMEOUT cycles, keeps ``cc_loc_o``
       stable, and never meets a shift or ``scan_en_o``. The clock controller,
       aborts and readies are free.
     - abc pdr, unbounded
   * - ``abort``
     - ``kl_part``, ``kl_seq``
     - BUSY falls within CC_TIMEOUT + max(QUIESCE_TIMEOUT, RESET_TIMEOUT) + 16
       cycles of the accepted abort. No shift edge comes later than 2 cycles
       after it and ``scan_en_o`` does not rise again. ``part_rst_req_o``
       rises only after ``scan_mode_o`` has risen and fallen, isolation is
       released with the quiesce and reset requests, and the quiesce request
       falls only after its acknowledge or timeout. The harness accepts aborts
       as ``kl_regs_file`` does. Partition, clock controller and readies are
       free.
     - abc pdr, unbounded, all properties decided
   * - ``mask``
     - ``kl_seq``, ``kl_xmask``, ``kl_sig``
     - With every mask set blocking one chain of free choice, and only that
       chain driven, the signature stays 0. Table writes are free except for
       the blocking bit. Because the compactor and GLFSR are linear, the
       blocked chain therefore has no effect on any signature.
     - abc pdr, unbounded
   * - ``spacing``
     - ``kl_seq``
     - With S = 1, no abort, ready seeds and a clock controller that answers
       in the cycle after the request (one cycle later for a pulse pair),
       the first shift edges of two patterns are at most (L + 4) K cycles
       apart.
     - abc pdr, unbounded

What the proofs leave out:

* The sizes above. Counters wider than these, 64 seeds and 400 chains are
  covered by simulation only.
* ``fifo`` and ``cdc`` are bounded. The FIFO depth fills and overflows the
  four-seed FIFO but does not cover several runs back to back. The crossing
  depth covers the first command and the first seed that the core takes
  after two core resets, but not a second one (see Results).
* ``cdc`` counts the commands and seeds sent and taken since the last core
  reset. A command or seed that a TCK reset withdraws before the core sees
  it stays counted as sent until the next core reset, so one replay after it
  would not be found.
* ``fifo`` compares one bit of every byte of the seed, each at a different
  position, because the seed path moves whole bytes and never looks at
  their value.
* ``spacing`` checks the distance when the next pattern starts. It does not
  prove that the next pattern starts at all, and it does not cover windows
  that wait for a deterministic seed or a slower clock controller.
* ``mask`` does not check that the right mask set is chosen for each range.
* ``cdc`` takes the TCK load and answer events from inside ``kl_tdr``
  (``cmd_load``, ``seed_load``, ``cmd_answer``, ``seed_answer``), so a
  rename there needs the same change in the harness.

Results
~~~~~~~

The run below used 4 workers (``python3 scripts/run_formal.py``, the script
of ``make formal``) on a machine with a load of about 12 on 8 cores and took
155 s. Every proof passed.

.. list-table::
   :header-rows: 1

   * - Job
     - Result
     - Time
   * - ``capture``
     - PASS
     - 11 s
   * - ``spacing``
     - PASS
     - 65 s
   * - ``mask``
     - PASS
     - 97 s
   * - ``fifo``
     - PASS, 18 cycles
     - 50 s
   * - ``abort``
     - PASS, all seven properties
     - 99 s
   * - ``cdc``
     - PASS, 58 steps
     - 155 s

``abort`` failed before FR-1 was fixed, because the exit waited up to
RESET_TIMEOUT cycles for a stale ``part_rst_ack_i`` to fall and then up to
RESET_TIMEOUT cycles more for the new acknowledge. ``cdc`` failed
``SeedNoReplay_A`` before FR-2 was fixed, on two core resets close together.
With fully free clocks and one-bit marks, ``cdc`` at a depth of 56 failed
``CmdNoReplay_A`` at step 39 on a trace that the block cannot see (FR-3).
Both changes to the harness were needed. With the clock ratio alone, an
``abc pdr`` run of the harness failed at step 128 on a TCK reset that meets
an Update-DR, which the one-bit marks counted as a command sent. The rows are
in the design review.

Every harness now ties ``test_en_i`` low. With it left open, as when the
test enable first reached the units, ``mask`` fails ``MaskedChainSilent_A``
in 4 s, because a free test enable opens the clock gates at will. ``mask``
passed in 100 s before the test enable was added, and it passes again now
that the job flattens the design first.

Note that the ``cdc`` bound is tight. With the clock ratio, the first
command and the first seed reach the core at step 52, and the first ones
after two core resets also at step 52. A depth of 58 is the largest that
finishes in about two minutes, so the proof checks the first take after two
core resets and no second one. Two commands and two seeds after two core
resets were not reached by step 74 of a reachability run, which had taken
6 minutes by then. These steps were found with cover statements and a
reachability assertion on copies of the harness, which are not part of the
job. An unbounded ``abc pdr`` run of the final harness was stopped
undecided after about 2 minutes.

A planted fault was applied to a copy of the RTL for each passing job, and
the job found it: a capture timer loaded with CC_TIMEOUT + 1 and a request
raised without the acknowledge check (``capture``), one more settle cycle
(``spacing``), ``masked_o`` without the mask (``mask``), and a FIFO read one
slot after the head (``fifo``).

Concurrent copies
~~~~~~~~~~~~~~~~~

``dv/formal/kl_formal_sva.sv`` holds the same properties as concurrent
assertions and binds them into ``kl_seq``, ``kl_prpg``, ``kl_xmask``,
``kl_regs`` and ``kl_top``. ``dv/tb.f`` includes it, so every top-level test
runs them. They differ from the harnesses where simulation has no free
choice:

* The FIFO check tracks the oldest accepted seed, then the next one.
* The spacing check is armed only for patterns whose window did not wait
  for a seed and whose clock controller answered as in the proof.
* The masking check looks at the compactor input: no valid unload carries a
  1 on a chain that the active mask blocks.

The 34 top-level tests of the regression list other than ``measure_keyon`` were
run with the copies bound, and none of them fired. A copy of the file with a
planted fault in ``RequestQuiet_A`` fired in the ``smoke`` test.

Gate-level runs
---------------

``make gls`` runs the flat netlist of ``kl_top`` from ``make synth``
(``build/syn/kl_top_flat/results/asap7/kl_top/base/1_2_yosys.v``) in two
simulators. It runs ``make synth`` first when the netlist is missing or when a
file in ``rtl/`` or ``syn/config.mk`` is newer than the netlist. The target is
not part of ``make ci``, because it takes about 9 minutes without a netlist
and 3 to 5 minutes on a new netlist, with two build jobs on a shared machine.
A rerun on the same netlist reuses the Verilator build and takes seconds. You
can limit the cores of the synthesis with ``NUM_CORES=2 make gls`` and those
of the Verilator build with ``KL_JOBS`` (2 by default).

Smoke test on the netlist
~~~~~~~~~~~~~~~~~~~~~~~~~

The top-level testbench is built with Verilator on the netlist instead of
``rtl/``, and runs the ``smoke`` test from a random initial state
(``--x-initial unique`` and ``+verilator+rand+reset+2``). Only the packages of
``rtl/kl_rtl.f`` are compiled with it, because the testbench imports them. The
testbench reaches the block through its ports only, so it builds on the
netlist unchanged, with its own fakeram7 models from ``dv/models.f``.

The combinational cells come from the PDK models in
``$FLOW_HOME/platforms/asap7/verilog/stdcell``. The flops and the clock gate
come from ``dv/gls/kl_gls_cells.v`` instead, because Verilator evaluates the
sequential UDP tables of the PDK models so that a flop can take the value that
the flop before it gets on the same edge. This happens in a chain of
DFFASRHQNx1 and between a flop behind an ICGx1 and a flop on ``clk_i``, and
``smoke`` fails with the PDK flops. The script stops when the netlist contains
a sequential cell that ``kl_gls_cells.v`` does not model.

Reset from X
~~~~~~~~~~~~

The harness ``kl_gls_xtb`` in ``dv/gls`` runs the netlist in Icarus with every
PDK model, the sequential ones included, and the fakeram7 models. Nothing has
an initial value, so every flop starts at X. The harness holds all inputs
idle, runs both clocks, leaves both resets at X for 4 core cycles, asserts
them for 40 core cycles and then releases them together. It connects
``kl_top`` with ``.*``, so a new input port of the netlist stops the build
until the harness has a signal of that name (``test_en_i`` is tied low
already).

Each output is printed at every point below, and a check fails on X, Z or a
value other than the expected one. The control outputs are ``pready_o``,
``pslverr_o``, ``scan_en_o``, ``scan_shift_en_o``, ``scan_mode_o``,
``cc_req_o``, ``cc_loc_o``, ``quiesce_req_o``, ``iso_en_o``,
``part_rst_req_o``, ``irq_o``, ``bist_done_o`` and ``bist_fail_o``.

.. list-table::
   :header-rows: 1

   * - Point
     - Outputs
     - Expected
   * - Reset asserted, 0.5 ns later and before a clock edge
     - Control outputs
     - 0, ``pslverr_o`` known
   * - Reset held for 40 core cycles
     - Control outputs, ``scan_in_o``, ``prdata_o``
     - 0, ``pslverr_o`` known
   * - 8 TCK cycles after the release
     - Control outputs, ``scan_in_o``, ``prdata_o``
     - 0
   * - APB reads of ID and STATUS
     - Read data, ``pslverr_o``
     - 0x4B4C0102 and 0, no error
   * - After the reads
     - ``prdata_o``, control outputs
     - 0

``tdo_o`` is printed but not checked, because it shows bit 0 of a TDR shift
register, which is not reset. The harness also prints how many control
outputs are unknown before the reset (11 of 13 in the run below), which shows
that the run starts from X. It ends with ``gls_xtb: N passed, M failed``,
and a run without that line fails.

Results
~~~~~~~

``make gls`` fails when a step cannot run: a missing tool or cell model, a
synthesis that leaves no netlist, a build error, a time-out (1,500 s for
``smoke``, 300 s for the harness) or a run that ends without its summary.

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Time
   * - ``make synth``, hierarchical and flat
     - Flat netlist of the release, 11,443 cells and 3 macros
     - 464 s
   * - ``smoke`` on the netlist, Verilator
     - TEST PASSED, run ended after 200 cycles
     - 836 s to build on a loaded machine, under 1 s to run
   * - Reset from X, Icarus
     - 59 passed, 0 failed
     - 7 s

Note that these runs leave some things unchecked. Both simulators run at zero
delay and ignore the specify blocks, and no SDF is annotated, so timing is
checked by the static timing of ``make synth`` only. The netlist carries none
of the RTL assertions, so only the checks of the testbench, the scoreboard and
the BFMs apply. Only ``smoke`` runs on the netlist, and the signature script
is not run on its streams. In Verilator the flops and the clock gate are the
models of ``dv/gls``, not those of the PDK. The gate-level build defines
``KL_GATE_LEVEL``, which leaves out the clock-gate probe, the cover points and
the concurrent copies of the proofs, because they look inside the RTL. The
BFMs report errors only after the first reset, because the netlist starts
from a random state and its outputs mean nothing before that.

Continuous integration
----------------------

``make ci`` is the test command of the repository, and ``.ci/run`` calls it
on a clean clone. It starts ``make lint``, ``make elab``, ``make formal``,
``make mutants-ci`` and ``make test`` together, and then runs
``make coverage`` on the data that the regression left. Every target runs
even when an earlier one fails, each prints ``ci: <target> passed in <n> s``
or ``FAILED``, and ``make ci`` fails when any of them fails. Every target can
also be run alone.

The five targets share the cores through ``scripts/job_slots.py``, which
keeps one lock file per usable core in ``build/slots``. The usable cores are
those the process may run on (``os.sched_getaffinity``), so a run under
``taskset -c 0,1`` gets two slots. Every Verilator build, test run, unit
bench, proof and mutant row holds a slot while it runs, and a build or a
proof with several tasks takes more when they are free. A job that waits for
a slot has not started its wall-clock limit, so a small machine makes CI
longer but does not make a test or a proof time out. The LBIST testbench
build, the key-on run, the capture count faults and the mutant proofs ask
for a slot more often than the rest, because each of them bounds its
target. ``KL_JOBS`` caps the workers of one target, and the slots are shared
whatever it is set to.

The regression is built once, with coverage, and the same build runs every
test. ``scripts/run_tests.py`` starts the unit benches at once and the tests
of each top-level testbench as soon as that testbench is built, the runs
marked ``+long`` in ``regression.list`` first, because the key-on run bounds
the regression. ``KL_COVERAGE=0`` builds the top-level testbenches without
coverage. A streaming-scan testbench joins the regression when
``dv/ssn/tb.f`` and ``dv/tests/cases/ssn_regression.list`` exist. It is
built from ``rtl/kl_ssn_rtl.f``, ``rtl/kl_rtl.f``, ``dv/models.f`` and
``dv/ssn/tb.f`` into ``build/ssn_tb/obj``, its runs are named with the prefix
``ssn_``, and their coverage data is listed in
``build/coverage/runs_ssn.txt``.

Verilator places every test of ``kl_tb`` in one coroutine of about 120,000
lines, which took GCC about thirteen minutes of CPU time to optimize and 50 s
without optimization. The builds therefore go through
``scripts/verilator_build.py``, which compiles any coroutine of more than
20,000 lines without optimization and every other file as Verilator does.
Built by hand with the options of ``scripts/run_tests.py``, the LBIST
testbench with coverage took 269 s of CPU time this way instead of 992 s,
and its key-on run took 360 s of CPU time against 369 s on the fully
optimized build. The capture count faults use the same script for their
second testbench.

``make mutants-ci`` applies each row of ``dv/mutants.tsv`` whose unit is
listed in ``dv/tests/cases/mutant_units.list`` to a copy of ``rtl/``, ``dv/``
and ``scripts/`` in ``build/mutants/<row>``, and runs the row's test there
without coverage. A row whose test is a unit bench rebuilds that bench
alone. A row whose test is a top-level test rebuilds its whole testbench, so
the unmutated testbench is built once before those rows start
(``build/mutants/seed_<bench>``), and they fail when it does not build. The
builds go through ccache, with the cache in ``build/ccache``, and the
top-level testbenches of the mutant runs are built with one C++ file per
generated file (``--output-groups 0``), so a mutant build compiles only the
files that its line changes. The rows of the unit benches are taken in turns
across the units, so the first build of a bench fills the cache before the
next row of that bench starts. The equivalence proofs of
``dv/tests/cases/mutant_equivalences.list`` start first, and each waits until
all of its tasks have a slot, because its time limit covers the whole proof.

Each block draws its rows once with ``shuf``, half of them on lines of
control logic: 30 rows for each of the LBIST and memory BIST blocks, and 20
for the streaming-scan network, whose units are ``kl_ssn_host``,
``kl_ssn_node`` and ``kl_ssn_tdr``. ``python3 scripts/mutants.py draw
--block ssn`` appends its rows with numbers that follow the last row, and
fails without drawing when the units have too few candidate lines.

The top-level build passes ``--unroll-count 400`` to Verilator, so the loop
over the 400 chains in the compactor of ``kl_sig`` is unrolled and its table
lookups fold to constants. Without it the loop runs on every shift and takes
a third of the key-on run. The sample circuit holds its state while a test
uses the ring chains, because nothing reads it then.

The run of ``.ci/run`` on a clean clone with an empty HOME, limited to two
cores with ``taskset -c 0,1`` on a machine whose other cores ran other
builds, passed in 3,849 s (64.2 minutes). The targets ran side by side:
elab 4 s, lint 2,231 s, formal 2,231 s, mutants-ci 3,504 s and test
3,844 s, then coverage 2 s. Lint and formal spent most of their time
waiting for slots. In the regression the LBIST testbench was built in 163 s,
the memory BIST testbench in 144 s and the capture count faults ran in
176 s. The key-on run took 336 s. The mutant run built the unmutated memory
BIST testbench in 226 s, and most mutant rows then took 5 to 60 s. The
release 1.1 run, on 8 cores shared with a layout, had passed in 2,664 s. The
figures below are those of the LBIST block alone in release 1.0.

The last run of ``.ci/run`` on a clean clone for release 1.0, with an empty
HOME and nothing else on the 8 cores, passed in 1,552 s (25.9 minutes). An earlier
run on the same commit but for two fixes in the coverage report took 1,902 s
while a layout ran beside it, and failed only in ``make coverage``, on the
two report bugs since fixed.

.. list-table::
   :header-rows: 1

   * - Target
     - Wall time
     - Runs beside
   * - ``lint``
     - 114 s
     - elab, formal, mutants-ci, test
   * - ``elab``
     - 2 s
     - lint, formal, mutants-ci, test
   * - ``formal``
     - 169 s
     - lint, elab, mutants-ci, test
   * - ``mutants-ci``
     - 559 s
     - lint, elab, formal, test
   * - ``test``
     - 1,549 s, of which 852 s for the build and 411 s for the key-on run
     - lint, elab, formal, mutants-ci
   * - ``coverage``
     - 1 s
     - alone

The key-on run (``measure_keyon``) took 449 s of CPU time before the
unrolling and the idle sample circuit, and 233 s after them on a build
without coverage. With coverage it took 263 s and 335 s in two regressions
on the loaded machine. A second, plain build of the testbench would cost
about 360 s of CPU time, more than coverage adds to the run, so the
regression is built once.

.. include:: mbist_verification.rst
