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
