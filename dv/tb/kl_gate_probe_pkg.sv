// Clock gate probe totals

package kl_gate_probe_pkg;

  // Counting window, opened by the test
  bit counting = 1'b0;

  // Totals over every bound gate
  int unsigned gates = 0;
  longint unsigned clock_edges = 0;
  longint unsigned gated_edges = 0;
  longint unsigned closed_edges = 0;

  function automatic void clear();
    clock_edges  = 0;
    gated_edges  = 0;
    closed_edges = 0;
  endfunction

endpackage
