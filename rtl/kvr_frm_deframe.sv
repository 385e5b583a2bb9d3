// -----------------------------------------------------------------------------
// kvr_frm_deframe.sv : frame checks, frame mode and row delivery
// -----------------------------------------------------------------------------

module kvr_frm_deframe
  import kvr_frm_pkg::*;
#(
    parameter kvr_frm_cfg_t Cfg        = KvrFrmDefaultCfg,
    parameter type          row_t      = logic,
    parameter type          out_row_t  = logic,
    parameter type          rx_event_t = logic
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              enable_i,
    input  logic              all_rows_i,
    input  kvr_frm_table_t    table_i,
    input  logic              aligned_i,
    input  row_t              row_i,
    input  kvr_frm_schedule_t schedule_i,
    output out_row_t          out_row_o,
    output kvr_frm_rx_frame_t frame_o,
    output kvr_frm_rx_mode_t  mode_o,
    output rx_event_t         event_o
);

  localparam int unsigned NumLanes   = Cfg.NumLanes;
  localparam int unsigned FrameWords = Cfg.LaneFrameWords;
  localparam int unsigned DataRows   = data_rows(Cfg);
  localparam int unsigned RowWidth   = row_w(Cfg);
  localparam int unsigned LaneWidth  = lane_w(Cfg);
  localparam int unsigned NumPairs   = NumLanes * (NumLanes - 1) / 2;
  localparam int unsigned ErrorWidth = LaneIdWidth + 1;
  localparam int unsigned GapWidth   = RowsWidth + 1;
  localparam int unsigned CrcInputs  = 8 + WordWidth;

  // Cycles from a row on row_i to the same row on out_row_o
  localparam int unsigned Latency = 1;

  localparam logic [RowWidth-1:0] LastRow     = RowWidth'(FrameWords - 1);
  localparam logic [RowWidth-1:0] FirstData   = RowWidth'(HeaderRows);
  localparam logic [GapWidth-1:0] DataRowsGap = GapWidth'(DataRows);

  typedef logic [WordWidth-1:0] word_t;
  typedef logic [RowsWidth-1:0] rows_t;
  typedef logic [ModeWidth-1:0] mode_t;
  typedef logic [GapWidth-1:0] gap_t;
  typedef logic [LaneWidth-1:0] lane_t;
  typedef type(row_i.data) beat_t;

  // Overhead as rows 2 and 3 carry it
  typedef struct packed {
    logic [FcWidth-1:0] fc;
    mode_t              mode;
    rows_t              rows;
    logic               req;
    logic               req_id;
    mode_t              req_mode;
    logic [3:0]         req_rows_high;
  } overhead_high_t;

  typedef struct packed {
    logic [7:0]         req_rows_low;
    logic [CdWidth-1:0] cd;
    kvr_frm_ack_e       ack;
    logic               ack_id;
    mode_t              ack_mode;
    logic [6:0]         reserved;
    logic [7:0]         crc;
  } overhead_low_t;

  // Bit-serial CRC-8 over one word, the definition that the taps below unroll
  function automatic logic [7:0] crc_serial(logic [7:0] state, word_t word);
    logic [7:0] crc;
    crc = state;
    for (int i = WordWidth - 1; i >= 0; i--) begin
      if (crc[7] ^ word[i]) crc = (crc << 1) ^ CrcPoly;
      else crc = crc << 1;
    end
    return crc;
  endfunction

  function automatic logic [7:0][CrcInputs-1:0] crc_taps();
    logic [          7:0][CrcInputs-1:0] taps;
    logic [CrcInputs-1:0]                unit;
    logic [          7:0]                column;
    for (int k = 0; k < CrcInputs; k++) begin
      unit   = CrcInputs'(1) << k;
      column = crc_serial(unit[CrcInputs-1-:8], unit[WordWidth-1:0]);
      for (int o = 0; o < 8; o++) taps[o][k] = column[o];
    end
    return taps;
  endfunction

  localparam logic [7:0][CrcInputs-1:0] CrcTaps = crc_taps();

  // One XOR tree per CRC bit
  function automatic logic [7:0] crc_word(logic [7:0] state, word_t word);
    logic [CrcInputs-1:0] bits;
    logic [          7:0] crc;
    bits = {state, word};
    for (int o = 0; o < 8; o++) crc[o] = ^(CrcTaps[o] & bits);
    return crc;
  endfunction

  // Bit errors against the alignment pattern, counted in a tree that
  // saturates one above the tolerance
  localparam int unsigned Saturate = FrameAlignTolerance + 1;

  function automatic logic align_found(word_t word);
    logic [2:0] count[WordWidth];
    logic [3:0] sum;
    for (int i = 0; i < WordWidth; i++) count[i] = 3'(word[i] ^ AlignPattern[i]);
    for (int width = WordWidth / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        sum      = 4'(count[2*i]) + 4'(count[2*i+1]);
        count[i] = (sum > 4'(Saturate)) ? 3'(Saturate) : sum[2:0];
      end
    end
    return count[0] <= 3'(FrameAlignTolerance);
  endfunction

  // ===========================================================================
  // Row counter
  // ===========================================================================

  // header_q marks rows 0 to 2 as the last row taken, so the overhead rows
  // are found without a compare on the count
  logic                run;
  logic                enable_q;
  logic                aligned_q;
  logic                take;
  logic                in_frame_q;
  logic [RowWidth-1:0] row_q;
  logic [RowWidth-1:0] row_index;
  logic [         2:0] header_q;

  assign run       = enable_i && aligned_i;
  assign take      = run && row_i.valid && (row_i.first || in_frame_q);
  assign row_index = row_i.first ? '0 : row_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
      row_q      <= '0;
      header_q   <= '0;
    end else if (!run) begin
      in_frame_q <= 1'b0;
      row_q      <= '0;
      header_q   <= '0;
    end else if (take) begin
      in_frame_q <= 1'b1;
      row_q      <= row_index;
      header_q   <= row_i.first ? 3'b001 : {header_q[1:0], 1'b0};
    end
  end

  // ===========================================================================
  // Alignment word and delivery setting
  // ===========================================================================

  logic align_ok_q;
  logic all_rows_q;
  logic align_found_all;

  always_comb begin
    align_found_all = 1'b1;
    for (int lane = 0; lane < NumLanes; lane++) begin
      align_found_all &= align_found(row_i.data[lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_ok_q <= 1'b0;
      all_rows_q <= 1'b0;
    end else if (take && row_i.first) begin
      align_ok_q <= align_found_all;
      all_rows_q <= all_rows_i;
    end
  end

  // ===========================================================================
  // Overhead capture, CRC and agreement
  // ===========================================================================

  // The CRC runs over both overhead words with the received CRC byte, so a
  // good overhead leaves a zero remainder.
  logic                                   at_high;
  logic                                   at_low;
  overhead_high_t     [NumLanes-1:0]      high_q;
  logic               [NumLanes-1:0][7:0] crc_q;
  logic               [NumLanes-1:0][7:0] crc_next;
  logic               [NumPairs-1:0]      high_equal;
  logic               [NumPairs-1:0]      high_equal_q;
  logic               [NumLanes-1:0]      good;
  logic               [NumLanes-1:0]      good_q;
  logic               [NumLanes-1:0]      has_partner;
  logic                                   read;
  lane_t                                  read_lane;
  logic                                   read_q;
  lane_t                                  read_lane_q;
  overhead_low_t                          read_low_q;
  overhead_low_t      [NumLanes-1:0]      low;
  kvr_frm_mode_mask_t                     checking;
  kvr_frm_mode_mask_t                     checking_q;
  logic                                   decide_q;

  assign at_high = take && !row_i.first && header_q[RowMarker];
  assign at_low  = take && !row_i.first && header_q[RowOverhead];
  assign low     = row_i.data;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      crc_next[lane] = crc_word(header_q[RowMarker] ? CrcInit : crc_q[lane], row_i.data[lane]);
      good[lane]     = crc_next[lane] == '0;
    end
  end

  // Lane pairs in the order (0,1), (0,2) .. (1,2) ..
  always_comb begin
    int pair;
    pair        = 0;
    high_equal  = '0;
    has_partner = '0;
    for (int lower = 0; lower < NumLanes; lower++) begin
      for (int upper = lower + 1; upper < NumLanes; upper++) begin
        high_equal[pair] = row_i.data[lower] == row_i.data[upper];
        if (good[lower] && good[upper] && high_equal_q[pair] && high_equal[pair]) begin
          has_partner[lower] = 1'b1;
        end
        pair++;
      end
    end
  end

  always_comb begin
    read      = |has_partner;
    read_lane = '0;
    for (int lane = NumLanes - 1; lane >= 0; lane--) begin
      if (has_partner[lane]) read_lane = lane_t'(lane);
    end
  end

  // Entries named by a good overhead
  always_comb begin
    checking = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (good[lane]) begin
        checking[high_q[lane].mode] = 1'b1;
        if (high_q[lane].req || low[lane].cd != '0) checking[high_q[lane].req_mode] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (at_high) begin
      high_q       <= row_i.data;
      crc_q        <= crc_next;
      high_equal_q <= high_equal;
    end
    if (at_low) begin
      good_q      <= good;
      read_lane_q <= read_lane;
      read_low_q  <= low[read_lane];
    end
  end

  // The checking mask is asserted from the cycle in which the table is
  // compared until the cycle in which frame_o presents the decision, where
  // the switch unit compares REQ_MODE.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q     <= 1'b0;
      decide_q   <= 1'b0;
      checking_q <= '0;
    end else if (!run) begin
      read_q     <= 1'b0;
      decide_q   <= 1'b0;
      checking_q <= '0;
    end else begin
      decide_q <= at_low;
      if (at_low) begin
        read_q     <= read;
        checking_q <= checking;
      end else if (!decide_q) begin
        checking_q <= '0;
      end
    end
  end

  // ===========================================================================
  // Frame mode
  // ===========================================================================

  logic                            mode_valid_q;
  mode_t                           mode_q;
  logic                            schedule_hit;
  logic                            expect_valid;
  mode_t                           expect_mode;
  rows_t                           expect_rows;
  logic                            expect_confirmed;
  overhead_high_t                  read_high;
  rows_t                           read_entry;
  logic                            read_confirmed;
  logic                            frame_has_mode;
  mode_t                           frame_mode;
  rows_t                           frame_rows;
  gap_t                            frame_gap;
  gap_t                            expect_gap;
  gap_t                            read_gap;
  logic                            frame_drop;
  logic                            frame_mismatch;
  logic                            frame_switched;
  logic                            decide;
  logic           [ErrorWidth-1:0] crc_errors;

  assign schedule_hit = schedule_i.valid && schedule_i.next;
  assign expect_valid = schedule_hit || mode_valid_q;
  assign expect_mode  = schedule_hit ? schedule_i.mode : mode_q;
  assign expect_rows  = table_i[expect_mode];
  assign read_high    = high_q[read_lane_q];
  assign read_entry   = table_i[read_high.mode];
  assign decide       = decide_q && run;

  // Both gaps are formed beside the rules to keep the subtract off their path
  assign expect_gap   = DataRowsGap - GapWidth'(expect_rows);
  assign read_gap     = DataRowsGap - GapWidth'(read_high.rows);

  always_comb begin
    expect_confirmed = 1'b0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (good_q[lane] && high_q[lane].mode == expect_mode
          && high_q[lane].rows == expect_rows) begin
        expect_confirmed = 1'b1;
      end
    end
    expect_confirmed &= expect_valid && expect_rows != '0;
  end

  assign read_confirmed = read_q && read_high.rows == read_entry && read_entry != '0;

  // Rules in order of precedence, a frame without its alignment word first
  always_comb begin
    frame_has_mode = expect_valid;
    frame_mode     = expect_mode;
    frame_rows     = expect_rows;
    frame_gap      = expect_gap;
    frame_drop     = 1'b0;
    frame_mismatch = 1'b0;
    frame_switched = 1'b0;
    if (!align_ok_q) begin
      frame_drop = expect_valid;
    end else if (expect_confirmed) begin
      frame_switched = schedule_hit;
    end else if (read_confirmed) begin
      frame_has_mode = 1'b1;
      frame_mode     = read_high.mode;
      frame_rows     = read_high.rows;
      frame_gap      = read_gap;
      frame_mismatch = expect_valid;
    end else if (good_q != '0 || (schedule_i.hold && !schedule_hit)) begin
      // While the switch unit holds rule 3 off, a frame without a good
      // overhead may be the far end's switch frame, so it is not taken in E
      frame_has_mode = 1'b0;
      frame_drop     = expect_valid;
    end
  end

  always_comb begin
    crc_errors = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      crc_errors += ErrorWidth'(!good_q[lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_valid_q <= 1'b0;
      mode_q       <= '0;
    end else if (!run) begin
      mode_valid_q <= 1'b0;
      mode_q       <= '0;
    end else if (decide) begin
      mode_valid_q <= frame_has_mode;
      mode_q       <= frame_has_mode ? frame_mode : '0;
    end
  end

  // ===========================================================================
  // Frame counter
  // ===========================================================================

  logic               fc_valid_q;
  logic [FcWidth-1:0] fc_next_q;
  logic               fc_error;

  assign fc_error = read_q && fc_valid_q && read_high.fc != fc_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fc_valid_q <= 1'b0;
      fc_next_q  <= '0;
    end else if (!run) begin
      fc_valid_q <= 1'b0;
      fc_next_q  <= '0;
    end else if (decide) begin
      if (read_q) begin
        fc_valid_q <= 1'b1;
        fc_next_q  <= read_high.fc + 1'b1;
      end else begin
        fc_next_q <= fc_next_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Frame state at the row register
  // ===========================================================================

  // A decision is loaded before the first data row of its frame reaches the
  // row register and after the last data row of the frame before has left.
  logic  has_mode_q;
  logic  deliver_q;
  mode_t out_mode_q;
  rows_t rows_q;
  gap_t  gap_q;
  logic  out_all_q;
  logic  first_pending_q;
  logic  loss_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      has_mode_q <= 1'b0;
      deliver_q  <= 1'b0;
    end else if (!run) begin
      has_mode_q <= 1'b0;
      deliver_q  <= 1'b0;
    end else if (decide) begin
      has_mode_q <= frame_has_mode;
      deliver_q  <= frame_has_mode && !frame_drop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (decide) begin
      out_mode_q <= frame_mode;
      rows_q     <= frame_rows;
      gap_q      <= frame_gap;
      out_all_q  <= all_rows_q;
    end
  end

  // ===========================================================================
  // Row register and payload accumulator
  // ===========================================================================

  logic  stage_valid_q;
  logic  stage_marker_q;
  logic  stage_overhead_q;
  logic  stage_data_q;
  logic  stage_last_q;
  beat_t stage_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= take;
    end
  end

  always_ff @(posedge clk_i) begin
    stage_marker_q   <= !row_i.first && header_q[RowAlign];
    stage_overhead_q <= !row_i.first && (header_q[RowMarker] || header_q[RowOverhead]);
    stage_data_q     <= row_index >= FirstData;
    stage_last_q     <= row_index == LastRow;
    stage_beat_q     <= row_i.data;
  end

  // Data row r is a payload row when rP mod D + P reaches D, so the
  // accumulator holds rP mod D and is compared with D - P.
  gap_t acc_q;
  gap_t acc_less;
  logic data_step;
  logic payload;
  logic deliver;
  logic loss_set;

  assign acc_less  = acc_q - gap_q;
  assign payload   = !acc_less[GapWidth-1];
  assign data_step = stage_valid_q && stage_data_q && has_mode_q;

  // A row taken while aligned still leaves when aligned_i falls behind it
  assign deliver   = data_step && deliver_q && (payload || out_all_q) && enable_i;
  assign loss_set  = (decide && frame_drop) || (enable_i && aligned_q && !aligned_i);

  always_ff @(posedge clk_i) begin
    if (decide) begin
      acc_q <= '0;
    end else if (data_step) begin
      acc_q <= payload ? acc_less : acc_q + GapWidth'(rows_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_pending_q <= 1'b0;
      loss_pending_q  <= 1'b0;
    end else if (!enable_i) begin
      first_pending_q <= 1'b0;
      loss_pending_q  <= 1'b0;
    end else begin
      if (decide) begin
        first_pending_q <= 1'b1;
      end else if (deliver) begin
        first_pending_q <= 1'b0;
      end
      if (loss_set) begin
        loss_pending_q <= 1'b1;
      end else if (deliver) begin
        loss_pending_q <= 1'b0;
      end
    end
  end

  always_comb begin
    out_row_o            = '0;
    out_row_o.valid      = deliver;
    out_row_o.last       = stage_last_q;
    out_row_o.user.mode  = out_mode_q;
    out_row_o.user.fec   = !payload;
    out_row_o.user.loss  = loss_pending_q;
    out_row_o.user.first = first_pending_q;
    out_row_o.data       = stage_beat_q;
  end

  // ===========================================================================
  // BIP-8
  // ===========================================================================

  kvr_frm_marker_t [NumLanes-1:0]      marker;
  logic            [NumLanes-1:0][7:0] bip_q;
  logic            [NumLanes-1:0]      bip_error;
  logic                                bip_check;

  assign marker    = stage_beat_q;
  assign bip_check = stage_valid_q && stage_marker_q && has_mode_q;

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      bip_error[lane] = marker[lane].bip != bip_q[lane] || marker[lane].bip_n != ~bip_q[lane];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (stage_valid_q && stage_marker_q) begin
        bip_q[lane] <= word_bip(stage_beat_q[lane]);
      end else if (stage_valid_q && stage_overhead_q || data_step && payload) begin
        bip_q[lane] <= bip_q[lane] ^ word_bip(stage_beat_q[lane]);
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  logic                                lost_q;
  logic                                decided_q;
  logic                                read_out_q;
  logic                                switched_q;
  kvr_frm_frame_event_t                frame_event_q;
  logic                 [NumLanes-1:0] bip_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q      <= 1'b0;
      aligned_q     <= 1'b0;
      lost_q        <= 1'b0;
      decided_q     <= 1'b0;
      read_out_q    <= 1'b0;
      switched_q    <= 1'b0;
      frame_event_q <= '0;
      bip_error_q   <= '0;
    end else begin
      enable_q      <= enable_i;
      aligned_q     <= run;
      lost_q        <= (enable_q && !enable_i) || (enable_i && aligned_q && !aligned_i);
      decided_q     <= decide;
      read_out_q    <= decide && read_q;
      switched_q    <= decide && frame_switched;
      frame_event_q <= '0;
      if (decide) begin
        frame_event_q.crc_errors <= crc_errors;
        frame_event_q.fc_error   <= fc_error;
        frame_event_q.mismatch   <= frame_mismatch;
        frame_event_q.drop_frame <= frame_drop;
      end
      bip_error_q <= (bip_check && run) ? bip_error : '0;
    end
  end

  assign frame_o.lost     = lost_q;
  assign frame_o.decide   = decided_q;
  assign frame_o.read     = read_out_q;
  assign frame_o.switched = switched_q;
  assign frame_o.mode_valid = mode_valid_q;
  assign frame_o.mode     = mode_q;
  assign frame_o.overhead = {read_high, read_low_q};

  assign mode_o.valid     = mode_valid_q;
  assign mode_o.mode      = mode_q;
  assign mode_o.checking  = checking_q;

  always_comb begin
    event_o           = '0;
    event_o.frame     = frame_event_q;
    event_o.bip_error = bip_error_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  // Rising edges since reset, saturating at the longest span of a property.
  // A property that spans n edges up to its last sample also requires n
  // edges since reset there, so that no sample it takes is older than the
  // reset, which a reset of one edge would otherwise allow.
  localparam int unsigned MaxSpan   = Latency;
  localparam int unsigned SpanWidth = $clog2(MaxSpan + 1);

  typedef logic [SpanWidth-1:0] span_t;

  span_t edges_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edges_q <= '0;
    end else if (edges_q != span_t'(MaxSpan)) begin
      edges_q <= edges_q + 1'b1;
    end
  end

  a_first_after_last :
  assert property (disable iff (!rst_ni) take && row_i.first && in_frame_q |-> row_q == LastRow);

  a_last_then_first :
  assert property (disable iff (!rst_ni) take && !row_i.first |-> row_q != LastRow);

  a_latency :
  assert property (disable iff (!rst_ni) take ##Latency edges_q >= span_t'(Latency) |->
      stage_valid_q);

  a_decided_before_data :
  assert property (disable iff (!rst_ni) stage_valid_q && stage_data_q |-> !decide_q);

  a_last_is_payload :
  assert property (disable iff (!rst_ni) data_step && stage_last_q |-> payload);

  a_acc_bound :
  assert property (disable iff (!rst_ni) has_mode_q |-> acc_q < DataRowsGap);

  a_fec_only_all_rows :
  assert property (disable iff (!rst_ni) out_row_o.valid && out_row_o.user.fec |-> out_all_q);

  a_checking_window :
  assert property (disable iff (!rst_ni) checking_q != '0 |-> decide_q || decided_q);

  a_decide_pulse :
  assert property (disable iff (!rst_ni) frame_o.decide ##1 edges_q >= span_t'(1) |->
      !frame_o.decide);

  a_quiet_disabled :
  assert property (disable iff (!rst_ni) !enable_q |-> event_o == '0 && !frame_o.decide
      && !out_row_o.valid);

  a_no_reset_valid :
  assert property (!rst_ni |-> !out_row_o.valid && !frame_o.decide);
`endif

endmodule
