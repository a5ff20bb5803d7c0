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
   * - ``net_reset_short``
     - Network resets over one and two ``tck`` edges in traffic, asserted in
       each of the six cycles of a slot and released at five phases, then a
       seed and reads of every node with the seed checked at the port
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

Formal proofs of the ring
-------------------------

Two SymbiYosys jobs prove the credit accounting and the slot handling of a
ring of one host and two nodes. The harness ``formal/kl_fv_ssn_ring.sv``
joins ``kl_ssn_host`` (``NumNodes`` 2) and two ``kl_ssn_node`` instances,
drives the source port from free inputs and starts in the network reset,
which stays free afterwards. The proofs read ``rtl/kl_ssn_pkg.sv`` as it
is, because no counter of the ring needs a smaller width for them to close.
You run them alone with::

    python3 scripts/run_formal.py 'ssn_*'

and with every other proof in ``make formal``.

The TDR engine of each node is cut. ``read_slang --blackboxed-module
kl_ssn_tdr`` keeps it as a black box and ``cutpoint -blackbox`` gives each of
its outputs a free value in every cycle. The harness holds these values to
the node and engine interface of the unit interfaces page:

* ``seed_update_o`` only while a seed is presented and no updated seed waits
  for its confirmation, ``seed_free_o`` without an updated seed only while a
  seed is presented, and never both in one cycle.
* ``cmd_start_o`` only while a command is presented, and ``cmd_done_o``
  exactly in the cycle after it.
* A response of a response kind, held with its contents until the node takes
  it.
* No update, free, ``cmd_start_o`` or response while ``idle_o`` is high, and
  nothing in reset.

Within these rules the engine can act in any cycle, so the proofs cover every
transfer timing, PENDING, wait limit and hand-over that the real engine can
show, and more.

.. list-table::
   :header-rows: 1

   * - Job
     - Properties
   * - ``ssn_credit``
     - For each node, the host's credit count, the SEED headers to the node
       or its group between the host's output and the node's input, the
       seed the node is taking in (from its header to word 5), the node's
       held entries, its credits still to return and the headers with its
       CREDIT bit between its output and the tail add up to 2 in every
       cycle. An entry is freed, and its credit owed, at the seed's
       Update-DR, at the timeout of a seed never updated, or when FLUSH drops
       it. No SEED header reaches a node whose two entries are held, no seed
       is written into a held entry, and neither credit count exceeds 2.
   * - ``ssn_slots``
     - A header reaches each node's input and the tail exactly every six
       cycles, the first one j + 1 cycles after reset at ring register j.
       Each node passes the first bit one cycle on, never receives its own
       CREDIT bit, and adds its bit, alone, to every header that passes
       while it owes a credit. A request to the node leaves as the node's
       ready response, or with none ready as a free EMPTY slot with tag and
       data 0. A free EMPTY slot or one reserved for the node leaves with the
       ready response if there is one. A filled slot carries KIND, tag and
       data of the node's response register and the node's ADDR. Every other
       slot, group requests included, leaves with KIND, ADDR, tag and data
       unchanged.

Each job has three tasks, all with ``smtbmc yices``:

.. list-table::
   :header-rows: 1

   * - Task
     - Groups
     - Mode
   * - ``prove``
     - both nodes in group 0, so a group request reaches both
     - k-induction, depth 4, unbounded
   * - ``split``
     - node 0 in group 0, node 1 in group 1
     - k-induction, depth 4, unbounded
   * - ``cover``
     - both nodes in group 0
     - cover, depth 30

The induction closes with strengthening assertions, which are checked like
the properties: the first bits in the ring follow the host's word counter,
each node counts the words as the host sends them, the seed queue fills from
its head and the harness's copy of the updated seed matches the node's
(``ssn_credit``), and each node decides a slot as the properties do and
keeps its response register until the slot's last word (``ssn_slots``). The
cover task fails unless every cover statement is reached. In ``ssn_credit``
they are a seed sent to each node and to both at once, both entries held
with no host credit, an update, a timeout without update, a FLUSH drop and a
credit at the tail. In ``ssn_slots`` they are a request filled and one
cleared, a free and a reserved EMPTY slot filled, a group request passed, a
credit bit added to a response and a response of node 0 passing node 1.

Results
~~~~~~~

The run below was made with ``python3 scripts/run_formal.py 'ssn_*'``, the
script of ``make formal``, limited to two cores with ``taskset`` on a machine
with a load of about 6 on 8 cores. It took 79 s, and every task passed.

.. list-table::
   :header-rows: 1

   * - Job
     - ``prove``
     - ``split``
     - ``cover``
     - Job total
   * - ``ssn_credit``
     - PASS, 3 s
     - PASS, 4 s
     - PASS, 44 s
     - 45 s
   * - ``ssn_slots``
     - PASS, 4 s
     - PASS, 5 s
     - PASS, 32 s
     - 33 s

A planted fault in a copy of the RTL made each job fail. With the
induction's base case of 4 steps, every fault below but the last ended the
``prove`` task undecided, which fails the job, and a 40-step BMC run of the
same copy then showed the failure from reset.

.. list-table::
   :header-rows: 1

   * - Fault
     - Job
     - Failed at step
   * - Node returns a credit also at the confirmation of an updated seed
     - ``ssn_credit``
     - ``CreditsKept_A``, 23
   * - Node sets its CREDIT bit in every header
     - ``ssn_credit``
     - ``CreditsKept_A``, 4
   * - Tail drops node 1's CREDIT bit
     - ``ssn_credit``
     - ``CreditsKept_A``, 30
   * - Node writes a new seed into the head entry
     - ``ssn_credit``
     - ``FillAtTail_A``, 22
   * - Node turns a group request into an EMPTY slot
     - ``ssn_slots``
     - ``HeaderPassed_A``, 16
   * - Node fills an EMPTY slot reserved for another node
     - ``ssn_slots``
     - ``HeaderPassed_A``, 22
   * - Node sets the next node's CREDIT bit
     - ``ssn_slots``
     - ``CreditBits_A``, 28
   * - Host sends seven-word slots
     - ``ssn_slots``
     - ``HostWord_A``, 2, in the ``prove`` task

Concurrent copies
~~~~~~~~~~~~~~~~~

``dv/formal/kl_ssn_ring_sva.sv`` holds the properties as concurrent
assertions, and ``dv/ssn/tb/kl_ssn_bind_ring.sv`` binds them. The
strengthening assertions are not copied.

.. list-table::
   :header-rows: 1

   * - Module
     - Bound into
     - Properties
   * - ``kl_ssn_node_ring_sva``
     - every ``kl_ssn_node``
     - Slot start at the node's input, first bit, credit bits, header and
       body of every slot, seed buffer room, node credit count
   * - ``kl_ssn_host_ring_sva``
     - ``kl_ssn_host``
     - Slot start at the host's output and at the tail, host credit counts
   * - ``kl_ssn_credit_sva``
     - ``kl_ssn_top``
     - The credit sum of each of the eight nodes

The credit sum reads the host and every node, so it is bound into
``kl_ssn_top`` and reaches the nodes by name, written out for the eight
nodes of the reference configuration. The slot-start checks count the
cycles since reset as well as the phase, because in a ring of eight the
first header reaches nodes 5 to 7 and the tail more than six cycles after
reset. In simulation the engines are real, so the copies check the ring
with real transfers, real PENDING and real hand-overs.

``dv/ssn/tb.f`` lists both files, so every network test runs the copies,
and ``dv/unit/ssn_ring/run.sh`` compiles them into the ring bench, whose
host and node mutants therefore meet them too. The 25 tests of
``dv/tests/cases/ssn_regression.list`` (``KL_SSN_JOBS=2 bash dv/ssn/run.sh``)
and the 199 checks of the ring bench passed with the copies bound, and none
fired. The ring bench was also built three times with a planted fault in a
copy of the RTL. ``CreditsKept_A`` fired for a node that sets its CREDIT bit
in every header, ``HeaderPassed_A`` for a node that turns a group request
into an EMPTY slot, and ``OutputStart_A`` for a host that sends seven-word
slots, each before any check of the bench failed. The network testbench
was not built with a planted fault, because its build with the copies took
53 minutes with two jobs on the loaded machine (``KL_SSN_JOBS=2 bash
dv/ssn/run.sh``).

What the proofs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

* The ring has two nodes. Eight nodes are checked by the concurrent copies
  only.
* The engine is cut, and its side of the interface is assumed. The node's
  own assertions (``SeedUpdatePresented_A``, ``OneUpdated_A``,
  ``SeedFreeHeld_A``, ``UpdateFreeApart_A``, ``CmdStartPresented_A``,
  ``CmdDoneStarted_A``, ``RspHeld_A``, ``RspNotIdle_A``, ``IdleNoUpdated_A``)
  check it in simulation, and ``dv/unit/ssn_tdr`` tests the engine.
* The engine's responses are free, so ``ssn_slots`` shows that a filled slot
  carries the node's response register, not that the response is right.
* The host's scheduler, owed counts, errors and sink are outside these
  proofs, apart from the slot starts and the credit count.
* The tail returns a credit in the cycle in which the host's word counter
  reads N modulo 6, and the host decides at word 5. A SEED decision and a
  credit return therefore never fall in one cycle in a ring of two or of
  eight nodes (only five nodes would reach it), so the proofs do not cover
  that case and the host's cover ``CreditAndTakeTogether_C`` cannot be hit
  in ``kl_ssn_top``.

TDR engine and response-order proofs
------------------------------------

Two SymbiYosys jobs prove what the engine drives into an LBIST instance and
what a node does with the engine's responses. They run with the other proofs
in ``make formal``, and you run them alone with::

    python3 scripts/run_formal.py 'ssn_tdr*' 'ssn_order*'

Both are unbounded proofs by k-induction with ``smtbmc`` and Bitwuzla, at an
induction depth of 4. The network package keeps its product sizes (64-bit
TDRs, 16-bit wait limit, 8-bit GAP, 7-bit read counter), so the proofs cover
every WAIT_LIMIT, GAP, COLLECT range and job. Every harness starts in reset
and makes its resets as ``kl_ssn_top`` does, ``rst_ni`` through
``kl_rst_sync`` for the units and through the ``kl_sync`` without a reset
for the port flops, with ``test_en_i`` tied to 0.

.. list-table::
   :header-rows: 1

   * - Job
     - Harness and free inputs
     - Assumptions
   * - ``ssn_tdr``, task ``transfer``
     - ``kl_ssn_tdr`` on one clock. ``rst_ni``, ``ssn_en_i``, ``hold_i``,
       ``rsp_ready_i``, the settings, ``chip_i`` and ``inst_tdo_i`` free at
       every cycle
     - The node's job contract: a presented job stays until
       ``seed_update_o``, ``cmd_start_o`` or a ``seed_free_o`` with no seed
       updated, and changes otherwise only while ``hold_i`` and ``idle_o``
       are high, the rule that ``kl_ssn_node`` follows
   * - ``ssn_tdr``, task ``edges``
     - The same engine with ``multiclock on``. ``tck_i``, ``rst_ni`` and
       every other input free at each solver step, so the network reset can
       fall anywhere between two edges
     - None
   * - ``ssn_order``
     - ``kl_ssn_node`` (index 1, group 0) with its engine, ``ring_i``,
       ``ssn_en_i``, ``chip_i`` and ``inst_tdo_i`` free
     - A header every six words once the first has come, and no response
       slot arriving with the node's own address

The job contract of ``transfer`` is stricter than the ``job_i`` row of the
unit interfaces page, which lets the node change the job whenever
``idle_o`` is high. That row alone is not enough: a node that changes the
job on the edge that starts a transfer makes the engine load the new job
into a transfer chosen for the old one, and a bounded run with that rule
reaches an access Update-DR, in cycle 70, built from a presented seed. The
paragraph on edge counts in the same page states the stricter rule.

The ring input of ``ssn_order`` is otherwise free: seeds without credits,
commands while one is held and unknown kinds all reach the node, so the
order holds whatever the host sends.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Job
     - Property
   * - ``ssn_tdr`` (``transfer``)
     - While the node has the port, a transfer is one capture edge with
       exactly one select, 64 shift edges of the same TDR without a break,
       and an update of the same TDR or none on the next edge. No shift or
       update comes outside a transfer.
   * -
     - An Update-DR comes only after the capture of its transfer showed
       PENDING = 0 on ``inst_tdo_i`` (status bit 0 for the seed TDR, bit 32
       for the access TDR), and for a seed a level below 64 (bit 9).
   * -
     - The 64 bits shifted in before a seed update are the presented seed. An
       access update carries VALID, WRITE for a WRITE, the register address
       of a WRITE or READ, the data of a WRITE, and a golden-table word
       address for a COLLECT.
   * -
     - A capture comes at least GAP edges (1 for a GAP of 0) after the edge
       that ended the last transfer.
   * -
     - After an update, every capture is of the same TDR until a capture of
       it shows PENDING = 0 or the engine gives the item up at its wait
       limit.
   * -
     - The port select changes only between transfers, never while an
       updated item waits for that capture, and only with the port flops at
       0 in that cycle and the one before. While the chip TAP has the port,
       the engine's port flops are 0.
   * -
     - A response that waits for ``rsp_ready_i`` stays valid and unchanged
       until the node takes it.
   * - ``ssn_tdr`` (``edges``)
     - ``inst_o`` changes only at rising edges of ``tck_i``, apart from
       following ``chip_i`` while the chip TAP has the port.
   * -
     - From the first rising edge that samples the network reset until the
       reset ends, ``inst_o`` is ``chip_i`` and the port flops and the port
       select are 0.
   * - ``ssn_order``
     - The node takes a response (from the engine, or its own CONFIG and
       FLUSH answers) only once the last one has left, so none is
       overwritten.
   * -
     - A response slot with the node's address leaves only while a response
       is held and none is being sent. It carries the held response's kind,
       tag and four data words, an engine ERROR with the node's index as
       ADDR, and the CREDIT bits of the header it replaced. Slots leave in
       the order the responses were taken.
   * -
     - A held response fills the first free EMPTY slot, EMPTY slot reserved
       for the node or request to the node whose header reaches the node.

The induction needs strengthening assertions that tie the harness's
transfer follower to the engine (phase, step, the captured status bits in
the shift register, the loaded word, the gap countdown and the items in
flight) and the response follower to the node (word position, response
register, slot in progress). They are asserted like the properties, so a
wrong one fails the proof rather than weakening it.

Each proof was run once against a copy of the RTL with a deliberate fault,
and failed:

.. list-table::
   :header-rows: 1

   * - Job
     - Fault in the copy
     - Result
   * - ``ssn_tdr`` (``transfer``)
     - The engine updates without checking PENDING
     - Induction fails. A bounded run of 80 cycles reaches an update in
       cycle 70 after a capture that showed PENDING = 1
   * - ``ssn_tdr`` (``edges``)
     - The port flops take ``rst_ni`` as an asynchronous reset
     - Induction fails. A bounded run finds ``inst_o`` changing between two
       edges at solver step 8
   * - ``ssn_order``
     - CONFIG and FLUSH write the response register while it is full
     - Induction fails. A bounded run finds a FLUSH answer written over a
       held response in cycle 15

Cover runs, which ``make formal`` does not repeat, reached a seed update, a
WRITE update and a COLLECT update in cycle 70 and the confirming capture of
a seed in cycle 71 of ``transfer``, and an engine response leaving in a slot
in cycle 76 of ``ssn_order``. With ``python3 scripts/run_formal.py -j 2``
both jobs passed in 6 s on the shared build machine.

Concurrent copies
~~~~~~~~~~~~~~~~~

``dv/formal/kl_ssn_tdr_sva.sv`` holds the same properties as concurrent
assertions: ``kl_ssn_tdr_sva`` for the engine, including a check of the
node's job contract that the ``transfer`` task assumes, and
``kl_ssn_order_sva`` for the node. ``dv/ssn/tb/kl_ssn_bind_tdr.sv`` binds
the engine module into every ``kl_ssn_tdr`` of the network testbench and
into the engine bench, and ``dv/ssn/tb/kl_ssn_bind_order.sv`` binds the node
module into every ``kl_ssn_node`` of the network testbench. The check that the port moves only at rising edges is
clocked by a signal that toggles at every edge of ``tck_i`` and every fall
of ``rst_ni``, so a change between two of them fails it.

With the copies bound, ``dv/ssn/run.sh`` passed all 25 tests of
``ssn_regression.list`` and the engine bench passed its 938 checks. The
engine faults of the table above, built into the engine bench, stop it at
``UpdateClear_A`` and at ``PortOnEdges_A``.

What the proofs leave out:

* How long the engine waits and re-captures before it gives up, the
  responses it makes and the hand-over bound. The engine bench checks
  those.
* The gap after a network reset. The reset cuts every transfer, and the
  first capture after it may come sooner than GAP edges after the last
  update.
* The job contract of the node is assumed in ``transfer`` and checked in
  simulation only.
* ``ssn_order`` starts at the engine's handshake. That the host offers a
  slot in time is part of the ring proofs.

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
     - 28 of 29
     - 58 of 58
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
     - 117 of 118 (99.2%)
     - 255 of 256 (99.6%)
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

Gate-level runs
---------------

``make gls-ssn`` runs the flat netlist of ``kl_ssn_top``
(``build/syn/kl_ssn_top_flat/results/asap7/kl_ssn_top/base/1_2_yosys.v``),
which ``make synth-ssn`` synthesizes after its hierarchical run. ``make gls``
runs it after the LBIST and memory BIST blocks, and every block runs even
when an earlier one fails. The script ``dv/gls/run_ssn.sh`` runs
``make synth-ssn`` first when the netlist is missing or when a file of
``rtl/kl_ssn_rtl.f``, a header in ``rtl/`` or ``syn/config.mk`` is newer
than the netlist. The target is not part of ``make ci``, because the
Verilator build took 54 minutes with two jobs on a shared machine, most of
it in the one C++ file that holds the tests. A rerun on the same netlist and
testbench reuses the build and took 68 s. You set the build jobs with
``KL_JOBS`` (2 by default) and the test with ``KL_GLS_SSN_TEST``.

Test on the netlist
~~~~~~~~~~~~~~~~~~~

The network testbench is built with Verilator on the netlist in place of
the network RTL. The eight LBIST instances around it stay RTL, compiled from
``rtl/kl_rtl.f`` with their assertions, and of ``rtl/kl_ssn_rtl.f`` only
``kl_ssn_pkg`` is compiled, because the testbench imports it. The cells are
those of the LBIST gate-level run: flops and clock gate from
``dv/gls/kl_gls_cells.v``, every other cell from the PDK models.

Every file named ``kl_ssn_bind_*.sv`` is dropped from ``dv/ssn/tb.f``,
because such files bind assertions into network modules that the flat
netlist does not have. The build defines ``KL_SSN_GATE_LEVEL``, which leaves
out the two places where the tests read ``u_dut.ring[0]``: the log of the
host's output slots in the stream tests and the first-header check of a
network reset release. It does not define ``KL_GATE_LEVEL``, because that
would also drop the proof copies bound into the LBIST RTL.

The test is ``deterministic_all``. Every node takes four seeds, register
writes and reads by node and by group, STATUS polls and a COLLECT, and the
run results are right only when every seed has arrived whole. Each instance
runs in dump mode, and every interval signature comes back in a SIGNATURE
response that is compared with the LBIST model. ``smoke`` sends no seed, and
``host_registers`` seeds only node 6.

The test starts from zeros (``+verilator+rand+reset+0``) rather than from a
random state. With ``+verilator+rand+reset+2`` the random history of the
LBIST assertions fails ``ReleaseAfterTwoEdges_A`` of ``kl_rst_sync`` in
instance 0 on the first core clock edge (1.176 ns), before any reset. From
zeros every flop of the netlist with an asynchronous reset still starts at
1, because its model stores QN. The host's netlist then drives
``sink_valid_o`` before the first network reset, so the sink monitor checks
the sink only after that reset, as the LBIST BFMs do.

Reset from X
~~~~~~~~~~~~

The harness ``kl_ssn_gls_xtb`` in ``dv/gls`` runs the netlist in Icarus with
every PDK model, the sequential ones included. Nothing has an initial value,
so every flop starts at X. The harness runs ``tck_i`` at 50 MHz and holds
``test_en_i``, ``ssn_en_i`` and ``src_valid_i`` low. It drives the chip TAP
side with a fixed pattern (``chip_tdi_i`` and ``chip_shift_dr_i`` high,
``chip_sel_access_i`` 0xA5, ``chip_sel_seed_i`` 0x3C) and ``inst_tdo_i``
with 0x96. It leaves ``rst_ni`` at X for 4 cycles, asserts it between two
edges, holds it for 40 cycles and releases it. The harness connects
``kl_ssn_top`` with ``.*``, so a new port stops the build until the harness
has a signal of that name.

At each point below every output port of ``kl_ssn_top`` is printed and
checked. A check fails on X or Z in any bit, or on a value other than the
expected one. ``sink_first_o`` and ``sink_data_o`` only have to be known
while ``sink_valid_o`` is low, because the specification gives them no value
there.

.. list-table::
   :header-rows: 1

   * - Point
     - Expected
   * - Reset asserted, 0.5 ns later and before a ``tck_i`` edge
     - ``src_ready_o``, ``sink_valid_o`` and ``err_o`` 0, ``chip_tdo_o``
       equal to ``inst_tdo_i``. The ``inst_`` outputs are only printed
   * - 1 ns after the first edge in reset
     - As above, and each ``inst_`` output equal to its ``chip_`` input
   * - Chip TAP side and ``inst_tdo_i`` inverted between two edges
     - The same, the ``inst_`` outputs and ``chip_tdo_o`` following at once
   * - Reset held for 40 cycles
     - The same
   * - First 6 edges after the release
     - No output bit unknown, ``src_ready_o`` first high on the third edge
   * - 6 cycles after the release
     - ``src_ready_o`` 1, the rest as in reset
   * - READ of the host's ID, FLAGS and CREDITS, CONFIG of GAP (8) on node 0
       and of WAIT_LIMIT (4096) on node 7, one at a time
     - Each answered by one RESULT, compared word by word: 0x4B530102, 0,
       0xAAAA, 8 and 4096. ``sink_valid_o`` is high for its six words and
       ``sink_first_o`` on the header only
   * - After the requests
     - As 6 cycles after the release
   * - ``ssn_en_i`` high for 4 cycles
     - Every ``inst_`` output 0, from the nodes' own idle port flops
   * - ``ssn_en_i`` low for 4 cycles
     - The ``inst_`` outputs equal to the ``chip_`` inputs again

The harness also prints how many output bits are unknown before the reset
(68 of 76 in the run below), which shows that the run starts from X. It ends
with ``gls_ssn_xtb: N passed, M failed``, and a run without that line fails.

Results
~~~~~~~

``make gls-ssn`` fails when a step cannot run: a missing tool, cell model or
testbench file, a synthesis that leaves no netlist, a build error, a
time-out (3,000 s for the test, 300 s for the harness) or a run that ends
without its summary. The figures below come from ``make synth-ssn`` and
``make gls-ssn`` on the netlist of this release.

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Time
   * - ``make synth-ssn``, hierarchical and flat
     - Flat netlist of 26,845 cells, hierarchical run unchanged at 28,939
     - 338 s
   * - ``deterministic_all`` on the netlist, Verilator
     - TEST PASSED, 317 responses checked, 280 slots sent, 15,613 TCK
       cycles
     - 3,253 s to build, 51 s to run
   * - Reset from X, Icarus
     - 97 passed, 0 failed
     - 12 s

These runs leave some things unchecked. Both simulators run at zero delay
and no SDF is annotated, so timing is checked only by the static timing of
``make synth-ssn``. The netlist carries none of the network's RTL assertions
and none of the bind files, so only the model, the monitors and the LBIST
instances check it. Only one test runs on the netlist, and the host's output
slots are not logged there. The harness sends no seed and drives no TDR
transfer, because no LBIST instance is attached to it, so the ``inst_``
outputs are seen idle and at the chip TAP only.
