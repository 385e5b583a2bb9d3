// -----------------------------------------------------------------------------
// kvr_sched_fv_core.sv : scoreboard proof harness with environment models
// -----------------------------------------------------------------------------

`include "kvr_typedef.svh"
`include "kvr_sched_fv_cfg.svh"

module kvr_sched_fv_core #(
    localparam int unsigned InvCount = 20,
    localparam int unsigned CoverCount = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Free environment choices
    input logic       ent_valid_i,
    input logic [1:0] ent_col_i,
    input logic [3:0] ent_shift_i,
    input logic [1:0] ent_worder_i,
    input logic       ent_last_i,
    input logic       ent_iter_last_i,
    input logic       wt_rdy_i,
    input logic       chk_ok_i,
    input logic       flip_any_i,
    input logic       et_en_i,
    input logic [4:0] final_iter_i,

    output logic                  env_ok_o,
    output logic                  hazard_o,
    output logic                  orphan_o,
    output logic [  InvCount-1:0] inv_o,
    output logic [CoverCount-1:0] cover_o
);

  localparam kvr_pkg::kvr_cfg_t Cfg = `KVR_SCHED_FV_CFG;

  `KVR_TYPEDEF_ALL(Cfg)

  localparam int unsigned Cols = Cfg.MaxCols;
  localparam int unsigned Degree = Cfg.MaxDegree;
  localparam int unsigned UidWidth = 4;

  // Report latencies of the modelled check-node unit
  localparam int unsigned ChkDelay = 6 + 2;
  localparam int unsigned FlipDelay = 2;

  // ===========================================================================
  // Frame control
  // ===========================================================================

  logic started_q;
  logic ended_q;
  logic dec_start;
  logic dec_run;
  logic dec_end;
  logic verdict_valid;
  logic [4:0] verdict_iter;
  logic verdict_ok;
  logic [5:0] verdicts;
  logic chk_empty;

  assign dec_start = !started_q;
  assign dec_run = started_q && !ended_q;
  assign dec_end   = dec_run && verdict_valid
      && (verdict_iter == final_iter_i || (et_en_i && verdict_ok));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      ended_q   <= 1'b0;
    end else begin
      started_q <= 1'b1;
      if (dec_end) begin
        ended_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Edge stream as the prefetch queue presents it
  // ===========================================================================

  // The iteration count is one bit wider than the entry field, so that an
  // entry after the final iteration of a cap of MaxIter breaks the stream rule
  logic [1:0] pos_q;
  logic       layer_q;
  logic [5:0] iter_q;
  logic [3:0] used_q;
  logic       hold_q;
  logic [1:0] hold_col_q;
  logic [3:0] hold_shift_q;
  logic [1:0] hold_worder_q;
  logic       hold_last_q;
  logic       hold_iter_last_q;
  logic       pop;
  logic       ent_first;

  assign ent_first = pos_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q   <= '0;
      layer_q <= 1'b0;
      iter_q  <= '0;
      used_q  <= '0;
      hold_q  <= 1'b0;
    end else begin
      // The queue is flushed at the end of the decode
      hold_q <= ent_valid_i && !pop && !dec_end;
      if (pop) begin
        pos_q  <= ent_last_i ? '0 : pos_q + 2'd1;
        used_q <= ent_last_i ? '0 : (ent_first ? 4'd0 : used_q) | (4'd1 << ent_col_i);
        if (ent_iter_last_i) begin
          iter_q  <= iter_q + 6'd1;
          layer_q <= 1'b0;
        end else if (ent_last_i) begin
          layer_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    hold_col_q       <= ent_col_i;
    hold_shift_q     <= ent_shift_i;
    hold_worder_q    <= ent_worder_i;
    hold_last_q      <= ent_last_i;
    hold_iter_last_q <= ent_iter_last_i;
  end

  // Legal streams: a head entry stays until taken, no column repeats inside a
  // layer, a layer ends at the largest degree, nothing after the final
  // iteration or after the end of the decode, and fixed job options.
  // kvr_sched_fetch_fv.sby proves all but the column rule for the prefetch
  // queue.
  logic       stream_ok;
  logic [4:0] final_iter_q;
  logic       et_en_q;

  always_ff @(posedge clk_i) begin
    final_iter_q <= final_iter_i;
    et_en_q      <= et_en_i;
  end

  assign stream_ok = (!hold_q || (ent_valid_i && ent_col_i == hold_col_q
                                  && ent_shift_i == hold_shift_q && ent_worder_i == hold_worder_q
                                  && ent_last_i == hold_last_q && ent_iter_last_i == hold_iter_last_q))
      && (!ent_valid_i || ent_first || !used_q[ent_col_i])
      && (!ent_valid_i || pos_q != 2'(Degree - 1) || ent_last_i)
      && (!ent_iter_last_i || ent_last_i)
      && (!ent_valid_i || (iter_q <= 6'(final_iter_i) && dec_run))
      && (!started_q || (final_iter_i == final_iter_q && et_en_i == et_en_q));

  // ===========================================================================
  // Units under proof
  // ===========================================================================

  kvr_rd_edge_t       rd_edge;
  kvr_wr_step_t       wr_step;
  kvr_wb_t            wb;
  kvr_cnu_rpt_t       rpt;
  logic               issue;
  logic         [1:0] issue_slot;
  logic               perm_ok;
  logic               issue_err;
  logic               issue_idle;
  logic               layer_start;
  logic         [1:0] layer_start_slot;
  logic         [1:0] layer_start_way;
  logic               layer_start_iter_last;
  logic               wback_idle;

  assign pop = issue;

  kvr_sched_issue #(
      .Cfg      (Cfg),
      .rd_edge_t(kvr_rd_edge_t),
      .wb_t     (kvr_wb_t)
  ) u_issue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (dec_start),
      .run_i       (dec_run),
      .discard_i   (dec_end),
      .z_i         (5'd16),
      .et_en_i     (et_en_i),
      .verdicts_i  (verdicts),
      .ent_valid_i (ent_valid_i),
      .ent_col_i   (ent_col_i),
      .ent_shift_i (ent_shift_i),
      .ent_worder_i(ent_worder_i),
      .ent_pos_i   (pos_q),
      .ent_first_i (ent_first),
      .ent_last_i  (ent_last_i),
      .ent_layer_i (layer_q),
      .ent_iter_i  (iter_q[4:0]),
      .ent_pop_o   (),
      .wt_rdy_i    (wt_rdy_i),
      .wb_i        (wb),
      .fin_req_i   (1'b0),
      .fin_col_i   ('0),
      .fin_last_i  (1'b0),
      .clear_i     (1'b0),
      .clear_col_i ('0),
      .rd_edge_o   (rd_edge),
      .issue_o     (issue),
      .issue_slot_o(issue_slot),
      .perm_ok_o   (perm_ok),
      .prof_err_o  (issue_err),
      .idle_o      (issue_idle)
  );

  kvr_sched_wback #(
      .Cfg      (Cfg),
      .wr_step_t(kvr_wr_step_t)
  ) u_wback (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .flush_i                (dec_start || dec_end),
      .z_i                    (5'd16),
      .et_en_i                (et_en_i),
      .verdicts_i             (verdicts),
      .issue_i                (issue),
      .issue_slot_i           (issue_slot),
      .issue_pos_i            (pos_q),
      .issue_worder_i         (ent_worder_i),
      .issue_first_i          (ent_first),
      .issue_last_i           (ent_last_i),
      .issue_layer_i          (layer_q),
      .issue_iter_i           (iter_q[4:0]),
      .issue_iter_last_i      (ent_iter_last_i),
      .issue_perm_ok_i        (perm_ok),
      .wr_step_o              (wr_step),
      .layer_start_o          (layer_start),
      .layer_start_slot_o     (layer_start_slot),
      .layer_start_way_o      (layer_start_way),
      .layer_start_iter_last_o(layer_start_iter_last),
      .idle_o                 (wback_idle)
  );

  kvr_sched_verdict #(
      .Cfg      (Cfg),
      .cnu_rpt_t(kvr_cnu_rpt_t)
  ) u_verdict (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (dec_start),
      .run_i           (dec_run),
      .chk_push_i      (issue && ent_last_i),
      .chk_slot_i      (issue_slot),
      .chk_way_i       (iter_q[1:0]),
      .chk_iter_last_i (ent_iter_last_i),
      .flip_push_i     (layer_start),
      .flip_slot_i     (layer_start_slot),
      .flip_way_i      (layer_start_way),
      .flip_iter_last_i(layer_start_iter_last),
      .rpt_i           (rpt),
      .verdict_valid_o (verdict_valid),
      .verdict_iter_o  (verdict_iter),
      .verdict_ok_o    (verdict_ok),
      .verdicts_o      (verdicts),
      .chk_empty_o     (chk_empty)
  );

  // ===========================================================================
  // Check-node unit model
  // ===========================================================================

  // Column of every buffered read, written in R0 and read in W0
  logic [1:0] buffer_col_q[3][Degree];

  always_ff @(posedge clk_i) begin
    if (rd_edge.valid && !rd_edge.fin) begin
      buffer_col_q[rd_edge.slot][rd_edge.pos] <= rd_edge.col;
    end
  end

  // Write pipeline W0 to W3
  logic [2:0] w_valid_q;
  logic [1:0] w_slot_q  [3];
  logic       w_last_q  [3];
  logic [1:0] w_col_q   [3];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= '0;
    end else begin
      w_valid_q <= {w_valid_q[1:0], wr_step.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    w_slot_q[0] <= wr_step.slot;
    w_last_q[0] <= wr_step.last;
    w_col_q[0]  <= buffer_col_q[wr_step.slot][wr_step.pos];
    for (int stage = 1; stage < 3; stage++) begin
      w_slot_q[stage] <= w_slot_q[stage-1];
      w_last_q[stage] <= w_last_q[stage-1];
      w_col_q[stage]  <= w_col_q[stage-1];
    end
  end

  always_comb begin
    wb       = '0;
    wb.valid = w_valid_q[2];
    wb.slot  = w_slot_q[2];
    wb.last  = w_last_q[2];
    wb.col   = w_col_q[2];
  end

  // Layer check after finalize, flip report after W3
  logic [ ChkDelay-1:0] chk_valid_q;
  logic [          1:0] chk_slot_q   [ ChkDelay];
  logic [FlipDelay-1:0] flip_valid_q;
  logic [          1:0] flip_slot_q  [FlipDelay];
  logic                 flip_last_q  [FlipDelay];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_valid_q  <= '0;
      flip_valid_q <= '0;
    end else begin
      chk_valid_q  <= {chk_valid_q[ChkDelay-2:0], rd_edge.valid && !rd_edge.fin && rd_edge.last};
      flip_valid_q <= {flip_valid_q[FlipDelay-2:0], wb.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    chk_slot_q[0]  <= rd_edge.slot;
    flip_slot_q[0] <= wb.slot;
    flip_last_q[0] <= wb.last;
    for (int stage = 1; stage < ChkDelay; stage++) begin
      chk_slot_q[stage] <= chk_slot_q[stage-1];
    end
    for (int stage = 1; stage < FlipDelay; stage++) begin
      flip_slot_q[stage] <= flip_slot_q[stage-1];
      flip_last_q[stage] <= flip_last_q[stage-1];
    end
  end

  always_comb begin
    rpt            = '0;
    rpt.chk_valid  = chk_valid_q[ChkDelay-1];
    rpt.chk_slot   = chk_slot_q[ChkDelay-1];
    rpt.chk_ok     = chk_ok_i;
    rpt.flip_valid = flip_valid_q[FlipDelay-1];
    rpt.flip_slot  = flip_slot_q[FlipDelay-1];
    rpt.flip_last  = flip_last_q[FlipDelay-1];
    rpt.flip_any   = flip_any_i;
  end

  // ===========================================================================
  // Independent monitor of reads and write-backs
  // ===========================================================================

  // Every layer gets its own number at its first read. A column holds the
  // count of its reads not yet written back and the layer that made them.
  logic [UidWidth-1:0] next_uid_q;
  logic [UidWidth-1:0] slot_uid_q  [   3];
  logic [         2:0] open_q      [Cols];
  logic [UidWidth-1:0] owner_q     [Cols];
  logic [UidWidth-1:0] read_uid;
  logic                decode_read;

  assign decode_read = rd_edge.valid && !rd_edge.fin;
  assign read_uid    = rd_edge.first ? next_uid_q : slot_uid_q[rd_edge.slot];
  assign hazard_o    = decode_read && open_q[rd_edge.col] != '0 && owner_q[rd_edge.col] != read_uid;
  assign orphan_o    = wb.valid && open_q[wb.col] == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_uid_q <= '0;
      for (int col = 0; col < Cols; col++) begin
        open_q[col] <= '0;
      end
    end else begin
      if (decode_read && rd_edge.first) begin
        next_uid_q               <= next_uid_q + 1'b1;
        slot_uid_q[rd_edge.slot] <= next_uid_q;
      end
      for (int col = 0; col < Cols; col++) begin
        if (dec_end) begin
          open_q[col] <= '0;
        end else begin
          open_q[col] <= open_q[col] + 3'(decode_read && rd_edge.col == 2'(col))
              - 3'(wb.valid && wb.col == 2'(col));
        end
      end
      if (decode_read) begin
        owner_q[rd_edge.col] <= read_uid;
      end
    end
  end

  assign env_ok_o = stream_ok;

  // ===========================================================================
  // Proof invariants
  // ===========================================================================

  // Every column with a pending bit has exactly one write in flight, which
  // belongs to the owner slot. A slot holds its writes as read positions while
  // it reads, as write steps once ready, and then in the step register and
  // the write pipeline. The read register holds the newest read, whose column
  // reaches the buffer one cycle later.
  localparam int unsigned Slots = 3;
  localparam int unsigned OrderDepth = 4;
  localparam int unsigned StepAge = 5;

  logic             layer_open;
  logic [      1:0] cur_slot;
  logic [      1:0] head_slot;
  logic [      1:0] tail_slot;
  logic [Slots-1:0] in_order;
  logic [      1:0] list_pos [Slots][Degree];
  logic [      1:0] read_col [Slots][Degree];
  logic [      3:0] writes   [Slots][  Cols];
  logic [      1:0] out_pos;
  logic             dec_read;

  assign layer_open = pos_q != '0;
  assign cur_slot   = u_issue.cur_slot_q;
  assign head_slot  = u_wback.order_q[u_wback.head_q];
  assign tail_slot  = u_wback.order_q[u_wback.tail_q-2'd1];
  assign out_pos    = u_wback.out_perm_q ? u_wback.list_rdata : u_wback.out_step_q;
  assign dec_read   = rd_edge.valid && !rd_edge.fin;

  always_comb begin
    in_order = '0;
    for (int entry = 0; entry < OrderDepth; entry++) begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (3'(entry) < u_wback.order_count_q
            && u_wback.order_q[2'(u_wback.head_q + 2'(entry))] == 2'(slot)) begin
          in_order[slot] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      for (int pos = 0; pos < Degree; pos++) begin
        list_pos[slot][pos] = u_wback.perm_q[slot] ? u_wback.u_list.mem_q[slot*Degree+pos]
                                                   : 2'(pos);
        read_col[slot][pos] = (dec_read && rd_edge.slot == 2'(slot) && rd_edge.pos == 2'(pos))
            ? rd_edge.col : buffer_col_q[slot][pos];
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      for (int col = 0; col < Cols; col++) begin
        writes[slot][col] = '0;
        if (layer_open && cur_slot == 2'(slot)) begin
          for (int pos = 0; pos < Degree; pos++) begin
            if (2'(pos) < pos_q && read_col[slot][pos] == 2'(col)) begin
              writes[slot][col] = writes[slot][col] + 4'd1;
            end
          end
        end else if (u_wback.ready_q[slot]) begin
          for (int step = 0; step < Degree; step++) begin
            if (2'(step) <= u_wback.last_pos_q[slot]
                && !(u_wback.active_q && head_slot == 2'(slot) && 2'(step) < u_wback.step_q)
                && read_col[slot][list_pos[slot][step]] == 2'(col)) begin
              writes[slot][col] = writes[slot][col] + 4'd1;
            end
          end
        end
        if (u_wback.out_valid_q && u_wback.out_slot_q == 2'(slot)
            && buffer_col_q[slot][out_pos] == 2'(col)) begin
          writes[slot][col] = writes[slot][col] + 4'd1;
        end
        for (int stage = 0; stage < 3; stage++) begin
          if (w_valid_q[stage] && w_slot_q[stage] == 2'(slot) && w_col_q[stage] == 2'(col)) begin
            writes[slot][col] = writes[slot][col] + 4'd1;
          end
        end
      end
    end
  end

  // Write path from the oldest stage, flip report to step register. The
  // iteration of a step is carried along with it, because a slot can take a
  // new layer while the flip reports of the old one are still due.
  localparam int unsigned PathStages = FlipDelay + 3 + 1;

  logic [4:0] w_iter_q        [        3];
  logic       w_iter_last_q   [        3];
  logic [4:0] flip_iter_q     [FlipDelay];
  logic       flip_iter_last_q[FlipDelay];
  logic [5:0] flipped_q;

  always_ff @(posedge clk_i) begin
    w_iter_q[0]      <= u_wback.iter_q[wr_step.slot];
    w_iter_last_q[0] <= u_wback.iter_last_q[wr_step.slot];
    for (int stage = 1; stage < 3; stage++) begin
      w_iter_q[stage]      <= w_iter_q[stage-1];
      w_iter_last_q[stage] <= w_iter_last_q[stage-1];
    end
    flip_iter_q[0]      <= w_iter_q[2];
    flip_iter_last_q[0] <= w_iter_last_q[2];
    for (int stage = 1; stage < FlipDelay; stage++) begin
      flip_iter_q[stage]      <= flip_iter_q[stage-1];
      flip_iter_last_q[stage] <= flip_iter_last_q[stage-1];
    end
  end

  // Count of iterations whose last flip report has arrived
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flipped_q <= '0;
    end else if (rpt.flip_valid && rpt.flip_last && flip_iter_last_q[FlipDelay-1]) begin
      flipped_q <= 6'(flip_iter_q[FlipDelay-1]) + 6'd1;
    end
  end

  logic       path_valid    [PathStages];
  logic [1:0] path_slot     [PathStages];
  logic       path_last     [PathStages];
  logic [5:0] path_iter     [PathStages];
  logic       path_iter_last[PathStages];
  logic       path_empty;

  always_comb begin
    for (int stage = 0; stage < FlipDelay; stage++) begin
      path_valid[stage]     = flip_valid_q[FlipDelay-1-stage];
      path_slot[stage]      = flip_slot_q[FlipDelay-1-stage];
      path_last[stage]      = flip_last_q[FlipDelay-1-stage];
      path_iter[stage]      = 6'(flip_iter_q[FlipDelay-1-stage]);
      path_iter_last[stage] = flip_iter_last_q[FlipDelay-1-stage];
    end
    for (int stage = 0; stage < 3; stage++) begin
      path_valid[FlipDelay+stage]     = w_valid_q[2-stage];
      path_slot[FlipDelay+stage]      = w_slot_q[2-stage];
      path_last[FlipDelay+stage]      = w_last_q[2-stage];
      path_iter[FlipDelay+stage]      = 6'(w_iter_q[2-stage]);
      path_iter_last[FlipDelay+stage] = w_iter_last_q[2-stage];
    end
    path_valid[PathStages-1]     = u_wback.out_valid_q;
    path_slot[PathStages-1]      = u_wback.out_slot_q;
    path_last[PathStages-1]      = u_wback.out_last_q;
    path_iter[PathStages-1]      = 6'(u_wback.iter_q[u_wback.out_slot_q]);
    path_iter_last[PathStages-1] = u_wback.iter_last_q[u_wback.out_slot_q];

    path_empty = 1'b1;
    for (int stage = 0; stage < PathStages; stage++) begin
      path_empty &= !path_valid[stage];
    end
  end

  // Layers in the layer order, oldest first. The open layer has the
  // iteration of the stream and is not yet known to end one.
  logic       order_valid    [OrderDepth];
  logic [1:0] order_slot     [OrderDepth];
  logic [5:0] order_iter     [OrderDepth];
  logic       order_iter_last[OrderDepth];

  always_comb begin
    for (int entry = 0; entry < OrderDepth; entry++) begin
      order_valid[entry]     = 3'(entry) < u_wback.order_count_q;
      order_slot[entry]      = u_wback.order_q[2'(u_wback.head_q + 2'(entry))];
      order_iter[entry]      = u_wback.ready_q[order_slot[entry]]
          ? 6'(u_wback.iter_q[order_slot[entry]]) : iter_q;
      order_iter_last[entry] = u_wback.ready_q[order_slot[entry]]
          && u_wback.iter_last_q[order_slot[entry]];
    end
  end

  always_comb begin
    inv_o = '1;

    // Idle before the decode starts
    if (!started_q) begin
      inv_o[0] = !rd_edge.valid && w_valid_q == '0 && !u_wback.out_valid_q && !u_wback.active_q
          && u_wback.order_count_q == '0 && u_issue.pending_q == '0 && (&u_issue.free_q)
          && u_wback.ready_q == '0 && pos_q == '0 && used_q == '0 && chk_valid_q == '0
          && flip_valid_q == '0 && u_verdict.flip_count_q == '0 && flipped_q == '0
          && iter_q == '0;
      for (int col = 0; col < Cols; col++) begin
        inv_o[0] &= open_q[col] == '0;
      end
    end

    // Write accounting and monitor counts
    if (dec_run) begin
      for (int col = 0; col < Cols; col++) begin
        for (int slot = 0; slot < Slots; slot++) begin
          inv_o[1] &= writes[slot][col]
              == 4'(u_issue.pending_q[col] && u_issue.owner[col] == 2'(slot));
        end
        inv_o[2] &= open_q[col] + 3'(dec_read && rd_edge.col == 2'(col))
            == 3'(u_issue.pending_q[col]);
      end
    end

    // Owner slot of a pending column is held
    if (dec_run) begin
      for (int col = 0; col < Cols; col++) begin
        inv_o[3] &= !u_issue.pending_q[col]
            || (u_issue.owner[col] < 2'(Slots) && !u_issue.free_q[u_issue.owner[col]]);
      end
    end

    // Open layer is the newest in the layer order and holds the used columns
    if (dec_run && layer_open) begin
      inv_o[4] = cur_slot < 2'(Slots) && !u_issue.free_q[cur_slot] && !u_wback.ready_q[cur_slot]
          && u_wback.order_count_q != '0 && tail_slot == cur_slot;
      for (int col = 0; col < Cols; col++) begin
        inv_o[4] &= used_q[col] == (u_issue.pending_q[col] && u_issue.owner[col] == cur_slot);
      end
    end

    // Slot states
    if (dec_run) begin
      for (int slot = 0; slot < Slots; slot++) begin
        inv_o[5] &= !u_wback.ready_q[slot] || (!u_issue.free_q[slot] && in_order[slot]);
        inv_o[5] &= !in_order[slot] || !u_issue.free_q[slot];
        inv_o[5] &= !in_order[slot] || u_wback.ready_q[slot]
            || (layer_open && cur_slot == 2'(slot));
      end
    end

    // Layer order entries are distinct slots
    inv_o[6] = u_wback.order_count_q <= 3'(Slots)
        && u_wback.tail_q == 2'(u_wback.head_q + 2'(u_wback.order_count_q));
    for (int entry = 0; entry < OrderDepth; entry++) begin
      if (3'(entry) < u_wback.order_count_q) begin
        inv_o[6] &= u_wback.order_q[2'(u_wback.head_q + 2'(entry))] < 2'(Slots);
        for (int other = 0; other < entry; other++) begin
          inv_o[6] &= u_wback.order_q[2'(u_wback.head_q + 2'(entry))]
              != u_wback.order_q[2'(u_wback.head_q + 2'(other))];
        end
      end
      if (3'(entry + 1) < u_wback.order_count_q) begin
        inv_o[6] &= u_wback.ready_q[u_wback.order_q[2'(u_wback.head_q + 2'(entry))]];
      end
    end

    // Write steps of the head layer
    if (u_wback.active_q) begin
      inv_o[7] = u_wback.order_count_q != '0 && u_wback.ready_q[head_slot]
          && u_wback.step_q != '0 && u_wback.step_q <= u_wback.last_pos_q[head_slot]
          && 32'(u_wback.age_q[head_slot]) >= StepAge;
    end

    // Read register holds the newest read of the current slot
    if (rd_edge.valid) begin
      inv_o[8] = !rd_edge.fin && dec_run && rd_edge.slot == cur_slot && !u_issue.free_q[cur_slot]
          && u_issue.pending_q[rd_edge.col] && u_issue.owner[rd_edge.col] == rd_edge.slot
          && rd_edge.first == (rd_edge.pos == '0)
          && (rd_edge.last ? (u_wback.ready_q[cur_slot] && u_wback.age_q[cur_slot] == '0
                              && rd_edge.pos == u_wback.last_pos_q[cur_slot] && !layer_open)
                           : (layer_open && pos_q == rd_edge.pos + 2'd1));
    end

    // Step register
    if (dec_run && u_wback.out_valid_q) begin
      inv_o[9] = u_wback.out_slot_q < 2'(Slots) && !u_issue.free_q[u_wback.out_slot_q]
          && u_wback.out_perm_q == u_wback.perm_q[u_wback.out_slot_q]
          && u_wback.out_step_q <= u_wback.last_pos_q[u_wback.out_slot_q]
          && u_wback.out_last_q == (u_wback.out_step_q == u_wback.last_pos_q[u_wback.out_slot_q])
          && (!u_wback.out_perm_q
              || u_wback.list_rdata == u_wback.u_list.mem_q[u_wback.out_slot_q*Degree
                                                          + u_wback.out_step_q])
          && !(layer_open && cur_slot == u_wback.out_slot_q)
          && !(rd_edge.valid && rd_edge.slot == u_wback.out_slot_q)
          && (u_wback.out_last_q ? !in_order[u_wback.out_slot_q]
                                 : (u_wback.active_q && head_slot == u_wback.out_slot_q
                                    && u_wback.step_q == u_wback.out_step_q + 2'd1));
    end

    // Write pipeline
    if (dec_run) begin
      for (int stage = 0; stage < 3; stage++) begin
        if (w_valid_q[stage]) begin
          inv_o[10] &= w_slot_q[stage] < 2'(Slots) && !u_issue.free_q[w_slot_q[stage]]
              && !(layer_open && cur_slot == w_slot_q[stage])
              && !(rd_edge.valid && rd_edge.slot == w_slot_q[stage]);
          if (w_last_q[stage]) begin
            inv_o[10] &= !in_order[w_slot_q[stage]]
                && !(u_wback.out_valid_q && u_wback.out_slot_q == w_slot_q[stage]);
            for (int younger = 0; younger < stage; younger++) begin
              inv_o[10] &= !(w_valid_q[younger] && w_slot_q[younger] == w_slot_q[stage]);
            end
          end
        end
      end
    end

    // Write orders of ready layers are permutations, and the order check
    // state matches the open layer
    if (dec_run) begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (u_wback.ready_q[slot] && u_wback.perm_q[slot]) begin
          for (int step = 0; step < Degree; step++) begin
            if (2'(step) <= u_wback.last_pos_q[slot]) begin
              inv_o[11] &= u_wback.u_list.mem_q[slot*Degree+step] <= u_wback.last_pos_q[slot];
              for (int other = 0; other < step; other++) begin
                inv_o[11] &= u_wback.u_list.mem_q[slot*Degree+step]
                    != u_wback.u_list.mem_q[slot*Degree+other];
              end
            end
          end
        end
      end
      if (layer_open) begin
        logic [Degree-1:0] seen;
        logic              dup;
        logic [       1:0] max;
        seen = '0;
        dup  = 1'b0;
        max  = '0;
        for (int pos = 0; pos < Degree; pos++) begin
          if (2'(pos) < pos_q) begin
            dup |= seen[u_wback.u_list.mem_q[cur_slot*Degree+pos]];
            seen[u_wback.u_list.mem_q[cur_slot*Degree+pos]] = 1'b1;
            if (u_wback.u_list.mem_q[cur_slot*Degree+pos] > max) begin
              max = u_wback.u_list.mem_q[cur_slot*Degree+pos];
            end
          end
        end
        inv_o[11] &= u_issue.seen_q == seen && u_issue.dup_q == dup && u_issue.max_q == max;
      end
    end

    // No read after the end of the decode
    inv_o[12] = !ended_q || !rd_edge.valid;

    // Quiet write path after the end of the decode, and nothing in flight
    // when the verdict that ends it arrives
    if (ended_q) begin
      inv_o[13] = !u_wback.out_valid_q && w_valid_q == '0 && !u_wback.active_q
          && u_wback.order_count_q == '0;
    end
    if (dec_end) begin
      inv_o[14] = path_empty && !u_wback.active_q;
    end

    // Steps of a layer follow each other, and the carried iteration is the
    // one of the slot while the slot is held
    if (dec_run) begin
      inv_o[15] = u_wback.active_q == (u_wback.out_valid_q && !u_wback.out_last_q);
      for (int stage = 0; stage + 1 < PathStages; stage++) begin
        if (path_valid[stage] && !path_last[stage]) begin
          inv_o[15] &= path_valid[stage+1] && path_slot[stage+1] == path_slot[stage]
              && path_iter[stage+1] == path_iter[stage]
              && path_iter_last[stage+1] == path_iter_last[stage];
        end
      end
      for (int stage = FlipDelay; stage < PathStages; stage++) begin
        if (path_valid[stage]) begin
          inv_o[15] &= path_iter[stage] == 6'(u_wback.iter_q[path_slot[stage]])
              && path_iter_last[stage] == u_wback.iter_last_q[path_slot[stage]];
        end
      end
    end

    // Flip queue holds the layers of the write path in order
    if (dec_run) begin
      logic [3:0] layer;
      logic [2:0] index;
      layer = '0;
      for (int stage = 0; stage < PathStages; stage++) begin
        if (path_valid[stage]) begin
          index = 3'(u_verdict.flip_rd_q + 3'(layer));
          inv_o[16] &= layer < u_verdict.flip_count_q
              && u_verdict.flip_queue_q[index].slot == path_slot[stage]
              && u_verdict.flip_queue_q[index].way == path_iter[stage][1:0]
              && u_verdict.flip_queue_q[index].iter_last == path_iter_last[stage];
          if (path_last[stage]) begin
            layer = layer + 4'd1;
          end
        end
      end
      inv_o[16] &= u_verdict.flip_count_q == layer + 4'(u_wback.active_q);
    end
    inv_o[16] &= u_verdict.flip_wr_q == 3'(u_verdict.flip_rd_q + 3'(u_verdict.flip_count_q));

    // Iterations never fall along the write path, the layer order and the
    // stream, and rise only after the last layer of an iteration. None is
    // older than the flip count or beyond the final iteration.
    if (dec_run) begin
      inv_o[17] = flipped_q <= iter_q && iter_q <= 6'(final_iter_i) + 6'd1
          && (!layer_open || iter_q <= 6'(final_iter_i));
      for (int stage = 0; stage < PathStages; stage++) begin
        if (path_valid[stage]) begin
          inv_o[17] &= flipped_q <= path_iter[stage] && path_iter[stage] <= 6'(final_iter_i)
              && iter_q >= path_iter[stage] + 6'(path_last[stage] && path_iter_last[stage]);
          for (int newer = stage + 1; newer < PathStages; newer++) begin
            if (path_valid[newer]) begin
              inv_o[17] &= path_iter[newer]
                  >= path_iter[stage] + 6'(path_last[stage] && path_iter_last[stage]);
            end
          end
          for (int entry = 0; entry < OrderDepth; entry++) begin
            if (order_valid[entry]) begin
              inv_o[17] &= order_iter[entry]
                  >= path_iter[stage] + 6'(path_last[stage] && path_iter_last[stage]);
            end
          end
        end
      end
      for (int entry = 0; entry < OrderDepth; entry++) begin
        if (order_valid[entry]) begin
          inv_o[17] &= flipped_q <= order_iter[entry] && order_iter[entry] <= 6'(final_iter_i)
              && iter_q >= order_iter[entry] + 6'(order_iter_last[entry]);
          for (int newer = entry + 1; newer < OrderDepth; newer++) begin
            if (order_valid[newer]) begin
              inv_o[17] &= order_iter[newer] >= order_iter[entry] + 6'(order_iter_last[entry]);
            end
          end
        end
      end
    end

    // A verdict is given only for an iteration that has flipped, and the
    // done bit of every way belongs to the next iteration of that way
    if (dec_run) begin
      inv_o[18] = u_verdict.verdicts_q <= flipped_q
          && (!verdict_valid || (u_verdict.verdicts_q != '0
                                 && verdict_iter == 5'(u_verdict.verdicts_q - 6'd1)));
      for (int way = 0; way < 4; way++) begin
        if (u_verdict.flip_done_q[way]) begin
          inv_o[18] &= 7'(flipped_q)
              > 7'(u_verdict.verdicts_q) + 7'(2'(2'(way) - u_verdict.verdicts_q[1:0]));
        end
      end
    end

    // With early termination no layer writes before the verdict of the
    // iteration ahead of it
    if (dec_run && et_en_i) begin
      for (int stage = 0; stage < PathStages; stage++) begin
        if (path_valid[stage]) begin
          inv_o[19] &= path_iter[stage] + 6'(verdict_valid) <= u_verdict.verdicts_q;
        end
      end
    end
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================

  logic [2:0] slot_used_q;
  logic       wb_prev_valid_q;
  logic [1:0] wb_prev_col_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_used_q     <= '0;
      wb_prev_valid_q <= 1'b0;
    end else begin
      if (decode_read && rd_edge.first) begin
        slot_used_q[rd_edge.slot] <= 1'b1;
      end
      wb_prev_valid_q <= wb.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    wb_prev_col_q <= wb.col;
  end

  // Slot reuse, discard with open reads, read right behind its write-back
  assign cover_o[0] = decode_read && rd_edge.first && slot_used_q[rd_edge.slot];
  assign cover_o[1] = dec_end && (open_q[0] != '0 || open_q[1] != '0 || open_q[2] != '0
                                  || open_q[3] != '0);
  assign cover_o[2] = decode_read && !rd_edge.first && wb_prev_valid_q
      && wb_prev_col_q == rd_edge.col;

  // Every slot in flight, a read released by the write-back of its column in
  // the same cycle, two layers in the write pipeline, a permuted write step,
  // a first read waiting when the decode ends
  assign cover_o[3] = u_wback.order_count_q == 3'(Slots) && u_wback.active_q;
  assign cover_o[4] = issue && u_issue.col_pending && u_issue.col_written;
  assign cover_o[5] = w_valid_q[0] && w_valid_q[2] && w_slot_q[0] != w_slot_q[2];
  assign cover_o[6] = wr_step.valid && u_wback.out_perm_q && wr_step.pos != u_wback.out_step_q;
  assign cover_o[7] = dec_end && ent_valid_i && ent_first && !issue;

endmodule
