// -----------------------------------------------------------------------------
// kvr_sched_fetch_fv_top.v : proof top for the edge stream rules
// -----------------------------------------------------------------------------

module kvr_sched_fetch_fv_top;

  // Clock toggling at every solver step
  reg clk = 1'b0;

  always @($global_clock) clk <= !clk;

  (* anyseq *) wire       host_valid;
  (* anyseq *) wire       host_write;
  (* anyseq *) wire [3:0] host_index;
  (* anyseq *) wire [1:0] host_col;
  (* anyseq *) wire [3:0] host_shift;
  (* anyseq *) wire [1:0] host_worder;
  (* anyseq *) wire       host_last;
  (* anyseq *) wire       start;
  (* anyseq *) wire [8:0] start_base;
  (* anyseq *) wire [9:0] start_count;
  (* anyseq *) wire [8:0] base;
  (* anyseq *) wire [5:0] cap;
  (* anyseq *) wire [5:0] cols;
  (* anyseq *) wire [8:0] z;
  (* anyseq *) wire [3:0] layers;
  (* anyseq *) wire       flush;
  (* anyseq *) wire       pop;

  wire       env_ok;
  wire [2:0] check;
  wire [3:0] inv;
  wire [2:0] cover_points;

  // Reset during the first cycle only
  reg  in_reset = 1'b1;

  always @(posedge clk) in_reset <= 1'b0;

  kvr_sched_fetch_fv_core u_core (
      .clk_i        (clk),
      .rst_ni       (!in_reset),
      .host_valid_i (host_valid),
      .host_write_i (host_write),
      .host_index_i (host_index),
      .host_col_i   (host_col),
      .host_shift_i (host_shift),
      .host_worder_i(host_worder),
      .host_last_i  (host_last),
      .start_i      (start),
      .start_base_i (start_base),
      .start_count_i(start_count),
      .base_i       (base),
      .cap_i        (cap),
      .cols_i       (cols),
      .z_i          (z),
      .layers_i     (layers),
      .flush_i      (flush),
      .pop_i        (pop),
      .env_ok_o     (env_ok),
      .check_o      (check),
      .inv_o        (inv),
      .cover_o      (cover_points)
  );

  // The prefetch queue presents the stream that the scoreboard proof assumes
  always @(posedge clk) begin
    if (!in_reset) begin
      assume (env_ok);
      assert (check[0]);
      assert (check[1]);
      assert (check[2]);
      assert (inv[0]);
      assert (inv[1]);
      assert (inv[2]);
      assert (inv[3]);
      cover (cover_points[0]);
      cover (cover_points[1]);
      cover (cover_points[2]);
    end
  end

endmodule
