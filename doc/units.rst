Konya-LBIST unit interfaces
===========================

The block is seven units joined in ``kl_top``, which holds only the three reset
synchronizers, the falling-edge input stage ``kl_input_stage``, the gates that
send the core outputs to 0 at a core reset with the flop that opens them, and
wiring.
The units see the synchronous core inputs through that stage, one half cycle
after the ports, and otherwise exactly as at the ports. Types come from ``kl_pkg`` and constant tables from
``kl_tables_pkg``. This page gives the signals between the units and the
timing that each side may rely on. The behaviour at the block's ports is in
the interface specification.

All units run on ``clk_i`` with the core reset that asserts and releases on
edges of ``clk_i``, except the TCK half of ``kl_regs``. The first core reset
synchronizer, which asserts at once, goes to the PRPG state of ``kl_prpg``
(``prpg_rst_ni``) and turns off the checks on the SoC's inputs in
``kl_input_stage`` (``check_rst_ni``). ANDed with a flop that follows the core
reset one edge later, it gates the
APB answer in ``kl_regs`` (``out_rst_ni``, which also turns off the checks on
the APB requester there) and the other outputs that a core reset sends to 0,
in ``kl_top``. ``kl_regs`` raises ``apb_hold_o`` from the edge at which an
APB table access starts until the table answers, and ``kl_input_stage``
stops loading the APB address, data and strobes while it is high. Pulses are high for exactly one cycle. The test enable
``test_en_i`` goes from the block port straight to every unit that holds a
clock gate (all but ``kl_part``), and inside it to the gates.

Run control
-----------

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
     - Meaning
   * - ``cfg`` (``kl_cfg_t``)
     - kl_regs
     - all
     - Configuration registers. Stable from the ``run_start`` pulse until
       ``run_end``.
   * - ``run_start``
     - kl_regs
     - part, seq, prpg, xmask, sig, diag
     - Pulse for a legal START while idle. Each unit clears its run state and
       begins its preparation (first seed, first mask set, first golden
       value).
   * - ``run_abort``
     - kl_regs
     - part, seq, prpg, diag
     - Pulse, at most one per run, one cycle after the first abort source.
       Not raised after ``run_end``.
   * - ``scan_ready``
     - kl_part
     - seq (``go_i``)
     - Level, high while ``scan_mode_o`` is high and no exit has begun.
   * - ``seq_done``
     - kl_seq
     - part
     - Pulse after the final unload, once ``diag_done`` has been seen.
   * - ``seq_idle``
     - kl_seq
     - part
     - Level, high when kl_seq is not running a scan: no shift will follow
       and no capture request is open.
   * - ``run_end``
     - kl_part
     - regs, prpg, diag
     - Pulse when the partition has been released and the run is over, for
       every reason.
   * - ``part_busy``
     - kl_part
     - regs
     - Level, high from ``run_start`` until ``run_end``.
   * - ``part_abort``
     - kl_part
     - regs
     - Pulse: ``part_reset_i`` rose inside its abort window.
   * - ``cc_timeout``
     - kl_seq
     - regs
     - Pulse: a capture acknowledge wait timed out. kl_seq stops by itself.
   * - ``quiesce_timeout``, ``reset_timeout``
     - kl_part
     - regs
     - Pulses for the two partition timeouts.

Scan datapath
-------------

``shift`` is the same signal as ``scan_shift_en_o``: high in the last cycle
of a shift slot, and the PRPG steps on the edge that ends it.

``seq_tag`` (``kl_tag_t``) is valid in the cycle of ``shift`` and describes
the bit leaving each chain at that edge:

* ``valid`` is set when the shift unloads a captured response;
* ``pat_last`` marks the last unload shift of a pattern;
* ``intv_last`` marks the last unload shift of an interval;
* ``run_last`` marks the last unload shift of the run;
* ``interval`` is the interval index of the response.

``seq_event`` (``kl_event_t``) is valid for one cycle per pattern boundary,
in the window after the capture acknowledge and before the next shift, and
once at the start of the scan run before the first shift. kl_seq raises it
only in a cycle in which ``mask_ready`` and, if ``reseed`` is set,
``seed_ready`` are high, and holds the window until then. The first event
also waits for ``golden_ready``. Later golden prefetches finish within three
cycles of a signature, long before the next signature can arrive, so the
window never waits for them.
At least one cycle separates the event from the next shift.

* ``first``: the event before pattern 0.
* ``reseed``: load the next seed on this edge. Set on the first event and on
  the event before each reseed pattern.
* ``unload_valid`` and ``unload_pattern``: the pattern whose response the
  following L shifts unload. Clear on the first event.

kl_prpg loads the shadow seed into the PRPG on the event edge when
``reseed`` is set and then fetches the next seed. ``seed_ready`` means the
shadow holds the seed for the next reseed or no further seed is due.

kl_xmask checks ``unload_pattern`` against the first pattern of the next
range on the event edge and swaps the shadow mask into the active mask when
they are equal, then loads the following range into the shadow. ``mask_ready``
means the shadow and the next first pattern are loaded. Range 0 is loaded into
the active register during the preparation.

kl_xmask registers ``scan_out_i`` and ``seq_tag`` on every edge, and drives
``masked`` (the captured bits AND NOT the active mask) and ``masked_tag`` from
those registers. kl_sig registers the compactor output and the tag on the next
edge, and absorbs the registered vector into the GLFSR on the edge after that
when the tag is valid. When the tag has ``intv_last`` set, kl_sig presents the
updated value as ``signature`` (``kl_sig_t``) with ``valid`` for one cycle
and restarts from zero on the same edge.

kl_diag prefetches the golden value of interval 0 during the preparation and
of interval i + 1 after interval i is compared, raising ``golden_ready`` when
the value is held. It compares or dumps each signature and raises
``diag_done`` after the interval with ``run_last`` has been finished.

Table windows
-------------

``kl_tbl_req_t`` is held by kl_regs until the owning unit answers with
``kl_tbl_rsp_t.ack`` for one cycle. ``addr`` counts 32-bit words inside the
window. kl_regs issues requests only while ``part_busy`` is low. The owning
unit performs the read, merge and write for a write request.

kl_prpg drives the write data of its seed macro from a falling-edge
register inside kl_ram_sp (parameter ``FallWdata``). The merged word passes
through a single AND-OR cell from the byte-select flops, and that path
failed the macro's 50 ps hold time at BC after routing, because the macro's
clock arrives later than the flops' clock. The register takes the word half
a cycle before the write edge, so the macro sees the same data at the same
edge as before. This is transparent at the cycle level because every source
of the word (the byte selects, the macro output, the held table request and
the held TAP seed) is launched by a rising edge or held through the write
cycle.

TAP seeds
---------

kl_regs holds ``seed_push`` with ``seed_push_data`` until kl_prpg answers
with ``seed_push_ack`` for one cycle. ``seed_push_drop`` is valid with the
acknowledge and tells that the FIFO was full. ``fifo_level`` counts the seeds
held in the FIFO.

.. include:: mbist_units.rst
