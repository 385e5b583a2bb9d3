// -----------------------------------------------------------------------------
// kvr_frm_tb.sv : Kinvara-FRM top-level testbench, link and loopback
// -----------------------------------------------------------------------------

`timescale 1ns / 1ps

module kvr_frm_tb;

  import kvr_frm_pkg::*;

  localparam kvr_frm_cfg_t Cfg   = KvrFrmDefaultCfg;
  localparam int unsigned  Lanes = Cfg.NumLanes;
  localparam int unsigned  M     = Cfg.LaneFrameWords;
  localparam int unsigned  D     = M - 4;
  localparam int unsigned  Beat  = Lanes * 32;
  localparam int unsigned  Ends  = 2;

  // ===========================================================================
  // Clock, reset and run settings
  // ===========================================================================

  logic clk = 1'b0;
  logic [Ends-1:0] rst_n;
  longint unsigned cycle = 0;

  always #1.5625 clk = ~clk;

  // The reset falls after time zero, so every asynchronous reset sees an edge
  initial begin
    rst_n = '1;
    #0.1 rst_n = '0;
  end
  always @(posedge clk) begin
    cycle++;
    kvr_tb_pkg::cycle = cycle;
  end

  string       case_name = "link_basic";
  string       trace_dir = ".";
  int unsigned seed = 1;
  bit          loopback = 1'b0;

  // ===========================================================================
  // Two ends and their lines
  // ===========================================================================

  logic [AxiAddrWidth-1:0] awaddr  [Ends];
  logic                    awvalid [Ends];
  logic                    awready [Ends];
  logic [AxiDataWidth-1:0] wdata   [Ends];
  logic [             3:0] wstrb   [Ends];
  logic                    wvalid  [Ends];
  logic                    wready  [Ends];
  logic [             1:0] bresp   [Ends];
  logic                    bvalid  [Ends];
  logic                    bready  [Ends];
  logic [AxiAddrWidth-1:0] araddr  [Ends];
  logic                    arvalid [Ends];
  logic                    arready [Ends];
  logic [AxiDataWidth-1:0] rdata   [Ends];
  logic [             1:0] rresp   [Ends];
  logic                    rvalid  [Ends];
  logic                    rready  [Ends];

  logic [Beat-1:0]         in_data    [Ends];
  logic                    in_valid   [Ends];
  logic                    in_ready   [Ends];
  logic [Beat-1:0]         tx_data    [Ends];
  logic [KindWidth-1:0]    tx_kind    [Ends];
  logic [ModeWidth-1:0]    tx_mode    [Ends];
  logic                    tx_valid   [Ends];
  logic                    tx_ready   [Ends];
  logic [Beat-1:0]         rx_data    [Ends];
  logic [Lanes-1:0]        rx_valid   [Ends];
  logic [Beat-1:0]         out_data   [Ends];
  logic [OutUserWidth-1:0] out_user   [Ends];
  logic                    out_last   [Ends];
  logic                    out_valid  [Ends];
  logic                    out_ready  [Ends];
  logic                    irq        [Ends];

  // Line from end e's transmitter; in loopback line 0 feeds end 0 only
  logic [Beat-1:0]  line_data  [Ends];
  logic [Lanes-1:0] line_valid [Ends];
  logic             line_ready [Ends];

  for (genvar e = 0; e < Ends; e++) begin : g_end
    kvr_frm_top #(
        .Cfg(Cfg)
    ) u_dut (
        .clk_i          (clk),
        .rst_ni         (rst_n[e]),
        .s_axil_awaddr  (awaddr[e]),
        .s_axil_awvalid (awvalid[e]),
        .s_axil_awready (awready[e]),
        .s_axil_wdata   (wdata[e]),
        .s_axil_wstrb   (wstrb[e]),
        .s_axil_wvalid  (wvalid[e]),
        .s_axil_wready  (wready[e]),
        .s_axil_bresp   (bresp[e]),
        .s_axil_bvalid  (bvalid[e]),
        .s_axil_bready  (bready[e]),
        .s_axil_araddr  (araddr[e]),
        .s_axil_arvalid (arvalid[e]),
        .s_axil_arready (arready[e]),
        .s_axil_rdata   (rdata[e]),
        .s_axil_rresp   (rresp[e]),
        .s_axil_rvalid  (rvalid[e]),
        .s_axil_rready  (rready[e]),
        .s_axis_tdata   (in_data[e]),
        .s_axis_tvalid  (in_valid[e]),
        .s_axis_tready  (in_ready[e]),
        .line_tx_data_o (tx_data[e]),
        .line_tx_kind_o (tx_kind[e]),
        .line_tx_mode_o (tx_mode[e]),
        .line_tx_valid_o(tx_valid[e]),
        .line_tx_ready_i(tx_ready[e]),
        .line_rx_data_i (rx_data[e]),
        .line_rx_valid_i(rx_valid[e]),
        .m_axis_tdata   (out_data[e]),
        .m_axis_tuser   (out_user[e]),
        .m_axis_tlast   (out_last[e]),
        .m_axis_tvalid  (out_valid[e]),
        .m_axis_tready  (out_ready[e]),
        .irq_o          (irq[e])
    );

    kvr_axil_master #(
        .AddrWidth(AxiAddrWidth),
        .DataWidth(AxiDataWidth),
        .Stream   (e + 1)
    ) u_host (
        .clk_i    (clk),
        .rst_ni   (rst_n[e]),
        .awaddr_o (awaddr[e]),
        .awvalid_o(awvalid[e]),
        .awready_i(awready[e]),
        .wdata_o  (wdata[e]),
        .wstrb_o  (wstrb[e]),
        .wvalid_o (wvalid[e]),
        .wready_i (wready[e]),
        .bresp_i  (bresp[e]),
        .bvalid_i (bvalid[e]),
        .bready_o (bready[e]),
        .araddr_o (araddr[e]),
        .arvalid_o(arvalid[e]),
        .arready_i(arready[e]),
        .rdata_i  (rdata[e]),
        .rresp_i  (rresp[e]),
        .rvalid_i (rvalid[e]),
        .rready_o (rready[e])
    );

    kvr_frm_line #(
        .Lanes (Lanes),
        .Stream(e + 1)
    ) u_line (
        .clk_i     (clk),
        .tx_data_i (tx_data[e]),
        .tx_kind_i (tx_kind[e]),
        .tx_valid_i(tx_valid[e]),
        .tx_ready_o(line_ready[e]),
        .rx_data_o (line_data[e]),
        .rx_valid_o(line_valid[e])
    );

    assign tx_ready[e] = line_ready[e];
  end

  // Link: each end hears the other. Loopback: end 0 hears itself, end 1 idles.
  assign rx_data[0]  = loopback ? line_data[0] : line_data[1];
  assign rx_valid[0] = loopback ? line_valid[0] : line_valid[1];
  assign rx_data[1]  = line_data[0];
  assign rx_valid[1] = loopback ? '0 : line_valid[0];

  // ===========================================================================
  // Client sources and sinks
  // ===========================================================================

  int unsigned source_percent[Ends] = '{100, 100};
  int unsigned sink_percent  [Ends] = '{100, 100};
  bit          sink_hold     [Ends] = '{1'b0, 1'b0};
  bit          source_on     [Ends] = '{1'b0, 1'b0};
  longint unsigned beats_in  [Ends] = '{0, 0};
  longint unsigned beats_out [Ends] = '{0, 0};

  function automatic logic [Beat-1:0] random_beat();
    logic [Beat-1:0] beat;
    for (int lane = 0; lane < Lanes; lane++) beat[lane*32+:32] = $urandom;
    return beat;
  endfunction

  for (genvar e = 0; e < Ends; e++) begin : g_client
    initial begin
      in_valid[e] = 1'b0;
      in_data[e]  = '0;
      out_ready[e] = 1'b0;
    end

    always @(posedge clk) begin
      if (in_valid[e] && in_ready[e]) begin
        beats_in[e]++;
        kvr_tb_pkg::progress = 1'b1;
      end
      if (!rst_n[e]) begin
        in_valid[e] <= 1'b0;
      end else if (!in_valid[e] || in_ready[e]) begin
        in_valid[e] <= source_on[e] && ($urandom % 100 < source_percent[e]);
        in_data[e]  <= random_beat();
      end
      if (out_valid[e] && out_ready[e]) begin
        beats_out[e]++;
        kvr_tb_pkg::progress = 1'b1;
      end
      out_ready[e] <= !sink_hold[e] && ($urandom % 100 < sink_percent[e]);
    end
  end

  // ===========================================================================
  // Traces
  // ===========================================================================

  int host_file  [Ends];
  int client_file[Ends];
  int tx_file    [Ends];
  int rx_file    [Ends];
  int out_file   [Ends];
  int irq_file   [Ends];
  int reset_file [Ends];
  string end_name[Ends] = '{"A", "B"};

  task automatic open_traces();
    int meta;
    for (int e = 0; e < Ends; e++) begin
      host_file[e]   = $fopen({trace_dir, "/host_", end_name[e], ".txt"}, "w");
      client_file[e] = $fopen({trace_dir, "/client_", end_name[e], ".txt"}, "w");
      tx_file[e]     = $fopen({trace_dir, "/line_tx_", end_name[e], ".txt"}, "w");
      rx_file[e]     = $fopen({trace_dir, "/line_rx_", end_name[e], ".txt"}, "w");
      out_file[e]    = $fopen({trace_dir, "/m_axis_", end_name[e], ".txt"}, "w");
      irq_file[e]    = $fopen({trace_dir, "/irq_", end_name[e], ".txt"}, "w");
      reset_file[e]  = $fopen({trace_dir, "/reset_", end_name[e], ".txt"}, "w");
      if (host_file[e] == 0 || reset_file[e] == 0) $fatal(1, "cannot open traces in %s", trace_dir);
    end
    meta = $fopen({trace_dir, "/meta.txt"}, "w");
    $fdisplay(meta, "case %s", case_name);
    $fdisplay(meta, "seed %0d", seed);
    $fdisplay(meta, "lanes %0d", Lanes);
    $fdisplay(meta, "frame_words %0d", M);
    $fdisplay(meta, "deskew_depth %0d", Cfg.DeskewDepth);
    $fdisplay(meta, "in_fifo %0d", Cfg.InFifoDepth);
    $fdisplay(meta, "out_fifo %0d", Cfg.OutFifoDepth);
    $fdisplay(meta, "topology %s", loopback ? "loopback" : "link");
    $fclose(meta);
  endtask

  // Access records: an access is served in the cycle before its response
  logic [AxiAddrWidth-1:0] last_awaddr[Ends];
  logic [AxiDataWidth-1:0] last_wdata [Ends];
  logic [AxiAddrWidth-1:0] last_araddr[Ends];
  logic                    bvalid_seen[Ends] = '{1'b0, 1'b0};
  logic                    rvalid_seen[Ends] = '{1'b0, 1'b0};
  logic                    irq_seen   [Ends] = '{1'b0, 1'b0};
  logic                    rst_seen   [Ends] = '{1'b0, 1'b0};

  for (genvar e = 0; e < Ends; e++) begin : g_trace
    always @(posedge clk) begin
      if (host_file[e] != 0) begin
        if (awvalid[e] && awready[e]) last_awaddr[e] <= awaddr[e];
        if (wvalid[e] && wready[e]) last_wdata[e] <= wdata[e];
        if (arvalid[e] && arready[e]) last_araddr[e] <= araddr[e];
        if (bvalid[e] && !bvalid_seen[e])
          $fdisplay(host_file[e], "%0d W %h %h %0d", cycle - 1, last_awaddr[e], last_wdata[e],
                    bresp[e]);
        if (rvalid[e] && !rvalid_seen[e])
          $fdisplay(host_file[e], "%0d R %h %h %0d", cycle - 1, last_araddr[e], rdata[e],
                    rresp[e]);
        bvalid_seen[e] <= bvalid[e] && !bready[e];
        rvalid_seen[e] <= rvalid[e] && !rready[e];
        if (in_valid[e] && in_ready[e]) $fdisplay(client_file[e], "%0d %h", cycle, in_data[e]);
        if (tx_valid[e] && tx_ready[e])
          $fdisplay(tx_file[e], "%0d %0h %0h %h", cycle, tx_kind[e], tx_mode[e], tx_data[e]);
        if (rx_valid[e] != '0) $fdisplay(rx_file[e], "%0d %h %h", cycle, rx_valid[e], rx_data[e]);
        if (out_valid[e] && out_ready[e])
          $fdisplay(out_file[e], "%0d %h %0d %h", cycle, out_user[e], out_last[e], out_data[e]);
        if (irq[e] !== irq_seen[e]) $fdisplay(irq_file[e], "%0d %0d", cycle, irq[e]);
        if (rst_n[e] !== rst_seen[e]) $fdisplay(reset_file[e], "%0d %0d", cycle, rst_n[e]);
        irq_seen[e] <= irq[e];
        rst_seen[e] <= rst_n[e];
      end
    end
  end

  // ===========================================================================
  // Port rules
  // ===========================================================================

  for (genvar e = 0; e < Ends; e++) begin : g_rules
    logic                    reset_n;
    logic [Beat-1:0]         beat_data;
    logic [OutUserWidth-1:0] beat_user;
    logic                    beat_last;
    logic                    beat_valid;
    logic                    beat_ready;
    logic [Beat-1:0]         row_data;
    logic [KindWidth-1:0]    row_kind;
    logic [ModeWidth-1:0]    row_mode;
    logic                    row_valid;
    logic                    row_ready;
    logic [8:0]              controls;

    assign reset_n    = rst_n[e];
    assign beat_data  = out_data[e];
    assign beat_user  = out_user[e];
    assign beat_last  = out_last[e];
    assign beat_valid = out_valid[e];
    assign beat_ready = out_ready[e];
    assign row_data   = tx_data[e];
    assign row_kind   = tx_kind[e];
    assign row_mode   = tx_mode[e];
    assign row_valid  = tx_valid[e];
    assign row_ready  = tx_ready[e];
    assign controls   = {awready[e], wready[e], arready[e], bvalid[e], rvalid[e], in_ready[e],
                         tx_valid[e], out_valid[e], irq[e]};

    // Nothing is offered or accepted in reset
    assert property (@(posedge clk) !reset_n |-> controls == '0)
    else kvr_tb_pkg::check_fail($sformatf("end %s: port active in reset", end_name[e]));

    // A presented output beat stays until it is taken, and a presented line
    // row while the transmitter stays enabled. Written as a process because
    // the held values are compared across one cycle.
    logic [Beat+OutUserWidth:0]         held_beat;
    logic [Beat+KindWidth+ModeWidth-1:0] held_row;
    logic                               beat_waiting = 1'b0;
    logic                               row_waiting = 1'b0;

    always @(posedge clk) begin
      if (reset_n && beat_waiting && beat_valid !== 1'b1)
        kvr_tb_pkg::check_fail($sformatf("end %s: m_axis valid dropped before transfer",
                                         end_name[e]));
      else if (reset_n && beat_waiting && held_beat !== {beat_data, beat_user, beat_last})
        kvr_tb_pkg::check_fail($sformatf("end %s: m_axis beat changed before transfer",
                                         end_name[e]));
      if (reset_n && row_waiting && row_valid && held_row !== {row_data, row_kind, row_mode})
        kvr_tb_pkg::check_fail($sformatf("end %s: line row changed before transfer",
                                         end_name[e]));
      beat_waiting <= reset_n && beat_valid && !beat_ready;
      row_waiting  <= reset_n && row_valid && !row_ready;
      held_beat    <= {beat_data, beat_user, beat_last};
      held_row     <= {row_data, row_kind, row_mode};
    end

    // Known outputs
    assert property (@(posedge clk) disable iff (!reset_n) !$isunknown(controls))
    else kvr_tb_pkg::check_fail($sformatf("end %s: unknown control output", end_name[e]));
  end

  // ===========================================================================
  // Host access
  // ===========================================================================

  task automatic write(int e, logic [7:0] addr, logic [31:0] data, output logic [1:0] resp);
    case (e)
      0: g_end[0].u_host.write(addr, data, 4'hF, resp);
      default: g_end[1].u_host.write(addr, data, 4'hF, resp);
    endcase
    kvr_tb_pkg::progress = 1'b1;
  endtask

  task automatic read(int e, logic [7:0] addr, output logic [31:0] data, output logic [1:0] resp);
    case (e)
      0: g_end[0].u_host.read(addr, data, resp);
      default: g_end[1].u_host.read(addr, data, resp);
    endcase
    kvr_tb_pkg::progress = 1'b1;
  endtask

  // A write whose response the case knows from the specification
  task automatic write_expect(int e, logic [7:0] addr, logic [31:0] data, logic [1:0] expected);
    logic [1:0] resp;
    write(e, addr, data, resp);
    kvr_tb_pkg::check(resp == expected,
                      $sformatf("end %s write %h = %h: resp %0d, expected %0d", end_name[e], addr,
                                data, resp, expected));
  endtask

  task automatic reg_write(int e, logic [7:0] addr, logic [31:0] data);
    write_expect(e, addr, data, RespOkay);
  endtask

  task automatic reg_read(int e, logic [7:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    read(e, addr, data, resp);
  endtask

  // Every register of one end, for the checker's counter and status compare
  task automatic read_all(int e);
    logic [31:0] data;
    for (int addr = 0; addr < 'hE0; addr += 4) reg_read(e, 8'(addr), data);
  endtask

  // ===========================================================================
  // Case building blocks
  // ===========================================================================

  int unsigned modes[NumModes];

  // The reset falls between clock edges, like an asynchronous reset would
  task automatic reset_end(int e, int unsigned cycles);
    @(negedge clk);
    rst_n[e] = 1'b0;
    repeat (cycles) @(posedge clk);
    #0.1 rst_n[e] = 1'b1;
  endtask

  task automatic load_table(int e);
    for (int m = 0; m < NumModes; m++)
      if (modes[m] != 0) reg_write(e, RegModeTable + 8'(4 * m), modes[m]);
  endtask

  task automatic start_end(int e, int unsigned start_mode, bit all_rows);
    load_table(e);
    reg_write(e, RegStartMode, start_mode);
    reg_write(e, RegIrqEnable, 32'h3FF);
    reg_write(e, RegCtrl, {29'd0, all_rows, 1'b1, 1'b0});
    source_on[e] = 1'b1;
    reg_write(e, RegCtrl, {29'd0, all_rows, 1'b1, 1'b1});
  endtask

  task automatic wait_frames(int unsigned frames);
    repeat (frames * M) @(posedge clk);
  endtask

  // Random line impairments within the deskew limit
  task automatic random_line(int e, int unsigned max_skew, int unsigned gap);
    int unsigned order[$];
    for (int lane = 0; lane < Lanes; lane++) order.push_back(lane);
    order.shuffle();
    for (int lane = 0; lane < Lanes; lane++) begin
      g_line_settings(e, lane, order[lane], $urandom % 32, $urandom % (max_skew + 1), gap);
    end
  endtask

  task automatic g_line_settings(int e, int lane, int unsigned source, int unsigned offset,
                                 int unsigned skew, int unsigned gap);
    case (e)
      0: begin
        g_end[0].u_line.perm[lane]        = source;
        g_end[0].u_line.offset[lane]      = offset;
        g_end[0].u_line.skew[lane]        = skew;
        g_end[0].u_line.gap_percent[lane] = gap;
      end
      default: begin
        g_end[1].u_line.perm[lane]        = source;
        g_end[1].u_line.offset[lane]      = offset;
        g_end[1].u_line.skew[lane]        = skew;
        g_end[1].u_line.gap_percent[lane] = gap;
      end
    endcase
  endtask

  task automatic line_ready_percent(int e, int unsigned percent);
    if (e == 0) g_end[0].u_line.ready_percent = percent;
    else g_end[1].u_line.ready_percent = percent;
  endtask

  task automatic line_errors(int e, int unsigned ppm, bit fec_random);
    if (e == 0) begin
      g_end[0].u_line.set_error_ppm(ppm);
      g_end[0].u_line.fec_random = fec_random;
    end else begin
      g_end[1].u_line.set_error_ppm(ppm);
      g_end[1].u_line.fec_random = fec_random;
    end
  endtask

  task automatic line_inject(int e, int unsigned frame, int unsigned row, int unsigned lane,
                             logic [31:0] mask);
    if (e == 0) g_end[0].u_line.injections.push_back('{frame, row, lane, mask});
    else g_end[1].u_line.injections.push_back('{frame, row, lane, mask});
  endtask

  task automatic line_replace(int e, int unsigned frame, int unsigned row, int unsigned lane,
                              logic [31:0] word);
    if (e == 0) g_end[0].u_line.replacements.push_back('{frame, row, lane, word});
    else g_end[1].u_line.replacements.push_back('{frame, row, lane, word});
  endtask

  task automatic line_bad_crc(int e, bit bad);
    if (e == 0) g_end[0].u_line.bad_crc = bad;
    else g_end[1].u_line.bad_crc = bad;
  endtask

  task automatic line_stop(int e, int lane, bit stop);
    if (e == 0) g_end[0].u_line.stopped[lane] = stop;
    else g_end[1].u_line.stopped[lane] = stop;
  endtask

  task automatic line_start(int e);
    if (e == 0) g_end[0].u_line.start();
    else g_end[1].u_line.start();
  endtask

  task automatic default_modes();
    for (int m = 0; m < NumModes; m++) modes[m] = 0;
    modes[0] = D;
    modes[1] = (3 * D) / 4;
    modes[2] = D / 8;
    modes[3] = D - 1;
    modes[4] = D / 2 + 1;
  endtask

  // Both ends out of reset, lines set, tables loaded and enabled
  task automatic bring_up(int unsigned start_a, int unsigned start_b);
    fork
      reset_end(0, 4);
      reset_end(1, 4);
    join
    line_start(0);
    line_start(1);
    fork
      start_end(0, start_a, 1'b0);
      if (!loopback) start_end(1, start_b, 1'b0);
    join
  endtask

  task automatic finish_case();
    wait_frames(3);
    fork
      read_all(0);
      if (!loopback) read_all(1);
    join
    source_on[0] = 1'b0;
    source_on[1] = 1'b0;
  endtask

  // Waits for a countdown to end: TX_STATE.STATE back to idle
  task automatic wait_switch_idle(int e, int unsigned max_frames, output bit done);
    logic [31:0] state;
    done = 1'b0;
    for (int i = 0; i < 4 * max_frames; i++) begin
      repeat (M / 4) @(posedge clk);
      reg_read(e, RegTxState, state);
      if (state[5:4] == 2'd0) begin
        done = 1'b1;
        break;
      end
    end
  endtask

`include "kvr_frm_orders.svh"
`include "kvr_frm_cases.svh"

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    // Start after the first reset edge
    #0.2;
    void'($value$plusargs("case=%s", case_name));
    void'($value$plusargs("trace=%s", trace_dir));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    kvr_tb_pkg::case_name = case_name;
    loopback = (case_name == "loopback" || case_name == "line_error_rate");
    open_traces();
    default_modes();

    run_case(case_name);

    for (int e = 0; e < Ends; e++) begin
      $fclose(host_file[e]);
      $fclose(client_file[e]);
      $fclose(tx_file[e]);
      $fclose(rx_file[e]);
      $fclose(out_file[e]);
      $fclose(irq_file[e]);
      $fclose(reset_file[e]);
    end
    $display("case %s: %0d checks passed, %0d failed, beats in %0d/%0d, out %0d/%0d", case_name,
             kvr_tb_pkg::checks_passed, kvr_tb_pkg::checks_failed, beats_in[0], beats_in[1],
             beats_out[0], beats_out[1]);
    if (kvr_tb_pkg::checks_failed != 0) $display("FAIL %s", case_name);
    else $display("SIM-PASS %s", case_name);
    $finish;
  end

  // Cycle watchdog: a case that never ends is a failure
  initial begin
    longint unsigned limit = 5_000_000;
    void'($value$plusargs("watchdog=%d", limit));
    wait (cycle >= limit);
    kvr_tb_pkg::check_fail($sformatf("watchdog: case still running after %0d cycles", limit));
    $display("FAIL %s", case_name);
    $finish;
  end

endmodule
