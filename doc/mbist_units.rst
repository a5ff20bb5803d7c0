Memory BIST unit interfaces
===========================

kl_mbist is five units joined in ``kl_mbist_top``, which holds only the two
reset synchronizers, the OR of the collars' fail records and wiring. Types
come from ``kl_mbist_pkg``. This page gives the signals between the units and
the timing that each side may rely on. The behaviour at the ports is in the
memory BIST interface specification.

Every unit runs on ``clk_i``. The controller units and the BIST side of the
collars take the BIST reset, which is ``rst_ni`` and ``por_ni`` together
through one synchronizer. The functional side of each collar takes the
functional reset, ``por_ni`` alone through the other. Each unit registers the
block inputs that it reads on the falling edge of ``clk_i``: kl_mbist_regs
the APB4 request, kl_mbist_ctrl ``start_i`` and ``mem_ack_i``, and each
collar its functional port.

A signal *registered at edge k* is high in cycle *k*, the cycle that begins
at edge *k*. An *event* is a combinational signal that is high in the cycle
before the edge at which it takes effect. Pulses last one cycle.

Controller and registers
------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
     - Meaning
   * - ``cfg`` (``kl_mbist_cfg_t``), ``program``
     - regs
     - ctrl, march
     - Configuration registers and the 16 user program elements. They do not
       change while ``busy`` is high, because writes are refused then.
   * - ``apb_start``
     - regs
     - ctrl
     - Event: a CTRL write with START ends its setup phase, the block is not
       busy, and the configuration is legal. regs itself sets ERROR.CONFIG
       for an illegal one.
   * - ``apb_abort``
     - regs
     - ctrl
     - Event: a CTRL write with ABORT ends its setup phase. ctrl ignores it
       while idle or releasing.
   * - ``run_start``
     - ctrl
     - regs, bira
     - Event: a run starts at the next edge (S). regs clears DONE, PASS and
       every result, bira the fail count and the capture.
   * - ``busy``, ``mem``, ``step``
     - ctrl
     - regs
     - STATUS fields. ``busy`` and ``mem`` are registered, and ``busy``
       rises at S and falls at G. ``step`` is decoded from the state and
       ``analysis_valid``.
   * - ``done_o``, ``pass_o``
     - ctrl
     - regs, ports
     - Registered; they fall at S and rise at G.
   * - ``done_event``
     - ctrl
     - regs
     - Event: ``done_o`` rises at the next edge. regs sets IRQ_STATUS.DONE.
   * - ``errors`` (``kl_mbist_errors_t``)
     - ctrl
     - regs
     - Events: the ERROR bits other than CONFIG set at the next edge.
   * - ``result_mem``, ``result``, ``result_verdict_we``,
       ``result_status_we``
     - ctrl
     - regs
     - Events: write the verdict, used spares and solution, or the status,
       of memory ``result_mem`` at the next edge.
   * - ``repair_req``, ``repair_mem``, ``repair_data``
     - regs
     - ctrl
     - Pulse registered at the edge that ends the setup phase of a legal
       repair register write while idle, with the memory and the whole new
       repair value (the written field merged into the current one).
   * - ``repair_done``
     - ctrl
     - regs
     - Pulse registered at the edge at which the repair register takes the
       new value. regs then completes the APB write.
   * - ``repair[m]``
     - collar m
     - regs
     - The repair register, read through the REP registers.

Controller, March engine and analysis
-------------------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
     - Meaning
   * - ``run_cfg``
     - ctrl
     - march, bira
     - The key-on configuration for a ``start_i`` run, ``cfg`` otherwise.
       Stable from S to G.
   * - ``pass_start``
     - ctrl
     - march, bira
     - Pulse registered at edge *s*. The March engine puts slot 0 on the op
       bus at edge *s + 1*, and bira clears its pass state at edge *s + 1*.
   * - ``pass_mem``, ``pass_repaired``, ``pass_geom``
     - ctrl
     - march, bira
     - Memory index, mode and geometry of the pass, stable from
       ``pass_start`` until the pass-end marker has returned.
   * - ``march_abort``
     - ctrl
     - march
     - Pulse registered at the abort edge A. The engine puts the pass-end
       marker on the bus at edge A + 1 and then goes idle; it ignores the
       pulse when no pass runs.
   * - ``op`` (``kl_mbist_op_t``)
     - march
     - collars
     - Registered. All zero when idle. The pass-end marker (valid low, last
       high, ``mem`` of the pass) follows the last slot in the next cycle.
   * - ``early_stop``
     - bira
     - march
     - High from the edge after the record that fails the last sub-analyzer
       of a raw pass, while early stop is on, until the next ``pass_start``.
       While it is high in cycle *c*, the engine puts the pass-end marker on
       the bus at edge *c + 1* instead of the next slot, unless it has done so
       already.
   * - ``record`` (``kl_mbist_fail_t``)
     - collars (OR)
     - bira
     - Registered in the collar. The record of a slot on the bus in cycle *b*
       is in cycle *b + 3*, and so is the pass-end marker.
   * - ``analysis_valid``
     - bira
     - ctrl
     - Pulse registered at the edge after the pass-end marker's record cycle,
       with ``verdict``, ``solution``, ``rows_used``, ``ios_used`` and
       ``pass_fail``, which hold until the next ``pass_start``.
   * - ``fail_count``, ``capture_valid``, ``capture``
     - bira
     - regs
     - Registered fail count and Nth record of the run.

Controller and collars
----------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
     - Meaning
   * - ``bist_sel[m]``
     - ctrl
     - collar m
     - Registered. Rises at E for every selected memory and falls at F. While
       it is high the macro is driven from the op bus and the functional port
       is busy.
   * - ``stage_we[m]``, ``stage_data``
     - ctrl
     - collar m
     - Registered. High in cycle *x*: the collar stages ``stage_data`` at edge
       *x + 1*.
   * - ``commit[m]``
     - ctrl
     - collar m
     - Pulse registered at edge *y*, at least one edge after the staging. The
       repair register takes the staged value at edge *y + 3*.

Run timeline
------------

The controller's part of the pass timing of the specification, with *V* the
cycle of ``analysis_valid``:

.. list-table::
   :header-rows: 1

   * - Edge
     - Action
   * - E
     - ``bist_sel`` rises, ``pass_start`` of the first pass
   * - V + 1
     - the verdict is taken: results written; next ``pass_start``, or
       ``stage_we`` of a repair load, or ``mem_req_o`` and ``bist_sel`` fall
   * - V + 2
     - ``commit`` of a repair load
   * - V + 5
     - the repair register holds the new value; ``pass_start`` of the verify
       test, or with VERIFY off of the next memory, or ``mem_req_o`` and
       ``bist_sel`` fall
   * - A
     - an abort is taken; ``march_abort``
   * - A + 5
     - ``mem_req_o`` and ``bist_sel`` fall

For a pass with slot 0 at the macro in cycle *t0* and S slots, the last slot
is on the bus in cycle *t0 + S - 2*, the pass-end marker in *t0 + S - 1*, its
record in *t0 + S + 2*, and V = t0 + S + 3.
