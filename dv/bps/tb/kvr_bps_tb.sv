// -----------------------------------------------------------------------------
// kvr_bps_tb.sv : Kinvara-BPS testbench and case script interpreter
// -----------------------------------------------------------------------------

module kvr_bps_tb;

  import kvr_bps_pkg::*;
  import kvr_tb_pkg::tokens_t;
  import kvr_tb_pkg::values_t;
  import kvr_tb_pkg::split_line;
  import kvr_tb_pkg::parse_hex;
  import kvr_tb_pkg::parse_decimal;
  import kvr_tb_pkg::parse_choices;
  import kvr_tb_pkg::show;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  localparam kvr_bps_cfg_t TbCfg = KvrBpsDefaultCfg;

  localparam int unsigned HalfPeriod   = 5;
  localparam int unsigned InitialReset = 4;
  localparam int unsigned MaxFailures  = 50;
  localparam int unsigned QuietCycles  = 200;
  localparam int unsigned PollLimit    = 2000;
  localparam int unsigned InWidth      = StreamWidth + InUserWidth;
  localparam int unsigned OutWidth     = StreamWidth + OutUserWidth + 1;
  localparam int unsigned KeepWidth    = OutWidth / 8;

  // ===========================================================================
  // Clock, reset and port signals
  // ===========================================================================

  logic                      clk;
  logic                      rst_ni;

  logic [  AxiAddrWidth-1:0] s_axil_awaddr;
  logic                      s_axil_awvalid;
  logic                      s_axil_awready;
  logic [  AxiDataWidth-1:0] s_axil_wdata;
  logic [AxiDataWidth/8-1:0] s_axil_wstrb;
  logic                      s_axil_wvalid;
  logic                      s_axil_wready;
  logic [               1:0] s_axil_bresp;
  logic                      s_axil_bvalid;
  logic                      s_axil_bready;
  logic [  AxiAddrWidth-1:0] s_axil_araddr;
  logic                      s_axil_arvalid;
  logic                      s_axil_arready;
  logic [  AxiDataWidth-1:0] s_axil_rdata;
  logic [               1:0] s_axil_rresp;
  logic                      s_axil_rvalid;
  logic                      s_axil_rready;

  logic [   StreamWidth-1:0] s_axis_tdata;
  logic [   InUserWidth-1:0] s_axis_tuser;
  logic                      s_axis_tvalid;
  logic                      s_axis_tready;
  logic                      s_axis_tlast;

  logic [   StreamWidth-1:0] m_axis_tdata;
  logic [  OutUserWidth-1:0] m_axis_tuser;
  logic                      m_axis_tvalid;
  logic                      m_axis_tready;
  logic                      m_axis_tlast;

  logic                      irq;

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  initial forever @(posedge clk) kvr_tb_pkg::cycle++;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  kvr_bps_top #(
      .Cfg(TbCfg)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tuser  (s_axis_tuser),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tlast  (s_axis_tlast),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tlast  (m_axis_tlast),
      .irq_o         (irq)
  );

  // The netlist build has no u_csr, so its strobes are tied off there. Only the
  // RTL build defines the configuration macros.
  kvr_bps_in_stat_t csr_in_stat;
  kvr_bps_check_t   csr_check;
  logic             probe_valid;
  logic             probe_user;
  logic             probe_last;

`ifndef KVR_GATE_NETLIST
  assign csr_in_stat = u_dut.u_csr.in_stat_i;
  assign csr_check   = u_dut.u_csr.check_i;
`else
  assign csr_in_stat = '0;
  assign csr_check   = '0;
`endif

  kvr_bps_tb_checks #(
      .SlotCycles(slot_cycles(TbCfg)),
      .EventDepth(TbCfg.EventDepth)
  ) u_checks (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .s_axil_awaddr (s_axil_awaddr[7:2]),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_araddr (s_axil_araddr[7:2]),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_bready (s_axil_bready),
      .s_axil_rready (s_axil_rready),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tuser  (s_axis_tuser),
      .s_axis_tlast  (s_axis_tlast),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tlast  (m_axis_tlast),
      .irq_o         (irq),
      .csr_in_stat_i (csr_in_stat),
      .csr_check_i   (csr_check),
      .probe_valid_o (probe_valid),
      .probe_user_o  (probe_user),
      .probe_last_o  (probe_last)
  );

  // ===========================================================================
  // Bus-functional models
  // ===========================================================================

  // The start mark rides above tdata in the source word, and the sink word
  // holds tdata, tuser and tlast so that a whole beat is compared at once.
  logic [  InWidth-1:0] source_word;
  logic                 source_valid;
  logic                 source_last;
  logic [ OutWidth-1:0] sink_word;
  logic [KeepWidth-1:0] sink_keep;

  assign s_axis_tdata  = source_word[StreamWidth-1:0];
  assign s_axis_tuser  = source_word[InWidth-1-:InUserWidth] ^ InUserWidth'(probe_user);
  assign s_axis_tvalid = source_valid ^ probe_valid;
  assign s_axis_tlast  = source_last ^ probe_last;
  assign sink_word    = {m_axis_tlast, m_axis_tuser, m_axis_tdata};
  assign sink_keep    = '1;

  kvr_axil_master #(
      .AddrWidth(AxiAddrWidth),
      .DataWidth(AxiDataWidth),
      .Stream   (1)
  ) u_axil (
      .clk_i    (clk),
      .rst_ni   (rst_ni),
      .awaddr_o (s_axil_awaddr),
      .awvalid_o(s_axil_awvalid),
      .awready_i(s_axil_awready),
      .wdata_o  (s_axil_wdata),
      .wstrb_o  (s_axil_wstrb),
      .wvalid_o (s_axil_wvalid),
      .wready_i (s_axil_wready),
      .bresp_i  (s_axil_bresp),
      .bvalid_i (s_axil_bvalid),
      .bready_o (s_axil_bready),
      .araddr_o (s_axil_araddr),
      .arvalid_o(s_axil_arvalid),
      .arready_i(s_axil_arready),
      .rdata_i  (s_axil_rdata),
      .rresp_i  (s_axil_rresp),
      .rvalid_i (s_axil_rvalid),
      .rready_o (s_axil_rready)
  );

  kvr_axis_source #(
      .DataWidth(InWidth),
      .Stream   (2)
  ) u_source (
      .clk_i   (clk),
      .rst_ni  (rst_ni),
      .tdata_o (source_word),
      .tvalid_o(source_valid),
      .tready_i(s_axis_tready),
      .tlast_o (source_last)
  );

  kvr_axis_sink #(
      .DataWidth(OutWidth),
      .Stream   (3)
  ) u_sink (
      .clk_i   (clk),
      .rst_ni  (rst_ni),
      .tdata_i (sink_word),
      .tkeep_i (sink_keep),
      .tvalid_i(m_axis_tvalid),
      .tready_o(m_axis_tready),
      .tlast_i (m_axis_tlast)
  );

  // ===========================================================================
  // Output count and interrupt watch
  // ===========================================================================

  longint unsigned received;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) received <= 0;
    else if (m_axis_tvalid && m_axis_tready) received <= received + 1;
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  logic traffic_pending;
  logic command_busy;
  logic sink_held;
  logic watchdog_expired;

  initial begin
    traffic_pending = 1'b0;
    command_busy    = 1'b0;
    sink_held       = 1'b0;
  end

  always @(posedge clk) begin
    traffic_pending <= (u_source.pending() != 0) || (u_sink.pending() != 0) || command_busy;
    sink_held <= u_sink.held();
  end

  kvr_tb_watchdog u_watchdog (
      .clk_i    (clk),
      .active_i (traffic_pending),
      .paused_i (sink_held),
      .expired_o(watchdog_expired)
  );

  // ===========================================================================
  // End of test
  // ===========================================================================

  task automatic finish_test();
    if (u_source.pending() != 0) begin
      kvr_tb_pkg::check_fail($sformatf("%0d input beats never accepted", u_source.pending()));
    end
    if (u_sink.pending() != 0) begin
      kvr_tb_pkg::check_fail(
          $sformatf("%0d expected output beats never arrived", u_sink.pending()));
    end
    if (kvr_tb_pkg::checks_passed == 0 && kvr_tb_pkg::checks_failed == 0) begin
      kvr_tb_pkg::check_fail("the case checked nothing");
    end

    u_checks.report();
    $display("%0d passed, %0d failed", kvr_tb_pkg::checks_passed, kvr_tb_pkg::checks_failed);
    if (kvr_tb_pkg::checks_failed != 0) $fatal(1, "case %s failed", kvr_tb_pkg::case_name);
    $finish;
  endtask

  always @(posedge clk) begin
    if (watchdog_expired || kvr_tb_pkg::checks_failed >= MaxFailures) finish_test();
  end

  // ===========================================================================
  // Response choices
  // ===========================================================================

  function automatic bit any_match(logic [63:0] value, logic [63:0] mask, values_t choices);
    foreach (choices[i]) if ((value & mask) == (choices[i] & mask)) return 1'b1;
    return 1'b0;
  endfunction

  // ===========================================================================
  // Reset
  // ===========================================================================

  int unsigned run_gap = 0;
  int unsigned run_stall = 0;

  // Asserted at a falling edge, so the outputs must clear without a rising
  // edge, and released with a nonblocking write at a rising edge.
  task automatic apply_reset(longint unsigned cycles);
    @(negedge clk);
    rst_ni = 1'b0;
    #1;
    kvr_tb_pkg::check(!(s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid
                        || s_axil_rvalid || s_axis_tready || m_axis_tvalid || m_axis_tlast || irq),
                      "ready, valid, m_axis_tlast or irq_o high after reset was asserted");
    repeat (cycles == 0 ? 1 : int'(cycles)) @(posedge clk);
    rst_ni <= 1'b1;
  endtask

  // ===========================================================================
  // Timed accesses
  // ===========================================================================

  // A timed access is aimed at a cycle offset from an event that a learn pass
  // located after the same anchor. Its order against the event is then taken
  // from the cycles that u_checks recorded, and the order picks the expected
  // group: 0 access first, 1 same cycle, 2 event first.
  //
  // An access acts at the edge that raises its response, and a CSR strobe at
  // the edge after it, so the two meet when the response rises in the cycle
  // after the strobe. A first beat uses the registers of its own cycle, so a
  // write meets it when the response rises in that cycle.
  localparam int unsigned LearnLimit = 20000;
  localparam int unsigned SweepLimit = 16;

  longint unsigned anchor_cycle = 0;
  longint          learned = 0;
  bit              learned_set = 1'b0;
  longint          lead_response = 3;
  int unsigned     outcome = 0;

  bit              timed_pending = 1'b0;
  bit              timed_done = 1'b0;
  bit              timed_read;
  int              timed_kind;
  int unsigned     timed_count;
  longint          timed_offset;
  longint          timed_target;
  longint unsigned timed_issue;
  logic     [ 7:0] timed_addr;
  logic     [31:0] timed_data;
  logic     [ 1:0] timed_resp;
  logic     [31:0] timed_mask;
  logic     [ 1:0] timed_expect;
  string           timed_expected;

  // One value list, or three joined by / that are picked by the order
  function automatic bit pick_group(string text, int unsigned index, output values_t choices);
    int start = 0;
    int group = 0;
    bit found = 1'b0;
    choices = {};
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == "/") begin
        values_t part;
        bit      tied;
        if (!parse_choices(text.substr(start, i - 1), part, tied) || tied) return 1'b0;
        if (group == int'(index) || (i == text.len() && group == 0)) begin
          choices = part;
          found   = 1'b1;
        end
        group++;
        start = i + 1;
      end
    end
    return found && (group == 1 || group == 3);
  endfunction

  function automatic bit parse_signed(string text, output longint value);
    longint unsigned magnitude;
    bit              negative = text.len() > 1 && text[0] == "-";
    value = 0;
    if (!parse_decimal(negative ? text.substr(1, text.len() - 1) : text, magnitude)) return 1'b0;
    value = negative ? -longint'(magnitude) : longint'(magnitude);
    return 1'b1;
  endfunction

  task automatic issue_timed();
    logic [31:0] data;
    while (longint'(u_checks.now) < timed_target) @(posedge clk);
    timed_issue          = u_checks.now;
    u_axil.quick_next    = 1'b1;
    if (timed_read) u_axil.read(timed_addr, data, timed_resp);
    else u_axil.write(timed_addr, timed_data, 4'hF, timed_resp);
    timed_data = timed_read ? data : timed_data;
    @(posedge clk);
    timed_done = 1'b1;
  endtask

  // Waits for the access and its event, then checks the response
  task automatic finish_timed(string where);
    longint unsigned event_at;
    longint unsigned handshake_at;
    longint unsigned response_at;
    longint          order;
    int unsigned     waited = 0;
    values_t         choices;
    string           names[3] = '{"access first", "same cycle", "event first"};

    while (!timed_done) @(posedge clk);
    while (!u_checks.event_cycle(timed_kind, timed_count, event_at) && waited < LearnLimit) begin
      @(posedge clk);
      waited++;
    end
    timed_pending = 1'b0;
    if (waited >= LearnLimit) begin
      kvr_tb_pkg::check_fail($sformatf("%s: event %s %0d never came", where,
                                       u_checks.KindNames[timed_kind], timed_count));
      return;
    end

    handshake_at = timed_read ? u_checks.ar_cycle
                 : (u_checks.aw_cycle > u_checks.w_cycle ? u_checks.aw_cycle : u_checks.w_cycle);
    response_at = timed_read ? u_checks.r_rise_cycle : u_checks.b_rise_cycle;
    lead_response = longint'(response_at) - longint'(timed_issue);

    order = longint'(response_at) - longint'(event_at) - (timed_kind == 0 ? 0 : 1);
    outcome = order < 0 ? 0 : (order == 0 ? 1 : 2);
    $display("timed %s %0d offset %0d: handshake %0d, response %0d, event %0d, %s",
             u_checks.KindNames[timed_kind], timed_count, timed_offset, handshake_at, response_at,
             event_at, names[outcome]);

    kvr_tb_pkg::check(timed_resp == timed_expect, $sformatf(
                      "%s: %s %02h, expected resp %0d, got %0d (%s)",
                      where,
                      timed_read ? "read" : "write",
                      timed_addr,
                      timed_expect,
                      timed_resp,
                      names[outcome]
                      ));
    if (timed_read) begin
      void'(pick_group(timed_expected, outcome, choices));
      kvr_tb_pkg::check(any_match(64'(timed_data), 64'(timed_mask), choices), $sformatf(
                        "%s: read %02h, expected data %s mask %08h, got %08h (%s)",
                        where,
                        timed_addr,
                        show(choices, 8),
                        timed_mask,
                        timed_data,
                        names[outcome]
                        ));

      // With two choices the read went first or the event did, and later reads follow
      if (choices.size() == 2) begin
        outcome = ((timed_data & timed_mask) == (choices[0][31:0] & timed_mask)) ? 0 : 2;
      end
    end
  endtask

  // ===========================================================================
  // Script commands
  // ===========================================================================

  task automatic run_command(tokens_t tokens, int line_number);
    string           command = tokens[0];
    string           where = $sformatf("line %0d (%s)", line_number, command);
    logic     [63:0] field   [7];
    longint unsigned count;
    bit              ok = 1'b1;
    logic     [31:0] data;
    logic     [ 1:0] resp;
    logic     [31:0] read_data;
    logic     [ 1:0] read_resp;
    values_t         choices;

    // Every command but the waits counts as stalled while it takes no step
    command_busy = !(command inside {"wait", "outwait", "inwait", "drain"});
    if (timed_pending && command inside {"wr", "rd", "wrrd", "poll", "timed"}) begin
      kvr_tb_pkg::check_fail($sformatf("%s: bus access while a timed access is open", where));
    end

    case (command)
      "wr": begin
        ok = tokens.size() == 4 || tokens.size() == 5;
        field[3] = 64'hF;
        for (int i = 1; i < tokens.size() && ok; i++) ok = parse_hex(tokens[i], field[i-1]);
        if (ok) begin
          u_axil.write(field[0][AxiAddrWidth-1:0], field[1][31:0], field[3][3:0], resp);
          kvr_tb_pkg::check(resp == field[2][1:0], $sformatf(
                            "%s: write %02h data %08h strb %h, expected resp %0d, got %0d",
                            where,
                            field[0][7:0],
                            field[1][31:0],
                            field[3][3:0],
                            field[2][1:0],
                            resp
                            ));
        end
      end

      "rd": begin
        ok = tokens.size() == 5 && pick_group(tokens[2], outcome, choices);
        for (int i = 1; i < 5 && ok; i++) if (i != 2) ok = parse_hex(tokens[i], field[i-1]);
        if (ok) begin
          u_axil.read(field[0][AxiAddrWidth-1:0], data, resp);
          kvr_tb_pkg::check(resp == field[3][1:0] && any_match(64'(data), 64'(field[2][31:0]),
                                                               choices), $sformatf(
                            "%s: read %02h, expected data %s mask %08h resp %0d, got data %08h resp %0d",
                            where,
                            field[0][7:0],
                            show(choices, 8),
                            field[2][31:0],
                            field[3][1:0],
                            data,
                            resp
                            ));
        end
      end

      "wrrd": begin
        ok = tokens.size() == 8;
        for (int i = 1; i < 8 && ok; i++) ok = parse_hex(tokens[i], field[i-1]);
        if (ok) begin
          u_axil.write_read(field[0][AxiAddrWidth-1:0], field[1][31:0], 4'hF,
                            field[3][AxiAddrWidth-1:0], resp, read_data, read_resp);
          kvr_tb_pkg::check(resp == field[2][1:0], $sformatf(
                            "%s: write %02h data %08h with a read, expected resp %0d, got %0d",
                            where,
                            field[0][7:0],
                            field[1][31:0],
                            field[2][1:0],
                            resp
                            ));
          kvr_tb_pkg::check(read_resp == field[6][1:0]
                            && (read_data & field[5][31:0]) == field[4][31:0], $sformatf(
                            "%s: read %02h with a write, expected data %08h mask %08h resp %0d, got data %08h resp %0d",
                            where,
                            field[3][7:0],
                            field[4][31:0],
                            field[5][31:0],
                            field[6][1:0],
                            read_data,
                            read_resp
                            ));
        end
      end

      "poll": begin
        ok = tokens.size() == 4;
        for (int i = 1; i < 4 && ok; i++) ok = parse_hex(tokens[i], field[i-1]);
        if (ok) begin
          int unsigned reads = 0;
          do begin
            u_axil.read(field[0][AxiAddrWidth-1:0], data, resp);
            reads++;
          end while ((data & field[2][31:0]) != field[1][31:0] && reads < PollLimit);
          kvr_tb_pkg::check((data & field[2][31:0]) == field[1][31:0], $sformatf(
                            "%s: read %02h never showed data %08h mask %08h, last %08h",
                            where,
                            field[0][7:0],
                            field[1][31:0],
                            field[2][31:0],
                            data
                            ));
        end
      end

      "in": begin
        ok = tokens.size() == 4;
        for (int i = 1; i < 4 && ok; i++) ok = parse_hex(tokens[i], field[i-1]);
        if (ok) u_source.push(field[1][0], {field[0][0], field[2]});
      end

      "out": begin
        ok = tokens.size() == 4;
        for (int i = 1; i < 4 && ok; i++) ok = parse_hex(tokens[i], field[i-1]);
        if (ok) begin
          u_sink.expect_beat(field[0][0], '1, {field[0][0], field[1][OutUserWidth-1:0], field[2]},
                             '1);
        end
      end

      "outwait": begin
        ok = tokens.size() == 2 && parse_decimal(tokens[1], count);
        while (ok && received < count) @(posedge clk);
      end

      "outcount": begin
        longint unsigned low;
        ok = tokens.size() == 3 && parse_decimal(tokens[1], low) && parse_decimal(tokens[2], count);
        if (ok) begin
          kvr_tb_pkg::check(received >= low && received <= count, $sformatf(
                            "%s: expected %0d to %0d output beats since reset, got %0d",
                            where,
                            low,
                            count,
                            received
                            ));
        end
      end

      "inwait": begin
        ok = tokens.size() == 1;
        while (ok && u_source.pending() != 0) @(posedge clk);
      end

      "drain": begin
        ok = tokens.size() == 1;
        while (ok && (u_source.pending() != 0 || u_sink.pending() != 0)) @(posedge clk);
      end

      "wait": begin
        ok = tokens.size() == 2 && parse_decimal(tokens[1], count);
        if (ok) repeat (int'(count)) @(posedge clk);
      end

      "reset": begin
        ok = tokens.size() == 2 && parse_decimal(tokens[1], count);
        if (ok) apply_reset(count);
      end

      "irq": begin
        ok = tokens.size() == 2 && pick_group(tokens[1], outcome, choices) && choices.size() == 1;
        if (ok) begin
          kvr_tb_pkg::check(irq == choices[0][0], $sformatf(
                            "%s: expected irq_o %0d, got %0d", where, choices[0][0], irq));
        end
      end

      "irqwait": begin
        ok = tokens.size() == 3 && parse_hex(tokens[1], field[0]) && parse_decimal(tokens[2], count);
        if (ok) begin
          while (count != 0 && irq != field[0][0]) begin
            @(posedge clk);
            count--;
          end
          kvr_tb_pkg::check(irq == field[0][0], $sformatf(
                            "%s: irq_o never became %0d", where, field[0][0]));
        end
      end

      "traffic": begin
        longint unsigned gap;
        longint unsigned stall;
        ok = tokens.size() == 1 || (tokens.size() == 3 && parse_decimal(tokens[1], gap)
                                    && parse_decimal(tokens[2], stall) && gap < 100 && stall < 100);
        if (ok && tokens.size() == 1) begin
          gap   = 64'(run_gap);
          stall = 64'(run_stall);
        end
        if (ok) begin
          u_source.set_gap(int'(gap));
          u_sink.set_stall(int'(stall));
        end
      end

      "sinkhold": begin
        ok = tokens.size() == 2 && parse_decimal(tokens[1], count);
        if (ok) u_sink.hold(int'(count));
      end

      "outif": begin
        ok = tokens.size() == 5;
        for (int i = 2; i < 5 && ok; i++) ok = parse_hex(tokens[i], field[i-2]);
        if (ok && tokens[1].len() != 0) begin
          bit wanted = 1'b0;
          for (int i = 0; i < tokens[1].len(); i++) begin
            ok = ok && tokens[1][i] inside {"0", "1", "2"};
            wanted |= tokens[1][i] == 8'("0" + outcome);
          end
          if (ok && wanted) begin
            u_sink.expect_beat(field[0][0], '1, {field[0][0], field[1][OutUserWidth-1:0],
                                                 field[2]}, '1);
          end
        end
      end

      "anchor": begin
        ok = tokens.size() == 1;
        if (ok) begin
          anchor_cycle = u_checks.now;
          u_checks.arm();
        end
      end

      "learn": begin
        int kind;
        ok = tokens.size() == 3 && parse_decimal(tokens[2], count);
        kind = ok ? u_checks.kind_of(tokens[1]) : -1;
        ok = ok && kind >= 0;
        if (ok) begin
          longint unsigned event_at;
          int unsigned     waited = 0;
          while (!u_checks.event_cycle(kind, int'(count), event_at) && waited < LearnLimit) begin
            @(posedge clk);
            waited++;
          end
          learned_set = waited < LearnLimit;
          learned = longint'(event_at) - longint'(anchor_cycle);
          kvr_tb_pkg::check(learned_set, $sformatf("%s: event %s %0d never came", where,
                                                   tokens[1], count));
          if (learned_set) $display("learn %s %0d at anchor + %0d", tokens[1], count, learned);
        end
      end

      "timed": begin
        ok = (tokens.size() == 8 && tokens[4] == "wr") || (tokens.size() == 9 && tokens[4] == "rd");
        if (ok) begin
          timed_kind = u_checks.kind_of(tokens[1]);
          ok = timed_kind >= 0 && parse_decimal(tokens[2], count) && count != 0
              && parse_signed(tokens[3], timed_offset) && parse_hex(tokens[5], field[0]);
          timed_count = int'(count);
          timed_read  = tokens[4] == "rd";
          if (timed_read) begin
            ok = ok && pick_group(tokens[6], 0, choices) && parse_hex(tokens[7], field[2])
                && parse_hex(tokens[8], field[3]);
            timed_expected = tokens[6];
          end else begin
            ok = ok && parse_hex(tokens[6], field[1]) && parse_hex(tokens[7], field[3]);
            field[2] = '0;
            timed_expected = "0";
          end
          ok = ok && (timed_offset < 0 ? -timed_offset : timed_offset) <= longint'(SweepLimit);
        end
        if (ok && !learned_set) begin
          kvr_tb_pkg::check_fail($sformatf("%s: no learn pass before a timed access", where));
        end else if (ok && !timed_pending) begin
          timed_addr    = field[0][7:0];
          timed_data    = field[1][31:0];
          timed_mask    = field[2][31:0];
          timed_expect  = field[3][1:0];
          timed_target  = longint'(anchor_cycle) + learned + timed_offset
                        + (timed_kind == 0 ? 0 : 1) - lead_response;
          timed_pending = 1'b1;
          timed_done    = 1'b0;
          fork
            issue_timed();
          join_none
        end
      end

      "timedwait": begin
        ok = tokens.size() == 1 && timed_pending;
        if (ok) finish_timed(where);
      end

      "mark": begin
        ok = tokens.size() == 2;
        if (ok) $display("mark %s %0d", tokens[1], kvr_tb_pkg::cycle);
      end

      default: ok = 1'b0;
    endcase

    if (!ok) kvr_tb_pkg::check_fail($sformatf("line %0d: cannot run '%s'", line_number, command));
    command_busy = 1'b0;
    kvr_tb_pkg::progress = 1'b1;
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  initial begin
    string           case_dir;
    string           script_path;
    int              script;
    string           line;
    int              line_number;
    tokens_t         head;
    longint unsigned count;
    int unsigned     power_reset;
    int unsigned     seed;

    seed        = 1;
    line_number = 0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("src_gap=%d", run_gap));
    void'($value$plusargs("sink_stall=%d", run_stall));

    case_dir = "";
    void'($value$plusargs("case=%s", case_dir));
    kvr_tb_pkg::case_name = case_dir;
    $display("case %s seed %0d src_gap %0d sink_stall %0d B %0d G %0d W %0d D %0d Nmax %0d",
             case_dir, seed, run_gap, run_stall, TbCfg.TestPhases, TbCfg.PhasesPerCycle,
             TbCfg.SampleWidth, TbCfg.DistWidth, TbCfg.MaxHalfWindow);

    // Script up to its first command, which may be powerup N, the number of
    // rising edges of the power-up reset
    script_path = {case_dir, "/script.txt"};
    script = (case_dir.len() == 0) ? 0 : $fopen(script_path, "r");
    while (script != 0 && head.size() == 0 && $fgets(line, script) != 0) begin
      head = split_line(line);
      line_number++;
    end

    power_reset = InitialReset;
    if (head.size() == 2 && head[0] == "powerup" && parse_decimal(head[1], count)
        && count != 0) begin
      power_reset = 32'(count);
      head        = {};
    end

    // Power-up reset
    rst_ni = 1'b1;
    #1 rst_ni = 1'b0;
    repeat (power_reset) @(posedge clk);
    rst_ni <= 1'b1;

    if (script == 0) begin
      kvr_tb_pkg::check_fail($sformatf("cannot open %s", script_path));
    end else begin
      if (head.size() != 0) run_command(head, line_number);
      while ($fgets(line, script) != 0) begin
        tokens_t tokens;
        tokens = split_line(line);
        line_number++;
        if (tokens.size() != 0) run_command(tokens, line_number);
      end
      $fclose(script);
      if (timed_pending) kvr_tb_pkg::check_fail("a timed access was never waited for");

      // Implicit drain, then a quiet spell in which any further beat fails
      while (u_source.pending() != 0 || u_sink.pending() != 0) @(posedge clk);
      repeat (QuietCycles) @(posedge clk);
    end

    finish_test();
  end

endmodule
