// -----------------------------------------------------------------------------
// tb_kvr_sched.sv : unit testbench of the layer sequencer
// -----------------------------------------------------------------------------

`include "kvr_typedef.svh"

module tb_kvr_sched;

  localparam kvr_pkg::kvr_cfg_t Cfg = kvr_pkg::KvrDefaultCfg;

  `KVR_TYPEDEF_ALL(Cfg)

  localparam int ZMax = Cfg.ZMax;
  localparam int MaxCols = Cfg.MaxCols;
  localparam int MaxDegree = Cfg.MaxDegree;
  localparam int MaxEdges = Cfg.MaxEdges;
  localparam int MaxLayers = Cfg.MaxLayers;
  localparam int MaxSeq = 1024;
  localparam int MaxCodes = 8;
  localparam int MaxFrames = 64;
  localparam int MaxIter = 32;
  localparam int NoCycle = -1000000;
  localparam int ColW = kvr_pkg::col_w(Cfg);
  localparam int ShiftW = kvr_pkg::shift_w(Cfg);
  localparam int PosW = kvr_pkg::pos_w(Cfg);
  localparam int EdgeW = kvr_pkg::edge_w(Cfg);

  // Scheduling constants of the timing contract
  localparam int FinalizeGap = 6;
  localparam int WriteLatency = 3;
  localparam int LambdaMax = 9;

  // ===========================================================================
  // Clock, reset and device under test
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int   cycle = 0;

  always #5 clk = !clk;

  kvr_edge_host_req_t       edge_req;
  kvr_edge_host_rsp_t       edge_rsp;
  logic                     frame_valid;
  kvr_frame_t               frame;
  logic                     frame_ready;
  logic                     slot_free;
  logic               [1:0] slot_free_id;
  kvr_slot_rd_t             copy_rd;
  kvr_copy_wr_t             copy_wr;
  kvr_rd_edge_t             rd_edge;
  kvr_wr_step_t             wr_step;
  kvr_wb_t                  wb;
  kvr_cnu_rpt_t             rpt;
  kvr_wt_start_t            wt_start;
  logic                     wt_rdy;
  logic                     fin_valid;
  kvr_fin_job_t             fin_job;
  logic                     fin_ready;
  logic                     busy;

  kvr_sched #(
      .Cfg            (Cfg),
      .edge_t         (kvr_edge_t),
      .rd_edge_t      (kvr_rd_edge_t),
      .wr_step_t      (kvr_wr_step_t),
      .wb_t           (kvr_wb_t),
      .cnu_rpt_t      (kvr_cnu_rpt_t),
      .wt_start_t     (kvr_wt_start_t),
      .edge_host_req_t(kvr_edge_host_req_t),
      .edge_host_rsp_t(kvr_edge_host_rsp_t),
      .frame_t        (kvr_frame_t),
      .slot_rd_t      (kvr_slot_rd_t),
      .copy_wr_t      (kvr_copy_wr_t),
      .fin_job_t      (kvr_fin_job_t)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .edge_req_i    (edge_req),
      .edge_rsp_o    (edge_rsp),
      .frame_valid_i (frame_valid),
      .frame_i       (frame),
      .frame_ready_o (frame_ready),
      .slot_free_o   (slot_free),
      .slot_free_id_o(slot_free_id),
      .copy_rd_o     (copy_rd),
      .copy_wr_o     (copy_wr),
      .rd_edge_o     (rd_edge),
      .wr_step_o     (wr_step),
      .wb_i          (wb),
      .rpt_i         (rpt),
      .wt_start_o    (wt_start),
      .wt_rdy_i      (wt_rdy),
      .fin_valid_o   (fin_valid),
      .fin_job_o     (fin_job),
      .fin_ready_i   (fin_ready),
      .busy_o        (busy)
  );

  // ===========================================================================
  // Run options
  // ===========================================================================

  string test_name;
  bit    trace;
  int    seed;
  int    chk_latency;
  int    flip_latency;
  int    wt_gap_pct;
  int    fin_gap_pct;
  int    frame_gap_pct;
  int    host_pct;
  int    errors_total = 0;
  int    early_stops = 0;
  int    profile_errors = 0;
  int    discards = 0;
  int    resets = 0;
  int    passed = 0;
  int    failed = 0;

  // ===========================================================================
  // Codes
  // ===========================================================================

  typedef struct {
    int col;
    int shift;
    int worder;
    bit last;
  } raw_edge_t;

  // One entry of the expected read sequence of one iteration
  typedef struct {
    int col;
    int shift;
    int worder;
    int pos;
    bit first;
    bit last;
    int layer;
    int layer_seq;
  } seq_entry_t;

  typedef struct {
    int base;
    int count;
    int z;
    int layers;
    int cols;
    int info_cols;
    int n_layers;
    bit prof_err;
    bit repeats;
  } code_t;

  raw_edge_t  table_model [MaxEdges];
  code_t      codes       [MaxCodes];
  seq_entry_t seq         [MaxCodes] [MaxSeq];
  int         layer_degree[MaxCodes] [MaxSeq];
  int         layer_start [MaxCodes] [MaxSeq];
  bit         layer_perm  [MaxCodes] [MaxSeq];
  int         n_codes = 0;

  // Expected read sequence of one iteration, written from the profile-error
  // rules independently of the RTL
  function automatic void annotate(int code);
    int pos = 0;
    int layer_seq = 0;
    int first_index = 0;
    bit err = 0;
    bit repeats = 0;
    int end_index = codes[code].base + codes[code].count - 1;
    for (int k = 0; k < codes[code].count; k++) begin
      raw_edge_t raw = table_model[codes[code].base+k];
      seq_entry_t entry;
      bit range_end = (codes[code].base + k) == end_index;
      entry.col   = (raw.col >= codes[code].cols) ? 0 : raw.col;
      entry.shift = (raw.shift >= codes[code].z) ? 0 : raw.shift;
      if (raw.col >= codes[code].cols || raw.shift >= codes[code].z) err = 1;
      entry.worder = raw.worder;
      entry.pos = pos;
      entry.first = pos == 0;
      entry.last = raw.last || pos == MaxDegree - 1 || range_end;
      if (entry.last && !raw.last) err = 1;
      entry.layer = layer_seq >= MaxLayers ? MaxLayers - 1 : layer_seq;
      entry.layer_seq = layer_seq;
      if (entry.first) first_index = k;
      seq[code][k] = entry;
      if (entry.last) begin
        bit seen[MaxDegree];
        bit perm = 1;
        int degree = pos + 1;
        foreach (seen[i]) seen[i] = 0;
        for (int j = 0; j < degree; j++) begin
          int w = seq[code][first_index+j].worder;
          if (w >= degree || seen[w]) perm = 0;
          else seen[w] = 1;
          for (int i = 0; i < j; i++) begin
            if (seq[code][first_index+i].col == seq[code][first_index+j].col) repeats = 1;
          end
        end
        if (!perm) err = 1;
        layer_degree[code][layer_seq] = degree;
        layer_start[code][layer_seq]  = first_index;
        layer_perm[code][layer_seq]   = perm;
        layer_seq++;
        pos = 0;
      end else begin
        pos++;
      end
    end
    if (layer_seq != codes[code].layers) err = 1;
    if (repeats) err = 1;
    codes[code].n_layers = layer_seq;
    codes[code].prof_err = err;
    codes[code].repeats  = repeats;
  endfunction

  function automatic void shuffle(ref int values[$]);
    for (int i = values.size() - 1; i > 0; i--) begin
      int j = $urandom_range(i, 0);
      int t = values[i];
      values[i] = values[j];
      values[j] = t;
    end
  endfunction

  function automatic bit has(int values[$], int value);
    foreach (values[i]) if (values[i] == value) return 1;
    return 0;
  endfunction

  // Random code. The ordered variant reads the columns shared with the two
  // previous layers last and writes those shared with the next two layers
  // first. Degrees come from the degrees argument when it is not empty.
  function automatic void make_code(int code, int base, int layers, int cols, int z, int max_degree,
                                    bit ordered, bit shared, int degrees[$]);
    int sets [$][$];
    int reads[$][$];
    codes[code].base = base;
    codes[code].z = z;
    codes[code].layers = layers;
    codes[code].cols = cols;
    codes[code].info_cols = (cols > 1) ? $urandom_range(cols - 1, 1) : 1;
    for (int l = 0; l < layers; l++) begin
      int all[$];
      int d = (degrees.size() > 0) ? degrees[l] : shared ? cols : $urandom_range(max_degree, 1);
      int chosen[$];
      for (int c = 0; c < cols; c++) all.push_back(c);
      shuffle(all);
      for (int i = 0; i < d; i++) chosen.push_back(all[i]);
      sets.push_back(chosen);
    end
    for (int l = 0; l < layers; l++) begin
      int g0[$], g1[$], g2[$], order[$];
      int p1 = (l + layers - 1) % layers;
      int p2 = (l + layers - 2) % layers;
      foreach (sets[l][i]) begin
        int c = sets[l][i];
        if (!ordered) g0.push_back(c);
        else if (layers > 1 && has(sets[p1], c)) g2.push_back(c);
        else if (layers > 2 && has(sets[p2], c)) g1.push_back(c);
        else g0.push_back(c);
      end
      shuffle(g0);
      shuffle(g1);
      shuffle(g2);
      order = {g0, g1, g2};
      reads.push_back(order);
    end
    codes[code].count = 0;
    for (int l = 0; l < layers; l++) begin
      int writes[$];
      int s1 = (l + 1) % layers;
      int s2 = (l + 2) % layers;
      if (ordered) begin
        if (layers > 1)
          foreach (reads[s1][i]) if (has(reads[l], reads[s1][i])) writes.push_back(reads[s1][i]);
        if (layers > 2)
          foreach (reads[s2][i]) begin
            if (has(reads[l], reads[s2][i]) && !has(writes, reads[s2][i]))
              writes.push_back(reads[s2][i]);
          end
        foreach (reads[l][i]) if (!has(writes, reads[l][i])) writes.push_back(reads[l][i]);
      end else begin
        writes = reads[l];
        shuffle(writes);
      end
      foreach (reads[l][k]) begin
        raw_edge_t e;
        e.col = reads[l][k];
        e.shift = shared ? ((k % 2) ? z - 1 : 0) : $urandom_range(z - 1, 0);
        e.last = k == reads[l].size() - 1;
        e.worder = 0;
        foreach (reads[l][j]) if (reads[l][j] == writes[k]) e.worder = j;
        table_model[base+codes[code].count] = e;
        codes[code].count++;
      end
    end
  endfunction

  // ===========================================================================
  // Host port of the edge table
  // ===========================================================================

  int host_take_cycle = NoCycle;

  // Cycle watchdog on the host port
  localparam int HostWatchdog = 2000;

  task automatic host_access(bit write, int index, raw_edge_t value, output raw_edge_t result);
    @(posedge clk);
    edge_req.valid <= 1'b1;
    edge_req.write <= write;
    edge_req.edge_index <= EdgeW'(index);
    edge_req.entry.col <= ColW'(value.col);
    edge_req.entry.shift <= ShiftW'(value.shift);
    edge_req.entry.worder <= PosW'(value.worder);
    edge_req.entry.last <= value.last;
    begin
      int waited = 0;
      do begin
        @(posedge clk);
        waited++;
        if (waited > HostWatchdog) $fatal(1, "watchdog: no edge table response in %0d cycles", waited);
      end while (!edge_rsp.valid);
    end
    host_take_cycle = cycle - 1;
    result.col = int'(edge_rsp.entry.col);
    result.shift = int'(edge_rsp.entry.shift);
    result.worder = int'(edge_rsp.entry.worder);
    result.last = edge_rsp.entry.last;
    edge_req <= '0;
  endtask

  task automatic load_table(int first, int count);
    raw_edge_t unused = '{default: 0};
    for (int e = first; e < first + count; e++) host_access(1, e, table_model[e], unused);
  endtask

  task automatic check_table(int first, int count);
    raw_edge_t value;
    raw_edge_t unused = '{default: 0};
    for (int e = first; e < first + count; e++) begin
      host_access(0, e, unused, value);
      if (value != table_model[e]) error($sformatf("edge %0d reads back wrong", e));
    end
  endtask

  // Random host reads while decoding, checked against the table model, and
  // writes to entries outside every loaded code
  bit host_traffic = 0;
  bit reader_busy = 0;
  int loaded_edges = 1;

  initial begin : host_reader
    raw_edge_t value;
    automatic raw_edge_t unused = '{default: 0};
    forever begin
      @(posedge clk);
      if (host_traffic && rst_n && $urandom_range(99, 0) < host_pct) begin
        automatic int e = $urandom_range(MaxEdges - 1, 0);
        reader_busy = 1;
        if (e >= loaded_edges) begin
          automatic raw_edge_t entry;
          entry.col = $urandom_range(MaxCols - 1, 0);
          entry.shift = $urandom_range(ZMax - 1, 0);
          entry.worder = $urandom_range(MaxDegree - 1, 0);
          entry.last = $urandom_range(1, 0);
          host_access(1, e, entry, value);
          table_model[e] = entry;
          host_access(0, e, unused, value);
        end else begin
          host_access(0, e, unused, value);
        end
        if (value != table_model[e]) error($sformatf("edge %0d host read wrong", e));
        reader_busy = 0;
      end
    end
  end

  // ===========================================================================
  // Frames
  // ===========================================================================

  typedef struct {
    int code;
    int tag;
    int cap;
    bit et_en;
    int slot;
    bit len_err;
    bit ok[MaxIter];
    int fail_layer[MaxIter];
    int fail_step[MaxIter];
    int fail_kind[MaxIter];
    int end_iter;
    bit converged;
    // run time
    int accept_cycle;
    int copy_next;
    int copy_done_cycle;
    int first_read_cycle;
    int last_read_cycle;
    int rd_index;
    int fin_cycle;
    bit dec_ended;
    int fin_next;
    int fin_read_cycle[MaxCols];
    int fin_last_cycle;
    bit wt_started;
    bit freed;
    bit repeat_read;
    int errors;
    int chk_count[MaxIter];
    int flip_count[MaxIter];
    int report_done[MaxIter];
  } frame_rec_t;

  frame_rec_t frames[MaxFrames];
  int n_frames = 0;
  int next_offer = 0;
  int copying = -1;
  int decoding = -1;
  int finishing = -1;
  int last_accepted = -1;

  function automatic void add_frame(int code, int cap, bit et_en, int converge_at, bit len_err);
    frame_rec_t f;
    int n = n_frames;
    f.code = code;
    f.tag = $urandom_range(65535, 0);
    f.cap = cap;
    f.et_en = et_en;
    f.slot = n % 2;
    f.len_err = len_err;
    for (int t = 0; t < MaxIter; t++) begin
      f.ok[t] = (converge_at >= 0) ? (t >= converge_at) : 0;
      if (!et_en && converge_at < 0) f.ok[t] = $urandom_range(1, 0);
      f.fail_layer[t]  = $urandom_range(codes[code].n_layers - 1, 0);
      f.fail_step[t]   = $urandom_range(layer_degree[code][f.fail_layer[t]] - 1, 0);
      f.fail_kind[t]   = $urandom_range(2, 0);
      f.chk_count[t]   = 0;
      f.flip_count[t]  = 0;
      f.report_done[t] = NoCycle;
    end
    f.end_iter = cap - 1;
    if (et_en) begin
      for (int t = cap - 1; t >= 0; t--) if (f.ok[t]) f.end_iter = t;
    end
    f.converged = f.ok[f.end_iter];
    f.accept_cycle = NoCycle;
    f.copy_next = 0;
    f.copy_done_cycle = NoCycle;
    f.first_read_cycle = NoCycle;
    f.rd_index = 0;
    f.fin_cycle = NoCycle;
    f.dec_ended = 0;
    f.fin_next = 0;
    foreach (f.fin_read_cycle[c]) f.fin_read_cycle[c] = NoCycle;
    f.fin_last_cycle = NoCycle;
    f.wt_started = 0;
    f.freed = 0;
    f.repeat_read = 0;
    f.errors = 0;
    frames[n] = f;
    n_frames++;
  endfunction

  function automatic bit chk_policy(int fr, int iter, int layer_seq);
    if (frames[fr].ok[iter]) return 1;
    if (frames[fr].fail_kind[iter] == 1) return 1;
    return layer_seq != frames[fr].fail_layer[iter];
  endfunction

  function automatic bit flip_policy(int fr, int iter, int layer_seq, int step);
    if (frames[fr].ok[iter]) return 0;
    if (frames[fr].fail_kind[iter] == 0) return 0;
    return layer_seq == frames[fr].fail_layer[iter] && step == frames[fr].fail_step[iter];
  endfunction

  // ===========================================================================
  // Error accounting
  // ===========================================================================

  function automatic void error(string message);
    errors_total++;
    if (decoding >= 0) frames[decoding].errors++;
    if (errors_total <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // ===========================================================================
  // Layer records
  // ===========================================================================

  typedef struct {
    int frame;
    int iter;
    int layer_seq;
    int slot;
    int degree;
    int col[MaxDegree];
    int shift[MaxDegree];
    int worder[MaxDegree];
    int last_read;
    bit reads_done;
    int steps;
    int last_step_cycle;
    int writes;
  } layer_rec_t;

  layer_rec_t layer_recs[int];
  int next_uid = 0;
  int slot_uid[3];
  bit slot_busy[3];
  int write_queue[$];
  int last_write_cycle = NoCycle;
  int prev_read_cycle = NoCycle;
  int reading_uid = -1;

  // ===========================================================================
  // APP and scoreboard monitor
  // ===========================================================================

  typedef struct {
    int uid;
    int pos;
  } read_ref_t;

  read_ref_t outstanding[MaxCols][$];
  int app_writer[MaxCols];
  int last_reader[MaxCols];
  int last_w3[MaxCols];
  int rot_model[MaxCols];
  bit wt_history[int];

  // Open reads per column, all of one layer in legal operation
  int open_count[MaxCols];
  int open_owner[MaxCols];
  bit hazard_check_on = 0;
  logic mon_hazard;
  int read_uid;

  assign read_uid = rd_edge.first ? next_uid : slot_uid[rd_edge.slot];
  assign mon_hazard = rd_edge.valid && !rd_edge.fin && open_count[rd_edge.col] != 0
      && open_owner[rd_edge.col] != read_uid;

  assert_no_read_of_pending :
  assert property (@(posedge clk) disable iff (!rst_n) hazard_check_on |-> !mon_hazard);

  // ===========================================================================
  // Check-node unit model
  // ===========================================================================

  typedef struct {
    kvr_wb_t wb;
    int      uid;
    int      pos;
  } wb_event_t;

  typedef struct {
    int fr;
    int iter;
    bit is_last;
  } rpt_tag_t;

  wb_event_t    wb_events        [int];
  kvr_cnu_rpt_t chk_events       [int];
  kvr_cnu_rpt_t flip_events      [int];
  rpt_tag_t     chk_tags         [int];
  rpt_tag_t     flip_tags        [int];
  wb_event_t    wb_now;
  bit           wb_now_valid = 0;

  // ===========================================================================
  // Decode read checks
  // ===========================================================================

  function automatic void on_decode_read(int x);
    int fr = decoding;
    int code;
    int n;
    int iter;
    int e;
    int uid;
    seq_entry_t exp;
    int z;
    int delta;
    if (fr < 0) begin
      error("decode read without a decoding frame");
      return;
    end
    code = frames[fr].code;
    n = codes[code].count;
    z = codes[code].z;
    iter = frames[fr].rd_index / n;
    e = frames[fr].rd_index % n;
    exp = seq[code][e];
    if (frames[fr].first_read_cycle == NoCycle) begin
      frames[fr].first_read_cycle = x;
      if (x <= frames[fr].copy_done_cycle) error("decode read before the copy has ended");
      if (!frames[fr].wt_started) error("decode read before wt_start");
    end
    if (iter >= frames[fr].cap) begin
      error($sformatf("read of iteration %0d beyond cap %0d", iter, frames[fr].cap));
      return;
    end
    if (frames[fr].et_en && iter > frames[fr].end_iter + 1)
      error("read beyond the converged iteration");
    if (!wt_history.exists(x - 1) || !wt_history[x-1]) error("decode read issued without wt_rdy");

    // Fields against the profile
    delta = (exp.shift - rot_model[exp.col] + z) % z;
    if (int'(rd_edge.col) != exp.col || int'(rd_edge.shift) != exp.shift || int'(rd_edge.pos) != exp.pos
        || rd_edge.first != exp.first || rd_edge.last != exp.last || int'(rd_edge.layer) != exp.layer
        || rd_edge.iter0 != (iter == 0) || int'(rd_edge.z) != z)
      error($sformatf(
            "read %0d of iteration %0d: col %0d shift %0d pos %0d first %0d last %0d, expected col %0d shift %0d pos %0d first %0d last %0d",
            e,
            iter,
            rd_edge.col,
            rd_edge.shift,
            rd_edge.pos,
            rd_edge.first,
            rd_edge.last,
            exp.col,
            exp.shift,
            exp.pos,
            exp.first,
            exp.last
            ));
    if (int'(rd_edge.delta) != delta)
      error($sformatf("read of column %0d delta %0d, expected %0d", exp.col, rd_edge.delta, delta));

    // Layer bookkeeping
    if (exp.first) begin
      layer_rec_t rec;
      int slot = int'(rd_edge.slot);
      if (slot > 2) error("slot out of range");
      if (slot_busy[slot])
        error($sformatf("slot %0d handed over before its last write-back", slot));

      // Per-layer storage shared with the layer before, or a repeated column
      // read earlier in the frame, lets a layer start only with no slot busy
      if ((exp.layer_seq >= MaxLayers || frames[fr].repeat_read)
          && (slot_busy[0] || slot_busy[1] || slot_busy[2]))
        error($sformatf("layer %0d started while a slot was busy", exp.layer_seq));
      uid = next_uid++;
      rec.frame = fr;
      rec.iter = iter;
      rec.layer_seq = exp.layer_seq;
      rec.slot = slot;
      rec.degree = 0;
      rec.last_read = x;
      rec.reads_done = 0;
      rec.steps = 0;
      rec.last_step_cycle = NoCycle;
      rec.writes = 0;
      layer_recs[uid] = rec;
      slot_uid[slot] = uid;
      slot_busy[slot] = 1;
      write_queue.push_back(uid);
      reading_uid = uid;

      // No layer of iteration t+2 starts before the verdict of iteration t
      if (frames[fr].et_en && iter >= 2 && !(frames[fr].report_done[iter-2] < x))
        error($sformatf("layer of iteration %0d started before the verdict of %0d", iter, iter - 2
              ));
    end else begin
      uid = reading_uid;
      if (uid < 0 || int'(rd_edge.slot) != layer_recs[uid].slot)
        error("read slot changed inside a layer");

      // Exact read-after-write distance when nothing else can stall
      if (prev_read_cycle != NoCycle && !(host_take_cycle >= prev_read_cycle - 4)) begin
        bit clean = 1;
        int expected;
        for (int c = prev_read_cycle; c < x; c++)
        if (!wt_history.exists(c) || !wt_history[c]) clean = 0;
        expected = prev_read_cycle + 1;
        if (last_w3[exp.col] + 1 > expected) expected = last_w3[exp.col] + 1;
        if (clean && !codes[code].repeats && x != expected)
          error($sformatf(
                "read of column %0d at %0d, expected at %0d (last write-back %0d)",
                exp.col,
                x,
                expected,
                last_w3[exp.col]
                ));
      end
    end
    if (uid < 0) return;
    for (int p = 0; p < exp.pos; p++) begin
      if (layer_recs[uid].col[p] == exp.col) frames[fr].repeat_read = 1;
    end
    layer_recs[uid].col[exp.pos] = exp.col;
    layer_recs[uid].shift[exp.pos] = exp.shift;
    layer_recs[uid].worder[exp.pos] = exp.worder;
    layer_recs[uid].degree = exp.pos + 1;
    layer_recs[uid].last_read = x;
    prev_read_cycle = x;
    frames[fr].last_read_cycle = x;

    // Write-backs seen in layer order
    if (!codes[code].repeats) begin
      if (app_writer[exp.col] != last_reader[exp.col])
        error($sformatf(
              "read of column %0d sees writer %0d, expected %0d",
              exp.col,
              app_writer[exp.col],
              last_reader[exp.col]
              ));
      last_reader[exp.col] = uid;
    end
    if (hazard_check_on && open_count[exp.col] != 0 && open_owner[exp.col] != uid)
      error($sformatf("read of column %0d with a pending write-back", exp.col));
    outstanding[exp.col].push_back('{uid: uid, pos: exp.pos});
    open_count[exp.col]++;
    open_owner[exp.col] = uid;

    // Layer check report at the finalize cycle plus the report latency
    if (exp.last) begin
      int at = x + FinalizeGap + chk_latency;
      kvr_cnu_rpt_t r = '0;
      layer_recs[uid].reads_done = 1;
      prev_read_cycle = NoCycle;
      if (chk_events.exists(at)) error("two layer checks in one cycle");
      r.chk_valid = 1'b1;
      r.chk_slot = rd_edge.slot;
      r.chk_ok = chk_policy(fr, iter, exp.layer_seq);
      chk_events[at] = r;
      chk_tags[at] = '{fr: fr, iter: iter, is_last: exp.layer_seq == codes[code].n_layers - 1};
    end
    frames[fr].rd_index++;
  endfunction

  // ===========================================================================
  // Write step checks
  // ===========================================================================

  function automatic void on_write_step(int w);
    int uid;
    int k;
    int pos;
    int fr;
    int code;
    bit perm;
    wb_event_t ev;
    kvr_cnu_rpt_t r = '0;
    if (write_queue.size() == 0) begin
      error("write step without a layer");
      return;
    end
    uid = write_queue[0];
    fr = layer_recs[uid].frame;
    code = frames[fr].code;
    k = layer_recs[uid].steps;
    perm = layer_perm[code][layer_recs[uid].layer_seq];
    pos = perm ? layer_recs[uid].worder[k] : k;
    if (!layer_recs[uid].reads_done) error("write step before the last read of its layer");
    if (int'(wr_step.slot) != layer_recs[uid].slot || int'(wr_step.layer) != seq[code][layer_start[code][layer_recs[uid].layer_seq]].layer
        || int'(wr_step.pos) != pos || wr_step.first != (k == 0)
        || wr_step.last != (k == layer_recs[uid].degree - 1) || int'(wr_step.z) != codes[code].z)
      error($sformatf(
            "write step %0d of layer %0d: slot %0d pos %0d first %0d last %0d, expected slot %0d pos %0d",
            k,
            layer_recs[uid].layer_seq,
            wr_step.slot,
            wr_step.pos,
            wr_step.first,
            wr_step.last,
            layer_recs[uid].slot,
            pos
            ));
    if (frames[fr].et_en && layer_recs[uid].iter > frames[fr].end_iter)
      error("write-back of a layer beyond the converged iteration");
    if (k == 0) begin
      int expected = layer_recs[uid].last_read + FinalizeGap;
      if (last_write_cycle + 1 > expected) expected = last_write_cycle + 1;
      if (frames[fr].et_en && layer_recs[uid].iter >= 1) begin
        int done = frames[fr].report_done[layer_recs[uid].iter-1];
        if (done == NoCycle) error("write-back held for a verdict started before that verdict");
        else if (done + 3 > expected) expected = done + 3;
      end
      if (w < layer_recs[uid].last_read + FinalizeGap)
        error("first write step before the finalize cycle");
      if (expected == layer_recs[uid].last_read + FinalizeGap && w + WriteLatency - layer_recs[uid].last_read > LambdaMax)
        error("read-to-write latency above nine cycles with a free write side");
      if (w != expected)
        error($sformatf(
              "first write step of layer %0d at %0d, expected %0d (last read %0d)",
              layer_recs[uid].layer_seq,
              w,
              expected,
              layer_recs[uid].last_read
              ));
    end else if (w != layer_recs[uid].last_step_cycle + 1) begin
      error("write steps of a layer not consecutive");
    end
    layer_recs[uid].last_step_cycle = w;
    layer_recs[uid].steps++;

    ev.wb = '0;
    ev.wb.valid = 1'b1;
    ev.wb.slot = wr_step.slot;
    ev.wb.last = wr_step.last;
    ev.wb.col = ColW'(layer_recs[uid].col[pos]);
    ev.wb.shift = ShiftW'(layer_recs[uid].shift[pos]);
    ev.uid = uid;
    ev.pos = pos;
    wb_events[w+WriteLatency] = ev;

    r.flip_valid = 1'b1;
    r.flip_slot = wr_step.slot;
    r.flip_last = wr_step.last;
    r.flip_any = flip_policy(fr, layer_recs[uid].iter, layer_recs[uid].layer_seq, k);
    flip_events[w+WriteLatency+flip_latency] = r;
    flip_tags[w+WriteLatency+flip_latency] = '{
        fr: fr,
        iter: layer_recs[uid].iter,
        is_last: wr_step.last && layer_recs[uid].layer_seq == codes[code].n_layers - 1
    };
    if (wr_step.last) begin
      void'(write_queue.pop_front());
      last_write_cycle = w;
    end
  endfunction

  function automatic void on_write_back(int c, wb_event_t ev);
    int col = int'(ev.wb.col);
    int found = -1;
    foreach (outstanding[col][i]) begin
      if (outstanding[col][i].uid == ev.uid && outstanding[col][i].pos == ev.pos) found = i;
    end
    if (found < 0) error($sformatf("write-back of column %0d without an open read", col));
    else begin
      outstanding[col].delete(found);
      open_count[col]--;
    end
    app_writer[col] = ev.uid;
    rot_model[col] = int'(ev.wb.shift);
    last_w3[col] = c;
    layer_recs[ev.uid].writes++;
    if (ev.wb.last) begin
      if (layer_recs[ev.uid].writes != layer_recs[ev.uid].degree)
        error("layer written back an odd number of times");
      slot_busy[layer_recs[ev.uid].slot] = 0;
    end
  endfunction

  function automatic void on_report(int c, rpt_tag_t tag, bit is_chk, bit layer_done);
    int fr = tag.fr;
    int n = codes[frames[fr].code].n_layers;
    if (is_chk) frames[fr].chk_count[tag.iter]++;
    else if (layer_done) frames[fr].flip_count[tag.iter]++;
    if (frames[fr].chk_count[tag.iter] == n && frames[fr].flip_count[tag.iter] == n
        && frames[fr].report_done[tag.iter] == NoCycle)
      frames[fr].report_done[tag.iter] = c;
  endfunction

  // ===========================================================================
  // Final pass, copy and frame flow checks
  // ===========================================================================

  function automatic void on_fin_handshake(int h);
    int fr = decoding;
    int code = frames[fr].code;
    kvr_pkg::kvr_result_t res = fin_job.result;
    if (int'(fin_job.job.tag) != frames[fr].tag || int'(fin_job.slot) != frames[fr].slot
        || int'(fin_job.prof.cols) != codes[code].cols || int'(fin_job.prof.z) != codes[code].z)
      error("fin_job does not describe the decoded frame");
    if (int'(res.iters) != frames[fr].end_iter + 1 || res.converged != frames[fr].converged
        || res.len_err != frames[fr].len_err || res.prof_err != codes[code].prof_err || res.changed != 0)
      error($sformatf(
            "result iters %0d converged %0d len_err %0d prof_err %0d, expected %0d %0d %0d %0d",
            res.iters,
            res.converged,
            res.len_err,
            res.prof_err,
            frames[fr].end_iter + 1,
            frames[fr].converged,
            frames[fr].len_err,
            codes[code].prof_err
            ));
    if (frames[fr].rd_index < (frames[fr].end_iter + 1) * codes[code].count)
      error("decode ended before every read of the completed iterations");

    // Layers still open must belong to discarded iterations
    foreach (outstanding[c]) begin
      for (int i = outstanding[c].size() - 1; i >= 0; i--) begin
        int uid = outstanding[c][i].uid;
        if (layer_recs[uid].iter <= frames[fr].end_iter)
          error("read of a completed iteration never written back");
        outstanding[c].delete(i);
      end
      open_count[c] = 0;
    end
    foreach (slot_busy[s]) slot_busy[s] = 0;
    write_queue.delete();
    reading_uid = -1;
    prev_read_cycle = NoCycle;
    if (frames[fr].et_en && frames[fr].converged && frames[fr].end_iter < frames[fr].cap - 1)
      early_stops++;
    if (codes[code].prof_err) profile_errors++;
    if (frames[fr].rd_index > (frames[fr].end_iter + 1) * codes[code].count) discards++;
    frames[fr].fin_cycle = h;
    finishing = fr;
    decoding = -1;
  endfunction

  function automatic void on_fin_read(int x);
    int fr = finishing;
    int c;
    int z;
    if (fr < 0) begin
      error("final-pass read without a finishing frame");
      return;
    end
    c = frames[fr].fin_next;
    z = codes[frames[fr].code].z;
    if (int'(rd_edge.col) != c || int'(rd_edge.delta) != (z - rot_model[c]) % z || int'(rd_edge.z) != z
        || rd_edge.last != (c == codes[frames[fr].code].cols - 1))
      error($sformatf(
            "final read col %0d delta %0d, expected col %0d delta %0d",
            rd_edge.col,
            rd_edge.delta,
            c,
            (z - rot_model[c]) % z
            ));
    if (x != frames[fr].fin_cycle + 2 + c)
      error("final-pass reads not back to back after the handshake");
    frames[fr].fin_read_cycle[c] = x;
    frames[fr].fin_next++;
    if (rd_edge.last) frames[fr].fin_last_cycle = x;
  endfunction

  function automatic void on_copy_write(int c);
    int fr = copying;
    int col = int'(copy_wr.col);
    if (fr < 0) begin
      error("copy without an accepted frame");
      return;
    end
    if (col != frames[fr].copy_next) error($sformatf("copy of column %0d out of order", col));
    if (!copy_rd_prev.valid || int'(copy_rd_prev.col) != col || int'(copy_rd_prev.slot) != frames[fr].slot)
      error("copy write without the matching slot read one cycle before");
    if (decoding >= 0 && !frames[decoding].dec_ended) error("copy while a frame decodes");
    if (finishing >= 0 && col < codes[frames[finishing].code].cols
        && !(frames[finishing].fin_read_cycle[col] != NoCycle && frames[finishing].fin_read_cycle[col] < c))
      error($sformatf("copy of column %0d before its final-pass read", col));
    if (wb.valid) error("copy write and write-back in one cycle");
    if (outstanding[col].size() != 0) error("copy over a column with open reads");
    app_writer[col]  = -1 - fr;
    last_reader[col] = -1 - fr;
    rot_model[col]   = 0;
    frames[fr].copy_next++;
    if (frames[fr].copy_next == codes[frames[fr].code].cols) begin
      frames[fr].copy_done_cycle = c;
      decoding = fr;
      copying = -1;
    end
  endfunction

  // ===========================================================================
  // Monitor
  // ===========================================================================

  kvr_slot_rd_t copy_rd_prev = '0;
  int fin_rise_checked;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (rd_edge.valid || wr_step.valid || fin_valid || frame_ready || copy_rd.valid || copy_wr.valid
          || slot_free || wt_start.valid || edge_rsp.valid)
        error("output active in reset");
      frame_valid <= 1'b0;
      wb <= '0;
      rpt <= '0;
      cycle <= cycle + 1;
    end else begin
      wt_history[cycle] = wt_rdy;
      if (trace) begin
        if (frame_valid && frame_ready)
          $display(
              "%0d accept tag %0d base %0d count %0d cols %0d offer %0d",
              cycle,
              frame.job.tag,
              frame.prof.edge_base,
              frame.prof.edge_count,
              frame.prof.cols,
              next_offer
          );
        if (copy_wr.valid) $display("%0d copy_wr %0d", cycle, copy_wr.col);
        if (rd_edge.valid)
          $display(
              "%0d rd fin %0d col %0d slot %0d pos %0d first %0d last %0d layer %0d",
              cycle,
              rd_edge.fin,
              rd_edge.col,
              rd_edge.slot,
              rd_edge.pos,
              rd_edge.first,
              rd_edge.last,
              rd_edge.layer
          );
        if (wr_step.valid)
          $display(
              "%0d W0 slot %0d pos %0d last %0d", cycle, wr_step.slot, wr_step.pos, wr_step.last
          );
        if (fin_valid) $display("%0d fin_valid ready %0d", cycle, fin_ready);
        if (rpt.chk_valid || rpt.flip_valid)
          $display(
              "%0d rpt chk %0d ok %0d flip %0d last %0d any %0d",
              cycle,
              rpt.chk_valid,
              rpt.chk_ok,
              rpt.flip_valid,
              rpt.flip_last,
              rpt.flip_any
          );
        if (slot_free) $display("%0d slot_free %0d", cycle, slot_free_id);
        if (edge_rsp.valid)
          $display(
              "%0d host rsp entry col %0d shift %0d",
              cycle,
              edge_rsp.entry.col,
              edge_rsp.entry.shift
          );
        if (edge_req.valid)
          $display(
              "%0d host req write %0d index %0d col %0d",
              cycle,
              edge_req.write,
              edge_req.edge_index,
              edge_req.entry.col
          );
      end

      // Reads in R0, before this cycle's write-back lands
      if (rd_edge.valid && rd_edge.fin) on_fin_read(cycle);
      else if (rd_edge.valid) on_decode_read(cycle);

      if (wr_step.valid) on_write_step(cycle);

      if (wb_now_valid) on_write_back(cycle, wb_now);
      if (rpt.chk_valid) begin
        if (!chk_tags.exists(cycle)) error("unexpected layer check");
        else on_report(cycle, chk_tags[cycle], 1, 1);
      end
      if (rpt.flip_valid) begin
        if (!flip_tags.exists(cycle)) error("unexpected flip report");
        else on_report(cycle, flip_tags[cycle], 0, rpt.flip_last);
      end

      if (copy_wr.valid) on_copy_write(cycle);
      hazard_check_on = decoding >= 0 && !codes[frames[decoding].code].repeats;
      if (copy_rd.valid && copying < 0) error("copy read without a frame");
      copy_rd_prev = copy_rd;

      // Hand-off to egress
      if (fin_valid && decoding >= 0 && fin_rise_checked != decoding) begin
        fin_rise_checked = decoding;
        frames[decoding].dec_ended = 1;
        if (write_queue.size() != 0 && !(frames[decoding].et_en
            && layer_recs[write_queue[0]].iter > frames[decoding].end_iter))
          error("fin_valid before the last write-back");
      end
      if (fin_valid && fin_ready) begin
        fin_cycles.push_back(cycle);
        if (decoding < 0) error("fin handshake without a decoding frame");
        else on_fin_handshake(cycle);
      end

      // Frame acceptance
      if (frame_valid && frame_ready) begin
        automatic int fr = next_offer;
        if ((decoding >= 0 && !frames[decoding].dec_ended) || copying >= 0)
          error("frame accepted while another frame decodes or copies");
        frames[fr].accept_cycle = cycle;
        copying = fr;
        last_accepted = fr;
        next_offer++;
      end
      if (wt_start.valid) begin
        automatic int fr = last_accepted;
        if (fr < 0 || frames[fr].wt_started || int'(wt_start.edge_base) != codes[frames[fr].code].base
            || int'(wt_start.edge_count) != codes[frames[fr].code].count)
          error("wt_start does not match the accepted frame");
        else frames[fr].wt_started = 1;
      end

      // Channel slot release
      if (slot_free) begin
        if (finishing < 0 || frames[finishing].fin_last_cycle == NoCycle)
          error("slot freed before the final pass");
        else begin
          if (int'(slot_free_id) != frames[finishing].slot) error("wrong slot freed");
          if (cycle - frames[finishing].fin_last_cycle > 8) error("slot freed late");
          frames[finishing].freed = 1;
          if (frames[finishing].errors == 0) passed++;
          else failed++;
          finishing = -1;
        end
      end
      if (finishing >= 0 && frames[finishing].fin_last_cycle != NoCycle
          && cycle - frames[finishing].fin_last_cycle > 8)
        error("slot never freed");

      if ((decoding >= 0 || copying >= 0) && !busy && !(frame_valid && frame_ready))
        error("busy low while a frame is in flight");

      // Drive the next cycle
      if (wb_events.exists(cycle + 1)) begin
        wb_now = wb_events[cycle+1];
        wb_now_valid = 1;
        wb <= wb_events[cycle+1].wb;
        wb_events.delete(cycle + 1);
      end else begin
        wb_now_valid = 0;
        wb <= '0;
      end
      begin
        automatic kvr_cnu_rpt_t r = '0;
        if (chk_events.exists(cycle + 1)) begin
          r.chk_valid = 1'b1;
          r.chk_slot = chk_events[cycle+1].chk_slot;
          r.chk_ok = chk_events[cycle+1].chk_ok;
        end
        if (flip_events.exists(cycle + 1)) begin
          r.flip_valid = 1'b1;
          r.flip_slot  = flip_events[cycle+1].flip_slot;
          r.flip_last  = flip_events[cycle+1].flip_last;
          r.flip_any   = flip_events[cycle+1].flip_any;
        end
        rpt <= r;
      end
      wt_rdy <= $urandom_range(99, 0) >= wt_gap_pct;
      fin_ready <= $urandom_range(99, 0) >= fin_gap_pct;

      // Ingest side offers the next frame once its channel slot is free
      if (frame_valid && frame_ready) begin
        frame_valid <= 1'b0;
      end else if (!frame_valid && next_offer < n_frames && $urandom_range(
              99, 0
          ) >= frame_gap_pct && (next_offer < 2 || frames[next_offer-2].freed)) begin
        automatic int fr = next_offer;
        automatic kvr_frame_t f = '0;
        f.job.tag = 16'(frames[fr].tag);
        f.job.profile = 3'(frames[fr].code);
        f.job.cap = 6'(frames[fr].cap);
        f.job.et_en = frames[fr].et_en;
        f.prof.z = 9'(codes[frames[fr].code].z);
        f.prof.layers = 4'(codes[frames[fr].code].layers);
        f.prof.cols = 6'(codes[frames[fr].code].cols);
        f.prof.info_cols = 6'(codes[frames[fr].code].info_cols);
        f.prof.edge_base = 9'(codes[frames[fr].code].base);
        f.prof.edge_count = 10'(codes[frames[fr].code].count);
        f.prof.valid = 1'b1;
        f.slot = 2'(frames[fr].slot);
        f.len_err = frames[fr].len_err;
        frame <= f;
        frame_valid <= 1'b1;
      end

      // Stale history keeps the associative arrays small
      if (wt_history.exists(cycle - 200)) wt_history.delete(cycle - 200);
      if (chk_tags.exists(cycle - 2)) chk_tags.delete(cycle - 2);
      if (flip_tags.exists(cycle - 2)) flip_tags.delete(cycle - 2);
      if (chk_events.exists(cycle - 2)) chk_events.delete(cycle - 2);
      if (flip_events.exists(cycle - 2)) flip_events.delete(cycle - 2);
      cycle <= cycle + 1;
    end
  end

  // ===========================================================================
  // Scenarios
  // ===========================================================================

  function automatic void reset_models();
    foreach (app_writer[c]) begin
      app_writer[c] = -1000;
      last_reader[c] = -1000;
      last_w3[c] = NoCycle;
      rot_model[c] = 0;
      outstanding[c].delete();
      open_count[c] = 0;
      open_owner[c] = -1;
    end
    foreach (slot_busy[s]) slot_busy[s] = 0;
    write_queue.delete();
  endfunction

  task automatic run_frames(int timeout);
    int start = cycle;
    while ((n_frames == 0 || !frames[n_frames-1].freed) && cycle - start < timeout) @(posedge clk);
    if (n_frames > 0 && !frames[n_frames-1].freed) begin
      error($sformatf("time-out with %0d of %0d frames done", passed + failed, n_frames));
      failed += n_frames - passed - failed;
    end
  endtask

  function automatic void inject_error(int code, int kind);
    int first_last = codes[code].base;
    while (!table_model[first_last].last) first_last++;
    case (kind)
      0: table_model[codes[code].base].col = codes[code].cols + $urandom_range(3, 0);
      1: begin
        if (codes[code].z < ZMax) table_model[codes[code].base].shift = codes[code].z;
        else table_model[codes[code].base].col = codes[code].cols;
      end
      2:
      table_model[codes[code].base].worder = (table_model[codes[code].base].worder + 1) % MaxDegree;
      // More layers in the range than the descriptor's LAYERS
      4: codes[code].layers = MaxLayers;
      // Last entry of the first layer repeats its first column
      5: table_model[first_last].col = table_model[codes[code].base].col;
      default: table_model[first_last].last = 1'b0;
    endcase
  endfunction

  typedef struct {
    int layers;
    int cols;
    int z;
    int max_degree;
    bit ordered;
    bit shared;
    bit perf;
    int error_kind;
  } code_plan_t;

  typedef struct {
    int code;
    int cap;
    bit et_en;
    int converge_at;
    bit len_err;
  } frame_plan_t;

  code_plan_t  code_plan [$];
  frame_plan_t frame_plan[$];
  int          fin_cycles[$];

  function automatic void plan_code(int layers, int cols, int z, int max_degree, bit ordered,
                                    bit shared, bit perf, int error_kind);
    code_plan.push_back('{layers: layers, cols: cols, z: z, max_degree: max_degree,
                        ordered: ordered, shared: shared, perf: perf, error_kind: error_kind});
  endfunction

  function automatic void plan_frame(int code, int cap, bit et_en, int converge_at, bit len_err);
    frame_plan.push_back('{code: code, cap: cap, et_en: et_en, converge_at: converge_at,
                         len_err: len_err});
  endfunction

  // Every scenario runs through this one task. Verilator inlines a task at
  // each call site, and single call sites keep the build short.
  task automatic build_and_run(int timeout, int reset_at);
    int base = 0;
    n_codes = 0;
    foreach (code_plan[i]) begin
      int degrees[$];
      if (code_plan[i].perf) degrees = {18, 17, 18, 17, 18, 17, 18, 17};
      make_code(i, base, code_plan[i].layers, code_plan[i].cols, code_plan[i].z,
                code_plan[i].max_degree, code_plan[i].ordered, code_plan[i].shared, degrees);
      if (code_plan[i].error_kind >= 0) inject_error(i, code_plan[i].error_kind);
      annotate(i);
      base += codes[i].count;
      n_codes++;
    end
    if (base > MaxEdges) $fatal(1, "codes need %0d edges, the table holds %0d", base, MaxEdges);
    loaded_edges = base;
    for (int round = 0; round < (reset_at > 0 ? 2 : 1); round++) begin
      load_table(0, base);
      check_table(0, base);
      foreach (frame_plan[i]) begin
        add_frame(frame_plan[i].code, frame_plan[i].cap, frame_plan[i].et_en,
                  frame_plan[i].converge_at, frame_plan[i].len_err);
      end
      host_traffic = host_pct > 0;
      if (round == 0 && reset_at > 0) begin
        repeat (reset_at) @(posedge clk);
        host_traffic = 0;
        reset_pulse();
      end else begin
        run_frames(timeout);
      end
      host_traffic = 0;
    end
  endtask

  // Reset in mid-traffic. Frames cut by the reset are dropped from the
  // models together with every scheduled report and write-back.
  task automatic reset_pulse();
    begin
      int waited = 0;
      while (reader_busy || edge_req.valid) begin
        @(posedge clk);
        waited++;
        if (waited > HostWatchdog) $fatal(1, "watchdog: host port busy for %0d cycles", waited);
      end
    end
    $display("reset at cycle %0d: %0d frames done, decoding %0d, copying %0d, finishing %0d",
             cycle, passed + failed, decoding, copying, finishing);
    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    reset_models();
    layer_recs.delete();
    wb_events.delete();
    chk_events.delete();
    flip_events.delete();
    chk_tags.delete();
    flip_tags.delete();
    fin_cycles.delete();
    wb_now_valid = 0;
    reading_uid = -1;
    prev_read_cycle = NoCycle;
    last_write_cycle = NoCycle;
    copying = -1;
    decoding = -1;
    finishing = -1;
    last_accepted = -1;
    fin_rise_checked = -1;
    n_frames = 0;
    next_offer = 0;
    resets++;
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Random legal and faulty codes with random gaps and report latencies
  function automatic void scenario_random(bit with_errors);
    for (int i = 0; i < 6; i++) begin
      int cols = $urandom_range(MaxCols, 2);
      int layers = (i == 0) ? $urandom_range(
          3, 1
      ) : (i == 1) ? $urandom_range(
          MaxLayers, 8
      ) : $urandom_range(
          6, 1
      );
      int degree_cap = (i == 0) ? MaxDegree : (i == 1) ? 4 : 12;
      int max_degree = cols < degree_cap ? cols : degree_cap;
      plan_code(layers, cols, 8 * $urandom_range(ZMax / 8, 2), max_degree, $urandom_range(1, 0), 0,
                0, (with_errors && i >= 2) ? i - 2 : -1);
    end
    for (int f = 0; f < 14; f++) begin
      int cap = (f == 5) ? 32 : $urandom_range(6, 1);
      int conv = $urandom_range(3, 0) == 0 ? -1 : $urandom_range(cap, 0);
      plan_frame($urandom_range(5, 0), cap, $urandom_range(1, 0), conv, $urandom_range(3, 0) == 0);
    end
  endfunction

  // One- and two-layer codes with early termination converging early, each
  // followed by another job
  function automatic void scenario_et();
    plan_code(1, 6, 16, 6, 0, 0, 0, -1);
    plan_code(2, 8, ZMax >= 24 ? 24 : 16, 8, 1, 0, 0, -1);
    plan_code(3, 4, 16, 4, 1, 0, 0, -1);
    plan_code(5, 20, ZMax >= 64 ? 64 : ZMax, 12, 1, 0, 0, -1);
    for (int f = 0; f < 16; f++) plan_frame(f % 4, 8, 1, (f / 4) % 3, 0);
    plan_frame(0, 5, 0, 0, 0);
    plan_frame(1, 1, 1, 0, 0);
    plan_frame(2, 32, 1, -1, 0);
  endfunction

  // Consecutive layers sharing every column, Z = 16 with shifts 0 and Z-1
  function automatic void scenario_share();
    plan_code(4, 5, 16, 5, 0, 1, 0, -1);
    plan_code(3, 3, 16, 3, 0, 1, 0, -1);
    for (int f = 0; f < 6; f++) plan_frame(f % 2, 3, f % 3 == 0, -1, 0);
  endfunction

  // Short layers past MaxLayers and repeated columns in codes of one and two
  // layers, each followed by a legal code
  function automatic void scenario_storage();
    plan_code(15, 8, 16, 2, 1, 0, 0, 4);
    plan_code(13, 8, 16, 3, 1, 0, 0, 4);
    plan_code(1, 6, 16, 6, 0, 1, 0, 5);
    plan_code(2, 8, 16, 8, 0, 1, 0, 5);
    plan_code(4, 8, 16, 4, 1, 0, 0, -1);
    for (int f = 0; f < 12; f++) plan_frame(f % 5, 3 + f % 2, f % 3 == 2, -1, 0);
  endfunction

  // 8 x 40 profile with 140 circulants at Z = 128, ten iterations, back to back
  function automatic void scenario_perf(bit et_en);
    plan_code(8, 40, ZMax >= 128 ? 128 : ZMax, 18, 1, 0, 1, -1);
    for (int f = 0; f < 5; f++) plan_frame(0, 10, et_en, -1, 0);
  endfunction

  function automatic void report_perf();
    int worst = 0;
    int stalls = 0;
    int frame_reads = codes[0].count * 10;
    for (int i = 2; i < fin_cycles.size(); i++) begin
      if (fin_cycles[i] - fin_cycles[i-1] > worst) worst = fin_cycles[i] - fin_cycles[i-1];
    end
    for (int f = 2; f < n_frames; f++) begin
      int span = frames[f].last_read_cycle - frames[f].first_read_cycle + 1;
      if (span - frame_reads > stalls) stalls = span - frame_reads;
    end
    $display("perf: et_en %0d, %0d cycles per frame, %0d issue stalls (%0.2f per layer)",
             frames[0].et_en, worst, stalls, real'(stalls) / (10.0 * codes[0].n_layers));
    if (worst == 0 || worst > 1800) begin
      error("throughput target of 1,800 cycles per frame missed");
      failed++;
    end else begin
      passed++;
    end
  endfunction

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("chk_latency=%d", chk_latency)) chk_latency = 2;
    if (!$value$plusargs("flip_latency=%d", flip_latency)) flip_latency = 3;
    if (!$value$plusargs("wt_gap=%d", wt_gap_pct)) wt_gap_pct = 10;
    if (!$value$plusargs("fin_gap=%d", fin_gap_pct)) fin_gap_pct = 50;
    if (!$value$plusargs("frame_gap=%d", frame_gap_pct)) frame_gap_pct = 50;
    if (!$value$plusargs("host=%d", host_pct)) host_pct = 2;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    edge_req = '0;
    frame_valid = 1'b0;
    frame = '0;
    wb = '0;
    rpt = '0;
    wt_rdy = 1'b0;
    fin_ready = 1'b0;
    reset_models();
    fin_rise_checked = -1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    case (test_name)
      "random":  scenario_random(0);
      "reset":   scenario_random(0);
      "errors":  scenario_random(1);
      "et":      scenario_et();
      "share":   scenario_share();
      "storage": scenario_storage();
      "perf":    scenario_perf(0);
      "perf_et": scenario_perf(1);
      default: begin
        $display("unknown test %s", test_name);
        failed++;
      end
    endcase
    build_and_run(400000, test_name == "reset" ? $urandom_range(1200, 200) : 0);
    if (test_name == "perf" || test_name == "perf_et") report_perf();
    repeat (20) @(posedge clk);
    if (busy) error("busy after the last frame");
    if (errors_total != 0 && failed == 0) failed++;
    $display(
        "%s seed %0d: %0d frames, %0d early stops, %0d with discarded reads, %0d with profile errors",
        test_name, seed, n_frames, early_stops, discards, profile_errors);
    $display("%s seed %0d: %0d errors", test_name, seed, errors_total);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
