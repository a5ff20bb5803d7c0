// Ring-buffer scan chain models

module kl_ring_chains #(
    parameter int unsigned NumChains = 400,
    parameter int unsigned MaxLen    = 512,
    parameter int unsigned MaxErrors = 32
) (
    input  logic                 clk_i,
    input  logic                 shift_i,
    input  logic                 scan_mode_i,
    input  logic [NumChains-1:0] scan_in_i,
    output logic [NumChains-1:0] scan_out_o
);

  typedef logic [NumChains-1:0] chain_vec_t;

  // All chains share one pointer, so a shift writes one 400-bit word. Position 0
  // of every chain is ring[head], and a capture keeps the loaded values.
  chain_vec_t ring[MaxLen];
  int unsigned length = 8;
  int unsigned head = 0;
  longint unsigned shift_count = 0;
  logic scan_mode_q = 1'b0;

  // Planted errors, keyed by shift index since scan mode rose
  longint unsigned error_shift[MaxErrors];
  chain_vec_t error_vector[MaxErrors];
  int unsigned error_entries = 0;
  int unsigned errors_applied = 0;

  // Chains that drive X, seen only by a four-state simulator
  chain_vec_t x_chains = '0;

  // Set the run-time length and fill the chains
  task automatic set_length(input int unsigned new_length);
    if (new_length < 1 || new_length > MaxLen) begin
      $display("ERROR: kl_ring_chains: length %0d out of range", new_length);
      return;
    end
    length = new_length;
    head   = 0;
    for (int unsigned i = 0; i < MaxLen; i++) begin
      ring[i] = {
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom
      };
    end
  endtask

  // Plant an error on the unload of pattern p at unload edge j
  task automatic inject_error(input longint unsigned pattern, input int unsigned edge_index,
                              input chain_vec_t vector);
    if (error_entries >= MaxErrors) begin
      $display("ERROR: kl_ring_chains: too many planted errors");
      return;
    end
    error_shift[error_entries]  = (pattern + 1) * length + edge_index;
    error_vector[error_entries] = vector;
    error_entries++;
  endtask

  task automatic clear_errors();
    error_entries  = 0;
    errors_applied = 0;
  endtask

  // Error vector for the current shift index
  function automatic chain_vec_t error_now(input longint unsigned index);
    chain_vec_t vector;
    vector = '0;
    for (int unsigned i = 0; i < error_entries; i++) begin
      if (error_shift[i] == index) begin
        vector ^= error_vector[i];
      end
    end
    return vector;
  endfunction

  // Drive position 0
  // Skip the error and X loops when they have nothing to apply, because this
  // block runs on every shift of every chain.
  always_comb begin
    scan_out_o = ring[head];
    if (error_entries != 0) begin
      scan_out_o ^= error_now(shift_count);
    end
    if (x_chains != '0) begin
      for (int unsigned c = 0; c < NumChains; c++) begin
        if (x_chains[c]) begin
          scan_out_o[c] = 1'bx;
        end
      end
    end
  end

  // Shift on the strobe
  always @(posedge clk_i) begin
    scan_mode_q <= scan_mode_i;
    if (shift_i) begin
      if (error_now(shift_count) != '0) begin
        errors_applied <= errors_applied + 1;
      end
      ring[head] <= scan_in_i;
      head <= (head + 1 == length) ? 0 : head + 1;
      shift_count <= shift_count + 1;
    end else if (scan_mode_i && !scan_mode_q) begin
      shift_count <= 0;
    end
  end

endmodule
