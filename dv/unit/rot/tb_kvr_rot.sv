// -----------------------------------------------------------------------------
// tb_kvr_rot.sv : unit testbench of the lane rotator
// -----------------------------------------------------------------------------

`include "kvr_typedef.svh"

module tb_kvr_rot;

  localparam kvr_pkg::kvr_cfg_t Cfg  = kvr_pkg::KvrDefaultCfg;
  localparam int unsigned Lanes      = Cfg.ZMax;
  localparam int unsigned Latency    = 3;
  localparam int unsigned ShiftWidth = kvr_pkg::shift_w(Cfg);
  localparam int unsigned ZWidth     = kvr_pkg::z_w(Cfg);

  `KVR_TYPEDEF_ALL(Cfg)

  logic         clk;
  kvr_rot_req_t req;
  kvr_app_col_t data;

  kvr_rot #(
      .Cfg      (Cfg),
      .rot_req_t(kvr_rot_req_t),
      .app_col_t(kvr_app_col_t)
  ) dut (
      .clk_i (clk),
      .req_i (req),
      .data_o(data)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Reference and stimulus
  // ===========================================================================

  typedef struct {
    kvr_rot_req_t request;
    bit           check;
    bit           repeat_of_previous;
  } sent_t;

  int unsigned  passed;
  int unsigned  failed;
  sent_t        sent        [$];
  kvr_app_col_t last_output;

  function automatic kvr_app_col_t random_column();
    kvr_app_col_t column;
    for (int lane = 0; lane < Lanes; lane++) begin
      column[lane] = Cfg.AppWidth'($urandom);
    end
    return column;
  endfunction

  // Plain index loop, no reuse of the design's two-shifter split
  function automatic bit rotation_ok(kvr_rot_req_t request, kvr_app_col_t result);
    int z;
    int delta;
    z     = int'(request.z);
    delta = int'(request.delta);
    for (int lane = 0; lane < z; lane++) begin
      if (result[lane] !== request.data[(lane+delta)%z]) begin
        $display("  lane %0d: got %0h, expected %0h", lane, result[lane],
                 request.data[(lane+delta)%z]);
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Drives one request per cycle on the falling edge, and checks the output of
  // the request sent three cycles earlier.
  task automatic step(kvr_rot_req_t request, bit check, bit repeat_of_previous);
    sent_t entry;
    @(negedge clk);
    if (sent.size() == Latency) begin
      entry = sent.pop_front();
      if (entry.check) begin
        if (rotation_ok(entry.request, data)) begin
          passed++;
        end else begin
          failed++;
          $display("FAIL z %0d delta %0d", entry.request.z, entry.request.delta);
        end
      end
      if (entry.repeat_of_previous) begin
        if (data === last_output) begin
          passed++;
        end else begin
          failed++;
          $display("FAIL repeated request z %0d delta %0d gave a different column",
                   entry.request.z, entry.request.delta);
        end
      end
      last_output = data;
    end
    req = request;
    sent.push_back('{request: request, check: check, repeat_of_previous: repeat_of_previous});
  endtask

  task automatic sweep(int z);
    kvr_rot_req_t request;
    $display("z %0d: deltas 0 to %0d", z, z - 1);
    for (int delta = 0; delta < z; delta++) begin
      request.data  = random_column();
      request.delta = ShiftWidth'(delta);
      request.z     = ZWidth'(z);
      step(request, 1'b1, 1'b0);
    end
  endtask

  // Sends the same request twice in a row, so lanes at and above z must also
  // come out the same both times.
  task automatic repeat_check(int z, logic [ShiftWidth-1:0] delta);
    kvr_rot_req_t request;
    if (z > Lanes) begin
      return;
    end
    request.data  = random_column();
    request.delta = delta;
    request.z     = ZWidth'(z);
    step(request, 1'b1, 1'b0);
    step(request, 1'b1, 1'b1);
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    int unsigned  seed;
    int unsigned  expected;
    kvr_rot_req_t flush;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    $display("kvr_rot: ZMax %0d, AppWidth %0d, seed %0d", Lanes, Cfg.AppWidth, seed);

    // Every legal Z with every delta
    expected = 0;
    for (int z = 16; z <= Lanes; z += 8) begin
      sweep(z);
      expected += z;
    end

    // Corners at z = 16 and at ZMax
    repeat_check(16, 0);
    repeat_check(16, 15);
    repeat_check(Lanes, 0);
    repeat_check(Lanes, ShiftWidth'(Lanes - 1));
    for (int trial = 0; trial < 64; trial++) begin
      int z;
      z = 8 * (2 + int'($urandom_range(0, Lanes / 8 - 2)));
      repeat_check(z, ShiftWidth'($urandom_range(0, z - 1)));
    end

    // Three checks per repeated request
    expected += 3 * (4 + 64);

    // Flush the pipeline
    flush.data  = random_column();
    flush.delta = '0;
    flush.z     = ZWidth'(16);
    repeat (Latency) step(flush, 1'b0, 1'b0);

    if (passed + failed != expected) begin
      failed++;
      $display("FAIL %0d checks ran, %0d expected", passed + failed - 1, expected);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "kvr_rot unit test failed");
    end
    $finish;
  end

endmodule
