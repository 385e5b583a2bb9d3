// -----------------------------------------------------------------------------
// tb_kvr_bps_metric.sv : unit testbench of the test-phase distances
// -----------------------------------------------------------------------------

`include "kvr_bps_typedef.svh"

module tb_kvr_bps_metric;

  import kvr_bps_pkg::*;

  localparam kvr_bps_cfg_t Cfg        = KvrBpsDefaultCfg;
  localparam int unsigned  Phases     = Cfg.TestPhases;
  localparam int unsigned  PerCycle   = Cfg.PhasesPerCycle;
  localparam int unsigned  DistWidth  = Cfg.DistWidth;
  localparam int unsigned  Cycles     = slot_cycles(Cfg);
  localparam int unsigned  MaxLatency = 6;
  localparam int unsigned  MaxReports = 20;

  `KVR_BPS_TYPEDEF_ALL(Cfg)

  typedef logic [Phases-1:0][DistWidth-1:0] phase_dists_t;

  typedef struct {
    int unsigned       gap;
    kvr_bps_slot_ctl_t control;
    kvr_bps_sym_t      sym;
    phase_dists_t      dist_x;
    phase_dists_t      dist_y;
    longint unsigned   start_cycle;
  } request_t;

  logic          clk;
  logic          rst_ni;
  kvr_bps_slot_t slot;
  kvr_bps_dist_t beat;

  kvr_bps_metric #(
      .Cfg   (Cfg),
      .slot_t(kvr_bps_slot_t),
      .dist_t(kvr_bps_dist_t)
  ) dut (
      .clk_i (clk),
      .rst_ni(rst_ni),
      .slot_i(slot),
      .dist_o(beat)
  );

  `include "tb_kvr_bps_unit.svh"

  // ===========================================================================
  // Stimulus and expected files
  // ===========================================================================

  request_t requests[$];

  task automatic read_files(string folder);
    int       count;
    request_t request;

    file = $fopen({folder, "/stim.txt"}, "r");
    if (file == 0) $fatal(1, "%s: no stimulus file in %s", case_name, folder);
    count = next_value();
    for (int index = 0; index < count; index++) begin
      request.gap     = next_value();
      request.control = next_control();
      request.sym.xi  = Cfg.SampleWidth'(next_value());
      request.sym.xq  = Cfg.SampleWidth'(next_value());
      request.sym.yi  = Cfg.SampleWidth'(next_value());
      request.sym.yq  = Cfg.SampleWidth'(next_value());
      requests.push_back(request);
    end
    $fclose(file);

    file = $fopen({folder, "/expect.txt"}, "r");
    if (file == 0) $fatal(1, "%s: no expected file in %s", case_name, folder);
    if (next_value() != count) short_file = 1'b1;
    for (int index = 0; index < count; index++) begin
      for (int b = 0; b < Phases; b++) requests[index].dist_x[b] = DistWidth'(next_value());
      for (int b = 0; b < Phases; b++) requests[index].dist_y[b] = DistWidth'(next_value());
    end
    $fclose(file);

    if (short_file || count == 0) $fatal(1, "%s: stimulus or expected file is short", case_name);
  endtask

  // ===========================================================================
  // Output monitor
  // ===========================================================================

  // Beats are expected in order, beat c of request s at its start cycle plus
  // a latency that is learned from the first beat and must then stay fixed.
  int unsigned     next_request;
  int unsigned     next_cycle;
  int unsigned     issued;
  int              latency = -1;

  function automatic longint unsigned due_cycle();
    return requests[next_request].start_cycle + longint'(latency) + longint'(next_cycle);
  endfunction

  function automatic void advance();
    next_cycle++;
    if (next_cycle == Cycles) begin
      next_cycle = 0;
      next_request++;
    end
    last_progress = cycle;
  endfunction

  function automatic void check_beat();
    request_t       request;
    kvr_bps_dists_t expect_x;
    kvr_bps_dists_t expect_y;
    string          where;

    if (next_request >= issued) begin
      fail("distance beat without a slot request");
      return;
    end
    request = requests[next_request];
    where   = $sformatf("slot %0d beat %0d", next_request, next_cycle);

    if (latency < 0) begin
      latency = int'(cycle - request.start_cycle) - int'(next_cycle);
      if (latency > int'(MaxLatency)) begin
        fail($sformatf("%s: latency %0d above %0d", where, latency, MaxLatency));
      end
    end
    if (cycle != due_cycle()) begin
      fail($sformatf("%s: beat in cycle %0d, due in %0d", where, cycle, due_cycle()));
    end

    for (int i = 0; i < PerCycle; i++) begin
      expect_x[i] = request.dist_x[next_cycle*PerCycle+i];
      expect_y[i] = request.dist_y[next_cycle*PerCycle+i];
    end

    if (beat.cycle !== cycle_w(Cfg)'(next_cycle)) begin
      fail($sformatf("%s: cycle field %0d", where, beat.cycle));
    end else if (beat.slot !== request.control) begin
      fail($sformatf("%s: slot control %h, sent %h", where, beat.slot, request.control));
    end else if (request.control.sym_valid && beat.dist_x !== expect_x) begin
      fail($sformatf("%s: dist_x %h, expected %h (symbol %0d %0d)", where, beat.dist_x,
                     expect_x, request.sym.xi, request.sym.xq));
    end else if (request.control.sym_valid && beat.dist_y !== expect_y) begin
      fail($sformatf("%s: dist_y %h, expected %h (symbol %0d %0d)", where, beat.dist_y,
                     expect_y, request.sym.yi, request.sym.yq));
    end else begin
      passed++;
    end
    advance();
  endfunction

  function automatic void observe();
    if (beat.valid === 1'b1) begin
      check_beat();
    end else if (beat.valid !== 1'b0) begin
      fail("dist_o.valid is unknown");
    end else if (latency >= 0 && next_request < issued && cycle >= due_cycle()) begin
      fail($sformatf("slot %0d beat %0d missing", next_request, next_cycle));
      advance();
    end
  endfunction

  // ===========================================================================
  // Driver
  // ===========================================================================

  // Idle cycles carry random fields, so only slot_i.valid may start a slot
  function automatic kvr_bps_slot_t idle_slot();
    kvr_bps_slot_t value;
    value       = $bits(value)'({$urandom, $urandom, $urandom, $urandom});
    value.valid = 1'b0;
    return value;
  endfunction

  task automatic tick(kvr_bps_slot_t value);
    @(negedge clk);
    slot = value;
    #1;
    cycle++;
    observe();
  endtask

  task automatic send(int unsigned index);
    kvr_bps_slot_t value;
    repeat (requests[index].gap) tick(idle_slot());
    value.valid = 1'b1;
    value.sym   = requests[index].sym;
    value.slot  = requests[index].control;
    requests[index].start_cycle = cycle + 1;
    issued++;
    last_progress = cycle + 1;
    tick(value);
    repeat (Cycles - 1) tick(idle_slot());
  endtask

  task automatic drain();
    while (next_request < issued) tick(idle_slot());
    repeat (2 * MaxLatency + Cycles) tick(idle_slot());
  endtask

  function automatic int unsigned outstanding();
    return issued - next_request;
  endfunction

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    string folder;

    read_arguments(folder);
    read_files(folder);

    rst_ni = 1'b0;
    slot   = idle_slot();
    repeat (4) tick(idle_slot());
    @(negedge clk);
    rst_ni = 1'b1;

    for (int index = 0; index < requests.size(); index++) send(index);
    drain();

    finish_case($sformatf("%0d beats of %0d slots, latency %0d", passed, requests.size(), latency),
                "metric mismatch");
  end

endmodule
