// -----------------------------------------------------------------------------
// tb_kvr_egress.sv : unit testbench of the decision and status output
// -----------------------------------------------------------------------------

`include "kvr_typedef.svh"

module tb_kvr_egress;

  import kvr_pkg::*;

  localparam kvr_cfg_t Cfg         = KvrDefaultCfg;
  localparam int unsigned ZMax     = Cfg.ZMax;
  localparam int unsigned AppWidth = Cfg.AppWidth;
  localparam int unsigned Delay    = 4;

  `KVR_TYPEDEF_ALL(Cfg)

  // ===========================================================================
  // Clock, reset and device under test
  // ===========================================================================

  logic                clk = 1'b0;
  logic                rst_n;
  logic                fin_valid;
  kvr_fin_job_t        fin_job;
  logic                fin_ready;
  kvr_rd_edge_t        rd_edge;
  kvr_app_col_t        rot_data;
  kvr_slot_rd_t        chan_rd;
  kvr_llr_col_t        chan_data;
  logic         [63:0] m_tdata;
  logic         [ 7:0] m_tkeep;
  logic                m_tvalid;
  logic                m_tready;
  logic                m_tlast;
  kvr_retire_t         retire;
  logic                busy;

  // The clock starts low without an edge, so no falling-edge process runs at
  // time zero while the reset is still high
  always #5 clk = ~clk;

  kvr_egress #(
      .Cfg      (Cfg),
      .rd_edge_t(kvr_rd_edge_t),
      .app_col_t(kvr_app_col_t),
      .llr_col_t(kvr_llr_col_t),
      .slot_rd_t(kvr_slot_rd_t),
      .fin_job_t(kvr_fin_job_t),
      .retire_t (kvr_retire_t)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .fin_valid_i    (fin_valid),
      .fin_job_i      (fin_job),
      .fin_ready_o    (fin_ready),
      .rd_edge_i      (rd_edge),
      .rot_data_i     (rot_data),
      .chan_rd_o      (chan_rd),
      .chan_data_i    (chan_data),
      .m_axis_tdata_o (m_tdata),
      .m_axis_tkeep_o (m_tkeep),
      .m_axis_tvalid_o(m_tvalid),
      .m_axis_tready_i(m_tready),
      .m_axis_tlast_o (m_tlast),
      .retire_o       (retire),
      .busy_o         (busy)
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
  // Frames and expected output
  // ===========================================================================

  typedef struct {
    kvr_fin_job_t job;
    int unsigned  z;
    int unsigned  cols;
    int unsigned  info_cols;
    kvr_app_col_t app[];
    kvr_llr_col_t chan[];
  } frame_t;

  typedef struct {
    logic [63:0] data;
    logic [7:0]  keep;
    logic        last;
    int unsigned frame;
  } beat_t;

  frame_t      frames         [$];
  beat_t       expected       [$];
  kvr_result_t expected_result[$];

  function automatic kvr_app_col_t random_app();
    kvr_app_col_t column;
    int unsigned  mode;
    mode = $urandom_range(3);
    for (int unsigned lane = 0; lane < ZMax; lane++) begin
      column[lane] = AppWidth'($urandom);
      if (mode == 0) column[lane] = '0;
      if (mode == 1 && $urandom_range(1) == 0) column[lane] = '0;
    end
    return column;
  endfunction

  function automatic kvr_llr_col_t random_llr();
    kvr_llr_col_t column;
    for (int unsigned lane = 0; lane < ZMax; lane++) column[lane] = 6'($urandom);
    return column;
  endfunction

  function automatic frame_t make_frame(int unsigned slot);
    frame_t frame;
    frame.z         = 8 * $urandom_range(2, ZMax / 8);
    frame.cols      = $urandom_range(1, 48);
    frame.info_cols = $urandom_range(1, frame.cols);
    case ($urandom_range(
        7
    ))
      0: frame.z = 16;
      1: frame.z = ZMax;
      2: frame.info_cols = frame.cols;
      3: frame.cols = $urandom_range(1, 3);
      default: ;
    endcase
    if (frame.info_cols > frame.cols) frame.info_cols = frame.cols;
    frame.app  = new[frame.cols];
    frame.chan = new[frame.cols];
    for (int unsigned c = 0; c < frame.cols; c++) begin
      frame.app[c]  = random_app();
      frame.chan[c] = random_llr();
    end
    frame.job                  = '0;
    frame.job.job.tag          = 16'($urandom);
    frame.job.job.profile      = 3'($urandom);
    frame.job.job.cap          = 6'($urandom_range(1, 32));
    frame.job.job.et_en        = 1'($urandom);
    frame.job.prof.z           = 9'(frame.z);
    frame.job.prof.layers      = 4'($urandom_range(1, 12));
    frame.job.prof.cols        = 6'(frame.cols);
    frame.job.prof.info_cols   = 6'(frame.info_cols);
    frame.job.prof.edge_base   = 9'($urandom);
    frame.job.prof.edge_count  = 10'($urandom_range(1, 100));
    frame.job.prof.valid       = 1'b1;
    frame.job.slot             = 2'(slot);
    frame.job.result.iters     = 6'($urandom_range(1, 32));
    frame.job.result.converged = 1'($urandom);
    frame.job.result.len_err   = 1'($urandom);
    frame.job.result.prof_err  = 1'($urandom);
    frame.job.result.changed   = 16'($urandom);
    return frame;
  endfunction

  // Written from the output format, bit by bit
  task automatic expect_frame(int unsigned index);
    frame_t      frame;
    int unsigned k;
    int unsigned changed;
    logic        bits    [$];
    beat_t       beat;
    kvr_result_t result;
    frame   = frames[index];
    k       = frame.info_cols * frame.z;
    changed = 0;
    for (int unsigned c = 0; c < frame.cols; c++) begin
      for (int unsigned j = 0; j < frame.z; j++) begin
        logic decided;
        logic channel;
        decided = frame.app[c][j][AppWidth-1];
        channel = frame.chan[c][j][5];
        if (decided != channel) changed++;
        if (c < frame.info_cols) bits.push_back(decided);
      end
    end
    for (int unsigned b = 0; b < (k + 63) / 64; b++) begin
      beat.data  = '0;
      beat.keep  = '0;
      beat.last  = 1'b0;
      beat.frame = index;
      for (int unsigned i = 0; i < 64; i++) begin
        if (64 * b + i < k) begin
          beat.data[i]   = bits[64*b+i];
          beat.keep[i/8] = 1'b1;
        end
      end
      expected.push_back(beat);
    end
    beat.data        = '0;
    beat.data[15:0]  = frame.job.job.tag;
    beat.data[21:16] = frame.job.result.iters;
    beat.data[24]    = frame.job.result.converged;
    beat.data[25]    = frame.job.result.len_err;
    beat.data[26]    = frame.job.result.prof_err;
    beat.data[47:32] = 16'(changed);
    beat.keep        = 8'hFF;
    beat.last        = 1'b1;
    expected.push_back(beat);
    result         = frame.job.result;
    result.changed = 16'(changed);
    expected_result.push_back(result);
  endtask

  // ===========================================================================
  // Read pipeline stand-in: rotated APP in R4, channel word the cycle after
  // ===========================================================================

  typedef struct {
    bit          fin;
    int unsigned frame;
    int unsigned col;
  } read_t;

  read_t       history       [$];
  read_t       chan_pending;
  int unsigned current_frame;

  always @(posedge clk) begin
    read_t entry;
    // chan_rd is the registered R3 copy of the read three cycles back
    if (rst_n && history.size() >= 3) begin
      read_t r3;
      r3 = history[2];
      check(chan_rd.valid == r3.fin, "channel read in R3");
      if (r3.fin) begin
        check(chan_rd.col == 6'(r3.col) && chan_rd.slot == frames[r3.frame].job.slot, $sformatf(
              "channel read col %0d slot %0d", chan_rd.col, chan_rd.slot));
      end
    end
    chan_pending.fin   = rst_n && chan_rd.valid && history.size() >= 3 && history[2].fin;
    chan_pending.frame = (history.size() >= 3) ? history[2].frame : 0;
    chan_pending.col   = int'(chan_rd.col);
    entry.fin          = rd_edge.valid && rd_edge.fin;
    entry.frame        = current_frame;
    entry.col          = int'(rd_edge.col);
    history.push_front(entry);
    if (history.size() > 8) void'(history.pop_back());
  end

  always @(negedge clk) begin
    if (history.size() >= Delay && history[Delay-1].fin) begin
      rot_data = frames[history[Delay-1].frame].app[history[Delay-1].col];
    end else begin
      rot_data = random_app();
    end
    if (chan_pending.fin) begin
      chan_data = frames[chan_pending.frame].chan[chan_pending.col];
    end else begin
      chan_data = random_llr();
    end
  end

  // ===========================================================================
  // Final-pass driver
  // ===========================================================================

  int unsigned read_gap;
  int unsigned fin_gap;

  task automatic idle_read();
    rd_edge       = kvr_rd_edge_t'($bits(kvr_rd_edge_t)'({$urandom, $urandom}));
    rd_edge.valid = 1'($urandom);
    rd_edge.fin   = 1'b0;
  endtask

  task automatic run_frame(int unsigned index);
    frame_t frame;
    frame = frames[index];
    repeat ($urandom_range(
        fin_gap
    )) begin
      idle_read();
      @(negedge clk);
    end
    fin_valid = 1'b1;
    fin_job   = frame.job;
    while (!fin_ready) begin
      idle_read();
      @(negedge clk);
    end
    idle_read();
    @(negedge clk);
    fin_valid     = 1'b0;
    fin_job       = kvr_fin_job_t'($bits(kvr_fin_job_t)'({$urandom, $urandom, $urandom, $urandom}));
    current_frame = index;
    expect_frame(index);
    for (int unsigned c = 0; c < frame.cols; c++) begin
      while ($urandom_range(
          99
      ) < read_gap) begin
        idle_read();
        @(negedge clk);
      end
      rd_edge       = kvr_rd_edge_t'($bits(kvr_rd_edge_t)'({$urandom, $urandom}));
      rd_edge.valid = 1'b1;
      rd_edge.fin   = 1'b1;
      rd_edge.col   = 6'(c);
      rd_edge.last  = c == frame.cols - 1;
      @(negedge clk);
    end
    idle_read();
  endtask

  // ===========================================================================
  // Sink, stability and retire checks
  // ===========================================================================

  int unsigned        stall_percent;
  int unsigned        beats_seen;
  int unsigned        frames_retired;
  bit                 retire_due;
  logic               last_tvalid;
  logic               last_tready;
  logic        [63:0] last_tdata;
  logic        [ 7:0] last_tkeep;
  logic               last_tlast;

  always @(negedge clk) begin
    if (!rst_n) begin
      m_tready    = 1'b0;
      last_tvalid = 1'b0;
      retire_due  = 1'b0;
    end else begin
      if (last_tvalid && !last_tready) begin
        check(m_tvalid && m_tdata == last_tdata && m_tkeep == last_tkeep && m_tlast == last_tlast,
              "output held under backpressure");
      end
      if (retire.valid) begin
        check(retire_due, "retire without a status beat");
        check(expected_result.size() != 0 && retire.result == expected_result[0], "retire result");
        if (expected_result.size() != 0) void'(expected_result.pop_front());
        retire_due = 1'b0;
        frames_retired++;
      end else begin
        check(!retire_due, "retire one cycle after the status beat");
        retire_due = 1'b0;
      end
      check(!(fin_ready && expected.size() != 0), "fin_ready while a frame is held");
      check(!(!busy && expected.size() != 0), "busy while a frame is held");
      m_tready = $urandom_range(99) >= stall_percent;
      if (m_tvalid && m_tready) begin
        if (expected.size() == 0) begin
          check(1'b0, "unexpected output beat");
        end else begin
          beat_t e;
          e = expected.pop_front();
          check(m_tdata == e.data && m_tkeep == e.keep && m_tlast == e.last, $sformatf(
                "frame %0d beat: got %h keep %h last %0b, expected %h keep %h last %0b",
                e.frame,
                m_tdata,
                m_tkeep,
                m_tlast,
                e.data,
                e.keep,
                e.last
                ));
          retire_due = e.last;
          beats_seen++;
        end
      end
      last_tvalid = m_tvalid;
      last_tready = m_tready;
      last_tdata  = m_tdata;
      last_tkeep  = m_tkeep;
      last_tlast  = m_tlast;
    end
  end

  // ===========================================================================
  // Phases
  // ===========================================================================

  task automatic run_frames(int unsigned count);
    int unsigned first;
    int unsigned guard;
    first = frames.size();
    for (int unsigned k = 0; k < count; k++) frames.push_back(make_frame(k % 2));
    for (int unsigned k = 0; k < count; k++) run_frame(first + k);
    guard = 0;
    while ((expected.size() != 0 || busy) && guard < 100000) begin
      @(negedge clk);
      guard++;
    end
    repeat (3) @(negedge clk);
    check(expected.size() == 0 && expected_result.size() == 0 && !busy && fin_ready,
          "all frames sent and retired");
  endtask

  // Reset while a frame is being sent under backpressure, then a frame
  // presented from the release of reset
  task automatic test_reset_midway();
    int unsigned index;
    index = frames.size();
    frames.push_back(make_frame(1));
    while (frames[index].cols < 16) frames[index] = make_frame(1);
    frames[index].info_cols = frames[index].cols;
    frames[index].job.prof.info_cols = 6'(frames[index].cols);
    stall_percent = 80;
    run_frame(index);
    repeat ($urandom_range(1, 10)) @(negedge clk);
    rst_n = 1'b0;
    expected.delete();
    expected_result.delete();
    history.delete();
    @(negedge clk);
    check(!m_tvalid && !fin_ready && !busy && !retire.valid, "outputs low in reset");
    index = frames.size();
    frames.push_back(make_frame(0));
    fin_valid = 1'b1;
    fin_job   = frames[index].job;
    @(negedge clk);
    rst_n = 1'b1;
    check(!fin_ready, "fin_ready low before edge 1");
    @(negedge clk);
    check(fin_ready, "fin_ready high after edge 1");
    @(negedge clk);
    fin_valid = 1'b0;
    check(!fin_ready, "fin taken at edge 2");
    current_frame = index;
    expect_frame(index);
    stall_percent = 20;
    for (int unsigned c = 0; c < frames[index].cols; c++) begin
      rd_edge       = '0;
      rd_edge.valid = 1'b1;
      rd_edge.fin   = 1'b1;
      rd_edge.col   = 6'(c);
      rd_edge.last  = c == frames[index].cols - 1;
      @(negedge clk);
    end
    idle_read();
    run_frames(0);
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  longint unsigned cycles;

  initial cycles = 0;

  always @(posedge clk) begin
    cycles++;
    if (cycles > 2_000_000) begin
      $display("FAIL: watchdog after %0d cycles", cycles);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "egress testbench timed out");
    end
  end

  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    passed         = 0;
    failed         = 0;
    beats_seen     = 0;
    frames_retired = 0;
    current_frame  = 0;
    fin_valid      = 1'b0;
    fin_job        = '0;
    rd_edge        = '0;
    chan_pending   = '{default: 0};
    rst_n          = 1'b1;

    // Reset starts high and falls at 1 ns, because a reset that starts low
    // has no edge and the asynchronous reset would never fire
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n         = 1'b1;

    // Full rate, then gaps, then heavy backpressure
    stall_percent = 0;
    read_gap      = 0;
    fin_gap       = 0;
    run_frames(30);
    stall_percent = 30;
    read_gap      = 30;
    fin_gap       = 20;
    run_frames(30);
    stall_percent = 90;
    read_gap      = 5;
    fin_gap       = 0;
    run_frames(10);

    test_reset_midway();
    stall_percent = 10;
    run_frames(10);
    // Every frame but the one cut by the reset retires
    check(frames_retired == frames.size() - 1, $sformatf(
          "frames retired %0d of %0d", frames_retired, frames.size()));

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "egress testbench failed");
    end
    $finish;
  end

endmodule
