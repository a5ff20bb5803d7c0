// Cycle watchdog for the unit benches

// End a hung bench as a failure; +max_cycles overrides the bench's own limit
longint unsigned watchdog_cycles;
longint unsigned watchdog_limit;

initial begin
  watchdog_cycles = 0;
  watchdog_limit  = WatchdogCycles;
  void'($value$plusargs("max_cycles=%d", watchdog_limit));
  forever begin
    @(posedge clk);
    watchdog_cycles++;
    if (watchdog_cycles == watchdog_limit) begin
      $display("watchdog: no end after %0d cycles", watchdog_limit);
      $display("0 passed, 1 failed");
      $fatal(1, "cycle watchdog expired");
    end
  end
end
