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
(1,500 s in sby and 1,800 s for the whole row) or ends undecided is reported as "not proved" and fails the run, even
for a waived row.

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
includes both clock phases, and abc pdr proves the miters unbounded.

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
     - sby, abc pdr
     - Every output is equal at every step, in reset too.
     - Unbounded
     - 50 to 100 s
   * - M58
     - ``kl_mbist_ctrl`` and ``kl_mbist_regs`` (``kl_eq_mbist_ctrl``,
       ``kl_eq_mbist_regs``)
     - sby, abc pdr, tasks ``ctrl`` and ``regs``
     - ``ctrl``: every output but ``repair_done_o`` is equal at every step,
       and ``repair_done_o`` from the first rising edge after the reset
       release. ``regs``: two product copies whose ``repair_done_i`` may
       differ only until that edge give equal outputs at every step.
     - Unbounded
     - 180 to 200 s
   * - M62
     - ``kl_mbist_march`` (``kl_eq_mbist_march``)
     - sby, abc pdr
     - ``op_o`` is equal at every step.
     - Unbounded
     - 30 s

The run times were taken on two cores, and the pdr times vary from run to
run. On a machine loaded with two layouts beside the CI run, the ``ctrl``
task of M58 used 144 s of processor time in 600 s of wall time, so the proofs
start ahead of the tests in a mutant run.

M58 is not equivalent at the controller ports, because ``repair_done_o`` is
high in reset and until the first rising edge after the release. Its proof is
therefore compositional. In ``kl_mbist_top`` the registers and the controller
share the clock and the reset ``bist_rst_n``, and the registers are the only
reader of ``repair_done_o``. The ``ctrl`` task shows that this is the only
controller output that differs, and only before that edge. The ``regs`` task
shows that the registers give the same outputs with such a
``repair_done_i``, because their ``repair_wait_q`` cannot be set before the
first rising edge. Every other unit sees the same inputs, so the ports of
``kl_mbist_top`` are unchanged. If you widen the window of the ``regs`` task
by one rising edge, it fails, because an APB repair write can then wait on
``repair_done_i``.

M50 needs no such step. When the reset is released in the low clock phase,
the first rising edge comes before the falling edge that reloads ``ack_q``,
so ``ack_seen_q`` differs for one cycle. It is read only by the ``ack_drop``
check, which also needs ``acquired_q``, and the controller cannot take the
memories that early.

In the eqy run both designs clock the falling-edge input registers on the
rising edge and turn the clock gates of the spare rows into enables, as
``formal/mbist_collar.sby`` does, because the eqy strategies take one clock
edge only. The change is the same in both designs and leaves the logic
between the registers as it is, which is where M43 acts. The macros are
black boxes, so their inputs are compared and their read data is shared.

Paired with a killed row of the same unit (M60 for the March miter and M46
for the collars), the proof fails, so the miters do compare the outputs.
