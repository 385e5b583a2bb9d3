// -----------------------------------------------------------------------------
// kvr_bps_pkg.sv : Kinvara-BPS configuration, widths and register map
// -----------------------------------------------------------------------------

`ifndef KVR_BPS_PHASES
`define KVR_BPS_PHASES 32
`endif
`ifndef KVR_BPS_PER_CYCLE
`define KVR_BPS_PER_CYCLE 8
`endif
`ifndef KVR_BPS_SAMPLE_WIDTH
`define KVR_BPS_SAMPLE_WIDTH 8
`endif
`ifndef KVR_BPS_DIST_WIDTH
`define KVR_BPS_DIST_WIDTH 6
`endif
`ifndef KVR_BPS_HALF_WINDOW
`define KVR_BPS_HALF_WINDOW 31
`endif

package kvr_bps_pkg;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  typedef struct packed {
    int unsigned TestPhases;
    int unsigned PhasesPerCycle;
    int unsigned SampleWidth;
    int unsigned DistWidth;
    int unsigned MaxHalfWindow;
    int unsigned EventDepth;
  } kvr_bps_cfg_t;

  localparam kvr_bps_cfg_t KvrBpsDefaultCfg = '{
      TestPhases:     `KVR_BPS_PHASES,
      PhasesPerCycle: `KVR_BPS_PER_CYCLE,
      SampleWidth:    `KVR_BPS_SAMPLE_WIDTH,
      DistWidth:      `KVR_BPS_DIST_WIDTH,
      MaxHalfWindow:  `KVR_BPS_HALF_WINDOW,
      EventDepth:     8
  };

  // ===========================================================================
  // Fixed widths
  // ===========================================================================

  localparam int unsigned AxiAddrWidth = 8;
  localparam int unsigned AxiDataWidth = 32;
  localparam int unsigned StreamWidth  = 64;
  localparam int unsigned InUserWidth  = 1;
  localparam int unsigned OutUserWidth = 40;

  localparam int unsigned CoefWidth    = 10;
  localparam int unsigned CoefFrac     = 8;
  localparam int unsigned LevelWidth   = 3;
  localparam int unsigned QuadWidth    = 2;
  localparam int unsigned IndexWidth   = 16;
  localparam int unsigned SeedWidth    = 15;
  localparam int unsigned PeriodWidth  = 16;
  localparam int unsigned HalfWidth    = 6;
  localparam int unsigned JumpWidth    = 6;
  localparam int unsigned CounterWidth = 32;

  // Cycles from a slot start to the output FIFO write of its centre, beyond
  // the C cycles of the slot itself. Sizes the output FIFO and the credits.
  localparam int unsigned PipeBudget   = 16;

  // ===========================================================================
  // Derived sizes
  // ===========================================================================

  // C, the cycles of one symbol slot
  function automatic int unsigned slot_cycles(kvr_bps_cfg_t cfg);
    return cfg.TestPhases / cfg.PhasesPerCycle;
  endfunction

  function automatic int unsigned cycle_w(kvr_bps_cfg_t cfg);
    return (slot_cycles(cfg) > 1) ? $clog2(slot_cycles(cfg)) : 1;
  endfunction

  // Test phase index b
  function automatic int unsigned phase_w(kvr_bps_cfg_t cfg);
    return $clog2(cfg.TestPhases);
  endfunction

  // Absolute phase index P, modulo 4B
  function automatic int unsigned turn_w(kvr_bps_cfg_t cfg);
    return $clog2(4 * cfg.TestPhases);
  endfunction

  function automatic int unsigned sum_w(kvr_bps_cfg_t cfg);
    return cfg.DistWidth + $clog2(2 * cfg.MaxHalfWindow + 1);
  endfunction

  // Rotated components carry one bit more than a sample
  function automatic int unsigned rot_w(kvr_bps_cfg_t cfg);
    return cfg.SampleWidth + 1;
  endfunction

  // Slots of distance history, a power of two above 2N + 1
  function automatic int unsigned hist_slots(kvr_bps_cfg_t cfg);
    return 1 << $clog2(2 * cfg.MaxHalfWindow + 2);
  endfunction

  function automatic int unsigned pipe_slots(kvr_bps_cfg_t cfg);
    return 1 + (PipeBudget + slot_cycles(cfg) - 1) / slot_cycles(cfg);
  endfunction

  // Output FIFO entries and input credits
  function automatic int unsigned out_depth(kvr_bps_cfg_t cfg);
    return cfg.MaxHalfWindow + pipe_slots(cfg) + 4;
  endfunction

  // Symbols waiting for their estimate never outnumber the credits
  function automatic int unsigned store_depth(kvr_bps_cfg_t cfg);
    return 1 << $clog2(out_depth(cfg));
  endfunction

  function automatic int unsigned credit_w(kvr_bps_cfg_t cfg);
    return $clog2(out_depth(cfg) + 1);
  endfunction

  // Grid level spacing is 16 * 2^(SampleWidth - 8)
  function automatic int unsigned grid_shift(kvr_bps_cfg_t cfg);
    return cfg.SampleWidth - 4;
  endfunction

  // Right shift of the squared-error sum before saturation to DistWidth
  function automatic int unsigned dist_shift(kvr_bps_cfg_t cfg);
    return 2 * (cfg.SampleWidth - 8) + 7 - cfg.DistWidth;
  endfunction

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [AxiAddrWidth-1:0] RegId        = 8'h00;
  localparam logic [AxiAddrWidth-1:0] RegCap       = 8'h04;
  localparam logic [AxiAddrWidth-1:0] RegHalfWin   = 8'h08;
  localparam logic [AxiAddrWidth-1:0] RegPeriod    = 8'h0C;
  localparam logic [AxiAddrWidth-1:0] RegSeed      = 8'h10;
  localparam logic [AxiAddrWidth-1:0] RegJump      = 8'h14;
  localparam logic [AxiAddrWidth-1:0] RegStatus    = 8'h18;
  localparam logic [AxiAddrWidth-1:0] RegIrqEnable = 8'h1C;
  localparam logic [AxiAddrWidth-1:0] RegEvent     = 8'h20;
  localparam logic [AxiAddrWidth-1:0] RegEventFill = 8'h24;
  localparam logic [AxiAddrWidth-1:0] RegCtrl      = 8'h28;
  localparam logic [AxiAddrWidth-1:0] RegBursts    = 8'h40;
  localparam logic [AxiAddrWidth-1:0] RegSymbols   = 8'h44;
  localparam logic [AxiAddrWidth-1:0] RegPilots    = 8'h48;
  localparam logic [AxiAddrWidth-1:0] RegSlipsX    = 8'h4C;
  localparam logic [AxiAddrWidth-1:0] RegSlipsY    = 8'h50;
  localparam logic [AxiAddrWidth-1:0] RegFraming   = 8'h54;
  localparam logic [AxiAddrWidth-1:0] RegDropped   = 8'h58;

  localparam logic [AxiDataWidth-1:0] IdValue = 32'h4B42_5053;

  // STATUS and IRQ_ENABLE bits
  localparam int unsigned StatusSlip     = 0;
  localparam int unsigned StatusOverflow = 1;
  localparam int unsigned StatusFraming  = 2;
  localparam int unsigned StatusBits     = 3;

  localparam logic [1:0] RespOkay   = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // ===========================================================================
  // Fixed-width types
  // ===========================================================================

  // Run-time registers as a burst sees them
  typedef struct packed {
    logic [HalfWidth-1:0]   half_window;
    logic [PeriodWidth-1:0] period;
    logic [SeedWidth-1:0]   seed_x;
    logic [SeedWidth-1:0]   seed_y;
    logic [JumpWidth-1:0]   jump;
  } kvr_bps_regs_t;

  // Ingest activity for the counters, and busy while a held start beat
  // needs the register shadow
  typedef struct packed {
    logic busy;
    logic burst;
    logic symbol;
    logic framing;
  } kvr_bps_in_stat_t;

  // One pilot check, for the counters and the event FIFO
  typedef struct packed {
    logic                  pilot;
    logic                  slip_x;
    logic                  slip_y;
    logic [QuadWidth-1:0]  quarters_x;
    logic [QuadWidth-1:0]  quarters_y;
    logic [IndexWidth-1:0] index;
  } kvr_bps_check_t;

  // One entry of the event FIFO, as the EVENT register shows it
  typedef struct packed {
    logic                  pol;
    logic [QuadWidth-1:0]  quarters;
    logic [IndexWidth-1:0] index;
  } kvr_bps_event_t;

  // AXI4-Lite channels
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
  } kvr_bps_axil_req_t;

  typedef struct packed {
    logic                    awready;
    logic                    wready;
    logic [1:0]              bresp;
    logic                    bvalid;
    logic                    arready;
    logic [AxiDataWidth-1:0] rdata;
    logic [1:0]              rresp;
    logic                    rvalid;
  } kvr_bps_axil_rsp_t;

endpackage
