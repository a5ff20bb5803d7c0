// kl_mbist_collar unit testbench

module tb_kl_mbist_collar;
  import kl_mbist_pkg::*;

  localparam int NumEnvs = 6;
  localparam int WideColumns = 512;
  localparam int OddColumns = 300;

  logic               clk;
  logic [NumEnvs-1:0] start;
  logic [NumEnvs-1:0] done;
  int                 passed[NumEnvs];
  int                 failed[NumEnvs];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Collars on the real macro sizes
  tb_collar_env #(
      .MemIndex (0),
      .Words    (256),
      .DataBits (32),
      .SpareRows(2),
      .SpareIos (2),
      .Name     ("256x32 R2 C2")
  ) u_env_0 (
      .clk     (clk),
      .start_i (start[0]),
      .done_o  (done[0]),
      .passed_o(passed[0]),
      .failed_o(failed[0])
  );

  tb_collar_env #(
      .MemIndex (3),
      .Words    (256),
      .DataBits (33),
      .SpareRows(1),
      .SpareIos (1),
      .Name     ("256x33 R1 C1")
  ) u_env_1 (
      .clk     (clk),
      .start_i (start[1]),
      .done_o  (done[1]),
      .passed_o(passed[1]),
      .failed_o(failed[1])
  );

  tb_collar_env #(
      .MemIndex (5),
      .Words    (256),
      .DataBits (34),
      .SpareRows(0),
      .SpareIos (0),
      .Name     ("256x34 R0 C0")
  ) u_env_2 (
      .clk     (clk),
      .start_i (start[2]),
      .done_o  (done[2]),
      .passed_o(passed[2]),
      .failed_o(failed[2])
  );

  tb_collar_env #(
      .MemIndex (2),
      .Words    (64),
      .DataBits (254),
      .SpareRows(1),
      .SpareIos (2),
      .Name     ("64x254 R1 C2")
  ) u_env_3 (
      .clk     (clk),
      .start_i (start[3]),
      .done_o  (done[3]),
      .passed_o(passed[3]),
      .failed_o(failed[3])
  );

  tb_collar_env #(
      .MemIndex (1),
      .Words    (2048),
      .DataBits (39),
      .SpareRows(2),
      .SpareIos (0),
      .Name     ("2048x39 R2 C0")
  ) u_env_4 (
      .clk     (clk),
      .start_i (start[4]),
      .done_o  (done[4]),
      .passed_o(passed[4]),
      .failed_o(failed[4])
  );

  tb_collar_env #(
      .MemIndex (7),
      .Words    (64),
      .DataBits (255),
      .SpareRows(2),
      .SpareIos (1),
      .Name     ("64x255 R2 C1")
  ) u_env_5 (
      .clk     (clk),
      .start_i (start[5]),
      .done_o  (done[5]),
      .passed_o(passed[5]),
      .failed_o(failed[5])
  );

  // Extraction on the widest and on an odd width
  logic [WideColumns-1:0] wide_fail;
  logic [            1:0] wide_count;
  logic [   ColWidth-1:0] wide_col0;
  logic [   ColWidth-1:0] wide_col1;
  logic [ OddColumns-1:0] odd_fail;
  logic [            1:0] odd_count;
  logic [   ColWidth-1:0] odd_col0;
  logic [   ColWidth-1:0] odd_col1;

  kl_mbist_extract #(
      .Columns(WideColumns)
  ) u_extract_wide (
      .fail_i (wide_fail),
      .count_o(wide_count),
      .col0_o (wide_col0),
      .col1_o (wide_col1)
  );

  kl_mbist_extract #(
      .Columns(OddColumns)
  ) u_extract_odd (
      .fail_i (odd_fail),
      .count_o(odd_count),
      .col0_o (odd_col0),
      .col1_o (odd_col1)
  );

  // Count, lowest and second lowest set bit, col1 = col0 for one
  function automatic void reference_extract(input logic [WideColumns-1:0] fails, input int width,
                                            output int count, output int col0, output int col1);
    count = 0;
    col0  = 0;
    col1  = 0;
    for (int c = 0; c < width; c++) begin
      if (fails[c]) begin
        if (count == 0) col0 = c;
        if (count == 1) col1 = c;
        count++;
      end
    end
    if (count == 1) col1 = col0;
    if (count > 3) count = 3;
  endfunction

  function automatic logic [WideColumns-1:0] random_fails();
    logic [WideColumns-1:0] fails;
    fails = '0;
    if ($urandom_range(9) == 0) begin
      for (int c = 0; c < WideColumns; c++) fails[c] = ($urandom_range(3) == 0);
    end else begin
      repeat ($urandom_range(4)) fails[$urandom_range(WideColumns-1)] = 1'b1;
    end
    return fails;
  endfunction

  task automatic check_extract(output int passed_cases, output int failed_cases);
    int errors;
    int count;
    int col0;
    int col1;
    $display("extract: random vectors over %0d and %0d columns", WideColumns, OddColumns);
    errors = 0;
    for (int k = 0; k < 4000; k++) begin
      wide_fail = random_fails();
      odd_fail  = OddColumns'(random_fails());
      #1;
      reference_extract(wide_fail, WideColumns, count, col0, col1);
      if (count > 0 && (int'(wide_count) != count || int'(wide_col0) != col0 ||
                        int'(wide_col1) != col1) || count == 0 && wide_count != 2'd0) begin
        $display("extract: ERROR: %0d columns gave %0d %0d %0d, expected %0d %0d %0d", WideColumns,
                 wide_count, wide_col0, wide_col1, count, col0, col1);
        errors++;
      end
      reference_extract(WideColumns'(odd_fail), OddColumns, count, col0, col1);
      if (count > 0 && (int'(odd_count) != count || int'(odd_col0) != col0 ||
                        int'(odd_col1) != col1) || count == 0 && odd_count != 2'd0) begin
        $display("extract: ERROR: %0d columns gave %0d %0d %0d, expected %0d %0d %0d", OddColumns,
                 odd_count, odd_col0, odd_col1, count, col0, col1);
        errors++;
      end
    end
    passed_cases = (errors == 0) ? 1 : 0;
    failed_cases = (errors == 0) ? 0 : 1;
    $display("extract: %s random vectors", (errors == 0) ? "PASS" : "FAIL");
  endtask

  // Run the extraction check and then the geometries one after another
  initial begin
    int total_passed;
    int total_failed;
    start = '0;
    void'($urandom(32'h4B4D_C011));
    check_extract(total_passed, total_failed);
    for (int k = 0; k < NumEnvs; k++) begin
      start[k] = 1'b1;
      wait (done[k]);
    end
    for (int k = 0; k < NumEnvs; k++) begin
      total_passed += passed[k];
      total_failed += failed[k];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "tb_kl_mbist_collar: %0d cases failed", total_failed);
    $finish;
  end

  // Cycle watchdog
  localparam longint unsigned WatchdogCycles = 2_000_000;
  `include "kl_watchdog.svh"

endmodule
