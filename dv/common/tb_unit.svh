// ============================================================================
// tb_unit.svh : clock, failures and configuration bus of unit benches
// ============================================================================

// Included in the bench module after its MAX_PRINTS. A bench with a
// configuration bus defines section(index), and a bench without one defines
// TB_UNIT_NO_CFG ahead of the include.

  // ==========================================================================
  // Clock and reset
  // ==========================================================================

  // Reset starts high and falls at time zero, so the asynchronous reset sees
  // an edge before the first clock
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1.25 clk = ~clk;

  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Inputs change on the falling edge
  task automatic step(input int cycles = 1);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic reset_pulse(input int cycles = 4);
    rst_n = 1'b0;
    step(cycles);
    rst_n = 1'b1;
  endtask

  // ==========================================================================
  // Failures and test selection
  // ==========================================================================

  int errors = 0;
  int prints = 0;

  // With expect_failures set, a failure is counted as expected and printed
  // without the error word, for the bench's own negative tests
  bit expect_failures = 1'b0;
  int expected_failures = 0;

  function automatic void fail(input string what);
    if (expect_failures) begin
      expected_failures++;
      $display("expected failure: [%0t] %s", $time, what);
      return;
    end
    errors++;
    prints++;
    if (prints <= MAX_PRINTS) $display("ERROR: [%0t] %s", $time, what);
  endfunction

  // Bench functions that touch no module state are kept out of line with
  // no_inline_task, so Verilator compiles them once instead of at every call
  function automatic bit chance(input int pct);
    /*verilator no_inline_task*/
    return $urandom_range(99) < pct;
  endfunction

  function automatic bit [255:0] rand256();
    /*verilator no_inline_task*/
    bit [255:0] value;
    for (int i = 0; i < 8; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  // Test name from +TEST, and +SEED reseeds the random stream
  function automatic string test_plusargs();
    string test;
    int    seed;
    if (!$value$plusargs("TEST=%s", test)) test = "";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    return test;
  endfunction

  // The test runner reads the last line
  function automatic void test_verdict();
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("ERROR TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  endfunction

`ifndef TB_UNIT_NO_CFG

  // ==========================================================================
  // Configuration bus
  // ==========================================================================

  localparam int CFG_SECTIONS = 32;

  logic                       cfg_valid = 1'b0;
  logic [OMQ_CFG_INDEX_W-1:0] cfg_index = '0;
  logic [     OMQ_DATA_W-1:0] cfg_data = '0;

  // Sections 0 to 31 and both descriptor halves, in index order. With
  // gap_pct above zero, idle cycles with noise on the data lines come
  // between writes.
  task automatic send_sections(input int gap_pct);
    for (int write = 0; write < CFG_SECTIONS + 2; write++) begin
      int index;
      index     = write < CFG_SECTIONS ? write : int'(OMQ_CFG_DESC_LO) + write - CFG_SECTIONS;
      cfg_valid = 1'b1;
      cfg_index = OMQ_CFG_INDEX_W'(index);
      cfg_data  = section(index);
      step();
      if (gap_pct > 0 && chance(gap_pct)) begin
        cfg_valid = 1'b0;
        cfg_data  = rand256();
        step($urandom_range(1, 3));
      end
    end
    cfg_valid = 1'b0;
    cfg_index = '0;
    cfg_data  = '0;
  endtask

`endif
