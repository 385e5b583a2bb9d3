// -----------------------------------------------------------------------------
// tb_kvr_bps_window.sv : unit testbench of the window sums and estimates
// -----------------------------------------------------------------------------

`include "kvr_bps_typedef.svh"

module tb_kvr_bps_window;

  import kvr_bps_pkg::*;

  localparam kvr_bps_cfg_t Cfg        = KvrBpsDefaultCfg;
  localparam int unsigned  Phases     = Cfg.TestPhases;
  localparam int unsigned  PerCycle   = Cfg.PhasesPerCycle;
  localparam int unsigned  DistWidth  = Cfg.DistWidth;
  localparam int unsigned  Cycles     = slot_cycles(Cfg);
  localparam int unsigned  MaxLatency = 4;
  localparam int unsigned  MaxReports = 20;

  `KVR_BPS_TYPEDEF_ALL(Cfg)

  typedef logic [Phases-1:0][DistWidth-1:0] phase_dists_t;
  typedef logic [phase_w(Cfg)-1:0]          test_phase_t;

  typedef struct {
    int unsigned       gap;
    kvr_bps_slot_ctl_t control;
    phase_dists_t      dist_x;
    phase_dists_t      dist_y;
  } slot_record_t;

  typedef struct {
    int unsigned     slot_index;
    test_phase_t     test_x;
    test_phase_t     test_y;
    longint unsigned last_beat;
  } estimate_t;

  logic          clk;
  logic          rst_ni;
  kvr_bps_dist_t beat;
  kvr_bps_est_t  estimate;

  kvr_bps_window #(
      .Cfg   (Cfg),
      .dist_t(kvr_bps_dist_t),
      .est_t (kvr_bps_est_t)
  ) dut (
      .clk_i (clk),
      .rst_ni(rst_ni),
      .dist_i(beat),
      .est_o (estimate)
  );

  `include "tb_kvr_bps_unit.svh"

  // ===========================================================================
  // Stimulus and expected files
  // ===========================================================================

  slot_record_t slots[$];
  estimate_t    expected[$];

  task automatic read_files(string folder);
    int           count;
    slot_record_t record;
    estimate_t    entry;

    file = $fopen({folder, "/stim.txt"}, "r");
    if (file == 0) $fatal(1, "%s: no stimulus file in %s", case_name, folder);
    count = next_value();
    for (int index = 0; index < count; index++) begin
      record.gap     = next_value();
      record.control = next_control();
      for (int b = 0; b < Phases; b++) record.dist_x[b] = DistWidth'(next_value());
      for (int b = 0; b < Phases; b++) record.dist_y[b] = DistWidth'(next_value());
      slots.push_back(record);
    end
    $fclose(file);

    file = $fopen({folder, "/expect.txt"}, "r");
    if (file == 0) $fatal(1, "%s: no expected file in %s", case_name, folder);
    count = next_value();
    for (int index = 0; index < count; index++) begin
      entry.slot_index = next_value();
      entry.test_x     = test_phase_t'(next_value());
      entry.test_y     = test_phase_t'(next_value());
      entry.last_beat  = 0;
      expected.push_back(entry);
    end
    $fclose(file);

    if (short_file || slots.size() == 0) begin
      $fatal(1, "%s: stimulus or expected file is short", case_name);
    end

    // The expected list must name exactly the emitting slots
    count = 0;
    foreach (slots[index]) begin
      if (slots[index].control.ctl.emit) begin
        if (count >= expected.size() || expected[count].slot_index != index) begin
          $fatal(1, "%s: expected file does not match the emitting slots", case_name);
        end
        count++;
      end
    end
    if (count != expected.size()) $fatal(1, "%s: expected file has extra lines", case_name);
  endtask

  // ===========================================================================
  // Estimate monitor
  // ===========================================================================

  // Estimates leave in slot order, each within MaxLatency cycles of the last
  // beat of its slot. The queue head is due once that beat has been driven.
  int unsigned     next_estimate;
  int unsigned     next_marked;
  int unsigned     sent_slots;
  longint unsigned longest;

  function automatic bit head_sent();
    return next_estimate < expected.size() && expected[next_estimate].slot_index < sent_slots;
  endfunction

  function automatic void check_estimate();
    estimate_t    entry;
    slot_record_t record;
    string        where;

    if (!head_sent()) begin
      fail($sformatf("estimate (%0d, %0d) for no emitting slot", estimate.test_x,
                     estimate.test_y));
      return;
    end
    entry  = expected[next_estimate];
    record = slots[entry.slot_index];
    where  = $sformatf("slot %0d (index %0d)", entry.slot_index, record.control.ctl.index);

    if (cycle - entry.last_beat > longint'(MaxLatency)) begin
      fail($sformatf("%s: estimate %0d cycles after the last beat", where,
                     cycle - entry.last_beat));
    end else if (estimate.ctl !== record.control.ctl) begin
      fail($sformatf("%s: ctl %h, sent %h", where, estimate.ctl, record.control.ctl));
    end else if (estimate.test_x !== entry.test_x || estimate.test_y !== entry.test_y) begin
      fail($sformatf("%s: estimate (%0d, %0d), expected (%0d, %0d)", where, estimate.test_x,
                     estimate.test_y, entry.test_x, entry.test_y));
    end else begin
      passed++;
    end
    if (cycle - entry.last_beat > longest) longest = cycle - entry.last_beat;
    next_estimate++;
    last_progress = cycle;
  endfunction

  function automatic void observe();
    if (estimate.valid === 1'b1) begin
      check_estimate();
    end else if (estimate.valid !== 1'b0) begin
      fail("est_o.valid is unknown");
    end else if (head_sent() &&
                 cycle >= expected[next_estimate].last_beat + longint'(MaxLatency)) begin
      fail($sformatf("slot %0d: no estimate within %0d cycles of its last beat",
                     expected[next_estimate].slot_index, MaxLatency));
      next_estimate++;
      last_progress = cycle;
    end
  endfunction

  // ===========================================================================
  // Driver
  // ===========================================================================

  // Idle cycles carry random fields, so only dist_i.valid may start a beat
  function automatic kvr_bps_dist_t idle_beat();
    kvr_bps_dist_t value;
    value       = $bits(value)'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    value.valid = 1'b0;
    return value;
  endfunction

  task automatic tick(kvr_bps_dist_t value);
    @(negedge clk);
    beat = value;
    #1;
    cycle++;
    observe();
  endtask

  task automatic send(int unsigned index);
    kvr_bps_dist_t value;
    repeat (slots[index].gap) tick(idle_beat());
    for (int c = 0; c < Cycles; c++) begin
      value.valid = 1'b1;
      value.cycle = cycle_w(Cfg)'(c);
      value.slot  = slots[index].control;
      for (int i = 0; i < PerCycle; i++) begin
        value.dist_x[i] = slots[index].dist_x[c*PerCycle+i];
        value.dist_y[i] = slots[index].dist_y[c*PerCycle+i];
      end
      if (c == Cycles - 1) begin
        if (next_marked < expected.size() && expected[next_marked].slot_index == index) begin
          expected[next_marked].last_beat = cycle + 1;
          next_marked++;
        end
        sent_slots = index + 1;
      end
      last_progress = cycle + 1;
      tick(value);
    end
  endtask

  task automatic drain();
    while (next_estimate < expected.size()) tick(idle_beat());
    repeat (4 * MaxLatency + Cycles) tick(idle_beat());
  endtask

  function automatic int unsigned outstanding();
    return expected.size() - next_estimate;
  endfunction

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    string folder;

    read_arguments(folder);
    read_files(folder);

    rst_ni = 1'b0;
    beat   = idle_beat();
    repeat (4) tick(idle_beat());
    @(negedge clk);
    rst_ni = 1'b1;

    for (int index = 0; index < slots.size(); index++) send(index);
    drain();

    finish_case($sformatf("%0d estimates of %0d slots, latency up to %0d", passed, slots.size(),
                          longest), "window mismatch");
  end

endmodule
