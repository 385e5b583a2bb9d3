// -----------------------------------------------------------------------------
// tb_kvr_frm_deskew.sv : unit testbench of the lane deskew
// -----------------------------------------------------------------------------

`include "kvr_frm_typedef.svh"

module tb_kvr_frm_deskew;

  import kvr_frm_pkg::*;

  localparam kvr_frm_cfg_t Cfg        = KvrFrmDefaultCfg;
  localparam int unsigned  NumLanes   = Cfg.NumLanes;
  localparam int unsigned  FrameWords = Cfg.LaneFrameWords;
  localparam int unsigned  Depth      = Cfg.DeskewDepth;
  localparam int unsigned  SkewLimit  = Depth / 2;
  localparam int unsigned  SkewWidth  = skew_w(Cfg);

  // Design latency from the latest lane's word of a row to the row on row_o
  localparam int unsigned RowLatency = 3;

  `KVR_FRM_TYPEDEF_ALL(Cfg)

  typedef logic [WordWidth:0] entry_t;
  typedef logic [NumLanes-1:0][SkewWidth-1:0] skews_t;

  // ===========================================================================
  // Clock, reset and device under test
  // ===========================================================================

  logic                                 clk = 1'b0;
  logic                                 rst_n;
  logic                                 enable;
  kvr_frm_lane_word_t    [NumLanes-1:0] word;
  kvr_frm_lane_lock_t    [NumLanes-1:0] lock;
  kvr_frm_row_t                         row;
  kvr_frm_deskew_state_t                state;

  always #5 clk = ~clk;

  kvr_frm_deskew #(
      .Cfg           (Cfg),
      .lane_word_t   (kvr_frm_lane_word_t),
      .lane_lock_t   (kvr_frm_lane_lock_t),
      .row_t         (kvr_frm_row_t),
      .deskew_state_t(kvr_frm_deskew_state_t)
  ) dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .enable_i(enable),
      .word_i  (word),
      .lock_i  (lock),
      .row_o   (row),
      .state_o (state)
  );

  // ===========================================================================
  // Check tally
  // ===========================================================================

  int unsigned passed;
  int unsigned failed;

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL %0t: %s", $time, message);
      end
    end
  endfunction

  // ===========================================================================
  // Line model
  // ===========================================================================

  // Physical lane k carries logical stream lane_stream[k] and shows
  // lane_number[k] on its lock. Word p of a stream is row p mod M of frame
  // p / M. A lane runs lane_ahead[k] words ahead of the transmitter and sends
  // a word when one is due and no gap holds it, so lanes with gaps catch up.
  // A random gap is taken only while the lane lags by fewer than gap_lag
  // words. A lane that is unlocked for a while locks again by itself and
  // reads its number at its next row 1, and a lane that shows a wrong number
  // for a while returns to its own.
  int unsigned            lane_stream     [NumLanes];
  int unsigned            lane_number     [NumLanes];
  int unsigned            lane_ahead      [NumLanes];
  longint unsigned        lane_pos        [NumLanes];
  bit                     lane_locked     [NumLanes];
  bit                     lane_numbered   [NumLanes];
  int unsigned            lane_hold       [NumLanes];
  int unsigned            lane_unlock     [NumLanes];
  int unsigned            lane_renumber   [NumLanes];
  bit                     lane_force_align[NumLanes];
  bit                     lane_clear_align[NumLanes];
  logic            [31:0] stream_key      [NumLanes];
  longint unsigned        produced;
  int unsigned            produce_pct;
  int unsigned            gap_pct;
  int unsigned            gap_lag;
  longint unsigned        cycle;

  // Cycle in which the last lane sent each word position, and how many sent it
  longint unsigned        sent_cycle      [longint unsigned];
  int unsigned            sent_count      [longint unsigned];

  function automatic logic [31:0] stream_word(int unsigned stream, longint unsigned pos);
    logic [31:0] tag;
    tag = {3'(stream), 17'(pos / FrameWords), 12'(pos % FrameWords)};
    return tag ^ stream_key[stream];
  endfunction

  function automatic void place_lanes(longint unsigned start);
    produced = start;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      lane_pos[lane] = start + lane_ahead[lane];
    end
  endfunction

  function automatic void drive_lanes();
    if ($urandom_range(99) < produce_pct) produced++;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      bit          due;
      bit          send;
      bit          gap;
      int unsigned row_number;
      due  = lane_pos[lane] < produced + lane_ahead[lane];
      gap  = $urandom_range(99) < gap_pct && lane_pos[lane] + gap_lag > produced + lane_ahead[lane];
      send = due && lane_hold[lane] == 0 && !gap;
      if (lane_hold[lane] != 0) lane_hold[lane]--;
      if (lane_unlock[lane] != 0) begin
        lane_unlock[lane]--;
        lane_locked[lane]   = lane_unlock[lane] == 0;
        lane_numbered[lane] = 1'b0;
      end
      if (lane_renumber[lane] != 0) begin
        lane_renumber[lane]--;
        if (lane_renumber[lane] == 0) lane_number[lane] = lane_stream[lane];
      end
      word[lane].valid = 1'b0;
      word[lane].align = 1'($urandom);
      word[lane].word  = $urandom;
      if (send) begin
        row_number = int'(lane_pos[lane] % FrameWords);
        if (lane_locked[lane] && row_number == RowMarker) lane_numbered[lane] = 1'b1;
        word[lane].valid = lane_locked[lane];
        word[lane].align = row_number == 0;
        word[lane].word  = stream_word(lane_stream[lane], lane_pos[lane]);
        if (lane_locked[lane] && row_number != 0 && lane_force_align[lane]) begin
          word[lane].align = 1'b1;
          lane_force_align[lane] = 1'b0;
        end
        if (lane_locked[lane] && row_number == 0 && lane_clear_align[lane]) begin
          word[lane].align = 1'b0;
          lane_clear_align[lane] = 1'b0;
        end
        if (lane_locked[lane]) begin
          sent_cycle[lane_pos[lane]] = cycle;
          if (sent_count.exists(lane_pos[lane])) sent_count[lane_pos[lane]]++;
          else sent_count[lane_pos[lane]] = 1;
        end
        lane_pos[lane]++;
      end
      lock[lane].locked       = lane_locked[lane];
      lock[lane].number_valid = lane_locked[lane] && lane_numbered[lane];
      lock[lane].number       = LaneIdWidth'(lane_number[lane]);
    end
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // The model keeps every store as a queue and follows the deskew rules with
  // the unit's timing choices, which are these:
  // - Each lane keeps the row of its last word, counted from its row 0 and
  //   from 0 while it is unlocked or the unit is disabled. An attempt starts
  //   in the first qualifying cycle in which every lane's row, as it was
  //   before the cycle, is above DeskewDepth/2, or else in the cycle of the
  //   second row 0 of physical lane 0. Those row 0 words are counted from the
  //   first qualifying cycle and again from the cycle after the stores are
  //   emptied. An attempt lasts until the stores are emptied. Within it a
  //   lane writes from its next row 0, which may be in the start cycle.
  // - The lane map is taken in the cycle of the first row 0 written.
  // - A skew error is taken as soon as a lane has written more than
  //   DeskewDepth/2 words while another has not written its row 0.
  // - A row is read in the cycle after every store holds a word, and leaves
  //   two cycles later. A row with unequal row 0 flags loses the alignment
  //   in the cycle after its read.
  // - A loss or error empties the stores in the cycle it is found, and the
  //   row read in that cycle or the one before is dropped.
  // - Pulses and the skew follow one cycle after their event.
  typedef struct {
    bit            row_valid;
    bit            row_first;
    kvr_frm_beat_t row_data;
    bit            aligned;
    bit            skew_error;
    bit            align_loss;
    skews_t        skew;
  } expect_t;

  bit          ref_aligned;
  bit          ref_attempt;
  bit          ref_zero_seen;
  int unsigned ref_row     [NumLanes];
  bit          ref_started [NumLanes];
  int unsigned ref_written [NumLanes];
  int unsigned ref_map     [NumLanes];
  entry_t      ref_store   [NumLanes] [$];
  bit          ref_pending;
  entry_t      ref_read    [NumLanes];
  expect_t     expected;

  function automatic void ref_empty();
    ref_aligned   = 1'b0;
    ref_attempt   = 1'b0;
    ref_zero_seen = 1'b0;
    ref_pending   = 1'b0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      ref_started[lane] = 1'b0;
      ref_written[lane] = 0;
      ref_store[lane].delete();
    end
  endfunction

  function automatic void ref_reset();
    ref_empty();
    for (int unsigned lane = 0; lane < NumLanes; lane++) ref_row[lane] = 0;
    expected = '{default: '0};
  endfunction

  function automatic void ref_step();
    bit      engaged;
    bit      qualified;
    bit      attempt;
    bit      rows_above;
    bit      lane_zero;
    bit      seen       [NumLanes];
    bit      writes     [NumLanes];
    bit      all_start;
    bit      over;
    bit      overflow;
    bit      mismatch;
    bit      reading;
    bit      loss;
    bit      skew_error;
    bit      flush;
    bit      any_flag;
    bit      all_flags;
    expect_t next;

    next            = expected;
    next.row_valid  = 1'b0;
    next.skew_error = 1'b0;
    next.align_loss = 1'b0;

    // Qualification
    engaged         = 1'b0;
    qualified       = enable;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      engaged |= ref_started[lane];
      seen[lane] = 1'b0;
    end
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (!lock[lane].locked || !lock[lane].number_valid) qualified = 1'b0;
      else if (engaged && int'(lock[lane].number) != ref_map[lane]) qualified = 1'b0;
      else if (lock[lane].number >= NumLanes || seen[lock[lane].number]) qualified = 1'b0;
      else seen[lock[lane].number] = 1'b1;
    end

    // Attempt start
    rows_above = 1'b1;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (ref_row[lane] <= SkewLimit) rows_above = 1'b0;
    end
    lane_zero = word[0].valid && word[0].align;
    attempt   = qualified && (ref_attempt || rows_above || (lane_zero && ref_zero_seen));

    // Events of the cycle
    all_start = !ref_aligned;
    over      = 1'b0;
    overflow  = 1'b0;
    reading   = ref_aligned;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      writes[lane] = attempt && word[lane].valid && (ref_started[lane] || word[lane].align);
      if (!(ref_started[lane] || writes[lane])) all_start = 1'b0;
      if (ref_written[lane] > SkewLimit) over = 1'b1;
      if (writes[lane] && ref_store[lane].size() == Depth) overflow = 1'b1;
      if (ref_store[lane].size() == 0) reading = 1'b0;
    end

    any_flag  = 1'b0;
    all_flags = 1'b1;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      any_flag |= ref_read[lane][WordWidth];
      all_flags &= ref_read[lane][WordWidth];
    end
    mismatch        = ref_pending && any_flag && !all_flags;
    skew_error      = qualified && !ref_aligned && over;
    loss            = enable && ref_aligned && (!qualified || overflow || mismatch);
    flush           = !qualified || skew_error || loss;

    next.skew_error = skew_error;
    next.align_loss = loss;
    if (!enable) begin
      next.skew = '0;
    end else if (qualified && (all_start || skew_error)) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        next.skew[lane] = SkewWidth'(ref_written[lane]);
      end
    end

    // Row read in the previous cycle
    if (ref_pending && !flush) begin
      next.row_valid = 1'b1;
      next.row_first = all_flags;
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        next.row_data[ref_map[lane]] = ref_read[lane][WordWidth-1:0];
      end
    end

    // Stores
    if (flush) begin
      ref_empty();
    end else begin
      ref_pending = reading;
      if (reading) begin
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          ref_read[lane] = ref_store[lane].pop_front();
        end
      end
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        if (writes[lane]) begin
          ref_store[lane].push_back({word[lane].align, word[lane].word});
          ref_written[lane]++;
          ref_started[lane] = 1'b1;
        end
      end
      if (!engaged) begin
        for (int unsigned lane = 0; lane < NumLanes; lane++) begin
          ref_map[lane] = lock[lane].number;
        end
      end
      if (all_start) ref_aligned = 1'b1;
      if (lane_zero) ref_zero_seen = 1'b1;
      ref_attempt = attempt;
    end

    // Rows of the lanes
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (!enable || !lock[lane].locked) ref_row[lane] = 0;
      else if (word[lane].valid && word[lane].align) ref_row[lane] = 0;
      else if (word[lane].valid && ref_row[lane] <= SkewLimit) ref_row[lane]++;
    end
    next.aligned = ref_aligned;
    expected     = next;
  endfunction

  // ===========================================================================
  // Output checks
  // ===========================================================================

  // Every row out is compared with the reference model in the cycle it is
  // due. The scoreboard also decodes the rows on its own: every logical lane
  // must carry its own stream at one word position, positions run on by one
  // within an alignment and only grow across alignments, the first row of an
  // alignment is row 0, first marks exactly row 0, and the row leaves
  // RowLatency cycles after its latest word.
  bit              want_first;
  longint unsigned first_pos;
  bit              have_last;
  longint unsigned last_pos;
  int unsigned     rows_out;
  int unsigned     align_losses;
  int unsigned     skew_errors;
  int unsigned     alignments;
  int unsigned     aligned_cycles;
  int unsigned     latency_seen;

  function automatic void check_outputs();
    longint unsigned        pos;
    logic            [31:0] tag;
    bit                     lanes_ok;

    check(row.valid === expected.row_valid, $sformatf("row valid %b", row.valid));
    if (row.valid && expected.row_valid) begin
      check(row.first === expected.row_first && row.data === expected.row_data, $sformatf(
            "row %b %h, want %b %h", row.first, row.data, expected.row_first, expected.row_data));
    end
    check(state.aligned === expected.aligned, $sformatf("aligned %b", state.aligned));
    check(state.skew_error === expected.skew_error, $sformatf("skew error %b", state.skew_error));
    check(state.align_loss === expected.align_loss, $sformatf("loss %b", state.align_loss));
    check(state.skew === expected.skew, $sformatf("skew %h, want %h", state.skew, expected.skew));

    if (state.align_loss) align_losses++;
    if (state.skew_error) skew_errors++;
    if (!state.aligned) want_first = 1'b1;
    else aligned_cycles++;

    if (row.valid === 1'b1) begin
      lanes_ok = 1'b1;
      pos      = 0;
      for (int unsigned number = 0; number < NumLanes; number++) begin
        tag = row.data[number] ^ stream_key[number];
        if (number == 0) pos = longint'(tag[28:12]) * FrameWords + tag[11:0];
        if (tag[31:29] != 3'(number) || longint'(tag[28:12]) * FrameWords + tag[11:0] != pos
            || tag[11:0] >= FrameWords) begin
          lanes_ok = 1'b0;
        end
      end
      check(lanes_ok, $sformatf("row %h is not one word position in lane order", row.data));
      check(row.first == (pos % FrameWords == 0), $sformatf(
            "first %b on row %0d", row.first, pos % FrameWords));
      if (want_first) begin
        first_pos = pos;
        check(pos % FrameWords == 0, $sformatf("alignment starts at row %0d", pos % FrameWords));
        check(!have_last || pos > last_pos, $sformatf("position %0d repeats", pos));
        alignments++;
      end else begin
        check(pos == last_pos + 1, $sformatf("position %0d follows %0d", pos, last_pos));
      end
      if (sent_count.exists(pos) && sent_count[pos] == NumLanes) begin
        latency_seen = int'(cycle - sent_cycle[pos]);
        check(latency_seen == RowLatency, $sformatf("row latency %0d", latency_seen));
      end else begin
        check(1'b0, $sformatf("row at position %0d was not sent on every lane", pos));
      end
      sent_cycle.delete(pos);
      sent_count.delete(pos);
      want_first = 1'b0;
      have_last  = 1'b1;
      last_pos   = pos;
      rows_out++;
    end
  endfunction

  // ===========================================================================
  // Cycle step
  // ===========================================================================

  // Inputs change on the falling edge, where the outputs seen belong to the
  // cycle that ends on the next rising edge. Cases change the line model
  // just after a rising edge, so the next falling edge takes the change.
  int unsigned reset_hold;
  int unsigned disable_hold;

  always @(negedge clk) begin
    cycle++;
    check_outputs();
    rst_n  = reset_hold == 0;
    enable = disable_hold == 0;
    if (reset_hold != 0) reset_hold--;
    if (disable_hold != 0) disable_hold--;
    drive_lanes();
    if (!rst_n) ref_reset();
    else ref_step();
  end

  task automatic run(int unsigned cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  task automatic run_until_aligned(int unsigned limit, output bit done);
    done = 1'b0;
    for (int unsigned count = 0; count < limit && !done; count++) begin
      run(1);
      done = state.aligned === 1'b1;
    end
  endtask

  // ===========================================================================
  // Case plans
  // ===========================================================================

  typedef enum {
    DisturbLock,
    DisturbSwap,
    DisturbBadNumber,
    DisturbExtraFlag,
    DisturbMissingFlag,
    DisturbHold,
    DisturbDisable,
    DisturbReset,
    DisturbResetEdge
  } disturb_e;

  // A case places one or more lines, each with a lane order and skews, and
  // expects each to align. It then disturbs the line, and every disturbance
  // but the enable and the reset must cost exactly one alignment.
  int unsigned lines;
  bit          straddle;
  bit          spread;
  int unsigned skew_limit;
  bit          exact_skew;
  bit          never_aligns;
  int unsigned deliver_cycles;
  disturb_e    disturbances   [$];

  // Alignment takes at most two retries of one frame each, plus the time a
  // held lane needs to catch up
  localparam int unsigned AlignLimit = 3 * FrameWords + 14 * Depth;

  // An attempt starts by lane 0's second row 0 after an error at the latest,
  // and its first lane is over the limit DeskewDepth/2 + 1 words later
  localparam int unsigned SpreadCycles   = 8 * FrameWords;
  localparam int unsigned SpreadInterval = 2 * FrameWords + SkewLimit + 1;

  function automatic bit plan_case(string name);
    lines          = 1;
    straddle       = 1'b0;
    spread         = 1'b0;
    skew_limit     = SkewLimit;
    exact_skew     = 1'b1;
    never_aligns   = 1'b0;
    deliver_cycles = FrameWords + 2 * Depth;
    produce_pct    = 100;
    gap_pct        = 0;
    gap_lag        = 0;
    disturbances.delete();
    case (name)
      "orders": begin
        lines = 1;
        for (int unsigned count = 2; count <= NumLanes; count++) lines *= count;
        if (NumLanes > 4) lines = 8;
      end
      "skew_zero":  skew_limit = 0;
      "straddle": begin
        lines      = 8;
        straddle   = 1'b1;
        skew_limit = (SkewLimit < 40) ? SkewLimit : 40;
      end
      "skew_limit": ;
      "skew_over": begin
        skew_limit   = SkewLimit + 1;
        never_aligns = 1'b1;
      end
      "spread":     spread = 1'b1;
      "gaps": begin
        skew_limit     = SkewLimit / 2;
        exact_skew     = 1'b0;
        deliver_cycles = 3 * FrameWords;
        produce_pct    = 80;
        gap_pct        = 15;
        gap_lag        = Depth / 8;
      end
      "lock_loss":  disturbances.push_back(DisturbLock);
      "number_change": begin
        disturbances.push_back(DisturbSwap);
        disturbances.push_back(DisturbBadNumber);
      end
      "flag_mismatch": begin
        disturbances.push_back(DisturbExtraFlag);
        disturbances.push_back(DisturbMissingFlag);
      end
      "overflow": begin
        skew_limit  = SkewLimit / 2;
        exact_skew  = 1'b0;
        produce_pct = 80;
        disturbances.push_back(DisturbHold);
      end
      "enable":     disturbances.push_back(DisturbDisable);
      "reset":      disturbances.push_back(DisturbReset);
      "reset_edge": begin
        disturbances.push_back(DisturbResetEdge);
        disturbances.push_back(DisturbResetEdge);
      end
      default:      return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // ===========================================================================
  // Lines
  // ===========================================================================

  int unsigned order[NumLanes];

  // Next order in lexicographic order, the first after the last
  function automatic void next_order();
    int          pivot;
    int          low;
    int          high;
    int unsigned swap;
    pivot = NumLanes - 2;
    while (pivot >= 0 && order[pivot] >= order[pivot+1]) pivot--;
    if (pivot >= 0) begin
      high = NumLanes - 1;
      while (order[high] <= order[pivot]) high--;
      swap         = order[high];
      order[high]  = order[pivot];
      order[pivot] = swap;
    end
    low  = pivot + 1;
    high = NumLanes - 1;
    while (low < high) begin
      swap        = order[low];
      order[low]  = order[high];
      order[high] = swap;
      low++;
      high--;
    end
  endfunction

  function automatic void random_order();
    int unsigned pick;
    int unsigned swap;
    for (int unsigned lane = 0; lane < NumLanes; lane++) order[lane] = lane;
    for (int unsigned lane = NumLanes - 1; lane > 0; lane--) begin
      pick        = $urandom_range(lane);
      swap        = order[lane];
      order[lane] = order[pick];
      order[pick] = swap;
    end
  endfunction

  // Lanes locked in the current order with skews up to the limit, one lane at
  // 0 and one at the limit. Every line starts past the words of the one
  // before.
  function automatic void place_line();
    int unsigned low;
    int unsigned high;
    low  = $urandom_range(NumLanes - 1);
    high = (low + 1 + $urandom_range(NumLanes - 2)) % NumLanes;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      lane_stream[lane]   = order[lane];
      lane_number[lane]   = order[lane];
      lane_locked[lane]   = 1'b1;
      lane_numbered[lane] = 1'b1;
      lane_hold[lane]     = 0;
      lane_unlock[lane]   = 0;
      lane_renumber[lane] = 0;
      lane_ahead[lane]    = $urandom_range(skew_limit);
    end
    lane_ahead[low]  = 0;
    lane_ahead[high] = skew_limit;
    place_lanes(produced + longint'($urandom_range(4 * FrameWords)) + 2 * FrameWords);
  endfunction

  // One lane early by the skew limit of the case and the others together.
  // The unit is enabled, so the lanes qualify, after the early lane's row 0
  // and before the row 0 of the others. The first frame whose row 0 comes
  // after the enable on every lane is returned.
  task automatic place_straddled(output longint unsigned frame);
    int unsigned early;
    int unsigned lead;
    early = $urandom_range(NumLanes - 1);
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      lane_stream[lane]   = order[lane];
      lane_number[lane]   = order[lane];
      lane_locked[lane]   = 1'b1;
      lane_numbered[lane] = 1'b1;
      lane_hold[lane]     = 0;
      lane_unlock[lane]   = 0;
      lane_renumber[lane] = 0;
      lane_ahead[lane]    = 0;
    end
    lane_ahead[early] = skew_limit;
    disable_hold      = 4 * FrameWords;
    place_lanes(produced + longint'($urandom_range(FrameWords)) + 2 * FrameWords);

    // Words of the early lane after its row 0 when the lanes qualify
    lead = 1 + $urandom_range(skew_limit - 2);
    run(2);
    while (lane_pos[early] % FrameWords != lead) run(1);
    frame        = lane_pos[early] / FrameWords + 1;
    disable_hold = 0;
  endtask

  // Physical lane q late by q x M/L words
  function automatic int unsigned spread_delay(int unsigned lane);
    return lane * FrameWords / NumLanes;
  endfunction

  function automatic void place_spread();
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      lane_stream[lane]   = order[lane];
      lane_number[lane]   = order[lane];
      lane_locked[lane]   = 1'b1;
      lane_numbered[lane] = 1'b1;
      lane_hold[lane]     = 0;
      lane_unlock[lane]   = 0;
      lane_renumber[lane] = 0;
      lane_ahead[lane]    = spread_delay(NumLanes - 1) - spread_delay(lane);
    end
    place_lanes(produced + longint'($urandom_range(4 * FrameWords)) + 2 * FrameWords);
  endfunction

  // Only the first lane of the attempt is over the limit, at DeskewDepth/2 + 1
  // words, and a lane d words behind it has written DeskewDepth/2 + 1 - d
  function automatic void check_spread_skews();
    int unsigned first;
    int unsigned over;
    int unsigned behind;
    int unsigned want;
    first = 0;
    over  = 0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (int'(state.skew[lane]) == SkewLimit + 1) begin
        first = lane;
        over++;
      end
    end
    check(over == 1, $sformatf("spread lanes: %0d lanes over the limit, skew %h", over,
                               state.skew));
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      behind = (spread_delay(lane) + FrameWords - spread_delay(first)) % FrameWords;
      want   = (behind > SkewLimit) ? 0 : SkewLimit + 1 - behind;
      check(int'(state.skew[lane]) == want, $sformatf(
            "spread lanes: lane %0d skew %0d, want %0d", lane, state.skew[lane], want));
    end
  endfunction

  // With no gaps the skew of a lane is its lead over the latest lane
  function automatic void check_skews(string label);
    int unsigned low;
    low = lane_ahead[0];
    for (int unsigned lane = 1; lane < NumLanes; lane++) begin
      if (lane_ahead[lane] < low) low = lane_ahead[lane];
    end
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      check(int'(state.skew[lane]) == lane_ahead[lane] - low, $sformatf(
            "%s: lane %0d skew %0d", label, lane, state.skew[lane]));
    end
  endfunction

  function automatic void disturb(disturb_e kind);
    int unsigned lane;
    int unsigned other;
    int unsigned swap;
    lane  = $urandom_range(NumLanes - 1);
    other = (lane + 1 + $urandom_range(NumLanes - 2)) % NumLanes;
    case (kind)
      DisturbLock: begin
        lane_locked[lane]   = 1'b0;
        lane_numbered[lane] = 1'b0;
        lane_unlock[lane]   = FrameWords / 4;
      end
      DisturbSwap: begin
        swap               = lane_stream[lane];
        lane_stream[lane]  = lane_stream[other];
        lane_stream[other] = swap;
        lane_number[lane]  = lane_stream[lane];
        lane_number[other] = lane_stream[other];
      end
      DisturbBadNumber: begin
        lane_number[lane] = (NumLanes < MaxLanes) ? $urandom_range(MaxLanes - 1, NumLanes) :
            lane_number[other];
        lane_renumber[lane] = 2 * FrameWords;
      end
      DisturbExtraFlag:   lane_force_align[lane] = 1'b1;
      DisturbMissingFlag: lane_clear_align[lane] = 1'b1;
      DisturbHold:        lane_hold[lane] = 2 * Depth;
      DisturbDisable:     disable_hold = 20;
      DisturbReset:       reset_hold = 3;
      DisturbResetEdge:   reset_hold = 1;
      default:            ;
    endcase
  endfunction

  // ===========================================================================
  // Case run
  // ===========================================================================

  task automatic run_case();
    bit              done;
    longint unsigned frame;
    int unsigned rows_before;
    int unsigned events_before;
    int unsigned losses;
    int unsigned errors;
    string       label;

    random_order();
    if (lines > 1) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) order[lane] = lane;
    end

    // Each line is placed under a soft reset and must align cleanly
    for (int unsigned line = 0; line < lines; line++) begin
      label = $sformatf("order %p", order);
      if (straddle) begin
        place_straddled(frame);
        run_until_aligned(FrameWords + SkewLimit + 4, done);
        check(done, $sformatf("%s: straddled start not aligned within a frame", label));
        check(skew_errors == 0, $sformatf("%s: straddled start, %0d skew errors", label,
                                          skew_errors));
        if (done) begin
          check_skews(label);
          run(RowLatency + 1);
          check(first_pos == frame * FrameWords, $sformatf(
                "%s: aligned at position %0d, want row 0 of frame %0d", label, first_pos, frame));
        end
      end else if (spread) begin
        disable_hold = 4;
        place_spread();
        run(4);
        errors = 0;
        repeat (SpreadCycles) begin
          run(1);
          if (state.skew_error === 1'b1) begin
            errors++;
            check_spread_skews();
          end
        end
        check(aligned_cycles == 0 && rows_out == 0, "spread lanes: aligned");
        check(errors >= SpreadCycles / SpreadInterval, $sformatf(
              "spread lanes: %0d skew errors in %0d cycles", errors, SpreadCycles));
      end else if (never_aligns) begin
        disable_hold = 4;
        place_line();
        run(4);
        run(6 * FrameWords);
        check(aligned_cycles == 0 && rows_out == 0, "skew beyond the limit: aligned");
        check(skew_errors >= 4, $sformatf("skew beyond the limit: %0d skew errors", skew_errors));
      end else begin
        disable_hold = 4;
        place_line();
        run(4);
        run_until_aligned(AlignLimit, done);
        check(done, $sformatf("%s: not aligned within %0d cycles", label, AlignLimit));
        if (done && exact_skew) check_skews(label);
        rows_before   = rows_out;
        events_before = align_losses + skew_errors;
        run(deliver_cycles);
        check(rows_out - rows_before >= FrameWords / 2, $sformatf("%s: too few rows", label));
        check(align_losses + skew_errors == events_before, $sformatf("%s: event", label));
      end
      if (NumLanes <= 4) next_order();
      else random_order();
    end

    // Each disturbance is followed by a new clean alignment
    losses = align_losses;
    foreach (disturbances[index]) begin
      label = disturbances[index].name();

      // A reset of one edge lands in the cycle after an alignment, inside
      // the span of the properties that follow the first row out
      if (disturbances[index] == DisturbResetEdge) begin
        disable_hold = 4;
        run(8);
        run_until_aligned(AlignLimit, done);
        check(done, $sformatf("%s: no alignment before the reset", label));
      end
      disturb(disturbances[index]);
      if (!(disturbances[index] inside {DisturbDisable, DisturbReset, DisturbResetEdge})) losses++;
      run(FrameWords + 2 * Depth);
      check(align_losses == losses, $sformatf("%s: %0d losses", label, align_losses));
      run_until_aligned(AlignLimit, done);
      check(done, $sformatf("%s: no new alignment", label));
      rows_before = rows_out;
      run(FrameWords + 2 * Depth);
      check(rows_out - rows_before >= FrameWords / 2, $sformatf("%s: too few rows", label));
      check(align_losses == losses, $sformatf("%s: loss after the new alignment", label));
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string       name;
    int unsigned seed;

    seed = 1;
    name = "orders";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("case=%s", name));
    void'($urandom(seed));

    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      stream_key[lane]       = $urandom;
      lane_ahead[lane]       = 0;
      lane_force_align[lane] = 1'b0;
      lane_clear_align[lane] = 1'b0;
      lane_locked[lane]      = 1'b0;
      lane_numbered[lane]    = 1'b0;
      lane_number[lane]      = lane;
      lane_stream[lane]      = lane;
      lane_hold[lane]        = 0;
      lane_unlock[lane]      = 0;
      lane_renumber[lane]    = 0;
    end
    cycle          = 0;
    aligned_cycles = 0;
    want_first     = 1'b1;
    have_last      = 1'b0;
    place_lanes(0);

    rst_n        = 1'b0;
    enable       = 1'b1;
    reset_hold   = (name == "reset_edge") ? 0 : 3;
    disable_hold = 0;
    ref_reset();

    if (plan_case(name)) begin
      run(4);
      run_case();
    end else begin
      check(1'b0, $sformatf("unknown case %s", name));
    end

    $display("L %0d, M %0d, DeskewDepth %0d, seed %0d: %0d rows, %0d alignments, %0d losses,",
             NumLanes, FrameWords, Depth, seed, rows_out, alignments, align_losses,
             " %0d skew errors", skew_errors);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0 && passed > 0) $display("PASS %s", name);
    else $display("FAIL %s", name);
    $finish;
  end

endmodule
