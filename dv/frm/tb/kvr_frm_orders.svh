// -----------------------------------------------------------------------------
// kvr_frm_orders.svh : Kinvara-FRM same-cycle order cases
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Order monitor
  // ===========================================================================

  localparam int unsigned OrderHistory = 1 << 16;
  localparam int unsigned OrderQueue   = 4096;
  localparam longint      OrderNone    = -1;
  localparam longint      FrameCycles  = longint'(M);

  typedef struct {
    longint      serve;
    bit          write;
    logic [ 7:0] addr;
    logic [31:0] data;
    logic [ 1:0] resp;
  } order_access_t;

  typedef struct {
    longint            row0;
    int unsigned       words;
    kvr_frm_overhead_t overhead;
  } order_frame_t;

  typedef struct {
    longint          cycle;
    logic [Beat-1:0] data;
  } order_beat_t;

  typedef struct packed {
    logic in_valid;
    logic in_ready;
    logic tx_valid;
    logic out_valid;
    logic out_ready;
    logic irq;
  } order_sample_t;

  // The value of order_cycle read in the active region of an edge names the
  // cycle that ends at that edge, for the monitor and the case tasks alike.
  longint          order_cycle = 0;

  order_sample_t   order_samples     [Ends][OrderHistory];
  logic [Beat-1:0] order_presented   [Ends][OrderHistory];
  order_access_t   order_log         [Ends][$];
  int unsigned     order_access_count[Ends];
  order_frame_t    order_frames      [Ends][$];
  int unsigned     order_frame_count [Ends];
  longint          order_idle_rows   [Ends][$];
  order_beat_t     order_client_beats[Ends][$];
  order_beat_t     order_payload_rows[Ends][$];
  order_beat_t     order_out_beats   [Ends][$];
  longint          order_latency     [Ends];

  // Edge 1 after a reset and the first handshakes after it
  longint          order_release     [Ends];
  longint          order_aw_accept   [Ends];
  longint          order_w_accept    [Ends];
  longint          order_ar_accept   [Ends];
  logic            order_presented_at_release[Ends];

  logic            order_in_reset    [Ends];
  logic            order_b_held      [Ends];
  logic            order_r_held      [Ends];
  logic [7:0]      order_awaddr      [Ends];
  logic [31:0]     order_wdata       [Ends];
  logic [7:0]      order_araddr      [Ends];

  initial begin
    for (int e = 0; e < Ends; e++) begin
      order_access_count[e] = 0;
      order_frame_count[e]  = 0;
      order_latency[e]      = 2;
      order_release[e]      = OrderNone;
      order_aw_accept[e]    = OrderNone;
      order_w_accept[e]     = OrderNone;
      order_ar_accept[e]    = OrderNone;
      order_in_reset[e]     = 1'b1;
      order_b_held[e]       = 1'b0;
      order_r_held[e]       = 1'b0;
      order_presented_at_release[e] = 1'b0;
    end
  end

  always @(posedge clk) begin
    for (int e = 0; e < Ends; e++) begin
      int unsigned   slot;
      order_access_t access;
      order_frame_t  frame;
      order_beat_t   beat;
      slot = int'(order_cycle % OrderHistory);
      order_samples[e][slot] = '{in_valid[e], in_ready[e], tx_valid[e], out_valid[e],
                                 out_ready[e], irq[e]};
      order_presented[e][slot] = out_data[e];

      // Reset and the handshakes that follow its release
      if (rst_n[e] !== 1'b1) begin
        order_in_reset[e] = 1'b1;
        order_b_held[e]   = 1'b0;
        order_r_held[e]   = 1'b0;
      end else begin
        if (order_in_reset[e]) begin
          order_in_reset[e]  = 1'b0;
          order_release[e]   = order_cycle;
          order_aw_accept[e] = OrderNone;
          order_w_accept[e]  = OrderNone;
          order_ar_accept[e] = OrderNone;
          order_presented_at_release[e] = awvalid[e] || arvalid[e];
        end
        if (awvalid[e] && awready[e] && order_aw_accept[e] == OrderNone)
          order_aw_accept[e] = order_cycle;
        if (wvalid[e] && wready[e] && order_w_accept[e] == OrderNone)
          order_w_accept[e] = order_cycle;
        if (arvalid[e] && arready[e] && order_ar_accept[e] == OrderNone)
          order_ar_accept[e] = order_cycle;

        // Host accesses, served in the cycle before the response
        if (awvalid[e] && awready[e]) order_awaddr[e] = awaddr[e];
        if (wvalid[e] && wready[e]) order_wdata[e] = wdata[e];
        if (arvalid[e] && arready[e]) order_araddr[e] = araddr[e];
        if (bvalid[e] && !order_b_held[e]) begin
          access = '{order_cycle - 1, 1'b1, order_awaddr[e], order_wdata[e], bresp[e]};
          order_log[e].push_back(access);
          order_access_count[e]++;
        end
        if (rvalid[e] && !order_r_held[e]) begin
          access = '{order_cycle - 1, 1'b0, order_araddr[e], rdata[e], rresp[e]};
          order_log[e].push_back(access);
          order_access_count[e]++;
        end
        order_b_held[e] = bvalid[e] && !bready[e];
        order_r_held[e] = rvalid[e] && !rready[e];
      end

      // Line rows and the overhead of every frame
      if (tx_valid[e] && tx_ready[e]) begin
        case (tx_kind[e])
          KindAlign: begin
            frame = '{order_cycle, 0, '0};
            order_frames[e].push_back(frame);
            order_frame_count[e]++;
            if (order_frames[e].size() > OrderQueue) void'(order_frames[e].pop_front());
          end
          KindOverhead: begin
            if (order_frames[e].size() != 0) begin
              frame = order_frames[e][order_frames[e].size()-1];
              frame.overhead = kvr_frm_overhead_t'({frame.overhead[31:0], tx_data[e][31:0]});
              frame.words++;
              order_frames[e][order_frames[e].size()-1] = frame;
            end
          end
          KindPayload: begin
            beat = '{order_cycle, tx_data[e]};
            order_payload_rows[e].push_back(beat);
            if (order_payload_rows[e].size() > OrderQueue)
              void'(order_payload_rows[e].pop_front());
          end
          KindIdle: begin
            order_idle_rows[e].push_back(order_cycle);
            if (order_idle_rows[e].size() > OrderQueue) void'(order_idle_rows[e].pop_front());
          end
          default: ;
        endcase
      end

      // Client transfers
      if (in_valid[e] && in_ready[e]) begin
        beat = '{order_cycle, in_data[e]};
        order_client_beats[e].push_back(beat);
        if (order_client_beats[e].size() > OrderQueue) void'(order_client_beats[e].pop_front());
      end
      if (out_valid[e] && out_ready[e]) begin
        beat = '{order_cycle, out_data[e]};
        order_out_beats[e].push_back(beat);
        if (order_out_beats[e].size() > OrderQueue) void'(order_out_beats[e].pop_front());
      end
    end
    order_cycle <= order_cycle + 1;
  end

  // ===========================================================================
  // Timed host access
  // ===========================================================================

  function automatic order_sample_t order_sample(int e, longint cycle_label);
    if (cycle_label < 0 || cycle_label > order_cycle ||
        order_cycle - cycle_label >= longint'(OrderHistory)) begin
      kvr_tb_pkg::check_fail($sformatf("end %s: cycle %0d outside the sample history",
                                       end_name[e], cycle_label));
      return '0;
    end
    return order_samples[e][int'(cycle_label % OrderHistory)];
  endfunction

  // The next access of end e goes out with no random delay
  task automatic order_quick(int e);
    if (e == 0) g_end[0].u_host.quick_next = 1'b1;
    else g_end[1].u_host.quick_next = 1'b1;
  endtask

  // One access launched at the current edge, returned with its serve cycle
  task automatic order_access(int e, bit is_write, logic [7:0] addr, logic [31:0] data,
                              output order_access_t access);
    int unsigned count;
    longint      launch;
    logic [31:0] read_data;
    logic [ 1:0] resp;
    count  = order_access_count[e];
    launch = order_cycle;
    order_quick(e);
    if (is_write) write(e, addr, data, resp);
    else read(e, addr, read_data, resp);
    wait (order_access_count[e] > count);
    access = order_log[e][count];
    if (access.serve >= launch) order_latency[e] = access.serve - launch;
  endtask

  // An access aimed at serve cycle `target`, launched from an edge
  task automatic order_access_at(int e, bit is_write, longint target, logic [7:0] addr,
                                 logic [31:0] data, output order_access_t access);
    do @(posedge clk); while (order_cycle + order_latency[e] < target);
    order_access(e, is_write, addr, data, access);
  endtask

  task automatic order_write(int e, logic [7:0] addr, logic [31:0] data,
                             output order_access_t access);
    @(posedge clk);
    order_access(e, 1'b1, addr, data, access);
  endtask

  task automatic order_read(int e, logic [7:0] addr, output order_access_t access);
    @(posedge clk);
    order_access(e, 1'b0, addr, 0, access);
  endtask

  task automatic order_expect_write(int e, logic [7:0] addr, logic [31:0] data,
                                    logic [1:0] expected, string what,
                                    output order_access_t access);
    order_write(e, addr, data, access);
    kvr_tb_pkg::check(access.resp == expected,
                      $sformatf("end %s %s: write %h = %h in %0d, resp %0d, expected %0d",
                                end_name[e], what, addr, data, access.serve, access.resp,
                                expected));
  endtask

  // ===========================================================================
  // Frames and line set-up
  // ===========================================================================

  // Waits for the next row 0 transfer of end e
  task automatic order_next_row0(int e, output longint row0);
    int unsigned count;
    count = order_frame_count[e];
    wait (order_frame_count[e] > count);
    row0 = order_frames[e][order_frames[e].size()-1].row0;
  endtask

  // The frame of end e whose row 0 is the first after `cycle_label`, once its
  // overhead has been sent
  task automatic order_frame_after(int e, longint cycle_label, output order_frame_t frame,
                                   output bit found);
    found = 1'b0;
    for (int wait_cycles = 0; wait_cycles < 4 * M && !found; wait_cycles++) begin
      for (int i = 0; i < order_frames[e].size(); i++) begin
        if (order_frames[e][i].row0 > cycle_label) begin
          if (order_frames[e][i].words >= 2) begin
            frame = order_frames[e][i];
            found = 1'b1;
          end
          break;
        end
      end
      if (!found) @(posedge clk);
    end
    kvr_tb_pkg::check(found, $sformatf("end %s: no frame after cycle %0d", end_name[e],
                                       cycle_label));
  endtask

  // The frame of end e with the last row 0 at or before `cycle_label`
  function automatic bit order_frame_before(int e, longint cycle_label,
                                            output order_frame_t frame);
    for (int i = order_frames[e].size() - 1; i >= 0; i--) begin
      if (order_frames[e][i].row0 <= cycle_label) begin
        frame = order_frames[e][i];
        return order_frames[e][i].words >= 2;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit order_idle_at(int e, longint cycle_label);
    for (int i = 0; i < order_idle_rows[e].size(); i++)
      if (order_idle_rows[e][i] == cycle_label) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int unsigned order_idle_count(int e, longint first, longint last);
    int unsigned count;
    count = 0;
    for (int i = 0; i < order_idle_rows[e].size(); i++)
      if (order_idle_rows[e][i] >= first && order_idle_rows[e][i] <= last) count++;
    return count;
  endfunction

  // Frames of end e whose row 0 went out after cycle `from`
  function automatic int unsigned frames_after(int e, longint from);
    int unsigned count;
    count = 0;
    for (int i = 0; i < order_frames[e].size(); i++)
      if (order_frames[e][i].row0 > from) count++;
    return count;
  endfunction

  // Short skew, no gaps and a line that takes a row in every cycle, so row 0
  // of a transmitter recurs every M cycles
  task automatic order_lines();
    random_line(0, 3, 0);
    random_line(1, 3, 0);
    line_ready_percent(0, 100);
    line_ready_percent(1, 100);
  endtask

  task automatic order_wait_aligned(int e, int unsigned max_frames);
    logic [31:0] state;
    bit          reached;
    reached = 1'b0;
    for (int i = 0; i < 4 * max_frames && !reached; i++) begin
      reg_read(e, RegRxState, state);
      reached = state[4] && state[3];
      if (!reached) repeat (M / 4) @(posedge clk);
    end
    kvr_tb_pkg::check(reached, $sformatf("end %s: receiver not aligned with a mode",
                                         end_name[e]));
  endtask

  // Polls RX_STATE of end e until (state & mask) == value
  task automatic order_wait_rx_state(int e, logic [31:0] mask, logic [31:0] value,
                                     int unsigned max_frames, output bit reached);
    logic [31:0] state;
    reached = 1'b0;
    for (int i = 0; i < 8 * max_frames && !reached; i++) begin
      reg_read(e, RegRxState, state);
      reached = (state & mask) == value;
      if (!reached) repeat (M / 8) @(posedge clk);
    end
  endtask

  task automatic order_read_value(int e, logic [7:0] addr, output logic [31:0] value);
    order_access_t access;
    order_read(e, addr, access);
    value = access.data;
  endtask

  // ===========================================================================
  // Mode table writes
  // ===========================================================================

  int unsigned order_table  [Ends][NumModes];
  int unsigned order_refused[Ends];

  task automatic order_table_init();
    for (int e = 0; e < Ends; e++) begin
      order_refused[e] = 0;
      for (int m = 0; m < NumModes; m++) order_table[e][m] = modes[m];
    end
  endtask

  // A table write whose response the specification fixes, and the entry read
  // back, which a refused write leaves unchanged
  task automatic order_expect_table(int e, int unsigned mode, int unsigned value,
                                    logic [1:0] expected, string what);
    order_access_t access;
    logic [31:0]   entry;
    order_expect_write(e, RegModeTable + 8'(4 * mode), value, expected,
                       $sformatf("%s, entry %0d", what, mode), access);
    if (access.resp == RespOkay) order_table[e][mode] = value;
    else order_refused[e]++;
    order_read_value(e, RegModeTable + 8'(4 * mode), entry);
    kvr_tb_pkg::check(entry == order_table[e][mode],
                      $sformatf("end %s entry %0d reads %0d after a %s write, expected %0d",
                                end_name[e], mode, entry,
                                (access.resp == RespOkay) ? "landed" : "refused",
                                order_table[e][mode]));
  endtask

  task automatic order_expect_refused_count(int e);
    repeat (16) @(posedge clk);
    expect_reg(e, RegRefused, '1, order_refused[e], "REFUSED_WRITES");
  endtask

  // ===========================================================================
  // order_table_check
  // ===========================================================================

  task automatic order_table_check();
    order_access_t access;
    order_access_t race;
    order_frame_t  frame;
    logic [31:0]   value;
    logic [31:0]   switches_before;
    logic [31:0]   switches_after;
    logic [31:0]   failed_before;
    logic [31:0]   failed_after;
    bit            done;
    bit            found;
    longint        row0;
    longint        request_row0;
    longint        offset;
    int unsigned   current;
    int unsigned   target;
    int unsigned   landed;
    int unsigned   refused;
    int            sweep[$];
    int unsigned   others[$];

    order_lines();
    bring_up(1, 0);
    order_table_init();
    order_wait_aligned(0, 12);
    order_wait_aligned(1, 12);

    // Transmit, receive and unused entries
    order_expect_table(0, 1, modes[1] - 1, RespSlverr, "transmit mode");
    order_expect_table(0, 0, modes[0] - 1, RespSlverr, "receive mode");
    order_expect_table(1, 0, modes[0] - 1, RespSlverr, "transmit mode");
    order_expect_table(1, 1, modes[1] - 1, RespSlverr, "receive mode");
    for (int m = 5; m < NumModes; m++) begin
      order_expect_table(0, m, 1 + $urandom % D, RespOkay, "unused entry");
      order_expect_table(0, m, 0, RespOkay, "unused entry");
    end
    order_expect_table(0, 3, modes[3], RespOkay, "loaded entry out of use");
    expect_reg(0, RegProtect, 32'hFF, 32'h03, "PROTECT");
    expect_reg(1, RegProtect, 32'hFF, 32'h03, "PROTECT");
    order_expect_refused_count(0);
    order_expect_refused_count(1);
    expect_first_answer(0);

    // Accepted mode at B, held for the whole request because A does not
    // listen and so times out
    reg_write(0, RegCtrl, 32'h1);
    set_switch_cfg(0, 3, 6);
    order_expect_write(0, RegSwitch, 2, RespOkay, "switch request", access);
    order_wait_rx_state(1, 32'hF800, 32'hA000, 4, done);
    kvr_tb_pkg::check(done, "end B: accepted mode 2 not shown in RX_STATE");
    order_expect_table(1, 2, modes[2] + 1, RespSlverr, "accepted mode");
    expect_reg(1, RegRxState, 32'hF800, 32'hA000, "RX_STATE accepted mode after the write");
    expect_reg(1, RegProtect, 32'h04, 32'h04, "PROTECT accepted mode");
    expect_reg(0, RegTxState, 32'h30, 32'h10, "TX_STATE request");
    order_expect_table(0, 2, modes[2] + 1, RespSlverr, "requested mode");
    expect_reg(0, RegTxState, 32'h30, 32'h10, "TX_STATE request after the write");
    wait_switch_idle(0, 20, done);
    kvr_tb_pkg::check(done, "end A: request without a listener did not time out");
    wait_frames(3);
    expect_reg(0, RegFailSwitch, '1, 1, "FAILED_SWITCH");
    expect_reg(1, RegRxState, 32'h8000, 0, "RX_STATE accepted mode released");
    order_expect_table(1, 2, modes[2], RespOkay, "released entry");

    // A never read the answer, so its next request waits until TX_EN is set
    // again (Interface Specification, section 8.1)
    reg_write(0, RegCtrl, 32'h3);
    order_expect_write(0, RegSwitch, 2, RespSlverr, "switch before an answer", access);
    if (access.resp != RespOkay) order_refused[0]++;
    reg_write(0, RegCtrl, 32'h2);
    reg_write(0, RegCtrl, 32'h3);
    wait_frames(8);
    order_wait_aligned(0, 12);
    order_wait_aligned(1, 24);

    // Requested and scheduled modes, then the new transmit and receive modes
    set_switch_cfg(0, 7, 16);
    order_expect_write(0, RegSwitch, 2, RespOkay, "switch request", access);
    order_expect_table(0, 2, modes[2] + 1, RespSlverr, "requested mode");
    order_wait_rx_state(1, 32'h0F00, 32'h0A00, 8, done);
    kvr_tb_pkg::check(done, "end B: scheduled mode 2 not shown in RX_STATE");
    order_expect_table(1, 2, modes[2] + 1, RespSlverr, "scheduled mode");
    expect_reg(1, RegRxState, 32'h0F00, 32'h0A00, "RX_STATE scheduled mode after the write");
    wait_switch_idle(0, 30, done);
    kvr_tb_pkg::check(done, "end A: switch to mode 2 did not end");
    wait_frames(2);
    expect_reg(0, RegTxState, 32'h7, 2, "TX_STATE.TX_MODE");
    expect_reg(1, RegRxState, 32'hF, 32'hA, "RX_STATE.RX_MODE");
    order_expect_table(0, 2, modes[2] + 1, RespSlverr, "transmit mode");
    order_expect_table(1, 2, modes[2] + 1, RespSlverr, "receive mode");
    order_expect_table(0, 1, modes[1], RespOkay, "former transmit mode");
    order_expect_table(1, 1, modes[1], RespOkay, "former receive mode");
    order_expect_refused_count(0);
    order_expect_refused_count(1);

    // Sweep of B's write to the requested entry across its comparison. A
    // landed write must be seen by the answer (refuse), a refused one must
    // leave the old value to be compared (accept).
    set_switch_cfg(0, 1, 16);
    current = 2;
    landed  = 0;
    refused = 0;
    sweep.push_back(-8);
    for (int d = 0; d <= 26; d++) sweep.push_back(d);
    sweep.push_back(FrameCycles / 2);
    foreach (sweep[i]) begin
      others = {};
      for (int m = 1; m <= 4; m++) if (m != current) others.push_back(m);
      target = others[i % 3];

      reg_read(0, RegTxSwitches, switches_before);
      reg_read(0, RegFailSwitch, failed_before);

      order_next_row0(0, row0);
      order_access_at(0, 1'b1, row0 + FrameCycles / 2, RegSwitch, target, access);
      kvr_tb_pkg::check(access.resp == RespOkay,
                        $sformatf("end A: switch to %0d refused in step %0d", target, i));
      request_row0 = row0 + FrameCycles;
      order_access_at(1, 1'b1, request_row0 + sweep[i], RegModeTable + 8'(4 * target),
                      modes[target] + 1, race);
      offset = race.serve - request_row0;

      order_frame_after(0, access.serve, frame, found);
      kvr_tb_pkg::check(found && frame.row0 == request_row0 && frame.overhead.req &&
                        frame.overhead.req_mode == target,
                        $sformatf("end A: first request at %0d, expected at %0d to mode %0d",
                                  frame.row0, request_row0, target));

      wait_switch_idle(0, 24, done);
      kvr_tb_pkg::check(done, $sformatf("end A: request %0d did not end", i));
      wait_frames(2);
      reg_read(0, RegTxSwitches, switches_after);
      reg_read(0, RegFailSwitch, failed_after);

      if (race.resp == RespOkay) begin
        landed++;
        order_table[1][target] = modes[target] + 1;
        kvr_tb_pkg::check(switches_after == switches_before &&
                          failed_after == failed_before + 1,
                          $sformatf({"end B: entry %0d written at offset %0d, but A's request ",
                                     "not refused (switches %0d to %0d, failed %0d to %0d)"},
                                    target, offset, switches_before, switches_after,
                                    failed_before, failed_after));
        kvr_tb_pkg::check(offset < FrameCycles / 2,
                          $sformatf("end B: write to accepted entry %0d landed at offset %0d",
                                    target, offset));
        order_expect_table(1, target, modes[target], RespOkay, "restore after refuse");
      end else begin
        refused++;
        order_refused[1]++;
        kvr_tb_pkg::check(switches_after == switches_before + 1 &&
                          failed_after == failed_before,
                          $sformatf({"end B: entry %0d refused at offset %0d, but A did not ",
                                     "switch (switches %0d to %0d, failed %0d to %0d)"},
                                    target, offset, switches_before, switches_after,
                                    failed_before, failed_after));
        kvr_tb_pkg::check(offset > 0,
                          $sformatf("end B: entry %0d refused at offset %0d, before the request",
                                    target, offset));
        current = target;
      end
      order_read_value(1, RegModeTable + 8'(4 * target), value);
      kvr_tb_pkg::check(value == modes[target],
                        $sformatf("end B: entry %0d reads %0d after step %0d", target, value, i));
      order_table[1][target] = modes[target];
    end
    kvr_tb_pkg::check(landed > 1 && refused > 1,
                      $sformatf("table sweep did not cross the comparison: %0d landed, %0d refused",
                                landed, refused));
    $display("order_table_check: %0d writes landed, %0d refused", landed, refused);
    order_expect_refused_count(1);
    finish_case();
  endtask

  // ===========================================================================
  // order_switch_boundary
  // ===========================================================================

  task automatic order_switch_boundary();
    order_access_t access;
    order_frame_t  frame;
    order_frame_t  previous;
    order_frame_t  switch_frame;
    bit            done;
    bit            found;
    longint        row0;
    longint        offset;
    longint        switch_row0;
    longint        request_serve;
    longint        served[$];
    int unsigned   hits[int];
    int unsigned   refused;
    int unsigned   requests;
    int            offsets[4] = '{-1, 0, 1, FrameCycles / 2};

    order_lines();
    bring_up(0, 0);
    order_table_init();
    order_wait_aligned(0, 12);
    order_wait_aligned(1, 12);
    expect_first_answer(0);

    // Mode 5 is loaded at A only, so B refuses it and each request ends fast
    reg_write(0, RegModeTable + 8'(4 * 5), D / 4);
    set_switch_cfg(0, 1, 16);
    requests = 0;
    for (int d = -3; d <= 3; d++) begin
      order_next_row0(0, row0);
      order_access_at(0, 1'b1, row0 + FrameCycles + d, RegSwitch, 5, access);
      kvr_tb_pkg::check(access.resp == RespOkay,
                        $sformatf("end A: switch served in cycle %0d refused", access.serve));
      requests++;
      order_frame_after(0, access.serve, frame, found);
      offset = access.serve - frame.row0;
      if (offset < -(FrameCycles / 2)) offset += FrameCycles;
      hits[int'(offset)]++;
      if (found && order_frame_before(0, access.serve, previous)) begin
        kvr_tb_pkg::check(!previous.overhead.req,
                          $sformatf("end A: frame at %0d carries REQ, switch served in %0d",
                                    previous.row0, access.serve));
        kvr_tb_pkg::check(frame.overhead.req && frame.overhead.req_id != previous.overhead.req_id &&
                          frame.overhead.req_mode == 5 && frame.overhead.req_rows == D / 4 &&
                          frame.overhead.cd == 0,
                          $sformatf({"end A: frame at %0d after a switch served in %0d: REQ %0d ",
                                     "REQ_ID %0d (before %0d) REQ_MODE %0d REQ_ROWS %0d CD %0d"},
                                    frame.row0, access.serve, frame.overhead.req,
                                    frame.overhead.req_id, previous.overhead.req_id,
                                    frame.overhead.req_mode, frame.overhead.req_rows,
                                    frame.overhead.cd));
      end else begin
        kvr_tb_pkg::check_fail("end A: frames around the switch not recorded");
      end
      wait_switch_idle(0, 20, done);
      kvr_tb_pkg::check(done, "end A: refused request did not end");
      wait_frames(1);
    end
    for (int d = -1; d <= 1; d++)
      kvr_tb_pkg::check(hits.exists(d), $sformatf("switch sweep missed offset %0d from row 0", d));
    expect_reg(0, RegFailSwitch, '1, requests, "FAILED_SWITCH");
    expect_reg(0, RegTxSwitches, '1, 0, "TX_SWITCHES");

    // SWITCH writes against a running request and countdown
    set_switch_cfg(0, 5, 16);
    order_next_row0(0, row0);
    order_access_at(0, 1'b1, row0 + FrameCycles / 2, RegSwitch, 2, access);
    kvr_tb_pkg::check(access.resp == RespOkay, "end A: switch to mode 2 refused");
    request_serve = access.serve;
    refused = 0;
    switch_row0 = OrderNone;
    for (int i = 0; i < 20 && switch_row0 == OrderNone; i++) begin
      order_next_row0(0, row0);
      order_frame_after(0, row0 - 1, frame, found);
      if (!found) break;
      if (frame.overhead.mode == 2) begin
        for (int j = order_frames[0].size() - 1; j >= 0; j--) begin
          if (order_frames[0][j].row0 <= request_serve) break;
          if (order_frames[0][j].overhead.mode == 2) begin
            switch_row0  = order_frames[0][j].row0;
            switch_frame = order_frames[0][j];
          end
        end
      end else begin
        offset = (frame.overhead.cd == 1) ? -1 : offsets[i % 4];
        order_access_at(0, 1'b1, row0 + FrameCycles + offset, RegSwitch, 3, access);
        served.push_back(access.serve);
        kvr_tb_pkg::check(access.resp == RespSlverr,
                          $sformatf("end A: switch in %0d during a request (CD %0d) not refused",
                                    access.serve, frame.overhead.cd));
        if (access.resp == RespSlverr) refused++;
      end
    end
    kvr_tb_pkg::check(switch_row0 != OrderNone, "end A: no switch frame in mode 2");
    foreach (served[i])
      kvr_tb_pkg::check(served[i] < switch_row0,
                        $sformatf("end A: write served in %0d not before the switch frame at %0d",
                                  served[i], switch_row0));
    kvr_tb_pkg::check(!switch_frame.overhead.req && switch_frame.overhead.cd == 0,
                      "end A: switch frame carries REQ or CD");
    kvr_tb_pkg::check(order_frame_before(0, switch_row0 - 1, previous) && previous.overhead.cd == 1,
                      "end A: frame before the switch frame does not carry CD 1");
    wait_frames(1);
    expect_reg(0, RegTxState, 32'h37, 32'h02, "TX_STATE after the switch");
    order_expect_write(0, RegSwitch, 0, RespOkay, "switch after the countdown", access);
    wait_switch_idle(0, 30, done);
    kvr_tb_pkg::check(done, "end A: switch back to mode 0 did not end");
    wait_frames(2);
    expect_reg(0, RegTxSwitches, '1, 2, "TX_SWITCHES");
    expect_reg(0, RegRefused, '1, refused, "REFUSED_WRITES");
    finish_case();
  endtask

  // ===========================================================================
  // order_status_clear and order_counter_clear
  // ===========================================================================

  // Mode 6 has one payload row, data row D-1, and A's client is silent, so A
  // sends exactly one idle row per frame, in its last row.
  task automatic order_underrun_sweep(bit counter);
    order_access_t clear;
    order_access_t probe;
    order_access_t access;
    longint        row0;
    longint        idle_row;
    longint        event_offset;
    longint        event_cycle;
    longint        first_rise;
    longint        first_fall;
    longint        irq_lag;
    logic [31:0]   value;
    bit            have_offset;
    bit            set_expected;
    bit            irq_expected;
    bit            status_at[$];
    int            offsets[$];
    int unsigned   values[$];
    int unsigned   hits[int];
    int            zero_from;

    modes[6] = 1;
    order_lines();
    bring_up(6, 0);
    order_table_init();
    reg_write(0, RegCtrl, 32'h2);
    source_on[0] = 1'b0;
    reg_write(0, RegCtrl, 32'h3);
    reg_write(0, RegIrqEnable, 32'(1 << StatusUnderrun));
    order_wait_aligned(1, 12);

    // A SWITCH write in the sweep is refused for the transmit mode only
    expect_first_answer(0);

    // One idle row per frame, in row M-1
    order_next_row0(0, row0);
    wait_frames(2);
    for (longint r = row0; r < row0 + 2 * FrameCycles; r += FrameCycles)
      kvr_tb_pkg::check(order_idle_count(0, r, r + FrameCycles - 1) == 1 &&
                        order_idle_at(0, r + FrameCycles - 1),
                        $sformatf("end A: %0d idle rows in the frame at %0d, expected one",
                                  order_idle_count(0, r, r + FrameCycles - 1), r));

    have_offset  = 1'b0;
    event_offset = 0;
    irq_lag      = 1;
    for (int d = -6; d <= 6; d++) begin
      if (counter && (d % 3 == 0))
        order_expect_write(0, RegSwitch, 6, RespSlverr, "switch to the transmit mode", access);
      order_next_row0(0, row0);
      idle_row = row0 + FrameCycles - 1;
      order_access_at(0, 1'b1, idle_row + d, counter ? RegCntClear : RegStatus,
                      counter ? 32'h1 : 32'(1 << StatusUnderrun), clear);
      kvr_tb_pkg::check(clear.resp == RespOkay, "end A: clear not OKAY");
      order_access_at(0, 1'b0, idle_row + FrameCycles / 2, counter ? RegUnderruns : RegStatus, 0,
                      probe);
      kvr_tb_pkg::check(order_idle_count(0, idle_row - FrameCycles, probe.serve) == 2 &&
                        order_idle_at(0, idle_row - FrameCycles) && order_idle_at(0, idle_row),
                        $sformatf("end A: idle rows not exactly at %0d and %0d",
                                  idle_row - FrameCycles, idle_row));
      offsets.push_back(int'(clear.serve - idle_row));

      if (counter) begin
        values.push_back(probe.data);
        if (d % 3 == 0) expect_reg(0, RegRefused, '1, 0, "REFUSED_WRITES after CNT_CLEAR");
        continue;
      end

      // STATUS.UNDERRUN is set by the previous frame's idle row. The first
      // clear, far ahead of the idle row, shows on irq both the lag behind
      // STATUS (the fall after the clear) and the set cycle (the rise).
      if (!have_offset) begin
        first_fall = OrderNone;
        first_rise = OrderNone;
        for (longint c = clear.serve + 1; c <= probe.serve + 1; c++) begin
          if (!order_sample(0, c).irq && first_fall == OrderNone) first_fall = c;
          if (order_sample(0, c).irq && first_fall != OrderNone && first_rise == OrderNone)
            first_rise = c;
        end
        kvr_tb_pkg::check(first_fall != OrderNone && first_rise != OrderNone,
                          "end A: no irq fall and rise after the first clear");
        irq_lag = first_fall - clear.serve - 1;
        kvr_tb_pkg::check(irq_lag == 1,
                          $sformatf("end A: irq fell in %0d, clear in %0d, expected in %0d",
                                    first_fall, clear.serve, clear.serve + 2));
        event_offset = first_rise - 1 - irq_lag - idle_row;
        have_offset  = 1'b1;
        kvr_tb_pkg::check(event_offset >= -5 && event_offset <= 5,
                          $sformatf("end A: UNDERRUN set %0d cycles from the idle row",
                                    event_offset));
        $display("order_status_clear: irq lag %0d, UNDERRUN set %0d cycles from the idle row",
                 irq_lag, event_offset);
      end
      event_cycle = idle_row + event_offset;
      hits[int'(clear.serve - event_cycle)]++;

      // STATUS.UNDERRUN is predicted set before the clear, cleared from the
      // cycle after it, and set again from the cycle after the event when the
      // event is in or after the serve cycle. The irq lag is the one measured
      // above, so a wrong lag fails once and the order is still checked.
      set_expected = event_cycle >= clear.serve;
      kvr_tb_pkg::check(probe.data[StatusUnderrun] == set_expected,
                        $sformatf("end A: STATUS.UNDERRUN %0d after a clear in %0d, event in %0d",
                                  probe.data[StatusUnderrun], clear.serve, event_cycle));
      for (longint c = clear.serve - 1; c <= probe.serve + 1; c++) begin
        longint status_cycle;
        bit     status;
        status_cycle = c - irq_lag;
        if (status_cycle <= clear.serve) status = 1'b1;
        else status = set_expected && status_cycle > event_cycle;
        irq_expected = status;
        if (order_sample(0, c).irq !== irq_expected) begin
          kvr_tb_pkg::check_fail($sformatf("end A: irq %0d in %0d, clear %0d, event %0d",
                                           order_sample(0, c).irq, c, clear.serve,
                                           event_cycle));
          break;
        end
      end
    end

    if (counter) begin
      // With one increment per frame and the clear winning its own cycle, the
      // counts read 1 up to some offset and 0 from there on
      zero_from = 99;
      foreach (values[i]) begin
        kvr_tb_pkg::check(values[i] <= 1,
                          $sformatf("end A: UNDERRUN_ROWS %0d after a clear at offset %0d",
                                    values[i], offsets[i]));
        if (values[i] == 0 && zero_from == 99) zero_from = offsets[i];
        if (zero_from != 99 && offsets[i] > zero_from)
          kvr_tb_pkg::check(values[i] == 0,
                            $sformatf("end A: UNDERRUN_ROWS %0d at offset %0d, 0 at offset %0d",
                                      values[i], offsets[i], zero_from));
      end
      kvr_tb_pkg::check(values[0] == 1 && values[$] == 0,
                        "counter sweep did not cross the increment");
      kvr_tb_pkg::check(zero_from >= -5 && zero_from <= 6,
                        $sformatf("end A: UNDERRUN_ROWS increment %0d cycles from the idle row",
                                  zero_from));
      $display("order_counter_clear: first clear that wins at offset %0d", zero_from);
    end else begin
      for (int d = -1; d <= 1; d++)
        kvr_tb_pkg::check(hits.exists(d), $sformatf("status sweep missed offset %0d", d));
    end
    finish_case();
  endtask

  // ===========================================================================
  // order_enable_transfer
  // ===========================================================================

  task automatic order_enable_transfer();
    order_access_t off;
    order_access_t on;
    order_sample_t sample;
    logic [Beat-1:0] held;
    longint        serve;
    int unsigned   beats_after;
    int unsigned   with_transfer;
    int unsigned   held_beats;
    int unsigned   next_cycle_beats;
    order_beat_t   first_beat;
    order_sample_t late;
    int unsigned   taken_beats;
    bit            found;

    order_lines();
    source_percent = '{70, 100};
    sink_percent   = '{60, 100};
    bring_up(0, 0);
    order_table_init();
    order_wait_aligned(0, 12);
    order_wait_aligned(1, 12);

    // TX_EN cleared across client transfers
    with_transfer = 0;
    for (int step = 0; step < 8; step++) begin
      repeat (M / 2 + $urandom % M) @(posedge clk);
      order_write(0, RegCtrl, 32'h2, off);
      kvr_tb_pkg::check(off.resp == RespOkay, "end A: TX_EN clear not OKAY");
      serve = off.serve;
      repeat (12) @(posedge clk);
      sample = order_sample(0, serve);
      if (sample.in_valid && sample.in_ready) with_transfer++;
      for (longint c = serve + 1; c <= serve + 10; c++)
        kvr_tb_pkg::check(!order_sample(0, c).in_ready && !order_sample(0, c).tx_valid,
                          $sformatf("end A: tready %0d, line valid %0d in %0d, TX_EN off %0d",
                                    order_sample(0, c).in_ready, order_sample(0, c).tx_valid,
                                    c, serve));
      order_write(0, RegCtrl, 32'h3, on);
      kvr_tb_pkg::check(on.resp == RespOkay, "end A: TX_EN set not OKAY");

      // The first payload row after the enable carries the first beat taken
      // after it, never the one taken in the serve cycle of the clear
      found = 1'b0;
      for (int wait_cycles = 0; wait_cycles < 2 * M && !found; wait_cycles++) begin
        @(posedge clk);
        for (int i = 0; i < order_payload_rows[0].size(); i++) begin
          if (order_payload_rows[0][i].cycle > on.serve) begin
            found = 1'b1;
            for (int j = 0; j < order_client_beats[0].size(); j++) begin
              if (order_client_beats[0][j].cycle > on.serve) begin
                kvr_tb_pkg::check(
                    order_client_beats[0][j].data == order_payload_rows[0][i].data,
                    $sformatf("end A: payload row after TX_EN set in %0d out of order", on.serve));
                break;
              end
            end
            break;
          end
        end
      end
      kvr_tb_pkg::check(found, "end A: no payload row after TX_EN set");
      wait_frames(1);
    end
    kvr_tb_pkg::check(with_transfer > 0, "TX_EN sweep never met a client transfer");

    // RX_EN cleared across m_axis transfers
    held_beats       = 0;
    taken_beats      = 0;
    next_cycle_beats = 0;
    for (int step = 0; step < 8; step++) begin
      order_wait_aligned(0, 12);
      repeat (M / 4 + $urandom % M) @(posedge clk);
      order_write(0, RegCtrl, 32'h1, off);
      kvr_tb_pkg::check(off.resp == RespOkay, "end A: RX_EN clear not OKAY");
      serve = off.serve;
      repeat (64) @(posedge clk);
      sample = order_sample(0, serve);
      held   = order_presented[0][int'(serve % OrderHistory)];
      beats_after = 0;
      for (int i = 0; i < order_out_beats[0].size(); i++)
        if (order_out_beats[0][i].cycle > serve) beats_after++;
      first_beat = '{OrderNone, '0};
      for (int i = 0; i < order_out_beats[0].size(); i++) begin
        if (order_out_beats[0][i].cycle > serve) begin
          first_beat = order_out_beats[0][i];
          break;
        end
      end
      if (sample.out_valid && !sample.out_ready) begin
        held_beats++;
        kvr_tb_pkg::check(beats_after == 1 && first_beat.data == held,
                          $sformatf("end A: RX_EN cleared in %0d: %0d beats after, held beat %s",
                                    serve, beats_after,
                                    (first_beat.data == held) ? "taken" : "lost"));
      end else begin
        if (sample.out_valid) taken_beats++;

        // A beat shown from the cycle after the serve cycle is taken as the
        // presented beat, because the write acts from that cycle. Any later
        // beat comes from a FIFO that should have been emptied.
        late = order_sample(0, serve + 1);
        if (beats_after == 1 && late.out_valid &&
            first_beat.data == order_presented[0][int'((serve + 1) % OrderHistory)]) begin
          next_cycle_beats++;
        end else begin
          kvr_tb_pkg::check(beats_after == 0,
                            $sformatf({"end A: %0d beats after RX_EN cleared in %0d with none ",
                                       "held, the first in %0d"}, beats_after, serve,
                                      first_beat.cycle));
        end
      end
      order_write(0, RegCtrl, 32'h3, on);
    end
    kvr_tb_pkg::check(held_beats > 0 && taken_beats > 0,
                      $sformatf("RX_EN sweep: %0d held beats, %0d transfers in the serve cycle",
                                held_beats, taken_beats));
    $display("order_enable_transfer: %0d beats shown from the cycle after RX_EN was cleared",
             next_cycle_beats);
    order_wait_aligned(0, 12);
    finish_case();
  endtask

  // ===========================================================================
  // irq_level
  // ===========================================================================

  // Random host traffic of one end: STATUS reads and clears, enable changes,
  // refused writes and switches
  task automatic order_irq_host(int e, int unsigned actions);
    order_access_t access;
    int unsigned   pick;
    for (int i = 0; i < actions; i++) begin
      repeat ($urandom % 48) @(posedge clk);
      pick = $urandom % 100;
      if (pick < 45) order_read(e, RegStatus, access);
      else if (pick < 58) order_write(e, RegStatus, $urandom & 32'h3FF, access);
      else if (pick < 66) order_write(e, RegIrqEnable, $urandom & 32'h3FF, access);
      else if (pick < 80)
        order_write(e, RegModeTable + 8'(4 * ($urandom % NumModes)), D + 1, access);
      else if (pick < 92) order_write(e, RegSwitch, $urandom % 5, access);
      else order_read(e, RegTxState, access);
    end
    order_read(e, RegStatus, access);
  endtask

  // Checks irq of end e against the host log from index `first`. It must
  // match STATUS and IRQ_ENABLE one cycle after every STATUS read, be set two
  // cycles after a refused write, and never fall between two accesses that
  // can lower it.
  task automatic order_check_irq(int e, int unsigned first, logic [9:0] enable_start);
    logic [9:0] enable;
    longint     segment_start;
    longint     segment_end;
    int unsigned reads;
    enable = enable_start;
    reads = 0;
    segment_start = order_log[e][first].serve;
    for (int i = first; i < order_log[e].size(); i++) begin
      order_access_t access;
      bit            lowers;
      access = order_log[e][i];
      if (!access.write && access.addr == RegStatus && access.resp == RespOkay) begin
        bit expected;
        expected = |(access.data[9:0] & enable);
        kvr_tb_pkg::check(order_sample(e, access.serve + 1).irq == expected,
                          $sformatf("end %s: irq %0d in %0d, STATUS %h read in %0d, enable %h",
                                    end_name[e], order_sample(e, access.serve + 1).irq,
                                    access.serve + 1, access.data, access.serve, enable));
        reads++;
      end
      if (access.write && access.resp == RespSlverr && enable[StatusRefused])
        kvr_tb_pkg::check(order_sample(e, access.serve + 2).irq,
                          $sformatf("end %s: irq low in cycle %0d after a write refused in %0d",
                                    end_name[e], access.serve + 2, access.serve));
      lowers = access.write && access.resp == RespOkay &&
               (access.addr == RegStatus || access.addr == RegIrqEnable);
      if (lowers || i == order_log[e].size() - 1) begin
        segment_end = access.serve + 1;
        for (longint c = segment_start + 1; c <= segment_end; c++)
          if (order_sample(e, c - 1).irq && !order_sample(e, c).irq) begin
            if (lowers && c == segment_end)
              kvr_tb_pkg::check_fail($sformatf("end %s: irq fell in %0d, write of %h in %0d",
                                               end_name[e], c, access.addr, access.serve));
            else
              kvr_tb_pkg::check_fail($sformatf("end %s: irq fell in %0d with no clear",
                                               end_name[e], c));
            break;
          end
        segment_start = access.serve + 2;
        if (access.addr == RegIrqEnable) enable = access.data[9:0];
      end
    end
    kvr_tb_pkg::check(reads > 20, $sformatf("end %s: only %0d STATUS reads", end_name[e], reads));
  endtask

  task automatic order_irq_level();
    int unsigned first[Ends];
    order_lines();
    source_percent = '{90, 96};
    bring_up(0, 0);
    order_table_init();
    order_wait_aligned(0, 12);
    order_wait_aligned(1, 12);
    set_switch_cfg(0, 2, 8);
    set_switch_cfg(1, 3, 8);
    fork
      expect_first_answer(0);
      expect_first_answer(1);
    join
    for (int e = 0; e < Ends; e++) first[e] = order_access_count[e];
    fork
      order_irq_host(0, 160);
      order_irq_host(1, 160);
    join
    for (int e = 0; e < Ends; e++) order_check_irq(e, first[e], 10'h3FF);
    finish_case();
  endtask

  // ===========================================================================
  // access_after_reset
  // ===========================================================================

  task automatic order_access_after_reset();
    logic [31:0] data;
    logic [ 1:0] resp;
    order_lines();
    bring_up(0, 0);
    order_wait_aligned(0, 12);
    order_wait_aligned(1, 12);
    for (int e = 0; e < Ends; e++) begin
      for (int kind = 0; kind < 2; kind++) begin
        wait_frames(2);
        repeat ($urandom % M) @(posedge clk);
        source_on[e] = 1'b0;
        reset_end(e, 1 + $urandom % 4);
        order_quick(e);
        if (kind == 0) begin
          write(e, RegIrqEnable, 32'h2AA, resp);
          kvr_tb_pkg::check(resp == RespOkay, $sformatf("end %s: first write after reset not OKAY",
                                                        end_name[e]));
          kvr_tb_pkg::check(order_aw_accept[e] == order_release[e] + 1 &&
                            order_w_accept[e] == order_release[e] + 1,
                            $sformatf("end %s: write after reset taken at AW edge %0d, W edge %0d",
                                      end_name[e], order_aw_accept[e] - order_release[e] + 1,
                                      order_w_accept[e] - order_release[e] + 1));
          expect_reg(e, RegIrqEnable, '1, 32'h2AA, "IRQ_ENABLE after the first write");
        end else begin
          read(e, RegId, data, resp);
          kvr_tb_pkg::check(resp == RespOkay && data == IdValue,
                            $sformatf("end %s: first read after reset %h resp %0d", end_name[e],
                                      data, resp));
          kvr_tb_pkg::check(order_ar_accept[e] == order_release[e] + 1,
                            $sformatf("end %s: read after reset taken at edge %0d, expected 2",
                                      end_name[e], order_ar_accept[e] - order_release[e] + 1));
        end
        kvr_tb_pkg::check(order_presented_at_release[e],
                          $sformatf("end %s: access not presented at edge 1", end_name[e]));
        start_end(e, 0, 1'b0);

        // The far receiver loses lock on the restarted stream only after
        // four missing patterns, so wait past that before the next reset
        wait_frames(6);
        order_wait_aligned(0, 12);
        order_wait_aligned(1, 12);
      end
    end
    finish_case();
  endtask

  // ===========================================================================
  // order_read_write
  // ===========================================================================

  // Write and read of IRQ_ENABLE are presented in one cycle, so the write is
  // served first and the read returns the new value
  task automatic order_read_write();
    logic [31:0] value;
    logic [31:0] data;
    logic [ 1:0] write_resp;
    logic [ 1:0] read_resp;
    int unsigned count;
    order_access_t first;
    order_access_t second;
    order_lines();
    bring_up(0, 0);
    for (int e = 0; e < Ends; e++) begin
      for (int i = 0; i < 8; i++) begin
        value = $urandom & 32'h3FF;
        repeat (1 + $urandom % 8) @(posedge clk);
        count = order_access_count[e];
        if (e == 0)
          g_end[0].u_host.write_read(RegIrqEnable, value, 4'hF, RegIrqEnable, write_resp, data,
                                     read_resp);
        else
          g_end[1].u_host.write_read(RegIrqEnable, value, 4'hF, RegIrqEnable, write_resp, data,
                                     read_resp);
        wait (order_access_count[e] >= count + 2);
        first  = order_log[e][count];
        second = order_log[e][count + 1];
        kvr_tb_pkg::check(write_resp == RespOkay && read_resp == RespOkay && data == value,
                          $sformatf("end %s: read with a write of %h reads %h", end_name[e],
                                    value, data));
        kvr_tb_pkg::check(first.write && !second.write && first.serve < second.serve,
                          $sformatf("end %s: write served in %0d, read in %0d", end_name[e],
                                    first.write ? first.serve : second.serve,
                                    first.write ? second.serve : first.serve));
      end
    end
    wait_frames(4);
    finish_case();
  endtask

  // ===========================================================================
  // Case dispatch
  // ===========================================================================

  task automatic run_order_case(string name);
    case (name)
      "order_table_check":     order_table_check();
      "order_switch_boundary": order_switch_boundary();
      "order_status_clear":    order_underrun_sweep(1'b0);
      "order_counter_clear":   order_underrun_sweep(1'b1);
      "order_enable_transfer": order_enable_transfer();
      "order_read_write":      order_read_write();
      "irq_level":             order_irq_level();
      "access_after_reset":    order_access_after_reset();
      default: kvr_tb_pkg::check_fail($sformatf("unknown case %s", name));
    endcase
  endtask
