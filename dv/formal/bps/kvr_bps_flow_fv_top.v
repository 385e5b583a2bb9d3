// -----------------------------------------------------------------------------
// kvr_bps_flow_fv_top.v : proof top for the symbol flow of kvr_bps_top
// -----------------------------------------------------------------------------

module kvr_bps_flow_fv_top (
    input clk
);

  (* anyseq *) wire [ 7:0] awaddr;
  (* anyseq *) wire        awvalid;
  (* anyseq *) wire [31:0] wdata;
  (* anyseq *) wire [ 3:0] wstrb;
  (* anyseq *) wire        wvalid;
  (* anyseq *) wire        bready;
  (* anyseq *) wire [ 7:0] araddr;
  (* anyseq *) wire        arvalid;
  (* anyseq *) wire        rready;
  (* anyseq *) wire [63:0] tdata;
  (* anyseq *) wire        tuser;
  (* anyseq *) wire        tvalid;
  (* anyseq *) wire        tlast;
  (* anyseq *) wire        tready;
  (* anyseq *) wire        pick;

  wire [ 3:0] check;
  wire [17:0] inv;
  wire [ 4:0] cover_points;

  // Reset during the first cycle only
  reg  in_reset = 1'b1;

  always @(posedge clk) in_reset <= 1'b0;

  kvr_bps_flow_fv_core u_core (
      .clk_i    (clk),
      .rst_ni   (!in_reset),
      .awaddr_i (awaddr),
      .awvalid_i(awvalid),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wvalid_i (wvalid),
      .bready_i (bready),
      .araddr_i (araddr),
      .arvalid_i(arvalid),
      .rready_i (rready),
      .tdata_i  (tdata),
      .tuser_i  (tuser),
      .tvalid_i (tvalid),
      .tlast_i  (tlast),
      .tready_i (tready),
      .pick_i   (pick),
      .check_o  (check),
      .inv_o    (inv),
      .cover_o  (cover_points)
  );

  // Properties P1 to P4, then the helper invariants. A bounded run on a
  // planted bug checks its property alone.
  always @(posedge clk) begin
    if (!in_reset) begin
`ifdef KVR_BPS_FV_P1
      assert (check[0]);
`endif
`ifdef KVR_BPS_FV_P2
      assert (check[1]);
`endif
`ifdef KVR_BPS_FV_P3
      assert (check[2]);
`endif
`ifdef KVR_BPS_FV_P4
      assert (check[3]);
`endif
`ifndef KVR_BPS_FV_ALONE
      assert (inv[0]);
      assert (inv[1]);
      assert (inv[2]);
      assert (inv[3]);
      assert (inv[4]);
      assert (inv[5]);
      assert (inv[6]);
      assert (inv[7]);
      assert (inv[8]);
      assert (inv[9]);
      assert (inv[10]);
      assert (inv[11]);
      assert (inv[12]);
      assert (inv[13]);
      assert (inv[14]);
      assert (inv[15]);
      assert (inv[16]);
      assert (inv[17]);
`endif
      cover (cover_points[0]);
      cover (cover_points[1]);
      cover (cover_points[2]);
      cover (cover_points[3]);
      cover (cover_points[4]);
    end
  end

endmodule
