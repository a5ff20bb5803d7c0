Streaming-scan network verification
===================================

The network is verified at three levels. The top-level testbench wraps
``kl_ssn_top`` around eight real LBIST instances, so every seed and every
register access goes through a real TDR and a real clock crossing. A ring
bench wraps the same top around eight models of the LBIST TDRs and runs in
seconds, which makes it the test of the host and node mutants. The TDR
engine has a unit bench of its own against a TDR model that can delay, drop
and reset. The expected responses come from the slot-protocol reference
model ``dv/ssn/model/kl_ssn_model_pkg.sv``, and the expected signatures of
a run from the LBIST reference model. Neither reads the network's RTL.

Top-level testbench
-------------------

``dv/ssn/tb/kl_ssn_tb.sv`` holds the network, eight LBIST instances with
ring chains of a length set at run time and their own clock-controller and
partition BFMs, eight core clocks near 425 MHz with their own periods and
phases, and one 50 MHz ``tck``. The source BFM sends six-word slots with
random valid gaps and can send raw words for framing errors. The sink
monitor assembles every response slot and hands it to the model, which
keeps one expected queue per node and one for the host's own responses and
compares each in order. The chip TAP is the LBIST testbench's TAP BFM, and
a port monitor checks every transfer that a node drives (a capture, 64
shifts, an optional update, one select, the gap) and counts the seed
updates. A test ends with ``TEST PASSED`` when its checks hold and the model
has no response missing or extra.

You build and run the tests with ``dv/ssn/run.sh`` or, in the regression,
with ``make test``, which names them ``ssn_<test>``. The testbench takes
about 5 minutes to build on four cores.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``smoke``
     - Host ID, LBIST ID by node and by group, register writes and reads on
       every instance, the chip TAP with the network off
   * - ``host_registers``
     - Reset values, SLVERR for unmapped and read-only addresses, W1C FLAGS
       and ``err_o``, CREDITS and OWING in traffic
   * - ``errors_basic``, ``errors_stream``
     - UNKNOWN_KIND, BAD_ADDRESS and framing errors, each in place and in
       order among the host's responses
   * - ``deterministic_all``
     - All eight instances configured, seeded, started, polled and
       collected only through the network in dump mode, every interval
       signature against the LBIST model
   * - ``seed_rate``
     - Seed interval per node with all eight fed interleaved
   * - ``group_requests``
     - Group seeds and commands to both groups, a group request waiting for
       one member
   * - ``credits_exhausted``, ``host_wait_limit``
     - A seed waiting for a credit and blocking the slots behind it, and
       HOST_TIMEOUT
   * - ``flush``, ``fifo_full_engine``
     - FLUSH with zero to two seeds, FLUSH meeting a transfer, a full TAP
       seed FIFO with seeds in the engine, resend and the run's signatures
       (SR-2), SEED_TIMEOUT on a full FIFO
   * - ``order_seed_start``, ``order_seed_read``
     - Seeds followed by START and by a READ, in arrival order at the port
       and at the sink (SR-3)
   * - ``unowed_response_streaming``, ``reserved_bound``
     - A seed ERROR leaving under full streaming, and the wait of every
       owing node for a slot
   * - ``net_reset_seed_sweep``, ``net_reset_access_sweep``
     - The network reset at every cycle of a seed transfer and of a
       register write, at several phases, with the counters and values
       after it (SR-4)
   * - ``inst_core_reset_push``, ``inst_core_reset_cmd``,
       ``inst_tap_reset``, ``sr1_timeout_then_start``
     - Core and TAP resets of an instance during a push and a command, and
       a timed-out access followed by START (SR-1)
   * - ``ssn_en_fall_push``, ``ssn_en_fall_cmd``, ``ssn_en_rise``
     - Hand-over after a seed and after a command, the chip TAP reaching
       its instance, buffered work after the rise, the chip TAP reading
       between a command and its result (SR-1)
   * - ``first_access_after_reset``
     - An access in the first cycle after the network reset, an instance's
       core reset and its TAP reset
   * - ``signature_codes``
     - SIGNATURE codes TIMEOUT (the core held in reset after the first and
       after the second read, so that the next read gives up with the
       updated one), DROPPED (a core reset pulse) and SLVERR (COLLECT during
       a run)
   * - ``stray_at_tail``
     - A READ of node 3 forced into the tail in place of a free EMPTY slot,
       as a node that fails to take it would pass it: ERROR STRAY and
       FLAGS.STRAY, then a group request there, which is dropped
   * - ``flags_meet``
     - A FLAGS write that clears FRAMING and a framing error one edge later
       in each step, so that one step puts both on the same edge
   * - ``scan_reset_bypass``
     - The network reset with ``test_en_i`` high in the shift of a READ,
       then a normal release and traffic
   * - ``updated_seed_timeout``
     - SEED_TIMEOUT of an updated seed whose confirming captures show
       PENDING, and the next seed after the core reset
   * - ``flush_then_seed``
     - A held seed, FLUSH and a SEED in the slot right behind the FLUSH
   * - ``wait_limit_goes``
     - A WRITE behind a READ of its node that can go at the decision at
       which its wait count reaches WAIT_LIMIT
   * - ``seed_at_update``
     - A seed whose last word reaches its node in the cycle of the previous
       seed's Update-DR, found by stepping GAP from 8

Ring and engine benches
-----------------------

``dv/unit/ssn_ring`` checks every slot that leaves the host against the
scheduler's rules, every hop of every node, and the sink word by word
against the tail, while its scenarios run every request kind, credits,
FLUSH, the models' fault knobs, the host's errors, the EMPTY schedule with
all eight nodes owing, ``ssn_en_i`` and a network reset. ``dv/unit/ssn_tdr``
drives the engine as a node would and checks seeds, confirmations, the
START rule, COLLECT, the wait limit, hold and idle, the hand-over bound and
the network reset at every cycle of a transfer. Both print ``N passed, M
failed`` and run in ``make test``.

Protocol models and mutants
---------------------------

The Rumur models of ``make model`` are described in the protocol model
page. The 20 network rows of ``dv/mutants.tsv`` run in ``make mutants-ci``:
the engine's rows against ``unit_ssn_tdr`` and the host's and nodes' rows
against ``unit_ssn_ring``.

Coverage
--------

``make coverage`` reports the network beside the LBIST and memory BIST
blocks, from the runs that the regression lists in
``build/coverage/runs_ssn.txt``: the top-level tests and the ring and
engine benches. The top-level testbench measures only the network RTL and
the cover module (``dv/ssn/tb/kl_ssn_coverage.vlt``), because the LBIST
instances around it belong to the LBIST report. The report gives lines and
branches of ``kl_ssn_host`` with ``kl_ssn_host_src``, ``kl_ssn_node``,
``kl_ssn_tdr``, the shared wrappers (``kl_sync`` and ``kl_rst_sync``, which
only the ring and engine benches measure), and ``kl_ssn_top`` and
``kl_ssn_pkg`` when they hold points. It fails on the same conditions as for
the other blocks, so an rtl/ figure under 90% or a cover point not hit fails
the target. You report on part of the list while you develop a test with
``python3 scripts/coverage_report.py --block ssn --partial``.

Figures
~~~~~~~

The figures below come from one full regression (``make test``, 171 runs,
all passing, 35 of them listed in ``runs_ssn.txt``) and ``make coverage``,
which passed for all three blocks. All 85 cover points that can occur were
hit, and the 3 waived points were not. 45 of the 46 RTL cover properties of
the network were hit in at least one copy of their module, all but
``CreditAndTakeTogether_C`` (see below). The 8 tests added for coverage ran
for 57 s of the 978 s that the 33 top-level network tests took on two cores
shared with the other blocks' runs.

.. list-table::
   :header-rows: 1

   * - Unit
     - Line points hit
     - Branch points hit
     - Points excluded
   * - kl_ssn_host
     - 60 of 60
     - 82 of 82
     - 4
   * - kl_ssn_node
     - 26 of 27
     - 56 of 56
     - 0
   * - kl_ssn_tdr
     - 27 of 27
     - 110 of 110
     - 0
   * - Shared wrappers
     - 2 of 2
     - 3 of 4
     - 2
   * - kl_ssn_top
     - none
     - 2 of 2
     - 0
   * - rtl/ as a whole
     - 115 of 116 (99.1%)
     - 253 of 254 (99.6%)
     - 6

``kl_ssn_pkg`` holds no line or branch point. The line that no run reaches
is the choice of the second seed entry in ``kl_ssn_node`` while the first
entry is free, which the queue order of the entries may never allow. The
branch is the ``test_en_i`` arm of ``kl_rst_sync``. ``scan_reset_bypass``
takes it, but only the ring and engine benches measure ``kl_rst_sync``,
because the LBIST instances of the top-level testbench share the module,
and neither bench raises ``test_en_i``.

Exclusions
~~~~~~~~~~

``dv/tests/cases/ssn_coverage_exclusions.list`` holds the network code that
no test can reach, in the format of the other blocks. The functions that
compute the localparams NODES and the reset credits of ``kl_ssn_host`` run
only at elaboration, and the reset branch of ``kl_sync`` never runs, because
the one ``kl_sync`` of the network makes the port reset and has its own
reset input tied off.

Cover points
~~~~~~~~~~~~

The cover points are covergroups in ``dv/ssn/tb/kl_ssn_cover.sv``, which
``kl_ssn_tb`` instantiates. The module reads the ports of ``kl_ssn_top``, the
instance resets and the ring word between every two units, and nothing else
of the design. From these it rebuilds what it needs: the slots at every hop,
the source framing and the slot at the head of the host, the frame
position, the credits and owed responses of every node as the host's
decisions read them, the host WAIT_LIMIT, and every TDR transfer with the
PENDING bit of its capture. The FLAGS meeting cannot be seen at the ports,
so it is the RTL cover property ``FlagSetAndCleared_C`` of ``kl_ssn_host``,
counted over every copy of the module. The names that ``make coverage``
expects are in ``dv/tests/cases/ssn_cover_points.list``.

.. list-table::
   :header-rows: 1

   * - Covergroup and coverpoint
     - Bins
     - Sampled at
   * - ``request_cg.kind``, ``request_cg.target``
     - ``seed``, ``write``, ``read``, ``collect``, ``configure``,
       ``flush``; ``node0`` to ``node7``, ``group0``, ``group1``, ``host``
     - Every request that leaves the host, and every host register access
       that the host answers in place
   * - ``response_cg.kind``, ``response_cg.source``
     - ``result``, ``signature``, ``error``; ``node0`` to ``node7``,
       ``host``
     - Every response slot at the sink
   * - ``result_cg.answer``, ``result_cg.code``
     - ``write``, ``read``, ``configure``, ``flush``; ``ok``, ``slverr``,
       ``dropped``, ``timeout``
     - Every RESULT at the sink
   * - ``signature_cg.code``
     - ``ok``, ``slverr``, ``dropped``, ``timeout``
     - Every SIGNATURE at the sink
   * - ``error_cg.code``
     - One bin per ERROR code, ``unknown_kind`` to ``seed_flushed``
     - Every ERROR at the sink
   * - ``empty_cg.filled``
     - ``reserved``, ``free``
     - A node putting its response into an EMPTY slot reserved for it, or
       into a free one
   * - ``credit_cg.state``
     - ``zero``, ``seed_waits``
     - A SEED taking a node's last credit, and a decision at which a SEED
       waits at the head for a node without a credit
   * - ``meet_cg.meet``
     - One bin per row of the meeting table (below)
     - The cycle in which the case occurs
   * - ``enable_cg.change``, ``enable_cg.during`` and their cross
     - ``fall``, ``rise``; ``push``, ``command``
     - Each change of ``ssn_en_i`` while a node holds seeds (a credit out, a
       seed transfer or an unconfirmed seed) or owes responses
   * - ``reset_cg.alone``, ``reset_cg.during`` and their cross
     - ``network``, ``core``, ``tap``; ``push``, ``command``
     - The network reset with every instance out of reset, or one
       instance's core or TAP reset with the network out of reset, while
       the network or that node holds seeds or owes responses

.. list-table:: Meeting cases
   :header-rows: 1

   * - Row of the meeting table
     - Bin
   * - A credit reaches the tail in the cycle of a decision on a waiting SEED
     - ``credit_at_decision``, waived
   * - The last owed response reaches the tail in the cycle of a decision
     - ``owed_at_decision``, waived
   * - The wait count reaches WAIT_LIMIT at a decision at which the slot can go
     - ``wait_limit_goes``
   * - A decision at positions 3, 7, 11 or 15 while a slot waits at the head
     - ``fixed_empty_while_waiting``
   * - A SEED takes a credit in the cycle in which the tail returns one
     - ``take_and_return``, waived
   * - FLUSH during a seed transfer
     - ``flush_in_seed_transfer``
   * - FLUSH while the port is with the chip TAP
     - ``flush_at_chip``
   * - FLUSH followed at once by a SEED to the same node
     - ``flush_then_seed``
   * - An updated seed whose confirmation shows PENDING past the wait limit
     - ``updated_seed_timeout``
   * - A request arrives in the cycle in which the engine finishes the last
     - ``seed_at_update`` (a seed's last word in the cycle of an Update-DR)
   * - The node's response is ready when a request to the node arrives
     - ``response_takes_request``
   * - ``ssn_en_i`` falls during a seed transfer or a command
     - ``en_fall_in_access``
   * - ``ssn_en_i`` falls and rises before the node ends its access
     - ``en_pulse_kept``
   * - ``ssn_en_i`` rises while the node has work
     - ``en_rise_with_work`` (a capture within 4 edges)
   * - ``rst_ni`` falls during a transfer
     - ``reset_in_transfer``, and ``reset_at_update`` in the cycle of an
       Update-DR
   * - A FLAGS write and a flag event on the same edge
     - ``kl_ssn_host.FlagSetAndCleared_C``

Three rows of the meeting table cannot occur in ``kl_ssn_top``. A header
reaches the tail 8 cycles after it leaves the host, which is 2 cycles into
a slot of the host output, while every decision falls in the last cycle of
a slot. So no credit or response reaches the tail in the cycle of a
decision, which would take a node count of 5 modulo 6. These points are
listed with ``|`` and their reason. ``make coverage`` prints the reason and
fails if such a point is ever hit. ``CreditAndTakeTogether_C`` of
``kl_ssn_host`` is not hit for the same reason.
