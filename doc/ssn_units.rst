Streaming-scan network unit interfaces
======================================

kl_ssn is three units joined in ``kl_ssn_top``: the host, one node per LBIST
instance, and the TDR engine inside each node. ``kl_ssn_top`` holds the
reset synchronizers and the ring wiring. Types come from ``kl_ssn_pkg``. This
page gives the signals between the units and the timing that each side may
rely on. The behaviour at the ports is in the streaming-scan network
interface specification.

Every unit runs on ``tck_i``. The host, the nodes and the engines take the
network reset ``rst_ni`` released through ``kl_rst_sync``. The flops that
drive an instance's TDR port and the port select also take ``tdr_rst_n``, a
synchronous reset made in ``kl_ssn_top`` by passing ``rst_ni`` through a
``kl_sync`` whose own reset is tied off, so it is asserted and released on
edges of ``tck_i``. ``test_en_i`` bypasses both.

A signal *registered at edge k* is high in cycle *k*, the cycle that begins
at edge *k*. A *pulse* is high for one cycle.

Ring
----

Each unit drives the ring word of its output from a flop
(``kl_ssn_word_t``, 16 data bits and the first bit) and reads the word at its
input, which is the previous unit's flop. The host's ``ring_o`` feeds node 0,
node *k* feeds node *k* + 1, and node *N* - 1 feeds the host's ``ring_i``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameters
     - Ports besides ``tck_i``, ``rst_ni``
   * - ``kl_ssn_host``
     - ``NumNodes`` (1 to 8), ``NodeGroups`` (group of each node)
     - ``src_valid_i``, ``src_first_i``, ``src_data_i``, ``src_ready_o``,
       ``sink_valid_o``, ``sink_first_o``, ``sink_data_o``, ``err_o``,
       ``ring_o``, ``ring_i``
   * - ``kl_ssn_node``
     - ``NodeIndex``, ``NodeGroup``
     - ``tdr_rst_ni``, ``ssn_en_i``, ``ring_i``, ``ring_o``, ``chip_i``
       (``kl_ssn_tdr_port_t``, the chip TAP side with this instance's
       selects), ``inst_o`` (``kl_ssn_tdr_port_t``), ``inst_tdo_i``
   * - ``kl_ssn_tdr``
     - none
     - see below

The host may split its source assembly into a unit of its own,
``kl_ssn_host_src``. ``chip_tdo_o`` is a wire from ``inst_tdo_i`` in
``kl_ssn_top``.

Node and TDR engine
-------------------

The node keeps the seed buffer, the command register, the arrival order, the
response register, the credits to return and the settings. It gives the
engine one job at a time and receives the engine's responses. CONFIG and
FLUSH never reach the engine: the node asks the engine to stop at its next
boundary with ``hold_i``, waits for ``idle_o`` and does the work itself.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir at engine
     - Meaning
   * - ``job_valid_i``, ``job_i`` (``kl_ssn_job_t``)
     - in
     - The next seed (the oldest seed not yet updated) or the next WRITE,
       READ or COLLECT, in arrival order. Held stable until the engine
       consumes it with ``seed_update_o``, ``cmd_start_o`` or a
       ``seed_free_o`` while no seed is updated, and changed otherwise only
       while ``hold_i`` and ``idle_o`` are both high. An engine that sees the
       job change while only ``idle_o`` is high can build an access update
       from a presented seed
   * - ``seed_update_o``
     - out
     - Pulse at the Update-DR of the presented seed. The node frees its
       entry, owes one credit more and presents the next job. The engine
       keeps the seed's sequence number until the confirmation
   * - ``seed_free_o``
     - out
     - Pulse: a seed has left the engine. That is the updated seed after its
       confirmation (delivered, lost or timed out), which the node only
       notes, or, when no seed is updated, the presented seed after its
       timeout, whose entry the node frees with one credit more
   * - ``cmd_start_o``
     - out
     - Pulse: the engine has handed over the last response of the presented
       command and no longer reads ``job_i``. The engine keeps no copy of a
       command, so the node presents it until then
   * - ``cmd_done_o``
     - out
     - Pulse in the cycle after ``cmd_start_o``. The node frees the command
       register
   * - ``rsp_valid_o``, ``rsp_o`` (``kl_ssn_rsp_t``), ``rsp_ready_i``
     - out, out, in
     - A response moves on an edge with both high. The engine makes RESULT,
       SIGNATURE and its seed ERRORs (SEED_LOST, SEED_TIMEOUT with the
       seed's sequence number) and starts no transfer while one waits
   * - ``hold_i``
     - in
     - Stop at the next boundary: complete the transfer in progress,
       confirm an updated seed, take no job
   * - ``idle_o``
     - out
     - No transfer in progress, no seed updated and unconfirmed, no command
       taken, no response waiting
   * - ``ssn_en_i``
     - in
     - Network on. The engine hands the port over only with no transfer in
       progress, no seed updated and unconfirmed and no read waiting for its
       result, so a COLLECT can pause between reads. It takes the port back
       on the first edge at which it samples ``ssn_en_i`` high
   * - ``wait_limit_i``, ``gap_i``
     - in
     - Node settings. They change only while ``idle_o`` is high
   * - ``chip_i``, ``inst_o``, ``inst_tdo_i``
     - in, out, in
     - The instance's port. ``inst_o`` is ``chip_i`` while the chip TAP has
       the port, and the engine's flops otherwise
   * - ``tdr_rst_ni``
     - in
     - Synchronous reset of the port flops and the port select

Counting edges from a transfer's capture edge C, the shift edges are C + 1
to C + 64 and the update edge is C + 65, with ``seed_update_o`` high in the
cycle in which ``update_dr`` is driven. A RESULT or SIGNATURE is registered
at C + 53, a seed confirmation (``seed_free_o`` with its SEED_LOST, if any)
at C + 54, and the timeout of a seed that was never updated at C + 55.
``seed_update_o`` and ``seed_free_o`` never fall in one cycle. The engine
reads the job at the edge that decides to start a transfer, and the job must
stay the same until its capture edge, which the node meets by changing the
presented job only under ``hold_i`` or after a consuming pulse.

The node's ``rsp_ready_i`` is high while its response register is empty and
no CONFIG or FLUSH of its own is writing it. A response the node takes at
edge *k* can fill a slot whose header reaches the node's input in cycle *k*
or later.

Host
----

The host is one unit, optionally with its source assembly split off. Its
scheduler decides in the cycle of word 5 of the slot on the ring output and
reads the counters from flops. The tail writes the same counters from its
input word in the same cycle. Both changes of one counter on one edge apply.
The owed count of a node never goes below zero and the credit count never
above two, which assertions check.
