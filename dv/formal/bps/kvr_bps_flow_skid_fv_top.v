// -----------------------------------------------------------------------------
// kvr_bps_flow_skid_fv_top.v : proof top for the output registers
// -----------------------------------------------------------------------------

module kvr_bps_flow_skid_fv_top (
    input clk
);

  (* anyseq *) wire         beat_valid;
  (* anyseq *) wire [127:0] beat;
  (* anyseq *) wire         tready;

  wire       room;
  wire       check;
  wire       inv;
  wire [1:0] cover_points;

  // Reset during the first cycle only
  reg  in_reset = 1'b1;

  always @(posedge clk) in_reset <= 1'b0;

  kvr_bps_flow_skid_fv_core u_core (
      .clk_i       (clk),
      .rst_ni      (!in_reset),
      .beat_valid_i(beat_valid),
      .beat_i      (beat),
      .tready_i    (tready),
      .room_o      (room),
      .check_o     (check),
      .inv_o       (inv),
      .cover_o     (cover_points)
  );

  always @(posedge clk) begin
    if (!in_reset) begin
      assume (!beat_valid || room);
      assert (check);
`ifndef KVR_BPS_FV_ALONE
      assert (inv);
`endif
      cover (cover_points[0]);
      cover (cover_points[1]);
    end
  end

endmodule
