// -----------------------------------------------------------------------------
// kvr_frm_csr.sv : Kinvara-FRM host registers, counters and interrupt
// -----------------------------------------------------------------------------

module kvr_frm_csr
  import kvr_frm_pkg::*;
#(
    parameter kvr_frm_cfg_t Cfg            = KvrFrmDefaultCfg,
    parameter type          axil_req_t     = logic,
    parameter type          axil_rsp_t     = logic,
    parameter type          deskew_state_t = logic,
    parameter type          rx_event_t     = logic
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Strobes and the low address bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  axil_req_t                                axil_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output axil_rsp_t                                axil_rsp_o,
    output kvr_frm_ctrl_t                            ctrl_o,
    output kvr_frm_table_t                           table_o,
    output kvr_frm_switch_cmd_t                      switch_cmd_o,
    input  kvr_frm_switch_state_t                    switch_state_i,
    input  kvr_frm_switch_event_t                    switch_event_i,
    // Only the underrun is counted here
    /* verilator lint_off UNUSEDSIGNAL */
    input  kvr_frm_tx_event_t                        tx_event_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kvr_frm_lane_status_t  [Cfg.NumLanes-1:0] lane_status_i,
    input  logic                  [Cfg.NumLanes-1:0] lock_loss_i,
    input  deskew_state_t                            deskew_state_i,
    input  kvr_frm_rx_mode_t                         rx_mode_i,
    input  rx_event_t                                rx_event_i,
    input  logic                                     drop_row_i,
    output logic                                     irq_o
);

  // ===========================================================================
  // Widths and constants
  // ===========================================================================

  localparam int unsigned NumLanes    = Cfg.NumLanes;
  localparam int unsigned SkewWidth   = skew_w(Cfg);
  localparam int unsigned IndexWidth  = AxiAddrWidth - 2;
  localparam int unsigned ArrayWidth  = $clog2(MaxLanes);
  localparam int unsigned WdataWidth  = 16;
  localparam int unsigned SkewShown   = 8;
  localparam int unsigned NumberWidth = 8;
  localparam int unsigned LockWidth   = $bits(kvr_frm_lock_e);
  localparam int unsigned SwitchWidth = $bits(kvr_frm_switch_e);
  localparam int unsigned AckWidth    = $bits(kvr_frm_ack_e);
  localparam int unsigned StepWidth   = LaneIdWidth + 1;

  localparam logic [RowsWidth-1:0] MaxRows = RowsWidth'(data_rows(Cfg));

  // Field positions
  localparam int unsigned CtrlTxEnable   = 0;
  localparam int unsigned CtrlRxEnable   = 1;
  localparam int unsigned CtrlAllRows    = 2;
  localparam int unsigned TimeoutShift   = 8;
  localparam int unsigned TxStateShift   = 4;
  localparam int unsigned TxReqModeShift = 8;
  localparam int unsigned TxReqIdBit     = 11;
  localparam int unsigned TxCdShift      = 12;
  localparam int unsigned TxAnsweredBit  = 15;
  localparam int unsigned RxValidBit     = 3;
  localparam int unsigned RxAlignedBit   = 4;
  localparam int unsigned RxSchedShift   = 8;
  localparam int unsigned RxSchedBit     = 11;
  localparam int unsigned RxAcceptShift  = 12;
  localparam int unsigned RxAcceptBit    = 15;
  localparam int unsigned RxAnswerShift  = 16;
  localparam int unsigned LaneValidBit   = 2;
  localparam int unsigned LaneNumShift   = 8;
  localparam int unsigned LaneOffShift   = 16;
  localparam int unsigned LaneSkewShift  = 24;

  localparam logic [AxiDataWidth-1:0] CapValue = {
    3'b000,
    4'($clog2(Cfg.OutFifoDepth)),
    4'($clog2(Cfg.InFifoDepth)),
    4'($clog2(Cfg.DeskewDepth)),
    4'(Cfg.NumLanes),
    13'(Cfg.LaneFrameWords)
  };

  // Counter order is the BIP errors per logical lane, the lock losses per
  // physical lane and then the single counters in register order
  localparam int unsigned CntBip        = 0;
  localparam int unsigned CntLock       = NumLanes;
  localparam int unsigned CntCrc        = 2 * NumLanes;
  localparam int unsigned CntFc         = CntCrc + 1;
  localparam int unsigned CntSkew       = CntCrc + 2;
  localparam int unsigned CntAlign      = CntCrc + 3;
  localparam int unsigned CntMismatch   = CntCrc + 4;
  localparam int unsigned CntDropFrame  = CntCrc + 5;
  localparam int unsigned CntTxSwitch   = CntCrc + 6;
  localparam int unsigned CntRxSwitch   = CntCrc + 7;
  localparam int unsigned CntFailSwitch = CntCrc + 8;
  localparam int unsigned CntUnderrun   = CntCrc + 9;
  localparam int unsigned CntDropRow    = CntCrc + 10;
  localparam int unsigned CntRefused    = CntCrc + 11;
  localparam int unsigned NumCounters   = CntRefused + 1;
  localparam int unsigned CntIdxWidth   = $clog2(NumCounters);

  // Register word indices
  typedef logic [IndexWidth-1:0] word_t;

  localparam word_t WordId         = word_t'(RegId >> 2);
  localparam word_t WordCap        = word_t'(RegCap >> 2);
  localparam word_t WordCtrl       = word_t'(RegCtrl >> 2);
  localparam word_t WordCntClear   = word_t'(RegCntClear >> 2);
  localparam word_t WordStartMode  = word_t'(RegStartMode >> 2);
  localparam word_t WordSwitchCfg  = word_t'(RegSwitchCfg >> 2);
  localparam word_t WordSwitch     = word_t'(RegSwitch >> 2);
  localparam word_t WordStatus     = word_t'(RegStatus >> 2);
  localparam word_t WordIrqEnable  = word_t'(RegIrqEnable >> 2);
  localparam word_t WordTxState    = word_t'(RegTxState >> 2);
  localparam word_t WordRxState    = word_t'(RegRxState >> 2);
  localparam word_t WordProtect    = word_t'(RegProtect >> 2);
  localparam word_t WordModeTable  = word_t'(RegModeTable >> 2);
  localparam word_t WordLaneStatus = word_t'(RegLaneStatus >> 2);
  localparam word_t WordBipErrors  = word_t'(RegBipErrors >> 2);
  localparam word_t WordLockLosses = word_t'(RegLockLosses >> 2);
  localparam word_t WordCrcErrors  = word_t'(RegCrcErrors >> 2);
  localparam word_t WordRefused    = word_t'(RegRefused >> 2);

  typedef logic [CounterWidth-1:0] count_t;

  function automatic count_t saturate_add(count_t count, logic [StepWidth-1:0] step);
    logic [CounterWidth:0] sum;
    sum = {1'b0, count} + (CounterWidth + 1)'(step);
    return sum[CounterWidth] ? '1 : sum[CounterWidth-1:0];
  endfunction

  function automatic count_t saturate_inc(count_t count, logic step);
    return count + CounterWidth'(step && (count != '1));
  endfunction

  function automatic logic in_array(word_t word, word_t base);
    return (word >= base) && (word < base + word_t'(MaxLanes));
  endfunction

  function automatic logic [ArrayWidth-1:0] array_index(word_t word, word_t base);
    return ArrayWidth'(word - base);
  endfunction

  // ===========================================================================
  // AXI4-Lite request capture
  // ===========================================================================

  logic                   awready_q;
  logic                   wready_q;
  logic                   arready_q;
  logic                   aw_have_q;
  logic                   w_have_q;
  logic                   ar_have_q;
  logic                   aw_have_d;
  logic                   w_have_d;
  logic                   ar_have_d;
  word_t                  wr_word_q;
  word_t                  rd_word_q;
  logic  [WdataWidth-1:0] wdata_q;

  logic                   aw_fire;
  logic                   w_fire;
  logic                   ar_fire;
  logic                   b_fire;
  logic                   r_fire;
  logic                   write_exec;
  logic                   read_exec;
  logic                   bvalid_q;
  logic                   rvalid_q;

  assign aw_fire    = axil_req_i.awvalid && awready_q;
  assign w_fire     = axil_req_i.wvalid && wready_q;
  assign ar_fire    = axil_req_i.arvalid && arready_q;
  assign b_fire     = bvalid_q && axil_req_i.bready;
  assign r_fire     = rvalid_q && axil_req_i.rready;

  // A read waits while any part of a write is held, so a write presented
  // together with a read is served first
  assign write_exec = aw_have_q && w_have_q && !bvalid_q;
  assign read_exec  = ar_have_q && !rvalid_q && !aw_have_q && !w_have_q;

  assign aw_have_d  = (aw_have_q && !write_exec) || aw_fire;
  assign w_have_d   = (w_have_q && !write_exec) || w_fire;
  assign ar_have_d  = (ar_have_q && !read_exec) || ar_fire;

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
      wdata_q <= axil_req_i.wdata[WdataWidth-1:0];
    end
    if (ar_fire) begin
      rd_word_q <= axil_req_i.araddr[AxiAddrWidth-1:2];
    end
  end

  // ===========================================================================
  // Protection
  // ===========================================================================

  kvr_frm_mode_mask_t rx_mode_mask;
  kvr_frm_mode_mask_t protect;

  always_comb begin
    rx_mode_mask                 = '0;
    rx_mode_mask[rx_mode_i.mode] = rx_mode_i.valid;
  end

  assign protect = switch_state_i.protect | rx_mode_i.checking | rx_mode_mask;

  // ===========================================================================
  // Write decode and refusals
  // ===========================================================================

  kvr_frm_ctrl_t                  ctrl_q;
  kvr_frm_table_t                 table_q;
  logic                           wr_mapped;
  logic                           wr_table;
  logic           [ModeWidth-1:0] wr_mode;
  logic           [ModeWidth-1:0] switch_mode;
  logic                           switch_ok;
  logic                           write_refused;
  logic                           write_ok;
  logic                           cnt_clear;

  assign wr_mapped = wr_word_q <= WordRefused;
  assign wr_table = in_array(wr_word_q, WordModeTable);
  assign wr_mode = ModeWidth'(array_index(wr_word_q, WordModeTable));
  assign switch_mode = wdata_q[ModeWidth-1:0];

  assign switch_ok = ctrl_q.tx_enable
      && (switch_state_i.state == SwitchIdle)
      && switch_state_i.answered
      && (table_q[switch_mode] != '0)
      && (switch_mode != switch_state_i.tx_mode);

  always_comb begin
    write_refused = 1'b0;
    if (write_exec) begin
      if (wr_word_q == WordCtrl) begin
        write_refused = !ctrl_q.tx_enable && wdata_q[CtrlTxEnable]
            && (table_q[ctrl_q.start_mode] == '0);
      end
      if (wr_word_q == WordSwitchCfg) begin
        write_refused = (wdata_q[CdWidth-1:0] == '0) || (wdata_q[TimeoutShift+:TimeoutWidth] == '0);
      end
      if (wr_word_q == WordSwitch) begin
        write_refused = !switch_ok;
      end
      if (wr_table) begin
        write_refused = protect[wr_mode] || (wdata_q[RowsWidth-1:0] > MaxRows);
      end
    end
  end

  assign write_ok           = write_exec && !write_refused;
  assign cnt_clear          = write_exec && (wr_word_q == WordCntClear) && wdata_q[0];

  // An accepted switch write reaches the switch unit in its serve cycle, the
  // same cycle in which its refusal checks read the switch state
  assign switch_cmd_o.start = write_ok && (wr_word_q == WordSwitch);
  assign switch_cmd_o.mode  = switch_mode;
  assign switch_cmd_o.rows  = table_q[switch_mode];

  // ===========================================================================
  // Control registers and mode table
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q.tx_enable  <= 1'b0;
      ctrl_q.rx_enable  <= 1'b0;
      ctrl_q.all_rows   <= 1'b0;
      ctrl_q.start_mode <= '0;
      ctrl_q.countdown  <= DefaultCountdown;
      ctrl_q.timeout    <= DefaultTimeout;
      table_q           <= '0;
    end else if (write_ok) begin
      if (wr_word_q == WordCtrl) begin
        ctrl_q.tx_enable <= wdata_q[CtrlTxEnable];
        ctrl_q.rx_enable <= wdata_q[CtrlRxEnable];
        ctrl_q.all_rows  <= wdata_q[CtrlAllRows];
      end
      if (wr_word_q == WordStartMode) begin
        ctrl_q.start_mode <= wdata_q[ModeWidth-1:0];
      end
      if (wr_word_q == WordSwitchCfg) begin
        ctrl_q.countdown <= wdata_q[CdWidth-1:0];
        ctrl_q.timeout   <= wdata_q[TimeoutShift+:TimeoutWidth];
      end
      if (wr_table) begin
        table_q[wr_mode] <= wdata_q[RowsWidth-1:0];
      end
    end
  end

  assign ctrl_o  = ctrl_q;
  assign table_o = table_q;

  // ===========================================================================
  // Counters
  // ===========================================================================

  count_t [NumCounters-1:0] count_q;
  count_t [NumCounters-1:0] count_d;
  logic   [NumCounters-1:0] count_inc;
  logic   [  StepWidth-1:0] crc_step;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane_inc
    assign count_inc[CntBip+lane]  = rx_event_i.bip_error[lane];
    assign count_inc[CntLock+lane] = lock_loss_i[lane];
  end

  assign crc_step                 = rx_event_i.frame.crc_errors;
  assign count_inc[CntCrc]        = 1'b0;
  assign count_inc[CntFc]         = rx_event_i.frame.fc_error;
  assign count_inc[CntSkew]       = deskew_state_i.skew_error;
  assign count_inc[CntAlign]      = deskew_state_i.align_loss;
  assign count_inc[CntMismatch]   = rx_event_i.frame.mismatch;
  assign count_inc[CntDropFrame]  = rx_event_i.frame.drop_frame;
  assign count_inc[CntTxSwitch]   = switch_event_i.tx_switch;
  assign count_inc[CntRxSwitch]   = switch_event_i.rx_switch;
  assign count_inc[CntFailSwitch] = switch_event_i.failed;
  assign count_inc[CntUnderrun]   = tx_event_i.underrun;
  assign count_inc[CntDropRow]    = drop_row_i;
  assign count_inc[CntRefused]    = write_refused;

  // One adder per counter. An increment is dropped at the top value, and the
  // CRC counter, which adds up to NumLanes at once, selects the top value on
  // a carry out instead.
  always_comb begin
    for (int i = 0; i < NumCounters; i++) begin
      if (i == CntCrc) begin
        count_d[i] = saturate_add(count_q[i], crc_step);
      end else begin
        count_d[i] = saturate_inc(count_q[i], count_inc[i]);
      end
    end
  end

  // A clear wins over a count in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (cnt_clear) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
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

  assign status_set[StatusLockLost] = |lock_loss_i;
  assign status_set[StatusAlignLost] = deskew_state_i.align_loss;
  assign status_set[StatusMismatch] = rx_event_i.frame.mismatch;
  assign status_set[StatusUnderrun] = tx_event_i.underrun;
  assign status_set[StatusOverflow] = drop_row_i;
  assign status_set[StatusTxSwitch] = switch_event_i.tx_switch;
  assign status_set[StatusRxSwitch] = switch_event_i.rx_switch;
  assign status_set[StatusSwitchFail] = switch_event_i.failed;
  assign status_set[StatusRefused] = write_refused;
  assign status_set[StatusDropFrame] = rx_event_i.frame.drop_frame;

  assign status_clear = (write_exec && (wr_word_q == WordStatus)) ? wdata_q[StatusBits-1:0] : '0;
  assign status_d = (status_q & ~status_clear) | status_set;
  assign irq_enable_d = (write_exec && (wr_word_q == WordIrqEnable))
      ? wdata_q[StatusBits-1:0] : irq_enable_q;

  // The interrupt flop follows STATUS and IRQ_ENABLE one cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q     <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      status_q     <= status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // ===========================================================================
  // Array views
  // ===========================================================================

  // Lanes at or above NumLanes read 0
  logic   [AxiDataWidth-1:0] lane_view[MaxLanes];
  count_t                    bip_view [MaxLanes];
  count_t                    lock_view[MaxLanes];

  for (genvar lane = 0; lane < MaxLanes; lane++) begin : g_view
    if (lane < NumLanes) begin : g_used
      logic [SkewWidth-1:0] skew;
      logic [SkewShown-1:0] skew_shown;

      assign skew = deskew_state_i.skew[lane];

      if (SkewWidth > SkewShown) begin : g_saturate
        assign skew_shown = (|skew[SkewWidth-1:SkewShown]) ? '1 : skew[SkewShown-1:0];
      end else begin : g_extend
        assign skew_shown = SkewShown'(skew);
      end

      always_comb begin
        lane_view[lane]                            = '0;
        lane_view[lane][LockWidth-1:0]             = lane_status_i[lane].state;
        lane_view[lane][LaneValidBit]              = lane_status_i[lane].number_valid;
        lane_view[lane][LaneNumShift+:NumberWidth] = lane_status_i[lane].number;
        lane_view[lane][LaneOffShift+:OffsetWidth] = lane_status_i[lane].offset;
        lane_view[lane][LaneSkewShift+:SkewShown]  = skew_shown;
      end

      assign bip_view[lane]  = count_q[CntBip+lane];
      assign lock_view[lane] = count_q[CntLock+lane];
    end else begin : g_absent
      assign lane_view[lane] = '0;
      assign bip_view[lane]  = '0;
      assign lock_view[lane] = '0;
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  logic [AxiDataWidth-1:0] rd_value;
  logic [ CntIdxWidth-1:0] rd_count;

  assign rd_count = CntIdxWidth'(CntCrc) + CntIdxWidth'(rd_word_q - WordCrcErrors);

  always_comb begin
    rd_value = '0;
    if (in_array(rd_word_q, WordModeTable)) begin
      rd_value[RowsWidth-1:0] = table_q[ModeWidth'(array_index(rd_word_q, WordModeTable))];
    end else if (in_array(rd_word_q, WordLaneStatus)) begin
      rd_value = lane_view[array_index(rd_word_q, WordLaneStatus)];
    end else if (in_array(rd_word_q, WordBipErrors)) begin
      rd_value[CounterWidth-1:0] = bip_view[array_index(rd_word_q, WordBipErrors)];
    end else if (in_array(rd_word_q, WordLockLosses)) begin
      rd_value[CounterWidth-1:0] = lock_view[array_index(rd_word_q, WordLockLosses)];
    end else if (rd_word_q >= WordCrcErrors && rd_word_q <= WordRefused) begin
      rd_value[CounterWidth-1:0] = count_q[rd_count];
    end else begin
      unique case (rd_word_q)
        WordId:        rd_value = IdValue;
        WordCap:       rd_value = CapValue;
        WordCtrl: begin
          rd_value[CtrlTxEnable] = ctrl_q.tx_enable;
          rd_value[CtrlRxEnable] = ctrl_q.rx_enable;
          rd_value[CtrlAllRows]  = ctrl_q.all_rows;
        end
        WordStartMode: rd_value[ModeWidth-1:0] = ctrl_q.start_mode;
        WordSwitchCfg: begin
          rd_value[CdWidth-1:0]                = ctrl_q.countdown;
          rd_value[TimeoutShift+:TimeoutWidth] = ctrl_q.timeout;
        end
        WordStatus:    rd_value[StatusBits-1:0] = status_q;
        WordIrqEnable: rd_value[StatusBits-1:0] = irq_enable_q;
        WordTxState: begin
          rd_value[ModeWidth-1:0]             = switch_state_i.tx_mode;
          rd_value[TxStateShift+:SwitchWidth] = switch_state_i.state;
          rd_value[TxReqModeShift+:ModeWidth] = switch_state_i.req_mode;
          rd_value[TxReqIdBit]                = switch_state_i.req_id;
          rd_value[TxCdShift+:CdWidth]        = switch_state_i.cd;
          rd_value[TxAnsweredBit]             = switch_state_i.answered;
        end
        WordRxState: begin
          rd_value[ModeWidth-1:0]            = rx_mode_i.mode;
          rd_value[RxValidBit]               = rx_mode_i.valid;
          rd_value[RxAlignedBit]             = deskew_state_i.aligned;
          rd_value[RxSchedShift+:ModeWidth]  = switch_state_i.sched_mode;
          rd_value[RxSchedBit]               = switch_state_i.sched_valid;
          rd_value[RxAcceptShift+:ModeWidth] = switch_state_i.accept_mode;
          rd_value[RxAcceptBit]              = switch_state_i.accept_valid;
          rd_value[RxAnswerShift+:AckWidth]  = switch_state_i.answer;
        end
        WordProtect:   rd_value[NumModes-1:0] = protect;
        default:       rd_value = '0;
      endcase
    end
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
        bresp_q  <= (wr_mapped && !write_refused) ? RespOkay : RespSlverr;
      end else if (b_fire) begin
        bvalid_q <= 1'b0;
      end
      if (read_exec) begin
        rvalid_q <= 1'b1;
        rresp_q  <= (rd_word_q <= WordRefused) ? RespOkay : RespSlverr;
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

  a_aw_ready_when_free :
  assert property (disable iff (!rst_ni) awready_q |-> !aw_have_q);

  a_w_ready_when_free :
  assert property (disable iff (!rst_ni) wready_q |-> !w_have_q);

  a_ar_ready_when_free :
  assert property (disable iff (!rst_ni) arready_q |-> !ar_have_q);

  a_one_serve :
  assert property (disable iff (!rst_ni) !(write_exec && read_exec));

  a_b_after_serve :
  assert property (disable iff (!rst_ni) $rose(bvalid_q) |-> $past(write_exec));

  a_r_after_serve :
  assert property (disable iff (!rst_ni) $rose(rvalid_q) |-> $past(read_exec));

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

  a_switch_cmd_legal :
  assert property (disable iff (!rst_ni) switch_cmd_o.start |-> ctrl_q.tx_enable
      && switch_state_i.state == SwitchIdle && switch_cmd_o.rows != '0
      && switch_cmd_o.mode != switch_state_i.tx_mode);

  a_tx_enable_loaded :
  assert property (disable iff (!rst_ni) write_ok && wr_word_q == WordCtrl
      && wdata_q[CtrlTxEnable] && !ctrl_q.tx_enable |-> table_q[ctrl_q.start_mode] != '0);

  a_switch_cfg_nonzero :
  assert property (disable iff (!rst_ni) ctrl_q.countdown != '0 && ctrl_q.timeout != '0);

  a_irq_follows_status :
  assert property (disable iff (!rst_ni)
      $past(rst_ni) |-> irq_o == $past(|(status_q & irq_enable_q)));

  for (genvar b = 0; b < StatusBits; b++) begin : g_status_checks
    a_status_set_wins :
    assert property (disable iff (!rst_ni) status_set[b] |=> status_q[b]);
  end

  for (genvar m = 0; m < NumModes; m++) begin : g_table_checks
    a_protected_entry_held :
    assert property (disable iff (!rst_ni) protect[m] |=> $stable(table_q[m]));

    a_entry_in_range :
    assert property (disable iff (!rst_ni) table_q[m] <= MaxRows);
  end

  for (genvar i = 0; i < NumCounters; i++) begin : g_counter_checks
    a_counter_never_wraps :
    assert property (disable iff (!rst_ni) !cnt_clear |=> count_q[i] >= $past(count_q[i]));

    a_counter_cleared :
    assert property (disable iff (!rst_ni) cnt_clear |=> count_q[i] == '0);
  end
`endif

endmodule
