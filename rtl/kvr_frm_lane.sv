// -----------------------------------------------------------------------------
// kvr_frm_lane.sv : lane bit alignment, lock and lane number
// -----------------------------------------------------------------------------

module kvr_frm_lane
  import kvr_frm_pkg::*;
#(
    parameter kvr_frm_cfg_t Cfg         = KvrFrmDefaultCfg,
    parameter type          lane_word_t = logic,
    parameter type          lane_lock_t = logic
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 enable_i,
    input  logic                 valid_i,
    input  logic [WordWidth-1:0] data_i,
    output lane_word_t           word_o,
    output lane_lock_t           lock_o,
    output kvr_frm_lane_status_t status_o,
    output logic                 lock_loss_o
);

  localparam int unsigned FrameWords  = Cfg.LaneFrameWords;
  localparam int unsigned RowWidth    = row_w(Cfg);
  localparam int unsigned Offsets     = WordWidth;
  localparam int unsigned WindowWidth = 2 * WordWidth;
  localparam int unsigned CountWidth  = $clog2(AlignTolerance + 2);
  localparam int unsigned MissWidth   = $clog2(LockMisses);
  localparam int unsigned NumberWidth = 8;

  // Cycles from a word on data_i to its realigned word on word_o
  localparam int unsigned Latency = 2;

  localparam logic [  RowWidth-1:0] FirstRow  = RowWidth'(RowAlign);
  localparam logic [  RowWidth-1:0] MarkerRow = RowWidth'(RowMarker);
  localparam logic [  RowWidth-1:0] LastRow   = RowWidth'(FrameWords - 1);
  localparam logic [ MissWidth-1:0] LastMiss  = MissWidth'(LockMisses - 1);

  localparam logic [CountWidth-1:0] MaxErrors = CountWidth'(AlignTolerance);
  localparam logic [CountWidth-1:0] Saturated = CountWidth'(AlignTolerance + 1);

  typedef logic [NumberWidth-1:0] number_t;

  typedef struct packed {
    logic                   hit;
    logic [OffsetWidth-1:0] offset;
  } pick_t;

  // Partial counts saturate one above the tolerance, which is all the check
  // needs and keeps the adder tree narrow
  function automatic logic within_tolerance(logic [WordWidth-1:0] errors);
    logic [CountWidth-1:0] counts[WordWidth];
    logic [  CountWidth:0] sum;
    for (int unsigned bit_index = 0; bit_index < WordWidth; bit_index++) begin
      counts[bit_index] = CountWidth'(errors[bit_index]);
    end
    for (int unsigned width = WordWidth >> 1; width > 0; width >>= 1) begin
      for (int unsigned index = 0; index < width; index++) begin
        sum           = counts[2*index] + counts[2*index+1];
        counts[index] = (sum > {1'b0, Saturated}) ? Saturated : CountWidth'(sum);
      end
    end
    return counts[0] <= MaxErrors;
  endfunction

  // ===========================================================================
  // Stage 1: window search, realignment and pattern errors
  // ===========================================================================

  logic                   take;
  logic                   primed_q;
  logic [  WordWidth-1:0] last_q;
  logic [WindowWidth-1:0] window;
  logic [  WordWidth-1:0] aligned;
  logic [    Offsets-1:0] exact;
  pick_t                  picks           [Offsets];
  logic [OffsetWidth-1:0] lock_offset;
  logic                   search_valid_q;
  logic                   search_hit_q;
  logic [OffsetWidth-1:0] search_offset_q;
  logic                   search_found_q;
  logic [  WordWidth-1:0] search_word_q;

  assign take    = enable_i && valid_i;
  assign window  = {last_q, data_i};
  assign aligned = WordWidth'((window << lock_offset) >> WordWidth);

  // The first word after an enable only fills the window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      primed_q <= 1'b0;
    end else if (!enable_i) begin
      primed_q <= 1'b0;
    end else if (valid_i) begin
      primed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      last_q <= data_i;
    end
  end

  always_comb begin
    for (int unsigned offset = 0; offset < Offsets; offset++) begin
      exact[offset] = window[WindowWidth-1-offset-:WordWidth] == AlignPattern;
    end
  end

  // Lowest offset wins
  always_comb begin
    for (int unsigned offset = 0; offset < Offsets; offset++) begin
      picks[offset] = '{hit: exact[offset], offset: OffsetWidth'(offset)};
    end
    for (int unsigned width = Offsets >> 1; width > 0; width >>= 1) begin
      for (int unsigned index = 0; index < width; index++) begin
        picks[index] = picks[2*index].hit ? picks[2*index] : picks[2*index+1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_valid_q <= 1'b0;
    end else begin
      search_valid_q <= take && primed_q;
    end
  end

  // The word is realigned with the offset of the current lock. A hit sets the
  // offset as its word leaves the next stage, so the word behind it is still
  // realigned with the old one. That word is row 1 of a lane in VERIFY, which
  // is neither compared nor delivered.
  always_ff @(posedge clk_i) begin
    search_hit_q    <= picks[0].hit;
    search_offset_q <= picks[0].offset;
    search_found_q  <= within_tolerance(aligned ^ AlignPattern);
    search_word_q   <= aligned;
  end

  // ===========================================================================
  // Stage 2: lock state, word position and lane number
  // ===========================================================================

  typedef struct packed {
    kvr_frm_lock_e          state;
    logic [RowWidth-1:0]    row;
    logic                   seen;
    logic [MissWidth-1:0]   misses;
    logic [OffsetWidth-1:0] offset;
    logic                   number_valid;
    number_t                number;
    logic                   pending_valid;
    logic                   loss;
    logic                   out_valid;
    logic                   out_align;
  } lane_state_t;

  localparam lane_state_t LaneReset = '{state: LaneHunt, default: '0};

  lane_state_t            lane_q;
  lane_state_t            lane_d;
  number_t                pending_q;
  number_t                pending_d;
  logic [  WordWidth-1:0] out_word_q;
  number_t                marker_lane;
  number_t                marker_lane_n;
  logic                   frame_start;
  logic                   marker_row;
  logic                   marker_agrees;

  assign {marker_lane, marker_lane_n} = search_word_q[WordWidth-1-:2*NumberWidth];

  assign lock_offset   = lane_q.offset;
  assign frame_start   = lane_q.row == FirstRow;
  assign marker_row    = lane_q.row == MarkerRow;
  assign marker_agrees = marker_lane == ~marker_lane_n;

  always_comb begin
    lane_d           = lane_q;
    lane_d.loss      = 1'b0;
    lane_d.out_valid = 1'b0;
    lane_d.out_align = 1'b0;
    pending_d        = pending_q;

    if (search_valid_q) begin
      lane_d.row = (lane_q.row == LastRow) ? '0 : lane_q.row + 1'b1;

      unique case (lane_q.state)
        LaneHunt: begin
          if (search_hit_q) begin
            lane_d.state  = LaneVerify;
            lane_d.row    = FirstRow + 1'b1;
            lane_d.seen   = 1'b0;
            lane_d.offset = search_offset_q;
          end
        end
        LaneVerify: begin
          if (frame_start) begin
            if (!search_found_q) begin
              lane_d.state = LaneHunt;
            end else if (lane_q.seen) begin
              lane_d.state  = LaneLocked;
              lane_d.misses = '0;
            end else begin
              lane_d.seen = 1'b1;
            end
          end
        end
        LaneLocked: begin
          if (frame_start) begin
            if (search_found_q) begin
              lane_d.misses = '0;
            end else if (lane_q.misses == LastMiss) begin
              lane_d.state = LaneHunt;
              lane_d.loss  = 1'b1;
            end else begin
              lane_d.misses = lane_q.misses + 1'b1;
            end
          end

          // Lane number
          if (marker_row) begin
            if (!marker_agrees || (lane_q.number_valid && marker_lane == lane_q.number)) begin
              lane_d.pending_valid = 1'b0;
            end else if (!lane_q.number_valid ||
                         (lane_q.pending_valid && marker_lane == pending_q)) begin
              lane_d.number_valid  = 1'b1;
              lane_d.number        = marker_lane;
              lane_d.pending_valid = 1'b0;
            end else begin
              lane_d.pending_valid = 1'b1;
              pending_d            = marker_lane;
            end
          end
        end
        default: lane_d.state = LaneHunt;
      endcase

      if (lane_d.state != LaneLocked) begin
        lane_d.number_valid  = 1'b0;
        lane_d.number        = '0;
        lane_d.pending_valid = 1'b0;
      end

      lane_d.out_valid = lane_d.state == LaneLocked;
      lane_d.out_align = lane_d.state == LaneLocked && frame_start;
    end
  end

  // A cleared enable is a soft reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q <= LaneReset;
    end else if (!enable_i) begin
      lane_q <= LaneReset;
    end else begin
      lane_q <= lane_d;
    end
  end

  always_ff @(posedge clk_i) begin
    pending_q  <= pending_d;
    out_word_q <= search_word_q;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    word_o       = '0;
    word_o.valid = lane_q.out_valid;
    word_o.align = lane_q.out_align;
    word_o.word  = out_word_q;
  end

  always_comb begin
    lock_o              = '0;
    lock_o.locked       = lane_q.state == LaneLocked;
    lock_o.number_valid = lane_q.number_valid && lane_q.number < number_t'(MaxLanes);
    lock_o.number       = lane_q.number[LaneIdWidth-1:0];
  end

  assign status_o = '{
          state:        lane_q.state,
          number_valid: lane_q.number_valid,
          number:       lane_q.number,
          offset:       lane_q.offset
      };

  assign lock_loss_o = lane_q.loss;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  if (FrameWords < 32 || FrameWords > 4096) begin : g_config_error
    $error("kvr_frm_lane: LaneFrameWords %0d out of range", FrameWords);
  end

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

  // Valid words delivered since the last row 0
  logic [   RowWidth:0] words_since_align_q;
  logic                 align_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_since_align_q <= '0;
      align_seen_q        <= 1'b0;
    end else if (!lock_o.locked) begin
      words_since_align_q <= '0;
      align_seen_q        <= 1'b0;
    end else if (word_o.valid) begin
      words_since_align_q <= word_o.align ? (RowWidth + 1)'(1) : words_since_align_q + 1'b1;
      align_seen_q        <= align_seen_q || word_o.align;
    end
  end

  // Offset that realigned the word in each stage
  logic [OffsetWidth-1:0] search_used_q;
  logic [OffsetWidth-1:0] out_used_q;

  always_ff @(posedge clk_i) begin
    search_used_q <= lock_offset;
    out_used_q    <= search_used_q;
  end

  StateLegal :
  assert property (lane_q.state inside {LaneHunt, LaneVerify, LaneLocked})
  else $error("kvr_frm_lane: illegal lock state %0d", lane_q.state);

  ControlKnown :
  assert property (!$isunknown({word_o.valid, word_o.align, lock_o, status_o, lock_loss_o}))
  else $error("kvr_frm_lane: unknown control output");

  InputKnown :
  assert property (enable_i |-> !$isunknown(valid_i))
  else $error("kvr_frm_lane: unknown valid_i");

  WordOnlyLocked :
  assert property (word_o.valid |-> lock_o.locked)
  else $error("kvr_frm_lane: word delivered while not locked");

  AlignOnlyValid :
  assert property (word_o.align |-> word_o.valid)
  else $error("kvr_frm_lane: align flag without a word");

  AlignOnlyRowZero :
  assert property (word_o.valid && align_seen_q |->
      word_o.align == (words_since_align_q == (RowWidth + 1)'(FrameWords)))
  else $error("kvr_frm_lane: align flag %0b after %0d words", word_o.align, words_since_align_q);

  WordLatency :
  assert property (word_o.valid && edges_q >= span_t'(Latency) |-> $past(take, Latency))
  else $error("kvr_frm_lane: word without a taken input %0d cycles earlier", Latency);

  WordOffset :
  assert property (word_o.valid && edges_q >= span_t'(Latency) |-> out_used_q == lane_q.offset)
  else $error("kvr_frm_lane: word realigned at offset %0d, lock at %0d", out_used_q,
              lane_q.offset);

  CheckOffset :
  assert property (search_valid_q && frame_start && lane_q.state != LaneHunt &&
      edges_q >= span_t'(1) |-> search_used_q == lane_q.offset)
  else $error("kvr_frm_lane: pattern checked at offset %0d, lock at %0d", search_used_q,
              lane_q.offset);

  LossFromLocked :
  assert property (lock_loss_o && edges_q >= span_t'(1) |->
      lane_q.state == LaneHunt && $past(lane_q.state == LaneLocked && enable_i))
  else $error("kvr_frm_lane: lock loss outside a LOCKED to HUNT change");

  LockedLeaves :
  assert property (lane_q.state == LaneLocked && enable_i ##1
      lane_q.state == LaneHunt && edges_q >= span_t'(1) |-> lock_loss_o)
  else $error("kvr_frm_lane: lock left without a loss pulse");

  LockedFromVerify :
  assert property (lane_q.state == LaneLocked && edges_q >= span_t'(1) &&
      !$past(lane_q.state == LaneLocked) |-> $past(lane_q.state == LaneVerify))
  else $error("kvr_frm_lane: LOCKED entered from HUNT");

  NumberOnlyLocked :
  assert property (lane_q.number_valid |-> lane_q.state == LaneLocked)
  else $error("kvr_frm_lane: lane number kept outside LOCKED");

  OffsetHeld :
  assert property (lane_q.state != LaneHunt && edges_q >= span_t'(1) &&
      $past(lane_q.state != LaneHunt) |-> $stable(lane_q.offset))
  else $error("kvr_frm_lane: offset changed during a lock");

  DisableClears :
  assert property (!enable_i ##1 edges_q >= span_t'(1) |->
      lane_q.state == LaneHunt && !word_o.valid && !lock_loss_o && !lane_q.number_valid)
  else $error("kvr_frm_lane: enable cleared without a soft reset");

`endif

endmodule
