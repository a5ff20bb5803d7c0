Streaming-scan network interface specification
==============================================

kl_ssn carries seeds from a tester to every LBIST instance of the SoC and
brings back their results and interval signatures. It is one 16-bit ring on
the test clock. The host takes slots from the tester's source port, sends a
slot into the ring every six cycles, and passes every response that comes
back to the sink port. A node beside each LBIST instance drives that
instance's two TDRs in place of the chip TAP, so every instance takes seeds
at the rate of its own TDR, all at once. kl_ssn is used without the memory
BIST block and does not change the LBIST block. This part specifies what you
see at the ports of the reference configuration ``kl_ssn_top`` and in the
slots, and every number that a testbench needs. The shared definitions are in
``rtl/kl_ssn_pkg.sv`` and the slot encodings and host registers in
``sw/kl_ssn.h``.

::

     source (16 b, first, valid/ready)               sink (16 b, first, valid)
           |                                                 ^
      +----v------------------ kl_ssn_host ------------------+----+
      | framing, two-slot buffer, credits,    tail: credits,      |
      | owed responses, slot scheduler,       responses, strays   |
      | host registers, wait limit, err_o                         |
      +----+-------------------------------------------------^----+
           | ring: 16-bit word and first bit, one register a hop  |
           v                                                      |
      +---------+    +---------+            +---------+           |
      | node 0  |--->| node 1  |--- ... --->| node 7  |-----------+
      +---------+    +---------+            +---------+
        |  ^  TDR port of LBIST instance 0
        |  +-- chip TAP side of the same port (bypass while the network is off)

Overview of operation
---------------------

The tester streams slots into the source port in the order it wants them
served. Each slot is six words: a header, a tag and four data words. A SEED
slot carries one 64-bit seed and the tester's sequence number. A WRITE or
READ slot performs one register access of the addressed LBIST instance
through its access TDR. A COLLECT slot reads the interval signatures that a
dump-mode run left in an instance's golden table. A CONFIG slot sets a node
and a FLUSH slot drops the seeds a node holds. A request names one node, a
group of nodes or the host.

Each node holds two seeds. The host keeps two seed credits for each node and
sends a SEED only when every addressed node has a credit. The node returns
the credit in the header of a passing slot once the seed has been updated
into its instance, or was dropped. A node takes one command at a time, and the host
sends the next command to a node only after every response owed for the
last one has come back.

Responses travel in empty slots. The host sends an EMPTY slot whenever it
has no request ready, and it inserts EMPTY slots on a fixed schedule, some
reserved for nodes that owe responses, so that every node's responses get
out however busy the ring is. The sink port shows every response slot that
reaches the end of the ring.

Ports
-----

Every port belongs to ``tck_i``. The node count *N* of ``kl_ssn_top`` is 8.
Bit *k* of a per-node port belongs to node *k* and its LBIST instance.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``tck_i``
     - in
     - 1
     - Test clock, 50 MHz, free-running while the network is in use
   * - ``rst_ni``
     - in
     - 1
     - Network reset, asynchronous, active low
   * - ``test_en_i``
     - in
     - 1
     - Test enable, static. High only while the SoC scans the flops of the
       block, when it bypasses the reset synchronizers
   * - ``ssn_en_i``
     - in
     - 1
     - Network on, from the chip instruction register
   * - ``src_valid_i``
     - in
     - 1
     - Source word valid
   * - ``src_first_i``
     - in
     - 1
     - Source word is the first of a slot
   * - ``src_data_i``
     - in
     - 16
     - Source word
   * - ``src_ready_o``
     - out
     - 1
     - The host takes the source word on this edge
   * - ``sink_valid_o``
     - out
     - 1
     - Sink word valid, high for the six words of every response slot
   * - ``sink_first_o``
     - out
     - 1
     - Sink word is the header of a response slot. Ignore it and
       ``sink_data_o`` while ``sink_valid_o`` is low
   * - ``sink_data_o``
     - out
     - 16
     - Sink word
   * - ``err_o``
     - out
     - 1
     - Any sticky host flag is set
   * - ``chip_tdi_i``
     - in
     - 1
     - Chip TAP data, shared by every instance
   * - ``chip_capture_dr_i``, ``chip_shift_dr_i``, ``chip_update_dr_i``
     - in
     - 1
     - Chip TAP state decodes, shared by every instance
   * - ``chip_sel_access_i``, ``chip_sel_seed_i``
     - in
     - N
     - Chip TAP selects of each instance's access and seed TDR
   * - ``chip_tdo_o``
     - out
     - N
     - TDO of each instance, passed to the chip TAP at all times
   * - ``inst_tdi_o``
     - out
     - N
     - TDI into each instance
   * - ``inst_capture_dr_o``, ``inst_shift_dr_o``, ``inst_update_dr_o``
     - out
     - N
     - TAP state decodes into each instance
   * - ``inst_sel_access_o``, ``inst_sel_seed_o``
     - out
     - N
     - TDR selects into each instance
   * - ``inst_tdo_i``
     - in
     - N
     - TDO of each instance

The ``inst_`` outputs of node *k* connect to the TAP group of LBIST instance
*k* (``tdi_i``, ``tap_capture_dr_i``, ``tap_shift_dr_i``,
``tap_update_dr_i``, ``tap_sel_access_i``, ``tap_sel_seed_i``), and its
``tdo_o`` returns on ``inst_tdo_i[k]``. While node *k* has its port, the
``inst_`` outputs come from flops of the node. While the chip TAP has it,
they are the ``chip_`` inputs, with ``chip_sel_access_i[k]`` and
``chip_sel_seed_i[k]`` as the selects. The port select is a flop on
``tck_i``, so the ``inst_`` outputs change only after rising edges of
``tck_i`` as long as the chip TAP inputs do.

Clock, reset and enable
-----------------------

Everything runs on ``tck_i``. There is no clock crossing in the network,
because each LBIST instance carries its TDR commands and seeds into its own
core domain.

``rst_ni`` is asserted asynchronously and released through a two-flop
synchronizer, so the network leaves reset on the second rising edge of
``tck_i`` after the release. It clears the ring, every credit, buffer,
command and response, the node settings and the host registers. While it
lasts, and for one cycle after the network leaves it, ``src_ready_o`` is
low, and ``sink_valid_o`` stays low until the first response reaches the
sink.

The ``inst_`` outputs and the port select of every node are flops with a
reset that is synchronized to ``tck_i`` in assertion as well as release.
Their inputs go idle as soon as ``rst_ni`` is asserted, so they take their
idle values on the first rising edge of ``tck_i`` after the assertion, and
they never change between edges. In the idle state the port is at the chip
TAP, so the ``inst_`` outputs follow the ``chip_`` inputs, and the node's own
port flops are 0. An Update-DR that a node drives in
the cycle in which ``rst_ni`` falls is therefore seen by the instance whole,
on that first edge, and any other transfer is cut before its update. After
a network reset you learn what arrived from TAP_SEED_COUNT and TAP_CMD_COUNT
of each instance, as after a reset of the chip TAP.

``ssn_en_i`` turns the network on. While it is high a node drives its
instance's TDR port. When it falls, each node completes the access in
progress and then gives the port to the chip TAP (see `Port hand-over`_).
When it rises, the node takes the port back before its next transfer. The
network takes and buffers requests while it is off, and their TDR work waits.
FLUSH still completes at once. A CONFIG completes when its turn comes, so one
that arrived behind a buffered seed or command waits until the network is on
again, and the host holds the node's next command meanwhile.

``test_en_i`` bypasses both reset synchronizers, so ``rst_ni`` reaches every
flop directly while the SoC scans the block. It must be low in operation.

Ring and slots
--------------

The ring carries one 16-bit word and a first-of-slot bit per cycle, through
one register at the host's output, one in every node, and one at the host's
input. A slot is six consecutive words, numbered 0 to 5: the header, the tag
and four data words holding bits 15:0, 31:16, 47:32 and 63:48 of the 64-bit
data field, in that order. The first bit is high on word 0 only. The host
sends a slot every six cycles without a gap, so the ring never stops and has
no backpressure. The first header leaves on the first edge after the network
leaves reset, which is the third rising edge of ``tck_i`` after ``rst_ni`` is
released.

Header
~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 15:8
     - CREDIT
     - Bit *k* returns one seed credit of node *k*
   * - 7:4
     - KIND
     - Slot kind
   * - 3:0
     - ADDR
     - Destination of a request, source of a response, owner of an EMPTY
       slot

.. list-table:: Addresses
   :header-rows: 1

   * - ADDR
     - Request to
     - EMPTY slot
     - Response from
   * - 0x0 to 0x7
     - node ADDR
     - reserved for node ADDR
     - node ADDR
   * - 0x8 to 0xE
     - every node of group ADDR - 8
     - not used
     - not used
   * - 0xF
     - the host registers
     - free, for any node
     - the host

A node address at or above *N*, and a group address with no member, are
outside the ring. In ``kl_ssn_top`` nodes 0 to 3 form group 0 and nodes 4 to
7 group 1, so 0x8 and 0x9 are the valid group addresses.

Kinds
~~~~~

.. list-table::
   :header-rows: 1

   * - KIND
     - Name
     - Tag
     - Data
   * - 0x0
     - EMPTY
     - 0
     - 0
   * - 0x1
     - SEED
     - Sequence number, free for the tester
     - Seed, bit 0 shifted first
   * - 0x2
     - WRITE
     - LBIST register byte address in 11:0
     - Write data in 31:0
   * - 0x3
     - READ
     - LBIST register byte address in 11:0
     - Ignored
   * - 0x4
     - COLLECT
     - First interval in 5:0, interval count minus one in 11:6
     - Ignored
   * - 0x5
     - CONFIG
     - Setting (see `Node settings`_)
     - Value in 15:0
   * - 0x6
     - FLUSH
     - Ignored
     - Ignored
   * - 0x8
     - RESULT
     - Answered request in 15:14 (0 WRITE, 1 READ, 2 CONFIG, 3 FLUSH),
       result code in 13:12, register address or bits 11:0 of the setting in
       11:0, 0 for a FLUSH
     - Read data in 31:0 of a READ delivered with OK or SLVERR. The stored
       value in 15:0 of a CONFIG of a known setting. The number of seeds
       dropped in 1:0 of a FLUSH. 0 otherwise
   * - 0x9
     - SIGNATURE
     - Result code in 13:12, interval in 5:0
     - The interval's golden-table entry, bits 31:0 from its first word and
       63:32 from its second
   * - 0xA
     - ERROR
     - Error code in 15:12, the request's KIND in 7:4 and ADDR in 3:0. A
       node's own ERROR carries the node's index as ADDR, also for a seed
       sent to its group
     - The request's tag in 15:0

Kinds 0x1 to 0x6 are requests, 0x8 to 0xA responses, and every other value
is unknown. Bits of the tag and data that the table does not name are 0 in
every slot the network makes and ignored in every slot it takes. A COLLECT
reads intervals FIRST to FIRST + COUNT - 1, modulo 64, so every tag value is
valid.

.. list-table:: Result codes of RESULT and SIGNATURE
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - OK
     - The access was done (LBIST RESULT 1) and its counter went up by one
   * - 1
     - SLVERR
     - The access ended with an error (LBIST RESULT 2), or the host or
       node refused a register or setting
   * - 2
     - DROPPED
     - The instance did not perform the access, or its result was lost
   * - 3
     - TIMEOUT
     - PENDING stayed set past the node's wait limit

.. list-table:: ERROR codes
   :header-rows: 1

   * - Code
     - Name
     - Made by
     - Cause
   * - 1
     - UNKNOWN_KIND
     - host
     - Unknown KIND, or a kind other than WRITE and READ to the host
   * - 2
     - BAD_ADDRESS
     - host
     - ADDR outside the ring
   * - 3
     - HOST_TIMEOUT
     - host
     - The request waited at the head past WAIT_LIMIT
   * - 4
     - STRAY
     - host (tail)
     - A request to a single node came back to the tail
   * - 5
     - SEED_LOST
     - node
     - The instance did not take the seed (TAP_SEED_COUNT did not go up by
       exactly one)
   * - 6
     - SEED_TIMEOUT
     - node
     - PENDING or a full TAP seed FIFO lasted past the node's wait limit
   * - 7
     - SEED_FLUSHED
     - node
     - FLUSH dropped the seed before its Update-DR

Latency
~~~~~~~

Let word *w* of a slot leave the host's output register in cycle *t*. Node
*k* sees it at its input in cycle *t* + *k*, and the word that node *k*
passes or puts in its place leaves the node in cycle *t* + *k* + 1. The tail
sees the word in cycle *t* + *N*, and the sink shows a response word in
cycle *t* + *N* + 1. A request to node *k* therefore reaches the node *k*
cycles after it leaves the host, and a response that node *k* puts into a
slot reaches the sink *N* - *k* + 1 cycles after the slot's header passed the
node's input.

The host decides each slot in the cycle before its header leaves (cycle
*t* - 1). The decision reads the credit and owed-response counters as they
stood at the start of that cycle. A header that reaches the tail in cycle
*u* updates the counters on the edge that ends cycle *u*, so its credits and
responses count for a decision in cycle *u* + 1 or later. There is no bypass
from the tail to the decision.

Host
----

Source port and framing
~~~~~~~~~~~~~~~~~~~~~~~

A source word moves on a rising edge of ``tck_i`` at which ``src_valid_i``
and ``src_ready_o`` are high. The host assembles six words into one of its
two slot buffers. It raises ``src_ready_o`` while a buffer is free or being
filled, so a source without gaps keeps the ring full of requests. A whole
slot waits in its buffer until the scheduler sends it or refuses it, and the
source stalls while both buffers hold whole slots. A slot leaves its buffer
at the edge that ends its decision cycle, so ``src_ready_o`` can rise in the
next cycle.

A word whose first bit is high starts a slot. If that word arrives while a
slot is half assembled, the partial slot is discarded, FRAMING_COUNT counts
one error and FLAGS.FRAMING is set, and the word starts the new slot. A word
with the first bit low where a slot should start is discarded with every
following word up to the next first bit, and that run counts as one error.

Scheduler
~~~~~~~~~

The host numbers the slots it sends modulo 16 (the frame position) from
reset, and the round-robin pointer starts at node 0. At each decision it
sends:

1. at position 15, a free EMPTY slot;
2. at positions 3, 7 and 11, while any node owes responses, an EMPTY slot
   reserved for the first owing node at or after the round-robin pointer,
   and the pointer moves to the node after it;
3. otherwise, the head slot of the buffer, or what the host makes of it
   (below), if a whole slot is there;
4. otherwise, a free EMPTY slot.

The head slot is checked in this order:

1. A KIND that is not a request (unknown, EMPTY or a response), or a kind
   other than WRITE or READ to the host, is refused: the host sends an ERROR
   UNKNOWN_KIND in its place and sets FLAGS.UNKNOWN_KIND.
2. An address outside the ring is refused with ERROR BAD_ADDRESS and
   FLAGS.BAD_ADDRESS.
3. A WRITE or READ to the host performs the host register access and sends
   its RESULT in place of the request.
4. A SEED goes when every addressed node has a credit, and takes one credit
   from each.
5. A command (WRITE, READ, COLLECT, CONFIG, FLUSH) goes when no addressed
   node owes a response. It adds what it owes to each addressed node: one
   response, or COUNT responses for a COLLECT.
6. Otherwise the slot waits at the head and blocks the slots behind it.

The host counts the cycles that the head slot has waited, from the first
decision of step 3 (a position other than 3, 7, 11 and 15, or one of 3, 7
and 11 while no node owes) at which it could not go. At a decision of step 3 at which it
still cannot go and the count has reached WAIT_LIMIT, it refuses the slot
with ERROR HOST_TIMEOUT and sets FLAGS.HOST_TIMEOUT. The count is 0 at that
first decision, so a WAIT_LIMIT of 0 refuses a slot that cannot go at once.
A slot that can go at that decision goes. A refused slot leaves the buffer in the slot position
that it would have taken, so the host's own ERROR and RESULT slots keep the
order of the requests they answer. They may reach the sink ahead of
responses that a node still owes for earlier requests.

Every slot the host sends has CREDIT 0. The reserved slots take at most a
quarter of the ring while commands are outstanding. A node that owes a
response is offered a reserved slot at least once in every 8 reserved slots,
so within 48 slots (288 cycles) of the last one, and a free EMPTY slot every
16 slots.

Tail
~~~~

At every header that reaches its input, the tail adds each CREDIT bit to the
credit counter of its node. A RESULT or SIGNATURE from node *k* takes one
from node *k*'s owed count. The tail passes every response slot to the sink
whole, with ``sink_first_o`` on its header. It drops EMPTY slots and group
requests. A request to a single node that reaches the tail is shown on the
sink as an ERROR STRAY from the host (its tag holding the request's KIND and
ADDR, its data the request's tag, its header the CREDIT bits it arrived
with), and FLAGS.STRAY is set. No correct node
lets that happen.

Host registers
~~~~~~~~~~~~~~

A WRITE or READ with ADDR 0xF reaches these registers. The tag holds the
byte address and a WRITE's data 31:0 the value. The RESULT has code OK, or
SLVERR for an unmapped address (any address not in the table, unaligned
ones included) or a write to a read-only register, which has no effect. A
READ returns in data 31:0 the value that the register held at the start of
its decision cycle, and 0 for an unmapped address.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x4B530102
     - "KS" and version 1.2
   * - 0x004
     - FLAGS
     - W1C
     - 0
     - Sticky flags: 0 FRAMING, 1 UNKNOWN_KIND, 2 BAD_ADDRESS,
       3 HOST_TIMEOUT, 4 STRAY
   * - 0x008
     - FRAMING_COUNT
     - RO
     - 0
     - Framing errors since reset in 15:0, saturating at 0xFFFF
   * - 0x00C
     - WAIT_LIMIT
     - RW
     - 0x10000
     - Host wait limit in cycles, 19:0
   * - 0x010
     - CREDITS
     - RO
     - 0xAAAA
     - Credits of node *k* in bits 2k+1:2k (0 for a node outside the ring)
   * - 0x014
     - OWING
     - RO
     - 0
     - Bit *k* is set while node *k* owes responses
   * - 0x018
     - NODES
     - RO
     - 0x24900008
     - Node count in 3:0, group of node *k* in bits 3k+10:3k+8

``err_o`` is high while any FLAGS bit is set. A flag event and a write that
clears the flag on the same edge leave the flag set.

Node
----

Slots at a node
~~~~~~~~~~~~~~~

A node acts on each slot at its header, from the header alone and its own
state, and passes the other five words or puts its own in their place.

.. list-table::
   :header-rows: 1

   * - Slot
     - Node state
     - Outcome
   * - Request to this node
     -
     - The node stores the request. It puts its ready response into the
       slot, or else turns the slot into a free EMPTY slot
   * - Request to this node's group
     -
     - The node stores a copy and passes the slot unchanged
   * - Free EMPTY slot, or EMPTY reserved for this node
     - Response ready
     - The node puts its response into the slot
   * - Anything else
     -
     - Passed unchanged

In every case the header leaves with CREDIT bit *k* set if the node has a
seed credit to return, one credit per header. A credit returned at an
Update-DR goes into the first header that is at the node's input in the
cycle after the update edge or later. A response slot carries KIND,
tag and data of the response, ADDR *k*, and the credit bits of the header it
replaced. A request that a node turns into a free EMPTY slot leaves with
tag and data 0.

Seeds, commands and responses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A node holds two seeds with their sequence numbers. A seed keeps its place,
and its credit, until its Update-DR, or until it is timed out or flushed
without one. The node then returns the credit. Credits never exceed two, so
the seed buffer never overflows. The engine keeps the sequence number of the
one seed it has updated until the next capture of the seed TDR confirms it,
so a lost seed is still reported with its number. Returning the credit at
the update rather than at the confirmation keeps two credits enough for one
seed every 65 + GAP edges. At the confirmation the next seed is already
being shifted in, and the one after it has to reach the node before that
transfer ends.

A node holds one command. It serves its seeds and its command in arrival
order, so a command waits behind at most the two buffered seeds, and seeds
that arrive after a command wait until it has finished. FLUSH is the one
exception (see `FLUSH`_).

A node holds one response ready for a slot, and its TDR engine holds at
most one more behind it, or two when one transfer ends two items (see
`Wait limit`_). The engine starts no transfer while a response of its own
waits for the node's response register, and it goes on with its transfers
while the node's response waits for a slot. Every response of a node, its
seed ERRORs included, leaves in the order the node produced it, so the
responses of one node reach the sink in request order.

Node settings
~~~~~~~~~~~~~

CONFIG writes one setting, served in arrival order like any command. Its
RESULT returns the value now in force, or SLVERR and no change for an
unknown setting.

.. list-table::
   :header-rows: 1

   * - Tag
     - Setting
     - Reset
     - Description
   * - 0x0000
     - WAIT_LIMIT
     - 4096
     - TCK cycles that the engine waits for PENDING to clear or for room in
       the TAP seed FIFO, 15:0
   * - 0x0001
     - GAP
     - 8
     - TCK cycles from an Update-DR to the next Capture-DR of the same
       instance, 7:0. A stored value of 0 counts as 1. A new value applies
       from the next update edge, or the edge at which the update would have
       come, and a gap already counting keeps the old value

TDR engine
----------

Transfers
~~~~~~~~~

The engine drives the instance's TDR port with levels that the instance
samples on rising edges of ``tck_i``. Every transfer is one capture edge,
64 shift edges and an optional update edge. On the capture edge the selected
TDR loads its status. On shift edge *j* (1 to 64) the engine drives bit *j*
- 1 of the value it shifts in on ``inst_tdi_o`` and samples bit *j* - 1 of
the status on ``inst_tdo_i``. The update edge follows the last shift edge.
The next capture edge comes GAP edges after the update edge, or after the
edge at which the update would have come. One transfer therefore takes 65
edges and transfers follow each other every 65 + GAP edges.

The engine updates only after a capture of the same TDR in the same transfer
that showed PENDING = 0, and, for a seed, a TAP seed FIFO level below 64.
Every capture also shows the instance's counter (TAP_SEED_COUNT for the seed
TDR, TAP_CMD_COUNT for the access TDR). The engine takes a seed or a command
as delivered only when the counter captured after its update is exactly one
above the counter captured in the transfer that updated it.

Seeds
~~~~~

A seed transfer captures the seed TDR, shifts the seed in and updates if the
capture allows. The next transfer of the seed TDR confirms the updated seed
from its capture:

* PENDING = 0 and TAP_SEED_COUNT one above: the seed is delivered;
* PENDING = 0 and any other count: the seed is lost, with ERROR SEED_LOST;
* PENDING = 1: not yet known, and the transfer does not update.

When the next seed follows at once, its transfer confirms the last one, so
seeds stream at one per 65 + GAP edges. When no seed follows, the engine
runs one more seed-TDR transfer that only captures, to confirm the last
seed before it does anything else.

Register access
~~~~~~~~~~~~~~~

A WRITE or READ shifts the access command (VALID set, WRITE, address, data)
into the access TDR and updates if the capture showed PENDING = 0. The next
access-TDR transfer captures the result. While the capture shows PENDING = 1
the engine captures again, every 65 + GAP edges. When PENDING = 0, the
command is delivered with code OK (RESULT 1) or SLVERR (RESULT 2) if
TAP_CMD_COUNT is one above, and DROPPED otherwise. A result transfer shifts
in the next command of a COLLECT, and otherwise a status-only value (VALID
clear) that it does not update.

The instance clears its counters at START, so a WRITE to CTRL (0x004) with
bit 0 set is delivered with code OK when the result capture shows RESULT 1
and TAP_CMD_COUNT 0. A capture showing RESULT 1 and the count one above is
taken as not yet settled, and the engine captures again, within the wait
limit like any capture that cannot go. RESULT 2 with the
count one above gives SLVERR. Starting runs from APB while the network drives
the instance is not supported, because it clears the counters as well.

COLLECT
~~~~~~~

COLLECT reads the golden-table words of each interval *i* in turn, at 0x200
+ 8 *i* and then 0x204 + 8 *i*, and returns one SIGNATURE per interval with
the first word in data 31:0 and the second in 63:32. Each result transfer
shifts in the next read, so a COLLECT of *n* intervals takes 2 *n* + 1
transfers. The SIGNATURE code is that of the first of its two reads that was
not OK, or OK. A read that was not delivered contributes 0 to the data. The
table is locked during a run, so a COLLECT during a run returns SLVERR.

Wait limit
~~~~~~~~~~

The engine counts the cycles that one seed or one access has waited, from
the end of its first transfer that could not update or whose capture showed
PENDING = 1. The count restarts when the item is updated, so its
confirmation or result gets a wait limit of its own, and after the engine
stops for a hold or a hand-over. At the end of a transfer that still cannot
go, with the count at WAIT_LIMIT or above, the engine gives up: a seed
waiting for its update or confirmation is dropped with ERROR SEED_TIMEOUT,
and an access ends with code TIMEOUT. When the item given up was updated,
the next item that its transfer carried gives up with it (the next seed, or
the next read of a COLLECT), so one transfer can end two items. The engine never sends a seed again. The tester resynchronizes
from TAP_SEED_COUNT.

FLUSH
~~~~~

FLUSH is served at once, not in arrival order. The engine completes the
transfer in progress and confirms a seed that it has updated, which is then
reported as delivered or lost as usual. The node then drops every other seed
that arrived before the FLUSH with one ERROR SEED_FLUSHED each, in arrival
order, returns their credits, and answers with a RESULT whose data gives the
number of seeds dropped. A seed that arrives after the FLUSH slot (its word 5)
is kept and served after that RESULT. FLUSH is a command, so the host sends
it only to a node that owes nothing.

Port hand-over
~~~~~~~~~~~~~~

The engine hands the port to the chip TAP, or takes it back, only between
whole accesses: after a seed has been confirmed, and after a command (each
read of a COLLECT counts as one) has its result. A COLLECT interrupted by a
fall of ``ssn_en_i`` continues with its next read when the port is back.
From the edge at which ``ssn_en_i`` is sampled low to the edge at which the
port select changes, at most 2 (65 + GAP) + WAIT_LIMIT + 65 edges pass, plus
the time for which a response of the engine waits behind the node's
response. The WAIT_LIMIT term counts only when PENDING does not clear.

Transfer counts
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Sequence
     - Transfers
     - Edges at GAP 8
   * - Seeds back to back, per seed
     - 1
     - 73
   * - One seed and its confirmation
     - 2
     - 138
   * - WRITE or READ
     - 2
     - 138
   * - COLLECT of *n* intervals
     - 2 *n* + 1
     - 146 *n* + 65

These counts assume that every capture shows PENDING = 0 and that the
node's response register takes every response of the engine at once. From
idle, the first capture edge is the second edge after the one at which the
node stores word 5 of the request. A seed's turnaround through the LBIST
crossing, from its Update-DR to the first capture that shows PENDING = 0, is
3 edges with a 425 MHz core clock, so the reset GAP of 8 leaves 5 edges of
margin. GAP 3 or less makes every transfer after an update fail once at that
clock ratio. A slower core clock lengthens the turnaround, and you can raise
GAP with CONFIG.

Errors
------

.. list-table::
   :header-rows: 1

   * - Condition
     - Outcome
   * - Framing error on the source
     - Words dropped up to the next first bit, FRAMING_COUNT, FLAGS.FRAMING
   * - Unknown kind, or a kind the host does not take
     - ERROR UNKNOWN_KIND from the host, FLAGS.UNKNOWN_KIND
   * - Address outside the ring
     - ERROR BAD_ADDRESS from the host, FLAGS.BAD_ADDRESS
   * - SEED or command waiting past WAIT_LIMIT
     - ERROR HOST_TIMEOUT from the host, FLAGS.HOST_TIMEOUT
   * - Single-node request back at the tail
     - ERROR STRAY on the sink, FLAGS.STRAY
   * - Seed not taken by the instance
     - ERROR SEED_LOST from the node
   * - PENDING or a full FIFO past the node's wait limit on a seed
     - ERROR SEED_TIMEOUT from the node
   * - Access with RESULT 2, not delivered, or PENDING past the wait limit
     - Code SLVERR, DROPPED or TIMEOUT in its RESULT or SIGNATURE

Resets of an instance
---------------------

A node sees a reset of its LBIST instance only through the captures.

A core reset of the instance drops the command or seed in flight, clears its
counters and empties its TAP seed FIFO. Its TDRs show PENDING = 1 until the
first status copy after the reset. A seed updated before the reset is then
confirmed against a count that did not go up by one and is reported as
SEED_LOST, and a command gets code DROPPED. Seeds that the node had already
confirmed are gone from the FIFO as well, which the tester sees from
TAP_SEED_COUNT.

A TAP reset of the instance loses the result of a command in flight while
the command itself completes. The node then sees PENDING = 1 until the
counters are valid again, and the command gets code DROPPED, because its
result capture no longer shows RESULT 1 or 2. A seed in flight is confirmed
from the count as usual.

A TAP reset does not reset the TDR shift registers of the instance. When it
meets the capture or the shifts of a transfer, the transfer's update is
therefore either taken whole or dropped while the crossing is still closed
after the reset, and the node reports the seed or command from the counters,
as for a TAP reset between transfers.

Where events meet
-----------------

.. list-table::
   :header-rows: 1

   * - Events
     - Outcome
   * - A credit reaches the tail in the cycle of a decision on a SEED
       waiting for it
     - The decision does not see it. The SEED can go at the next decision
   * - The last owed response reaches the tail in the cycle of a decision
       on a waiting command
     - The decision does not see it. The command can go at the next
       decision
   * - The head slot's wait count reaches WAIT_LIMIT at a decision at which
       it can go
     - It goes
   * - A decision at positions 3, 7, 11 or 15 while a slot waits at the head
     - The EMPTY slot is sent, and the head slot waits on, its count still
       running
   * - A SEED takes a node's credit in the cycle its tail returns one
     - Both count
   * - FLUSH while a seed transfer is in progress
     - The transfer completes. An updated seed is confirmed and reported as
       delivered or lost, the other seeds are flushed
   * - FLUSH while the port is with the chip TAP
     - Served at once, no transfer
   * - FLUSH followed at once by a SEED to the same node
     - The FLUSH drops only the seeds that arrived before it and answers.
       The new seed waits behind it and is then served
   * - A seed whose update is done and whose confirming capture keeps
       PENDING = 1 past the wait limit
     - ERROR SEED_TIMEOUT, although the instance may have taken the seed.
       TAP_SEED_COUNT tells
   * - A request arrives in the cycle its node's engine finishes the last
       one
     - A seed takes the entry freed in that cycle from the next cycle on. A
       command cannot arrive before the last command's responses have
       reached the tail
   * - The node's response is ready in the cycle a request to the node
       arrives
     - The response takes the request's slot
   * - ``ssn_en_i`` falls during a seed transfer or a command
     - The seed is confirmed, or the command gets its result, then the
       port goes to the chip TAP
   * - ``ssn_en_i`` falls and rises again before the node reaches the end
       of its access
     - The port stays with the node
   * - ``ssn_en_i`` rises while the node has work
     - The port select changes on one edge and the first capture is
       driven on the next
   * - ``rst_ni`` falls during a transfer
     - The ``inst_`` outputs go idle on the next edge. An update driven in
       that cycle is taken whole
   * - FLAGS write and a new flag event on the same edge
     - The flag stays set

A header reaches the tail *N* cycles after it leaves the host, and every
decision falls in the last cycle of a slot. The three rows on a credit or an
owed response that reaches the tail in the cycle of a decision therefore
occur only when *N* is 5 more than a multiple of 6. They cannot occur in
``kl_ssn_top``, where *N* is 8, and apply to a host built for five nodes.

Measured figures
----------------

The figures that the top-level tests measure are listed in the README with
the test that measures each: the seed turnaround of the LBIST crossing (the
edges from a seed's Update-DR until a capture shows PENDING = 0), the seed
interval per node with all eight nodes streaming, and the latencies above.
