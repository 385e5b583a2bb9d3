// -----------------------------------------------------------------------------
// tb_kvr_frm_lane.sv : unit testbench of the receive lane
// -----------------------------------------------------------------------------

`include "kvr_frm_typedef.svh"

module tb_kvr_frm_lane;

  import kvr_frm_pkg::*;

  localparam kvr_frm_cfg_t    Cfg        = KvrFrmDefaultCfg;
  localparam longint unsigned Latency    = 2;
  localparam int unsigned     MaxReports = 20;

  `KVR_FRM_TYPEDEF_ALL(Cfg)

  typedef struct packed {
    kvr_frm_lane_word_t   word;
    kvr_frm_lane_lock_t   lock;
    kvr_frm_lane_status_t status;
    logic                 loss;
  } view_t;

  typedef struct {
    longint unsigned due;
    view_t           view;
  } expect_t;

  logic                 clk;
  logic                 rst_ni;
  logic                 enable;
  logic                 valid;
  logic [WordWidth-1:0] data;
  kvr_frm_lane_word_t   word;
  kvr_frm_lane_lock_t   lock;
  kvr_frm_lane_status_t status;
  logic                 lock_loss;

  kvr_frm_lane #(
      .Cfg        (Cfg),
      .lane_word_t(kvr_frm_lane_word_t),
      .lane_lock_t(kvr_frm_lane_lock_t)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_ni),
      .enable_i   (enable),
      .valid_i    (valid),
      .data_i     (data),
      .word_o     (word),
      .lock_o     (lock),
      .status_o   (status),
      .lock_loss_o(lock_loss)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Results
  // ===========================================================================

  string           case_name;
  int unsigned     passed;
  int unsigned     failed;
  longint unsigned cycle;
  int unsigned     words_checked;
  int unsigned     aligns_checked;
  int unsigned     losses_checked;
  int unsigned     changes_checked;

  function automatic void fail(string message, string detail = "");
    failed++;
    if (failed <= MaxReports) begin
      $display("  cycle %0d: %s", cycle, message);
      if (detail != "") $display("  cycle %0d: %s", cycle, detail);
    end
  endfunction

  function automatic string show(view_t view);
    return $sformatf({"valid %0b align %0b word %08x lock %0b/%0b/%0d state %0d",
                      " number %0b/%0d offset %0d loss %0b"}, view.word.valid, view.word.align,
                     view.word.word, view.lock.locked, view.lock.number_valid, view.lock.number,
                     view.status.state, view.status.number_valid, view.status.number,
                     view.status.offset, view.loss);
  endfunction

  // ===========================================================================
  // Comparison
  // ===========================================================================

  // A taken word is due Latency cycles later. Between due words the lane shows
  // no word, no loss and the lock of the last due word. Clearing the enable or
  // asserting the reset drops every word in flight and shows the reset view
  // from the next cycle.
  expect_t pending[$];
  view_t   held;
  view_t   reset_view;

  task automatic compare();
    view_t actual;
    view_t expected;
    bit    due;

    actual = '{word: word, lock: lock, status: status, loss: lock_loss};
    due    = pending.size() != 0 && pending[0].due == cycle;
    if (due) begin
      expected = pending.pop_front().view;
      if (expected.status.state != held.status.state) changes_checked++;
      held            = expected;
      held.word.valid = 1'b0;
      held.word.align = 1'b0;
      held.loss       = 1'b0;
    end else begin
      expected = held;
    end

    // The word bits matter only with valid
    if (!expected.word.valid) actual.word.word = expected.word.word;

    if (actual !== expected) begin
      fail($sformatf("expected %s", show(expected)), $sformatf("actual   %s", show(actual)));
    end else begin
      passed++;
      if (expected.word.valid) words_checked++;
      if (expected.word.align) aligns_checked++;
      if (expected.loss) losses_checked++;
    end
  endtask

  // ===========================================================================
  // Stimulus file
  // ===========================================================================

  int file;

  task automatic run_file(string folder);
    int                     frame_length;
    int                     cycles;
    int                     fields;
    logic                   rst_value;
    logic                   enable_value;
    logic                   valid_value;
    logic                   has_record;
    logic [  WordWidth-1:0] data_value;
    logic                   out_valid;
    logic                   out_align;
    logic [  WordWidth-1:0] out_word;
    kvr_frm_lock_e          state;
    logic                   number_valid;
    logic [            7:0] number;
    logic [OffsetWidth-1:0] offset;
    logic                   loss;
    logic                   locked;
    logic                   lock_valid;
    logic [LaneIdWidth-1:0] lock_number;
    expect_t                entry;

    file = $fopen({folder, "/stim.txt"}, "r");
    if (file == 0) $fatal(1, "%s: no stimulus file in %s", case_name, folder);
    if ($fscanf(file, "%d %d", frame_length, cycles) != 2) $fatal(1, "%s: no header", case_name);
    if (frame_length != int'(Cfg.LaneFrameWords)) begin
      $fatal(1, "%s: file made for M = %0d, build has %0d", case_name, frame_length,
             Cfg.LaneFrameWords);
    end

    for (int line = 0; line < cycles; line++) begin
      fields = $fscanf(file, "%d %d %d %h %d %d %d %h %d %d %d %d %d %d %d %d", rst_value,
                       enable_value, valid_value, data_value, has_record, out_valid, out_align,
                       out_word, state, number_valid, number, offset, loss, locked, lock_valid,
                       lock_number);
      if (fields != 16) $fatal(1, "%s: stimulus line %0d is short", case_name, line + 2);

      @(negedge clk);
      compare();

      rst_ni = rst_value;
      enable = enable_value;
      valid  = valid_value;
      data   = data_value;

      if (!rst_value || !enable_value) begin
        pending.delete();
        held = reset_view;
      end else if (has_record) begin
        if (!valid_value) $fatal(1, "%s: record on a cycle without a word", case_name);
        entry.due  = cycle + Latency;
        entry.view = '{
            word: '{valid: out_valid, align: out_align, word: out_word},
            lock: '{locked: locked, number_valid: lock_valid, number: lock_number},
            status: '{state: state, number_valid: number_valid, number: number, offset: offset},
            loss: loss
        };
        pending.push_back(entry);
      end
      cycle++;
    end
    $fclose(file);

    // Drain the words still in flight
    repeat (Latency + 2) begin
      @(negedge clk);
      compare();
      valid = 1'b0;
      cycle++;
    end
    if (pending.size() != 0) fail($sformatf("%0d expected words never came due", pending.size()));
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    string folder;

    if (!$value$plusargs("case=%s", case_name)) case_name = "unnamed";
    if (!$value$plusargs("dir=%s", folder)) $fatal(1, "no +dir= case folder");

    reset_view = '0;
    held       = reset_view;
    rst_ni     = 1'b0;
    enable     = 1'b0;
    valid      = 1'b0;
    data       = '0;
    cycle      = 0;

    run_file(folder);

    if (words_checked == 0 || changes_checked == 0) fail("no word or lock change was checked");
    if (failed == 0) begin
      $display("PASS %s: %0d cycles, %0d words, %0d rows 0, %0d lock changes, %0d losses",
               case_name, passed, words_checked, aligns_checked, changes_checked,
               losses_checked);
    end else begin
      $display("FAIL %s: %0d of %0d checks failed", case_name, failed, passed + failed);
    end
    $finish;
  end

endmodule
