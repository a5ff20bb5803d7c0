// TDR port monitor of one LBIST instance

module kl_ssn_port_mon (
    input  logic            tck_i,
    input  logic            check_i,
    input  int unsigned     gap_i,
    input  logic            capture_dr_i,
    input  logic            shift_dr_i,
    input  logic            update_dr_i,
    input  logic            sel_access_i,
    input  logic            sel_seed_i,
    input  logic            tdo_i,
    output int unsigned     error_count_o,
    output int unsigned     seed_updates_o,
    output longint unsigned seed_period_min_o,
    output longint unsigned seed_turnaround_max_o
);

  localparam int unsigned ShiftEdges = 64;

  string first_error = "";
  longint unsigned cycle = 0;

  // Transfer in progress
  int unsigned shifts = 0;
  bit in_transfer = 1'b0;
  bit seed_transfer = 1'b0;
  bit update_due = 1'b0;
  longint unsigned end_cycle = 0;
  bit ended = 1'b0;

  // Seed timing
  longint unsigned last_seed_capture = 0;
  bit seed_captured = 1'b0;
  longint unsigned seed_update_cycle = 0;
  bit seed_unconfirmed = 1'b0;

  initial begin
    error_count_o = 0;
    seed_updates_o = 0;
    seed_period_min_o = 0;
    seed_turnaround_max_o = 0;
  end

  function automatic void report_error(input string message);
    error_count_o++;
    if (first_error == "") first_error = message;
    $display("ERROR: ssn port %m: %s (t=%0t)", message, $time);
  endfunction

  // Follow capture, 64 shifts and the optional update
  always @(posedge tck_i) begin
    cycle <= cycle + 1;
    if (!check_i) begin
      in_transfer = 1'b0;
      update_due = 1'b0;
      ended = 1'b0;
      seed_captured = 1'b0;
      seed_unconfirmed = 1'b0;
    end else begin
      if (int'(capture_dr_i) + int'(shift_dr_i) + int'(update_dr_i) > 1) begin
        report_error("more than one of capture, shift and update on one edge");
      end
      if ((capture_dr_i || shift_dr_i || update_dr_i) && (sel_access_i == sel_seed_i)) begin
        report_error("transfer edge without exactly one TDR select");
      end

      // Update edge, or the edge where it would have been
      if (update_due) begin
        update_due = 1'b0;
        ended = 1'b1;
        end_cycle = cycle;
        if (update_dr_i && seed_transfer) begin
          seed_updates_o++;
          seed_update_cycle = cycle;
          seed_unconfirmed = 1'b1;
        end
      end else if (update_dr_i) begin
        report_error("update edge outside its place after the last shift edge");
      end

      if (in_transfer) begin
        if (!shift_dr_i || sel_seed_i != seed_transfer) begin
          report_error($sformatf("transfer broken after %0d shift edges", shifts));
          in_transfer = 1'b0;
        end else begin
          // Bit 0 of the seed status, PENDING, shows on the first shift edge
          if (shifts == 0 && seed_transfer && seed_unconfirmed && !tdo_i) begin
            seed_unconfirmed = 1'b0;
            if (last_seed_capture - seed_update_cycle > seed_turnaround_max_o) begin
              seed_turnaround_max_o = last_seed_capture - seed_update_cycle;
            end
          end
          shifts++;
          if (shifts == ShiftEdges) begin
            in_transfer = 1'b0;
            update_due  = 1'b1;
          end
        end
      end else if (shift_dr_i) begin
        report_error("shift edge outside a transfer");
      end

      if (capture_dr_i) begin
        if (ended && cycle - end_cycle < (gap_i == 0 ? 1 : gap_i)) begin
          report_error($sformatf("capture %0d edges after the last update, GAP %0d",
                                 cycle - end_cycle, gap_i));
        end
        in_transfer = 1'b1;
        shifts = 0;
        seed_transfer = sel_seed_i;
        ended = 1'b0;
        if (sel_seed_i) begin
          if (seed_captured && (seed_period_min_o == 0 ||
                                cycle - last_seed_capture < seed_period_min_o)) begin
            seed_period_min_o = cycle - last_seed_capture;
          end
          last_seed_capture = cycle;
          seed_captured = 1'b1;
        end
      end
    end
  end

endmodule
