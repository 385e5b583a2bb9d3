// -----------------------------------------------------------------------------
// kvr_csr.sv : host registers, job queue and interrupt
// -----------------------------------------------------------------------------

module kvr_csr
  import kvr_pkg::*;
#(
    parameter kvr_cfg_t Cfg             = KvrDefaultCfg,
    parameter type      axil_req_t      = kvr_axil_req_t,
    parameter type      axil_rsp_t      = kvr_axil_rsp_t,
    parameter type      edge_host_req_t = logic,
    parameter type      edge_host_rsp_t = logic,
    parameter type      wt_host_req_t   = logic,
    parameter type      wt_host_rsp_t   = logic,
    parameter type      frame_t         = logic,
    parameter type      retire_t        = logic
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    // wstrb is ignored because every write is a full word
    /* verilator lint_off UNUSEDSIGNAL */
    input  axil_req_t            axil_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output axil_rsp_t            axil_rsp_o,
    output edge_host_req_t       edge_req_o,
    input  edge_host_rsp_t       edge_rsp_i,
    output wt_host_req_t         wt_req_o,
    input  wt_host_rsp_t         wt_rsp_i,
    output logic                 job_valid_o,
    output frame_t               job_o,
    input  logic                 job_ready_i,
    input  retire_t              retire_i,
    input  logic           [2:0] busy_i,
    output logic                 irq_o
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned Depth       = Cfg.QueueDepth;
  localparam int unsigned PtrWidth    = $clog2(Depth);
  localparam int unsigned FillWidth   = $clog2(Depth + 1);
  localparam int unsigned NumProfiles = Cfg.Profiles;
  localparam int unsigned ColWidth    = col_w(Cfg);
  localparam int unsigned ShiftWidth  = shift_w(Cfg);
  localparam int unsigned PosWidth    = pos_w(Cfg);
  localparam int unsigned EdgeWidth   = edge_w(Cfg);
  localparam int unsigned IterWidth   = iter_w(Cfg);
  localparam int unsigned EndWidth    = CountWidth + 1;
  localparam int unsigned WordWidth   = AxiAddrWidth - 2;
  localparam int unsigned WdataWidth  = 26;

  localparam logic [FillWidth-1:0] FillFull = FillWidth'(Depth);

  // Status counters in register order
  localparam int unsigned NumCounters  = 6;
  localparam int unsigned CntDone      = 0;
  localparam int unsigned CntConv      = 1;
  localparam int unsigned CntWrRefuse  = 2;
  localparam int unsigned CntSubRefuse = 3;
  localparam int unsigned CntLenErr    = 4;
  localparam int unsigned CntProfErr   = 5;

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

  localparam logic [2:0] FieldZ         = 3'(ProfZ >> 2);
  localparam logic [2:0] FieldLayers    = 3'(ProfLayers >> 2);
  localparam logic [2:0] FieldCols      = 3'(ProfCols >> 2);
  localparam logic [2:0] FieldInfoCols  = 3'(ProfInfoCols >> 2);
  localparam logic [2:0] FieldEdgeBase  = 3'(ProfEdgeBase >> 2);
  localparam logic [2:0] FieldEdgeCount = 3'(ProfEdgeCount >> 2);
  localparam logic [2:0] FieldValid     = 3'(ProfValid >> 2);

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

  // A descriptor holds the end of its edge range instead of the count, so the
  // in-use check needs no adder per profile. The count is the difference.
  typedef struct packed {
    logic [ZFieldWidth-1:0] z;
    logic [LayersWidth-1:0] layers;
    logic [ColsWidth-1:0]   cols;
    logic [ColsWidth-1:0]   info_cols;
    logic [BaseWidth-1:0]   edge_base;
    logic [EndWidth-1:0]    edge_end;
    logic                   valid;
  } held_prof_t;

  function automatic kvr_prof_t unpack_prof(held_prof_t held);
    kvr_prof_t prof;
    prof.z          = held.z;
    prof.layers     = held.layers;
    prof.cols       = held.cols;
    prof.info_cols  = held.info_cols;
    prof.edge_base  = held.edge_base;
    prof.edge_count = CountWidth'(held.edge_end - EndWidth'(held.edge_base));
    prof.valid      = held.valid;
    return prof;
  endfunction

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

  held_prof_t                        prof         [NumProfiles];
  kvr_job_t                          job_q        [      Depth];
  logic           [       Depth-1:0] occupied_q;
  logic           [    PtrWidth-1:0] head_q;
  logic           [    PtrWidth-1:0] tail_q;
  logic           [    PtrWidth-1:0] offer_q;
  logic           [   FillWidth-1:0] count_q;
  logic           [   FillWidth-1:0] unsent_q;

  logic           [AxiDataWidth-1:0] cnt_q        [NumCounters];
  logic           [     IrqBits-1:0] irq_status_q;
  logic           [     IrqBits-1:0] irq_enable_q;
  logic                              irq_q;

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
  // In-use profiles and edge ranges
  // ===========================================================================

  logic [NumProfiles-1:0] in_use;
  logic [NumProfiles-1:0] prof_has_edge;
  logic [  EdgeWidth-1:0] decode_edge;

  always_comb begin
    in_use = '0;
    for (int i = 0; i < Depth; i++) begin
      if (occupied_q[i]) begin
        in_use[job_q[i].profile] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumProfiles; p++) begin
      prof_has_edge[p] = (decode_edge >= prof[p].edge_base)
          && (EndWidth'(decode_edge) < prof[p].edge_end);
    end
  end

  // ===========================================================================
  // Address decode
  // ===========================================================================

  // The captured address and direction hold from the decode cycle to the
  // response, so the execute and wait cycles decode them again instead of
  // keeping registered copies.
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [AxiAddrWidth-1:0] decode_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [   WordWidth-1:0] decode_word;
  region_e                      decode_region;
  logic      [             3:0] decode_reg;
  logic      [   ProfWidth-1:0] decode_prof_sel;
  logic      [             2:0] decode_field;
  logic      [   IterWidth-1:0] decode_iter;
  held_prof_t                   decode_held;
  kvr_prof_t                    decode_prof;
  logic                         decode_valid_ok;
  logic                         decode_submit_ok;
  kvr_job_t                     submit_job;

  assign decode_addr     = is_write_q ? awaddr_q : araddr_q;
  assign decode_word     = decode_addr[AxiAddrWidth-1:2];
  assign decode_reg      = decode_addr[5:2];
  assign decode_prof_sel = decode_addr[5+:ProfWidth];
  assign decode_field    = decode_addr[4:2];
  assign decode_edge     = decode_addr[2+:EdgeWidth];
  assign decode_iter     = decode_addr[2+EdgeWidth+:IterWidth];

  always_comb begin
    logic [NumProfiles-1:0] select;
    select      = is_write_q ? aw_prof_q : ar_prof_q;
    decode_held = '0;
    for (int p = 0; p < NumProfiles; p++) begin
      if (select[p]) begin
        decode_held = decode_held | prof[p];
      end
    end
  end

  assign decode_prof = unpack_prof(decode_held);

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

  // Set-valid checks of the addressed profile
  always_comb begin
    decode_valid_ok = (decode_prof.z[2:0] == 3'd0)
        && (decode_prof.z >= ZFieldWidth'(16))
        && (decode_prof.z <= ZFieldWidth'(Cfg.ZMax))
        && (decode_prof.layers != '0)
        && (decode_prof.layers <= LayersWidth'(Cfg.MaxLayers))
        && (decode_prof.cols != '0)
        && (decode_prof.cols <= ColsWidth'(Cfg.MaxCols))
        && (decode_prof.info_cols != '0)
        && (decode_prof.info_cols <= decode_prof.cols)
        && (decode_prof.edge_count != '0)
        && (decode_held.edge_end <= EndWidth'(Cfg.MaxEdges));
  end

  assign submit_job.tag     = wdata_q[15:0];
  assign submit_job.profile = wdata_q[18:16];
  assign submit_job.et_en   = wdata_q[19];
  assign submit_job.cap     = wdata_q[25:20];

  assign decode_submit_ok = (count_q != FillFull)
      && prof[submit_job.profile].valid
      && (submit_job.cap != '0)
      && (submit_job.cap <= CapWidth'(Cfg.MaxIter));

  // Checks that depend on the queue are taken in the decode cycle
  logic decode_clk;

  kvr_icg u_decode_icg (
      .clk_i    (clk_i),
      .en_i     (state_q == StDecode),
      .test_en_i(1'b0),
      .clk_o    (decode_clk)
  );

  always_ff @(posedge decode_clk) begin
    valid_ok_q  <= decode_valid_ok;
    submit_ok_q <= decode_submit_ok;
    if (decode_region == RegionProf) begin
      locked_q <= in_use[decode_prof_sel];
    end else begin
      locked_q <= |(prof_has_edge & in_use);
    end
  end

  // ===========================================================================
  // Register read data
  // ===========================================================================

  logic [AxiDataWidth-1:0] reg_rdata;
  logic [AxiDataWidth-1:0] prof_rdata;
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
      WordStatus:       reg_rdata[3:0] = {busy_i, count_q != '0};
      WordQueueStatus: begin
        reg_rdata[3:0] = 4'(count_q);
        reg_rdata[8]   = count_q == FillFull;
        reg_rdata[9]   = count_q == '0;
      end
      WordIrqStatus:    reg_rdata[IrqBits-1:0] = irq_status_q;
      WordIrqEnable:    reg_rdata[IrqBits-1:0] = irq_enable_q;
      WordCntDone:      reg_rdata = cnt_q[CntDone];
      WordCntConv:      reg_rdata = cnt_q[CntConv];
      WordCntWrRefuse:  reg_rdata = cnt_q[CntWrRefuse];
      WordCntSubRefuse: reg_rdata = cnt_q[CntSubRefuse];
      WordCntLenErr:    reg_rdata = cnt_q[CntLenErr];
      WordCntProfErr:   reg_rdata = cnt_q[CntProfErr];
      default:          reg_rdata = '0;
    endcase
  end

  always_comb begin
    prof_rdata = '0;
    unique case (decode_field)
      FieldZ:         prof_rdata[ZFieldWidth-1:0] = decode_prof.z;
      FieldLayers:    prof_rdata[LayersWidth-1:0] = decode_prof.layers;
      FieldCols:      prof_rdata[ColsWidth-1:0] = decode_prof.cols;
      FieldInfoCols:  prof_rdata[ColsWidth-1:0] = decode_prof.info_cols;
      FieldEdgeBase:  prof_rdata[BaseWidth-1:0] = decode_prof.edge_base;
      FieldEdgeCount: prof_rdata[CountWidth-1:0] = decode_prof.edge_count;
      FieldValid:     prof_rdata[0] = decode_prof.valid;
      default:        prof_rdata = '0;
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

  logic               exec_write;
  logic               exec_reg_write;
  logic               exec_prof_write;
  logic               exec_refused;
  logic               submit_accept;
  logic               submit_refuse;
  logic               write_refuse;
  logic               counters_clear;
  logic [IrqBits-1:0] irq_clear;
  logic               ram_start;
  logic               ram_done;

  assign exec_write      = (state_q == StExec) && is_write_q;
  assign exec_reg_write  = exec_write && (decode_region == RegionReg);
  assign exec_prof_write = exec_write && (decode_region == RegionProf) && !locked_q;

  assign submit_accept  = exec_reg_write && (decode_reg == WordJobSubmit) && submit_ok_q;
  assign submit_refuse  = exec_reg_write && (decode_reg == WordJobSubmit) && !submit_ok_q;
  assign counters_clear = exec_reg_write && (decode_reg == WordCtrl) && wdata_q[0];
  assign irq_clear      = (exec_reg_write && (decode_reg == WordIrqStatus))
      ? wdata_q[IrqBits-1:0] : '0;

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
        RegionProf: rdata_q <= prof_rdata;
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
  // Profile descriptors
  // ===========================================================================

  // The range end follows a write of either the base or the count
  logic [ BaseWidth-1:0] end_base;
  logic [CountWidth-1:0] end_count;
  logic [  EndWidth-1:0] end_wdata;

  assign end_base  = (decode_field == FieldEdgeBase) ? wdata_q[BaseWidth-1:0]
      : decode_prof.edge_base;
  assign end_count = (decode_field == FieldEdgeCount) ? wdata_q[CountWidth-1:0]
      : decode_prof.edge_count;
  assign end_wdata = EndWidth'(end_base) + EndWidth'(end_count);

  // Every field sits behind its own clock gate, and VALID behind one that
  // opens on any accepted write to the profile.
  for (genvar p = 0; p < NumProfiles; p++) begin : gen_prof
    logic                   prof_write;
    logic [FieldValid:0]    field_clk;
    logic [ZFieldWidth-1:0] z_q;
    logic [LayersWidth-1:0] layers_q;
    logic [  ColsWidth-1:0] cols_q;
    logic [  ColsWidth-1:0] info_cols_q;
    logic [  BaseWidth-1:0] edge_base_q;
    logic [   EndWidth-1:0] edge_end_q;
    logic                   valid_q;

    assign prof_write = exec_prof_write && (decode_prof_sel == ProfWidth'(p));

    for (genvar f = 0; f <= FieldValid; f++) begin : gen_field
      logic field_write;

      if (f == FieldValid) begin : g_any
        assign field_write = 1'b1;
      end else if (f == FieldEdgeCount) begin : g_end
        assign field_write = decode_field inside {FieldEdgeBase, FieldEdgeCount};
      end else begin : g_own
        assign field_write = decode_field == 3'(f);
      end

      kvr_icg u_icg (
          .clk_i    (clk_i),
          .en_i     (prof_write && field_write),
          .test_en_i(1'b0),
          .clk_o    (field_clk[f])
      );
    end

    always_ff @(posedge field_clk[FieldZ] or negedge rst_ni) begin
      if (!rst_ni) begin
        z_q <= '0;
      end else begin
        z_q <= wdata_q[ZFieldWidth-1:0];
      end
    end

    always_ff @(posedge field_clk[FieldLayers] or negedge rst_ni) begin
      if (!rst_ni) begin
        layers_q <= '0;
      end else begin
        layers_q <= wdata_q[LayersWidth-1:0];
      end
    end

    always_ff @(posedge field_clk[FieldCols] or negedge rst_ni) begin
      if (!rst_ni) begin
        cols_q <= '0;
      end else begin
        cols_q <= wdata_q[ColsWidth-1:0];
      end
    end

    always_ff @(posedge field_clk[FieldInfoCols] or negedge rst_ni) begin
      if (!rst_ni) begin
        info_cols_q <= '0;
      end else begin
        info_cols_q <= wdata_q[ColsWidth-1:0];
      end
    end

    always_ff @(posedge field_clk[FieldEdgeBase] or negedge rst_ni) begin
      if (!rst_ni) begin
        edge_base_q <= '0;
      end else begin
        edge_base_q <= wdata_q[BaseWidth-1:0];
      end
    end

    always_ff @(posedge field_clk[FieldEdgeCount] or negedge rst_ni) begin
      if (!rst_ni) begin
        edge_end_q <= '0;
      end else begin
        edge_end_q <= end_wdata;
      end
    end

    always_ff @(posedge field_clk[FieldValid] or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= (decode_field == FieldValid) && wdata_q[0] && valid_ok_q;
      end
    end

    assign prof[p].z          = z_q;
    assign prof[p].layers     = layers_q;
    assign prof[p].cols       = cols_q;
    assign prof[p].info_cols  = info_cols_q;
    assign prof[p].edge_base  = edge_base_q;
    assign prof[p].edge_end   = edge_end_q;
    assign prof[p].valid      = valid_q;
  end

  // ===========================================================================
  // Job queue
  // ===========================================================================

  logic job_take;
  logic job_retire;

  assign job_take   = job_valid_o && job_ready_i;
  assign job_retire = retire_i.valid && (count_q != '0);

  for (genvar i = 0; i < Depth; i++) begin : gen_job
    logic     job_clk;
    kvr_job_t entry_q;

    kvr_icg u_icg (
        .clk_i    (clk_i),
        .en_i     (submit_accept && (tail_q == PtrWidth'(i))),
        .test_en_i(1'b0),
        .clk_o    (job_clk)
    );

    always_ff @(posedge job_clk) begin
      entry_q <= submit_job;
    end

    assign job_q[i] = entry_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupied_q <= '0;
      head_q     <= '0;
      tail_q     <= '0;
      offer_q    <= '0;
      count_q    <= '0;
      unsent_q   <= '0;
    end else begin
      if (submit_accept) begin
        occupied_q[tail_q] <= 1'b1;
        tail_q             <= tail_q + 1'b1;
      end
      if (job_retire) begin
        occupied_q[head_q] <= 1'b0;
        head_q             <= head_q + 1'b1;
      end
      if (job_take) begin
        offer_q <= offer_q + 1'b1;
      end
      count_q  <= count_q + FillWidth'(submit_accept) - FillWidth'(job_retire);
      unsent_q <= unsent_q + FillWidth'(submit_accept) - FillWidth'(job_take);
    end
  end

  assign job_valid_o = unsent_q != '0;

  // The offered entry and its profile are kept one-hot, so both selects
  // start from a register rather than from a decoded pointer.
  logic [   PtrWidth-1:0] offer_next;
  logic [  ProfWidth-1:0] offer_prof;
  logic [      Depth-1:0] offer_entry_q;
  logic [NumProfiles-1:0] offer_prof_q;

  assign offer_next = offer_q + PtrWidth'(job_take);
  assign offer_prof = (submit_accept && (tail_q == offer_next))
      ? submit_job.profile : job_q[offer_next].profile;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_entry_q <= Depth'(1);
      offer_prof_q  <= '0;
    end else begin
      offer_entry_q <= Depth'(1) << offer_next;
      offer_prof_q  <= NumProfiles'(1) << offer_prof;
    end
  end

  always_comb begin
    held_prof_t offer_held;
    job_o      = '0;
    offer_held = '0;
    for (int i = 0; i < Depth; i++) begin
      if (offer_entry_q[i]) begin
        job_o.job = job_o.job | job_q[i];
      end
    end
    for (int p = 0; p < NumProfiles; p++) begin
      if (offer_prof_q[p]) begin
        offer_held = offer_held | prof[p];
      end
    end
    job_o.prof = unpack_prof(offer_held);
  end

  // ===========================================================================
  // Counters and interrupt
  // ===========================================================================

  logic [NumCounters-1:0] cnt_inc;
  logic [    IrqBits-1:0] irq_set;
  logic [    IrqBits-1:0] irq_status_d;
  logic [    IrqBits-1:0] irq_enable_d;

  assign cnt_inc[CntDone]      = job_retire;
  assign cnt_inc[CntConv]      = job_retire && retire_i.result.converged;
  assign cnt_inc[CntWrRefuse]  = write_refuse;
  assign cnt_inc[CntSubRefuse] = submit_refuse;
  assign cnt_inc[CntLenErr]    = job_retire && retire_i.result.len_err;
  assign cnt_inc[CntProfErr]   = job_retire && retire_i.result.prof_err;

  // A counter is clocked only when it counts or clears
  for (genvar i = 0; i < NumCounters; i++) begin : gen_cnt
    logic                    cnt_clk;
    logic [AxiDataWidth-1:0] value_q;

    kvr_icg u_icg (
        .clk_i    (clk_i),
        .en_i     (counters_clear || cnt_inc[i]),
        .test_en_i(1'b0),
        .clk_o    (cnt_clk)
    );

    always_ff @(posedge cnt_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        value_q <= '0;
      end else if (counters_clear) begin
        value_q <= '0;
      end else begin
        value_q <= value_q + 1'b1;
      end
    end

    assign cnt_q[i] = value_q;
  end

  assign irq_set[IrqJobDone]      = cnt_inc[CntDone];
  assign irq_set[IrqSubmitRefuse] = cnt_inc[CntSubRefuse];
  assign irq_set[IrqWriteRefuse]  = cnt_inc[CntWrRefuse];
  assign irq_set[IrqLengthErr]    = cnt_inc[CntLenErr];
  assign irq_set[IrqProfileErr]   = cnt_inc[CntProfErr];

  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set;
  assign irq_enable_d = (exec_reg_write && (decode_reg == WordIrqEnable))
      ? wdata_q[IrqBits-1:0] : irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq_o = irq_q;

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
  assert_retire_nonempty :
  assert property (retire_i.valid |-> count_q != '0);
  assert_queue_bounds :
  assert property (count_q <= FillFull && unsent_q <= count_q);
  assert_occupancy :
  assert property ($countones(occupied_q) == 32'(count_q));
  assert_job_hold :
  assert property (job_valid_o && !job_ready_i |=> job_valid_o && $stable(job_o));
`endif

endmodule
