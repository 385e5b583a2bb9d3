// -----------------------------------------------------------------------------
// kvr_sched_link_fv_top.v : proof top for the prefetch queue handshake
// -----------------------------------------------------------------------------

module kvr_sched_link_fv_top;

  // Clock toggling at every solver step
  reg clk = 1'b0;

  always @($global_clock) clk <= !clk;

  // Struct inputs are wider than needed, and the core uses the low bits
  (* anyseq *) wire [255:0] edge_req;
  (* anyseq *) wire         frame_valid;
  (* anyseq *) wire [255:0] frame;
  (* anyseq *) wire [255:0] wb;
  (* anyseq *) wire [255:0] rpt;
  (* anyseq *) wire         wt_rdy;
  (* anyseq *) wire         fin_ready;

  wire [3:0] check;
  wire [3:0] cover_points;

  // Reset during the first cycle only
  reg  in_reset = 1'b1;

  always @(posedge clk) in_reset <= 1'b0;

  kvr_sched_link_fv_core u_core (
      .clk_i        (clk),
      .rst_ni       (!in_reset),
      .edge_req_i   (edge_req),
      .frame_valid_i(frame_valid),
      .frame_i      (frame),
      .wb_i         (wb),
      .rpt_i        (rpt),
      .wt_rdy_i     (wt_rdy),
      .fin_ready_i  (fin_ready),
      .check_o      (check),
      .cover_o      (cover_points)
  );

  // kvr_sched pops only a valid entry and never pops, starts or flushes in
  // the same cycle, for any inputs
  always @(posedge clk) begin
    if (!in_reset) begin
      assert (check[0]);
      assert (check[1]);
      assert (check[2]);
      assert (check[3]);
      cover (cover_points[0]);
      cover (cover_points[1]);
      cover (cover_points[2]);
      cover (cover_points[3]);
    end
  end

endmodule
