// -----------------------------------------------------------------------------
// kvr_tb.sv : top-level testbench and case script interpreter
// -----------------------------------------------------------------------------

`ifndef KVR_ZMAX
`define KVR_ZMAX 128
`endif
`ifndef KVR_APP_WIDTH
`define KVR_APP_WIDTH 8
`endif
`ifndef KVR_WEIGHT_WIDTH
`define KVR_WEIGHT_WIDTH 6
`endif

module kvr_tb;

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

  function automatic kvr_pkg::kvr_cfg_t tb_config();
    kvr_pkg::kvr_cfg_t cfg = kvr_pkg::KvrDefaultCfg;
    cfg.ZMax        = `KVR_ZMAX;
    cfg.AppWidth    = `KVR_APP_WIDTH;
    cfg.WeightWidth = `KVR_WEIGHT_WIDTH;
    return cfg;
  endfunction

  localparam kvr_pkg::kvr_cfg_t TbCfg = tb_config();

  localparam int unsigned HalfPeriod = 5;
  localparam int unsigned InitialReset = 4;
  localparam int unsigned MaxFailures = 50;
  localparam int unsigned QuietCycles = 100;
  localparam int unsigned PollLimit = 2000;

  // ===========================================================================
  // Clock, reset and port signals
  // ===========================================================================

  logic        clk;
  logic        rst_ni;

  logic [16:0] s_axil_awaddr;
  logic        s_axil_awvalid;
  logic        s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [ 3:0] s_axil_wstrb;
  logic        s_axil_wvalid;
  logic        s_axil_wready;
  logic [ 1:0] s_axil_bresp;
  logic        s_axil_bvalid;
  logic        s_axil_bready;
  logic [16:0] s_axil_araddr;
  logic        s_axil_arvalid;
  logic        s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [ 1:0] s_axil_rresp;
  logic        s_axil_rvalid;
  logic        s_axil_rready;

  logic [63:0] s_axis_tdata;
  logic        s_axis_tvalid;
  logic        s_axis_tready;
  logic        s_axis_tlast;

  logic [63:0] m_axis_tdata;
  logic [ 7:0] m_axis_tkeep;
  logic        m_axis_tvalid;
  logic        m_axis_tready;
  logic        m_axis_tlast;

  logic        irq;

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  initial forever @(posedge clk) kvr_tb_pkg::cycle++;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  kvr_top #(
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
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tlast  (s_axis_tlast),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tlast  (m_axis_tlast),
      .irq_o         (irq)
  );

  bind kvr_top kvr_tb_checks u_tb_checks (.*);

  // ===========================================================================
  // Bus-functional models
  // ===========================================================================

  kvr_axil_master u_axil (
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

  kvr_axis_source u_source (
      .clk_i   (clk),
      .rst_ni  (rst_ni),
      .tdata_o (s_axis_tdata),
      .tvalid_o(s_axis_tvalid),
      .tready_i(s_axis_tready),
      .tlast_o (s_axis_tlast)
  );

  kvr_axis_sink u_sink (
      .clk_i   (clk),
      .rst_ni  (rst_ni),
      .tdata_i (m_axis_tdata),
      .tkeep_i (m_axis_tkeep),
      .tvalid_i(m_axis_tvalid),
      .tready_o(m_axis_tready),
      .tlast_i (m_axis_tlast)
  );

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  logic traffic_pending;
  logic command_busy;
  logic sink_held;
  logic watchdog_expired;

  initial begin
    traffic_pending = 1'b0;
    command_busy = 1'b0;
    sink_held = 1'b0;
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
      kvr_tb_pkg::check_fail($sformatf("%0d expected output beats never arrived", u_sink.pending()
                             ));
    end
    if (kvr_tb_pkg::jobs_outstanding != 0) begin
      kvr_tb_pkg::check_fail(
          $sformatf("%0d accepted jobs without a status beat", kvr_tb_pkg::jobs_outstanding));
    end
    if (kvr_tb_pkg::checks_passed == 0 && kvr_tb_pkg::checks_failed == 0) begin
      kvr_tb_pkg::check_fail("the case checked nothing");
    end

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

  function automatic int match_index(logic [63:0] value, logic [63:0] mask, values_t choices);
    foreach (choices[i]) if ((value & mask) == choices[i]) return i;
    return -1;
  endfunction

  // Alternative taken by the last write with several responses
  int unsigned write_choice = 0;

  // ===========================================================================
  // Traffic settings and decode spans
  // ===========================================================================

  int unsigned run_gap = 0;
  int unsigned run_stall = 0;

  typedef struct {
    longint unsigned cycle;
    longint unsigned beats;
  } stamp_t;

  stamp_t stamps[string];

  // Cycles from a stamp to the next status beat, which must have arrived
  function automatic bit span_of(string name, output longint unsigned span);
    longint unsigned status;
    span = 0;
    if (!stamps.exists(name)) return 1'b0;
    if (!u_sink.status_cycle(stamps[name].beats, status)) return 1'b0;
    span = status - stamps[name].cycle;
    return 1'b1;
  endfunction

  // Decodes of kvr_sched since the last reset, each from its start to its end
  typedef struct {
    longint unsigned start;
    longint unsigned stop;
    bit              ended;
    longint unsigned inputs;
    longint unsigned accesses;
  } decode_t;

  decode_t         decodes          [$];
  longint unsigned output_stalls;
  longint unsigned input_beats;
  longint unsigned access_start;
  longint unsigned access_stalls;
  bit              access_open;
  int unsigned     accesses_stalled;
  int unsigned     accesses_fed;

  initial begin
    output_stalls    = 0;
    input_beats      = 0;
    access_start     = 0;
    access_stalls    = 0;
    access_open      = 1'b0;
    accesses_stalled = 0;
    accesses_fed     = 0;
    forever begin
      @(posedge clk or negedge rst_ni);
      if (!rst_ni) begin
        decodes.delete();
      end else begin
        // The netlist has no scheduler to watch, so its decodes stay unlisted
`ifndef KVR_GATE_NETLIST
        if (u_dut.u_sched.dec_end && decodes.size() != 0) begin
          decodes[$].stop  = kvr_tb_pkg::cycle;
          decodes[$].ended = 1'b1;
        end
        if (u_dut.u_sched.dec_start) begin
          decodes.push_back('{start: kvr_tb_pkg::cycle, stop: 0, ended: 1'b0,
                              inputs: input_beats, accesses: 0});
        end
`endif
        if (m_axis_tvalid && !m_axis_tready) output_stalls++;
        if (s_axis_tvalid && s_axis_tready) input_beats++;
      end
    end
  end

  // ===========================================================================
  // Reset and interrupt watch
  // ===========================================================================

  bit irq_seen;

  initial begin
    irq_seen = 1'b0;
    forever @(posedge clk) if (irq) irq_seen = 1'b1;
  end

  // Asserted at a falling edge of the clock, so the outputs must clear without
  // a rising edge, and released just after a rising edge.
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
  // Script commands
  // ===========================================================================

  task automatic run_command(tokens_t tokens, int line_number);
    string                  command = tokens[0];
    string                  where = $sformatf("line %0d (%s)", line_number, command);
    logic            [63:0] field                                                    [4];
    longint unsigned        count;
    bit                     ok = 1'b1;
    logic            [31:0] data;
    logic            [ 1:0] resp;
    logic            [63:0] pair                                                     [7];
    logic            [31:0] read_data;
    logic            [ 1:0] read_resp;
    values_t                choices;
    values_t                resps;
    bit                     known;
    bit                     tied;
    int                     index;
    longint unsigned        span;
    longint unsigned        reference;
    longint unsigned        gap;
    longint unsigned        stall;

    // Every command but wait counts as stalled while it takes no step
    command_busy = command != "wait";

    case (command)
      "wr": begin
        ok = (tokens.size() == 4 || tokens.size() == 5) && parse_choices(tokens[3], resps, tied)
            && !tied;
        field[3] = 64'hF;
        for (int i = 1; i < tokens.size() && ok; i++) begin
          if (i != 3) ok = parse_hex(tokens[i], field[i-1]);
        end
        if (ok) begin
          u_axil.write(field[0][16:0], field[1][31:0], field[3][3:0], resp);
          index = match_index(64'(resp), '1, resps);
          if (resps.size() > 1 && index >= 0) write_choice = index;
          kvr_tb_pkg::check(index >= 0, $sformatf(
                            "%s: write %05h data %08h strb %h, expected resp %s, got %0d",
                            where,
                            field[0][16:0],
                            field[1][31:0],
                            field[3][3:0],
                            show(resps, 1),
                            resp
                            ));
        end
      end

      "rd": begin
        ok = tokens.size() == 5 && parse_choices(tokens[2], choices, tied);
        for (int i = 1; i < 5 && ok; i++) if (i != 2) ok = parse_hex(tokens[i], field[i-1]);
        if (ok && tied) begin
          ok = write_choice < choices.size();
          if (ok) choices = '{choices[write_choice]};
        end
        if (ok) begin
          u_axil.read(field[0][16:0], data, resp);
          kvr_tb_pkg::check(resp == field[3][1:0] && match_index(64'(data), 64'(field[2][31:0]), choices
                            ) >= 0, $sformatf(
                            "%s: read %05h, expected data %s mask %08h resp %0d, got data %08h resp %0d",
                            where,
                            field[0][16:0],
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
        for (int i = 1; i < 8 && ok; i++) ok = parse_hex(tokens[i], pair[i-1]);
        if (ok) begin
          u_axil.write_read(pair[0][16:0], pair[1][31:0], 4'hF, pair[3][16:0], resp, read_data,
                            read_resp);
          kvr_tb_pkg::check(resp == pair[2][1:0], $sformatf(
                            "%s: write %05h data %08h with a read, expected resp %0d, got %0d",
                            where,
                            pair[0][16:0],
                            pair[1][31:0],
                            pair[2][1:0],
                            resp
                            ));
          kvr_tb_pkg::check(read_resp == pair[6][1:0] && (read_data & pair[5][31:0]) == pair[4][31:0],
                            $sformatf(
                            "%s: read %05h with a write, expected data %08h mask %08h resp %0d, got data %08h resp %0d",
                            where,
                            pair[3][16:0],
                            pair[4][31:0],
                            pair[5][31:0],
                            pair[6][1:0],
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
            u_axil.read(field[0][16:0], data, resp);
            reads++;
          end while (!(resp == kvr_pkg::RespOkay && (data & field[2][31:0]) == field[1][31:0])
                     && reads < PollLimit);
          kvr_tb_pkg::check(reads < PollLimit || (data & field[2][31:0]) == field[1][31:0],
                            $sformatf(
                            "%s: read %05h never showed data %08h mask %08h, last %08h resp %0d",
                            where,
                            field[0][16:0],
                            field[1][31:0],
                            field[2][31:0],
                            data,
                            resp
                            ));
        end
      end

      "cut": begin
        ok = tokens.size() == 5 && parse_decimal(tokens[4], count);
        for (int i = 2; i < 4 && ok; i++) ok = parse_hex(tokens[i], field[i-2]);
        if (ok) begin
          u_axil.cut(tokens[1], field[0][16:0], field[1][31:0], known);
          ok = known;
          apply_reset(count);
        end
      end

      "in": begin
        ok = tokens.size() == 3;
        for (int i = 1; i < 3 && ok; i++) ok = parse_hex(tokens[i], field[i-1]);
        if (ok) u_source.push(field[0][0], field[1]);
      end

      "out": begin
        ok = tokens.size() == 4 || tokens.size() == 5;
        field[3] = '1;
        for (int i = 1; i < tokens.size() && ok; i++) ok = parse_hex(tokens[i], field[i-1]);
        if (ok) u_sink.expect_beat(field[0][0], field[1][7:0], field[2], field[3]);
      end

      "wait": begin
        ok = tokens.size() == 2 && parse_decimal(tokens[1], count);
        if (ok) repeat (int'(count)) @(posedge clk);
      end

      "drain": begin
        ok = tokens.size() == 1;
        while (ok && (u_source.pending() != 0 || u_sink.pending() != 0)) @(posedge clk);
      end

      "outdrain": begin
        ok = tokens.size() == 1;
        while (ok && u_sink.pending() != 0) @(posedge clk);
      end

      "inleft": begin
        longint unsigned low;
        longint unsigned left;
        ok = (tokens.size() == 2 || tokens.size() == 3) && parse_decimal(tokens[1], low);
        count = low;
        if (ok && tokens.size() == 3) ok = parse_decimal(tokens[2], count);
        left = longint'(u_source.pending());
        if (ok) begin
          kvr_tb_pkg::check(left >= low && left <= count, $sformatf(
                            "%s: expected %0d to %0d input beats not yet accepted, got %0d",
                            where,
                            low,
                            count,
                            left
                            ));
        end
      end

      "irq": begin
        ok = tokens.size() == 2 && parse_hex(tokens[1], field[0]);
        if (ok) begin
          kvr_tb_pkg::check(irq == field[0][0], $sformatf(
                            "%s: expected irq_o %0d, got %0d", where, field[0][0], irq));
        end
      end

      "reset": begin
        ok = tokens.size() == 2 && parse_decimal(tokens[1], count);
        if (ok) apply_reset(count);
      end

      "irqwatch": begin
        ok = tokens.size() == 1;
        if (ok) irq_seen = 1'b0;
      end

      "irqseen": begin
        ok = tokens.size() == 2 && parse_hex(tokens[1], field[0]);
        if (ok) begin
          kvr_tb_pkg::check(irq_seen == field[0][0], $sformatf(
                            "%s: expected irq_o %s since irqwatch", where,
                            field[0][0] ? "high in some cycle" : "low throughout"));
        end
      end

      "mark": begin
        ok = tokens.size() == 2;
        if (ok) $display("mark %s %0d", tokens[1], kvr_tb_pkg::cycle);
      end

      "sinkhold": begin
        ok = tokens.size() == 2 && parse_decimal(tokens[1], count);
        if (ok) u_sink.hold(int'(count));
      end

      "sinkstop": begin
        ok = tokens.size() == 2 && parse_decimal(tokens[1], count) && count != 0;
        if (ok) u_sink.stop_after(int'(count));
      end

      "traffic": begin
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

      "stamp": begin
        ok = tokens.size() == 2;
        if (ok) stamps[tokens[1]] = '{cycle: kvr_tb_pkg::cycle, beats: u_sink.frames_received};
      end

      "within": begin
        ok = tokens.size() == 4 && stamps.exists(tokens[1]) && stamps.exists(tokens[2])
            && parse_decimal(tokens[3], count);
        if (ok) begin
          known = span_of(tokens[1], span) && span_of(tokens[2], reference);
          if (known) begin
            $display("span %s %0d %s %0d slack %0d", tokens[1], span, tokens[2], reference, count);
            kvr_tb_pkg::check(span <= reference + count, $sformatf(
                              "%s: span %s %0d cycles against %s %0d cycles, at most %0d more allowed",
                              where,
                              tokens[1],
                              span,
                              tokens[2],
                              reference,
                              count
                              ));
          end else begin
            kvr_tb_pkg::check_fail(
                $sformatf("%s: no status beat after stamp %s or %s", where, tokens[1], tokens[2]));
          end
        end
      end

      "decwait": begin
        longint unsigned number;
        longint unsigned percent;
        longint unsigned reference_number;
        longint unsigned target;
        ok = tokens.size() == 4 && parse_decimal(tokens[1], number)
            && parse_decimal(tokens[2], percent) && parse_decimal(tokens[3], reference_number)
            && reference_number < number && percent <= 100;
        if (ok) begin
          while (longint'(decodes.size()) <= number) @(posedge clk);
          ok = decodes[reference_number].ended;
        end
        if (ok) begin
          target = decodes[number].start
              + (decodes[reference_number].stop - decodes[reference_number].start) * percent / 100;
          while (kvr_tb_pkg::cycle < target && !decodes[number].ended) @(posedge clk);
          kvr_tb_pkg::check(!decodes[number].ended, $sformatf(
                            "%s: decode %0d ended at cycle %0d, before %0d%% of decode %0d",
                            where,
                            number,
                            decodes[number].stop,
                            percent,
                            reference_number
                            ));
          access_start  = kvr_tb_pkg::cycle;
          access_stalls = output_stalls;
          access_open   = 1'b1;
        end
      end

      "decaccess": begin
        longint unsigned number;
        longint unsigned stalled;
        longint unsigned fed;
        ok = tokens.size() == 3 && parse_decimal(tokens[1], number) && parse_decimal(tokens[2], count)
            && access_open && number < longint'(decodes.size());
        if (ok) begin
          stalled = output_stalls - access_stalls;
          fed = input_beats - decodes[number].inputs;
          $display("access decode %0d cycles %0d to %0d count %0d output stalls %0d input beats %0d",
                   number, access_start, kvr_tb_pkg::cycle, count, stalled, fed);
          kvr_tb_pkg::check(access_start >= decodes[number].start && !decodes[number].ended,
                            $sformatf(
                            "%s: accesses from cycle %0d to %0d not inside decode %0d (%0d to %0d)",
                            where,
                            access_start,
                            kvr_tb_pkg::cycle,
                            number,
                            decodes[number].start,
                            decodes[number].stop
                            ));
          decodes[number].accesses += count;
          if (stalled != 0) accesses_stalled++;
          if (fed != 0) accesses_fed++;
          access_open = 1'b0;
        end
      end

      "decwithin": begin
        longint unsigned number;
        longint unsigned reference_number;
        ok = tokens.size() == 3 && parse_decimal(tokens[1], number)
            && parse_decimal(tokens[2], reference_number);
        if (ok) begin
          while (longint'(decodes.size()) <= number || !decodes[number].ended) @(posedge clk);
          ok = reference_number < longint'(decodes.size()) && decodes[reference_number].ended
              && decodes[reference_number].accesses == 0;
        end
        if (ok) begin
          span = decodes[number].stop - decodes[number].start;
          reference = decodes[reference_number].stop - decodes[reference_number].start;
          count = decodes[number].accesses;
          $display("decode %0d span %0d decode %0d span %0d accesses %0d", number, span,
                   reference_number, reference, count);
          kvr_tb_pkg::check(span <= reference + count, $sformatf(
                            "%s: decode %0d took %0d cycles with %0d edge table accesses, decode %0d took %0d without",
                            where,
                            number,
                            span,
                            count,
                            reference_number,
                            reference
                            ));
        end
      end

      "dectraffic": begin
        ok = tokens.size() == 1;
        if (ok) begin
          kvr_tb_pkg::check(accesses_stalled != 0 && accesses_fed != 0, $sformatf(
                            "%s: %0d accesses met an output stall and %0d had input beats in their decode, both must be nonzero",
                            where,
                            accesses_stalled,
                            accesses_fed
                            ));
          // The next dectraffic covers only the windows after this one
          accesses_stalled = 0;
          accesses_fed     = 0;
        end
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
    int unsigned     src_gap;
    int unsigned     sink_stall;

    seed        = 1;
    src_gap     = 0;
    sink_stall  = 0;
    line_number = 0;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("src_gap=%d", src_gap));
    void'($value$plusargs("sink_stall=%d", sink_stall));
    run_gap   = src_gap;
    run_stall = sink_stall;

    case_dir = "";
    void'($value$plusargs("case=%s", case_dir));
    kvr_tb_pkg::case_name = case_dir;
    $display("case %s seed %0d src_gap %0d sink_stall %0d zmax %0d app %0d weight %0d", case_dir,
             seed, src_gap, sink_stall, TbCfg.ZMax, TbCfg.AppWidth, TbCfg.WeightWidth);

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

      // Implicit drain, then a quiet spell in which any further beat fails
      while (u_source.pending() != 0 || u_sink.pending() != 0) @(posedge clk);
      repeat (QuietCycles) @(posedge clk);
    end

    finish_test();
  end

endmodule
