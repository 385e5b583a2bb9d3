// -----------------------------------------------------------------------------
// kvr_csr_bus.sv : AXI4-Lite access, refusals, register reads and memory requests
// -----------------------------------------------------------------------------

module kvr_csr_bus
  import kvr_pkg::*;
#(
    parameter  kvr_cfg_t    Cfg             = KvrDefaultCfg,
    parameter  type         axil_req_t      = kvr_axil_req_t,
    parameter  type         axil_rsp_t      = kvr_axil_rsp_t,
    parameter  type         edge_host_req_t = logic,
    parameter  type         edge_host_rsp_t = logic,
    parameter  type         wt_host_req_t   = logic,
    parameter  type         wt_host_rsp_t   = logic,
    localparam int unsigned NumProfiles     = Cfg.Profiles,
    localparam int unsigned EdgeWidth       = edge_w(Cfg),
    localparam int unsigned FillWidth       = $clog2(Cfg.QueueDepth + 1)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // wstrb is ignored because every write is a full word
    /* verilator lint_off UNUSEDSIGNAL */
    input  axil_req_t               axil_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output axil_rsp_t               axil_rsp_o,
    output edge_host_req_t          edge_req_o,
    input  edge_host_rsp_t          edge_rsp_i,
    output wt_host_req_t            wt_req_o,
    input  wt_host_rsp_t            wt_rsp_i,
    input  logic [             2:0] busy_i,

    output logic [AxiDataWidth-1:0] wdata_o,
    output logic [ NumProfiles-1:0] prof_select_o,
    output logic [   ProfWidth-1:0] prof_index_o,
    output logic [             2:0] prof_field_o,
    output logic [   EdgeWidth-1:0] edge_index_o,
    output logic                    prof_write_o,
    output logic                    prof_valid_ok_o,
    input  logic                    prof_valid_ok_i,
    input  logic                    prof_in_use_i,
    input  logic                    edge_in_use_i,
    output logic                    write_refuse_o,
    input  logic [AxiDataWidth-1:0] prof_rdata_i,
    input  logic [ NumProfiles-1:0] prof_valid_i,

    output logic                    submit_o,
    output kvr_job_t                submit_job_o,
    output logic                    submit_refuse_o,
    input  logic [   FillWidth-1:0] queue_count_i,

    output logic                    counters_clear_o,
    output logic [     IrqBits-1:0] irq_clear_o,
    output logic                    irq_enable_write_o,
    input  logic [AxiDataWidth-1:0] counters_i        [NumCounters],
    input  logic [     IrqBits-1:0] irq_status_i,
    input  logic [     IrqBits-1:0] irq_enable_i
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned ColWidth   = col_w(Cfg);
  localparam int unsigned ShiftWidth = shift_w(Cfg);
  localparam int unsigned PosWidth   = pos_w(Cfg);
  localparam int unsigned IterWidth  = iter_w(Cfg);
  localparam int unsigned WordWidth  = AxiAddrWidth - 2;
  localparam int unsigned WdataWidth = 26;

  localparam logic [FillWidth-1:0] FillFull = FillWidth'(Cfg.QueueDepth);

  // Register word indices below 0x40
  localparam logic [3:0] WordId           = 4'(RegId >> 2);
  localparam logic [3:0] WordCap          = 4'(RegCap >> 2);
  localparam logic [3:0] WordCtrl         = 4'(RegCtrl >> 2);
  localparam logic [3:0] WordStatus       = 4'(RegStatus >> 2);
  localparam logic [3:0] WordJobSubmit    = 4'(RegJobSubmit >> 2);
  localparam logic [3:0] WordQueueStatus  = 4'(RegQueueStatus >> 2);
  localparam logic [3:0] WordIrqStatus    = 4'(RegIrqStatus >> 2);
  localparam logic [3:0] WordIrqEnable    = 4'(RegIrqEnable >> 2);
  localparam logic [3:0] WordCntDone      = 4'(RegCntDone >> 2);
  localparam logic [3:0] WordCntConv      = 4'(RegCntConv >> 2);
  localparam logic [3:0] WordCntWrRefuse  = 4'(RegCntWrRefuse >> 2);
  localparam logic [3:0] WordCntSubRefuse = 4'(RegCntSubRefuse >> 2);
  localparam logic [3:0] WordCntLenErr    = 4'(RegCntLenErr >> 2);
  localparam logic [3:0] WordCntProfErr   = 4'(RegCntProfErr >> 2);

  localparam logic [2:0] FieldValid = 3'(ProfValid >> 2);

  // Window bounds in words
  localparam logic [WordWidth-1:0] ProfWordBase = RegProfBase[AxiAddrWidth-1:2];
  localparam logic [WordWidth-1:0] ProfWordEnd  = ProfWordBase + WordWidth'(NumProfiles * 8);
  localparam logic [WordWidth-1:0] EdgeWordBase = RegEdgeBase[AxiAddrWidth-1:2];
  localparam logic [WordWidth-1:0] EdgeWordEnd  = EdgeWordBase + WordWidth'(Cfg.MaxEdges);
  localparam logic [WordWidth-1:0] WtWordBase   = RegWeightBase[AxiAddrWidth-1:2];

  typedef enum logic [2:0] {
    StIdle,
    StDecode,
    StExec,
    StWait,
    StResp
  } state_e;

  typedef enum logic [2:0] {
    RegionReg,
    RegionProf,
    RegionEdge,
    RegionWeight,
    RegionNone
  } region_e;

  // ===========================================================================
  // State
  // ===========================================================================

  state_e                            state_q;
  state_e                            state_d;
  logic                              aw_have_q;
  logic                              aw_have_d;
  logic                              w_have_q;
  logic                              w_have_d;
  logic                              ar_have_q;
  logic                              ar_have_d;
  logic                              awready_q;
  logic                              wready_q;
  logic                              arready_q;
  logic           [AxiAddrWidth-1:0] awaddr_q;
  logic           [AxiAddrWidth-1:0] araddr_q;
  logic           [  WdataWidth-1:0] wdata_q;
  logic                              is_write_q;

  logic                              locked_q;
  logic                              valid_ok_q;
  logic                              submit_ok_q;

  logic                              bvalid_q;
  logic                              rvalid_q;
  logic           [             1:0] resp_q;
  logic           [AxiDataWidth-1:0] rdata_q;

  logic                              edge_valid_q;
  logic                              wt_valid_q;
  edge_host_req_t                    edge_req_q;
  wt_host_req_t                      wt_req_q;

  // ===========================================================================
  // Address capture
  // ===========================================================================

  logic                              aw_fire;
  logic                              w_fire;
  logic                              ar_fire;
  logic                              b_fire;
  logic                              r_fire;
  logic                              aw_clk;
  logic                              w_clk;
  logic                              ar_clk;

  assign aw_fire = axil_req_i.awvalid && awready_q;
  assign w_fire  = axil_req_i.wvalid && wready_q;
  assign ar_fire = axil_req_i.arvalid && arready_q;
  assign b_fire  = bvalid_q && axil_req_i.bready;
  assign r_fire  = rvalid_q && axil_req_i.rready;

  kvr_icg u_aw_icg (
      .clk_i    (clk_i),
      .en_i     (aw_fire),
      .test_en_i(1'b0),
      .clk_o    (aw_clk)
  );

  kvr_icg u_w_icg (
      .clk_i    (clk_i),
      .en_i     (w_fire),
      .test_en_i(1'b0),
      .clk_o    (w_clk)
  );

  kvr_icg u_ar_icg (
      .clk_i    (clk_i),
      .en_i     (ar_fire),
      .test_en_i(1'b0),
      .clk_o    (ar_clk)
  );

  // The profile field of each address is also kept one-hot for the
  // descriptor select
  logic [NumProfiles-1:0] aw_prof_q;
  logic [NumProfiles-1:0] ar_prof_q;

  always_ff @(posedge aw_clk) begin
    awaddr_q  <= axil_req_i.awaddr;
    aw_prof_q <= NumProfiles'(1) << axil_req_i.awaddr[5+:ProfWidth];
  end

  always_ff @(posedge w_clk) begin
    wdata_q <= axil_req_i.wdata[WdataWidth-1:0];
  end

  always_ff @(posedge ar_clk) begin
    araddr_q  <= axil_req_i.araddr;
    ar_prof_q <= NumProfiles'(1) << axil_req_i.araddr[5+:ProfWidth];
  end

  // ===========================================================================
  // Address decode
  // ===========================================================================

  // The captured address and direction hold from the decode cycle to the
  // response, so the execute and wait cycles decode them again instead of
  // keeping registered copies.
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [AxiAddrWidth-1:0] decode_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [   WordWidth-1:0] decode_word;
  region_e                    decode_region;
  logic    [             3:0] decode_reg;
  logic    [             2:0] decode_field;
  logic    [   EdgeWidth-1:0] decode_edge;
  logic    [   IterWidth-1:0] decode_iter;
  logic                       decode_submit_ok;
  kvr_job_t                   submit_job;

  assign decode_addr  = is_write_q ? awaddr_q : araddr_q;
  assign decode_word  = decode_addr[AxiAddrWidth-1:2];
  assign decode_reg   = decode_addr[5:2];
  assign decode_field = decode_addr[4:2];
  assign decode_edge  = decode_addr[2+:EdgeWidth];
  assign decode_iter  = decode_addr[2+EdgeWidth+:IterWidth];

  always_comb begin
    decode_region = RegionNone;
    if (decode_word <= WordWidth'(WordCntProfErr)) begin
      decode_region = RegionReg;
    end else if (decode_word >= ProfWordBase && decode_word < ProfWordEnd) begin
      if (decode_field <= FieldValid) begin
        decode_region = RegionProf;
      end
    end else if (decode_word >= EdgeWordBase && decode_word < EdgeWordEnd) begin
      decode_region = RegionEdge;
    end else if (decode_word >= WtWordBase) begin
      decode_region = RegionWeight;
    end
  end

  assign submit_job.tag     = wdata_q[15:0];
  assign submit_job.profile = wdata_q[18:16];
  assign submit_job.et_en   = wdata_q[19];
  assign submit_job.cap     = wdata_q[25:20];

  assign decode_submit_ok = (queue_count_i != FillFull)
      && prof_valid_i[submit_job.profile]
      && (submit_job.cap != '0)
      && (submit_job.cap <= CapWidth'(Cfg.MaxIter));

  // Checks that depend on the queue and the profile table are taken in the
  // decode cycle
  logic decode_clk;

  kvr_icg u_decode_icg (
      .clk_i    (clk_i),
      .en_i     (state_q == StDecode),
      .test_en_i(1'b0),
      .clk_o    (decode_clk)
  );

  always_ff @(posedge decode_clk) begin
    valid_ok_q  <= prof_valid_ok_i;
    submit_ok_q <= decode_submit_ok;
    if (decode_region == RegionProf) begin
      locked_q <= prof_in_use_i;
    end else begin
      locked_q <= edge_in_use_i;
    end
  end

  // Profile table
  assign wdata_o       = AxiDataWidth'(wdata_q);
  assign prof_select_o = is_write_q ? aw_prof_q : ar_prof_q;
  assign prof_index_o  = decode_addr[5+:ProfWidth];
  assign prof_field_o  = decode_field;
  assign edge_index_o  = decode_edge;

  // ===========================================================================
  // Register read data
  // ===========================================================================

  logic [AxiDataWidth-1:0] reg_rdata;
  logic [AxiDataWidth-1:0] edge_rdata;
  logic [AxiDataWidth-1:0] wt_rdata;

  always_comb begin
    reg_rdata = '0;
    unique case (decode_reg)
      WordId:           reg_rdata = KvrIdValue;
      WordCap: begin
        reg_rdata[15:0]  = 16'(Cfg.ZMax);
        reg_rdata[19:16] = 4'(Cfg.AppWidth);
        reg_rdata[23:20] = 4'(Cfg.WeightWidth);
        reg_rdata[31:24] = 8'(Cfg.QueueDepth);
      end
      WordStatus:       reg_rdata[3:0] = {busy_i, queue_count_i != '0};
      WordQueueStatus: begin
        reg_rdata[3:0] = 4'(queue_count_i);
        reg_rdata[8]   = queue_count_i == FillFull;
        reg_rdata[9]   = queue_count_i == '0;
      end
      WordIrqStatus:    reg_rdata[IrqBits-1:0] = irq_status_i;
      WordIrqEnable:    reg_rdata[IrqBits-1:0] = irq_enable_i;
      WordCntDone:      reg_rdata = counters_i[CntDone];
      WordCntConv:      reg_rdata = counters_i[CntConv];
      WordCntWrRefuse:  reg_rdata = counters_i[CntWrRefuse];
      WordCntSubRefuse: reg_rdata = counters_i[CntSubRefuse];
      WordCntLenErr:    reg_rdata = counters_i[CntLenErr];
      WordCntProfErr:   reg_rdata = counters_i[CntProfErr];
      default:          reg_rdata = '0;
    endcase
  end

  always_comb begin
    edge_rdata                    = '0;
    edge_rdata[ColWidth-1:0]      = edge_rsp_i.entry.col;
    edge_rdata[8+:ShiftWidth]     = edge_rsp_i.entry.shift;
    edge_rdata[16+:PosWidth]      = edge_rsp_i.entry.worder;
    edge_rdata[24]                = edge_rsp_i.entry.last;
    wt_rdata                      = '0;
    wt_rdata[Cfg.WeightWidth-1:0] = wt_rsp_i.wt.weight;
    wt_rdata[8+:Cfg.OffsetWidth]  = wt_rsp_i.wt.offset;
  end

  // ===========================================================================
  // Transaction sequencer
  // ===========================================================================

  logic exec_write;
  logic exec_reg_write;
  logic exec_prof_write;
  logic exec_refused;
  logic submit_accept;
  logic submit_refuse;
  logic write_refuse;
  logic ram_start;
  logic ram_done;

  assign exec_write      = (state_q == StExec) && is_write_q;
  assign exec_reg_write  = exec_write && (decode_region == RegionReg);
  assign exec_prof_write = exec_write && (decode_region == RegionProf) && !locked_q;

  assign submit_accept      = exec_reg_write && (decode_reg == WordJobSubmit) && submit_ok_q;
  assign submit_refuse      = exec_reg_write && (decode_reg == WordJobSubmit) && !submit_ok_q;
  assign counters_clear_o   = exec_reg_write && (decode_reg == WordCtrl) && wdata_q[0];
  assign irq_enable_write_o = exec_reg_write && (decode_reg == WordIrqEnable);
  assign irq_clear_o        = (exec_reg_write && (decode_reg == WordIrqStatus))
      ? wdata_q[IrqBits-1:0] : '0;

  assign submit_o        = submit_accept;
  assign submit_job_o    = submit_job;
  assign submit_refuse_o = submit_refuse;

  // Refused writes to a locked region or a failing set-valid
  always_comb begin
    write_refuse = 1'b0;
    if (exec_write && (decode_region inside {RegionProf, RegionEdge, RegionWeight})
        && locked_q) begin
      write_refuse = 1'b1;
    end
    if (exec_prof_write && (decode_field == FieldValid) && wdata_q[0] && !valid_ok_q) begin
      write_refuse = 1'b1;
    end
  end

  assign prof_write_o    = exec_prof_write;
  assign prof_valid_ok_o = valid_ok_q;
  assign write_refuse_o  = write_refuse;

  assign exec_refused = write_refuse || submit_refuse
      || ((state_q == StExec) && (decode_region == RegionNone));
  assign ram_start = (state_q == StExec) && !exec_refused
      && (decode_region inside {RegionEdge, RegionWeight});
  assign ram_done = (edge_valid_q && edge_rsp_i.valid) || (wt_valid_q && wt_rsp_i.valid);

  always_comb begin
    state_d   = state_q;
    aw_have_d = aw_have_q || aw_fire;
    w_have_d  = w_have_q || w_fire;
    ar_have_d = ar_have_q || ar_fire;

    unique case (state_q)
      StIdle: begin
        if ((aw_have_q && w_have_q) || (ar_have_q && !aw_have_q && !w_have_q)) begin
          state_d = StDecode;
        end
      end
      StDecode: state_d = StExec;
      StExec:   state_d = ram_start ? StWait : StResp;
      StWait:   state_d = ram_done ? StResp : StWait;
      StResp: begin
        if (b_fire) begin
          aw_have_d = 1'b0;
          w_have_d  = 1'b0;
          state_d   = StIdle;
        end
        if (r_fire) begin
          ar_have_d = 1'b0;
          state_d   = StIdle;
        end
      end
      default:  state_d = StIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= StIdle;
      aw_have_q  <= 1'b0;
      w_have_q   <= 1'b0;
      ar_have_q  <= 1'b0;
      awready_q  <= 1'b0;
      wready_q   <= 1'b0;
      arready_q  <= 1'b0;
      is_write_q <= 1'b0;
    end else begin
      state_q   <= state_d;
      aw_have_q <= aw_have_d;
      w_have_q  <= w_have_d;
      ar_have_q <= ar_have_d;
      awready_q <= (state_d == StIdle) && !aw_have_d;
      wready_q  <= (state_d == StIdle) && !w_have_d;
      arready_q <= (state_d == StIdle) && !ar_have_d && !aw_have_d && !w_have_d;
      if (state_q == StIdle) begin
        is_write_q <= aw_have_q && w_have_q;
      end
    end
  end

  // ===========================================================================
  // Responses
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bvalid_q <= 1'b0;
      rvalid_q <= 1'b0;
      resp_q   <= RespOkay;
    end else begin
      if (b_fire) begin
        bvalid_q <= 1'b0;
      end
      if (r_fire) begin
        rvalid_q <= 1'b0;
      end
      if (((state_q == StExec) && !ram_start) || ((state_q == StWait) && ram_done)) begin
        bvalid_q <= is_write_q;
        rvalid_q <= !is_write_q;
        resp_q   <= (state_q == StExec && exec_refused) ? RespSlvErr : RespOkay;
      end
    end
  end

  logic rdata_clk;

  kvr_icg u_rdata_icg (
      .clk_i    (clk_i),
      .en_i     ((state_q == StExec) || (state_q == StWait)),
      .test_en_i(1'b0),
      .clk_o    (rdata_clk)
  );

  always_ff @(posedge rdata_clk) begin
    if (state_q == StExec) begin
      unique case (decode_region)
        RegionReg:  rdata_q <= reg_rdata;
        RegionProf: rdata_q <= prof_rdata_i;
        default:    rdata_q <= '0;
      endcase
    end else if (edge_valid_q) begin
      rdata_q <= edge_rdata;
    end else begin
      rdata_q <= wt_rdata;
    end
  end

  always_comb begin
    axil_rsp_o         = '0;
    axil_rsp_o.awready = awready_q;
    axil_rsp_o.wready  = wready_q;
    axil_rsp_o.bvalid  = bvalid_q;
    axil_rsp_o.bresp   = resp_q;
    axil_rsp_o.arready = arready_q;
    axil_rsp_o.rvalid  = rvalid_q;
    axil_rsp_o.rresp   = resp_q;
    axil_rsp_o.rdata   = rdata_q;
  end

  // ===========================================================================
  // Edge table and weight memory requests
  // ===========================================================================

  logic edge_start;
  logic wt_start;
  logic edge_clk;
  logic wt_clk;

  assign edge_start = ram_start && (decode_region == RegionEdge);
  assign wt_start   = ram_start && (decode_region == RegionWeight);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_valid_q <= 1'b0;
      wt_valid_q   <= 1'b0;
    end else begin
      if (edge_valid_q && edge_rsp_i.valid) begin
        edge_valid_q <= 1'b0;
      end
      if (wt_valid_q && wt_rsp_i.valid) begin
        wt_valid_q <= 1'b0;
      end
      if (edge_start) begin
        edge_valid_q <= 1'b1;
      end
      if (wt_start) begin
        wt_valid_q <= 1'b1;
      end
    end
  end

  kvr_icg u_edge_icg (
      .clk_i    (clk_i),
      .en_i     (edge_start),
      .test_en_i(1'b0),
      .clk_o    (edge_clk)
  );

  kvr_icg u_wt_icg (
      .clk_i    (clk_i),
      .en_i     (wt_start),
      .test_en_i(1'b0),
      .clk_o    (wt_clk)
  );

  // The valid bits of the gated copies stay 0 and are replaced below
  always_ff @(posedge edge_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_req_q <= '0;
    end else begin
      edge_req_q.valid        <= 1'b0;
      edge_req_q.write        <= is_write_q;
      edge_req_q.edge_index   <= decode_edge;
      edge_req_q.entry.col    <= wdata_q[ColWidth-1:0];
      edge_req_q.entry.shift  <= wdata_q[8+:ShiftWidth];
      edge_req_q.entry.worder <= wdata_q[16+:PosWidth];
      edge_req_q.entry.last   <= wdata_q[24];
    end
  end

  always_ff @(posedge wt_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wt_req_q <= '0;
    end else begin
      wt_req_q.valid      <= 1'b0;
      wt_req_q.write      <= is_write_q;
      wt_req_q.iter       <= decode_iter;
      wt_req_q.edge_index <= decode_edge;
      wt_req_q.wt.weight  <= wdata_q[Cfg.WeightWidth-1:0];
      wt_req_q.wt.offset  <= wdata_q[8+:Cfg.OffsetWidth];
    end
  end

  always_comb begin
    edge_req_o       = edge_req_q;
    edge_req_o.valid = edge_valid_q;
    wt_req_o         = wt_req_q;
    wt_req_o.valid   = wt_valid_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); assert_b_hold :
  assert property (bvalid_q && !axil_req_i.bready |=> bvalid_q && $stable(resp_q));
  assert_r_hold :
  assert property (rvalid_q && !axil_req_i.rready |=> rvalid_q && $stable(
      resp_q
  ) && $stable(
      rdata_q
  ));
  assert_one_response :
  assert property (!(bvalid_q && rvalid_q));
  assert_edge_hold :
  assert property (edge_req_o.valid && !edge_rsp_i.valid |=> edge_req_o.valid && $stable(
      edge_req_o
  ));
  assert_wt_hold :
  assert property (wt_req_o.valid && !wt_rsp_i.valid |=> wt_req_o.valid && $stable(wt_req_o));
  assert_edge_rsp_expected :
  assert property (edge_rsp_i.valid |-> edge_req_o.valid);
  assert_wt_rsp_expected :
  assert property (wt_rsp_i.valid |-> wt_req_o.valid);
  assert_one_ram_request :
  assert property (!(edge_req_o.valid && wt_req_o.valid));
`endif

endmodule
