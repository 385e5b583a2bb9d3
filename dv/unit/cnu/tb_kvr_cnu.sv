// -----------------------------------------------------------------------------
// tb_kvr_cnu.sv : unit testbench of the check-node unit
// -----------------------------------------------------------------------------

`include "kvr_typedef.svh"

`ifndef KVR_ZMAX
`define KVR_ZMAX 128
`endif
`ifndef KVR_APP_WIDTH
`define KVR_APP_WIDTH 8
`endif
`ifndef KVR_WEIGHT_WIDTH
`define KVR_WEIGHT_WIDTH 6
`endif

module tb_kvr_cnu;

  function automatic kvr_pkg::kvr_cfg_t build_cfg();
    kvr_pkg::kvr_cfg_t cfg;
    cfg             = kvr_pkg::KvrDefaultCfg;
    cfg.ZMax        = `KVR_ZMAX;
    cfg.AppWidth    = `KVR_APP_WIDTH;
    cfg.WeightWidth = `KVR_WEIGHT_WIDTH;
    return cfg;
  endfunction

  localparam kvr_pkg::kvr_cfg_t Cfg = build_cfg();

  `KVR_TYPEDEF_ALL(Cfg)

  localparam int Lanes = Cfg.ZMax;
  localparam int AppWidth = Cfg.AppWidth;
  localparam int WeightWidth = Cfg.WeightWidth;
  localparam int Frac = WeightWidth - 1;
  localparam int AppMax = (1 << (AppWidth - 1)) - 1;
  localparam int MagMax = (1 << Cfg.MagWidth) - 1;
  localparam int MaxLayers = Cfg.MaxLayers;
  localparam int MaxCols = Cfg.MaxCols;
  localparam int MaxDegree = Cfg.MaxDegree;
  localparam int Slots = kvr_pkg::Slots;
  localparam int SlotWidth = kvr_pkg::SlotWidth;
  localparam int LayerWidth = kvr_pkg::layer_w(Cfg);
  localparam int PosWidth = kvr_pkg::pos_w(Cfg);
  localparam int ColWidth = kvr_pkg::col_w(Cfg);
  localparam int ShiftWidth = kvr_pkg::shift_w(Cfg);
  localparam int ZWidth = kvr_pkg::z_w(Cfg);
  localparam int RandomBits = 64;

  // Size of one random code
  localparam int CodeLayers = 5;
  localparam int CodeIters = 4;
  localparam int MaxVisits = CodeLayers * CodeIters;
  localparam int MaxEdges = CodeLayers * MaxDegree;

  // Pipeline distances of the unit timing contract
  localparam int FinalizeAfterRead = 6;
  localparam int WriteBackAfterStep = 3;
  localparam int ReportLimit = 4;

  // ===========================================================================
  // Unit under test
  // ===========================================================================

  logic         clk;
  logic         rst_n;
  kvr_rd_edge_t rd_edge;
  kvr_wt_t      rd_wt;
  kvr_app_col_t app;
  kvr_wr_step_t wr_step;
  kvr_wt_t      wr_wt;
  kvr_wb_t      wb;
  kvr_cnu_rpt_t rpt;

  kvr_cnu #(
      .Cfg      (Cfg),
      .rd_edge_t(kvr_rd_edge_t),
      .wr_step_t(kvr_wr_step_t),
      .wb_t     (kvr_wb_t),
      .cnu_rpt_t(kvr_cnu_rpt_t),
      .app_col_t(kvr_app_col_t),
      .wt_t     (kvr_wt_t)
  ) dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .rd_edge_i(rd_edge),
      .rd_wt_i  (rd_wt),
      .app_i    (app),
      .wr_step_i(wr_step),
      .wr_wt_i  (wr_wt),
      .wb_o     (wb),
      .rpt_o    (rpt)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Code, weights and reference state
  // ===========================================================================

  int n_layers;
  int n_cols;
  int n_iters;
  int n_visits;
  int z;

  int layer_id  [CodeLayers];
  int degree    [CodeLayers];
  int col_of    [CodeLayers] [MaxDegree];
  int shift_of  [CodeLayers] [MaxDegree];
  int worder    [CodeLayers] [MaxDegree];
  int edge_of   [CodeLayers] [MaxDegree];
  int weight_tab[  MaxEdges] [CodeIters];
  int offset_tab[  MaxEdges] [CodeIters];

  // APP in natural lane order, as the reference sees it and as the unit wrote it
  int app_ref   [   MaxCols] [    Lanes];
  int app_mem   [   MaxCols] [    Lanes];

  int rec_min1  [CodeLayers] [    Lanes];
  int rec_min2  [CodeLayers] [    Lanes];
  int rec_idx   [CodeLayers] [    Lanes];
  bit c2v_sign  [CodeLayers] [MaxDegree] [Lanes];

  // Expected write-back data (rotated lane order), flips and checks per visit
  int exp_data  [ MaxVisits] [MaxDegree] [Lanes];
  bit exp_flip  [ MaxVisits] [MaxDegree];
  bit exp_chk   [ MaxVisits];

  int passed;
  int failed;

  function automatic int sat(input int value);
    if (value > AppMax) return AppMax;
    if (value < -AppMax) return -AppMax;
    return value;
  endfunction

  function automatic int weighted_mag(input int weight, input int offset, input int mag);
    int value;
    value = ((weight * mag + (1 << (Frac - 1))) >> Frac) - offset;
    if (value < 0) value = 0;
    if (value > MagMax) value = MagMax;
    return value;
  endfunction

  function automatic int lane_of(input int lane, input int shift);
    return (lane + shift) % z;
  endfunction

  function automatic int to_int(input logic [AppWidth-1:0] value);
    return int'($signed(value));
  endfunction

  // ===========================================================================
  // Random code
  // ===========================================================================

  int cover_deg1;
  int cover_deg32;
  int cover_w0;
  int cover_w1;
  int cover_first_at_final;
  int cover_first_late;
  int cover_three_slots;

  function automatic int random_weight();
    int pick;
    pick = $urandom_range(0, 9);
    case (pick)
      0: return 0;
      1, 2: return 1 << Frac;
      3: return (1 << WeightWidth) - 1;
      4: return 1;
      default: return $urandom_range(0, (1 << WeightWidth) - 1);
    endcase
  endfunction

  task automatic make_code();
    int cols[MaxCols];
    int ids[MaxLayers];
    int edges;
    int pick;
    int swap;
    int tmp;
    bit full_range;

    z        = 8 * $urandom_range(2, Lanes / 8);
    n_cols   = $urandom_range(0, 3) == 0 ? $urandom_range(4, 12) : $urandom_range(32, MaxCols);
    n_layers = $urandom_range(1, CodeLayers);
    n_iters  = $urandom_range(2, CodeIters);
    n_visits = n_layers * n_iters;

    for (int i = 0; i < MaxLayers; i++) ids[i] = i;
    for (int i = MaxLayers - 1; i > 0; i--) begin
      swap = $urandom_range(0, i);
      tmp = ids[i];
      ids[i] = ids[swap];
      ids[swap] = tmp;
    end

    edges = 0;
    for (int l = 0; l < n_layers; l++) begin
      layer_id[l] = ids[l];
      pick = $urandom_range(0, 9);
      if (pick < 2) degree[l] = 1;
      else if (pick < 4 && n_cols >= MaxDegree) degree[l] = MaxDegree;
      else degree[l] = $urandom_range(2, n_cols < MaxDegree ? n_cols : MaxDegree);

      for (int c = 0; c < n_cols; c++) cols[c] = c;
      for (int c = n_cols - 1; c > 0; c--) begin
        swap = $urandom_range(0, c);
        tmp = cols[c];
        cols[c] = cols[swap];
        cols[swap] = tmp;
      end

      for (int p = 0; p < degree[l]; p++) begin
        col_of[l][p]   = cols[p];
        shift_of[l][p] = $urandom_range(0, 3) == 0 ? z - 1 : $urandom_range(0, z - 1);
        edge_of[l][p]  = edges;
        worder[l][p]   = p;
        for (int t = 0; t < n_iters; t++) begin
          weight_tab[edges][t] = random_weight();
          offset_tab[edges][t] = weight_tab[edges][t] == (1 << Frac) && $urandom_range(0, 1) == 0 ?
              0 : $urandom_range(0, 7);
          if (weight_tab[edges][t] == 0) cover_w0++;
          if (weight_tab[edges][t] == (1 << Frac) && offset_tab[edges][t] == 0) cover_w1++;
        end
        edges++;
      end

      // Write order: identity, reversed or shuffled
      pick = $urandom_range(0, 3);
      if (pick == 1) begin
        for (int k = 0; k < degree[l]; k++) worder[l][k] = degree[l] - 1 - k;
      end else if (pick >= 2) begin
        for (int k = degree[l] - 1; k > 0; k--) begin
          swap = $urandom_range(0, k);
          tmp = worder[l][k];
          worder[l][k] = worder[l][swap];
          worder[l][swap] = tmp;
        end
      end
    end

    // Channel LLRs, or APP values over the full range to reach saturation
    full_range = $urandom_range(0, 2) == 0;
    for (int c = 0; c < MaxCols; c++) begin
      for (int i = 0; i < Lanes; i++) begin
        if (i >= z) app_ref[c][i] = 0;
        else if (!full_range) app_ref[c][i] = $urandom_range(0, 63) - 32;
        else if ($urandom_range(0, 3) == 0)
          app_ref[c][i] = $urandom_range(0, 1) == 1 ? AppMax : -AppMax;
        else app_ref[c][i] = $urandom_range(0, 2 * AppMax) - AppMax;
        app_mem[c][i] = app_ref[c][i];
      end
    end
  endtask

  // ===========================================================================
  // Reference model: sequential layered decoding
  // ===========================================================================

  task automatic run_reference();
    int v2c[MaxDegree][Lanes];
    bit hard[MaxDegree][Lanes];
    int min1;
    int min2;
    int idx;
    bit sign_prod;
    bit parity;
    int value;
    int mag;
    int m;
    int e;
    int p;
    int c;
    bit sign;
    int app_new;

    for (int t = 0; t < n_iters; t++) begin
      for (int l = 0; l < n_layers; l++) begin
        int v;
        v = t * n_layers + l;
        exp_chk[v] = 1'b1;

        // Read side
        for (int pos = 0; pos < degree[l]; pos++) begin
          e = edge_of[l][pos];
          c = col_of[l][pos];
          for (int i = 0; i < z; i++) begin
            value = app_ref[c][lane_of(i, shift_of[l][pos])];
            if (t == 0) begin
              mag = 0;
            end else begin
              m   = pos == rec_idx[l][i] ? rec_min2[l][i] : rec_min1[l][i];
              mag = weighted_mag(weight_tab[e][t-1], offset_tab[e][t-1], m);
            end
            v2c[pos][i]  = sat(value - (c2v_sign[l][pos][i] && t > 0 ? -mag : mag));
            hard[pos][i] = value < 0;
          end
        end

        // Two minima, sign product and check per lane
        for (int i = 0; i < z; i++) begin
          min1      = AppMax;
          min2      = AppMax;
          idx       = 0;
          sign_prod = 1'b0;
          parity    = 1'b0;
          for (int pos = 0; pos < degree[l]; pos++) begin
            mag = v2c[pos][i] < 0 ? -v2c[pos][i] : v2c[pos][i];
            if (mag < min1) begin
              min2 = min1;
              min1 = mag;
              idx  = pos;
            end else if (mag < min2) begin
              min2 = mag;
            end
            sign_prod ^= v2c[pos][i] < 0;
            parity ^= hard[pos][i];
          end
          rec_min1[l][i] = min1;
          rec_min2[l][i] = min2;
          rec_idx[l][i]  = idx;
          if (parity) exp_chk[v] = 1'b0;

          // New C2V and APP of every edge of this lane
          for (int k = 0; k < degree[l]; k++) begin
            p = worder[l][k];
            e = edge_of[l][p];
            m = p == idx ? min2 : min1;
            mag = weighted_mag(weight_tab[e][t], offset_tab[e][t], m);
            sign = sign_prod ^ (v2c[p][i] < 0);
            app_new = sat(v2c[p][i] + (sign ? -mag : mag));
            exp_data[v][k][i] = app_new;
            c2v_sign[l][p][i] = sign;
          end
        end

        // Write side in write order
        for (int k = 0; k < degree[l]; k++) begin
          p = worder[l][k];
          c = col_of[l][p];
          exp_flip[v][k] = 1'b0;
          for (int i = 0; i < z; i++) begin
            app_new = exp_data[v][k][i];
            if ((app_new < 0) != hard[p][i]) exp_flip[v][k] = 1'b1;
            app_ref[c][lane_of(i, shift_of[l][p])] = app_new;
          end
        end
      end
    end
  endtask

  // ===========================================================================
  // Scheduler, rotator, weight stream and APP memory
  // ===========================================================================

  typedef struct {
    bit valid;
    int visit;
    int pos;
  } rd_issue_t;

  typedef struct {
    bit valid;
    int visit;
    int step;
  } wr_issue_t;

  typedef struct {
    int cycle;
    int visit;
    int step;
  } expect_t;

  int           cycle;
  rd_issue_t    rd_cur;
  wr_issue_t    wr_cur;
  kvr_app_col_t app_delay      [        4];

  int           visit_slot     [MaxVisits];
  int           visit_final    [MaxVisits];
  bit           slot_busy      [    Slots];
  bit           pending        [  MaxCols];
  int           pending_by     [  MaxCols];

  expect_t      wb_queue       [        $];
  expect_t      chk_queue      [        $];
  expect_t      flip_queue     [        $];

  int           read_stall_pct;
  int           write_gap_pct;

  function automatic int layer_of(input int visit);
    return visit % n_layers;
  endfunction

  function automatic int iter_of(input int visit);
    return visit / n_layers;
  endfunction

  task automatic fail(input string message);
    failed++;
    if (failed <= 20) $display("FAIL cycle %0d: %s", cycle, message);
  endtask

  task automatic check_wb();
    expect_t exp;
    int      l;
    int      p;
    bit      ok;
    if (!wb.valid) begin
      if (wb_queue.size() != 0 && wb_queue[0].cycle <= cycle) begin
        fail($sformatf(
             "missing write-back of visit %0d step %0d", wb_queue[0].visit, wb_queue[0].step));
        void'(wb_queue.pop_front());
      end
      return;
    end
    if (wb_queue.size() == 0) begin
      fail("unexpected write-back");
      return;
    end
    exp = wb_queue.pop_front();
    l = layer_of(exp.visit);
    p = worder[l][exp.step];
    ok  = exp.cycle == cycle && 32'(wb.col) == col_of[l][p] && 32'(wb.shift) == shift_of[l][p] &&
        32'(wb.slot) == visit_slot[exp.visit] && wb.last == (exp.step == degree[l] - 1);
    for (int i = 0; i < z; i++) begin
      if (to_int(wb.data[i]) != exp_data[exp.visit][exp.step][i]) begin
        if (ok) begin
          $display("  lane %0d: got %0d, expected %0d", i, to_int(wb.data[i]),
                   exp_data[exp.visit][exp.step][i]);
        end
        ok = 1'b0;
      end
      app_mem[wb.col][lane_of(i, int'(wb.shift))] = to_int(wb.data[i]);
    end
    if (ok) passed++;
    else begin
      fail($sformatf(
           "write-back of visit %0d step %0d (col %0d shift %0d slot %0d last %0b)",
           exp.visit,
           exp.step,
           wb.col,
           wb.shift,
           wb.slot,
           wb.last
           ));
    end
    if (pending[wb.col] && pending_by[wb.col] == exp.visit) pending[wb.col] = 1'b0;
  endtask

  task automatic check_reports();
    expect_t exp;
    int      latency;
    if (rpt.chk_valid) begin
      if (chk_queue.size() == 0) fail("unexpected check report");
      else begin
        exp     = chk_queue.pop_front();
        latency = cycle - exp.cycle;
        if (latency < 0 || latency > ReportLimit || 32'(rpt.chk_slot) != visit_slot[exp.visit] ||
            rpt.chk_ok != exp_chk[exp.visit]) begin
          fail($sformatf(
               "check report of visit %0d: latency %0d slot %0d ok %0b, expected ok %0b",
               exp.visit,
               latency,
               rpt.chk_slot,
               rpt.chk_ok,
               exp_chk[exp.visit]
               ));
        end else passed++;
      end
    end else if (chk_queue.size() != 0 && cycle - chk_queue[0].cycle > ReportLimit) begin
      fail($sformatf("missing check report of visit %0d", chk_queue[0].visit));
      void'(chk_queue.pop_front());
    end

    if (rpt.flip_valid) begin
      if (flip_queue.size() == 0) fail("unexpected flip report");
      else begin
        exp     = flip_queue.pop_front();
        latency = cycle - exp.cycle;
        if (latency < 1 || latency > ReportLimit ||
            32'(rpt.flip_slot) != visit_slot[exp.visit] ||
            rpt.flip_last != (exp.step == degree[layer_of(
                exp.visit
            )] - 1) || rpt.flip_any != exp_flip[exp.visit][exp.step]) begin
          fail($sformatf(
               "flip report of visit %0d step %0d: latency %0d any %0b, expected %0b",
               exp.visit,
               exp.step,
               latency,
               rpt.flip_any,
               exp_flip[exp.visit][exp.step]
               ));
        end else passed++;
      end
    end else if (flip_queue.size() != 0 && cycle - flip_queue[0].cycle > ReportLimit) begin
      fail($sformatf(
           "missing flip report of visit %0d step %0d", flip_queue[0].visit, flip_queue[0].step));
      void'(flip_queue.pop_front());
    end
  endtask

  function automatic kvr_app_col_t random_column();
    kvr_app_col_t column;
    for (int i = 0; i < Lanes; i++) column[i] = AppWidth'($urandom);
    return column;
  endfunction

  // Filler for fields the unit must ignore
  function automatic logic [RandomBits-1:0] random_bits();
    logic [RandomBits-1:0] bits;
    for (int i = 0; i < RandomBits / 32; i++) bits[32*i+:32] = $urandom;
    return bits;
  endfunction

  function automatic kvr_wt_t random_wt();
    kvr_wt_t wt;
    wt.weight = WeightWidth'($urandom);
    wt.offset = Cfg.OffsetWidth'($urandom);
    return wt;
  endfunction

  // One clock edge: sample what the unit drove and schedule the next cycle
  task automatic step(inout int rd_visit, inout int rd_pos, inout int wr_visit, inout int wr_pos);
    kvr_app_col_t read_data;
    kvr_rd_edge_t next_rd;
    kvr_wr_step_t next_wr;
    rd_issue_t    rd_next;
    wr_issue_t    wr_next;
    int           l;
    int           p;
    int           e;
    int           busy;
    int           free_slots[$];

    // APP read of the edge in R0, ahead of this cycle's write
    read_data = random_column();
    if (rd_cur.valid) begin
      l = layer_of(rd_cur.visit);
      for (int i = 0; i < z; i++) begin
        read_data[i] =
            AppWidth'(app_mem[col_of[l][rd_cur.pos]][lane_of(i, shift_of[l][rd_cur.pos])]);
      end
    end

    check_wb();
    check_reports();

    // Rotator latency and weight streams
    app_delay[3] = app_delay[2];
    app_delay[2] = app_delay[1];
    app_delay[1] = app_delay[0];
    app_delay[0] = read_data;
    app <= app_delay[3];

    if (rd_cur.valid) begin
      l = layer_of(rd_cur.visit);
      e = edge_of[l][rd_cur.pos];
      if (iter_of(rd_cur.visit) == 0) rd_wt <= random_wt();
      else begin
        rd_wt.weight <= WeightWidth'(weight_tab[e][iter_of(rd_cur.visit)-1]);
        rd_wt.offset <= Cfg.OffsetWidth'(offset_tab[e][iter_of(rd_cur.visit)-1]);
      end
    end else rd_wt <= random_wt();

    if (wr_cur.valid) begin
      l = layer_of(wr_cur.visit);
      e = edge_of[l][worder[l][wr_cur.step]];
      wr_wt.weight <= WeightWidth'(weight_tab[e][iter_of(wr_cur.visit)]);
      wr_wt.offset <= Cfg.OffsetWidth'(offset_tab[e][iter_of(wr_cur.visit)]);
    end else wr_wt <= random_wt();

    // Write side: layers in order, first step no earlier than the finalize
    next_wr       = random_bits() [$bits(kvr_wr_step_t)-1:0];
    next_wr.valid = 1'b0;
    wr_next       = '{valid: 1'b0, visit: 0, step: 0};
    if (wr_visit < n_visits && cycle + 1 >= visit_final[wr_visit] && $urandom_range(
            0, 99
        ) >= write_gap_pct) begin
      l = layer_of(wr_visit);
      p = worder[l][wr_pos];
      next_wr = '{
          valid: 1'b1,
          slot: visit_slot[wr_visit][SlotWidth-1:0],
          layer: layer_id[l][LayerWidth-1:0],
          pos: p[PosWidth-1:0],
          first: wr_pos == 0,
          last: wr_pos == degree[l] - 1,
          z: z[ZWidth-1:0]
      };
      wr_next = '{valid: 1'b1, visit: wr_visit, step: wr_pos};
      wb_queue.push_back('{cycle: cycle + 1 + WriteBackAfterStep, visit: wr_visit, step: wr_pos
                         });
      flip_queue.push_back('{cycle: cycle + 1 + WriteBackAfterStep, visit: wr_visit, step: wr_pos
                           });
      if (wr_pos == 0) begin
        if (cycle + 1 == visit_final[wr_visit]) cover_first_at_final++;
        else cover_first_late++;
      end
      if (wr_pos == degree[l] - 1) begin
        slot_busy[visit_slot[wr_visit]] = 1'b0;
        wr_visit++;
        wr_pos = 0;
      end else begin
        wr_pos++;
      end
    end

    // Read side: one edge per cycle unless a slot, a column or chance stalls it
    next_rd       = random_bits() [$bits(kvr_rd_edge_t)-1:0];
    next_rd.valid = 1'b0;
    rd_next       = '{valid: 1'b0, visit: 0, pos: 0};
    if (rd_visit < n_visits && $urandom_range(0, 99) >= read_stall_pct) begin
      l = layer_of(rd_visit);
      if (rd_pos == 0) begin
        for (int s = 0; s < Slots; s++) if (!slot_busy[s]) free_slots.push_back(s);
      end
      if ((rd_pos != 0 || free_slots.size() != 0) &&
          !(pending[col_of[l][rd_pos]] && pending_by[col_of[l][rd_pos]] != rd_visit)) begin
        if (rd_pos == 0) begin
          visit_slot[rd_visit] = free_slots[$urandom_range(0, free_slots.size()-1)];
          slot_busy[visit_slot[rd_visit]] = 1'b1;
          busy = 0;
          for (int s = 0; s < Slots; s++) busy += int'(slot_busy[s]);
          if (busy == Slots) cover_three_slots++;
          if (degree[l] == 1) cover_deg1++;
          if (degree[l] == MaxDegree) cover_deg32++;
        end
        next_rd = '{
            valid: 1'b1,
            fin: 1'b0,
            slot: visit_slot[rd_visit][SlotWidth-1:0],
            layer: layer_id[l][LayerWidth-1:0],
            pos: rd_pos[PosWidth-1:0],
            first: rd_pos == 0,
            last: rd_pos == degree[l] - 1,
            iter0: iter_of(rd_visit) == 0,
            col: col_of[l][rd_pos][ColWidth-1:0],
            shift: shift_of[l][rd_pos][ShiftWidth-1:0],
            delta: ShiftWidth'($urandom),
            z: z[ZWidth-1:0]
        };
        rd_next = '{valid: 1'b1, visit: rd_visit, pos: rd_pos};
        pending[col_of[l][rd_pos]] = 1'b1;
        pending_by[col_of[l][rd_pos]] = rd_visit;
        if (rd_pos == degree[l] - 1) begin
          visit_final[rd_visit] = cycle + 1 + FinalizeAfterRead;
          chk_queue.push_back('{cycle: visit_final[rd_visit], visit: rd_visit, step: 0});
          rd_visit++;
          rd_pos = 0;
        end else begin
          rd_pos++;
        end
      end
    end

    // Final-pass reads share the port and must be ignored
    if (!next_rd.valid && $urandom_range(0, 3) == 0) begin
      next_rd.valid = 1'b1;
      next_rd.fin   = 1'b1;
    end

    rd_edge <= next_rd;
    wr_step <= next_wr;
    rd_cur = rd_next;
    wr_cur = wr_next;
    cycle++;
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  // Reset with reads and write steps in flight: every valid output must drop
  // and stay low, whatever the pipelines held
  task automatic reset_in_traffic(input int index);
    bit quiet;
    quiet = 1'b1;
    rst_n   <= 1'b0;
    rd_edge <= '0;
    wr_step <= '0;
    rd_cur = '{valid: 1'b0, visit: 0, pos: 0};
    wr_cur = '{valid: 1'b0, visit: 0, step: 0};
    repeat (3) begin
      @(posedge clk);
      cycle++;
    end
    rst_n <= 1'b1;
    repeat (10) begin
      @(posedge clk);
      cycle++;
      if (wb.valid || rpt.chk_valid || rpt.flip_valid) quiet = 1'b0;
    end
    if (quiet) passed++;
    else fail($sformatf("output valid after reset in code %0d", index));
    wb_queue.delete();
    chk_queue.delete();
    flip_queue.delete();
    $display("code %0d: reset in traffic", index);
  endtask

  task automatic run_code(input int index, input int reset_at);
    int rd_visit;
    int rd_pos;
    int wr_visit;
    int wr_pos;
    int start;
    bit ok;

    make_code();
    run_reference();
    read_stall_pct = $urandom_range(0, 2) * 15;
    write_gap_pct  = $urandom_range(0, 2) * 10;

    for (int v = 0; v < MaxVisits; v++) visit_final[v] = 32'h7fff_ffff;
    for (int s = 0; s < Slots; s++) slot_busy[s] = 1'b0;
    for (int c = 0; c < MaxCols; c++) pending[c] = 1'b0;

    rd_visit = 0;
    rd_pos   = 0;
    wr_visit = 0;
    wr_pos   = 0;
    start    = cycle;
    while (wr_visit < n_visits || wb_queue.size() != 0 || chk_queue.size() != 0 ||
           flip_queue.size() != 0) begin
      @(posedge clk);
      step(rd_visit, rd_pos, wr_visit, wr_pos);
      if (reset_at != 0 && cycle - start == reset_at) begin
        reset_in_traffic(index);
        return;
      end
      if (cycle - start > 20000) begin
        fail($sformatf("code %0d did not finish", index));
        return;
      end
    end

    // APP state against the reference after every iteration's write-back
    ok = 1'b1;
    for (int c = 0; c < n_cols; c++) begin
      for (int i = 0; i < z; i++) begin
        if (app_mem[c][i] != app_ref[c][i]) ok = 1'b0;
      end
    end
    if (ok) passed++;
    else fail($sformatf("APP state after code %0d", index));

    $display("code %0d: Z %0d, %0d layers, %0d columns, %0d iterations, %0d cycles", index, z,
             n_layers, n_cols, n_iters, cycle - start);
  endtask

  int seed;
  int codes;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("codes=%d", codes)) codes = 12;
    void'($urandom(seed));

    passed  = 0;
    failed  = 0;
    cycle   = 0;
    rd_cur  = '{valid: 1'b0, visit: 0, pos: 0};
    wr_cur  = '{valid: 1'b0, visit: 0, step: 0};
    rd_edge = '0;
    wr_step = '0;
    rd_wt   = '0;
    wr_wt   = '0;
    app     = '0;
    // Falling edge ahead of the first clock so the asynchronous reset acts
    rst_n   = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Two codes are cut short by a reset in mid-traffic
    for (int n = 0; n < codes; n++) begin
      run_code(n, n % 6 == 5 ? $urandom_range(20, 120) : 0);
    end
    repeat (8) @(posedge clk);

    // Scenario coverage
    if (cover_deg1 == 0) fail("no layer of degree 1");
    if (cover_deg32 == 0) fail("no layer of degree 32");
    if (cover_w0 == 0) fail("no zero weight");
    if (cover_w1 == 0) fail("no weight 1.0 with offset 0");
    if (cover_first_at_final == 0) fail("no write-back starting in the finalize cycle");
    if (cover_first_late == 0) fail("no write-back starting after the finalize cycle");
    if (cover_three_slots == 0) fail("never three layers in flight");
    $display(
        "coverage: degree 1 %0d, degree 32 %0d, write-back at finalize %0d, later %0d, three slots %0d",
        cover_deg1, cover_deg32, cover_first_at_final, cover_first_late, cover_three_slots);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_kvr_cnu failed");
    $finish;
  end

endmodule
