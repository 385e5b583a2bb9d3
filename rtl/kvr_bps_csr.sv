// -----------------------------------------------------------------------------
// kvr_bps_csr.sv : Kinvara-BPS host registers, counters and slip events
// -----------------------------------------------------------------------------

module kvr_bps_csr
  import kvr_bps_pkg::*;
#(
    parameter kvr_bps_cfg_t Cfg        = KvrBpsDefaultCfg,
    parameter type          axil_req_t = kvr_bps_axil_req_t,
    parameter type          axil_rsp_t = kvr_bps_axil_rsp_t,
    parameter type          regs_t     = kvr_bps_regs_t,
    parameter type          in_stat_t  = kvr_bps_in_stat_t,
    parameter type          check_t    = kvr_bps_check_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    // Strobes are ignored because every write is a full word
    /* verilator lint_off UNUSEDSIGNAL */
    input  axil_req_t axil_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output axil_rsp_t axil_rsp_o,
    output regs_t     regs_o,
    input  in_stat_t  in_stat_i,
    input  check_t    check_i,
    output logic      irq_o
);

  // ===========================================================================
  // Widths and reset values
  // ===========================================================================

  localparam int unsigned WordWidth     = AxiAddrWidth - 2;
  localparam int unsigned EventDepth    = Cfg.EventDepth;
  localparam int unsigned EventPtrWidth = (EventDepth > 1) ? $clog2(EventDepth) : 1;
  localparam int unsigned FillWidth     = $clog2(EventDepth + 1);
  localparam int unsigned NumCounters   = 7;

  localparam int unsigned HalfReset     = (Cfg.MaxHalfWindow < 15) ? Cfg.MaxHalfWindow : 15;
  localparam int unsigned JumpReset     = Cfg.TestPhases / 4;
  localparam int unsigned PeriodReset   = 32;
  localparam int unsigned SeedXReset    = 'h0001;
  localparam int unsigned SeedYReset    = 'h7FFF;

  localparam logic [HalfWidth-1:0] HalfMax  = HalfWidth'(Cfg.MaxHalfWindow);
  localparam logic [FillWidth-1:0] FillFull = FillWidth'(EventDepth);

  // Counters in register order
  localparam int unsigned CntBursts   = 0;
  localparam int unsigned CntSymbols  = 1;
  localparam int unsigned CntPilots   = 2;
  localparam int unsigned CntSlipsX   = 3;
  localparam int unsigned CntSlipsY   = 4;
  localparam int unsigned CntFraming  = 5;
  localparam int unsigned CntDropped  = 6;

  // Register word indices
  typedef logic [WordWidth-1:0] word_t;

  localparam word_t WordId        = word_t'(RegId >> 2);
  localparam word_t WordCap       = word_t'(RegCap >> 2);
  localparam word_t WordHalfWin   = word_t'(RegHalfWin >> 2);
  localparam word_t WordPeriod    = word_t'(RegPeriod >> 2);
  localparam word_t WordSeed      = word_t'(RegSeed >> 2);
  localparam word_t WordJump      = word_t'(RegJump >> 2);
  localparam word_t WordStatus    = word_t'(RegStatus >> 2);
  localparam word_t WordIrqEnable = word_t'(RegIrqEnable >> 2);
  localparam word_t WordEvent     = word_t'(RegEvent >> 2);
  localparam word_t WordEventFill = word_t'(RegEventFill >> 2);
  localparam word_t WordCtrl      = word_t'(RegCtrl >> 2);
  localparam word_t WordBursts    = word_t'(RegBursts >> 2);
  localparam word_t WordDropped   = word_t'(RegDropped >> 2);

  localparam logic [AxiDataWidth-1:0] CapValue = {
    2'b00,
    6'(Cfg.MaxHalfWindow),
    4'(Cfg.DistWidth),
    4'(Cfg.SampleWidth),
    8'(Cfg.PhasesPerCycle),
    8'(Cfg.TestPhases)
  };

  typedef logic [EventPtrWidth-1:0] event_ptr_t;

  function automatic event_ptr_t event_advance(event_ptr_t ptr, logic [1:0] step);
    logic [EventPtrWidth:0] sum;
    sum = {1'b0, ptr} + (EventPtrWidth + 1)'(step);
    if (sum >= (EventPtrWidth + 1)'(EventDepth)) begin
      sum = sum - (EventPtrWidth + 1)'(EventDepth);
    end
    return sum[EventPtrWidth-1:0];
  endfunction

  function automatic logic word_mapped(word_t word);
    return (word <= WordCtrl) || (word >= WordBursts && word <= WordDropped);
  endfunction

  // ===========================================================================
  // AXI4-Lite request capture
  // ===========================================================================

  logic                    awready_q;
  logic                    wready_q;
  logic                    arready_q;
  logic                    aw_have_q;
  logic                    w_have_q;
  logic                    ar_have_q;
  logic                    aw_have_d;
  logic                    w_have_d;
  logic                    ar_have_d;
  word_t                   wr_word_q;
  word_t                   rd_word_q;
  logic [AxiDataWidth-2:0] wdata_q;

  logic                    aw_fire;
  logic                    w_fire;
  logic                    ar_fire;
  logic                    b_fire;
  logic                    r_fire;
  logic                    write_exec;
  logic                    read_exec;
  logic                    bvalid_q;
  logic                    rvalid_q;

  assign aw_fire = axil_req_i.awvalid && awready_q;
  assign w_fire  = axil_req_i.wvalid && wready_q;
  assign ar_fire = axil_req_i.arvalid && arready_q;
  assign b_fire  = bvalid_q && axil_req_i.bready;
  assign r_fire  = rvalid_q && axil_req_i.rready;

  // A read waits while any part of a write is held. A read and a write
  // presented together then see the write first.
  assign write_exec = aw_have_q && w_have_q && !bvalid_q;
  assign read_exec  = ar_have_q && !rvalid_q && !aw_have_q && !w_have_q;

  assign aw_have_d = (aw_have_q && !write_exec) || aw_fire;
  assign w_have_d  = (w_have_q && !write_exec) || w_fire;
  assign ar_have_d = (ar_have_q && !read_exec) || ar_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_have_q <= 1'b0;
      w_have_q  <= 1'b0;
      ar_have_q <= 1'b0;
      awready_q <= 1'b0;
      wready_q  <= 1'b0;
      arready_q <= 1'b0;
    end else begin
      aw_have_q <= aw_have_d;
      w_have_q  <= w_have_d;
      ar_have_q <= ar_have_d;
      awready_q <= !aw_have_d;
      wready_q  <= !w_have_d;
      arready_q <= !ar_have_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_fire) begin
      wr_word_q <= axil_req_i.awaddr[AxiAddrWidth-1:2];
    end
    if (w_fire) begin
      wdata_q <= axil_req_i.wdata[AxiDataWidth-2:0];
    end
    if (ar_fire) begin
      rd_word_q <= axil_req_i.araddr[AxiAddrWidth-1:2];
    end
  end

  // ===========================================================================
  // Write decode
  // ===========================================================================

  logic wr_half;
  logic wr_period;
  logic wr_seed;
  logic wr_jump;
  logic wr_status;
  logic wr_irq_enable;
  logic cnt_clear;

  assign wr_half       = write_exec && (wr_word_q == WordHalfWin);
  assign wr_period     = write_exec && (wr_word_q == WordPeriod);
  assign wr_seed       = write_exec && (wr_word_q == WordSeed);
  assign wr_jump       = write_exec && (wr_word_q == WordJump);
  assign wr_status     = write_exec && (wr_word_q == WordStatus);
  assign wr_irq_enable = write_exec && (wr_word_q == WordIrqEnable);
  assign cnt_clear     = write_exec && (wr_word_q == WordCtrl) && wdata_q[0];

  // Bits [5:0] of the written value, limited to 1 to MaxHalfWindow
  logic [HalfWidth-1:0] half_limited;

  always_comb begin
    half_limited = wdata_q[HalfWidth-1:0];
    if (half_limited == '0) begin
      half_limited = HalfWidth'(1);
    end else if (half_limited > HalfMax) begin
      half_limited = HalfMax;
    end
  end

  // ===========================================================================
  // Run-time registers
  // ===========================================================================

  regs_t live;
  regs_t shadow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live.half_window <= HalfWidth'(HalfReset);
      live.period      <= PeriodWidth'(PeriodReset);
      live.seed_x      <= SeedWidth'(SeedXReset);
      live.seed_y      <= SeedWidth'(SeedYReset);
      live.jump        <= JumpWidth'(JumpReset);
    end else begin
      if (wr_half) begin
        live.half_window <= half_limited;
      end
      if (wr_period) begin
        live.period <= wdata_q[PeriodWidth-1:0];
      end
      if (wr_seed) begin
        live.seed_x <= wdata_q[SeedWidth-1:0];
        live.seed_y <= wdata_q[16+:SeedWidth];
      end
      if (wr_jump) begin
        live.jump <= wdata_q[JumpWidth-1:0];
      end
    end
  end

  // The shadow follows the live set and holds it while the ingest keeps a
  // start beat that arrived in an open burst. A write after that beat then
  // waits for the burst after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q.half_window <= HalfWidth'(HalfReset);
      shadow_q.period      <= PeriodWidth'(PeriodReset);
      shadow_q.seed_x      <= SeedWidth'(SeedXReset);
      shadow_q.seed_y      <= SeedWidth'(SeedYReset);
      shadow_q.jump        <= JumpWidth'(JumpReset);
    end else if (!in_stat_i.busy) begin
      shadow_q <= live;
    end
  end

  assign regs_o = in_stat_i.busy ? shadow_q : live;

  // ===========================================================================
  // Event FIFO
  // ===========================================================================

  kvr_bps_event_t             events_q   [EventDepth];
  kvr_bps_event_t             event_x;
  kvr_bps_event_t             event_y;
  kvr_bps_event_t             event_head;
  event_ptr_t                 ev_head_q;
  event_ptr_t                 ev_tail_q;
  event_ptr_t                 ev_tail_y;
  logic       [FillWidth-1:0] ev_fill_q;
  logic                       push_x;
  logic                       push_y;
  logic                       drop_x;
  logic                       drop_y;
  logic                       ev_pop;

  assign event_x = '{pol: 1'b0, quarters: check_i.quarters_x, index: check_i.index};
  assign event_y = '{pol: 1'b1, quarters: check_i.quarters_y, index: check_i.index};

  // Room is judged on the fill at the start of the cycle, and the X event
  // of a pilot is taken before the Y event
  assign push_x = check_i.slip_x && (ev_fill_q != FillFull);
  assign drop_x = check_i.slip_x && (ev_fill_q == FillFull);
  assign push_y = check_i.slip_y
      && (({1'b0, ev_fill_q} + (FillWidth + 1)'(push_x)) < (FillWidth + 1)'(EventDepth));
  assign drop_y = check_i.slip_y && !push_y;

  assign ev_tail_y  = push_x ? event_advance(ev_tail_q, 2'd1) : ev_tail_q;
  assign event_head = events_q[ev_head_q];
  assign ev_pop     = read_exec && (rd_word_q == WordEvent) && (ev_fill_q != '0);

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < EventDepth; i++) begin
      if (push_x && ev_tail_q == event_ptr_t'(i)) begin
        events_q[i] <= event_x;
      end else if (push_y && ev_tail_y == event_ptr_t'(i)) begin
        events_q[i] <= event_y;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_head_q <= '0;
      ev_tail_q <= '0;
      ev_fill_q <= '0;
    end else begin
      ev_tail_q <= event_advance(ev_tail_q, {push_x && push_y, push_x ^ push_y});
      if (ev_pop) begin
        ev_head_q <= event_advance(ev_head_q, 2'd1);
      end
      ev_fill_q <= ev_fill_q + FillWidth'(push_x) + FillWidth'(push_y) - FillWidth'(ev_pop);
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [CounterWidth-1:0] counters_q[NumCounters];
  logic [             1:0] count_step[NumCounters];

  assign count_step[CntBursts]  = {1'b0, in_stat_i.burst};
  assign count_step[CntSymbols] = {1'b0, in_stat_i.symbol};
  assign count_step[CntPilots]  = {1'b0, check_i.pilot};
  assign count_step[CntSlipsX]  = {1'b0, check_i.slip_x};
  assign count_step[CntSlipsY]  = {1'b0, check_i.slip_y};
  assign count_step[CntFraming] = {1'b0, in_stat_i.framing};
  assign count_step[CntDropped] = {drop_x && drop_y, drop_x ^ drop_y};

  // A clear wins over a count in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumCounters; i++) begin
        counters_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NumCounters; i++) begin
        if (cnt_clear) begin
          counters_q[i] <= '0;
        end else if (count_step[i] != '0) begin
          counters_q[i] <= counters_q[i] + CounterWidth'(count_step[i]);
        end
      end
    end
  end

  // ===========================================================================
  // Status and interrupt
  // ===========================================================================

  logic [StatusBits-1:0] status_q;
  logic [StatusBits-1:0] status_set;
  logic [StatusBits-1:0] status_clear;
  logic [StatusBits-1:0] status_d;
  logic [StatusBits-1:0] irq_enable_q;
  logic [StatusBits-1:0] irq_enable_d;
  logic                  irq_q;

  assign status_set[StatusSlip]     = check_i.slip_x || check_i.slip_y;
  assign status_set[StatusOverflow] = drop_x || drop_y;
  assign status_set[StatusFraming]  = in_stat_i.framing;
  assign status_clear               = wr_status ? wdata_q[StatusBits-1:0] : '0;

  assign status_d     = (status_q & ~status_clear) | status_set;
  assign irq_enable_d = wr_irq_enable ? wdata_q[StatusBits-1:0] : irq_enable_q;

  // The interrupt flop is loaded from the next state, which keeps irq_o a
  // flop output without adding a cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q     <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      status_q     <= status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(status_d & irq_enable_d);
    end
  end

  assign irq_o = irq_q;

  // ===========================================================================
  // Read data
  // ===========================================================================

  logic [AxiDataWidth-1:0] rd_value;

  always_comb begin
    rd_value = '0;
    unique case (rd_word_q)
      WordId:        rd_value = IdValue;
      WordCap:       rd_value = CapValue;
      WordHalfWin:   rd_value[HalfWidth-1:0] = live.half_window;
      WordPeriod:    rd_value[PeriodWidth-1:0] = live.period;
      WordSeed: begin
        rd_value[SeedWidth-1:0] = live.seed_x;
        rd_value[16+:SeedWidth] = live.seed_y;
      end
      WordJump:      rd_value[JumpWidth-1:0] = live.jump;
      WordStatus:    rd_value[StatusBits-1:0] = status_q;
      WordIrqEnable: rd_value[StatusBits-1:0] = irq_enable_q;
      WordEvent: begin
        if (ev_fill_q != '0) begin
          rd_value[31]             = 1'b1;
          rd_value[24]             = event_head.pol;
          rd_value[16+:QuadWidth]  = event_head.quarters;
          rd_value[IndexWidth-1:0] = event_head.index;
        end
      end
      WordEventFill: rd_value[FillWidth-1:0] = ev_fill_q;
      default: begin
        if (rd_word_q >= WordBursts && rd_word_q <= WordDropped) begin
          rd_value = counters_q[3'(rd_word_q - WordBursts)];
        end
      end
    endcase
  end

  // ===========================================================================
  // Responses
  // ===========================================================================

  logic [             1:0] bresp_q;
  logic [             1:0] rresp_q;
  logic [AxiDataWidth-1:0] rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bvalid_q <= 1'b0;
      rvalid_q <= 1'b0;
      bresp_q  <= RespOkay;
      rresp_q  <= RespOkay;
    end else begin
      if (write_exec) begin
        bvalid_q <= 1'b1;
        bresp_q  <= word_mapped(wr_word_q) ? RespOkay : RespSlverr;
      end else if (b_fire) begin
        bvalid_q <= 1'b0;
      end
      if (read_exec) begin
        rvalid_q <= 1'b1;
        rresp_q  <= word_mapped(rd_word_q) ? RespOkay : RespSlverr;
      end else if (r_fire) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_exec) begin
      rdata_q <= rd_value;
    end
  end

  always_comb begin
    axil_rsp_o         = '0;
    axil_rsp_o.awready = awready_q;
    axil_rsp_o.wready  = wready_q;
    axil_rsp_o.bvalid  = bvalid_q;
    axil_rsp_o.bresp   = bresp_q;
    axil_rsp_o.arready = arready_q;
    axil_rsp_o.rvalid  = rvalid_q;
    axil_rsp_o.rresp   = rresp_q;
    axil_rsp_o.rdata   = rdata_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  a_readies_low_in_reset :
  assert property (!rst_ni |-> !awready_q && !wready_q && !arready_q && !bvalid_q && !rvalid_q);

  a_irq_low_in_reset :
  assert property (!rst_ni |-> !irq_o);

  a_b_hold :
  assert property (disable iff (!rst_ni) bvalid_q && !axil_req_i.bready |=> bvalid_q && $stable(
      bresp_q
  ));

  a_r_hold :
  assert property (disable iff (!rst_ni) rvalid_q && !axil_req_i.rready |=> rvalid_q && $stable(
      rresp_q
  ) && $stable(
      rdata_q
  ));

  a_event_fill_bound :
  assert property (disable iff (!rst_ni) ev_fill_q <= FillFull);

  a_event_no_overflow :
  assert property (disable iff (!rst_ni)
      {1'b0, ev_fill_q} + (FillWidth + 1)'(push_x) + (FillWidth + 1)'(push_y)
      <= (FillWidth + 1)'(EventDepth));

  a_event_no_underflow :
  assert property (disable iff (!rst_ni) ev_pop |-> ev_fill_q != '0);

  a_slip_at_pilot :
  assert property (disable iff (!rst_ni) (check_i.slip_x || check_i.slip_y) |-> check_i.pilot);

  a_half_window_range :
  assert property (disable iff (!rst_ni)
      regs_o.half_window >= HalfWidth'(1) && regs_o.half_window <= HalfMax);
`endif

endmodule
