// -----------------------------------------------------------------------------
// kvr_frm_tx.sv : input FIFO, row sequencer and line output
// -----------------------------------------------------------------------------

module kvr_frm_tx
  import kvr_frm_pkg::*;
#(
    parameter kvr_frm_cfg_t Cfg        = KvrFrmDefaultCfg,
    parameter type          beat_t     = logic,
    parameter type          line_row_t = logic
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    // Only the transmit enable is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  kvr_frm_ctrl_t      ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kvr_frm_table_t     table_i,
    input  kvr_frm_tx_fields_t fields_i,
    output kvr_frm_tx_event_t  event_o,
    input  beat_t              s_axis_tdata,
    input  logic               s_axis_tvalid,
    output logic               s_axis_tready,
    output line_row_t          line_row_o,
    output logic               line_valid_o,
    input  logic               line_ready_i
);

  // ===========================================================================
  // Sizes and types
  // ===========================================================================

  localparam int unsigned NumLanes   = Cfg.NumLanes;
  localparam int unsigned FrameRows  = Cfg.LaneFrameWords;
  localparam int unsigned DataRows   = data_rows(Cfg);
  localparam int unsigned RowWidth   = row_w(Cfg);
  localparam int unsigned SumWidth   = RowWidth + 1;
  localparam int unsigned Depth      = Cfg.InFifoDepth;
  localparam int unsigned AddrWidth  = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned CrcWidth   = 8;
  localparam int unsigned CrcBits    = $bits(kvr_frm_overhead_t) - CrcWidth;

  localparam logic [RowWidth-1:0]   LastRow   = RowWidth'(FrameRows - 1);
  localparam logic [SumWidth-1:0]   DataCount = SumWidth'(DataRows);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  typedef logic [NumLanes-1:0][WordWidth-1:0] lanes_t;
  typedef logic [NumLanes-1:0][7:0] lane_bip_t;
  typedef logic [CrcWidth-1:0][CrcBits-1:0] crc_matrix_t;

  typedef struct packed {
    lanes_t               data;
    kvr_frm_kind_e        kind;
    logic [ModeWidth-1:0] mode;
  } row_t;

  // Input bits that feed each CRC bit, from the register stepped over the
  // covered bits with a zero preset
  function automatic crc_matrix_t crc_matrix();
    crc_matrix_t               matrix;
    logic        [CrcBits-1:0] feedback;
    matrix = '0;
    for (int i = CrcBits - 1; i >= 0; i--) begin
      feedback    = matrix[CrcWidth-1];
      feedback[i] = ~feedback[i];
      for (int j = CrcWidth - 1; j > 0; j--) begin
        matrix[j] = matrix[j-1] ^ (CrcPoly[j] ? feedback : '0);
      end
      matrix[0] = CrcPoly[0] ? feedback : '0;
    end
    return matrix;
  endfunction

  // CRC of all-zero covered bits, the contribution of the preset
  function automatic logic [CrcWidth-1:0] crc_offset();
    logic [CrcWidth-1:0] crc;
    crc = CrcInit;
    for (int i = 0; i < CrcBits; i++) begin
      crc = crc[CrcWidth-1] ? (crc << 1) ^ CrcPoly : crc << 1;
    end
    return crc;
  endfunction

  localparam crc_matrix_t         CrcMatrix = crc_matrix();
  localparam logic [CrcWidth-1:0] CrcOffset = crc_offset();

  // ===========================================================================
  // Input FIFO
  // ===========================================================================

  beat_t                   fifo_q     [Depth];
  logic   [ AddrWidth-1:0] wr_ptr_q;
  logic   [ AddrWidth-1:0] rd_ptr_q;
  logic   [CountWidth-1:0] count_q;
  logic   [CountWidth-1:0] count_d;
  logic                    tready_q;
  logic                    push;
  logic                    pop;
  logic                    fifo_empty;
  lanes_t                  head;

  assign s_axis_tready = tready_q && ctrl_i.tx_enable;
  assign push          = s_axis_tvalid && s_axis_tready;
  assign fifo_empty    = count_q == '0;
  assign head          = lanes_t'(fifo_q[rd_ptr_q]);
  assign count_d       = count_q + CountWidth'(push) - CountWidth'(pop);

  // The ready leaves its register one cycle late, so it is gated with the
  // enable to drop in the cycle after TX_EN clears.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      tready_q <= 1'b0;
    end else if (!ctrl_i.tx_enable) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      tready_q <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q  <= count_d;
      tready_q <= count_d != FullCount;
    end
  end

  // Every entry has its own clock gate in place of a hold multiplexer per bit
  for (genvar entry = 0; entry < Depth; entry++) begin : g_entry
    logic  entry_clk;
    beat_t beat_q;

    kvr_icg u_icg (
        .clk_i    (clk_i),
        .en_i     (push && (wr_ptr_q == AddrWidth'(entry))),
        .test_en_i(1'b0),
        .clk_o    (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      beat_q <= s_axis_tdata;
    end

    assign fifo_q[entry] = beat_q;
  end

  // ===========================================================================
  // Row sequencer
  // ===========================================================================

  row_t                row_q;
  logic [RowWidth-1:0] row_index_q;
  logic                transfer;
  logic                last_row;
  logic                frame_start;

  assign line_valid_o = ctrl_i.tx_enable;
  assign transfer     = ctrl_i.tx_enable && line_ready_i;
  assign last_row     = row_index_q == LastRow;
  assign frame_start  = transfer && (row_index_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_index_q <= '0;
    end else if (!ctrl_i.tx_enable) begin
      row_index_q <= '0;
    end else if (transfer) begin
      row_index_q <= last_row ? '0 : row_index_q + 1'b1;
    end
  end

  // ===========================================================================
  // Frame fields
  // ===========================================================================

  kvr_frm_tx_fields_t                 fields_q;
  logic               [RowsWidth-1:0] rows_q;
  logic               [  FcWidth-1:0] fc_q;
  logic                               fields_clk;

  kvr_icg u_fields_icg (
      .clk_i    (clk_i),
      .en_i     (frame_start),
      .test_en_i(1'b0),
      .clk_o    (fields_clk)
  );

  always_ff @(posedge fields_clk) begin
    fields_q <= fields_i;
    rows_q   <= table_i[fields_i.mode];
  end

  // Preset to all ones so that the first frame after enable counts to zero
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fc_q <= '1;
    end else if (!ctrl_i.tx_enable) begin
      fc_q <= '1;
    end else if (frame_start) begin
      fc_q <= fc_q + 1'b1;
    end
  end

  // ===========================================================================
  // Overhead and CRC
  // ===========================================================================

  kvr_frm_overhead_t overhead;
  logic [CrcBits-1:0] crc_bits;

  always_comb begin
    overhead          = '0;
    overhead.fc       = fc_q;
    overhead.mode     = fields_q.mode;
    overhead.rows     = rows_q;
    overhead.req      = fields_q.req;
    overhead.req_id   = fields_q.req_id;
    overhead.req_mode = fields_q.req_mode;
    overhead.req_rows = fields_q.req_rows;
    overhead.cd       = fields_q.cd;
    overhead.ack      = fields_q.ack;
    overhead.ack_id   = fields_q.ack_id;
    overhead.ack_mode = fields_q.ack_mode;
    crc_bits          = overhead[$bits(kvr_frm_overhead_t)-1:CrcWidth];
    for (int j = 0; j < CrcWidth; j++) begin
      overhead.crc[j] = CrcOffset[j] ^ (^(crc_bits & CrcMatrix[j]));
    end
  end

  // ===========================================================================
  // Payload accumulator
  // ===========================================================================

  // Data row r is a payload row when (r P mod D) + P reaches D
  logic [RowWidth-1:0] acc_q;
  logic [SumWidth-1:0] acc_sum;
  logic                payload;
  logic                data_next;

  assign acc_sum   = SumWidth'(acc_q) + SumWidth'(rows_q[RowWidth-1:0]);
  assign payload   = acc_sum >= DataCount;
  assign data_next = (row_index_q >= RowWidth'(HeaderRows - 1)) && !last_row;

  always_ff @(posedge clk_i) begin
    if (frame_start) begin
      acc_q <= '0;
    end else if (transfer && data_next) begin
      acc_q <= RowWidth'(payload ? acc_sum - DataCount : acc_sum);
    end
  end

  assign pop = transfer && data_next && payload && !fifo_empty;

  // ===========================================================================
  // Lane BIP-8
  // ===========================================================================

  // The bytes of a marker cancel, so the sum restarts at zero on row 1
  lane_bip_t bip_q;

  always_ff @(posedge clk_i) begin
    if (!ctrl_i.tx_enable) begin
      bip_q <= '0;
    end else if (transfer) begin
      for (int k = 0; k < NumLanes; k++) begin
        unique case (row_q.kind)
          KindMarker: bip_q[k] <= '0;
          KindOverhead, KindPayload, KindIdle: begin
            bip_q[k] <= bip_q[k] ^ word_bip(row_q.data[k]);
          end
          default:    bip_q[k] <= bip_q[k];
        endcase
      end
    end
  end

  // ===========================================================================
  // Next row
  // ===========================================================================

  row_t next_row;

  always_comb begin
    next_row      = row_q;
    next_row.data = '0;
    if (!ctrl_i.tx_enable || last_row) begin
      next_row.kind = KindAlign;
      next_row.mode = fields_i.mode;
      for (int k = 0; k < NumLanes; k++) begin
        next_row.data[k] = AlignPattern;
      end
    end else if (row_index_q == RowWidth'(RowAlign)) begin
      next_row.kind = KindMarker;
      for (int k = 0; k < NumLanes; k++) begin
        next_row.data[k] = kvr_frm_marker_t'{
            lane: 8'(k),
            lane_n: ~8'(k),
            bip: bip_q[k],
            bip_n: ~bip_q[k]
        };
      end
    end else if (row_index_q == RowWidth'(RowMarker)) begin
      next_row.kind = KindOverhead;
      for (int k = 0; k < NumLanes; k++) begin
        next_row.data[k] = overhead[2*WordWidth-1:WordWidth];
      end
    end else if (row_index_q == RowWidth'(RowOverhead)) begin
      next_row.kind = KindOverhead;
      for (int k = 0; k < NumLanes; k++) begin
        next_row.data[k] = overhead[WordWidth-1:0];
      end
    end else if (!payload) begin
      next_row.kind = KindFec;
    end else if (fifo_empty) begin
      next_row.kind = KindIdle;
      for (int k = 0; k < NumLanes; k++) begin
        next_row.data[k] = IdleWord;
      end
    end else begin
      next_row.kind = KindPayload;
      next_row.data = head;
    end
  end

  logic row_clk;

  // Row 0 is loaded while disabled, so it is ready in the first enabled cycle
  kvr_icg u_row_icg (
      .clk_i    (clk_i),
      .en_i     (!ctrl_i.tx_enable || transfer),
      .test_en_i(1'b0),
      .clk_o    (row_clk)
  );

  always_ff @(posedge row_clk) begin
    row_q <= next_row;
  end

  assign line_row_o = line_row_t'(row_q);

  // ===========================================================================
  // Events
  // ===========================================================================

  assign event_o.frame_start = frame_start;
  assign event_o.underrun    = transfer && (row_q.kind == KindIdle);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  a_row_hold :
  assert property (disable iff (!rst_ni) line_valid_o && !line_ready_i |=> !line_valid_o
      || $stable(row_q));

  a_ready_off :
  assert property (disable iff (!rst_ni) !ctrl_i.tx_enable |-> !s_axis_tready && !line_valid_o);

  a_fifo_bound :
  assert property (disable iff (!rst_ni) count_q <= FullCount);

  a_fifo_room :
  assert property (disable iff (!rst_ni) push |-> count_q != FullCount || pop);

  a_frame_mode :
  assert property (disable iff (!rst_ni) frame_start |-> row_q.mode == fields_i.mode);

  a_frame_rows :
  assert property (disable iff (!rst_ni) frame_start |-> table_i[fields_i.mode] != '0
      && table_i[fields_i.mode] <= RowsWidth'(DataRows));

  a_last_row_payload :
  assert property (disable iff (!rst_ni) transfer && data_next
      && row_index_q == LastRow - 1'b1 |-> payload);

  a_row_kind :
  assert property (disable iff (!rst_ni) line_valid_o |-> (row_index_q == '0)
      == (row_q.kind == KindAlign));

  // Payload and idle rows of every frame against the frame's P
  logic [RowsWidth-1:0] payload_rows_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      payload_rows_q <= '0;
    end else if (frame_start) begin
      payload_rows_q <= '0;
    end else if (transfer && (row_q.kind == KindPayload || row_q.kind == KindIdle)) begin
      payload_rows_q <= payload_rows_q + 1'b1;
    end
  end

  a_payload_rows :
  assert property (disable iff (!rst_ni) transfer && last_row |-> row_q.kind inside {
      KindPayload, KindIdle} && payload_rows_q + 1'b1 == rows_q);
`endif

endmodule
