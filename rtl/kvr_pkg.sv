// -----------------------------------------------------------------------------
// kvr_pkg.sv : configuration, fixed types and register map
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

package kvr_pkg;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  typedef struct packed {
    int unsigned ZMax;
    int unsigned AppWidth;
    int unsigned WeightWidth;
    int unsigned LlrWidth;
    int unsigned MagWidth;
    int unsigned OffsetWidth;
    int unsigned MaxLayers;
    int unsigned MaxCols;
    int unsigned MaxDegree;
    int unsigned MaxEdges;
    int unsigned MaxIter;
    int unsigned Profiles;
    int unsigned QueueDepth;
  } kvr_cfg_t;

  // Build-time overrides select the layout build and the parameter builds
  localparam kvr_cfg_t KvrDefaultCfg = '{
      ZMax:        `KVR_ZMAX,
      AppWidth:    `KVR_APP_WIDTH,
      WeightWidth: `KVR_WEIGHT_WIDTH,
      LlrWidth:    6,
      MagWidth:    5,
      OffsetWidth: 3,
      MaxLayers:   12,
      MaxCols:     48,
      MaxDegree:   32,
      MaxEdges:    512,
      MaxIter:     32,
      Profiles:    8,
      QueueDepth:  8
  };

  // ===========================================================================
  // Derived widths
  // ===========================================================================

  localparam int unsigned Slots     = 3;
  localparam int unsigned SlotWidth = 2;

  function automatic int unsigned z_w(kvr_cfg_t cfg);
    return $clog2(cfg.ZMax + 1);
  endfunction

  function automatic int unsigned shift_w(kvr_cfg_t cfg);
    return $clog2(cfg.ZMax);
  endfunction

  function automatic int unsigned col_w(kvr_cfg_t cfg);
    return $clog2(cfg.MaxCols);
  endfunction

  function automatic int unsigned layer_w(kvr_cfg_t cfg);
    return $clog2(cfg.MaxLayers);
  endfunction

  function automatic int unsigned pos_w(kvr_cfg_t cfg);
    return $clog2(cfg.MaxDegree);
  endfunction

  function automatic int unsigned edge_w(kvr_cfg_t cfg);
    return $clog2(cfg.MaxEdges);
  endfunction

  function automatic int unsigned iter_w(kvr_cfg_t cfg);
    return $clog2(cfg.MaxIter);
  endfunction

  // min1, min2 and idx of one lane
  function automatic int unsigned rec_w(kvr_cfg_t cfg);
    return 2 * (cfg.AppWidth - 1) + pos_w(cfg);
  endfunction

  // ===========================================================================
  // Fixed-width fields of the host interface
  // ===========================================================================

  localparam int unsigned AxiAddrWidth  = 17;
  localparam int unsigned AxiDataWidth  = 32;
  localparam int unsigned TagWidth      = 16;
  localparam int unsigned ProfWidth     = 3;
  localparam int unsigned CapWidth      = 6;
  localparam int unsigned ZFieldWidth   = 9;
  localparam int unsigned LayersWidth   = 4;
  localparam int unsigned ColsWidth     = 6;
  localparam int unsigned BaseWidth     = 9;
  localparam int unsigned CountWidth    = 10;
  localparam int unsigned ChangedWidth  = 16;
  localparam int unsigned StreamWidth   = 64;

  typedef struct packed {
    logic [TagWidth-1:0]  tag;
    logic [ProfWidth-1:0] profile;
    logic [CapWidth-1:0]  cap;
    logic                 et_en;
  } kvr_job_t;

  typedef struct packed {
    logic [ZFieldWidth-1:0] z;
    logic [LayersWidth-1:0] layers;
    logic [ColsWidth-1:0]   cols;
    logic [ColsWidth-1:0]   info_cols;
    logic [BaseWidth-1:0]   edge_base;
    logic [CountWidth-1:0]  edge_count;
    logic                   valid;
  } kvr_prof_t;

  // Outcome of one frame, carried to the status beat and the counters
  typedef struct packed {
    logic [CapWidth-1:0]     iters;
    logic                    converged;
    logic                    len_err;
    logic                    prof_err;
    logic [ChangedWidth-1:0] changed;
  } kvr_result_t;

  // ===========================================================================
  // AXI4-Lite channels
  // ===========================================================================

  typedef struct packed {
    logic [AxiAddrWidth-1:0]   awaddr;
    logic                      awvalid;
    logic [AxiDataWidth-1:0]   wdata;
    logic [AxiDataWidth/8-1:0] wstrb;
    logic                      wvalid;
    logic                      bready;
    logic [AxiAddrWidth-1:0]   araddr;
    logic                      arvalid;
    logic                      rready;
  } kvr_axil_req_t;

  typedef struct packed {
    logic                    awready;
    logic                    wready;
    logic [1:0]              bresp;
    logic                    bvalid;
    logic                    arready;
    logic [AxiDataWidth-1:0] rdata;
    logic [1:0]              rresp;
    logic                    rvalid;
  } kvr_axil_rsp_t;

  localparam logic [1:0] RespOkay   = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  // ===========================================================================
  // Register map (byte offsets)
  // ===========================================================================

  localparam logic [AxiAddrWidth-1:0] RegId          = 17'h0_0000;
  localparam logic [AxiAddrWidth-1:0] RegCap         = 17'h0_0004;
  localparam logic [AxiAddrWidth-1:0] RegCtrl        = 17'h0_0008;
  localparam logic [AxiAddrWidth-1:0] RegStatus      = 17'h0_000C;
  localparam logic [AxiAddrWidth-1:0] RegJobSubmit   = 17'h0_0010;
  localparam logic [AxiAddrWidth-1:0] RegQueueStatus = 17'h0_0014;
  localparam logic [AxiAddrWidth-1:0] RegIrqStatus   = 17'h0_0018;
  localparam logic [AxiAddrWidth-1:0] RegIrqEnable   = 17'h0_001C;
  localparam logic [AxiAddrWidth-1:0] RegCntDone     = 17'h0_0020;
  localparam logic [AxiAddrWidth-1:0] RegCntConv     = 17'h0_0024;
  localparam logic [AxiAddrWidth-1:0] RegCntWrRefuse = 17'h0_0028;
  localparam logic [AxiAddrWidth-1:0] RegCntSubRefuse = 17'h0_002C;
  localparam logic [AxiAddrWidth-1:0] RegCntLenErr   = 17'h0_0030;
  localparam logic [AxiAddrWidth-1:0] RegCntProfErr  = 17'h0_0034;

  // Profile p at RegProfBase + p * RegProfStride
  localparam logic [AxiAddrWidth-1:0] RegProfBase    = 17'h0_0100;
  localparam int unsigned             RegProfStride  = 32'h20;
  localparam logic [4:0] ProfZ         = 5'h00;
  localparam logic [4:0] ProfLayers    = 5'h04;
  localparam logic [4:0] ProfCols      = 5'h08;
  localparam logic [4:0] ProfInfoCols  = 5'h0C;
  localparam logic [4:0] ProfEdgeBase  = 5'h10;
  localparam logic [4:0] ProfEdgeCount = 5'h14;
  localparam logic [4:0] ProfValid     = 5'h18;

  // Edge e at RegEdgeBase + 4 * e
  localparam logic [AxiAddrWidth-1:0] RegEdgeBase    = 17'h0_1000;
  // Weight of edge e in iteration t at RegWeightBase + 4 * (512 * t + e)
  localparam logic [AxiAddrWidth-1:0] RegWeightBase  = 17'h1_0000;

  localparam logic [31:0] KvrIdValue = 32'h4B56_5231;

  // Interrupt status bits
  localparam int unsigned IrqJobDone      = 0;
  localparam int unsigned IrqSubmitRefuse = 1;
  localparam int unsigned IrqWriteRefuse  = 2;
  localparam int unsigned IrqLengthErr    = 3;
  localparam int unsigned IrqProfileErr   = 4;
  localparam int unsigned IrqBits         = 5;

  // Status counters in register order
  localparam int unsigned NumCounters  = 6;
  localparam int unsigned CntDone      = 0;
  localparam int unsigned CntConv      = 1;
  localparam int unsigned CntWrRefuse  = 2;
  localparam int unsigned CntSubRefuse = 3;
  localparam int unsigned CntLenErr    = 4;
  localparam int unsigned CntProfErr   = 5;

endpackage
