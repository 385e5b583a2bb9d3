// -----------------------------------------------------------------------------
// kvr_tb_pkg.sv : testbench check counters and shared state
// -----------------------------------------------------------------------------

package kvr_tb_pkg;

  // ===========================================================================
  // Check tally
  // ===========================================================================

  localparam int unsigned MaxReported = 20;

  int unsigned checks_passed = 0;
  int unsigned checks_failed = 0;
  longint unsigned cycle = 0;
  string case_name = "";

  function automatic void check_pass();
    checks_passed++;
  endfunction

  function automatic void check_fail(string message);
    checks_failed++;
    if (checks_failed <= MaxReported) begin
      $display("FAIL case %s cycle %0d: %s", case_name, cycle, message);
    end else if (checks_failed == MaxReported + 1) begin
      $display("FAIL case %s: further failures not printed", case_name);
    end
  endfunction

  function automatic void check(bit condition, string message);
    if (condition) check_pass();
    else check_fail(message);
  endfunction

  // ===========================================================================
  // Background state read by the watchdog and the interpreter
  // ===========================================================================

  int unsigned jobs_outstanding;
  bit progress;

  // ===========================================================================
  // Random numbers
  // ===========================================================================

  // Every model keeps its own xorshift state, so a change of traffic in one
  // model leaves the random sequence of the others unchanged.
  function automatic int unsigned xorshift(int unsigned state);
    int unsigned value = state;
    value ^= value << 13;
    value ^= value >> 17;
    value ^= value << 5;
    return value;
  endfunction

  function automatic int unsigned seed_state(int unsigned seed, int unsigned stream);
    int unsigned value = seed * 32'h9E37_79B9 + stream * 32'h85EB_CA6B + 32'h2545_F491;
    if (value == 0) value = 32'h1234_5678;
    repeat (4) value = xorshift(value);
    return value;
  endfunction

endpackage
