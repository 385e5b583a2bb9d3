// -----------------------------------------------------------------------------
// tb_kvr_frm_deframe.sv : unit testbench of the alignment-word frame check
// -----------------------------------------------------------------------------

`include "kvr_frm_typedef.svh"

module tb_kvr_frm_deframe;

  import kvr_frm_pkg::*;

  localparam kvr_frm_cfg_t Cfg        = KvrFrmDefaultCfg;
  localparam int unsigned  NumLanes   = Cfg.NumLanes;
  localparam int unsigned  FrameWords = Cfg.LaneFrameWords;
  localparam int unsigned  DataRows   = FrameWords - 4;
  localparam int unsigned  MaxReports = 20;

  // Kinvara-FRM Interface Specification, sections 4.1 and 6.4
  localparam logic [31:0] Pattern   = 32'h3481_1E8E;
  localparam int unsigned Tolerance = 6;

  localparam int unsigned FrameMode = 1;

  `KVR_FRM_TYPEDEF_ALL(Cfg)

  typedef logic [NumLanes-1:0][31:0] beat_t;

  typedef struct {
    beat_t data;
    bit    first;
    bit    last;
    bit    loss;
  } beat_expect_t;

  // ===========================================================================
  // Clock, reset and device under test
  // ===========================================================================

  logic               clk = 1'b0;
  logic               rst_n;
  kvr_frm_table_t     mode_table;
  kvr_frm_row_t       row;
  kvr_frm_out_row_t   out_row;
  kvr_frm_rx_frame_t  frame;
  kvr_frm_rx_mode_t   mode;
  kvr_frm_rx_event_t  rx_event;

  always #5 clk = ~clk;

  kvr_frm_deframe #(
      .Cfg       (Cfg),
      .row_t     (kvr_frm_row_t),
      .out_row_t (kvr_frm_out_row_t),
      .rx_event_t(kvr_frm_rx_event_t)
  ) dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .enable_i  (1'b1),
      .all_rows_i(1'b0),
      .table_i   (mode_table),
      .aligned_i (1'b1),
      .row_i     (row),
      .schedule_i('0),
      .out_row_o (out_row),
      .frame_o   (frame),
      .mode_o    (mode),
      .event_o   (rx_event)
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
      if (failed <= MaxReports) $display("FAIL %0t: %s", $time, message);
    end
  endfunction

  // ===========================================================================
  // Frames
  // ===========================================================================

  // Row 0 of lane k of a frame differs from the pattern in errors[k] bits at
  // random places. Every other row is as the transmitter sends it, and every
  // overhead carries the frame's mode with a good CRC, so each frame after the
  // first has a known expected mode and the check alone decides its drop.
  int unsigned  payload_rows;
  beat_expect_t expected       [$];
  bit           loss_pending;
  int unsigned  frames_sent;
  int unsigned  drops_expected;
  int unsigned  drops_seen;
  int unsigned  beats_seen;
  int unsigned  gap_percent;

  function automatic bit is_payload(int unsigned data_row);
    return ((data_row + 1) * payload_rows) / DataRows > (data_row * payload_rows) / DataRows;
  endfunction

  function automatic logic [31:0] flip(logic [31:0] word, int unsigned count);
    int unsigned position;
    for (int unsigned done = 0; done < count;) begin
      position = $urandom_range(31);
      if (word[position] == Pattern[position]) begin
        word[position] = ~word[position];
        done++;
      end
    end
    return word;
  endfunction

  task automatic send_row(beat_t data, bit first);
    while ($urandom_range(99) < gap_percent) begin
      @(negedge clk);
      row.valid = 1'b0;
      row.first = 1'($urandom);
      for (int unsigned lane = 0; lane < NumLanes; lane++) row.data[lane] = $urandom;
    end
    @(negedge clk);
    row.valid = 1'b1;
    row.first = first;
    row.data  = data;
  endtask

  task automatic send_frame(int unsigned errors[NumLanes]);
    kvr_frm_overhead_t overhead;
    beat_t             beat;
    bit                drop;
    bit                first_beat;
    int unsigned       count;

    // Row 0 and the drop decision from the bits that differ
    drop = 1'b0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      beat[lane] = flip(Pattern, errors[lane]);
      count      = $countones(beat[lane] ^ Pattern);
      if (count > Tolerance) drop = 1'b1;
    end
    check(frames_sent != 0 || !drop, "the first frame must keep its alignment word");
    send_row(beat, 1'b1);

    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      beat[lane] = {8'(lane), ~8'(lane), 16'h00FF};
    end
    send_row(beat, 1'b0);

    overhead      = '0;
    overhead.fc   = 8'(frames_sent);
    overhead.mode = ModeWidth'(FrameMode);
    overhead.rows = RowsWidth'(payload_rows);
    overhead.crc  = overhead_crc(overhead);
    for (int unsigned lane = 0; lane < NumLanes; lane++) beat[lane] = overhead[63:32];
    send_row(beat, 1'b0);
    for (int unsigned lane = 0; lane < NumLanes; lane++) beat[lane] = overhead[31:0];
    send_row(beat, 1'b0);

    if (drop) begin
      drops_expected++;
      loss_pending = 1'b1;
    end
    first_beat = 1'b1;
    for (int unsigned data_row = 0; data_row < DataRows; data_row++) begin
      for (int unsigned lane = 0; lane < NumLanes; lane++) begin
        beat[lane] = is_payload(data_row) ? $urandom : 32'h0;
      end
      if (is_payload(data_row) && !drop) begin
        expected.push_back('{
            data: beat,
            first: first_beat,
            last: data_row == DataRows - 1,
            loss: loss_pending
        });
        first_beat   = 1'b0;
        loss_pending = 1'b0;
      end
      send_row(beat, 1'b0);
    end
    frames_sent++;
  endtask

  // ===========================================================================
  // Output checks
  // ===========================================================================

  beat_expect_t want;

  always @(posedge clk) begin
    if (rst_n) begin
      if (rx_event.frame.drop_frame) drops_seen++;
      if (out_row.valid) begin
        beats_seen++;
        if (expected.size() == 0) begin
          check(1'b0, $sformatf("beat %0d delivered, none expected", beats_seen));
        end else begin
          want = expected.pop_front();
          check(out_row.data == want.data && out_row.user.first == want.first
                && out_row.last == want.last && out_row.user.loss == want.loss
                && out_row.user.mode == ModeWidth'(FrameMode) && !out_row.user.fec, $sformatf(
                "beat %0d: first %b last %b loss %b mode %0d, want first %b last %b loss %b%s",
                beats_seen, out_row.user.first, out_row.last, out_row.user.loss,
                out_row.user.mode, want.first, want.last, want.loss,
                (out_row.data == want.data) ? "" : ", data differs"));
        end
      end
    end
  end

  // ===========================================================================
  // Cases
  // ===========================================================================

  int unsigned errors[NumLanes];

  function automatic void set_errors(int unsigned all, int unsigned lane = 0,
                                     int unsigned count = 0, int unsigned other = NumLanes);
    for (int unsigned index = 0; index < NumLanes; index++) errors[index] = all;
    errors[lane] = count;
    if (other < NumLanes) errors[other] = count;
  endfunction

  // Every count from 0 to 8 bits on one lane and on every lane, then random
  // counts, then bit errors at a ratio of 1e-2
  task automatic case_align_word();
    int unsigned lane;
    int unsigned other;

    set_errors(0);
    send_frame(errors);
    for (int unsigned count = 0; count <= 8; count++) begin
      lane  = $urandom_range(NumLanes - 1);
      other = (lane + 1 + $urandom_range(NumLanes - 2)) % NumLanes;
      set_errors(0, lane, count);
      send_frame(errors);
      set_errors(count);
      send_frame(errors);
      set_errors($urandom_range(Tolerance), lane, count, other);
      send_frame(errors);
    end
    for (int unsigned frame_index = 0; frame_index < 40; frame_index++) begin
      for (int unsigned index = 0; index < NumLanes; index++) begin
        errors[index] = ($urandom_range(3) == 0) ? $urandom_range(16) : $urandom_range(Tolerance);
      end
      send_frame(errors);
    end
    for (int unsigned frame_index = 0; frame_index < 200; frame_index++) begin
      for (int unsigned index = 0; index < NumLanes; index++) begin
        errors[index] = 0;
        for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
          if ($urandom_range(99) == 0) errors[index]++;
        end
      end
      send_frame(errors);
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string       name;
    int unsigned seed;

    seed = 1;
    name = "align_word";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("case=%s", name));
    void'($urandom(seed));

    payload_rows = DataRows - DataRows / 5;
    gap_percent  = 10;
    mode_table   = '0;
    mode_table[FrameMode] = RowsWidth'(payload_rows);
    row          = '0;
    rst_n        = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case (name)
      "align_word": case_align_word();
      default:      check(1'b0, $sformatf("unknown case %s", name));
    endcase

    @(negedge clk);
    row.valid = 1'b0;
    repeat (20) @(negedge clk);
    check(expected.size() == 0, $sformatf("%0d expected beats not delivered", expected.size()));
    check(drops_seen == drops_expected, $sformatf(
          "%0d frames dropped, want %0d", drops_seen, drops_expected));

    $display("L %0d, M %0d, seed %0d: %0d frames, %0d dropped, %0d beats", NumLanes, FrameWords,
             seed, frames_sent, drops_seen, beats_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0 && passed > 0) $display("PASS %s", name);
    else $display("FAIL %s", name);
    $finish;
  end

endmodule
