// -----------------------------------------------------------------------------
// kvr_frm_cases.svh : Kinvara-FRM top-level cases
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Checks from the specification
  // ===========================================================================

  // A register read compared with a value that the specification fixes
  task automatic expect_reg(int e, logic [7:0] addr, logic [31:0] mask, logic [31:0] expected,
                            string what);
    logic [31:0] data;
    reg_read(e, addr, data);
    kvr_tb_pkg::check((data & mask) == expected,
                      $sformatf("end %s %s: read %h, expected %h", end_name[e], what, data & mask,
                                expected));
  endtask

  task automatic expect_nonzero(int e, logic [7:0] addr, string what);
    logic [31:0] data;
    reg_read(e, addr, data);
    kvr_tb_pkg::check(data != 0, $sformatf("end %s %s: read 0, expected a count", end_name[e],
                                           what));
  endtask

  // No lock, alignment or frame lost
  task automatic expect_clean_line(int e);
    for (int lane = 0; lane < Lanes; lane++)
      expect_reg(e, RegLockLosses + 8'(4 * lane), '1, 0, $sformatf("LOCK_LOSSES[%0d]", lane));
    expect_reg(e, RegAlignLosses, '1, 0, "ALIGN_LOSSES");
    expect_reg(e, RegDropFrames, '1, 0, "DROPPED_FRAMES");
    expect_reg(e, RegRxState, 32'h10, 32'h10, "RX_STATE.ALIGNED");
  endtask

  task automatic set_switch_cfg(int e, int unsigned countdown, int unsigned timeout);
    reg_write(e, RegSwitchCfg, {16'd0, 8'(timeout), 5'd0, 3'(countdown)});
  endtask

  // Waits until TX_STATE of end e shows the given state, polling each quarter frame
  task automatic wait_tx_state(int e, logic [1:0] state, int unsigned max_frames,
                               output bit reached);
    logic [31:0] data;
    reached = 1'b0;
    for (int i = 0; i < 4 * max_frames; i++) begin
      reg_read(e, RegTxState, data);
      if (data[5:4] == state) begin
        reached = 1'b1;
        break;
      end
      repeat (M / 4) @(posedge clk);
    end
  endtask

  // Waits until TX_STATE.ANSWERED of end e is set
  task automatic wait_answered(int e, int unsigned max_frames, output bit answered);
    logic [31:0] data;
    answered = 1'b0;
    for (int i = 0; i < 4 * max_frames; i++) begin
      reg_read(e, RegTxState, data);
      if (data[15]) begin
        answered = 1'b1;
        break;
      end
      repeat (M / 4) @(posedge clk);
    end
  endtask

  // Overhead with a correct CRC, for forged rows
  function automatic kvr_frm_overhead_t forge_overhead(int unsigned fc, int unsigned mode,
                                                       int unsigned rows);
    kvr_frm_overhead_t overhead;
    overhead      = '0;
    overhead.fc   = 8'(fc);
    overhead.mode = 3'(mode);
    overhead.rows = 12'(rows);
    overhead.crc  = overhead_crc(overhead);
    return overhead;
  endfunction

  // ===========================================================================
  // Cases
  // ===========================================================================

  // Random offsets, order, skew and gaps in both directions
  task automatic case_link_basic(string name);

    random_line(0, Cfg.DeskewDepth / 4, 5);
    random_line(1, Cfg.DeskewDepth / 4, 5);
    line_ready_percent(0, 90);
    line_ready_percent(1, 90);
    source_percent = '{95, 95};
    sink_percent = '{95, 95};
    bring_up(1, 0);
    wait_frames(20);
    expect_clean_line(0);
    if (!loopback) expect_clean_line(1);
    finish_case();
  endtask

  // Lane j at offset base + 8j, modulo 32: eight runs cover every offset
  task automatic case_offsets();
    int unsigned value;

    value = 0;
    void'($value$plusargs("offset_base=%d", value));
    for (int lane = 0; lane < Lanes; lane++) begin
      g_line_settings(0, lane, lane, (value + 8 * lane) % 32, lane, 0);
      g_line_settings(1, lane, Lanes - 1 - lane, (value + 8 * lane + 4) % 32, 0, 0);
    end
    bring_up(0, 0);
    wait_frames(12);
    expect_clean_line(0);
    expect_clean_line(1);
    finish_case();
  endtask

  // Lane order number `perm`, taken as a permutation index
  task automatic case_lane_order();
    int unsigned value;

    int unsigned index = 0;
    int unsigned pool[$];
    void'($value$plusargs("perm=%d", index));
    for (int lane = 0; lane < Lanes; lane++) pool.push_back(lane);
    for (int lane = 0; lane < Lanes; lane++) begin
      int unsigned pick;
      int unsigned count;
      count = Lanes - lane;
      pick  = index % count;
      index = index / count;
      g_line_settings(0, lane, pool[pick], $urandom % 32, $urandom % 4, 3);
      g_line_settings(1, Lanes - 1 - lane, pool[pick], $urandom % 32, $urandom % 4, 3);
      pool.delete(pick);
    end
    line_ready_percent(0, 95);
    line_ready_percent(1, 95);
    bring_up(0, 0);
    wait_frames(10);
    expect_clean_line(0);
    expect_clean_line(1);
    finish_case();
  endtask

  // Skew of exactly the limit, and one word beyond it
  task automatic case_max_skew(string name);

    int unsigned limit;
    limit = Cfg.DeskewDepth / 2 + ((name == "skew_beyond") ? 1 : 0);
    for (int lane = 0; lane < Lanes; lane++) begin
      g_line_settings(0, lane, Lanes - 1 - lane, $urandom % 32, 0, 0);
      g_line_settings(1, lane, lane, $urandom % 32, 0, 0);
    end
    g_line_settings(0, Lanes - 1, 0, 7, limit, 0);
    g_line_settings(1, 0, 0, 19, limit, 0);
    bring_up(0, 0);
    wait_frames(12);
    if (name == "max_skew") begin
      expect_clean_line(0);
      expect_clean_line(1);
    end else begin
      expect_reg(0, RegRxState, 32'h10, 0, "RX_STATE.ALIGNED");
      expect_nonzero(0, RegSkewErrors, "SKEW_ERRORS");
    end
    finish_case();
  endtask

  // Independent lane gaps with a line that idles too
  task automatic case_gaps();

    random_line(0, Cfg.DeskewDepth / 4, 15);
    random_line(1, Cfg.DeskewDepth / 4, 15);
    line_ready_percent(0, 80);
    line_ready_percent(1, 80);
    bring_up(2, 1);
    wait_frames(20);
    expect_clean_line(0);
    expect_clean_line(1);
    finish_case();
  endtask

  // Bit error ratio of 1e-2 on every lane over 1,000 frames
  task automatic case_line_errors();
    int unsigned value;

    int unsigned frames = 1000;
    void'($value$plusargs("frames=%d", frames));
    random_line(0, 8, 0);
    random_line(1, 8, 0);
    bring_up(1, 1);
    wait_frames(6);
    line_errors(0, 10_000, 1'b0);
    line_errors(1, 10_000, 1'b0);
    wait_frames(frames);
    line_errors(0, 0, 1'b0);
    line_errors(1, 0, 1'b0);
    expect_clean_line(0);
    expect_clean_line(1);
    finish_case();
  endtask

  // Alignment words with 3 and with 4 bit errors, and a forged overhead
  // that passes its CRC on one lane
  task automatic case_alignment_errors();

    random_line(0, 4, 0);
    random_line(1, 4, 0);
    line_inject(0, 10, 0, 1, 32'h8100_0100);
    line_inject(0, 14, 0, 2, 32'h0810_4001);
    line_replace(0, 18, 2, 0, 32'(forge_overhead(3, 2, modes[2]) >> 32));
    line_replace(0, 18, 3, 0, 32'(forge_overhead(3, 2, modes[2])));
    bring_up(0, 0);
    wait_frames(24);
    expect_reg(1, RegDropFrames, '1, 1, "DROPPED_FRAMES");
    expect_reg(1, RegMismatches, '1, 0, "MISMATCHES");
    expect_reg(1, RegAlignLosses, '1, 0, "ALIGN_LOSSES");
    finish_case();
  endtask

  // Every FEC row overwritten on the line: no BIP error
  task automatic case_fec_overwrite();

    random_line(0, 4, 2);
    random_line(1, 4, 2);
    line_errors(0, 0, 1'b1);
    line_errors(1, 0, 1'b1);
    bring_up(1, 2);
    wait_frames(16);
    for (int lane = 0; lane < Lanes; lane++) begin
      expect_reg(0, RegBipErrors + 8'(4 * lane), '1, 0, "BIP_ERRORS");
      expect_reg(1, RegBipErrors + 8'(4 * lane), '1, 0, "BIP_ERRORS");
    end
    finish_case();
  endtask

  // Far end reset, then its transmitter toggled, in mid-traffic
  task automatic case_far_reset(string name);

    random_line(0, 4, 2);
    random_line(1, 4, 2);
    bring_up(1, 1);
    wait_frames(8);
    repeat ($urandom % M) @(posedge clk);
    if (name == "far_reset") begin
      source_on[1] = 1'b0;
      reset_end(1, 8);
      start_end(1, 1, 1'b0);
    end else begin
      reg_write(1, RegCtrl, 32'h2);
      repeat (M + $urandom % M) @(posedge clk);
      reg_write(1, RegCtrl, 32'h3);
    end
    wait_frames(12);
    expect_nonzero(0, RegDropFrames, "DROPPED_FRAMES");
    finish_case();
  endtask

  // One switch each way, one after the other, then both at once
  task automatic case_switch_basic();
    bit          done;

    random_line(0, 4, 2);
    random_line(1, 4, 2);
    bring_up(0, 0);
    wait_frames(6);
    reg_write(0, RegSwitch, 1);
    wait_switch_idle(0, 40, done);
    kvr_tb_pkg::check(done, "end A: switch did not end");
    expect_reg(0, RegTxState, 32'h7, 1, "TX_STATE.TX_MODE");
    reg_write(1, RegSwitch, 2);
    wait_switch_idle(1, 40, done);
    kvr_tb_pkg::check(done, "end B: switch did not end");
    fork
      reg_write(0, RegSwitch, 3);
      reg_write(1, RegSwitch, 4);
    join
    fork
      wait_switch_idle(0, 40, done);
      wait_switch_idle(1, 40, done);
    join
    wait_frames(4);
    expect_reg(0, RegTxSwitches, '1, 2, "TX_SWITCHES");
    expect_reg(1, RegTxSwitches, '1, 2, "TX_SWITCHES");
    expect_reg(1, RegRxSwitches, '1, 2, "RX_SWITCHES");
    expect_clean_line(0);
    expect_clean_line(1);
    finish_case();
  endtask

  // Many switches between random loaded modes, both ways at once
  task automatic case_switch_many();
    int unsigned switches = 200;
    void'($value$plusargs("switches=%d", switches));
    random_line(0, 8, 0);
    random_line(1, 8, 0);
    for (int m = 0; m < NumModes; m++) modes[m] = 1 + $urandom % D;
    modes[0] = D;
    bring_up(0, 0);
    wait_frames(6);
    for (int e = 0; e < Ends; e++) begin
      fork
        automatic int end_index = e;
        begin
          int unsigned mode = 0;
          for (int i = 0; i < switches; i++) begin
            int unsigned next;
            bit idle;
            next = (mode + 1 + $urandom % (NumModes - 1)) % NumModes;
            set_switch_cfg(end_index, 1 + $urandom % 7, 16);
            reg_write(end_index, RegSwitch, next);
            wait_switch_idle(end_index, 60, idle);
            kvr_tb_pkg::check(idle, $sformatf("end %s: switch %0d did not end",
                                              end_name[end_index], i));
            mode = next;
          end
        end
      join_none
    end
    wait fork;
    wait_frames(4);
    expect_reg(0, RegTxSwitches, '1, switches, "TX_SWITCHES");
    expect_reg(1, RegTxSwitches, '1, switches, "TX_SWITCHES");
    expect_reg(0, RegUnderruns, '1, 0, "UNDERRUN_ROWS");
    expect_reg(1, RegUnderruns, '1, 0, "UNDERRUN_ROWS");
    expect_clean_line(0);
    expect_clean_line(1);
    finish_case();
  endtask

  // Refuse on a P mismatch, and a timeout with a deaf far end
  task automatic case_refuse_timeout();
    bit          done;

    random_line(0, 4, 0);
    random_line(1, 4, 0);
    bring_up(0, 0);
    wait_frames(5);
    reg_write(1, RegModeTable + 8'(4 * 2), modes[2] + 1);
    reg_write(0, RegSwitch, 2);
    wait_switch_idle(0, 40, done);
    expect_reg(0, RegFailSwitch, '1, 1, "FAILED_SWITCH");
    expect_reg(0, RegTxState, 32'h7, 0, "TX_STATE.TX_MODE");
    set_switch_cfg(0, 4, 3);
    reg_write(1, RegCtrl, 32'h1);
    reg_write(0, RegSwitch, 1);
    wait_switch_idle(0, 40, done);
    expect_reg(0, RegFailSwitch, '1, 2, "FAILED_SWITCH");
    expect_reg(0, RegTxState, 32'h7, 0, "TX_STATE.TX_MODE");

    // The deaf far end never answered, so a new request waits until TX_EN
    // is set again
    reg_write(1, RegCtrl, 32'h3);
    wait_frames(3);
    expect_reg(0, RegTxState, 32'h8000, 0, "TX_STATE.ANSWERED");
    write_expect(0, RegSwitch, 1, RespSlverr);
    reg_write(0, RegCtrl, 32'h2);
    reg_write(0, RegCtrl, 32'h3);
    expect_reg(0, RegTxState, 32'h8000, 32'h8000, "TX_STATE.ANSWERED");
    wait_frames(6);
    set_switch_cfg(0, 4, 16);
    reg_write(0, RegSwitch, 1);
    wait_switch_idle(0, 40, done);
    expect_reg(0, RegTxState, 32'h7, 1, "TX_STATE.TX_MODE");
    finish_case();
  endtask

  // An accept that arrives after a timeout of one frame, then a new
  // request that must not take it
  task automatic case_late_accept();
    bit          done;

    random_line(0, 8, 0);
    random_line(1, 8, 0);
    bring_up(0, 0);
    wait_frames(5);
    set_switch_cfg(0, 3, 1);
    reg_write(0, RegSwitch, 1);
    wait_switch_idle(0, 40, done);
    wait_answered(0, 10, done);
    kvr_tb_pkg::check(done, "end A: the first request was never answered");
    set_switch_cfg(0, 3, 16);
    reg_write(0, RegSwitch, 2);
    wait_switch_idle(0, 40, done);
    wait_frames(4);
    expect_clean_line(1);
    finish_case();
  endtask

  // Every kind of refused write
  task automatic case_refused_writes();
    bit          done;
    logic [31:0] data;
    logic [ 1:0] resp;

    random_line(0, 4, 0);
    random_line(1, 4, 0);
    fork
      reset_end(0, 4);
      reset_end(1, 4);
    join
    line_start(0);
    line_start(1);
    load_table(0);
    write_expect(0, RegSwitch, 1, RespSlverr);
    write_expect(0, RegCtrl, 32'h1, RespOkay);
    write_expect(0, RegCtrl, 32'h0, RespOkay);
    write_expect(0, RegStartMode, 6, RespOkay);
    write_expect(0, RegCtrl, 32'h1, RespSlverr);
    expect_reg(0, RegCtrl, '1, 0, "CTRL");
    write_expect(0, RegStartMode, 0, RespOkay);
    write_expect(0, RegSwitchCfg, 32'h0000_1000, RespSlverr);
    write_expect(0, RegSwitchCfg, 32'h0000_0003, RespSlverr);
    write_expect(0, RegModeTable + 8'(4 * 6), D + 1, RespSlverr);
    write_expect(0, RegModeTable + 8'(4 * 6), D, RespOkay);
    write_expect(0, RegModeTable + 8'(4 * 6), 0, RespOkay);
    write_expect(0, 8'hE0, 0, RespSlverr);
    read(0, 8'hFC, data, resp);
    kvr_tb_pkg::check(resp == RespSlverr && data == 0, "unmapped read not SLVERR 0");
    write_expect(0, RegId, 0, RespOkay);
    expect_reg(0, RegId, '1, IdValue, "ID");
    start_end(1, 0, 1'b0);
    reg_write(0, RegIrqEnable, 32'h3FF);
    reg_write(0, RegCtrl, 32'h3);
    source_on[0] = 1'b1;
    wait_frames(5);
    write_expect(0, RegModeTable, 5, RespSlverr);
    write_expect(0, RegSwitch, 5, RespSlverr);
    write_expect(0, RegSwitch, 0, RespSlverr);
    set_switch_cfg(0, 7, 16);
    write_expect(0, RegSwitch, 1, RespOkay);
    write_expect(0, RegSwitch, 2, RespSlverr);
    write_expect(0, RegModeTable + 8'(4 * 1), 9, RespSlverr);
    write_expect(0, RegModeTable + 8'(4 * 6), 9, RespOkay);
    wait_switch_idle(0, 40, done);
    write_expect(0, RegModeTable + 8'(4 * 1), 9, RespSlverr);
    write_expect(0, RegModeTable, 9, RespSlverr);
    write_expect(0, RegModeTable + 8'(4 * 7), 9, RespOkay);
    expect_reg(0, RegStatus, 32'h100, 32'h100, "STATUS.REFUSED");
    write_expect(0, RegStatus, 32'h100, RespOkay);
    expect_reg(0, RegStatus, 32'h100, 0, "STATUS.REFUSED after clear");
    finish_case();
  endtask

  // The far receiver loses alignment during a countdown, and its host
  // tries to rewrite the accepted entry meanwhile
  task automatic case_rewrite_unaligned();
    bit          done;

    random_line(0, 4, 0);
    random_line(1, 4, 0);
    bring_up(0, 0);
    wait_frames(5);
    set_switch_cfg(0, 7, 16);
    reg_write(0, RegSwitch, 1);
    wait_tx_state(0, 2'd2, 20, done);
    kvr_tb_pkg::check(done, "end A: no countdown");
    line_stop(0, 0, 1'b1);
    repeat (2 * M) @(posedge clk);
    write_expect(1, RegModeTable + 8'(4 * 1), modes[1] + 1, RespSlverr);
    line_stop(0, 0, 1'b0);
    wait_switch_idle(0, 40, done);
    wait_frames(10);
    expect_nonzero(1, RegAlignLosses, "ALIGN_LOSSES");
    finish_case();
  endtask

  // The countdown frames and the switch frame reach the far end with a
  // bad CRC on every lane
  task automatic case_countdown_unread();
    bit          done;

    random_line(0, 4, 0);
    random_line(1, 4, 0);
    g_end[0].u_line.hide_countdown = 1'b1;
    bring_up(0, 0);
    wait_frames(5);
    set_switch_cfg(0, 2, 16);
    reg_write(0, RegSwitch, 1);
    wait_switch_idle(0, 40, done);
    kvr_tb_pkg::check(done, "end A: switch did not end");
    wait_frames(6);
    expect_nonzero(1, RegDropFrames, "DROPPED_FRAMES");
    finish_case();
  endtask

  // Every-row delivery across switches
  task automatic case_all_rows();
    bit          done;

    random_line(0, 4, 2);
    random_line(1, 4, 2);
    fork
      reset_end(0, 4);
      reset_end(1, 4);
    join
    line_start(0);
    line_start(1);
    fork
      start_end(0, 1, 1'b0);
      start_end(1, 1, 1'b1);
    join
    wait_frames(6);
    reg_write(0, RegSwitch, 2);
    wait_switch_idle(0, 40, done);
    wait_frames(3);
    reg_write(0, RegSwitch, 0);
    wait_switch_idle(0, 40, done);
    finish_case();
  endtask

  // Slow client source, then a long sink stall
  task automatic case_underrun_overflow();

    random_line(0, 4, 0);
    random_line(1, 4, 0);
    source_percent = '{60, 100};
    bring_up(0, 0);
    wait_frames(6);
    expect_nonzero(0, RegUnderruns, "UNDERRUN_ROWS");
    source_percent = '{100, 100};
    wait_frames(2);
    sink_hold[1] = 1'b1;
    repeat (40 + $urandom % 40) @(posedge clk);
    sink_hold[1] = 1'b0;
    wait_frames(3);
    expect_nonzero(1, RegDropRows, "DROPPED_ROWS");
    expect_reg(1, RegStatus, 32'h10, 32'h10, "STATUS.OVERFLOW");
    finish_case();
  endtask

  // Reset of one end in mid-traffic, with an access in the first cycle
  task automatic case_reset_mid();

    random_line(0, 4, 2);
    random_line(1, 4, 2);
    bring_up(0, 0);
    wait_frames(6);
    repeat ($urandom % M) @(posedge clk);
    source_on[0] = 1'b0;
    reset_end(0, 3);
    expect_reg(0, RegId, '1, IdValue, "ID after reset");
    expect_reg(0, RegCtrl, '1, 0, "CTRL after reset");
    start_end(0, 0, 1'b0);
    wait_frames(10);
    expect_clean_line(0);
    finish_case();
  endtask

  // Each enable cleared in mid-frame and set again
  task automatic case_enables_mid();

    random_line(0, 4, 2);
    random_line(1, 4, 2);
    bring_up(0, 0);
    wait_frames(6);
    repeat ($urandom % M) @(posedge clk);
    reg_write(0, RegCtrl, 32'h2);
    repeat ($urandom % M) @(posedge clk);
    reg_write(0, RegCtrl, 32'h3);
    wait_frames(6);
    repeat ($urandom % M) @(posedge clk);
    reg_write(1, RegCtrl, 32'h1);
    repeat ($urandom % M) @(posedge clk);
    reg_write(1, RegCtrl, 32'h3);
    wait_frames(8);
    expect_reg(0, RegRxState, 32'h10, 32'h10, "RX_STATE.ALIGNED");
    expect_reg(1, RegRxState, 32'h10, 32'h10, "RX_STATE.ALIGNED");
    finish_case();
  endtask

  // Rate and latency: every lane valid in every cycle, P of +rows
  task automatic case_perf();
    int unsigned value;

    value = D;
    void'($value$plusargs("rows=%d", value));
    modes[5] = value;
    random_line(0, 0, 0);
    random_line(1, 0, 0);
    for (int lane = 0; lane < Lanes; lane++) begin
      g_line_settings(0, lane, lane, 0, 0, 0);
      g_line_settings(1, lane, lane, 0, 0, 0);
    end
    bring_up(5, 5);
    wait_frames(12);
    expect_reg(0, RegUnderruns, '1, 0, "UNDERRUN_ROWS");
    expect_reg(1, RegUnderruns, '1, 0, "UNDERRUN_ROWS");
    finish_case();
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  task automatic run_case(string name);
    case (name)
      "link_basic", "loopback": case_link_basic(name);
      "offsets": case_offsets();
      "lane_order": case_lane_order();
      "max_skew", "skew_beyond": case_max_skew(name);
      "gaps": case_gaps();
      "line_errors": case_line_errors();
      "alignment_errors": case_alignment_errors();
      "fec_overwrite": case_fec_overwrite();
      "far_reset", "far_toggle": case_far_reset(name);
      "switch_basic": case_switch_basic();
      "switch_many": case_switch_many();
      "refuse_timeout": case_refuse_timeout();
      "late_accept": case_late_accept();
      "refused_writes": case_refused_writes();
      "rewrite_unaligned": case_rewrite_unaligned();
      "countdown_unread": case_countdown_unread();
      "all_rows": case_all_rows();
      "underrun_overflow": case_underrun_overflow();
      "reset_mid": case_reset_mid();
      "enables_mid": case_enables_mid();
      "perf": case_perf();
      default: run_order_case(name);
    endcase
  endtask
