// -----------------------------------------------------------------------------
// tb_kvr_ingest.sv : unit testbench of the input stream and channel slots
// -----------------------------------------------------------------------------

`include "kvr_typedef.svh"

module tb_kvr_ingest;

  import kvr_pkg::*;

  localparam kvr_cfg_t Cfg           = KvrDefaultCfg;
  localparam int unsigned ZMax       = Cfg.ZMax;
  localparam int unsigned MainFrames = 60;

  `KVR_TYPEDEF_ALL(Cfg)

  typedef enum int {
    EndNormal,
    EndEarly,
    EndMissing
  } frame_end_e;

  // ===========================================================================
  // Clock, reset and device under test
  // ===========================================================================

  logic                clk = 1'b0;
  logic                rst_n;
  logic         [63:0] s_tdata;
  logic                s_tvalid;
  logic                s_tready;
  logic                s_tlast;
  logic                job_valid;
  kvr_frame_t          job;
  logic                job_ready;
  logic                frame_valid;
  kvr_frame_t          frame;
  logic                frame_ready;
  logic                slot_free;
  logic         [ 1:0] slot_free_id;
  kvr_slot_rd_t        copy_rd;
  kvr_llr_col_t        copy_data;
  kvr_slot_rd_t        chan_rd;
  kvr_llr_col_t        chan_data;
  logic                busy;

  // The clock starts low without an edge, so no falling-edge process runs at
  // time zero while the reset is still high
  always #5 clk = ~clk;

  kvr_ingest #(
      .Cfg      (Cfg),
      .frame_t  (kvr_frame_t),
      .slot_rd_t(kvr_slot_rd_t),
      .llr_col_t(kvr_llr_col_t)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tdata_i (s_tdata),
      .s_axis_tvalid_i(s_tvalid),
      .s_axis_tready_o(s_tready),
      .s_axis_tlast_i (s_tlast),
      .job_valid_i    (job_valid),
      .job_i          (job),
      .job_ready_o    (job_ready),
      .frame_valid_o  (frame_valid),
      .frame_o        (frame),
      .frame_ready_i  (frame_ready),
      .slot_free_i    (slot_free),
      .slot_free_id_i (slot_free_id),
      .copy_rd_i      (copy_rd),
      .copy_data_o    (copy_data),
      .chan_rd_i      (chan_rd),
      .chan_data_o    (chan_data),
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
  // Frame plans and expected columns
  // ===========================================================================

  typedef struct {
    kvr_frame_t  job;
    int unsigned z;
    int unsigned cols;
    frame_end_e  ending;
    int unsigned frame_beats;
    int unsigned sent_beats;
    int unsigned last_beat;
    logic [63:0] beats[$];
  } plan_t;

  plan_t       plans     [$];
  int unsigned plan_base;

  function automatic logic [5:0] saturate(logic [7:0] container);
    int value;
    value = int'(signed'(container));
    if (value > 31) value = 31;
    if (value < -32) value = -32;
    return 6'(value);
  endfunction

  function automatic kvr_llr_col_t expected_column(int unsigned index, int unsigned col);
    kvr_llr_col_t column;
    int unsigned  position;
    int unsigned  beat;
    column = '0;
    for (int unsigned lane = 0; lane < plans[index].z; lane++) begin
      position = col * plans[index].z + lane;
      beat = position / 8;
      if (beat <= plans[index].last_beat && beat < plans[index].frame_beats) begin
        column[lane] = saturate(plans[index].beats[beat][8*(position%8)+:8]);
      end
    end
    return column;
  endfunction

  function automatic plan_t make_plan(bit short_frames);
    plan_t plan;
    int unsigned pick;
    plan.z = 8 * $urandom_range(2, ZMax / 8);
    plan.cols = short_frames ? $urandom_range(1, 4) : $urandom_range(1, 48);
    if ($urandom_range(5) == 0) plan.z = ($urandom_range(1) == 0) ? 16 : ZMax;
    plan.frame_beats = plan.cols * plan.z / 8;
    pick = $urandom_range(99);
    plan.ending = (pick < 70) ? EndNormal : (pick < 85) ? EndEarly : EndMissing;
    if (plan.ending == EndEarly && plan.frame_beats < 2) plan.ending = EndNormal;
    case (plan.ending)
      EndEarly: begin
        plan.last_beat  = ($urandom_range(3) == 0) ? 0 : $urandom_range(plan.frame_beats - 2);
        plan.sent_beats = plan.last_beat + 1;
      end
      EndMissing: begin
        plan.last_beat  = plan.frame_beats - 1;
        plan.sent_beats = plan.frame_beats + $urandom_range(1, 6);
      end
      default: begin
        plan.last_beat  = plan.frame_beats - 1;
        plan.sent_beats = plan.frame_beats;
      end
    endcase
    for (int unsigned b = 0; b < plan.sent_beats; b++) begin
      plan.beats.push_back({$urandom, $urandom});
    end
    plan.job                 = '0;
    plan.job.job.tag         = 16'($urandom);
    plan.job.job.profile     = 3'($urandom);
    plan.job.job.cap         = 6'($urandom_range(1, 32));
    plan.job.job.et_en       = 1'($urandom);
    plan.job.prof.z          = 9'(plan.z);
    plan.job.prof.layers     = 4'($urandom_range(1, 12));
    plan.job.prof.cols       = 6'(plan.cols);
    plan.job.prof.info_cols  = 6'($urandom_range(1, plan.cols));
    plan.job.prof.edge_base  = 9'($urandom);
    plan.job.prof.edge_count = 10'($urandom_range(1, 100));
    plan.job.prof.valid      = 1'b1;
    return plan;
  endfunction

  // ===========================================================================
  // Job source (queue of the register block)
  // ===========================================================================

  int unsigned jobs_accepted;
  int unsigned source_frame;
  bit          source_dropping;
  int unsigned job_gap;
  bit          hold_job_for_source;

  always @(posedge clk) begin
    if (job_valid && job_ready) jobs_accepted++;
  end

  task automatic drive_jobs(int unsigned count);
    for (int unsigned k = 0; k < count; k++) begin
      repeat ($urandom_range(job_gap)) @(negedge clk);
      // Sometimes hold the next job back until the stream of the previous
      // frame, drop included, has gone, to show tready does not need it
      if (hold_job_for_source && $urandom_range(1) == 0) begin
        while (source_frame < plan_base + k) @(negedge clk);
      end
      job_valid = 1'b1;
      job       = plans[plan_base+k].job;
      while (!job_ready) @(negedge clk);
      @(negedge clk);
      job_valid = 1'b0;
      job       = '0;
    end
  endtask

  // ===========================================================================
  // Stream source
  // ===========================================================================

  int unsigned source_gap;

  task automatic drive_stream(int unsigned count);
    for (int unsigned k = 0; k < count; k++) begin
      int unsigned index;
      index = plan_base + k;
      for (int unsigned b = 0; b < plans[index].sent_beats; b++) begin
        while ($urandom_range(99) < source_gap) @(negedge clk);
        source_dropping = plans[index].ending == EndMissing && b >= plans[index].frame_beats;
        s_tvalid = 1'b1;
        s_tdata = plans[index].beats[b];
        s_tlast = b == plans[index].sent_beats - 1;
        while (!s_tready) begin
          check(!source_dropping, "tready low while dropping");
          @(negedge clk);
        end
        if (source_dropping) begin
          check(busy, "busy while dropping");
        end else begin
          check(jobs_accepted > index - plan_base, "beat accepted with no job taken");
        end
        @(negedge clk);
        s_tvalid = 1'b0;
        s_tdata  = {$urandom, $urandom};
        s_tlast  = 1'($urandom);
      end
      source_dropping = 1'b0;
      source_frame    = index + 1;
    end
  endtask

  // ===========================================================================
  // Scheduler stand-in: take, copy, final pass, free
  // ===========================================================================

  int unsigned take_gap;
  int unsigned decode_time;
  int unsigned frames_freed;
  int unsigned taken_index  [$];
  int unsigned taken_slot   [$];
  bit          slot_held    [2];

  task automatic read_columns(int unsigned index, int unsigned slot, bit is_copy);
    for (int unsigned c = 0; c <= plans[index].cols; c++) begin
      if (c < plans[index].cols) begin
        while ($urandom_range(
            3
        ) == 0) begin
          if (is_copy) copy_rd = '0;
          else chan_rd = '0;
          @(negedge clk);
        end
      end
      if (is_copy) copy_rd = '0;
      else chan_rd = '0;
      if (c < plans[index].cols) begin
        if (is_copy) begin
          copy_rd.valid = 1'b1;
          copy_rd.slot  = 2'(slot);
          copy_rd.col   = 6'(c);
        end else begin
          chan_rd.valid = 1'b1;
          chan_rd.slot  = 2'(slot);
          chan_rd.col   = 6'(c);
        end
      end
      @(negedge clk);
      if (c < plans[index].cols) begin
        kvr_llr_col_t expected;
        expected = expected_column(index, c);
        if (is_copy) begin
          check(copy_data == expected, $sformatf("copy frame %0d col %0d", index, c));
        end else begin
          check(chan_data == expected, $sformatf("chan frame %0d col %0d", index, c));
        end
      end
    end
    if (is_copy) copy_rd = '0;
    else chan_rd = '0;
  endtask

  task automatic take_frames(int unsigned count);
    for (int unsigned k = 0; k < count; k++) begin
      int unsigned index;
      plan_t       plan;
      index = plan_base + k;
      plan  = plans[index];
      // Hold off while both slots are held, as the scheduler never has more
      while (taken_index.size() >= 2) @(negedge clk);
      repeat ($urandom_range(take_gap)) @(negedge clk);
      frame_ready = 1'b1;
      while (!frame_valid) @(negedge clk);
      check(frame.job == plan.job.job && frame.prof == plan.job.prof, $sformatf(
            "frame %0d job and profile", index));
      check(frame.len_err == (plan.ending != EndNormal), $sformatf(
            "frame %0d length flag %0b", index, frame.len_err));
      check(frame.slot < 2 && !slot_held[frame.slot[0]], $sformatf(
            "frame %0d slot %0d", index, frame.slot));
      slot_held[frame.slot[0]] = 1'b1;
      taken_slot.push_back(int'(frame.slot));
      @(negedge clk);
      frame_ready = 1'b0;
      read_columns(index, taken_slot[$], 1'b1);
      taken_index.push_back(index);
    end
  endtask

  task automatic finish_frames(int unsigned count);
    for (int unsigned k = 0; k < count; k++) begin
      int unsigned index;
      int unsigned slot;
      while (taken_index.size() == 0 || taken_index[0] != plan_base + k) @(negedge clk);
      index = taken_index[0];
      slot  = taken_slot[0];
      repeat ($urandom_range(decode_time)) @(negedge clk);
      read_columns(index, slot, 1'b0);
      slot_free    = 1'b1;
      slot_free_id = 2'(slot);
      @(negedge clk);
      slot_free       = 1'b0;
      slot_free_id    = 2'($urandom);
      slot_held[slot] = 1'b0;
      void'(taken_index.pop_front());
      void'(taken_slot.pop_front());
      frames_freed++;
    end
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================

  task automatic clear_drivers();
    s_tvalid     = 1'b0;
    s_tdata      = '0;
    s_tlast      = 1'b0;
    job_valid    = 1'b0;
    job          = '0;
    frame_ready  = 1'b0;
    slot_free    = 1'b0;
    slot_free_id = '0;
    copy_rd      = '0;
    chan_rd      = '0;
  endtask

  task automatic run_frames(int unsigned count, bit short_frames);
    plan_base = plans.size();
    for (int unsigned k = 0; k < count; k++) plans.push_back(make_plan(short_frames));
    jobs_accepted = 0;
    source_frame  = plan_base;
    frames_freed  = 0;
    fork
      drive_jobs(count);
      drive_stream(count);
      take_frames(count);
      finish_frames(count);
    join
    check(frames_freed == count, "every frame freed");
    repeat (3) @(negedge clk);
    check(!busy && !frame_valid && !s_tready, "idle after the last frame");
  endtask

  // No job: tready stays low even with a beat waiting
  task automatic test_no_job();
    bit seen;
    seen     = 1'b0;
    s_tvalid = 1'b1;
    s_tdata  = 64'h0102_0304_0506_0708;
    repeat (30) begin
      @(negedge clk);
      seen |= s_tready;
    end
    s_tvalid = 1'b0;
    check(!seen, "tready low without a job");
  endtask

  // Reset in the middle of a frame, then a job presented from the release
  task automatic test_reset_midway();
    plan_base = plans.size();
    plans.push_back(make_plan(0));
    while (plans[plan_base].ending != EndNormal) plans[plan_base] = make_plan(0);
    jobs_accepted = 0;
    source_frame  = plan_base;
    fork
      drive_jobs(1);
      drive_stream(1);
    join_none
    while (jobs_accepted == 0) @(negedge clk);
    repeat ($urandom_range(2, 20)) @(negedge clk);
    rst_n = 1'b0;
    disable fork;
    clear_drivers();
    @(negedge clk);
    check(!s_tready && !job_ready && !frame_valid && !busy, "outputs low in reset");
    jobs_accepted = 0;
    job_valid     = 1'b1;
    job           = plans[plan_base].job;
    @(negedge clk);
    rst_n = 1'b1;
    check(!job_ready, "job ready low before edge 1");
    @(negedge clk);
    check(job_ready, "job ready high after edge 1");
    @(negedge clk);
    job_valid = 1'b0;
    check(!job_ready, "job taken at edge 2");
    @(negedge clk);
    check(s_tready, "tready after the job");
    // Finish that frame through the normal path
    frames_freed = 0;
    slot_held    = '{default: 1'b0};
    taken_index.delete();
    taken_slot.delete();
    fork
      drive_stream(1);
      take_frames(1);
      finish_frames(1);
    join
    check(frames_freed == 1, "frame after reset freed");
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  longint unsigned cycles;

  initial cycles = 0;

  always @(posedge clk) begin
    cycles++;
    if (cycles > 3_000_000) begin
      $display("FAIL: watchdog after %0d cycles", cycles);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "ingest testbench timed out");
    end
  end

  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    passed              = 0;
    failed              = 0;
    slot_held           = '{default: 1'b0};
    hold_job_for_source = 1'b0;
    clear_drivers();
    rst_n = 1'b1;

    // Reset starts high and falls at 1 ns, because a reset that starts low
    // has no edge and the asynchronous reset would never fire
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    test_no_job();

    // Back-to-back at full rate, then with gaps and slow consumers
    job_gap     = 0;
    source_gap  = 0;
    take_gap    = 0;
    decode_time = 0;
    run_frames(MainFrames / 3, 1'b0);
    job_gap             = 10;
    source_gap          = 30;
    take_gap            = 30;
    decode_time         = 300;
    hold_job_for_source = 1'b1;
    run_frames(MainFrames / 3, 1'b0);
    job_gap     = 3;
    source_gap  = 10;
    take_gap    = 5;
    decode_time = 20;
    run_frames(MainFrames, 1'b1);

    test_reset_midway();
    hold_job_for_source = 1'b0;
    run_frames(5, 1'b0);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "ingest testbench failed");
    end
    $finish;
  end

endmodule
