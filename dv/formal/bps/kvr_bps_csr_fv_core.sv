// -----------------------------------------------------------------------------
// kvr_bps_csr_fv_core.sv : kvr_bps_csr against a register reference model
// -----------------------------------------------------------------------------

module kvr_bps_csr_fv_core
  import kvr_bps_pkg::*;
#(
    localparam int unsigned CheckCount = 16,
    localparam int unsigned InvCount   = 9,
    localparam int unsigned CoverCount = 13
) (
    input logic clk_i,
    input logic rst_ni,

    // Free environment choices
    input kvr_bps_axil_req_t axil_req_i,
    input kvr_bps_in_stat_t  in_stat_i,
    input kvr_bps_check_t    check_i,
    input logic              write_served_i,
    input logic              read_served_i,
    input logic              read_first_i,

    output logic                  env_ok_o,
    output logic [CheckCount-1:0] check_o,
    output logic [  InvCount-1:0] inv_o,
    output logic [CoverCount-1:0] cover_o
);

  localparam kvr_bps_cfg_t Cfg = KvrBpsDefaultCfg;

  localparam int unsigned Depth     = Cfg.EventDepth;
  localparam int unsigned FillWidth = $clog2(Depth + 1);
  localparam int unsigned PtrWidth  = $clog2(Depth);
  localparam int unsigned Counters  = 7;

  typedef logic [AxiAddrWidth-3:0] word_t;
  typedef logic [CounterWidth-1:0] count_t;
  typedef logic [FillWidth-1:0] fill_t;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  kvr_bps_axil_rsp_t axil_rsp;
  kvr_bps_regs_t     regs;
  logic              irq;

  kvr_bps_csr #(
      .Cfg       (Cfg),
      .axil_req_t(kvr_bps_axil_req_t),
      .axil_rsp_t(kvr_bps_axil_rsp_t),
      .regs_t    (kvr_bps_regs_t),
      .in_stat_t (kvr_bps_in_stat_t),
      .check_t   (kvr_bps_check_t)
  ) u_csr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .axil_req_i(axil_req_i),
      .axil_rsp_o(axil_rsp),
      .regs_o    (regs),
      .in_stat_i (in_stat_i),
      .check_i   (check_i),
      .irq_o     (irq)
  );

  // ===========================================================================
  // Register map of the interface specification
  // ===========================================================================

  localparam word_t WordId        = word_t'(6'h00);
  localparam word_t WordCap       = word_t'(6'h01);
  localparam word_t WordHalf      = word_t'(6'h02);
  localparam word_t WordPeriod    = word_t'(6'h03);
  localparam word_t WordSeed      = word_t'(6'h04);
  localparam word_t WordJump      = word_t'(6'h05);
  localparam word_t WordStatus    = word_t'(6'h06);
  localparam word_t WordIrqEnable = word_t'(6'h07);
  localparam word_t WordEvent     = word_t'(6'h08);
  localparam word_t WordFill      = word_t'(6'h09);
  localparam word_t WordCtrl      = word_t'(6'h0A);
  localparam word_t WordFirstCnt  = word_t'(6'h10);
  localparam word_t WordLastCnt   = word_t'(6'h16);

  localparam logic [31:0] IdWord  = 32'h4B42_5053;
  localparam logic [31:0] CapWord = {
    2'b00,
    6'(Cfg.MaxHalfWindow),
    4'(Cfg.DistWidth),
    4'(Cfg.SampleWidth),
    8'(Cfg.PhasesPerCycle),
    8'(Cfg.TestPhases)
  };

  localparam kvr_bps_regs_t ResetRegs = '{
      half_window: HalfWidth'((Cfg.MaxHalfWindow < 15) ? Cfg.MaxHalfWindow : 15),
      period:      PeriodWidth'(32),
      seed_x:      SeedWidth'(15'h0001),
      seed_y:      SeedWidth'(15'h7FFF),
      jump:        JumpWidth'(Cfg.TestPhases / 4)
  };

  function automatic logic mapped(word_t word);
    return word <= WordCtrl || (word >= WordFirstCnt && word <= WordLastCnt);
  endfunction

  function automatic logic [31:0] event_word(kvr_bps_event_t entry);
    logic [31:0] value;
    value                   = '0;
    value[31]               = 1'b1;
    value[24]               = entry.pol;
    value[17:16]            = entry.quarters;
    value[IndexWidth-1:0]   = entry.index;
    return value;
  endfunction

  // ===========================================================================
  // Master side of the AXI4-Lite port
  // ===========================================================================

  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic b_new;
  logic r_new;
  logic bvalid_q;
  logic bready_q;
  logic rvalid_q;
  logic rready_q;
  logic awvalid_q;
  logic awready_q;
  logic wvalid_q;
  logic wready_q;
  logic arvalid_q;
  logic arready_q;
  logic [AxiAddrWidth-1:0] awaddr_q;
  logic [AxiDataWidth-1:0] wdata_q;
  logic [AxiAddrWidth-1:0] araddr_q;

  assign aw_fire = axil_req_i.awvalid && axil_rsp.awready;
  assign w_fire  = axil_req_i.wvalid && axil_rsp.wready;
  assign ar_fire = axil_req_i.arvalid && axil_rsp.arready;
  assign b_new   = axil_rsp.bvalid && (!bvalid_q || bready_q);
  assign r_new   = axil_rsp.rvalid && (!rvalid_q || rready_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bvalid_q  <= 1'b0;
      bready_q  <= 1'b0;
      rvalid_q  <= 1'b0;
      rready_q  <= 1'b0;
      awvalid_q <= 1'b0;
      awready_q <= 1'b0;
      wvalid_q  <= 1'b0;
      wready_q  <= 1'b0;
      arvalid_q <= 1'b0;
      arready_q <= 1'b0;
    end else begin
      bvalid_q  <= axil_rsp.bvalid;
      bready_q  <= axil_req_i.bready;
      rvalid_q  <= axil_rsp.rvalid;
      rready_q  <= axil_req_i.rready;
      awvalid_q <= axil_req_i.awvalid;
      awready_q <= axil_rsp.awready;
      wvalid_q  <= axil_req_i.wvalid;
      wready_q  <= axil_rsp.wready;
      arvalid_q <= axil_req_i.arvalid;
      arready_q <= axil_rsp.arready;
    end
  end

  always_ff @(posedge clk_i) begin
    awaddr_q <= axil_req_i.awaddr;
    wdata_q  <= axil_req_i.wdata;
    araddr_q <= axil_req_i.araddr;
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  // A valid stays with its payload until taken, and a slip comes with its
  // pilot. The served flags name the cycle before a response turns valid as
  // the cycle in which the access is served, which is free for the solver and
  // so excludes no behaviour of the unit.
  logic axil_ok;
  logic check_ok;
  logic write_served_q;
  logic read_served_q;

  assign axil_ok = (!awvalid_q || awready_q || (axil_req_i.awvalid && axil_req_i.awaddr == awaddr_q))
      && (!wvalid_q || wready_q || (axil_req_i.wvalid && axil_req_i.wdata == wdata_q))
      && (!arvalid_q || arready_q || (axil_req_i.arvalid && axil_req_i.araddr == araddr_q));

  assign check_ok = !(check_i.slip_x || check_i.slip_y) || check_i.pilot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_served_q <= 1'b0;
      read_served_q  <= 1'b0;
    end else begin
      write_served_q <= write_served_i;
      read_served_q  <= read_served_i;
    end
  end

  // ===========================================================================
  // Accepted requests
  // ===========================================================================

  // Two entries per channel, in order. Each read keeps the number of writes
  // that were complete on both channels when its address was taken and that
  // must be served before it.
  logic  [1:0] aw_count_q;
  logic  [1:0] w_count_q;
  logic  [1:0] ar_count_q;
  word_t       aw_word_q  [2];
  logic [30:0] w_data_q   [2];
  word_t       ar_word_q  [2];
  logic  [1:0] ar_owed_q  [2];

  logic  [1:0] aw_count_d;
  logic  [1:0] w_count_d;
  logic  [1:0] ar_count_d;
  logic  [1:0] complete;
  logic        write_pending;
  logic        read_pending;
  word_t       write_word;
  logic [30:0] write_data;
  word_t       read_word;
  logic        read_owed_ok;
  logic        queue_ok;

  assign write_pending = aw_count_q != '0 && w_count_q != '0;
  assign read_pending  = ar_count_q != '0;
  assign write_word    = aw_word_q[0];
  assign write_data    = w_data_q[0];
  assign read_word     = ar_word_q[0];

  // Served with nothing owed, or with the last owed write in the same cycle
  assign read_owed_ok = ar_owed_q[0] == 2'd0 || (ar_owed_q[0] == 2'd1 && write_served_i);

  assign aw_count_d = aw_count_q + 2'(aw_fire) - 2'(write_served_i);
  assign w_count_d  = w_count_q + 2'(w_fire) - 2'(write_served_i);
  assign ar_count_d = ar_count_q + 2'(ar_fire) - 2'(read_served_i);

  always_comb begin
    complete = (aw_count_q + 2'(aw_fire) < w_count_q + 2'(w_fire))
        ? aw_count_q + 2'(aw_fire) : w_count_q + 2'(w_fire);
    if (write_served_i) begin
      complete = complete - 2'd1;
    end
  end

  assign queue_ok = aw_count_q + 2'(aw_fire) <= 2'd2 && w_count_q + 2'(w_fire) <= 2'd2
      && ar_count_q + 2'(ar_fire) <= 2'd2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count_q <= '0;
      w_count_q  <= '0;
      ar_count_q <= '0;
    end else begin
      aw_count_q <= aw_count_d;
      w_count_q  <= w_count_d;
      ar_count_q <= ar_count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_served_i) begin
      aw_word_q[0] <= aw_word_q[1];
      w_data_q[0]  <= w_data_q[1];
    end
    if (aw_fire) begin
      aw_word_q[1'(aw_count_q - 2'(write_served_i))] <= axil_req_i.awaddr[AxiAddrWidth-1:2];
    end
    if (w_fire) begin
      w_data_q[1'(w_count_q - 2'(write_served_i))] <= axil_req_i.wdata[30:0];
    end

    for (int i = 0; i < 2; i++) begin
      if (write_served_i && ar_owed_q[i] != '0) begin
        ar_owed_q[i] <= ar_owed_q[i] - 2'd1;
      end
    end
    if (read_served_i) begin
      ar_word_q[0] <= ar_word_q[1];
      ar_owed_q[0] <= (write_served_i && ar_owed_q[1] != '0) ? ar_owed_q[1] - 2'd1 : ar_owed_q[1];
    end
    if (ar_fire) begin
      ar_word_q[1'(ar_count_q - 2'(read_served_i))] <= axil_req_i.araddr[AxiAddrWidth-1:2];
      ar_owed_q[1'(ar_count_q - 2'(read_served_i))] <= complete;
    end
  end

  // ===========================================================================
  // Reference registers
  // ===========================================================================

  // One cycle of the specification: the write served in the cycle comes
  // first, then the read and the events. Only a counter read and an EVENT
  // read of an empty FIFO may see the events of their cycle.
  kvr_bps_regs_t          live_q;
  kvr_bps_regs_t          live_d;
  kvr_bps_regs_t          burst_q;
  logic [StatusBits-1:0]  status_q;
  logic [StatusBits-1:0]  status_w;
  logic [StatusBits-1:0]  status_d;
  logic [StatusBits-1:0]  enable_q;
  logic [StatusBits-1:0]  enable_d;
  count_t                 count_q    [Counters];
  count_t                 count_d    [Counters];
  logic                   clear;
  logic [HalfWidth-1:0]   half_limited;

  always_comb begin
    half_limited = write_data[HalfWidth-1:0];
    if (half_limited == '0) begin
      half_limited = HalfWidth'(1);
    end else if (half_limited > HalfWidth'(Cfg.MaxHalfWindow)) begin
      half_limited = HalfWidth'(Cfg.MaxHalfWindow);
    end
  end

  // Write
  always_comb begin
    live_d   = live_q;
    enable_d = enable_q;
    status_w = status_q;
    clear    = 1'b0;
    if (write_served_i) begin
      unique case (write_word)
        WordHalf:      live_d.half_window = half_limited;
        WordPeriod:    live_d.period = write_data[15:0];
        WordSeed: begin
          live_d.seed_x = write_data[14:0];
          live_d.seed_y = write_data[30:16];
        end
        WordJump:      live_d.jump = write_data[5:0];
        WordStatus:    status_w = status_q & ~write_data[StatusBits-1:0];
        WordIrqEnable: enable_d = write_data[StatusBits-1:0];
        WordCtrl:      clear = write_data[0];
        default:       ;
      endcase
    end
  end

  // ===========================================================================
  // Reference event FIFO
  // ===========================================================================

  // Entry 0 is the oldest. Room is judged before the read of the cycle, and
  // the X event of a pilot goes first.
  kvr_bps_event_t        event_q  [Depth];
  kvr_bps_event_t        event_d  [Depth];
  kvr_bps_event_t        event_x;
  kvr_bps_event_t        event_y;
  fill_t                 fill_q;
  fill_t                 fill_d;
  logic                  keep_x;
  logic                  keep_y;
  logic                  drop_x;
  logic                  drop_y;
  logic                  event_read;
  logic                  read_race;
  logic                  take;
  kvr_bps_event_t        taken;
  logic                  taken_valid;

  assign event_x = '{pol: 1'b0, quarters: check_i.quarters_x, index: check_i.index};
  assign event_y = '{pol: 1'b1, quarters: check_i.quarters_y, index: check_i.index};

  assign keep_x = check_i.slip_x && fill_q < fill_t'(Depth);
  assign drop_x = check_i.slip_x && !keep_x;
  assign keep_y = check_i.slip_y && fill_q + fill_t'(keep_x) < fill_t'(Depth);
  assign drop_y = check_i.slip_y && !keep_y;

  assign event_read = read_served_i && read_word == WordEvent;

  // A read of an empty FIFO in the cycle of a new event may see it or not
  assign read_race = event_read && fill_q == '0 && (keep_x || keep_y);
  assign take      = event_read && (fill_q != '0 || (read_race && !read_first_i));

  always_comb begin
    kvr_bps_event_t queue[Depth+2];
    fill_t          count;

    for (int i = 0; i < Depth; i++) begin
      queue[i] = event_q[i];
    end
    queue[Depth]   = event_x;
    queue[Depth+1] = event_y;
    count          = fill_q;
    if (keep_x) begin
      queue[count] = event_x;
      count        = count + fill_t'(1);
    end
    if (keep_y) begin
      queue[count] = event_y;
      count        = count + fill_t'(1);
    end

    taken       = queue[0];
    taken_valid = take;
    fill_d      = count - fill_t'(take);
    for (int i = 0; i < Depth; i++) begin
      event_d[i] = take ? queue[i+1] : queue[i];
    end
  end

  // ===========================================================================
  // Reference status and counters
  // ===========================================================================

  logic [StatusBits-1:0] status_set;
  logic [1:0]            step       [Counters];

  assign status_set[StatusSlip]     = check_i.slip_x || check_i.slip_y;
  assign status_set[StatusOverflow] = drop_x || drop_y;
  assign status_set[StatusFraming]  = in_stat_i.framing;
  assign status_d                   = status_w | status_set;

  assign step[0] = 2'(in_stat_i.burst);
  assign step[1] = 2'(in_stat_i.symbol);
  assign step[2] = 2'(check_i.pilot);
  assign step[3] = 2'(check_i.slip_x);
  assign step[4] = 2'(check_i.slip_y);
  assign step[5] = 2'(in_stat_i.framing);
  assign step[6] = 2'(drop_x) + 2'(drop_y);

  // A clear wins and the events of its cycle are not counted
  always_comb begin
    for (int i = 0; i < Counters; i++) begin
      count_d[i] = clear ? '0 : count_q[i] + count_t'(step[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q   <= ResetRegs;
      burst_q  <= ResetRegs;
      status_q <= '0;
      enable_q <= '0;
      fill_q   <= '0;
      for (int i = 0; i < Counters; i++) begin
        count_q[i] <= '0;
      end
    end else begin
      live_q   <= live_d;
      status_q <= status_d;
      enable_q <= enable_d;
      fill_q   <= fill_d;
      count_q  <= count_d;
      if (!in_stat_i.busy) begin
        burst_q <= live_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    event_q <= event_d;
  end

  // ===========================================================================
  // Expected responses
  // ===========================================================================

  // A counter read may return the value before or after the increments of
  // its cycle. Every other read returns the state after the write of its
  // cycle and before its events.
  logic [31:0] read_before;
  logic [31:0] read_after;
  logic [31:0] expect_before_q;
  logic [31:0] expect_after_q;
  logic [ 1:0] expect_rresp_q;
  logic [ 1:0] expect_bresp_q;
  logic        expect_race_q;
  logic [31:0] race_other_q;

  always_comb begin
    read_before = '0;
    read_after  = '0;
    unique case (read_word)
      WordId: read_before = IdWord;
      WordCap: read_before = CapWord;
      WordHalf: read_before[HalfWidth-1:0] = live_d.half_window;
      WordPeriod: read_before[PeriodWidth-1:0] = live_d.period;
      WordSeed: begin
        read_before[14:0]  = live_d.seed_x;
        read_before[30:16] = live_d.seed_y;
      end
      WordJump: read_before[JumpWidth-1:0] = live_d.jump;
      WordStatus: read_before[StatusBits-1:0] = status_w;
      WordIrqEnable: read_before[StatusBits-1:0] = enable_d;
      WordEvent: read_before = taken_valid ? event_word(taken) : '0;
      WordFill: read_before[FillWidth-1:0] = fill_q;
      default: begin
        if (read_word >= WordFirstCnt && read_word <= WordLastCnt) begin
          read_before = clear ? '0 : count_q[3'(read_word-WordFirstCnt)];
          read_after  = count_d[3'(read_word-WordFirstCnt)];
        end
      end
    endcase
    if (!(read_word >= WordFirstCnt && read_word <= WordLastCnt)) begin
      read_after = read_before;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_served_i) begin
      expect_before_q <= read_before;
      expect_after_q  <= read_after;
      expect_rresp_q  <= mapped(read_word) ? RespOkay : RespSlverr;
      expect_race_q   <= read_race;
      race_other_q    <= read_first_i ? event_word(keep_x ? event_x : event_y) : '0;
    end
    if (write_served_i) begin
      expect_bresp_q <= mapped(write_word) ? RespOkay : RespSlverr;
    end
  end

  // The order choice of a racing read follows the value that was returned.
  // A value that fits neither order fails check 0 instead.
  logic race_ok;

  assign race_ok = !(r_new && expect_race_q)
      || !(axil_rsp.rdata == expect_before_q || axil_rsp.rdata == race_other_q)
      || axil_rsp.rdata == expect_before_q;

  assign env_ok_o = axil_ok && check_ok && race_ok
      && write_served_q == b_new && read_served_q == r_new;

  // ===========================================================================
  // Checks
  // ===========================================================================

  logic [31:0] rdata;

  assign rdata = axil_rsp.rdata;

  // Responses
  assign check_o[0] = !r_new || rdata == expect_before_q || rdata == expect_after_q
      || (expect_race_q && rdata == race_other_q);
  assign check_o[1] = !r_new || axil_rsp.rresp == expect_rresp_q;
  assign check_o[2] = !b_new || axil_rsp.bresp == expect_bresp_q;

  // No response without its request, and writes that were complete when the
  // read address was taken are served first. These are judged a cycle late,
  // once the response has shown that the access was served.
  logic orphan_write_q;
  logic orphan_read_q;
  logic read_early_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      orphan_write_q <= 1'b0;
      orphan_read_q  <= 1'b0;
      read_early_q   <= 1'b0;
    end else begin
      orphan_write_q <= write_served_i && !write_pending;
      orphan_read_q  <= read_served_i && !read_pending;
      read_early_q   <= read_served_i && !read_owed_ok;
    end
  end

  assign check_o[3] = !orphan_write_q;
  assign check_o[4] = !orphan_read_q;
  assign check_o[5] = !read_early_q;
  assign check_o[6] = queue_ok;

  // The interrupt and the values of a burst
  assign check_o[7] = irq == |(status_q & enable_q);
  assign check_o[8] = regs == (in_stat_i.busy ? burst_q : live_q);

  // Register state against the reference
  assign check_o[9]  = u_csr.status_q == status_q && u_csr.irq_enable_q == enable_q;

  always_comb begin
    check_o[10] = 1'b1;
    for (int i = 0; i < Counters; i++) begin
      if (u_csr.counters_q[i] != count_q[i]) begin
        check_o[10] = 1'b0;
      end
    end
  end

  always_comb begin
    check_o[11] = u_csr.ev_fill_q == fill_q;
    for (int i = 0; i < Depth; i++) begin
      if (fill_t'(i) < fill_q
          && u_csr.events_q[PtrWidth'(u_csr.ev_head_q + PtrWidth'(i))] != event_q[i]) begin
        check_o[11] = 1'b0;
      end
    end
  end

  // Reset state. The unit resets asynchronously, so these hold in every
  // cycle with rst_ni low, including the cycle of the assertion.
  logic resets_clear;

  always_comb begin
    resets_clear = u_csr.status_q == '0 && u_csr.irq_enable_q == '0 && u_csr.ev_fill_q == '0;
    for (int i = 0; i < Counters; i++) begin
      if (u_csr.counters_q[i] != '0) begin
        resets_clear = 1'b0;
      end
    end
  end

  assign check_o[12] = rst_ni || !(axil_rsp.awready || axil_rsp.wready || axil_rsp.arready
      || axil_rsp.bvalid || axil_rsp.rvalid || irq);
  assign check_o[13] = rst_ni || (regs == ResetRegs && resets_clear);

  // Release. The readies are low in the cycle of the release and rise after
  // the first edge with rst_ni high.
  logic [1:0] run_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_cycles_q <= '0;
    end else if (run_cycles_q != 2'd2) begin
      run_cycles_q <= run_cycles_q + 2'd1;
    end
  end

  assign check_o[14] = !rst_ni
      || (run_cycles_q == 2'd0 && !(axil_rsp.awready || axil_rsp.wready || axil_rsp.arready
                                    || axil_rsp.bvalid || axil_rsp.rvalid))
      || (run_cycles_q == 2'd1 && axil_rsp.awready && axil_rsp.wready && axil_rsp.arready)
      || run_cycles_q == 2'd2;

  // Counter wrap at 2^32. The sum is taken from the unit's own counter and
  // increment, so the rule holds from any state and a bounded run from a free
  // start can reach it.
  logic [CounterWidth:0] wrap_sum     [Counters];
  logic [Counters-1:0]   wrap_q;
  count_t                wrap_value_q [Counters];

  always_comb begin
    for (int i = 0; i < Counters; i++) begin
      wrap_sum[i] = {1'b0, u_csr.counters_q[i]} + (CounterWidth + 1)'(u_csr.count_step[i]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Counters; i++) begin
      wrap_q[i]       <= rst_ni && !u_csr.cnt_clear && wrap_sum[i][CounterWidth];
      wrap_value_q[i] <= wrap_sum[i][CounterWidth-1:0];
    end
  end

  always_comb begin
    check_o[15] = 1'b1;
    for (int i = 0; i < Counters; i++) begin
      if (wrap_q[i] && u_csr.counters_q[i] != wrap_value_q[i]) begin
        check_o[15] = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Helper invariants
  // ===========================================================================

  assign inv_o[0] = u_csr.live == live_q;
  assign inv_o[1] = u_csr.shadow_q == burst_q;
  assign inv_o[2] = aw_count_q == 2'(u_csr.aw_have_q)
      && (!u_csr.aw_have_q || u_csr.wr_word_q == aw_word_q[0]);
  assign inv_o[3] = w_count_q == 2'(u_csr.w_have_q)
      && (!u_csr.w_have_q || u_csr.wdata_q == w_data_q[0]);
  assign inv_o[4] = ar_count_q == 2'(u_csr.ar_have_q)
      && (!u_csr.ar_have_q || u_csr.rd_word_q == ar_word_q[0]);
  assign inv_o[5] = ar_count_q == '0
      || (ar_owed_q[0] <= aw_count_q && ar_owed_q[0] <= w_count_q);
  assign inv_o[6] = fill_q <= fill_t'(Depth);
  assign inv_o[7] = ar_count_q < 2'd2
      || (ar_owed_q[1] <= aw_count_q && ar_owed_q[1] <= w_count_q);
  assign inv_o[8] = u_csr.ev_tail_q == PtrWidth'(u_csr.ev_head_q + PtrWidth'(u_csr.ev_fill_q));

  // ===========================================================================
  // Cover points
  // ===========================================================================

  // Each point is registered, so that it counts only once the response has
  // shown that the access was served
  logic                  busy_q;
  logic                  run_write_q;
  logic                  run_write_qq;
  logic [CoverCount-2:0] cover_d;
  logic [CoverCount-2:0] cover_q;

  // EVENT read with a new event into an empty, a partly filled and a full
  // FIFO, and both slips of a pilot with room for one
  assign cover_d[0] = read_race;
  assign cover_d[1] = event_read && fill_q != '0 && fill_q < fill_t'(Depth) && (keep_x || keep_y);
  assign cover_d[2] = event_read && fill_q == fill_t'(Depth) && (drop_x || drop_y);
  assign cover_d[3] = check_i.slip_x && check_i.slip_y && keep_x && drop_y;

  // W1C of STATUS with a set of that bit, CNT_CLEAR with an increment
  assign cover_d[4] = write_served_i && write_word == WordStatus
      && |(write_data[StatusBits-1:0] & status_set & status_q);
  assign cover_d[5] = clear && step[1] != '0 && count_q[1] != '0;

  // Write and read of one register taken in one cycle
  assign cover_d[6] = aw_fire && w_fire && ar_fire && axil_req_i.awaddr == axil_req_i.araddr
      && axil_req_i.awaddr[AxiAddrWidth-1:2] == WordHalf;

  // Write response valid in the cycle of a first beat, and one cycle later
  assign cover_d[7] = in_stat_i.busy && !busy_q && run_write_qq;
  assign cover_d[8] = in_stat_i.busy && !busy_q && run_write_q;

  // Interrupt rise and fall, counter read during an increment
  assign cover_d[9]  = !irq && |(status_d & enable_d);
  assign cover_d[10] = irq && write_served_i && write_word == WordStatus
      && !(|(status_d & enable_d));
  assign cover_d[11] = read_served_i && read_word == WordFirstCnt + word_t'(1) && step[1] != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      run_write_q  <= 1'b0;
      run_write_qq <= 1'b0;
      cover_q      <= '0;
    end else begin
      busy_q       <= in_stat_i.busy;
      run_write_q  <= write_served_i && write_word >= WordHalf && write_word <= WordJump
          && live_d != live_q;
      run_write_qq <= run_write_q;
      cover_q      <= cover_d;
    end
  end

  // Reset while a request is held or a response is valid. It is not
  // registered, because the reset clears cover_q.
  logic in_flight_q;

  always_ff @(posedge clk_i) begin
    in_flight_q <= aw_count_q != '0 || w_count_q != '0 || ar_count_q != '0
        || axil_rsp.bvalid || axil_rsp.rvalid;
  end

  assign cover_o = {!rst_ni && in_flight_q, cover_q};

  // ===========================================================================
  // Concurrent form for simulation
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  a_read_data :
  assert property (disable iff (!rst_ni) env_ok_o |-> check_o[0]);
  a_read_resp :
  assert property (disable iff (!rst_ni) env_ok_o |-> check_o[1]);
  a_write_resp :
  assert property (disable iff (!rst_ni) env_ok_o |-> check_o[2]);
  a_write_request :
  assert property (disable iff (!rst_ni) env_ok_o |-> check_o[3]);
  a_read_request :
  assert property (disable iff (!rst_ni) env_ok_o |-> check_o[4]);
  a_write_first :
  assert property (disable iff (!rst_ni) env_ok_o |-> check_o[5]);
  a_request_bound :
  assert property (disable iff (!rst_ni) env_ok_o |-> check_o[6]);
  a_irq :
  assert property (disable iff (!rst_ni) env_ok_o |-> check_o[7]);
  a_burst_regs :
  assert property (disable iff (!rst_ni) env_ok_o |-> check_o[8]);
  a_status :
  assert property (disable iff (!rst_ni) env_ok_o |-> check_o[9]);
  a_counters :
  assert property (disable iff (!rst_ni) env_ok_o |-> check_o[10]);
  a_events :
  assert property (disable iff (!rst_ni) env_ok_o |-> check_o[11]);
  a_reset_outputs :
  assert property (check_o[12]);
  a_reset_values :
  assert property (check_o[13]);
  a_reset_release :
  assert property (check_o[14]);
  a_counter_wrap :
  assert property (disable iff (!rst_ni) check_o[15]);
`endif

endmodule
