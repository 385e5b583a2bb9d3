// -----------------------------------------------------------------------------
// kvr_frm_pkg.sv : Kinvara-FRM configuration, formats and register map
// -----------------------------------------------------------------------------

`ifndef KVR_FRM_LANES
`define KVR_FRM_LANES 4
`endif
`ifndef KVR_FRM_FRAME_WORDS
`define KVR_FRM_FRAME_WORDS 1024
`endif
`ifndef KVR_FRM_DESKEW_DEPTH
`define KVR_FRM_DESKEW_DEPTH 128
`endif

package kvr_frm_pkg;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  typedef struct packed {
    int unsigned NumLanes;
    int unsigned LaneFrameWords;
    int unsigned DeskewDepth;
    int unsigned InFifoDepth;
    int unsigned OutFifoDepth;
  } kvr_frm_cfg_t;

  localparam kvr_frm_cfg_t KvrFrmDefaultCfg = '{
      NumLanes:       `KVR_FRM_LANES,
      LaneFrameWords: `KVR_FRM_FRAME_WORDS,
      DeskewDepth:    `KVR_FRM_DESKEW_DEPTH,
      InFifoDepth:    8,
      OutFifoDepth:   8
  };

  // ===========================================================================
  // Fixed widths
  // ===========================================================================

  localparam int unsigned AxiAddrWidth = 8;
  localparam int unsigned AxiDataWidth = 32;
  localparam int unsigned WordWidth    = 32;
  localparam int unsigned MaxLanes     = 8;
  localparam int unsigned LaneIdWidth  = 3;
  localparam int unsigned ModeWidth    = 3;
  localparam int unsigned NumModes     = 8;
  localparam int unsigned RowsWidth    = 12;
  localparam int unsigned FcWidth      = 8;
  localparam int unsigned CdWidth      = 3;
  localparam int unsigned TimeoutWidth = 8;
  localparam int unsigned OffsetWidth  = 5;
  localparam int unsigned CounterWidth = 16;
  localparam int unsigned KindWidth    = 3;
  localparam int unsigned OutUserWidth = 6;

  // Errors tolerated in an expected alignment word
  localparam int unsigned AlignTolerance = 3;

  // Errors tolerated in the alignment word of an aligned frame before it is
  // dropped. A drop costs a frame at once, so this is wider than the lock's.
  localparam int unsigned FrameAlignTolerance = 6;

  // Missing alignment words in a row that end a lock
  localparam int unsigned LockMisses = 4;

  // ===========================================================================
  // Frame format
  // ===========================================================================

  localparam logic [WordWidth-1:0] AlignPattern = 32'h3481_1E8E;
  localparam logic [WordWidth-1:0] IdleWord     = 32'h0000_0000;

  // Rows of a lane frame ahead of the data rows
  localparam int unsigned RowAlign    = 0;
  localparam int unsigned RowMarker   = 1;
  localparam int unsigned RowOverhead = 2;
  localparam int unsigned HeaderRows  = 4;

  // Row kind on the transmit side band
  typedef enum logic [KindWidth-1:0] {
    KindAlign    = 3'd0,
    KindMarker   = 3'd1,
    KindOverhead = 3'd2,
    KindPayload  = 3'd3,
    KindFec      = 3'd4,
    KindIdle     = 3'd5
  } kvr_frm_kind_e;

  // Answer field of the overhead
  typedef enum logic [1:0] {
    AckNone   = 2'd0,
    AckAccept = 2'd1,
    AckRefuse = 2'd2
  } kvr_frm_ack_e;

  // Overhead of rows 2 and 3, most significant bit first on the line
  typedef struct packed {
    logic [FcWidth-1:0]   fc;
    logic [ModeWidth-1:0] mode;
    logic [RowsWidth-1:0] rows;
    logic                 req;
    logic                 req_id;
    logic [ModeWidth-1:0] req_mode;
    logic [RowsWidth-1:0] req_rows;
    logic [CdWidth-1:0]   cd;
    kvr_frm_ack_e         ack;
    logic                 ack_id;
    logic [ModeWidth-1:0] ack_mode;
    logic [6:0]           reserved;
    logic [7:0]           crc;
  } kvr_frm_overhead_t;

  // CRC-8 over overhead bits 63 to 8, x^8 + x^2 + x + 1, preset to all ones
  localparam logic [7:0] CrcPoly = 8'h07;
  localparam logic [7:0] CrcInit = 8'hFF;

  function automatic logic [7:0] overhead_crc(kvr_frm_overhead_t overhead);
    logic [55:0] bits;
    logic [ 7:0] crc;
    bits = overhead[63:8];
    crc  = CrcInit;
    for (int i = 55; i >= 0; i--) begin
      if (crc[7] ^ bits[i]) crc = (crc << 1) ^ CrcPoly;
      else crc = crc << 1;
    end
    return crc;
  endfunction

  // Lane marker of row 1
  typedef struct packed {
    logic [7:0] lane;
    logic [7:0] lane_n;
    logic [7:0] bip;
    logic [7:0] bip_n;
  } kvr_frm_marker_t;

  // BIP-8 of one word: the XOR of its four bytes
  function automatic logic [7:0] word_bip(logic [WordWidth-1:0] word);
    return word[31:24] ^ word[23:16] ^ word[15:8] ^ word[7:0];
  endfunction

  function automatic logic [5:0] mismatch_count(logic [WordWidth-1:0] word);
    logic [5:0] count;
    count = '0;
    for (int i = 0; i < WordWidth; i++) count += 6'(word[i] ^ AlignPattern[i]);
    return count;
  endfunction

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [AxiAddrWidth-1:0] RegId          = 8'h00;
  localparam logic [AxiAddrWidth-1:0] RegCap         = 8'h04;
  localparam logic [AxiAddrWidth-1:0] RegCtrl        = 8'h08;
  localparam logic [AxiAddrWidth-1:0] RegCntClear    = 8'h0C;
  localparam logic [AxiAddrWidth-1:0] RegStartMode   = 8'h10;
  localparam logic [AxiAddrWidth-1:0] RegSwitchCfg   = 8'h14;
  localparam logic [AxiAddrWidth-1:0] RegSwitch      = 8'h18;
  localparam logic [AxiAddrWidth-1:0] RegStatus      = 8'h1C;
  localparam logic [AxiAddrWidth-1:0] RegIrqEnable   = 8'h20;
  localparam logic [AxiAddrWidth-1:0] RegTxState     = 8'h24;
  localparam logic [AxiAddrWidth-1:0] RegRxState     = 8'h28;
  localparam logic [AxiAddrWidth-1:0] RegProtect     = 8'h2C;
  localparam logic [AxiAddrWidth-1:0] RegModeTable   = 8'h30;
  localparam logic [AxiAddrWidth-1:0] RegLaneStatus  = 8'h50;
  localparam logic [AxiAddrWidth-1:0] RegBipErrors   = 8'h70;
  localparam logic [AxiAddrWidth-1:0] RegLockLosses  = 8'h90;
  localparam logic [AxiAddrWidth-1:0] RegCrcErrors   = 8'hB0;
  localparam logic [AxiAddrWidth-1:0] RegFcErrors    = 8'hB4;
  localparam logic [AxiAddrWidth-1:0] RegSkewErrors  = 8'hB8;
  localparam logic [AxiAddrWidth-1:0] RegAlignLosses = 8'hBC;
  localparam logic [AxiAddrWidth-1:0] RegMismatches  = 8'hC0;
  localparam logic [AxiAddrWidth-1:0] RegDropFrames  = 8'hC4;
  localparam logic [AxiAddrWidth-1:0] RegTxSwitches  = 8'hC8;
  localparam logic [AxiAddrWidth-1:0] RegRxSwitches  = 8'hCC;
  localparam logic [AxiAddrWidth-1:0] RegFailSwitch  = 8'hD0;
  localparam logic [AxiAddrWidth-1:0] RegUnderruns   = 8'hD4;
  localparam logic [AxiAddrWidth-1:0] RegDropRows    = 8'hD8;
  localparam logic [AxiAddrWidth-1:0] RegRefused     = 8'hDC;

  localparam logic [AxiDataWidth-1:0] IdValue = 32'h4B46_524D;

  localparam logic [CdWidth-1:0]      DefaultCountdown = 3'd4;
  localparam logic [TimeoutWidth-1:0] DefaultTimeout   = 8'd16;

  // STATUS and IRQ_ENABLE bits
  localparam int unsigned StatusLockLost   = 0;
  localparam int unsigned StatusAlignLost  = 1;
  localparam int unsigned StatusMismatch   = 2;
  localparam int unsigned StatusUnderrun   = 3;
  localparam int unsigned StatusOverflow   = 4;
  localparam int unsigned StatusTxSwitch   = 5;
  localparam int unsigned StatusRxSwitch   = 6;
  localparam int unsigned StatusSwitchFail = 7;
  localparam int unsigned StatusRefused    = 8;
  localparam int unsigned StatusDropFrame  = 9;
  localparam int unsigned StatusBits       = 10;

  localparam logic [1:0] RespOkay   = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // Lane lock states as LANE_STATUS shows them
  typedef enum logic [1:0] {
    LaneHunt   = 2'd0,
    LaneVerify = 2'd1,
    LaneLocked = 2'd2
  } kvr_frm_lock_e;

  // Transmit switch states as TX_STATE shows them
  typedef enum logic [1:0] {
    SwitchIdle      = 2'd0,
    SwitchRequest   = 2'd1,
    SwitchCountdown = 2'd2
  } kvr_frm_switch_e;

  // ===========================================================================
  // Fixed-width types between units
  // ===========================================================================

  typedef logic [NumModes-1:0][RowsWidth-1:0] kvr_frm_table_t;
  typedef logic [NumModes-1:0]                kvr_frm_mode_mask_t;

  // Run-time settings from the registers
  typedef struct packed {
    logic                    tx_enable;
    logic                    rx_enable;
    logic                    all_rows;
    logic [ModeWidth-1:0]    start_mode;
    logic [CdWidth-1:0]      countdown;
    logic [TimeoutWidth-1:0] timeout;
  } kvr_frm_ctrl_t;

  // Switch write that passed the refusal checks of the CSR
  typedef struct packed {
    logic                 start;
    logic [ModeWidth-1:0] mode;
    logic [RowsWidth-1:0] rows;
  } kvr_frm_switch_cmd_t;

  // Protocol fields that the transmitter puts in a frame's overhead
  typedef struct packed {
    logic [ModeWidth-1:0] mode;
    logic                 req;
    logic                 req_id;
    logic [ModeWidth-1:0] req_mode;
    logic [RowsWidth-1:0] req_rows;
    logic [CdWidth-1:0]   cd;
    kvr_frm_ack_e         ack;
    logic                 ack_id;
    logic [ModeWidth-1:0] ack_mode;
  } kvr_frm_tx_fields_t;

  // Transmit frame events, one cycle each
  typedef struct packed {
    logic frame_start;
    logic underrun;
  } kvr_frm_tx_event_t;

  // Overhead read from a received frame: a pulse once per frame at the
  // frame's decision, with the fields of two agreeing good overheads
  typedef struct packed {
    logic                 lost;
    logic                 decide;
    logic                 read;
    logic                 switched;
    logic                 mode_valid;
    logic [ModeWidth-1:0] mode;
    kvr_frm_overhead_t    overhead;
  } kvr_frm_rx_frame_t;

  // Receive-side schedule from the switch unit: the next decided frame is
  // the first in mode. Hold keeps rule 3 off while a frame with no good
  // overhead may be the far end's switch frame.
  typedef struct packed {
    logic                 valid;
    logic                 next;
    logic                 hold;
    logic [ModeWidth-1:0] mode;
  } kvr_frm_schedule_t;

  // Protocol state for status and protection
  typedef struct packed {
    logic [ModeWidth-1:0] tx_mode;
    kvr_frm_switch_e      state;
    logic [ModeWidth-1:0] req_mode;
    logic                 req_id;
    logic [CdWidth-1:0]   cd;
    logic                 answered;
    logic                 sched_valid;
    logic [ModeWidth-1:0] sched_mode;
    logic                 accept_valid;
    logic [ModeWidth-1:0] accept_mode;
    kvr_frm_ack_e         answer;
    kvr_frm_mode_mask_t   protect;
  } kvr_frm_switch_state_t;

  // Switch events, one cycle each
  typedef struct packed {
    logic tx_switch;
    logic rx_switch;
    logic failed;
  } kvr_frm_switch_event_t;

  // Receive frame events, one cycle each
  typedef struct packed {
    logic [LaneIdWidth:0] crc_errors;
    logic                 fc_error;
    logic                 mismatch;
    logic                 drop_frame;
  } kvr_frm_frame_event_t;

  // Receive mode for status and protection
  typedef struct packed {
    logic                 valid;
    logic [ModeWidth-1:0] mode;
    kvr_frm_mode_mask_t   checking;
  } kvr_frm_rx_mode_t;

  // One status view of a physical lane
  typedef struct packed {
    kvr_frm_lock_e          state;
    logic                   number_valid;
    logic [7:0]             number;
    logic [OffsetWidth-1:0] offset;
  } kvr_frm_lane_status_t;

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
  } kvr_frm_axil_req_t;

  typedef struct packed {
    logic                    awready;
    logic                    wready;
    logic [1:0]              bresp;
    logic                    bvalid;
    logic                    arready;
    logic [AxiDataWidth-1:0] rdata;
    logic [1:0]              rresp;
    logic                    rvalid;
  } kvr_frm_axil_rsp_t;

  // ===========================================================================
  // Derived sizes
  // ===========================================================================

  function automatic int unsigned data_rows(kvr_frm_cfg_t cfg);
    return cfg.LaneFrameWords - HeaderRows;
  endfunction

  function automatic int unsigned row_w(kvr_frm_cfg_t cfg);
    return $clog2(cfg.LaneFrameWords);
  endfunction

  function automatic int unsigned lane_w(kvr_frm_cfg_t cfg);
    return (cfg.NumLanes > 1) ? $clog2(cfg.NumLanes) : 1;
  endfunction

  function automatic int unsigned skew_w(kvr_frm_cfg_t cfg);
    return $clog2(cfg.DeskewDepth) + 1;
  endfunction

  function automatic int unsigned beat_w(kvr_frm_cfg_t cfg);
    return cfg.NumLanes * WordWidth;
  endfunction

endpackage
