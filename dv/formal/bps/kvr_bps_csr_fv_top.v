// -----------------------------------------------------------------------------
// kvr_bps_csr_fv_top.v : proof top for the same-cycle register rules
// -----------------------------------------------------------------------------

`ifndef KVR_BPS_CSR_FV_CHECKS
`define KVR_BPS_CSR_FV_CHECKS 16'hFFFF
`endif

module kvr_bps_csr_fv_top (
    input wire clk
);

  localparam integer CheckCount = 16;
  localparam integer InvCount = 9;
  localparam integer CoverCount = 13;
  localparam [CheckCount-1:0] Checks = `KVR_BPS_CSR_FV_CHECKS;

  (* anyseq *) wire [ 7:0] awaddr;
  (* anyseq *) wire        awvalid;
  (* anyseq *) wire [31:0] wdata;
  (* anyseq *) wire [ 3:0] wstrb;
  (* anyseq *) wire        wvalid;
  (* anyseq *) wire        bready;
  (* anyseq *) wire [ 7:0] araddr;
  (* anyseq *) wire        arvalid;
  (* anyseq *) wire        rready;
  (* anyseq *) wire [ 3:0] in_stat;
  (* anyseq *) wire [22:0] check;
  (* anyseq *) wire        write_served;
  (* anyseq *) wire        read_served;
  (* anyseq *) wire        read_first;
  (* anyseq *) wire        reset_request;

  wire                  env_ok;
  wire [CheckCount-1:0] checks;
  wire [  InvCount-1:0] inv;
  wire [CoverCount-1:0] cover_points;

  // Reset in the first cycle and in any later one
  reg                   started = 1'b0;
  wire                  in_reset;

  always @(posedge clk) started <= 1'b1;

  // A free start drops the first reset, so that a bounded run begins in any
  // state. Only properties that hold from every state are checked that way.
`ifdef KVR_BPS_CSR_FV_FREE_START
  assign in_reset = reset_request;
`else
  assign in_reset = !started || reset_request;
`endif

  kvr_bps_csr_fv_core u_core (
      .clk_i         (clk),
      .rst_ni        (!in_reset),
      .axil_req_i    ({awaddr, awvalid, wdata, wstrb, wvalid, bready, araddr, arvalid, rready}),
      .in_stat_i     (in_stat),
      .check_i       (check),
      .write_served_i(write_served),
      .read_served_i (read_served),
      .read_first_i  (read_first),
      .env_ok_o      (env_ok),
      .check_o       (checks),
      .inv_o         (inv),
      .cover_o       (cover_points)
  );

  // =============================================================================
  // Properties
  // =============================================================================

  always @(posedge clk) begin
    if (!in_reset) begin
      assume (env_ok);
    end
    if (started && !in_reset) begin
      if (Checks[0]) a_read_data : assert (checks[0]);
      if (Checks[1]) a_read_resp : assert (checks[1]);
      if (Checks[2]) a_write_resp : assert (checks[2]);
      if (Checks[3]) a_write_request : assert (checks[3]);
      if (Checks[4]) a_read_request : assert (checks[4]);
      if (Checks[5]) a_write_first : assert (checks[5]);
      if (Checks[6]) a_request_bound : assert (checks[6]);
      if (Checks[7]) a_irq : assert (checks[7]);
      if (Checks[8]) a_burst_regs : assert (checks[8]);
      if (Checks[9]) a_status : assert (checks[9]);
      if (Checks[10]) a_counters : assert (checks[10]);
      if (Checks[11]) a_events : assert (checks[11]);
      if (Checks[15]) a_counter_wrap : assert (checks[15]);
    end
    if (started) begin
      if (Checks[12]) a_reset_outputs : assert (checks[12]);
      if (Checks[13]) a_reset_values : assert (checks[13]);
      if (Checks[14]) a_reset_release : assert (checks[14]);
    end
  end

  // Helper invariants, which make the properties inductive
  genvar index;

  generate
    for (index = 0; index < InvCount; index = index + 1) begin : g_inv
      always @(posedge clk) begin
        if (started && !in_reset && Checks == {CheckCount{1'b1}}) begin
          assert (inv[index]);
        end
      end
    end
  endgenerate

  // =============================================================================
  // Cover points
  // =============================================================================

  always @(posedge clk) begin
    if (!in_reset) begin
      c_read_empty_event : cover (cover_points[0]);
      c_read_partial_event : cover (cover_points[1]);
      c_read_full_event : cover (cover_points[2]);
      c_slips_room_for_one : cover (cover_points[3]);
      c_status_set_clear : cover (cover_points[4]);
      c_clear_increment : cover (cover_points[5]);
      c_write_read_together : cover (cover_points[6]);
      c_write_before_first : cover (cover_points[7]);
      c_write_at_first : cover (cover_points[8]);
      c_irq_rise : cover (cover_points[9]);
      c_irq_fall : cover (cover_points[10]);
      c_read_increment : cover (cover_points[11]);
    end
    if (started) begin
      c_reset_in_flight : cover (cover_points[12]);
    end
  end

endmodule
