// -----------------------------------------------------------------------------
// kvr_bps_tb_checks.sv : port protocol checks of kvr_bps_top
// -----------------------------------------------------------------------------

module kvr_bps_tb_checks #(
    parameter int unsigned SlotCycles    = 4,
    parameter int unsigned EventDepth    = 8,
    parameter int unsigned MaxHalfWindow = kvr_bps_pkg::KvrBpsDefaultCfg.MaxHalfWindow
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [  7:2] s_axil_awaddr,
    input logic         s_axil_awvalid,
    input logic         s_axil_awready,
    input logic [ 31:0] s_axil_wdata,
    input logic         s_axil_wvalid,
    input logic         s_axil_wready,
    input logic         s_axil_bvalid,
    input logic [  1:0] s_axil_bresp,
    input logic [  7:2] s_axil_araddr,
    input logic         s_axil_arvalid,
    input logic         s_axil_arready,
    input logic         s_axil_rvalid,
    input logic [ 31:0] s_axil_rdata,
    input logic [  1:0] s_axil_rresp,
    input logic         s_axil_bready,
    input logic         s_axil_rready,
    input logic         s_axis_tvalid,
    input logic         s_axis_tready,
    input logic         s_axis_tuser,
    input logic         s_axis_tlast,
    input logic [ 63:0] m_axis_tdata,
    input logic [ 39:0] m_axis_tuser,
    input logic         m_axis_tvalid,
    input logic         m_axis_tready,
    input logic         m_axis_tlast,
    input logic         irq_o,

    // Strobes of the kvr_bps_csr instance, for the same-cycle orders
    /* verilator lint_off UNUSEDSIGNAL */
    input kvr_bps_pkg::kvr_bps_in_stat_t csr_in_stat_i,
    input kvr_bps_pkg::kvr_bps_check_t   csr_check_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Masks that the testbench XORs onto s_axis_tvalid, tuser and tlast
    output logic probe_valid_o,
    output logic probe_user_o,
    output logic probe_last_o
);

  // ===========================================================================
  // Edges since reset release
  // ===========================================================================

  // Edge 1 is the first rising edge of clk_i that samples rst_ni high
  int unsigned edges;
  bit aw_from_release;
  bit w_from_release;
  bit ar_from_release;
  bit in_from_release;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edges <= 0;
    end else if (edges < 3) begin
      edges <= edges + 1;
    end
  end

  // Valids high in the cycle before edge 1 count as presented from release
  always @(posedge clk_i) begin
    if (rst_ni && edges == 0) begin
      aw_from_release <= s_axil_awvalid;
      w_from_release  <= s_axil_wvalid;
      ar_from_release <= s_axil_arvalid;
      in_from_release <= s_axis_tvalid;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && edges == 0) begin
      kvr_tb_pkg::check(!(s_axil_awready || s_axil_wready || s_axil_arready || s_axis_tready),
                        "a ready is high at edge 1 after reset");
    end
    if (rst_ni && edges == 1) begin
      if (aw_from_release) begin
        kvr_tb_pkg::check(s_axil_awready, "awready low at edge 2 with awvalid from release");
      end
      if (w_from_release) begin
        kvr_tb_pkg::check(s_axil_wready, "wready low at edge 2 with wvalid from release");
      end
      if (ar_from_release && !aw_from_release) begin
        kvr_tb_pkg::check(s_axil_arready, "arready low at edge 2 with arvalid from release");
      end
      if (in_from_release) begin
        kvr_tb_pkg::check(s_axis_tready, "s_axis_tready low at edge 2 with a beat from release");
      end
    end
  end

  // ===========================================================================
  // Outputs in reset
  // ===========================================================================

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      kvr_tb_pkg::check(!(s_axis_tready || m_axis_tvalid || m_axis_tlast || irq_o
                          || s_axil_awready || s_axil_wready || s_axil_arready
                          || s_axil_bvalid || s_axil_rvalid),
                        "ready, valid, m_axis_tlast or irq_o high in reset");
    end
  end

  // ===========================================================================
  // Input rate
  // ===========================================================================

  longint unsigned last_accept;
  bit              accepted_once;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_once <= 1'b0;
    end else if (s_axis_tvalid && s_axis_tready) begin
      if (accepted_once) begin
        kvr_tb_pkg::check(kvr_tb_pkg::cycle - last_accept >= 64'(SlotCycles), $sformatf(
                          "input beats accepted %0d cycles apart, fewer than C = %0d",
                          kvr_tb_pkg::cycle - last_accept,
                          SlotCycles
                          ));
      end
      accepted_once <= 1'b1;
      last_accept   <= kvr_tb_pkg::cycle;
    end
  end

  // ===========================================================================
  // Output stream and AXI4-Lite responses hold until accepted
  // ===========================================================================

  logic         out_waiting;
  logic [104:0] out_held;
  logic         b_waiting;
  logic [  1:0] b_held;
  logic         r_waiting;
  logic [ 33:0] r_held;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_waiting <= 1'b0;
      b_waiting   <= 1'b0;
      r_waiting   <= 1'b0;
    end else begin
      if (out_waiting) begin
        kvr_tb_pkg::check(m_axis_tvalid && {m_axis_tlast, m_axis_tuser, m_axis_tdata} == out_held,
                          "output beat dropped or changed before it was accepted");
      end
      if (b_waiting) begin
        kvr_tb_pkg::check(s_axil_bvalid && s_axil_bresp == b_held,
                          "write response dropped or changed before it was accepted");
      end
      if (r_waiting) begin
        kvr_tb_pkg::check(s_axil_rvalid && {s_axil_rresp, s_axil_rdata} == r_held,
                          "read response dropped or changed before it was accepted");
      end
      out_waiting <= m_axis_tvalid && !m_axis_tready;
      out_held    <= {m_axis_tlast, m_axis_tuser, m_axis_tdata};
      b_waiting   <= s_axil_bvalid && !s_axil_bready;
      b_held      <= s_axil_bresp;
      r_waiting   <= s_axil_rvalid && !s_axil_rready;
      r_held      <= {s_axil_rresp, s_axil_rdata};
    end
  end

  // ===========================================================================
  // Cycle count and event records
  // ===========================================================================

  // A cycle is numbered by the count of rising edges before it, so signals
  // sampled at one edge all carry the number of the cycle that edge ends.
  localparam int unsigned MaxRecords = 64;

  // The kinds in, held and start are taken at the ports, and the others are
  // strobes of u_csr. Held and start are the cycles in which the counters
  // count, one after the event at the ports. A held beat starts its burst N
  // slots after its transfer.
  typedef enum logic [2:0] {
    KindIn,
    KindSymbol,
    KindBurst,
    KindFraming,
    KindSlip,
    KindPilot,
    KindHeld,
    KindStart
  } kind_t;

  localparam int unsigned KindCount = 8;

  localparam string KindNames[KindCount] = '{
      "in", "symbol", "burst", "framing", "slip", "pilot", "held", "start"
  };

  longint unsigned now;
  longint unsigned records[KindCount][MaxRecords];
  int unsigned     record_count[KindCount];
  longint unsigned aw_cycle;
  longint unsigned w_cycle;
  longint unsigned ar_cycle;
  longint unsigned b_rise_cycle;
  longint unsigned r_rise_cycle;
  logic            b_valid_q;
  logic            r_valid_q;

  initial now = 0;

  always @(posedge clk_i) now <= now + 1;

  function automatic void arm();
    for (int i = 0; i < KindCount; i++) record_count[i] = 0;
  endfunction

  function automatic int kind_of(string name);
    for (int i = 0; i < KindCount; i++) if (KindNames[i] == name) return i;
    return -1;
  endfunction

  // Cycle of the count-th event of a kind since the last arm, from 1
  function automatic bit event_cycle(int kind, int unsigned count, output longint unsigned cycle);
    cycle = 0;
    if (kind < 0 || count == 0 || count > record_count[kind]) return 1'b0;
    cycle = records[kind][count-1];
    return 1'b1;
  endfunction

  function automatic void record(kind_t kind, bit condition);
    if (condition && record_count[kind] < MaxRecords) begin
      records[kind][record_count[kind]] = now;
      record_count[kind]++;
    end
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni) begin
      record(KindIn, s_axis_tvalid && s_axis_tready);
      record(KindSymbol, csr_in_stat_i.symbol);
      record(KindBurst, csr_in_stat_i.burst);
      record(KindFraming, csr_in_stat_i.framing);
      record(KindSlip, csr_check_i.slip_x || csr_check_i.slip_y);
      record(KindPilot, csr_check_i.pilot);
      if (s_axil_awvalid && s_axil_awready) aw_cycle <= now;
      if (s_axil_wvalid && s_axil_wready) w_cycle <= now;
      if (s_axil_arvalid && s_axil_arready) ar_cycle <= now;
      if (s_axil_bvalid && !b_valid_q) b_rise_cycle <= now;
      if (s_axil_rvalid && !r_valid_q) r_rise_cycle <= now;
    end
    b_valid_q <= rst_ni && s_axil_bvalid;
    r_valid_q <= rst_ni && s_axil_rvalid;
  end

  // A write with an OKAY response acts at the edge that raises the response
  logic write_okay_acts;

  assign write_okay_acts = s_axil_bvalid && !b_valid_q && s_axil_bresp == 2'b00;

  // ===========================================================================
  // Cover points
  // ===========================================================================

  typedef enum logic [5:0] {
    CoverInBackToBack,
    CoverInStalled,
    CoverInBothMarks,
    CoverOutStalled,
    CoverOutBackToBack,
    CoverOutStart,
    CoverOutPilot,
    CoverOutSlipX,
    CoverOutSlipY,
    CoverOutSlipBoth,
    CoverOutJumpX,
    CoverOutJumpY,
    CoverOutLast,
    CoverReadError,
    CoverWriteError,
    CoverWriteWithRead,
    CoverIrqRise,
    CoverResetOutValid,
    CoverInFromRelease,
    CoverAwFromRelease,
    CoverArFromRelease,
    CoverInRestart,
    CoverInRestartTwice,
    CoverReadyProbeOpen,
    CoverSameEventRead,
    CoverSameFullRead,
    CoverSameStatusClear,
    CoverSameCountClear,
    CoverSameWriteStart,
    CoverNextWriteStart,
    CoverSameWriteHeld,
    CoverWriteDuringHold,
    CoverRestartNoCredit,
    CoverHeldNextExact,
    CoverSameHeldRead,
    CoverSameStartRead,
    CoverSameClearPilot,
    CoverSameClearSlipX,
    CoverSameClearSlipY,
    CoverSameClearFraming,
    CoverSameClearDropped,
    CoverSameOverflowClear,
    CoverSameEnableSet,
    CoverCount
  } cover_t;

  localparam string CoverNames[CoverCount] = '{
      "in_back_to_back",
      "in_stalled",
      "in_both_marks",
      "out_stalled",
      "out_back_to_back",
      "out_start",
      "out_pilot",
      "out_slip_x",
      "out_slip_y",
      "out_slip_both",
      "out_jump_x",
      "out_jump_y",
      "out_last",
      "read_error",
      "write_error",
      "write_with_read",
      "irq_rise",
      "reset_out_valid",
      "in_from_release",
      "aw_from_release",
      "ar_from_release",
      "in_restart",
      "in_restart_twice",
      "ready_probe_open",
      "same_event_read",
      "same_full_read",
      "same_status_clear",
      "same_count_clear",
      "same_write_start",
      "next_write_start",
      "same_write_held",
      "write_during_hold",
      "restart_no_credit",
      "held_next_exact",
      "same_held_read",
      "same_start_read",
      "same_clear_pilot",
      "same_clear_slip_x",
      "same_clear_slip_y",
      "same_clear_framing",
      "same_clear_dropped",
      "same_overflow_clear",
      "same_enable_set"
  };

  longint unsigned cover_hits[CoverCount];
  logic            out_taken_q;
  logic            irq_q;
  logic            out_valid_q;

  function automatic void hit(cover_t point, bit condition);
    if (condition) cover_hits[point]++;
  endfunction

  always @(posedge clk_i) begin
    if (rst_ni) begin
      hit(CoverInBackToBack, s_axis_tvalid && s_axis_tready && accepted_once
          && kvr_tb_pkg::cycle - last_accept == 64'(SlotCycles));
      hit(CoverInStalled, s_axis_tvalid && !s_axis_tready && edges > 1);
      hit(CoverInBothMarks, s_axis_tvalid && s_axis_tready && s_axis_tuser && s_axis_tlast);
      hit(CoverOutStalled, m_axis_tvalid && !m_axis_tready);
      hit(CoverOutBackToBack, m_axis_tvalid && m_axis_tready && out_taken_q);
      if (m_axis_tvalid && m_axis_tready) begin
        hit(CoverOutStart, m_axis_tuser[0]);
        hit(CoverOutPilot, m_axis_tuser[1]);
        hit(CoverOutJumpX, m_axis_tuser[2]);
        hit(CoverOutJumpY, m_axis_tuser[3]);
        hit(CoverOutSlipX, m_axis_tuser[4]);
        hit(CoverOutSlipY, m_axis_tuser[5]);
        hit(CoverOutSlipBoth, m_axis_tuser[4] && m_axis_tuser[5]);
        hit(CoverOutLast, m_axis_tlast);
      end
      hit(CoverReadError, s_axil_rvalid && s_axil_rready && s_axil_rresp == 2'b10);
      hit(CoverWriteError, s_axil_bvalid && s_axil_bready && s_axil_bresp == 2'b10);
      hit(CoverWriteWithRead, s_axil_awvalid && s_axil_awready && s_axil_arvalid);
      hit(CoverIrqRise, irq_o && !irq_q);
      hit(CoverInFromRelease, edges == 1 && in_from_release && s_axis_tready);
      hit(CoverAwFromRelease, edges == 1 && aw_from_release && s_axil_awready);
      hit(CoverArFromRelease, edges == 1 && ar_from_release && s_axil_arready);
    end
    out_taken_q <= rst_ni && m_axis_tvalid && m_axis_tready;
    irq_q       <= irq_o;
    out_valid_q <= rst_ni && m_axis_tvalid;
  end

  always @(negedge rst_ni) hit(CoverResetOutValid, out_valid_q);

  // ===========================================================================
  // Same-cycle orders
  // ===========================================================================

  // Burst state and event FIFO fill as the ports and the CSR strobes show
  // them, only to name the cycles in which two requests meet. An access acts
  // at the edge that raises its response and a strobe at the edge after it.
  localparam logic [7:0] AddrStatus = 8'h18;
  localparam logic [7:0] AddrEvent  = 8'h20;
  localparam logic [7:0] AddrCtrl   = 8'h28;
  localparam logic [7:0] AddrBursts = 8'h40;
  localparam logic [7:0] AddrSymbol = 8'h44;
  localparam logic [7:0] AddrFrame  = 8'h54;

  // Bit 0 is STATUS.SLIP and CTRL.CNT_CLEAR alike
  localparam int unsigned StatusOverflowBit = 1;
  localparam int unsigned StatusFramingBit  = 2;

  bit              in_open;
  bit              in_start_q;
  int unsigned     event_fill;
  longint unsigned first_beat_cycle;
  bit              first_beat_seen;
  logic      [7:2] write_addr_q;
  logic            write_framing_q;
  logic            write_overflow_q;
  logic            write_slip_q;
  logic      [7:2] read_addr_q;
  logic            framing_q;
  logic            symbol_q;
  logic            burst_q;
  logic            slip_q;
  logic            slip_x_q;
  logic            slip_y_q;
  logic            pilot_q;
  int unsigned     arriving_q;

  function automatic bit is_runtime(logic [7:2] word);
    return word inside {6'h02, 6'h03, 6'h04, 6'h05};
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_open         <= 1'b0;
      in_start_q      <= 1'b0;
      event_fill      <= 0;
      first_beat_seen <= 1'b0;
      framing_q       <= 1'b0;
      symbol_q        <= 1'b0;
      burst_q         <= 1'b0;
      slip_q          <= 1'b0;
      slip_x_q        <= 1'b0;
      slip_y_q        <= 1'b0;
      pilot_q         <= 1'b0;
      arriving_q      <= 0;
    end else begin
      logic        write_acts;
      logic        read_acts;
      logic        clear_acts;
      int unsigned stored;
      write_acts = s_axil_bvalid && !b_valid_q;
      clear_acts = write_acts && write_addr_q == AddrCtrl[7:2] && write_slip_q;
      read_acts  = s_axil_rvalid && !r_valid_q && read_addr_q == AddrEvent[7:2];

      if (s_axis_tvalid && s_axis_tready) begin
        hit(CoverInRestart, s_axis_tuser && in_open);
        hit(CoverInRestartTwice, s_axis_tuser && in_open && in_start_q);
        if (s_axis_tuser || !in_open) begin
          first_beat_cycle <= now;
          first_beat_seen  <= 1'b1;
        end
        in_open    <= !s_axis_tlast;
        in_start_q <= s_axis_tuser;
      end

      // A read that meets a new event in a full FIFO makes no room for it
      stored = (event_fill + arriving_q > EventDepth) ? EventDepth - event_fill : arriving_q;
      hit(CoverSameEventRead, read_acts && slip_q);
      hit(CoverSameFullRead, read_acts && slip_q && event_fill == EventDepth);
      // A read of an empty FIFO may take the event of its own cycle, so the
      // VALID bit that it returns decides whether it removed one.
      event_fill <= event_fill + stored - ((read_acts && s_axil_rdata[31]) ? 1 : 0);

      hit(CoverSameStatusClear, write_acts && write_addr_q == AddrStatus[7:2]
          && ((write_framing_q && framing_q) || (write_slip_q && slip_q)));
      hit(CoverSameOverflowClear, write_acts && write_addr_q == AddrStatus[7:2]
          && write_overflow_q && stored < arriving_q);
      hit(CoverSameCountClear, clear_acts && (symbol_q || burst_q));
      hit(CoverSameClearPilot, clear_acts && pilot_q);
      hit(CoverSameClearSlipX, clear_acts && slip_x_q);
      hit(CoverSameClearSlipY, clear_acts && slip_y_q);
      hit(CoverSameClearFraming, clear_acts && framing_q);
      hit(CoverSameClearDropped, clear_acts && stored < arriving_q);

      // A run-time write against the transfer of a first beat
      if (write_acts && is_runtime(write_addr_q)) begin
        hit(CoverSameWriteStart, s_axis_tvalid && s_axis_tready && (s_axis_tuser || !in_open));
        hit(CoverNextWriteStart, first_beat_seen && now == first_beat_cycle + 1);
      end

      if (s_axil_awvalid && s_axil_awready) write_addr_q <= s_axil_awaddr;
      if (s_axil_wvalid && s_axil_wready) begin
        write_framing_q  <= s_axil_wdata[StatusFramingBit];
        write_overflow_q <= s_axil_wdata[StatusOverflowBit];
        write_slip_q     <= s_axil_wdata[0];
      end
      if (s_axil_arvalid && s_axil_arready) read_addr_q <= s_axil_araddr;
      framing_q  <= csr_in_stat_i.framing;
      symbol_q   <= csr_in_stat_i.symbol;
      burst_q    <= csr_in_stat_i.burst;
      slip_q     <= csr_check_i.slip_x || csr_check_i.slip_y;
      slip_x_q   <= csr_check_i.slip_x;
      slip_y_q   <= csr_check_i.slip_y;
      pilot_q    <= csr_check_i.pilot;
      arriving_q <= int'(csr_check_i.slip_x) + int'(csr_check_i.slip_y);
    end
  end

  // ===========================================================================
  // Flush slots before the next beat
  // ===========================================================================

  // N is followed from the HALF_WINDOW writes seen at the port. A write whose
  // response rises in the cycle of a first beat applies to that burst.
  localparam logic [7:2]  AddrHalfWindow = 6'h02;
  localparam int unsigned ResetHalf      = MaxHalfWindow < 15 ? MaxHalfWindow : 15;
  localparam int unsigned PipeSlots      = 1 + (16 + SlotCycles - 1) / SlotCycles;
  localparam int unsigned OutDepth       = MaxHalfWindow + PipeSlots + 4;

  logic     [ 5:0] write_data_q;
  int unsigned     half_live;
  int unsigned     half_burst;
  bit              gap_due;
  bit              gap_held;
  bit              gap_last;
  longint unsigned gap_from;
  int unsigned     gap_cycles;
  bit              hold_open;
  longint unsigned hold_transfer;
  longint unsigned hold_start;
  longint unsigned symbols_in;
  longint unsigned symbols_out;
  logic      [1:0] held_q;
  logic            start_q;
  logic      [1:0] held_start_q;

  function automatic int unsigned limit_half(logic [5:0] data);
    int unsigned value = int'(data);
    if (value < 1) return 1;
    if (value > MaxHalfWindow) return MaxHalfWindow;
    return value;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_live   <= ResetHalf;
      half_burst  <= ResetHalf;
      gap_due     <= 1'b0;
      hold_open   <= 1'b0;
      symbols_in  <= 0;
      symbols_out <= 0;
      held_q       <= '0;
      start_q      <= 1'b0;
      held_start_q <= '0;
    end else begin
      logic            accept;
      logic            held;
      logic            first;
      logic            held_start;
      logic            read_rises;
      int unsigned     half_now;
      int unsigned     half_end;
      longint unsigned taken;
      accept     = s_axis_tvalid && s_axis_tready;
      held       = accept && s_axis_tuser && in_open;
      first      = accept && (s_axis_tuser || !in_open);
      held_start = hold_open && now == hold_start;
      read_rises = s_axil_rvalid && !r_valid_q;
      half_now   = (write_okay_acts && write_addr_q == AddrHalfWindow)
                 ? limit_half(write_data_q) : half_live;

      // Run-time writes against a held start beat
      if (write_okay_acts && is_runtime(write_addr_q)) begin
        hit(CoverSameWriteHeld, held);
        hit(CoverWriteDuringHold, hold_open && now > hold_transfer && now <= hold_start);
      end

      // Counts of the input counters, in the cycle after the transfer or the
      // start at the ports. A read meets one when it acts at the edge that
      // ends the cycle of the count.
      record(KindHeld, held_q[0]);
      record(KindStart, start_q);
      hit(CoverSameHeldRead, read_rises && held_q[1]
          && read_addr_q inside {AddrSymbol[7:2], AddrFrame[7:2]});
      hit(CoverSameStartRead, read_rises && held_start_q[1] && read_addr_q == AddrBursts[7:2]);
      held_q       <= {held_q[0], held};
      start_q      <= (first && !held) || held_start;
      held_start_q <= {held_start_q[0], held_start};

      // Credits as the ports show them. A held beat takes its own at its start.
      taken = symbols_in - symbols_out - ((hold_open && now < hold_start) ? 1 : 0);
      hit(CoverRestartNoCredit, s_axis_tvalid && !s_axis_tready && s_axis_tuser && in_open
          && taken >= 64'(OutDepth));

      // Flush rules
      if (accept && gap_due) begin
        string closed_by;
        if (gap_held) closed_by = "a held start beat";
        else closed_by = "a beat";
        if (gap_last) closed_by = {closed_by, " with tlast"};
        kvr_tb_pkg::check(now - gap_from >= 64'(gap_cycles), $sformatf(
                          "input beat accepted %0d cycles after %s, expected at least %0d",
                          now - gap_from,
                          closed_by,
                          gap_cycles
                          ));
        hit(CoverHeldNextExact, gap_held && now - gap_from == 64'(gap_cycles));
      end

      half_end = first ? half_now : half_burst;
      if (hold_open && now >= hold_start) hold_open <= 1'b0;
      if (held) begin
        hold_open     <= 1'b1;
        hold_transfer <= now;
        hold_start    <= now + 64'(half_burst * SlotCycles);
        gap_cycles    <= (half_burst + 1 + (s_axis_tlast ? half_now : 0)) * SlotCycles;
      end else if (accept) begin
        gap_cycles <= (1 + half_end) * SlotCycles;
      end
      if (accept) begin
        gap_due    <= held || s_axis_tlast;
        gap_held   <= held;
        gap_last   <= s_axis_tlast;
        gap_from   <= now;
        half_burst <= first ? half_now : half_burst;
        symbols_in <= symbols_in + 1;
      end
      if (m_axis_tvalid && m_axis_tready) symbols_out <= symbols_out + 1;
      if (s_axil_wvalid && s_axil_wready) write_data_q <= s_axil_wdata[5:0];
      half_live <= half_now;
    end
  end

  // ===========================================================================
  // Interrupt level
  // ===========================================================================

  // STATUS and IRQ_ENABLE as the port writes and the CSR strobes change them.
  // They change at the edge at which a write or a strobe acts, and irq_o must
  // show the new level in the cycle after that edge. A set wins over a W1C.
  // The netlist build ties the strobes to 0, so it skips this check.
`ifndef KVR_GATE_NETLIST
  localparam logic [7:0] AddrEnable = 8'h1C;

  logic      [2:0] status_model;
  logic      [2:0] enable_model;
  bit              irq_failed;
  longint unsigned irq_high_cycles;

  initial irq_high_cycles = 0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_model <= '0;
      enable_model <= '0;
    end else begin
      logic [2:0] sets;
      logic [2:0] status_now;
      logic [2:0] enable_now;
      logic       irq_due;
      sets       = {framing_q, event_fill + arriving_q > EventDepth, slip_q};

      status_now = status_model;
      enable_now = enable_model;
      if (write_okay_acts && write_addr_q == AddrStatus[7:2]) status_now &= ~write_data_q[2:0];
      if (write_okay_acts && write_addr_q == AddrEnable[7:2]) enable_now = write_data_q[2:0];
      status_now |= sets;
      irq_due = (status_now & enable_now) != 0;

      hit(CoverSameEnableSet, write_okay_acts && write_addr_q == AddrEnable[7:2]
          && (sets & ~status_model) != 0);
      if (irq_o !== irq_due && !irq_failed) begin
        kvr_tb_pkg::check_fail($sformatf(
                               "irq_o is %0b in cycle %0d, expected %0b from STATUS %03b and IRQ_ENABLE %03b",
                               irq_o,
                               now,
                               irq_due,
                               status_now,
                               enable_now
                               ));
        irq_failed <= 1'b1;
      end
      if (irq_o) irq_high_cycles <= irq_high_cycles + 1;

      status_model <= status_now;
      enable_model <= enable_now;
    end
  end
`endif

  // ===========================================================================
  // Input ready against tvalid and tuser
  // ===========================================================================

  // Every cycle s_axis_tvalid, s_axis_tuser and s_axis_tlast are flipped and
  // restored before the falling edge, and s_axis_tready must not follow. The
  // flips are gone before the next rising edge, so the design never samples
  // them.
  longint unsigned ready_probes;
  longint unsigned ready_changes;

  initial begin
    probe_valid_o = 1'b0;
    probe_user_o  = 1'b0;
    probe_last_o  = 1'b0;
    ready_probes  = 0;
    ready_changes = 0;
  end

  task automatic probe_ready();
    logic  ready_start;
    string changed;
    changed = "";
    #1;
    if (!rst_ni) return;
    ready_start   = s_axis_tready;
    probe_valid_o = 1'b1;
    #0.5;
    if (s_axis_tready !== ready_start) changed = "tvalid";
    probe_user_o = 1'b1;
    #0.5;
    if (s_axis_tready !== ready_start && changed == "") changed = "tvalid and tuser";
    probe_last_o = 1'b1;
    #0.5;
    if (s_axis_tready !== ready_start && changed == "") changed = "tvalid, tuser and tlast";
    probe_valid_o = 1'b0;
    #0.5;
    if (s_axis_tready !== ready_start && changed == "") changed = "tuser and tlast";
    probe_user_o = 1'b0;
    #0.5;
    if (s_axis_tready !== ready_start && changed == "") changed = "tlast";
    probe_last_o = 1'b0;

    // Reset can be asserted at a falling edge and drops the ready on its own
    if (!rst_ni) return;
    ready_probes++;
    if (in_open && ready_start) hit(CoverReadyProbeOpen, 1'b1);
    if (changed != "") begin
      string burst;
      if (in_open) burst = "open";
      else burst = "closed";
      ready_changes++;
      if (ready_changes == 1) begin
        kvr_tb_pkg::check_fail($sformatf(
                               "s_axis_tready moved from %0b between edges when %s was flipped, burst %s",
                               ready_start,
                               changed,
                               burst
                               ));
      end
    end
  endtask

  always @(posedge clk_i) if (rst_ni) probe_ready();

  function automatic void report();
    $display("ready probes %0d, s_axis_tready moved in %0d", ready_probes, ready_changes);
`ifndef KVR_GATE_NETLIST
    $display("irq_o checked in every cycle out of reset, high in %0d", irq_high_cycles);
`else
    $display("irq_o not checked against STATUS, the netlist has no CSR strobes");
`endif
    if (ready_probes == 0) kvr_tb_pkg::check_fail("s_axis_tready was never probed");
    else if (ready_changes == 0) kvr_tb_pkg::check_pass();
    for (int i = 0; i < CoverCount; i++) $display("cover %s %0d", CoverNames[i], cover_hits[i]);
  endfunction

endmodule
