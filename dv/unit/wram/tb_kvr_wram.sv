// -----------------------------------------------------------------------------
// tb_kvr_wram.sv : unit testbench of the weight memory
// -----------------------------------------------------------------------------

`include "kvr_typedef.svh"

module tb_kvr_wram;

  localparam kvr_pkg::kvr_cfg_t Cfg  = kvr_pkg::KvrDefaultCfg;
  localparam int unsigned Edges      = Cfg.MaxEdges;
  localparam int unsigned Iters      = Cfg.MaxIter;
  localparam int unsigned MaxDegree  = Cfg.MaxDegree;
  localparam int unsigned Slots      = kvr_pkg::Slots;
  localparam int unsigned EdgeWidth  = kvr_pkg::edge_w(Cfg);
  localparam int unsigned IterWidth  = kvr_pkg::iter_w(Cfg);
  localparam int unsigned PosWidth   = kvr_pkg::pos_w(Cfg);
  localparam int unsigned LayerWidth = kvr_pkg::layer_w(Cfg);
  localparam int unsigned ColWidth   = kvr_pkg::col_w(Cfg);
  localparam int unsigned ShiftWidth = kvr_pkg::shift_w(Cfg);
  localparam int unsigned ZWidth     = kvr_pkg::z_w(Cfg);

  // First write step of a layer no earlier than its finalize cycle
  localparam longint FinalizeDelay = 6;
  // Cycles from wt_start to wt_rdy on a fresh frame
  localparam longint StartLimit = 8;
  // Host wait while a frame decodes at full rate on a range of 16 edges or more
  localparam int unsigned HostLimit = 32;
  localparam longint FrameTimeout   = 200000;
  // Cycles a full-rate frame on 16 edges or more may wait for wt_rdy once it
  // has first risen
  localparam int unsigned StallLimit = 2;

  `KVR_TYPEDEF_ALL(Cfg)

  logic             clk;
  logic             rst_n;
  kvr_wt_start_t    wt_start;
  logic             wt_rdy;
  kvr_rd_edge_t     rd_edge;
  kvr_wt_t          rd_wt;
  kvr_wr_step_t     wr_step;
  kvr_wt_t          wr_wt;
  kvr_wt_host_req_t host_req;
  kvr_wt_host_rsp_t host_rsp;

  kvr_wram #(
      .Cfg          (Cfg),
      .rd_edge_t    (kvr_rd_edge_t),
      .wr_step_t    (kvr_wr_step_t),
      .wt_t         (kvr_wt_t),
      .wt_start_t   (kvr_wt_start_t),
      .wt_host_req_t(kvr_wt_host_req_t),
      .wt_host_rsp_t(kvr_wt_host_rsp_t)
  ) dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .wt_start_i(wt_start),
      .wt_rdy_o  (wt_rdy),
      .rd_edge_i (rd_edge),
      .rd_wt_o   (rd_wt),
      .wr_step_i (wr_step),
      .wr_wt_o   (wr_wt),
      .host_req_i(host_req),
      .host_rsp_o(host_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Reference and bookkeeping
  // ===========================================================================

  typedef struct {
    int     slot;
    int     iter;
    int     index;
    int     degree;
    int     edges[MaxDegree];
    int     order[MaxDegree];
    longint ready;
  } layer_t;

  typedef struct {
    bit      active;
    bit      responded;
    bit      write;
    int      iter;
    int      edge_index;
    kvr_wt_t wt;
    longint  issued;
  } host_op_t;

  kvr_wt_t     ref_wt        [Iters][Edges];
  int unsigned passed;
  int unsigned failed;
  longint      cycle;
  host_op_t    host;
  int          host_wait_max;
  int          range_base;
  int          range_count;
  bit          host_in_frame;

  function automatic kvr_wt_t random_wt();
    kvr_wt_t wt;
    wt.weight = Cfg.WeightWidth'($urandom);
    wt.offset = Cfg.OffsetWidth'($urandom);
    return wt;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom_range(0, 99)) < percent;
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic idle_inputs();
    rd_edge      = '0;
    rd_edge.slot = kvr_pkg::SlotWidth'($urandom);
    rd_edge.pos  = PosWidth'($urandom);
    wr_step      = '0;
    wr_step.slot = kvr_pkg::SlotWidth'($urandom);
    wr_step.pos  = PosWidth'($urandom);
    wt_start     = '0;
  endtask

  // ===========================================================================
  // Host port model
  // ===========================================================================

  // Called once per cycle at the falling edge. The request stays up through
  // the response cycle, as the register block holds it until it sees the
  // response at the next clock edge.
  task automatic host_cycle(int percent, bit outside_range);
    if (host.active && host.responded) begin
      host.active = 1'b0;
      host_req    = '0;
    end
    if (host.active && host_rsp.valid) begin
      host.responded = 1'b1;
      if (host.write) begin
        ref_wt[host.iter][host.edge_index] = host.wt;
      end else begin
        check(host_rsp.wt == ref_wt[host.iter][host.edge_index], $sformatf(
              "host read iter %0d edge %0d got %0h expected %0h",
              host.iter,
              host.edge_index,
              host_rsp.wt,
              ref_wt[host.iter][host.edge_index]
              ));
      end
      if (host_in_frame && int'(cycle - host.issued) > host_wait_max) begin
        host_wait_max = int'(cycle - host.issued);
      end
      return;
    end
    if (host.active) begin
      return;
    end
    check(!host_rsp.valid, "host response without a request");
    if (!chance(percent)) begin
      return;
    end
    if (outside_range && range_count == Edges) begin
      return;
    end
    host.active    = 1'b1;
    host.responded = 1'b0;
    host.write     = chance(70);
    host.iter      = pick(0, Iters - 1);
    host.wt        = random_wt();
    host.issued    = cycle;
    do begin
      host.edge_index = pick(0, Edges - 1);
    end while (outside_range && host.edge_index >= range_base &&
               host.edge_index < range_base + range_count);
    host_req            = '0;
    host_req.valid      = 1'b1;
    host_req.write      = host.write;
    host_req.iter       = IterWidth'(host.iter);
    host_req.edge_index = EdgeWidth'(host.edge_index);
    host_req.wt         = host.write ? host.wt : random_wt();
  endtask

  task automatic host_drain();
    longint started;
    started = cycle;
    while (host.active) begin
      @(negedge clk);
      cycle++;
      idle_inputs();
      host_cycle(0, 1'b0);
      if (cycle - started > FrameTimeout) begin
        check(1'b0, "host access timed out");
        break;
      end
    end
  endtask

  task automatic host_only(int operations);
    int started;
    started = 0;
    while (started < operations || host.active) begin
      @(negedge clk);
      cycle++;
      idle_inputs();
      if (!host.active && started < operations) begin
        host_cycle(100, 1'b0);
        started++;
      end else begin
        host_cycle(0, 1'b0);
      end
    end
  endtask

  task automatic host_write(int iter, int edge_index);
    host.active         = 1'b1;
    host.responded      = 1'b0;
    host.write          = 1'b1;
    host.iter           = iter;
    host.edge_index     = edge_index;
    host.wt             = random_wt();
    host.issued         = cycle;
    host_req            = '0;
    host_req.valid      = 1'b1;
    host_req.write      = 1'b1;
    host_req.iter       = IterWidth'(iter);
    host_req.edge_index = EdgeWidth'(edge_index);
    host_req.wt         = host.wt;
  endtask

  // Writes every weight, then reads a sample back
  task automatic load_all();
    for (int iter = 0; iter < Iters; iter++) begin
      for (int edge_index = 0; edge_index < Edges; edge_index++) begin
        @(negedge clk);
        cycle++;
        idle_inputs();
        host_write(iter, edge_index);
        host_drain();
      end
    end
    host_only(600);
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================

  // The memory contents are undefined after a reset, so the caller reloads
  // them. A host write is presented from the release of reset and must
  // complete.
  task automatic mid_frame_reset();
    rst_n    = 1'b0;
    host     = '{default: 0};
    host_req = '0;
    idle_inputs();
    repeat (3) begin
      @(negedge clk);
      cycle++;
      check(!wt_rdy && !host_rsp.valid, "outputs low in reset");
    end
    rst_n = 1'b1;
    host_write(pick(0, Iters - 1), pick(0, Edges - 1));
    host_drain();
    check(int'(cycle - host.issued) <= 4, "host write after reset took too long");
  endtask

  // ===========================================================================
  // Frame: a scheduler model issuing reads and write steps
  // ===========================================================================

  task automatic run_frame(int base, int count, int cap, int stop_after, int read_gap,
                           int write_gap, int fin_percent, int host_percent, bit early_ready,
                           bit same_cycle_handover, int reset_at = -1);
    int      degrees        [    $];
    int      offsets        [    $];
    layer_t  write_queue    [    $];
    layer_t  reading;
    bit      reading_active;
    longint  slot_free_at   [Slots];
    bit      slot_busy      [Slots];
    int      layer_index;
    int      pos;
    int      iter;
    int      issued;
    int      total;
    int      step;
    bit      rdy_seen;
    bit      rdy_prev;
    bit      expect_rd;
    kvr_wt_t expect_rd_wt;
    bit      expect_wr;
    kvr_wt_t expect_wr_wt;
    int      stalls;
    longint  start_cycle;
    longint  first_rdy;
    int      remaining;
    int      offset;

    // Layers of the code
    remaining = count;
    offset    = 0;
    while (remaining > 0) begin
      int degree;
      degree = chance(30) ? pick(1, 4) : pick(1, MaxDegree);
      if (degree > remaining) begin
        degree = remaining;
      end
      degrees.push_back(degree);
      offsets.push_back(offset);
      offset += degree;
      remaining -= degree;
    end
    total = count * cap;
    if (stop_after >= 0 && stop_after < total) begin
      total = stop_after;
    end
    $display("frame base %0d count %0d layers %0d cap %0d reads %0d", base, count, degrees.size(),
             cap, total);

    range_base    = base;
    range_count   = count;
    host_in_frame = read_gap == 0 && count >= 16;

    // Start pulse
    @(negedge clk);
    cycle++;
    idle_inputs();
    host_cycle(host_percent, 1'b1);
    wt_start.valid      = 1'b1;
    wt_start.edge_base  = EdgeWidth'(base);
    wt_start.edge_count = kvr_pkg::CountWidth'(count);
    start_cycle         = cycle;
    first_rdy           = -1;
    #1 check(!wt_rdy, "wt_rdy high in the cycle of wt_start");

    for (int slot = 0; slot < Slots; slot++) begin
      slot_busy[slot]    = 1'b0;
      slot_free_at[slot] = 0;
    end
    reading_active = 1'b0;
    layer_index    = 0;
    pos            = 0;
    iter           = 0;
    issued         = 0;
    step           = 0;
    rdy_prev       = 1'b0;
    expect_rd      = 1'b0;
    expect_wr      = 1'b0;
    stalls         = 0;

    while (issued < total || write_queue.size() != 0 || expect_rd || expect_wr ||
           cycle - start_cycle <= StartLimit) begin
      bit want;
      bit may_issue;
      @(negedge clk);
      cycle++;
      idle_inputs();
      if (cycle - start_cycle > FrameTimeout) begin
        check(1'b0, "frame timed out");
        break;
      end
      if (reset_at >= 0 && cycle - start_cycle == longint'(reset_at)) begin
        mid_frame_reset();
        return;
      end

      // Outputs of the previous cycle's issue and write step
      if (expect_rd) begin
        check(rd_wt == expect_rd_wt, $sformatf("rd_wt got %0h expected %0h", rd_wt, expect_rd_wt));
        expect_rd = 1'b0;
      end
      if (expect_wr) begin
        check(wr_wt == expect_wr_wt, $sformatf("wr_wt got %0h expected %0h", wr_wt, expect_wr_wt));
        expect_wr = 1'b0;
      end
      rdy_seen = wt_rdy;
      if (rdy_seen && first_rdy < 0) begin
        first_rdy = cycle;
      end

      // Write side: one step per cycle, layers in order
      if (write_queue.size() != 0 && write_queue[0].ready <= cycle && !chance(write_gap)) begin
        layer_t layer;
        int     position;
        layer         = write_queue[0];
        position      = layer.order[step];
        wr_step.valid = 1'b1;
        wr_step.slot  = kvr_pkg::SlotWidth'(layer.slot);
        wr_step.layer = LayerWidth'(layer.index);
        wr_step.pos   = PosWidth'(position);
        wr_step.first = step == 0;
        wr_step.last  = step == layer.degree - 1;
        wr_step.z     = ZWidth'(Cfg.ZMax);
        expect_wr     = 1'b1;
        expect_wr_wt  = ref_wt[layer.iter][layer.edges[position]];
        step++;
        if (step == layer.degree) begin
          slot_busy[layer.slot]    = 1'b0;
          slot_free_at[layer.slot] = same_cycle_handover ? cycle : cycle + 1;
          void'(write_queue.pop_front());
          step = 0;
        end
      end

      // Read side: one edge per cycle when the weights are ready
      want      = issued < total;
      may_issue = early_ready ? rdy_prev : rdy_seen;
      rdy_prev  = rdy_seen;
      if (want && !reading_active) begin
        int first_slot;
        first_slot = pick(0, Slots - 1);
        for (int trial = 0; trial < Slots; trial++) begin
          int slot;
          slot = (first_slot + trial) % Slots;
          if (!reading_active && !slot_busy[slot] && slot_free_at[slot] <= cycle) begin
            reading_active  = 1'b1;
            slot_busy[slot] = 1'b1;
            reading.slot    = slot;
            reading.iter    = iter;
            reading.index   = layer_index;
            reading.degree  = degrees[layer_index];
            for (int position = 0; position < reading.degree; position++) begin
              reading.edges[position] = base + offsets[layer_index] + position;
            end
            pos = 0;
          end
        end
      end
      if (want && reading_active && !may_issue && first_rdy >= 0 && read_gap == 0) begin
        stalls++;
      end
      if (want && reading_active && may_issue && !chance(read_gap)) begin
        int edge_index;
        edge_index    = reading.edges[pos];
        rd_edge.valid = 1'b1;
        rd_edge.fin   = 1'b0;
        rd_edge.slot  = kvr_pkg::SlotWidth'(reading.slot);
        rd_edge.layer = LayerWidth'(layer_index);
        rd_edge.pos   = PosWidth'(pos);
        rd_edge.first = pos == 0;
        rd_edge.last  = pos == reading.degree - 1;
        rd_edge.iter0 = iter == 0;
        rd_edge.col   = ColWidth'($urandom);
        rd_edge.shift = ShiftWidth'($urandom);
        rd_edge.delta = ShiftWidth'($urandom);
        rd_edge.z     = ZWidth'(Cfg.ZMax);
        expect_rd     = 1'b1;
        expect_rd_wt  = iter > 0 ? ref_wt[iter-1][edge_index] : '0;
        issued++;
        pos++;
        if (pos == reading.degree || issued == total) begin
          int order[$];
          reading.degree = pos;
          for (int position = 0; position < pos; position++) begin
            order.push_back(position);
          end
          order.shuffle();
          foreach (order[position]) begin
            reading.order[position] = order[position];
          end
          reading.ready = cycle + FinalizeDelay;
          write_queue.push_back(reading);
          reading_active = 1'b0;
          layer_index++;
          if (layer_index == degrees.size()) begin
            layer_index = 0;
            iter++;
          end
        end
      end else if (chance(fin_percent)) begin
        // Final-pass reads share the port and must not consume an edge
        rd_edge.valid = 1'b1;
        rd_edge.fin   = 1'b1;
      end

      host_cycle(host_percent, 1'b1);
    end

    check(first_rdy >= 0 && first_rdy - start_cycle <= StartLimit, $sformatf(
          "wt_rdy rose %0d cycles after wt_start", first_rdy - start_cycle));
    if (read_gap == 0) begin
      $display("  stall cycles %0d over %0d reads", stalls, total);
      if (count >= 16) begin
        check(stalls <= StallLimit, $sformatf("%0d stall cycles at full rate", stalls));
      end
    end
    host_drain();
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    int unsigned seed;
    int          frames;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("frames=%d", frames)) begin
      frames = 40;
    end
    void'($urandom(seed));
    passed        = 0;
    failed        = 0;
    cycle         = 0;
    host          = '{default: 0};
    host_wait_max = 0;
    host_in_frame = 1'b0;
    range_base    = 0;
    range_count   = 0;
    $display("kvr_wram: WeightWidth %0d, seed %0d", Cfg.WeightWidth, seed);

    // Reset. The falling edge is made explicit, because an asynchronous reset
    // that starts low never triggers and leaves the flops random until the
    // first clock edge.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    host_req = '0;
    idle_inputs();
    repeat (4) @(negedge clk);
    check(!wt_rdy && !host_rsp.valid, "outputs low in reset");
    rst_n = 1'b1;

    // Load every weight through the host port, then read a sample back
    load_all();

    // Directed frames: one edge, an unaligned short range, the full table
    run_frame(7, 1, 4, -1, 0, 0, 0, 0, 1'b0, 1'b0);
    run_frame(13, 5, 3, -1, 0, 0, 10, 20, 1'b1, 1'b0);
    run_frame(0, 512, 2, -1, 0, 0, 0, 0, 1'b1, 1'b0);
    run_frame(101, 140, 32, -1, 0, 0, 0, 30, 1'b1, 1'b0);
    run_frame(3, 9, 32, -1, 20, 20, 10, 30, 1'b0, 1'b1);

    // Random frames, some cut short as on early termination
    for (int frame = 0; frame < frames; frame++) begin
      int base;
      int count;
      int cap;
      int stop_after;
      int read_gap;
      int write_gap;
      int fin_percent;
      int host_percent;
      base  = pick(0, Edges - 1);
      count = chance(25) ? pick(1, 12) : pick(1, Edges - base);
      if (base + count > Edges) begin
        count = Edges - base;
      end
      cap          = chance(20) ? Iters : pick(1, 6);
      stop_after   = chance(25) ? pick(0, count * cap) : -1;
      read_gap     = chance(50) ? 0 : pick(1, 40);
      write_gap    = pick(0, 30);
      fin_percent  = pick(0, 20);
      host_percent = pick(0, 40);
      run_frame(base, count, cap, stop_after, read_gap, write_gap, fin_percent, host_percent,
                chance(50), chance(30));
      if (chance(50)) begin
        host_only(pick(1, 20));
      end
    end

    // Reset in mid-frame with host traffic, reload, and decode again
    run_frame(64, 200, 8, -1, 0, 0, 0, 100, 1'b1, 1'b0, 300);
    load_all();
    run_frame(60, 210, 3, -1, 0, 0, 0, 30, 1'b1, 1'b0);
    run_frame(5, 20, 4, -1, 10, 10, 10, 30, 1'b0, 1'b0);

    $display("longest host wait during full-rate frames: %0d cycles", host_wait_max);
    check(host_wait_max <= HostLimit, $sformatf("host wait %0d cycles", host_wait_max));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "kvr_wram unit test failed");
    end
    $finish;
  end

endmodule
