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

  // Reset leaves the last request unanswered, so the first request after
  // it waits for the T-th frame of the enable (Interface Specification,
  // section 8.1)
  task automatic expect_first_answer(int e);
    bit answered;
    wait_answered(e, 32, answered);
    kvr_tb_pkg::check(answered, $sformatf("end %s: not answered after T frames of the enable",
                                          end_name[e]));
  endtask

  // Waits for a request of end e to end and for the frame after it to go
  // out, so that its end is counted whichever frame of it the design took
  task automatic wait_request_end(int e, string what);
    bit     done;
    longint row0;
    wait_switch_idle(e, 20, done);
    kvr_tb_pkg::check(done, $sformatf("end %s: %s did not end", end_name[e], what));
    order_next_row0(e, row0);
    repeat (HeaderRows + 4) @(posedge clk);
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

  // Alignment words with 6 and with 7 bit errors, and a forged overhead
  // that passes its CRC on one lane
  task automatic case_alignment_errors();

    random_line(0, 4, 0);
    random_line(1, 4, 0);
    line_inject(0, 10, 0, 1, 32'h8102_4101);
    line_inject(0, 14, 0, 2, 32'h0810_4701);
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

    // A short T ends the wait after reset within the settling frames. The
    // lane gaps let the skew drift further the longer a run lasts, which at
    // M = 4,096 can exceed the limit.
    fork
      set_switch_cfg(0, DefaultCountdown, 4);
      set_switch_cfg(1, DefaultCountdown, 4);
    join
    wait_frames(6);
    fork
      expect_first_answer(0);
      expect_first_answer(1);
    join
    fork
      set_switch_cfg(0, DefaultCountdown, DefaultTimeout);
      set_switch_cfg(1, DefaultCountdown, DefaultTimeout);
    join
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
    fork
      expect_first_answer(0);
      expect_first_answer(1);
    join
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
    expect_first_answer(0);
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
    // is set again and T frames have been sent
    reg_write(1, RegCtrl, 32'h3);
    wait_frames(3);
    expect_reg(0, RegTxState, 32'h8000, 0, "TX_STATE.ANSWERED");
    write_expect(0, RegSwitch, 1, RespSlverr);
    reg_write(0, RegCtrl, 32'h2);
    reg_write(0, RegCtrl, 32'h3);
    expect_reg(0, RegTxState, 32'h8000, 0, "TX_STATE.ANSWERED after the enable");
    write_expect(0, RegSwitch, 1, RespSlverr);
    wait_answered(0, 8, done);
    kvr_tb_pkg::check(done, "end A: not answered after T frames of the enable");
    wait_frames(2);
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
    expect_first_answer(0);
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
    expect_first_answer(0);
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

    // The request was answered, so only TX_EN refuses this one
    write_expect(0, RegCtrl, 32'h2, RespOkay);
    write_expect(0, RegSwitch, 2, RespSlverr);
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
    expect_first_answer(0);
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
    expect_first_answer(0);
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
    expect_first_answer(0);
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

  // Bit error ratio of 1e-2 on every lane of a looped-back line at P = 900,
  // one draw of the errors and the line per +line_seed
  task automatic case_line_error_rate();
    int unsigned frames = 1000;
    int unsigned draw = 1;
    logic [31:0] errors;

    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("line_seed=%d", draw));
    void'($urandom(seed + 7919 * draw));
    modes[5] = 900;
    random_line(0, 30, 0);
    g_line_settings(0, 0, g_end[0].u_line.perm[0], $urandom % 32, 0, 0);
    g_line_settings(0, 1, g_end[0].u_line.perm[1], $urandom % 32, 30, 0);
    bring_up(5, 5);
    wait_frames(6);
    expect_reg(0, RegRxState, 32'h1F, 32'h1D, "RX_STATE before the errors");
    line_errors(0, 10_000, 1'b0);
    wait_frames(frames);
    line_errors(0, 0, 1'b0);
    wait_frames(2);
    expect_clean_line(0);
    expect_reg(0, RegMismatches, '1, 0, "MISMATCHES");
    expect_reg(0, RegRxState, 32'h1F, 32'h1D, "RX_STATE after the errors");
    reg_read(0, RegCrcErrors, errors);
    $display("line_error_rate: line seed %0d, %0d frames, %0d bit errors, %0d CRC errors",
             draw, frames, g_end[0].u_line.errors_injected, errors);
    finish_case();
  endtask

  // Start-up sweep: RX_EN set at every phase around the row 0 of the early
  // lane, the other lanes 40 words later
  task automatic case_startup_skew();
    localparam int unsigned Skew = 40;
    localparam int          First = -4;
    localparam int          Last = Skew + 6;

    bit          hits[int];
    longint      row0;
    longint      started;
    longint      worst;
    longint      base;
    longint      waited;
    longint      served;
    order_access_t access;
    int unsigned early;

    order_lines();
    early = $urandom % Lanes;
    for (int lane = 0; lane < Lanes; lane++)
      g_line_settings(1, lane, g_end[1].u_line.perm[lane], $urandom % 32,
                      (lane == early) ? 0 : Skew, 0);
    bring_up(1, 1);
    order_wait_aligned(0, 12);
    expect_reg(0, RegSkewErrors, '1, 0, "SKEW_ERRORS at the first start");
    worst = 0;
    for (int round = 0; round < 3; round++) begin
      for (int phase = First; phase <= Last; phase++) begin
        if (round > 0 && hits.exists(phase)) continue;
        reg_write(0, RegCtrl, 32'h1);

        // Row 0 of B goes out every M cycles, and the early lane carries it
        // to A in the next cycle
        order_next_row0(1, row0);
        order_access_at(0, 1'b1, row0 + FrameCycles + longint'(phase), RegCtrl, 32'h3, access);
        kvr_tb_pkg::check(access.resp == RespOkay, "end A: RX_EN write refused");
        started = access.serve;
        served = access.serve - row0 - FrameCycles;
        hits[int'(served)] = 1'b1;
        base = beats_out[0];
        waited = 0;
        while (beats_out[0] == base && waited < 8 * M) begin
          @(posedge clk);
          waited++;
        end
        kvr_tb_pkg::check(beats_out[0] != base,
                          $sformatf("end A: no beat within 8 frames of RX_EN at phase %0d",
                                    served));
        kvr_tb_pkg::check(order_cycle - started <= 5 * M,
                          $sformatf("end A: first beat %0d cycles after RX_EN at phase %0d",
                                    order_cycle - started, served));
        if (order_cycle - started > worst) worst = order_cycle - started;
        expect_reg(0, RegSkewErrors, '1, 0,
                   $sformatf("SKEW_ERRORS after RX_EN at phase %0d", served));
        expect_reg(0, RegRxState, 32'h18, 32'h18, "RX_STATE aligned with a mode");
      end
    end
    for (int phase = 0; phase <= Skew + 1; phase++)
      kvr_tb_pkg::check(hits.exists(phase), $sformatf("start-up sweep missed phase %0d", phase));
    $display("startup_skew: %0d phases, early lane %0d, worst first beat %0d cycles (%0d.%02d frames)",
             hits.size(), early, worst, worst / M, (100 * (worst % M)) / M);
    finish_case();
  endtask

  // A far end that answered an old request and then reads nothing of this
  // end, and a request after TX_EN is set again that carries the old REQ_ID
  task automatic case_stale_answer(string name);
    bit              refuse;
    bit              done;
    longint          row0;
    longint          enabled;
    longint          requested;
    order_access_t   enable;
    int unsigned     sent_req;
    int unsigned     sent_cd;
    int unsigned     wrong_mode;
    logic [31:0]     dropped;
    logic [31:0]     after;
    longint unsigned delivered;

    refuse = (name == "stale_refuse_after_enable");
    order_lines();
    for (int m = 1; m < NumModes; m++) modes[m] = 101 * m;
    modes[0] = 808;
    fork
      reset_end(0, 4);
      reset_end(1, 4);
    join
    line_start(0);
    line_start(1);
    start_end(0, 1, 1'b0);
    if (refuse) modes[4] = 0;
    start_end(1, 1, 1'b0);
    modes[4] = 404;
    set_switch_cfg(0, 2, 4);
    order_wait_aligned(0, 12);
    order_wait_aligned(1, 12);
    expect_first_answer(0);

    // Request A: the far end reads its first two frames, and its answer
    // reaches this end only after the timeout
    line_bad_crc(1, 1'b1);
    order_next_row0(0, row0);
    repeat (M / 2) @(posedge clk);
    reg_write(0, RegSwitch, 4);
    repeat (3) order_next_row0(0, row0);
    line_bad_crc(0, 1'b1);
    wait_request_end(0, "request A");
    expect_reg(0, RegFailSwitch, '1, 1, "FAILED_SWITCH after request A");
    expect_reg(0, RegTxState, 32'h8800, 32'h0800, "TX_STATE REQ_ID and ANSWERED after request A");
    expect_reg(1, RegRxState, 32'h30000, refuse ? 32'h20000 : 32'h10000, "far RX_STATE.ANSWER");
    line_bad_crc(1, 1'b0);
    wait_answered(0, 6, done);
    kvr_tb_pkg::check(done, "end A: the late answer to request A was not taken");

    // Request B times out, and the next request waits for its answer
    reg_write(0, RegSwitch, 3);
    wait_request_end(0, "request B");
    expect_reg(0, RegFailSwitch, '1, 2, "FAILED_SWITCH after request B");
    write_expect(0, RegSwitch, 4, RespSlverr);

    // TX_EN set again: a request waits for the T-th frame of the enable
    reg_write(0, RegCtrl, 32'h2);
    reg_write(0, RegModeTable + 8'(4 * 4), 444);
    order_write(0, RegCtrl, 32'h3, enable);
    kvr_tb_pkg::check(enable.resp == RespOkay, "end A: TX_EN set refused");
    enabled = enable.serve;
    write_expect(0, RegSwitch, 4, RespSlverr);
    repeat (2) order_next_row0(0, row0);
    expect_reg(0, RegTxState, 32'h8000, 0, "TX_STATE.ANSWERED two frames after the enable");
    wait_answered(0, 8, done);
    kvr_tb_pkg::check(done, "end A: request B never counted as answered after the enable");
    kvr_tb_pkg::check(frames_after(0, enabled) >= 4,
                      $sformatf("end A: answered after %0d frames of the enable, T is 4",
                                frames_after(0, enabled)));

    // Request C carries REQ_ID a again. The far end's kept answer names it,
    // so C runs to its timeout.
    order_next_row0(0, row0);
    repeat (M / 2) @(posedge clk);
    reg_write(0, RegSwitch, 4);
    requested = order_cycle;
    expect_reg(0, RegTxState, 32'h0F37, 32'h0C11, "TX_STATE of request C");
    repeat (3) order_next_row0(0, row0);
    expect_reg(0, RegTxState, 32'h0037, 32'h0011, "TX_STATE two frames into request C");
    expect_reg(0, RegFailSwitch, '1, 2, "FAILED_SWITCH two frames into request C");
    wait_request_end(0, "request C");
    expect_reg(0, RegFailSwitch, '1, 3, "FAILED_SWITCH after request C");
    expect_reg(0, RegTxSwitches, '1, 0, "TX_SWITCHES");
    expect_reg(0, RegTxState, 32'h0037, 32'h0001, "TX_STATE after request C");

    // Frames since the enable: no countdown, mode 1, and C on exactly T frames
    sent_req = 0;
    sent_cd = 0;
    wrong_mode = 0;
    for (int i = 0; i < order_frames[0].size(); i++) begin
      if (order_frames[0][i].row0 <= enabled || order_frames[0][i].words < 2) continue;
      if (order_frames[0][i].overhead.cd != 0) sent_cd++;
      if (order_frames[0][i].overhead.mode != 1) wrong_mode++;
      if (order_frames[0][i].row0 > requested && order_frames[0][i].overhead.req) sent_req++;
    end
    kvr_tb_pkg::check(sent_cd == 0 && wrong_mode == 0 && sent_req == 4,
                      $sformatf({"end A: since the enable %0d frames with CD, %0d not in mode 1, ",
                                 "request C on %0d frames, expected 0, 0 and 4"},
                                sent_cd, wrong_mode, sent_req));

    // The far end reads this end again and delivers its beats in mode 1
    line_bad_crc(0, 1'b0);
    wait_frames(6);
    order_wait_aligned(1, 12);
    expect_reg(1, RegRxState, 32'h1F, 32'h19, "far RX_STATE after it reads again");
    reg_read(1, RegDropFrames, dropped);
    delivered = beats_out[1];
    wait_frames(4);
    reg_read(1, RegDropFrames, after);
    kvr_tb_pkg::check(after == dropped, $sformatf("end B: %0d frames dropped while reading again",
                                                  after - dropped));
    kvr_tb_pkg::check(beats_out[1] - delivered >= 3 * modes[1],
                      $sformatf("end B: %0d beats in four frames of P %0d",
                                beats_out[1] - delivered, modes[1]));
    finish_case();
  endtask

  // An accept read after the row 0 of the T-th request frame and before the
  // row 0 of the next one starts the countdown
  task automatic case_accept_before_timeout();
    bit     done;
    longint row0;

    order_lines();
    fork
      reset_end(0, 4);
      reset_end(1, 4);
    join
    line_start(0);
    line_start(1);

    // B's frames run half a frame after A's, so B's overhead reaches A in
    // the middle of A's frame
    start_end(0, 0, 1'b0);
    order_next_row0(0, row0);
    repeat (M / 2) @(posedge clk);
    start_end(1, 0, 1'b0);
    set_switch_cfg(0, 2, 4);
    order_wait_aligned(0, 12);
    order_wait_aligned(1, 12);
    expect_first_answer(0);

    // B answers at once, but A reads nothing of B until its fourth request
    // frame has gone out
    line_bad_crc(1, 1'b1);
    order_next_row0(0, row0);
    repeat (M / 4) @(posedge clk);
    reg_write(0, RegSwitch, 1);
    repeat (4) order_next_row0(0, row0);
    repeat (HeaderRows + 4) @(posedge clk);
    line_bad_crc(1, 1'b0);
    repeat (M / 4) @(posedge clk);
    expect_reg(0, RegTxState, 32'h30, 32'h10, "TX_STATE in the fourth request frame");
    expect_reg(0, RegFailSwitch, '1, 0, "FAILED_SWITCH in the fourth request frame");
    wait_switch_idle(0, 20, done);
    kvr_tb_pkg::check(done, "end A: request did not end");
    wait_frames(2);
    expect_reg(0, RegTxSwitches, '1, 1, "TX_SWITCHES");
    expect_reg(0, RegFailSwitch, '1, 0, "FAILED_SWITCH");
    expect_reg(0, RegTxState, 32'h7, 1, "TX_STATE.TX_MODE");
    finish_case();
  endtask

  // Resets of exactly one rising edge, from power-up and in mid-traffic,
  // each followed by an access presented from the release
  task automatic first_access_after_reset(int e, bit is_write);
    logic [31:0] data;
    logic [ 1:0] resp;
    order_quick(e);
    if (is_write) begin
      write(e, RegIrqEnable, 32'h155, resp);
      kvr_tb_pkg::check(resp == RespOkay && order_aw_accept[e] == order_release[e] + 1 &&
                        order_w_accept[e] == order_release[e] + 1,
                        $sformatf("end %s: write after a one-edge reset resp %0d at edges %0d/%0d",
                                  end_name[e], resp, order_aw_accept[e] - order_release[e] + 1,
                                  order_w_accept[e] - order_release[e] + 1));
      expect_reg(e, RegIrqEnable, '1, 32'h155, "IRQ_ENABLE after a one-edge reset");
    end else begin
      read(e, RegCtrl, data, resp);
      kvr_tb_pkg::check(resp == RespOkay && data == 0 &&
                        order_ar_accept[e] == order_release[e] + 1,
                        $sformatf("end %s: read after a one-edge reset %h resp %0d at edge %0d",
                                  end_name[e], data, resp,
                                  order_ar_accept[e] - order_release[e] + 1));
    end
    kvr_tb_pkg::check(order_presented_at_release[e],
                      $sformatf("end %s: access not presented at edge 1", end_name[e]));
  endtask

  task automatic case_reset_one_edge();
    longint          row0;
    longint unsigned delivered;

    // No skew, so the row 0 words of every lane arrive in one cycle and each
    // reset edge lands a known number of cycles after them
    random_line(0, 0, 0);
    random_line(1, 0, 0);

    // Both ends held in reset since time zero see one rising edge of it
    @(posedge clk);
    #0.1 rst_n = '1;
    fork
      first_access_after_reset(0, 1'b1);
      first_access_after_reset(1, 1'b0);
    join
    line_start(0);
    line_start(1);
    fork
      start_end(0, 1, 1'b0);
      start_end(1, 2, 1'b0);
    join
    order_wait_aligned(0, 12);
    order_wait_aligned(1, 12);

    // In mid-traffic: a locked receiver, and on every other round a
    // receiver still hunting after the restart
    for (int round = 0; round < 8; round++) begin
      for (int e = 0; e < Ends; e++) begin
        for (int repeat_index = 0; repeat_index <= round % 2; repeat_index++) begin
          order_next_row0(1 - e, row0);
          repeat (round) @(posedge clk);
          source_on[e] = 1'b0;
          reset_end(e, 1);
          first_access_after_reset(e, (round + e + repeat_index) % 2 == 0);
          start_end(e, (e == 0) ? 1 : 2, 1'b0);
        end
        wait_frames(6);
        order_wait_aligned(0, 12);
        order_wait_aligned(1, 12);
      end
    end
    delivered = beats_out[1];
    wait_frames(3);
    kvr_tb_pkg::check(beats_out[1] > delivered, "end B: no beat delivered after the resets");
    finish_case();
  endtask

  // Every client beat that end e takes from the first one that the far end
  // delivers after cycle `from` reaches the far end once and in order. Zero
  // beats are idle rows, because a random client beat is never zero.
  task automatic expect_beats_through(int e, longint from, string what);
    int          far_end;
    int          next;
    int          taken;
    int unsigned delivered;
    order_beat_t beat;

    far_end = 1 - e;
    taken = order_client_beats[e].size();
    next = -1;
    delivered = 0;
    kvr_tb_pkg::check(order_out_beats[far_end].size() != 0 &&
                      order_out_beats[far_end][0].cycle <= from,
                      $sformatf("end %s %s: beat history does not reach back to cycle %0d",
                                end_name[far_end], what, from));
    for (int i = 0; i < order_out_beats[far_end].size(); i++) begin
      beat = order_out_beats[far_end][i];
      if (beat.cycle <= from || beat.data == '0) continue;
      if (next < 0) begin
        for (int j = 0; j < taken && next < 0; j++)
          if (order_client_beats[e][j].data == beat.data) next = j;
        if (next < 0) begin
          kvr_tb_pkg::check_fail($sformatf("end %s %s: beat in %0d is no client beat of end %s",
                                           end_name[far_end], what, beat.cycle, end_name[e]));
          return;
        end
      end else if (next >= taken ||
                   order_client_beats[e][next].data != beat.data) begin
        kvr_tb_pkg::check_fail($sformatf({"end %s %s: beat in %0d is not the next client beat ",
                                          "after %0d delivered ones"},
                                         end_name[far_end], what, beat.cycle, delivered));
        return;
      end
      next++;
      delivered++;
    end
    kvr_tb_pkg::check(next >= 0, $sformatf("end %s %s: no beat delivered after cycle %0d",
                                           end_name[far_end], what, from));
    if (next >= 0)
      kvr_tb_pkg::check(next == taken,
                        $sformatf("end %s %s: %0d beats delivered, then %0d client beats lost",
                                  end_name[far_end], what, delivered, taken - next));
  endtask

  // This end reset while the far end answers its request, then a request
  // that has the REQ_ID and mode of the one before the reset. The far end
  // reads nothing of this end from the reset to that request, so it keeps
  // its answer to the old one.
  task automatic case_reset_stale(string name);
    bit            refuse;
    bit            done;
    bit            found;
    bit            switched;
    longint        row0;
    longint        enabled;
    longint        requested;
    longint        delivering;
    order_access_t enable;
    int unsigned   sent_req;
    int unsigned   sent_cd;
    int unsigned   wrong_mode;
    logic [2:0]    previous_cd;
    order_frame_t  frame;
    logic [31:0]   dropped;
    logic [31:0]   losses;
    logic [31:0]   after;

    refuse = (name == "reset_stale_refuse");
    order_lines();
    for (int m = 1; m < NumModes; m++) modes[m] = 101 * m;
    modes[0] = 808;
    fork
      reset_end(0, 4);
      reset_end(1, 4);
    join
    line_start(0);
    line_start(1);
    start_end(0, 1, 1'b0);
    if (refuse) modes[4] = 0;
    start_end(1, 1, 1'b0);
    modes[4] = 404;
    set_switch_cfg(0, 2, 4);
    order_wait_aligned(0, 12);
    order_wait_aligned(1, 12);
    expect_first_answer(0);

    // Request A, answered by the far end
    reg_write(0, RegSwitch, 4);
    if (refuse) begin
      // The far end reads nothing more of this end, so it keeps its refuse,
      // and one frame goes out after the end of A
      order_wait_rx_state(1, 32'h30000, 32'h20000, 8, done);
      kvr_tb_pkg::check(done, "end B: request A not refused");
      line_bad_crc(0, 1'b1);
      wait_request_end(0, "request A");
      expect_reg(0, RegFailSwitch, '1, 1, "FAILED_SWITCH after request A");
    end else begin
      frame.overhead = '0;
      for (int i = 0; i < 12 && frame.overhead.cd != 2; i++) begin
        order_next_row0(0, row0);
        order_frame_after(0, row0 - 1, frame, found);
      end
      kvr_tb_pkg::check(frame.overhead.cd == 2, "end A: no frame with CD 2 for request A");
      expect_reg(0, RegTxState, 32'h30, 32'h20, "TX_STATE.STATE before the reset");
    end
    expect_reg(1, RegRxState, 32'h30000, refuse ? 32'h20000 : 32'h10000,
               "far RX_STATE.ANSWER before the reset");

    // Reset of this end only, and a SWITCH at once after the enable
    line_bad_crc(0, 1'b1);
    source_on[0] = 1'b0;
    reset_end(0, 2 + $urandom % 3);
    expect_reg(0, RegTxState, '1, 0, "TX_STATE after the reset");
    modes[4] = 444;
    load_table(0);
    reg_write(0, RegStartMode, 1);
    set_switch_cfg(0, 2, 10);
    reg_write(0, RegIrqEnable, 32'h3FF);
    source_on[0] = 1'b1;
    order_write(0, RegCtrl, 32'h3, enable);
    kvr_tb_pkg::check(enable.resp == RespOkay, "end A: TX_EN set refused");
    enabled = enable.serve;
    write_expect(0, RegSwitch, 4, RespSlverr);

    // No answer ends the wait of the enable early
    repeat (2) order_next_row0(0, row0);
    expect_reg(0, RegTxState, 32'h8000, 0, "TX_STATE.ANSWERED two frames after the enable");
    wait_answered(0, 16, done);
    kvr_tb_pkg::check(done, "end A: not answered after T frames of the enable");
    kvr_tb_pkg::check(frames_after(0, enabled) >= 10,
                      $sformatf("end A: answered after %0d frames of the enable, T is 10",
                                frames_after(0, enabled)));

    // The far receiver loses the restarted stream and aligns on it again
    losses = 0;
    for (int i = 0; i < 48 && losses == 0; i++) begin
      reg_read(1, RegAlignLosses, losses);
      if (losses == 0) repeat (M / 4) @(posedge clk);
    end
    kvr_tb_pkg::check(losses != 0, "end B: alignment kept on the restarted stream");
    order_wait_rx_state(1, 32'h10, 32'h10, 12, done);
    kvr_tb_pkg::check(done, "end B: not aligned on the restarted stream");
    expect_reg(1, RegRxState, 32'h30000, refuse ? 32'h20000 : 32'h10000,
               "far RX_STATE.ANSWER before request C");
    if (refuse) reg_write(1, RegModeTable + 8'(4 * 4), 444);

    // Request C carries REQ_ID 1 and mode 4, as A did, and the far end reads
    // it. Until then the far end has no frame mode, so it delivers nothing.
    order_next_row0(0, row0);
    repeat (M / 2) @(posedge clk);
    reg_write(0, RegSwitch, 4);
    requested = order_cycle;
    line_bad_crc(0, 1'b0);
    expect_reg(0, RegTxState, 32'h0F37, 32'h0C11, "TX_STATE of request C");
    order_wait_aligned(1, 12);
    reg_read(1, RegDropFrames, dropped);
    reg_read(1, RegAlignLosses, losses);
    delivering = order_cycle;
    if (refuse) begin
      repeat (2) order_next_row0(0, row0);
      expect_reg(0, RegFailSwitch, '1, 0, "FAILED_SWITCH two frames into request C");
    end
    wait_request_end(0, "request C");
    expect_reg(0, RegFailSwitch, '1, refuse ? 0 : 1, "FAILED_SWITCH after request C");
    expect_reg(0, RegTxSwitches, '1, refuse ? 1 : 0, "TX_SWITCHES");
    expect_reg(0, RegTxState, 32'h0037, refuse ? 32'h0004 : 32'h0001, "TX_STATE after request C");

    // Frames since the enable: C ended before its timeout, by the far end's
    // refuse of C or by a countdown of S frames on its accept of C
    sent_req = 0;
    sent_cd = 0;
    wrong_mode = 0;
    previous_cd = 0;
    switched = 1'b0;
    for (int i = 0; i < order_frames[0].size(); i++) begin
      if (order_frames[0][i].row0 <= enabled || order_frames[0][i].words < 2) continue;
      frame = order_frames[0][i];
      if (frame.overhead.cd != 0) sent_cd++;
      if (frame.row0 > requested && frame.overhead.req) sent_req++;
      if (!switched && frame.overhead.mode == 4) begin
        switched = 1'b1;
        if (previous_cd != 1 || frame.overhead.req || frame.overhead.cd != 0) wrong_mode++;
      end else if (frame.overhead.mode != (switched ? 4 : 1)) begin
        wrong_mode++;
      end
      previous_cd = frame.overhead.cd;
    end
    kvr_tb_pkg::check(sent_cd == (refuse ? 2 : 0) && switched == refuse && wrong_mode == 0 &&
                      sent_req >= 1 && sent_req < 10,
                      $sformatf({"end A: since the enable %0d frames with CD, switch frame %0d, ",
                                 "%0d frames out of order, request C on %0d frames"},
                                sent_cd, switched, wrong_mode, sent_req));

    // The far end delivers every beat from before C to the end
    wait_frames(2);
    source_on[0] = 1'b0;
    wait_frames(2);
    reg_read(1, RegDropFrames, after);
    kvr_tb_pkg::check(after == dropped, $sformatf("end B: %0d frames dropped since request C",
                                                  after - dropped));
    expect_reg(1, RegAlignLosses, '1, losses, "far ALIGN_LOSSES");
    if (refuse) begin
      expect_reg(1, RegRxSwitches, '1, 1, "far RX_SWITCHES");
      expect_reg(1, RegRxState, 32'h1F, 32'h1C, "far RX_STATE after the switch");
    end
    expect_beats_through(0, delivering, "request C");
    finish_case();
  endtask

  // Lane q of the far end's line late by qM/L words, so the lanes spread
  // evenly over the frame and every skew is far beyond the limit
  task automatic case_skew_spread();
    int unsigned offset;
    int unsigned order[$];
    logic [31:0] first;
    logic [31:0] later;
    logic [31:0] lane_status;

    if (D >= 300) modes[1] = 300;
    offset = $urandom % 32;
    for (int lane = 0; lane < Lanes; lane++) order.push_back(lane);
    order.shuffle();
    random_line(0, Cfg.DeskewDepth / 4, 0);
    for (int lane = 0; lane < Lanes; lane++)
      g_line_settings(1, lane, order[lane], offset, lane * (M / Lanes), 0);
    bring_up(1, 1);
    wait_frames(12);
    expect_reg(0, RegRxState, 32'h10, 0, "RX_STATE.ALIGNED");
    reg_read(0, RegSkewErrors, first);
    kvr_tb_pkg::check(first != 0, "end A: SKEW_ERRORS 0 with every lane beyond the limit");

    // Physical lane 0 leads, so it is the lane that goes over
    for (int lane = 0; lane < Lanes; lane++) begin
      reg_read(0, RegLaneStatus + 8'(4 * lane), lane_status);
      if (lane == 0)
        kvr_tb_pkg::check(lane_status[31:24] == Cfg.DeskewDepth / 2 + 1,
                          $sformatf("end A: LANE_STATUS[0].SKEW %0d, expected %0d",
                                    lane_status[31:24], Cfg.DeskewDepth / 2 + 1));
      else
        kvr_tb_pkg::check(lane_status[31:24] <= Cfg.DeskewDepth / 2,
                          $sformatf("end A: LANE_STATUS[%0d].SKEW %0d above the limit %0d",
                                    lane, lane_status[31:24], Cfg.DeskewDepth / 2));
    end

    // Every new attempt ends in a skew error too
    wait_frames(4);
    reg_read(0, RegSkewErrors, later);
    kvr_tb_pkg::check(later > first, $sformatf("end A: SKEW_ERRORS %0d, four frames later %0d",
                                               first, later));
    expect_reg(0, RegRxState, 32'h10, 0, "RX_STATE.ALIGNED four frames later");
    finish_case();
  endtask

  // ===========================================================================
  // Receiver restarted in a far countdown
  // ===========================================================================

  typedef struct {
    longint                  cycle;
    logic [OutUserWidth-1:0] user;
    logic                    last;
    logic [Beat-1:0]         data;
  } marked_beat_t;

  // Delivered beats of end A with their marks, kept while marking is set
  marked_beat_t marked_beats[$];
  bit           marking = 1'b0;

  always @(posedge clk)
    if (marking && out_valid[0] && out_ready[0])
      marked_beats.push_back('{order_cycle, out_user[0], out_last[0], out_data[0]});

  // B counts down to a switch while A restarts its receiver, by a reset or
  // by RX_EN, and reloads the new mode's entry as empty. The switch frame
  // reaches A with no good overhead.
  task automatic case_countdown_restart(string name);
    localparam int unsigned OldMode = 1;
    localparam int unsigned NewMode = 2;
    bit           reset;
    bit           done;
    bit           past_tail;
    bit           found_new;
    longint       row0;
    longint       switch_row0;
    longint       next_row0;
    order_frame_t frame;
    marked_beat_t beat;
    marked_beat_t new_beat;
    int unsigned  new_rows;
    int unsigned  old_starts;
    int unsigned  switch_rows;
    int unsigned  leaked;
    logic [31:0]  dropped;
    logic [31:0]  mismatches;
    logic [31:0]  after;

    reset = (name == "reset_in_countdown");
    new_rows = modes[NewMode];
    order_lines();
    fork
      reset_end(0, 4);
      reset_end(1, 4);
    join
    line_start(0);
    line_start(1);
    fork
      start_end(0, OldMode, 1'b0);
      start_end(1, OldMode, 1'b0);
    join
    set_switch_cfg(1, 7, 8);
    order_wait_aligned(0, 12);
    order_wait_aligned(1, 12);
    expect_first_answer(1);

    // Countdown of B, scheduled by A
    reg_write(1, RegSwitch, NewMode);
    order_wait_rx_state(0, 32'h0F00, 32'h0800 | (NewMode << 8), 12, done);
    kvr_tb_pkg::check(done, "end A: no schedule of the far countdown");
    expect_reg(1, RegTxState, 32'h30, 32'h20, "far TX_STATE.STATE at the schedule");

    // Restart of A with the new mode's entry empty
    repeat ($urandom % (M / 4)) @(posedge clk);
    if (reset) begin
      source_on[0] = 1'b0;
      reset_end(0, 2 + $urandom % 3);
      modes[NewMode] = 0;
      start_end(0, OldMode, 1'b0);
      modes[NewMode] = new_rows;
    end else begin
      reg_write(0, RegCtrl, 32'h1);
      reg_write(0, RegModeTable + 8'(4 * NewMode), 0);
      repeat ($urandom % 16) @(posedge clk);
      reg_write(0, RegCtrl, 32'h3);
    end

    // A realigns within the countdown and refuses it, so it holds neither
    // an accept nor a schedule
    order_wait_aligned(0, 8);
    expect_reg(0, RegRxState, 32'h3881F, 32'h20018 | OldMode, "RX_STATE in the countdown");
    marking = 1'b1;
    reg_read(0, RegDropFrames, dropped);
    reg_read(0, RegMismatches, mismatches);
    reg_write(0, RegStatus, 32'(1 << StatusDropFrame));

    // Bad CRC on every lane for the switch frame, the one after CD 1
    switch_row0 = OrderNone;
    for (int i = 0; i < 8 && switch_row0 == OrderNone; i++) begin
      order_next_row0(1, row0);
      if (order_frame_before(1, row0 - 1, frame) && frame.overhead.cd == 1) switch_row0 = row0;
    end
    kvr_tb_pkg::check(switch_row0 != OrderNone, "end B: no switch frame after the countdown");
    line_bad_crc(1, 1'b1);
    repeat (HeaderRows + 4) @(posedge clk);
    line_bad_crc(1, 1'b0);

    // Entry loaded again in mid-frame, so the next frame takes the new mode
    repeat (M / 2) @(posedge clk);
    reg_write(0, RegModeTable + 8'(4 * NewMode), new_rows);
    order_next_row0(1, next_row0);
    wait_frames(2);

    // Switch frame dropped by rule 4, and the new mode taken by rule 2
    reg_read(0, RegDropFrames, after);
    kvr_tb_pkg::check(after == dropped + 1,
                      $sformatf("end A: %0d frames dropped over the switch frame, expected 1",
                                after - dropped));
    expect_reg(0, RegMismatches, '1, mismatches, "MISMATCHES after the switch frame");
    expect_reg(0, RegStatus, 32'(1 << StatusDropFrame), 32'(1 << StatusDropFrame),
               "STATUS.DROP_FRAME");
    expect_reg(0, RegRxSwitches, '1, 0, "RX_SWITCHES");
    expect_reg(0, RegAlignLosses, '1, 0, "ALIGN_LOSSES");
    expect_reg(0, RegRxState, 32'h1F, 32'h18 | NewMode, "RX_STATE after the switch");
    expect_reg(1, RegTxSwitches, '1, 1, "far TX_SWITCHES");
    expect_reg(1, RegTxState, 32'h37, NewMode, "far TX_STATE after the switch");

    // After the switch frame's row 0, only the tail of the CD 1 frame is
    // delivered in the old mode, no row of the switch frame is delivered,
    // and the first beat in the new mode carries the loss mark
    old_starts = 0;
    leaked = 0;
    switch_rows = 0;
    past_tail = 1'b0;
    found_new = 1'b0;
    for (int j = 0; j < order_payload_rows[1].size(); j++)
      if (order_payload_rows[1][j].cycle > switch_row0 &&
          order_payload_rows[1][j].cycle < next_row0) switch_rows++;
    for (int i = 0; i < marked_beats.size(); i++) begin
      beat = marked_beats[i];
      if (beat.cycle <= switch_row0) continue;
      if (beat.user[5:3] == 3'(OldMode) && (beat.user[0] || past_tail)) old_starts++;
      if (beat.last || beat.user[5:3] != 3'(OldMode)) past_tail = 1'b1;
      if (!found_new && beat.user[5:3] == 3'(NewMode)) begin
        found_new = 1'b1;
        new_beat = beat;
      end
      for (int j = 0; j < order_payload_rows[1].size(); j++)
        if (order_payload_rows[1][j].cycle > switch_row0 &&
            order_payload_rows[1][j].cycle < next_row0 &&
            order_payload_rows[1][j].data == beat.data) leaked++;
    end
    kvr_tb_pkg::check(old_starts == 0,
                      $sformatf("end A: %0d beats of an old-mode frame after the switch frame",
                                old_starts));
    kvr_tb_pkg::check(switch_rows != 0 && leaked == 0,
                      $sformatf("end A: %0d of the %0d payload rows of the switch frame delivered",
                                leaked, switch_rows));
    kvr_tb_pkg::check(found_new && new_beat.user == OutUserWidth'((NewMode << 3) | 3),
                      $sformatf("end A: first beat in the new mode found %0d, tuser %h",
                                found_new, new_beat.user));

    // Every beat from the new mode on reaches A
    source_on[1] = 1'b0;
    wait_frames(2);
    if (found_new) expect_beats_through(1, new_beat.cycle - 1, "after the switch frame");
    marking = 1'b0;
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
      "line_error_rate": case_line_error_rate();
      "stale_accept_after_enable", "stale_refuse_after_enable": case_stale_answer(name);
      "accept_before_timeout": case_accept_before_timeout();
      "reset_stale_accept", "reset_stale_refuse": case_reset_stale(name);
      "reset_in_countdown", "rx_enable_in_countdown": case_countdown_restart(name);
      "skew_spread": case_skew_spread();
      "startup_skew": case_startup_skew();
      "reset_one_edge": case_reset_one_edge();
      default: run_order_case(name);
    endcase
  endtask
