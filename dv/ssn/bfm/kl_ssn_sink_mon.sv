// Streaming-scan network sink monitor

module kl_ssn_sink_mon
  import kl_ssn_pkg::*;
  import kl_ssn_model_pkg::*;
(
    input logic                 tck_i,
    input logic                 rst_ni,
    input logic                 sink_valid_i,
    input logic                 sink_first_i,
    input logic [WordWidth-1:0] sink_data_i
);

  // Checker that takes every response slot
  kl_ssn_model model;

  // Results
  int unsigned error_count = 0;
  string first_error = "";
  longint unsigned slot_count = 0;
  longint unsigned cycle = 0;
  longint unsigned last_header_cycle = 0;
  slot_t last_slot;

  // Slot being assembled
  slot_words_t words;
  int unsigned word_index = 0;
  bit in_slot = 1'b0;

  // Check the network only after its first reset, because a gate-level run
  // starts from a state that no reset has cleared. A bench may start with the
  // reset asserted, which no negedge shows, so a low level at an edge counts.
  bit reset_seen = 1'b0;
  always @(negedge rst_ni) reset_seen = 1'b1;

  function automatic void report_error(input string message);
    if (!reset_seen) return;
    error_count++;
    if (first_error == "") first_error = message;
    $display("ERROR: ssn sink: %s (t=%0t)", message, $time);
  endfunction

  // Assemble slots and check their framing
  always @(posedge tck_i) begin
    cycle <= cycle + 1;
    if (!rst_ni) reset_seen = 1'b1;
    if (!rst_ni || !reset_seen) begin
      if (sink_valid_i) report_error("sink_valid_o high during the network reset");
      in_slot = 1'b0;
      word_index = 0;
    end else if (in_slot) begin
      if (!sink_valid_i) begin
        report_error($sformatf("sink_valid_o fell after word %0d of a slot", word_index - 1));
        in_slot = 1'b0;
      end else if (sink_first_i) begin
        report_error($sformatf("sink_first_o high on word %0d of a slot", word_index));
        words[0] = sink_data_i;
        word_index = 1;
        last_header_cycle = cycle;
      end else begin
        words[word_index] = sink_data_i;
        word_index++;
        if (word_index == SlotWords) begin
          in_slot = 1'b0;
          last_slot = decode_slot(words);
          slot_count++;
          if (model != null) model.observe(last_slot);
        end
      end
    end else if (sink_valid_i) begin
      if (!sink_first_i) begin
        report_error("sink word outside a slot without sink_first_o");
      end else begin
        in_slot = 1'b1;
        words[0] = sink_data_i;
        word_index = 1;
        last_header_cycle = cycle;
      end
    end
  end

endmodule
