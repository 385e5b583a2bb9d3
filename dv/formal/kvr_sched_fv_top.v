// -----------------------------------------------------------------------------
// kvr_sched_fv_top.v : proof top with assumptions and the read property
// -----------------------------------------------------------------------------

module kvr_sched_fv_top;

  localparam integer InvCount = 20;

  // Clock toggling at every solver step
  reg clk = 1'b0;

  always @($global_clock) clk <= !clk;

  (* anyseq *) wire       ent_valid;
  (* anyseq *) wire [1:0] ent_col;
  (* anyseq *) wire [3:0] ent_shift;
  (* anyseq *) wire [1:0] ent_worder;
  (* anyseq *) wire       ent_last;
  (* anyseq *) wire       ent_iter_last;
  (* anyseq *) wire       wt_rdy;
  (* anyseq *) wire       chk_ok;
  (* anyseq *) wire       flip_any;
  (* anyseq *) wire       et_en;
  (* anyseq *) wire [4:0] final_iter;

  wire                env_ok;
  wire                hazard;
  wire                orphan;
  wire [         7:0] cover_points;
  wire [InvCount-1:0] inv;

  // Reset during the first cycle only
  reg  in_reset = 1'b1;

  always @(posedge clk) in_reset <= 1'b0;

  kvr_sched_fv_core u_core (
      .clk_i          (clk),
      .rst_ni         (!in_reset),
      .ent_valid_i    (ent_valid),
      .ent_col_i      (ent_col),
      .ent_shift_i    (ent_shift),
      .ent_worder_i   (ent_worder),
      .ent_last_i     (ent_last),
      .ent_iter_last_i(ent_iter_last),
      .wt_rdy_i       (wt_rdy),
      .chk_ok_i       (chk_ok),
      .flip_any_i     (flip_any),
      .et_en_i        (et_en),
      .final_iter_i   (final_iter),
      .env_ok_o       (env_ok),
      .hazard_o       (hazard),
      .orphan_o       (orphan),
      .inv_o          (inv),
      .cover_o        (cover_points)
  );

  // No decode read hits a column whose earlier read by another layer has not
  // been written back, and no write-back comes without an open read, also
  // after the end of the decode. The helper invariants make both inductive.
  always @(posedge clk) begin
    if (!in_reset) begin
      assume (env_ok);
      assert (!hazard);
      assert (!orphan);
      cover (cover_points[0]);
      cover (cover_points[1]);
      cover (cover_points[2]);
      cover (cover_points[3]);
      cover (cover_points[4]);
      cover (cover_points[5]);
      cover (cover_points[6]);
      cover (cover_points[7]);
    end
  end

  genvar index;

  generate
    for (index = 0; index < InvCount; index = index + 1) begin : g_inv
      always @(posedge clk) begin
        if (!in_reset) begin
          assert (inv[index]);
        end
      end
    end
  endgenerate

endmodule
