// -----------------------------------------------------------------------------
// kvr_sched.sv : layer sequencer with frame, copy and final pass
// -----------------------------------------------------------------------------

module kvr_sched #(
    parameter kvr_pkg::kvr_cfg_t Cfg = kvr_pkg::KvrDefaultCfg,
    parameter type edge_t = logic,
    parameter type rd_edge_t = logic,
    parameter type wr_step_t = logic,
    parameter type wb_t = logic,
    parameter type cnu_rpt_t = logic,
    parameter type wt_start_t = logic,
    parameter type edge_host_req_t = logic,
    parameter type edge_host_rsp_t = logic,
    parameter type frame_t = logic,
    parameter type slot_rd_t = logic,
    parameter type copy_wr_t = logic,
    parameter type fin_job_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input  edge_host_req_t edge_req_i,
    output edge_host_rsp_t edge_rsp_o,

    input  logic   frame_valid_i,
    input  frame_t frame_i,
    output logic   frame_ready_o,

    output logic                              slot_free_o,
    output logic     [kvr_pkg::SlotWidth-1:0] slot_free_id_o,
    output slot_rd_t                          copy_rd_o,
    output copy_wr_t                          copy_wr_o,

    output rd_edge_t rd_edge_o,
    output wr_step_t wr_step_o,
    input  wb_t      wb_i,
    input  cnu_rpt_t rpt_i,

    output wt_start_t wt_start_o,
    input  logic      wt_rdy_i,

    output logic     fin_valid_o,
    output fin_job_t fin_job_o,
    input  logic     fin_ready_i,

    output logic busy_o
);

  localparam int unsigned ColWidth = kvr_pkg::col_w(Cfg);
  localparam int unsigned ShiftWidth = kvr_pkg::shift_w(Cfg);
  localparam int unsigned PosWidth = kvr_pkg::pos_w(Cfg);
  localparam int unsigned LayerWidth = kvr_pkg::layer_w(Cfg);
  localparam int unsigned IterWidth = kvr_pkg::iter_w(Cfg);
  localparam int unsigned ZWidth = kvr_pkg::z_w(Cfg);
  localparam int unsigned EdgeWidth = kvr_pkg::edge_w(Cfg);
  localparam int unsigned SlotWidth = kvr_pkg::SlotWidth;
  localparam int unsigned CapWidth = kvr_pkg::CapWidth;

  // Decode waits this many cycles after wt_start so the weight streams have
  // seen the new range before wt_rdy is trusted
  localparam int unsigned StartWait = 3;

  // slot_free_o follows the last final-pass read by this many cycles, when
  // that column has reached kvr_egress and its channel signs have been read.
  // Ingest may refill the slot from then on.
  localparam int unsigned FreeDelay = 5;

  typedef enum logic [1:0] {
    CopyIdle,
    CopyRun,
    CopyDone
  } copy_state_e;

  typedef enum logic [1:0] {
    DecIdle,
    DecRun,
    DecFinWait,
    DecFinal
  } dec_state_e;

  // ===========================================================================
  // Internal connections
  // ===========================================================================

  copy_state_e                  copy_state_q;
  copy_state_e                  copy_state_d;
  dec_state_e                   dec_state_q;
  dec_state_e                   dec_state_d;
  frame_t                       copy_frame_q;
  frame_t                       dec_frame_q;
  logic                         accept;
  logic                         dec_start;
  logic                         dec_end;
  logic                         dec_run;
  logic                         fin_busy;

  logic                         ent_valid;
  logic        [  ColWidth-1:0] ent_col;
  logic        [ShiftWidth-1:0] ent_shift;
  logic        [  PosWidth-1:0] ent_worder;
  logic        [  PosWidth-1:0] ent_pos;
  logic                         ent_first;
  logic                         ent_last;
  logic        [LayerWidth-1:0] ent_layer;
  logic        [ IterWidth-1:0] ent_iter;
  logic                         ent_iter_last;
  logic                         ent_pop;
  logic                         fetch_err;

  logic                         issue;
  logic        [ SlotWidth-1:0] issue_slot;
  logic                         perm_ok;
  logic                         issue_err;
  logic                         issue_idle;

  logic                         layer_start;
  logic        [ SlotWidth-1:0] layer_start_slot;
  logic        [           1:0] layer_start_way;
  logic                         layer_start_iter_last;
  logic                         wback_idle;

  logic                         verdict_valid;
  logic        [ IterWidth-1:0] verdict_iter;
  logic                         verdict_ok;
  logic        [   IterWidth:0] verdicts;
  logic                         chk_empty;

  logic                         fin_req;
  logic        [  ColWidth-1:0] fin_col_q;
  logic                         fin_last;
  logic                         copy_go;
  logic        [  ColWidth-1:0] copy_col_q;
  logic                         copy_last;
  logic                         copy_allowed;
  logic        [    ZWidth-1:0] dec_z;

  assign dec_run  = dec_state_q == DecRun;
  assign fin_busy = (dec_state_q == DecFinWait) || (dec_state_q == DecFinal);
  assign dec_z    = ZWidth'(dec_frame_q.prof.z);

  // ===========================================================================
  // Edge table and prefetch
  // ===========================================================================

  kvr_sched_fetch #(
      .Cfg            (Cfg),
      .edge_t         (edge_t),
      .edge_host_req_t(edge_host_req_t),
      .edge_host_rsp_t(edge_host_rsp_t)
  ) u_fetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .host_req_i     (edge_req_i),
      .host_rsp_o     (edge_rsp_o),
      .start_i        (accept),
      .start_base_i   (frame_i.prof.edge_base),
      .start_count_i  (frame_i.prof.edge_count),
      .base_i         (copy_frame_q.prof.edge_base),
      .cap_i          (copy_frame_q.job.cap),
      .cols_i         (copy_frame_q.prof.cols),
      .z_i            (copy_frame_q.prof.z),
      .layers_i       (copy_frame_q.prof.layers),
      .flush_i        (dec_end),
      .ent_valid_o    (ent_valid),
      .ent_col_o      (ent_col),
      .ent_shift_o    (ent_shift),
      .ent_worder_o   (ent_worder),
      .ent_pos_o      (ent_pos),
      .ent_first_o    (ent_first),
      .ent_last_o     (ent_last),
      .ent_layer_o    (ent_layer),
      .ent_iter_o     (ent_iter),
      .ent_iter_last_o(ent_iter_last),
      .ent_pop_i      (ent_pop),
      .prof_err_o     (fetch_err)
  );

  // ===========================================================================
  // Read issue and scoreboard
  // ===========================================================================

  kvr_sched_issue #(
      .Cfg      (Cfg),
      .rd_edge_t(rd_edge_t),
      .wb_t     (wb_t)
  ) u_issue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (dec_start),
      .run_i       (dec_run),
      .discard_i   (dec_end),
      .z_i         (dec_z),
      .et_en_i     (dec_frame_q.job.et_en),
      .verdicts_i  (verdicts),
      .ent_valid_i (ent_valid),
      .ent_col_i   (ent_col),
      .ent_shift_i (ent_shift),
      .ent_worder_i(ent_worder),
      .ent_pos_i   (ent_pos),
      .ent_first_i (ent_first),
      .ent_last_i  (ent_last),
      .ent_layer_i (ent_layer),
      .ent_iter_i  (ent_iter),
      .ent_pop_o   (ent_pop),
      .wt_rdy_i    (wt_rdy_i),
      .wb_i        (wb_i),
      .fin_req_i   (fin_req),
      .fin_col_i   (fin_col_q),
      .fin_last_i  (fin_last),
      .clear_i     (copy_go),
      .clear_col_i (copy_col_q),
      .rd_edge_o   (rd_edge_o),
      .issue_o     (issue),
      .issue_slot_o(issue_slot),
      .perm_ok_o   (perm_ok),
      .prof_err_o  (issue_err),
      .idle_o      (issue_idle)
  );

  // ===========================================================================
  // Write-back sequencer
  // ===========================================================================

  kvr_sched_wback #(
      .Cfg      (Cfg),
      .wr_step_t(wr_step_t)
  ) u_wback (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .flush_i                (dec_start || dec_end),
      .z_i                    (dec_z),
      .et_en_i                (dec_frame_q.job.et_en),
      .verdicts_i             (verdicts),
      .issue_i                (issue),
      .issue_slot_i           (issue_slot),
      .issue_pos_i            (ent_pos),
      .issue_worder_i         (ent_worder),
      .issue_first_i          (ent_first),
      .issue_last_i           (ent_last),
      .issue_layer_i          (ent_layer),
      .issue_iter_i           (ent_iter),
      .issue_iter_last_i      (ent_iter_last),
      .issue_perm_ok_i        (perm_ok),
      .wr_step_o              (wr_step_o),
      .layer_start_o          (layer_start),
      .layer_start_slot_o     (layer_start_slot),
      .layer_start_way_o      (layer_start_way),
      .layer_start_iter_last_o(layer_start_iter_last),
      .idle_o                 (wback_idle)
  );

  // ===========================================================================
  // Convergence verdict
  // ===========================================================================

  kvr_sched_verdict #(
      .Cfg      (Cfg),
      .cnu_rpt_t(cnu_rpt_t)
  ) u_verdict (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (dec_start),
      .run_i           (dec_run),
      .chk_push_i      (issue && ent_last),
      .chk_slot_i      (issue_slot),
      .chk_way_i       (ent_iter[1:0]),
      .chk_iter_last_i (ent_iter_last),
      .flip_push_i     (layer_start),
      .flip_slot_i     (layer_start_slot),
      .flip_way_i      (layer_start_way),
      .flip_iter_last_i(layer_start_iter_last),
      .rpt_i           (rpt_i),
      .verdict_valid_o (verdict_valid),
      .verdict_iter_o  (verdict_iter),
      .verdict_ok_o    (verdict_ok),
      .verdicts_o      (verdicts),
      .chk_empty_o     (chk_empty)
  );

  // ===========================================================================
  // Frame control
  // ===========================================================================

  logic [CapWidth-1:0] final_iter;
  logic                start_wait_done;
  logic [         1:0] start_wait_q;

  assign final_iter = dec_frame_q.job.cap - CapWidth'(1);
  assign accept = frame_valid_i && frame_ready_o;

  // Layer checks of layers discarded on convergence still arrive, so the next
  // decode waits until they have drained
  assign dec_start  = (dec_state_q == DecIdle) && (copy_state_q == CopyDone) && chk_empty
      && start_wait_done;

  // The decode ends at the verdict of the final iteration, or at the first
  // converged verdict with early termination
  assign dec_end = dec_run && verdict_valid
      && ((CapWidth'(verdict_iter) == final_iter) || (dec_frame_q.job.et_en && verdict_ok));

  assign fin_req = dec_state_q == DecFinal;
  assign fin_last = 32'(fin_col_q) == 32'(dec_frame_q.prof.cols) - 1;

  always_comb begin
    dec_state_d = dec_state_q;
    unique case (dec_state_q)
      DecIdle:    if (dec_start) dec_state_d = DecRun;
      DecRun:     if (dec_end) dec_state_d = DecFinWait;
      DecFinWait: if (fin_ready_i) dec_state_d = DecFinal;
      DecFinal:   if (fin_last) dec_state_d = DecIdle;
      default:    dec_state_d = DecIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_state_q <= DecIdle;
      fin_col_q   <= '0;
    end else begin
      dec_state_q <= dec_state_d;
      if (dec_end) begin
        fin_col_q <= '0;
      end else if (fin_req) begin
        fin_col_q <= fin_col_q + ColWidth'(1);
      end
    end
  end

  logic dec_frame_clk;

  kvr_icg u_dec_frame_gate (
      .clk_i    (clk_i),
      .en_i     (dec_start),
      .test_en_i(1'b0),
      .clk_o    (dec_frame_clk)
  );

  always_ff @(posedge dec_frame_clk) begin
    dec_frame_q <= copy_frame_q;
  end

  // ===========================================================================
  // Frame handoff to kvr_egress
  // ===========================================================================

  logic                fin_valid_q;
  logic                result_clk;
  logic [CapWidth-1:0] result_iters_q;
  logic                result_converged_q;
  logic                result_prof_err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_valid_q <= 1'b0;
    end else if (dec_end) begin
      fin_valid_q <= 1'b1;
    end else if (fin_ready_i) begin
      fin_valid_q <= 1'b0;
    end
  end

  // The job, profile and slot come from dec_frame_q, which holds until the
  // next decode start and so past the handoff. Only the result is captured.
  kvr_icg u_result_gate (
      .clk_i    (clk_i),
      .en_i     (dec_end),
      .test_en_i(1'b0),
      .clk_o    (result_clk)
  );

  always_ff @(posedge result_clk) begin
    result_iters_q     <= CapWidth'(verdict_iter) + CapWidth'(1);
    result_converged_q <= verdict_ok;
    result_prof_err_q  <= fetch_err || issue_err;
  end

  always_comb begin
    fin_job_o                  = '0;
    fin_job_o.job              = dec_frame_q.job;
    fin_job_o.prof             = dec_frame_q.prof;
    fin_job_o.slot             = dec_frame_q.slot;
    fin_job_o.result.iters     = result_iters_q;
    fin_job_o.result.converged = result_converged_q;
    fin_job_o.result.len_err   = dec_frame_q.len_err;
    fin_job_o.result.prof_err  = result_prof_err_q;
  end

  assign fin_valid_o = fin_valid_q;

  // ===========================================================================
  // Channel slot release
  // ===========================================================================

  logic [FreeDelay-1:0] free_pipe_q;
  logic [SlotWidth-1:0] free_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_pipe_q <= '0;
    end else begin
      free_pipe_q <= {free_pipe_q[FreeDelay-2:0], fin_req && fin_last};
    end
  end

  always_ff @(posedge clk_i) begin
    if (fin_req && fin_last) begin
      free_id_q <= dec_frame_q.slot;
    end
  end

  assign slot_free_o = free_pipe_q[FreeDelay-1];
  assign slot_free_id_o = free_id_q;

  // ===========================================================================
  // Copy into the APP memory
  // ===========================================================================

  // Column c of the next frame overwrites the finishing frame's column c only
  // after the final pass has read it
  assign copy_allowed = !fin_busy || (32'(copy_col_q) >= 32'(dec_frame_q.prof.cols))
      || (copy_col_q < fin_col_q);
  assign copy_go = (copy_state_q == CopyRun) && copy_allowed;
  assign copy_last = 32'(copy_col_q) == 32'(copy_frame_q.prof.cols) - 1;

  always_comb begin
    copy_state_d = copy_state_q;
    unique case (copy_state_q)
      CopyIdle: if (accept) copy_state_d = CopyRun;
      CopyRun:  if (copy_go && copy_last) copy_state_d = CopyDone;
      CopyDone: if (dec_start) copy_state_d = CopyIdle;
      default:  copy_state_d = CopyIdle;
    endcase
  end

  logic frame_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_state_q  <= CopyIdle;
      copy_col_q    <= '0;
      frame_ready_q <= 1'b0;
      start_wait_q  <= '0;
    end else begin
      copy_state_q  <= copy_state_d;
      frame_ready_q <= (copy_state_d == CopyIdle) && (dec_state_d != DecRun);
      if (accept) begin
        copy_col_q   <= '0;
        start_wait_q <= '0;
      end else begin
        if (copy_go) begin
          copy_col_q <= copy_col_q + ColWidth'(1);
        end
        if (!start_wait_done) begin
          start_wait_q <= start_wait_q + 2'd1;
        end
      end
    end
  end

  assign start_wait_done = 32'(start_wait_q) >= StartWait;
  assign frame_ready_o   = frame_ready_q;

  logic copy_frame_clk;

  kvr_icg u_copy_frame_gate (
      .clk_i    (clk_i),
      .en_i     (accept),
      .test_en_i(1'b0),
      .clk_o    (copy_frame_clk)
  );

  always_ff @(posedge copy_frame_clk) begin
    copy_frame_q <= frame_i;
  end

  // Read request to kvr_ingest, then the APP write one cycle later. No frame
  // is accepted while the copy runs, so copy_frame_q still holds the slot.
  logic                copy_rd_valid_q;
  logic [ColWidth-1:0] copy_rd_col_q;
  logic                copy_wr_valid_q;
  logic [ColWidth-1:0] copy_wr_col_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_rd_valid_q <= 1'b0;
      copy_wr_valid_q <= 1'b0;
    end else begin
      copy_rd_valid_q <= copy_go;
      copy_wr_valid_q <= copy_rd_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    copy_rd_col_q <= copy_col_q;
    copy_wr_col_q <= copy_rd_col_q;
  end

  always_comb begin
    copy_rd_o       = '0;
    copy_rd_o.valid = copy_rd_valid_q;
    copy_rd_o.slot  = copy_frame_q.slot;
    copy_rd_o.col   = copy_rd_col_q;
    copy_wr_o       = '0;
    copy_wr_o.valid = copy_wr_valid_q;
    copy_wr_o.col   = copy_wr_col_q;
  end

  // ===========================================================================
  // Weight stream start
  // ===========================================================================

  // The pulse follows the accept, when copy_frame_q holds the new range
  logic wt_start_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wt_start_valid_q <= 1'b0;
    end else begin
      wt_start_valid_q <= accept;
    end
  end

  always_comb begin
    wt_start_o            = '0;
    wt_start_o.valid      = wt_start_valid_q;
    wt_start_o.edge_base  = EdgeWidth'(copy_frame_q.prof.edge_base);
    wt_start_o.edge_count = copy_frame_q.prof.edge_count;
  end

  // ===========================================================================
  // Status
  // ===========================================================================

  assign busy_o = (copy_state_q != CopyIdle) || (dec_state_q != DecIdle) || (|free_pipe_q)
      || copy_rd_valid_q || copy_wr_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); assert_frame_accept_outside_decode :
  assert property (accept |-> dec_state_q != DecRun);
  assert_fin_hold :
  assert property (fin_valid_o && !fin_ready_i |=> fin_valid_o && $stable(fin_job_o));
  assert_copy_not_decoding :
  assert property (copy_wr_o.valid |-> !wb_i.valid);
  assert_decode_clean_end :
  assert property (dec_end && !(dec_frame_q.job.et_en && verdict_ok) |-> issue_idle && wback_idle);
  assert_no_read_beyond_cap :
  assert property (issue |-> 32'(ent_iter) < 32'(dec_frame_q.job.cap));
  assert_wb_in_decode :
  assert property (wb_i.valid |-> dec_run);
  assert_one_read_source :
  assert property (!(fin_req && issue));

  // kvr_sched_fetch reads these fields from the cycle after accept until the
  // decode ends, and its proof assumes that they hold until the next accept
  assert_fetch_frame_held :
  assert property (!accept |=> $stable(
      {
        copy_frame_q.prof.edge_base,
        copy_frame_q.job.cap,
        copy_frame_q.prof.cols,
        copy_frame_q.prof.z,
        copy_frame_q.prof.layers
      }
  ));

  // Handshake with the prefetch queue, which the kvr_sched_fetch proof
  // assumes and the kvr_sched_link_fv proof shows
  assert_fetch_pop_valid :
  assert property (ent_pop |-> ent_valid);
  assert_fetch_pop_not_start :
  assert property (!(ent_pop && accept));
  assert_fetch_pop_not_flush :
  assert property (!(ent_pop && dec_end));
  assert_fetch_start_not_flush :
  assert property (!(accept && dec_end));
`endif

endmodule
