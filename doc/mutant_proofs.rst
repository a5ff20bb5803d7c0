Memory BIST mutant equivalence proofs
-------------------------------------

Four rows of ``dv/mutants.tsv`` in the memory BIST block survive every test
because the mutated design behaves exactly like the product. Each of them is
listed with its proof and its reason in
``dv/tests/cases/mutant_equivalences.list``, and the proofs are kept in
``formal/mutant_eq``. For a listed row, ``scripts/mutants.py run`` runs the
proof in place of the row's test. It copies the RTL to
``build/mutant_eq/<row>``, applies the row to a second copy under ``mutant/``,
writes the mutated module once more with the suffix ``_mutant`` so that a
miter can hold both copies, and starts eqy or sby there on two cores. A row
whose proof passes is reported as "proved equivalent" and counted with the
killed rows. A proof that fails, stops with an error, runs past its limit
or ends undecided is reported as "not proved" and fails the run, even for a
waived row. The limit is 600 s in sby and 1,800 s for the whole row.

To run only these rows, use::

   python3 scripts/mutants.py run --block mbist --only M43,M50,M58,M62

The log of a row is ``build/mutant_eq/<row>.log``, and the work folders of
the tools are next to it.

The proofs use the product package and the reference configuration of
``kl_mbist_top``. In the sby miters both copies take the same free inputs,
including the clock (``multiclock on``) and the reset, so the reset can be
asserted and released in either clock phase. Both copies are held in reset
until the first rising edge, and a flop without reset starts from any value
in each copy. The outputs are compared at every step of the model, which
includes both clock phases. The sby miters also compare the registers of the
two copies, each register from the point at which the mutated copy must
agree, and k-induction proves them unbounded (see below).

.. list-table::
   :header-rows: 1

   * - Row
     - Scope
     - Tool
     - What is proved
     - Depth
     - Run time
   * - M43
     - ``kl_mbist_collar`` at the three geometries of ``kl_mbist_top``
       (``kl_eq_mbist_collars``)
     - eqy, sat strategy
     - Every register, macro input and output port of the mutated collars
       equals the product's, with the registers matched by name.
     - Induction depth 5 on each of 104 partitions
     - 76 s
   * - M50
     - ``kl_mbist_ctrl`` (``kl_eq_mbist_ctrl``)
     - sby, smtbmc with bitwuzla
     - Every output is equal at every step, in reset too. So is every
       register, except ``ack_q`` before the first falling edge after the
       reset release and ``ack_seen_q`` between the first rising edge after
       the release and the first rising edge after that falling edge.
     - Unbounded, by k-induction of depth 1
     - 2 s
   * - M58
     - ``kl_mbist_ctrl`` and ``kl_mbist_regs`` (``kl_eq_mbist_ctrl``,
       ``kl_eq_mbist_regs``)
     - sby, smtbmc with bitwuzla, tasks ``ctrl`` and ``regs``
     - ``ctrl``: every output and register but ``repair_done_o`` and
       ``repair_done_q`` is equal at every step, and those two from the first
       rising edge after the reset release. ``regs``: two product copies
       whose ``repair_done_i`` may differ only until that edge have equal
       outputs and registers at every step (the APB data flops from the
       first falling edge), and ``repair_wait_q`` is low until that edge.
     - Unbounded, by k-induction of depth 1
     - 12 to 17 s
   * - M62
     - ``kl_mbist_march`` (``kl_eq_mbist_march``)
     - sby, smtbmc with bitwuzla
     - ``op_o`` and every register are equal at every step, in reset too,
       except ``next_valid_q`` before the first pass start after the reset
       release.
     - Unbounded, by k-induction of depth 1
     - 2 s

The run times were taken on two cores, and the proofs start ahead of the
tests in a mutant run.

Each sby proof makes a fixed number of solver calls, a base case at the
first step and an induction step, so its processor time stays the same and
only its wall time grows with the load. The processor time is 18 to 22 s for
M58 and 1 to 2 s for each of M50 and M62. With abc pdr, which M50 and M62
used before, the run time varied from run to run, and on a loaded machine
the M50 proof ran past its limit of 1,500 s. These runs of ``python3 scripts/mutants.py run --block mbist --only
M58`` were pinned to two cores with ``taskset -c 0,1``:

.. list-table::
   :header-rows: 1

   * - Load on the same two cores
     - ``ctrl`` task
     - ``regs`` task
     - Row
   * - No added load
     - 2 to 4 s
     - 11 to 15 s
     - 12 to 17 s
   * - Two to eight ``yes`` processes in the caller's session
     - 6 to 7 s
     - 19 to 20 s
     - 21 to 22 s
   * - Six ``yes`` processes, each in its own session
     - 21 s
     - 69 s
     - 73 s

The kernel shares the processors among sessions before it shares them among
the processes of a session, and sby runs in its own session, so only busy
processes in other sessions slow it down much. With six other sessions busy,
the ``regs`` task had 18 s of processor time in 69 s of wall time. The two
tasks run side by side, so the row takes about as long as the ``regs`` task.

M50 and M62 were run the same way with ``python3 scripts/mutants.py run
--block mbist --only M50,M62``, pinned with ``taskset -c 0,1``. The two
proofs run side by side. The last column is the wall time of the whole
command.

.. list-table::
   :header-rows: 1

   * - Load on the same two cores
     - M50
     - M62
     - Command
   * - No added load
     - 2 s
     - 2 s
     - 2.2 to 2.3 s
   * - Six ``yes`` processes, each in its own session
     - 9 to 11 s
     - 9 to 12 s
     - 10 to 12 s
   * - Twelve ``yes`` processes, each in its own session
     - 18 s
     - 19 s
     - 20 to 21 s

M58 is not equivalent at the controller ports, because ``repair_done_o`` is
high in reset and until the first rising edge after the release. Its proof is
therefore compositional, and joining its two tasks is reasoning, not a run.
In ``kl_mbist_top`` the registers and the controller share the clock and the
reset ``bist_rst_n``, and the registers are the only reader of
``repair_done_o``. The ``ctrl`` task shows that this is the only controller
output that differs, and only before that edge. The ``regs`` task shows that
the registers give the same outputs with such a ``repair_done_i``, because
their ``repair_wait_q`` cannot be set before the first rising edge. Every
other unit sees the same inputs, so the ports of ``kl_mbist_top`` are
unchanged.

M50 needs no such step. ``ack_q`` differs in reset and until the first
falling edge after the release, which loads ``mem_ack_i`` into both copies.
When the reset is released in the low clock phase, the first rising edge
comes before that falling edge, so ``ack_seen_q`` differs until the next
rising edge. Outside the ``ack_drop`` check, ``ack_q`` is read only outside
``StIdle``. The controller can leave ``StIdle`` at the first rising edge, but
it acts on ``ack_q`` only at the next one, after the falling edge.
``ack_drop`` reads both registers and also needs ``acquired_q``, and the
controller cannot take the memories that early.

The sby proofs use k-induction rather than pdr. The two copies of each miter
are the same logic with the same inputs, so registers that are equal stay
equal. The harnesses assert this register by register, which makes each
miter 1-inductive: every state that meets all assertions at one step meets
them at the next. A register that the mutation or a missing reset may set
apart is compared only from the edge that loads it in both copies, and the
harness adds the assertions that the induction needs to reach that edge.

The controller harness marks the first falling edge after the reset release
(``fell_q``) and the first rising edge after it (``settled_q``), both flops
reset with the two copies. With ``AckAfterFall`` set, as in the M50 proof,
``ack_q`` is compared from ``fell_q`` on and ``ack_seen_q`` before the first
rising edge and from ``settled_q`` on. Three assertions bound the product
copy until then:

* ``settled_q`` is set only after ``fell_q`` and the first rising edge.
* Before ``fell_q``, the controller is in ``StIdle`` unless the first rising
  edge has come and the clock is still high. Two rising edges always have a
  falling edge between them.
* Before ``settled_q``, ``acquired_q`` is low and the controller is in
  ``StIdle`` or ``StRequest``.

The March engine harness marks the first pass start after the reset release
(``started_q``). With ``CompareRegisters`` set, it compares ``next_valid_q``
from then on and asserts that the product copy is in ``StIdle`` until then,
because only a pass start takes the engine out of ``StIdle``.

The ``regs`` harness of M58 adds three assertions that the induction
needs. The APB data flops (``pwrite_q``, ``word_addr_q`` and
``pwdata_q``) have no reset, so they must be equal only after the first
falling edge, and ``psel_q`` must be low until then. ``repair_wait_q`` must be
low until the first rising edge after the release. The checker flops of the
controller feed only assertions that ``KL_NO_ASSERT`` leaves out, so they are
not in the model and are not compared.

If you widen the window of the ``regs`` task by one rising edge, the
induction step fails. A 12-step BMC of that harness with the output
comparison alone finds outputs that differ at step 5, because an APB repair
write can then wait on ``repair_done_i``. The windows of M50 and M62 cannot
be widened either. The induction step fails if ``ack_q`` is compared only
from ``settled_q``, if ``ack_seen_q`` or ``next_valid_q`` is compared
one rising edge later, or if any of the three M50 assertions above or the
``StIdle`` assertion of M62 is left out. Without ``AckAfterFall``, the M50
proof fails in the base case, because ``ack_q`` differs in reset, and the
same holds for ``next_valid_q`` in the M62 proof when it is compared from the
start.

In the eqy run both designs clock the falling-edge input registers on the
rising edge and turn the clock gates of the spare rows into enables, as
``formal/mbist_collar.sby`` does, because the eqy strategies take one clock
edge only. The change is the same in both designs and leaves the logic
between the registers as it is, which is where M43 acts. The macros are
black boxes, so their inputs are compared and their read data is shared.

Paired with a killed row of the same unit (M46 for the collars), the proof
fails, so the miters do compare the outputs. The ``ctrl`` task of M58 and the
M50 proof were each paired with every killed controller row from M51 to M57,
and none was proved. M51 fails in the base case with a difference at the
controller outputs, and for the other six the induction step fails, which the
mutant run reports as "not proved (unknown)". The M62 proof was paired with
the killed March rows M59, M60 and M61, and for each of them the induction
step fails. To show that these differences reach the ports, a 16-step BMC of
the same miters with the output comparison alone (``CompareRegisters`` and
``AckAfterFall`` cleared) finds differing controller outputs for M52 to M57
at steps 7, 5, 7, 15, 9 and 11, and a differing ``op_o`` for M59, M60 and
M61 at steps 3, 5 and 5. With M64 applied to ``kl_mbist_regs``, so that both
copies of the ``regs`` task carry it, that task fails in the base case,
because ``repair_wait_q`` is then high in reset.
