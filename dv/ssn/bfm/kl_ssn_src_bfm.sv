// Streaming-scan network source model

module kl_ssn_src_bfm
  import kl_ssn_pkg::*;
  import kl_ssn_model_pkg::*;
(
    input  logic                 tck_i,
    input  logic                 rst_ni,
    output logic                 src_valid_o,
    output logic                 src_first_o,
    output logic [WordWidth-1:0] src_data_o,
    input  logic                 src_ready_i
);

  // Settings
  int unsigned gap_percent = 0;
  int unsigned gap_max = 3;
  bit verbose = 1'b0;

  // Results
  int unsigned error_count = 0;
  string first_error = "";
  longint unsigned words_sent = 0;
  longint unsigned slots_queued = 0;
  longint unsigned stall_cycles = 0;

  // Words waiting to go, with their first bits
  logic [WordWidth-1:0] words[$];
  bit firsts[$];
  int unsigned gap_left = 0;
  bit drop_presented = 1'b0;

  initial begin
    src_valid_o = 1'b0;
    src_first_o = 1'b0;
    src_data_o  = '0;
  end

  function automatic void report_error(input string message);
    error_count++;
    if (first_error == "") first_error = message;
    $display("ERROR: ssn source: %s (t=%0t)", message, $time);
  endfunction

  // Queue one whole slot
  function automatic void push_slot(input slot_t slot);
    slot_words_t slot_words = encode_slot(slot);
    for (int unsigned w = 0; w < SlotWords; w++) begin
      words.push_back(slot_words[w]);
      firsts.push_back(w == 0);
    end
    slots_queued++;
    if (verbose) $display("ssn source: queued %s", slot_text(slot));
  endfunction

  // Queue one raw word, for framing errors
  function automatic void push_word(input logic [WordWidth-1:0] word, input bit first);
    words.push_back(word);
    firsts.push_back(first);
  endfunction

  function automatic int unsigned backlog();
    return words.size() + (src_valid_o ? 1 : 0);
  endfunction

  // Drop everything not yet taken
  // The word on the port goes as well, because it may be part of a slot whose
  // other words are dropped. A network reset keeps it from being taken.
  function automatic void flush();
    words.delete();
    firsts.delete();
    drop_presented = 1'b1;
  endfunction

  // Present the head word until the host takes it, with random gaps between words
  always @(posedge tck_i) begin
    logic taken;
    taken = src_valid_o && src_ready_i;
    if (taken) begin
      words_sent++;
      gap_left = (gap_percent != 0 && $urandom_range(99, 0) < gap_percent) ?
          $urandom_range(gap_max, 1) : 0;
    end
    if (drop_presented && !taken) begin
      src_valid_o <= 1'b0;
    end else if (src_valid_o && !taken) begin
      stall_cycles++;
    end else if (gap_left != 0 || words.size() == 0) begin
      if (gap_left != 0) gap_left--;
      src_valid_o <= 1'b0;
      src_first_o <= 1'($urandom);
      src_data_o  <= 16'($urandom);
    end else begin
      src_valid_o <= 1'b1;
      src_first_o <= firsts.pop_front();
      src_data_o  <= words.pop_front();
    end
    drop_presented = 1'b0;
  end

endmodule
