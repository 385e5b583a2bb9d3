// -----------------------------------------------------------------------------
// tb_kvr_bps_unit.svh : shared body of the BPS unit testbenches
// -----------------------------------------------------------------------------

// Placed inside a unit testbench after its clk declaration and the
// KVR_BPS_TYPEDEF_ALL types. The testbench must define outstanding() for the
// watchdog report.

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Results
  // ===========================================================================

  string           case_name;
  int unsigned     passed;
  int unsigned     failed;
  longint unsigned cycle;

  function automatic void fail(string message);
    failed++;
    if (failed <= MaxReports) begin
      $display("  cycle %0d: %s", cycle, message);
    end
  endfunction

  task automatic finish_case(string summary, string mismatch);
    if (passed + failed == 0) fail("no check ran");
    if (failed == 0) begin
      $display("PASS %s: %s", case_name, summary);
      $finish;
    end else begin
      $display("FAIL %s: %0d of %0d checks failed", case_name, failed, passed + failed);
      $fatal(1, mismatch);
    end
  endtask

  // ===========================================================================
  // Case files
  // ===========================================================================

  int file;
  bit short_file;

  function automatic int next_value();
    int value;
    if ($fscanf(file, "%d", value) != 1) begin
      short_file = 1'b1;
      return 0;
    end
    return value;
  endfunction

  function automatic kvr_bps_slot_ctl_t next_control();
    kvr_bps_slot_ctl_t control;
    control.sym_valid   = 1'(next_value());
    control.first       = 1'(next_value());
    control.retire      = 1'(next_value());
    control.half_window = HalfWidth'(next_value());
    control.ctl.emit    = 1'(next_value());
    control.ctl.start   = 1'(next_value());
    control.ctl.last    = 1'(next_value());
    control.ctl.pilot   = 1'(next_value());
    control.ctl.quad_x  = QuadWidth'(next_value());
    control.ctl.quad_y  = QuadWidth'(next_value());
    control.ctl.index   = IndexWidth'(next_value());
    control.ctl.jump    = JumpWidth'(next_value());
    return control;
  endfunction

  // ===========================================================================
  // Arguments and watchdog
  // ===========================================================================

  longint unsigned last_progress;
  longint unsigned watchdog_limit = 1000;

  task automatic read_arguments(output string folder);
    int seed;
    if (!$value$plusargs("case=%s", case_name)) case_name = "unnamed";
    if (!$value$plusargs("dir=%s", folder)) $fatal(1, "no +dir= case folder");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    void'($urandom(seed));
  endtask

  always @(posedge clk) begin
    if (cycle > last_progress + watchdog_limit) begin
      $display("FAIL %s: watchdog, no progress for %0d cycles, %0d outstanding", case_name,
               watchdog_limit, outstanding());
      $fatal(1, "watchdog");
    end
  end
