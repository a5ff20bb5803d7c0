Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan. Each finding below was shown with a failing
case, and the plan was fixed before the RTL was written. A second reading of
the plan added the three PR rows. DR-12 to DR-16 were found in the RTL later,
LR-1 in the first layout, LR-2 in the constraints and the FR rows by the
formal proofs, and each was fixed there. The fix of DR-16 changed the reset
architecture, so it was reviewed in turn, once built, by a reviewer who had
no part in it. That review found DR-17 to DR-21. The last column names the test or run that
covers the finding today.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - After a passing run the block requests a partition reset, the SoC
       asserts ``part_reset_i`` before ``part_rst_ack_i``, and the run ends
       as an abort. Every APB or TAP abort also records a partition reset.
     - high
     - ``part_reset_i`` is an abort source only from the rise of
       ``quiesce_req_o`` until ``part_rst_req_o`` rises.
     - top test ``part_reset_answer`` (a passing run whose partition asserts ``part_reset_i`` in answer to the request ends as passed), ``abort_apb`` (only ABORT_APB recorded), ``abort_part_pair`` (ABORT_PART during a pulse pair); unit bench ``unit_part``
   * - DR-2
     - A partition that takes 2,000 cycles to quiesce is aborted at cycle
       100. It is either reset while its bus is busy, or a late acknowledge
       is taken by the next start.
     - high
     - An abort before scan mode holds the quiesce request until the
       acknowledge or its timeout and releases without a reset request. The
       request rises only with the acknowledge low.
     - top tests ``abort_apb`` (aborts in entry, shift, capture and exit) and ``quiesce_timeout``; unit bench ``unit_part`` (abort in every phase, a quiesce timeout with a late acknowledge and a restart)
   * - DR-3
     - A TAP read followed by the shortest legal rescan captures the previous
       command's result with nothing to mark it stale.
     - high
     - Every capture carries a pending bit and the last finished result. A
       seed in flight counts toward the FIFO level. The specification gives
       the Run-Test/Idle cycles a result needs.
     - top test ``tap_access`` (shortest legal rescan, PENDING) and unit bench ``unit_regs`` (back-to-back TAP accesses with the arbiter busy)
   * - DR-4
     - With one TAP seed per pattern and a one-deep seed slot, every pattern
       of a deterministic run stalls for a 68-TCK seed scan.
     - high
     - A 64-entry TAP seed FIFO in the upper half of the seed macro, preloaded
       before start and topped up during the run.
     - top test ``tap_deterministic`` (32 preloaded seeds at L + 4 per pattern, then a run with more seeds than preloaded), ``tap_seed_stream`` (1,024 patterns with a TAP seed each, the stall cycles measured); unit bench ``unit_prpg`` (a FIFO that drains and waits)
   * - DR-5
     - A TAP seed left in the slot by an abort becomes seed 0 of the next run,
       and every later pattern runs one seed off.
     - medium
     - The FIFO is emptied at run end, at an abort and at a core reset.
     - unit bench ``unit_prpg`` (an abort empties the FIFO, a seed pushed while idle survives) and top test ``restart_after_abort``
   * - DR-6
     - A TCK reset between the core's acceptance of a seed and the return of
       the acknowledge leaves the tester unable to tell whether the seed
       arrived.
     - medium
     - Core-domain counters of accepted commands and seeds, returned in every
       capture.
     - top test ``tap_reset_seed`` (TCK reset at each phase of a seed transfer, the tester resuming from the counters) and unit bench ``unit_regs`` (counters and PENDING through core-only and TCK-only resets)
   * - DR-7
     - RESEED_START = 0 with SEED_COUNT = 33 puts two seeds on pattern 0, and
       a seed due at pattern P makes the final unload wait forever.
     - medium
     - RESEED_START = 0 with more than one seed is an illegal configuration,
       and a reseed point at pattern P or later is never taken.
     - top tests ``illegal_config`` and ``seed_schedule`` (both configurations), unit bench ``unit_seq`` (reseed at P)
   * - DR-8
     - A clock controller that drops its acknowledge two cycles after the
       request falls ends the next capture of an L = 1, full-rate
       launch-on-capture run with no pulse.
     - medium
     - Four-phase handshake: a request rises only after the acknowledge has
       been seen low, under the same timeout.
     - top test ``slow_ack`` (acknowledge falling late at L = 1, full rate, signatures checked) and unit bench ``unit_seq``
   * - DR-9
     - The cell split of the plan undercounts the mask unit, and a dense GLFSR
       feedback polynomial adds about 2,000 XORs.
     - medium
     - Mask banks load through clock gates, and the table generator picks a
       sparse primitive feedback polynomial (288 XORs in the update).
     - ``make synth`` (11,353 cells flat, see the README) and the table generator's report of 288 XORs
   * - DR-10
     - Cubes of 50 care bits are unsolvable for a 3-tap phase shifter 2 to 4%
       of the time, and a 25-bit comparator alone needs 26 of the 32 seeds.
     - medium
     - About 32 linear conditions per seed, linear Boolean-difference
       conditions passed to the solver as GF(2) equations, and comparators
       sized to fit 32 seeds.
     - ``make grade`` (care bits per cube, solve failures, seeds used; see doc/fault_grading.rst)
   * - DR-11
     - 200 patched-netlist builds, a 16.65-million-cycle key-on run and one
       miter per undetectable fault do not fit the ten-minute CI.
     - medium
     - The fault grading, the verdict runs and the miters have their own make
       target. The key-on run uses ring-buffer chain models in Verilator.
     - ``make grade`` prints its runtime; the key-on run ``measure_keyon`` runs in Verilator with ring chains
   * - PR-1
     - A manufacturing set of 1,000 patterns with a TAP seed each needs
       SEED_COUNT = 1,000, which the 64-seed limit refused.
     - medium
     - In deterministic mode SEED_COUNT may be 1 to 2^20. The limit of 64
       applies only to the seed table.
     - unit bench ``unit_regs`` (SEED_COUNT up to 2^20 legal in deterministic mode, above 64 refused in table mode) and top test ``tap_seed_stream`` (1,024 TAP seeds, one per pattern)
   * - PR-2
     - A TCK reset asynchronously clears the core half of the crossing while
       the FIFO pointers it feeds keep running, so a seed can be half written.
     - medium
     - Each half of the crossing is reset only by its own domain. The other
       domain's reset arrives as a synchronized clear between commands.
     - unit bench ``unit_regs`` (core reset alone and TCK reset alone in mid-traffic)
   * - PR-3
     - After a quiesce timeout a late acknowledge still in flight is taken as
       the answer to the next start's request.
     - medium
     - HOLDOFF cycles must pass after the request falls, and the acknowledge
       must be seen low, before the request rises again.
     - unit bench ``unit_part`` (holdoff with a late acknowledge and an immediate restart) and top test ``quiesce_timeout``
   * - DR-12
     - A partition holds ``quiesce_ack_i`` high through START. The block
       waits in the holdoff for the acknowledge to fall, with no timeout, and
       the run stays busy with no error until software aborts it.
     - high
     - The wait before the request counts consecutive high samples of the
       acknowledge and ends the run with QUIESCE_TIMEOUT after
       QUIESCE_TIMEOUT of them, without raising the request or asking for a
       reset. BUSY falls QUIESCE_TIMEOUT + 1 cycles after the APB write
       of START completes.
     - unit bench ``unit_part`` (acknowledge held high at start, the bound
       at two timeouts, an abort on the last sample, a clean run once the
       acknowledge falls) and top test ``quiesce_timeout`` (the bound
       measured from the APB write of START)
   * - DR-13
     - A tester drops a seed a few TCK cycles after a START. The START
       reaches the TCK side after the drop and clears OVERRUN before any
       capture, so the tester never sees the drop.
     - medium
     - OVERRUN is cleared only by a capture that shows it as 1, and a drop
       on the capture edge stays set for the next capture. START no longer
       touches it.
     - unit bench ``unit_regs`` (a seed dropped at each TCK edge from 12
       before to 16 after a START, captured through both TDRs, and OVERRUN
       kept across a START)
   * - LR-1
     - The first layout of the whole block stops in clock tree synthesis.
       The synchronous inputs arrive 118 ps after the clock edge at their
       minimum delay, the clock reaches the flops behind them 190 to 380 ps
       after the port, and 941 endpoints (all 400 chain outputs,
       the APB request and the acknowledges) miss hold. Hold repair runs
       out of buffers at 2,922.
     - high
     - Every synchronous core input is registered on the falling edge of
       ``clk_i`` in ``kl_input_stage`` before any logic reads it, which gives
       half a cycle of hold margin and keeps the cycle behaviour at the
       ports. ``part_reset_i`` is asynchronous and is false-pathed into its
       synchronizer.
     - ``make pnr`` (hold slack per corner); the whole regression, unchanged
       with the stage in place, and the stage's own settle assertions
   * - DR-14
     - A run ends with a quiesce timeout before any scan. kl_diag never sees
       a signature or an abort, stays in its run, and refuses the golden
       table window until the next START.
     - medium
     - kl_diag also closes its run on the run-end pulse from kl_part.
     - top test ``tables_after_quiesce_timeout``
   * - DR-15
     - When the SoC scans the flops of this block, every register behind a
       clock gate keeps its value, because each gate had its test enable tied
       low. The configuration gates took the inverted core reset as test
       enable, so the reset reached a clock pin.
     - high
     - A static input ``test_en_i`` drives the test enable of every clock
       gate and bypasses both reset synchronizers, and no reset reaches a
       gate. The testbenches start with each reset released, then assert and
       release it, so the reset values load on a reset edge.
     - top test ``test_enable`` (every gate passes every edge while idle with
       ``test_en_i`` high, checked by a probe and by an assertion in every
       gate, then a run with it low) and ``make elab``
   * - DR-16
     - Software writes seed word 5 over APB, and ``rst_ni`` falls 0.3 ns
       before the edge that ends the write cycle. The seed macro's
       ``ce_in``, ``we_in`` and ``addr_in`` are decoded from flops that the
       core reset clears at once, so they change in mid-cycle and not all
       together. The macro can take ``we_in`` still high with the address
       partly cleared and write the word into another seed, a FIFO seed
       into the seed table, or a dump into another golden word, although
       the tables are kept through every reset.
     - high
     - The core logic takes its reset from a synchronizer that asserts and
       releases on edges of ``clk_i``, so every macro port changes only at
       an edge and a write that meets the reset is made whole or not at
       all. The first synchronizer, which asserts at once, clears the PRPG
       state and gates the outputs that a core reset sends to 0.
     - top test ``table_write_reset`` (the reset at five phases of APB
       writes to all three windows, TAP seed pushes while idle and in a
       run, and dump writes, with the macro ports watched between edges and
       every table word read back); ``make pnr-lbist`` (the paths from the
       synchronizer through the flops' clear arcs to the macro ports, setup
       and hold)
   * - DR-17
     - An APB write to seed word 5 is in its data cycle. The APB master is
       reset with the block and drives ``paddr_i`` to 0 in mid-cycle after
       ``rst_ni`` falls. The falling-edge input stage still loads the APB
       pins until the core takes the reset two edges later, so the seed
       macro writes the data into seed 0.
     - high
     - The input stage stops loading the APB address, data and strobes from
       the edge at which an APB table access starts until the table answers.
       The checks on the APB requester are turned off at once at a reset.
     - top test ``table_write_reset_bus`` (an APB master that drops its
       outputs at the reset, at several phases of the write cycle)
   * - DR-18
     - ``rst_ni`` is low for 1 ns between two edges during a run, or for 20
       ns while ``clk_i`` is stopped. The outputs fall and the PRPG state is
       cleared, but the core logic never takes the reset, and the run goes on
       to DONE with most of its scan data 0.
     - medium
     - The synchronizer that resets the core logic follows the one that
       asserts at once, which holds any pulse until ``clk_i`` has run two
       edges. The core leaves reset at the fourth edge after ``rst_ni``
       rises.
     - top tests ``reset_glitch`` (a 1 ns pulse in a run and a 20 ns pulse
       with ``clk_i`` stopped), ``reset_release`` (the outputs and
       ``pready_o`` low until the fourth edge after the release, at six
       release phases) and ``reset_alone``
   * - DR-19
     - ``rst_ni`` falls 400 ps before an edge that reseeds the PRPG. The
       PRPG state is cleared at once, but the reseed still loads the
       phase-shifted seed into the ``scan_in_o`` register at that edge.
     - low
     - No seed is loaded while the PRPG state is held in reset.
     - top test ``reset_reseed_edge``
   * - DR-20
     - A TAP read is acknowledged by the core after ``rst_ni`` falls and
       before the core takes the reset, and the TCK side sees the
       acknowledge before the reset notice. The capture shows RESULT 1,
       where the specification promised RESULT 3. A seed acknowledged the
       same way is lost with the FIFO but not reported as dropped, and the
       notice can reach the TCK side one edge later than specified.
     - low
     - The specification now says that an item acknowledged before the core
       took the reset can be reported as done, that the FIFO loses such a
       seed, and that OVERRUN is certain from the fourth TCK edge of the
       reset on.
     - none: the Drops section was corrected, and no test times a TAP update
       against the third TCK edge of a core reset
   * - DR-21
     - A TAP table write is in flight and the tester is in Update-DR with
       the next command when ``trst_ni`` falls about 80 ps before a rising
       edge of ``tck_i``. The TCK reset clears the pending flag, which opens
       the command load, before it sets the notice that closes it, and the
       clock gate can pass a pulse that loads the next command into the
       bundled command register while the core still writes the first.
     - low
     - None yet. The race existed before the core reset change and is in
       the README known issues.
     - none
   * - LR-2
     - The SDC put ``core_clk`` and ``tck`` into asynchronous groups. The
       command and seed that kl_tdr holds for the crossing reach the
       register file and the seed macro's write-data register with no
       bound, although the core uses them 2.5 to 3 core cycles after the
       TCK edge that raised their request. A slow route would go unseen at
       floorplan and at sign-off.
     - medium
     - Every path between the clocks is bounded to one core period without
       clock latency, the levels into the synchronizers' first flops are
       false paths, and hold is not checked between the clocks. The SDC
       gives the reason for each.
     - ``make synth-lbist`` and ``make pnr-lbist`` (worst slack of the
       crossing in each direction, required to be positive)
   * - FR-1
     - Found by the formal proofs (``abort``). An abort in scan meets a
       ``part_rst_ack_i`` still high from an earlier reset. The exit waits
       up to RESET_TIMEOUT cycles for it to fall and then up to
       RESET_TIMEOUT cycles more for the new acknowledge, so BUSY falls about
       CC_TIMEOUT + 2 RESET_TIMEOUT cycles after the abort, past the
       specified bound.
     - medium
     - The reset timer keeps running from the fall of ``scan_mode_o``
       through the request, so the stale acknowledge and the new one share
       one RESET_TIMEOUT. The request still rises only with the acknowledge
       low.
     - ``make formal`` (``abort``, ``AbortBound_A``) and unit bench
       ``unit_part`` (a stale acknowledge after an abort that falls late and
       is never answered, kl_part's busy output down within RESET_TIMEOUT + 1 cycles of the
       fall of ``scan_mode_o``)
   * - FR-2
     - Found by the formal proofs (``cdc``). A second core reset comes while
       the TCK echo of the first notice is still high. The core takes that
       old echo as the answer to its new notice, while the TCK side has
       opened, taken a seed and later drops it for the new notice. The core
       pushes the seed that the TDR reported as dropped, with the data of the
       next seed, and pushes that next seed again when its own request comes.
     - high
     - After a core notice the TDR side takes no command or seed until the
       first status copy sent after the notice fell, and the core sends that
       copy only once it has seen the echo low. A copy still waiting when the
       echo rises again is withdrawn, so it cannot be left up where the TDR
       side ignores it.
     - ``make formal`` (``cdc``, ``SeedNoReplay_A``, ``CmdNoReplay_A`` and
       ``SeedStableInCore_A``) and unit bench ``unit_regs`` (a seed with a
       core reset 3 to 16 TCK edges before its Update-DR and another 0 to 20
       core cycles after it, every seed pushed once or reported DROPPED)
   * - FR-3
     - Found by the formal proofs (``cdc``) with the depth raised to 56, and
       not a fault of the RTL. ``clk_i`` stays high while ``tck_i`` rises
       four times. Two TCK resets come close together, and the core never
       sees the TCK notice fall between them, so its echo of the first notice
       is still high. After its second reset the TDR side takes that echo as
       the answer to its new notice, takes again the status copy that it
       acknowledged before the reset, and loads a second command while the
       core works on a first one whose request the reset withdrew. The
       harness registers the take of the first command after the second
       Update-DR, and its one-bit marks then show no new command. In the
       real block ``clk_i`` runs at 425 MHz and TCK at 50 MHz. The TDR side
       can load a command no earlier than one TCK cycle after its notice
       falls, and by then the core has seen the notice fall, lowered its
       echo and dropped the acknowledged copy, each within three core
       cycles.
     - none (proof harness)
     - The harness keeps at least two rising edges of ``clk_i`` between two
       rising edges of ``tck_i``, and it counts commands and seeds sent and
       taken instead of toggling one bit, so a command withdrawn by a TCK
       reset before the core sees it no longer hides the next one. The RTL is
       unchanged.
     - ``make formal`` (``cdc``, ``CmdNoReplay_A``, depth 58)

Memory BIST
-----------

The memory BIST plan had the same review before its RTL was written. Its
findings are the MR rows.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - MR-1
     - Memory 0 is repaired with a spare row for word 17. The functional
       user writes all ones to word 17, then ``rst_ni`` alone pulses. With
       the row match and the spare rows reset by ``rst_ni``, a read during
       the reset returns the faulty macro word and a read after it zero, and
       the functional port takes accesses while the logic behind it is in
       reset.
     - high
     - The functional side of the collar (repair register, row match, read
       select, ``busy_o``) is reset by ``por_ni`` alone, the spare rows have
       no reset, and ``rst_ni`` only resets the BIST side and returns the
       macro to the functional port.
     - top tests ``repair_reset_traffic`` (functional writes and reads of a
       repaired word before, during and after an ``rst_ni`` pulse) and
       ``reset_rst_run``; unit bench ``unit_mbist_collar``
   * - MR-2
     - With repair disabled, a memory with one stuck cell is repairable,
       steps 3 and 4 are skipped, no status is true and the solution is
       lost.
     - medium
     - A status "repairable, not loaded", which fails ``pass_o``, and SOL
       registers that keep every memory's solution whatever the repair
       setting.
     - top test ``repair_disabled``
   * - MR-3
     - After a passing run with a repair, ``por_ni`` alone clears the repair
       while the status and ``pass_o`` still claim it. An APB write during
       ``por_ni`` completes and is lost. A ``por_ni`` pulse during the verify
       test reports a good repair as failed.
     - medium
     - ``por_ni`` also resets the controller and the BIST side, clearing the
       results, ``done_o`` and ``pass_o``, and holding ``pready_o`` low. Only
       ``rst_ni`` alone keeps the repair.
     - top tests ``repair_por``, ``reset_por_run`` and
       ``reset_first_access``
   * - MR-4
     - The controller loads a new solution over a restored repair and
       ``rst_ni`` asserts just before the load edge. The enable and the
       solution bus change inside the setup window of the repair flops, which
       can take a mix of old and new bits that outlives the reset.
     - medium
     - The solution or APB write is staged on the functional side, and a
       one-cycle commit request from the BIST side passes a synchronizer
       there, so the repair register loads whole or not at all.
     - top test ``repair_reset_commit`` (``rst_ni`` in each cycle around a
       commit); unit bench ``unit_mbist_collar``; ``make formal``
       (``mbist_commit``)
   * - MR-5
     - A recount of collar 2 (254 spare-row flops, steering, the 256-column
       compare and extraction) gives about 3,500 cells, not 2,500.
     - low
     - The budget is about 10,000 cells. Spare rows load through clock gates
       and read and write steering share one shift decode.
     - ``make synth-mbist`` (cells per unit)
   * - MR-6
     - If ``busy_o`` rose with ``mem_req_o``, the system's last writes while
       it quiesces were dropped. If it fell only after ``mem_ack_i`` fell, a
       system that waits for ``busy_o`` before dropping its acknowledge
       deadlocked until the timeout.
     - low
     - ``busy_o`` rises at the edge at which ``mem_ack_i`` is first seen high
       and falls with ``mem_req_o``.
     - top tests ``busy_edges`` (accesses between the request and the
       acknowledge are taken, the access in the cycle ``busy_o`` rises is
       refused and the one in the cycle it falls is taken) and
       ``ack_wait_busy``
   * - MR-7
     - An abort during the verify test, after the repair register was
       replaced, cannot leave the register unchanged without a saved copy.
     - low
     - An abort during the verify test keeps the new repair, and the status
       reads aborted.
     - top test ``repair_abort_verify``
   * - MR-8
     - From raw test to verify about eight cycles and from verify to verdict
       about six, before FSM steps, against a bound of 16 for a whole memory.
     - low
     - The bound of 16 cycles applies to each pass, and the specification
       gives the exact overheads (6, 10 with a repair load, 4 or 8 for the
       last pass).
     - top tests ``builtin_mats_plus``, ``builtin_march_cm``,
       ``builtin_march_ss`` and ``builtin_retention`` (every access of every
       clean pass at the cycle the formula gives), ``repair_no_verify`` (a
       load without verify, 8 and 10 cycles), and the repair tests, which
       compare the fall of ``mem_req_o`` after runs with a verify test with
       the model

Streaming-scan network
----------------------

The plan of the streaming-scan network was reviewed once before its design,
by a reviewer who had the requirements, the plan and the LBIST block's TDR
specification. The budgets held (60 % of the ring at the full seed rate, a
credit loop of about 40 cycles, COLLECT of 64 intervals in about 10,000
cycles). The four findings are the SR rows. The specification takes each fix.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-1
     - A READ that waits past the node's wait limit is reported as a
       timeout, the next command is updated while the READ is still in
       flight and dropped, and the next capture shows the READ's result as
       the command's own. The same happens when the chip TAP takes the port
       between an update and its result capture, and a seed dropped by a
       core reset shows only in OVERRUN, which an access capture can clear.
     - high
     - Every Update-DR needs PENDING = 0 in the capture of its own transfer.
       A seed or command counts as delivered only when TAP_SEED_COUNT or
       TAP_CMD_COUNT went up by exactly one, and anything else is reported
       as lost or dropped. A capture confirms the last seed, and the port
       changes hands only between whole accesses.
     - top tests ``sr1_timeout_then_start``, ``inst_core_reset_push``,
       ``inst_core_reset_cmd``, ``inst_tap_reset`` and ``ssn_en_fall_cmd``
       (the chip TAP reads between a command and its result); unit bench
       ``unit_ssn_tdr`` (dropped updates, delayed and stuck PENDING, core
       and TAP resets of the TDR model)
   * - SR-2
     - An instance running from its seed table keeps its TAP seed FIFO full.
       The seed in the engine retries forever, FLUSH drops only the two
       buffered seeds, the tester resends from TAP_SEED_COUNT, and the stale
       seed enters first when room appears.
     - high
     - A seed keeps its buffer entry and its credit until its Update-DR, so
       FLUSH drops a seed that is still retrying with an ERROR, and the
       node's wait limit covers a FIFO that stays full. The review asked for
       the entry to be kept until the confirmation. That made two credits
       too few for the seed rate (146 edges a seed with all eight nodes
       streaming), and an updated seed cannot enter late, so the entry is
       freed at the update and the engine keeps only its sequence number
       until the confirmation.
     - top tests ``fifo_full_engine`` (full FIFO, FLUSH, resend, and the
       run's signatures against the model) and ``flush``; unit bench
       ``unit_ssn_tdr`` (SEED_TIMEOUT with a full FIFO)
   * - SR-3
     - A node gets SEED s0, SEED s1 and WRITE START. The engine alternates,
       so the instance sees s0, START, s1, and RESULT(START) overtakes the
       ERROR of s1.
     - medium
     - The engine serves seeds and commands in arrival order and confirms a
       seed before a command. Only the host's own ERRORs are ordered apart.
     - top tests ``order_seed_start`` and ``order_seed_read`` (the order of
       the updates at the instance port and of the responses at the sink)
   * - SR-4
     - Node 6 drives Update-DR of a seed and ``rst_ni`` falls 0.1 ns before
       the next tck edge. The outputs fall inside the instance's setup
       window while its TCK domain runs on, and the previous seed can be
       taken twice.
     - medium
     - The instance-side outputs and the port select are flops with a reset
       that is synchronized to ``tck_i`` in assertion and release, and their
       inputs go idle as soon as the reset is asserted, so they change only
       on tck edges.
     - top tests ``net_reset_seed_sweep`` and ``net_reset_access_sweep``
       (a reset at every cycle of a transfer, the counters and the values
       checked after it); unit bench ``unit_ssn_tdr`` (the outputs sampled
       between edges at every reset point)
