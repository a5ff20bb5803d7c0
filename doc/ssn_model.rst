Streaming-scan network protocol models
======================================

The slot protocol of kl_ssn is checked in two Rumur models before its RTL is
trusted. ``formal/model/kl_ssn_messages.m`` follows whole slots and requests
through a host and two nodes and checks that nothing is lost, duplicated,
reordered or left waiting. ``formal/model/kl_ssn_head_tail.m`` follows the
host's decision and tail cycle by cycle and checks the credit and owed
counters and the reserved-slot schedule. Both are written at the smallest
size at which requests collide, and both follow the streaming-scan network
interface specification.

Running the models
------------------

You run both models with::

   scripts/run_model.sh

The script writes each checker to ``build/model/<model>.c``, compiles it
with ``cc -O2 -mcx16``, and runs it for at most 300 s with the log in
``build/model/<model>.log``. It prints one line for each model with its
result and state count. It exits non-zero if rumur is missing, a checker
does not compile, a model finds an error or a run reaches its limit. Rumur
is the Debian package ``rumur``. Deadlock detection is on in the ``stuck``
mode, and states are not packed, which is faster at this size.

An error ends the run at once and the log holds the trace, one rule firing
at a time with the state fields that changed.

Message model
-------------

The ring holds a host, node 0, node 1 and the tail, and the slots move
between them as whole messages. Both nodes form one group, so a request can
name node 0, node 1 or the group. The source sends up to three requests of
its own choosing, each a SEED, a COLLECT that owes two responses, a CONFIG
or a FLUSH. Each carries its source sequence number, which also stands for
the seed's tag.

The host holds the two-slot buffer, one seed credit and an owed count for
each node, and the round-robin pointer. At each decision it sends a free
EMPTY slot, a reserved EMPTY slot for the next owing node, the head slot if
its credits or owed counts allow it, or, when the head cannot go, an ERROR
HOST_TIMEOUT in its place. The EMPTY slots may go at any decision, which
covers the frame positions without counting them, and the refusal stands
for the host's wait limit.

A node holds one seed entry, one command, the arrival order of the two, one
response and the credits it has to return. At a header it stores a request
addressed to it or to its group, puts its ready response into a free EMPTY
slot, an EMPTY slot reserved for it or a request slot addressed to it, and
sets its credit bit.

The Update-DR of a seed frees its entry, and the node owes its credit from
then on. The engine keeps the updated seed apart from the entry until it
confirms it as delivered, as SEED_LOST or, when PENDING stays set past the
wait limit, as SEED_TIMEOUT. In between, the instance has taken the seed or
dropped it at its crossing. The engine updates the next seed only after the
confirmation, but a second seed can reach the entry while the first waits.
A seed that is never updated can also end with SEED_TIMEOUT, which covers a
full TAP seed FIFO, once no updated seed waits. The engine takes no command
while it holds an updated seed. A COLLECT gives two SIGNATURE responses.
CONFIG and FLUSH are answered by the node. FLUSH has the engine confirm an
updated seed first, then drops a seed that arrived before it with
SEED_FLUSHED and answers with a RESULT.

The models were first written for an older rule, under which a seed kept its
entry and its credit until the confirmation. Returning the credit at the
update is what lets a second seed arrive while the first is unconfirmed, and
the checks on the engine's updated seed were added with it.

The tail adds the credit bits to the host's counters, takes one from the
owed count for each RESULT and SIGNATURE, and records every response that
reaches the sink.

The model checks these properties:

.. list-table::
   :header-rows: 1

   * - Property
     - Where it is checked
   * - The seed entry, command register and host buffer never overflow, and
       no node receives a command while it holds one
     - At the node and the source
   * - Every seed ends exactly once, as delivered, SEED_LOST, SEED_TIMEOUT,
       SEED_FLUSHED or HOST_TIMEOUT, for every node it addressed
     - At confirmation and at the sink
   * - Until it ends, a seed is in exactly one place for each node it
       addresses: the host buffer, a slot, the node's entry, the engine or a
       response
     - Invariant
   * - The engine holds at most one updated seed
     - Invariant
   * - Every command gets exactly its owed responses, of the right kind,
       from the nodes it addressed, or one HOST_TIMEOUT
     - At the sink, and when the network is quiet
   * - The responses of each node reach the sink in request order, and the
       host's own ERRORs are in order among themselves
     - At the sink
   * - Each instance takes its seeds in order
     - At confirmation
   * - No single-node request reaches the tail (ERROR STRAY)
     - At the tail
   * - Credits are conserved. The host's counter, the credit bits in
       flight, the credits a node has to return, the seeds on their way to
       the node and the seed in its entry make one for each node. The
       engine's updated seed holds no credit
     - Invariant
   * - The owed count of each node equals the responses still to come from
       it
     - Invariant
   * - From every reachable state the network can answer every request and
       go quiet
     - Liveness

The liveness property asks only that some continuation answers everything,
so it rules out a stuck state with work pending but not a fair schedule that
starves a node.

Head and tail model
-------------------

This model steps ``tck_i`` one edge at a time for a host and two nodes in
one group. A slot leaves every six cycles, node 0 sees its header in the
cycle it leaves, node 1 four cycles later and the tail eleven cycles later.
The tail therefore meets the second decision after the header left, so a
credit or response arriving at the tail meets a decision in the same cycle,
and two headers are in flight at once as in the eight-node ring.

The decision is taken in the cycle of word 5 and reads the credit and owed
counters as they stood at the start of that cycle. The tail writes the same
counters on the same edge, and both changes of one counter apply. There is
no bypass from tail to decision. The frame position counts slots modulo 16,
with position 15 a free EMPTY slot and positions 3, 7 and 11 reserved round
robin while any node owes. Each node has two seed credits. The source puts a
SEED or a COLLECT that owes two responses, to either node or the group, into
the head slot whenever it is empty, and the host may refuse a head slot that
cannot go. At each header a node may free one seed, returns one credit and
may put one owed response into a slot it is allowed to use. A free stands
for the seed's update or for a timeout without one.

The engine's updated seed is left out of this model, because it holds no
credit and a free at any header already covers every wait for its
confirmation. A version that kept it, with the next update waiting for the
confirmation, passed 8.5 million states without finishing in 300 s.

The model checks that no credit counter goes below 0 or above 2, that no
owed count goes below 0, that a SEED leaves only with a credit read at its
decision, that a command never goes to a node with a response outstanding
anywhere in the ring, that the seed buffer never overflows, and that an
owing node is passed over by fewer than two reserved slots (fewer than 8
with eight nodes). Credits and owed counts are also checked for
conservation as in the message model.

Only the cycles with a header at a node or a decision are stored, because
nothing changes in the three cycles between. The rules still apply every
edge in turn.

Size and run time
-----------------

The figures were measured with 8 threads on a machine shared with other
jobs, which accounts for the spread. About 75 s of the message model's time
is its liveness check, which runs on one thread.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Run time
   * - ``kl_ssn_messages``
     - 6,339,820
     - 16,598,094
     - 127 s to 225 s
   * - ``kl_ssn_head_tail``
     - 2,616,510
     - 17,736,448
     - 51 s to 100 s

The message model with two slots in flight between head and tail did not
finish in five minutes (more than 17 million states), so it keeps one, as
in a real two-node ring, where the tail sees each header before the next
decision. The stale counters of a longer ring are covered by the head and
tail model.

Results
-------

Neither model finds an error against the specification as written. Two
counterexamples came out of checks that go beyond it, and both are worth a
top-level test.

**A SEED arriving behind a FLUSH.** The specification says that FLUSH drops
every other seed the node holds, without saying which. If the node also
drops a seed that arrived after the FLUSH, responses leave out of order. The
trace has two requests. The source sends a FLUSH to node 1, then a SEED to
node 1. The FLUSH goes, and the SEED follows while node 1 still holds the
FLUSH (in the RTL it waits for ``idle_o``). Node 1 drops the new seed with
ERROR SEED_FLUSHED and then answers the FLUSH with a RESULT, so the sink
sees the answer to the second request ahead of the first. The models take
the rule that serves every command, that a seed arriving after a command
waits until the command has finished, and drop only seeds that arrived
before the FLUSH. The test sends a FLUSH and a SEED to one node back to
back, with the node's engine busy on an earlier seed. It expects the
earlier seed confirmed, a RESULT with a count of 0, and then the new seed
delivered.

**SEED_TIMEOUT after an update.** A seed that times out while its
confirmation waits may already be in the instance. The trace has one SEED
to node 1. The engine updates it, the instance takes it, and PENDING stays
set past the node's wait limit, so the sink shows ERROR SEED_TIMEOUT while
TAP_SEED_COUNT has gone up by one. The specification answers this, because
the engine never sends the seed again and the tester resynchronizes from
TAP_SEED_COUNT. The models therefore count SEED_TIMEOUT as the seed's one
outcome. The test sets WAIT_LIMIT of one node low, holds PENDING of its
seed TDR after an update, and expects SEED_TIMEOUT with the instance's seed
count one higher.

The checks were also tried against altered models to see that they can
fail. A host that ignores the owed count sends a command to an owing node,
a round-robin pointer that never moves passes an owing node over, a FLUSH
that drops later seeds breaks the response order, and a check that a
timed-out seed never reached its instance fails as described above.

Three alterations test the seed rule. An engine that may update a seed
while another awaits confirmation breaks the one-updated-seed invariant.
The trace sends two SEEDs to node 0. The first is updated, its credit
returns in the next EMPTY slot, the second goes, and node 0 updates it
before the first is confirmed. A timeout that leaves the updated seed in the
engine breaks the one-place invariant right after one SEED is updated and
timed out. A node that returns the credit at the confirmation, as in the
older rule, breaks credit conservation at the first update.

Decisions
---------

These rules are not stated in the specification and were chosen for the
models:

* FLUSH drops only the seeds that arrived before it. A seed that arrives
  later waits behind the FLUSH like a seed behind any command.
* A seed that has not been updated may still end with SEED_TIMEOUT while a
  FLUSH waits for the engine, because the transfer in progress completes and
  its wait count can reach the limit. Either way the seed has one outcome.
* For the same reason, a seed that arrived before a FLUSH may be updated
  while the FLUSH waits, and the engine then confirms it before the FLUSH
  goes on.
* A seed that was never updated times out only when no updated seed waits.
  The transfer that times out an updated seed and the next seed with it is
  taken as two steps, one for each seed.
* A node puts its ready response into the request slot addressed to it
  before it stores the request, so a response never answers the request in
  the same slot.
* Seed ERRORs do not change the owed count. Only RESULT and SIGNATURE do.
* In the head and tail model a node frees at most one seed and puts at most
  one response per passing header, because a seed transfer takes at least 66
  cycles and a header passes every six.
* The source may stop at any time, so every request it sent must be
  answered, not a fixed number.

What the models leave out
-------------------------

The models cover the slot protocol only. They leave out these parts of the
specification, which the RTL tests must cover:

* ``ssn_en_i`` and the port hand-over, the network reset and the resets of
  an instance
* source framing, the host registers, UNKNOWN_KIND and BAD_ADDRESS
* WRITE and READ, which take the COLLECT path with one response, and the
  data, tags and result codes of every slot
* the second seed credit in the message model, where each node has one
* the engine's own response output. The engine writes straight into the
  node's response register
* the engine's updated seed in the head and tail model
* the wait limits as cycle counts, and the 48-slot bound on reserved slots
* more than two nodes, and fair schedules, so no bound on how long a node
  waits for a free EMPTY slot
