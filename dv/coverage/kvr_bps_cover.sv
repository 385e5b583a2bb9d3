// -----------------------------------------------------------------------------
// kvr_bps_cover.sv : Kinvara-BPS cover points at the ports and units
// -----------------------------------------------------------------------------

module kvr_bps_cover
  import kvr_bps_pkg::*;
#(
    parameter kvr_bps_cfg_t Cfg = KvrBpsDefaultCfg
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 s_axil_awvalid,
    input logic                 s_axil_awready,
    input logic                 s_axil_wvalid,
    input logic                 s_axil_wready,
    input logic                 s_axil_arvalid,
    input logic                 s_axil_arready,
    input logic                 s_axis_tvalid,
    input logic                 s_axis_tready,
    input logic                 s_axis_tuser,
    input logic                 s_axis_tlast,
    input logic                 m_axis_tvalid,
    input logic                 m_axis_tready,
    input logic                 m_axis_tstart,
    input logic                 m_axis_tpilot,
    input logic                 m_axis_tlast,
    input logic [HalfWidth-1:0] half_window
);

  localparam int unsigned Depth = out_depth(Cfg);
  localparam int unsigned LongBurst = 4096;
  localparam int unsigned LengthWidth = 32;

  default clocking @(posedge clk_i);
  endclocking

  // ===========================================================================
  // Coverage data file
  // ===========================================================================

  // The cases of one build run in parallel from one folder, so each case
  // names its own file, <case>.dat in KVR_COV_DIR, through the Verilator
  // runtime. The data are written when the simulation ends.
  initial begin
    string case_dir;
    string file_name;
    int    start;

    if ($value$plusargs("case=%s", case_dir)) begin
      start = 0;
      for (int i = 0; i < case_dir.len(); i++) begin
        if (case_dir[i] == "/") start = i + 1;
      end
      file_name = {`KVR_COV_DIR, "/", case_dir.substr(start, case_dir.len() - 1), ".dat"};
      $c("Verilated::threadContextp()->coverageFilename(", file_name, ");");
    end
  end

  // ===========================================================================
  // Bursts seen on the input stream
  // ===========================================================================

  logic                   open_q;
  logic [LengthWidth-1:0] length_q;
  logic [  HalfWidth-1:0] burst_half_q;

  logic                   beat_fire;
  logic                   start_mark;
  logic                   opens;
  logic                   close;
  logic [LengthWidth-1:0] closed_length;
  logic [LengthWidth-1:0] closed_window;

  assign beat_fire  = rst_ni && s_axis_tvalid && s_axis_tready;
  assign start_mark = s_axis_tuser;
  assign opens      = beat_fire && (!open_q || start_mark);

  // A start mark in an open burst closes it before its own beat counts
  always_comb begin
    close         = 1'b0;
    closed_length = length_q + 1;
    closed_window = 2 * LengthWidth'(burst_half_q) + 1;
    if (beat_fire && open_q && start_mark) begin
      close         = 1'b1;
      closed_length = length_q;
    end else if (beat_fire && s_axis_tlast) begin
      close = 1'b1;
      if (opens) begin
        closed_length = 1;
        closed_window = 2 * LengthWidth'(half_window) + 1;
      end
    end
  end

  // Tracking state clears on the clock, so a cover that samples the first
  // edge in reset still sees the burst from before the reset.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q   <= 1'b0;
      length_q <= '0;
    end else if (opens) begin
      open_q       <= !s_axis_tlast;
      length_q     <= 1;
      burst_half_q <= half_window;
    end else if (beat_fire) begin
      open_q   <= !s_axis_tlast;
      length_q <= length_q + 1;
    end
  end

  cov_bps_burst_one :
  cover property (disable iff (!rst_ni) close && closed_length == 1);
  cov_bps_burst_short :
  cover property (disable iff (!rst_ni) close && closed_length > 1
      && closed_length < closed_window);
  cov_bps_burst_window :
  cover property (disable iff (!rst_ni) close && closed_length == closed_window);
  cov_bps_burst_4096 :
  cover property (disable iff (!rst_ni) close && closed_length == LongBurst);

  // ===========================================================================
  // Framing errors
  // ===========================================================================

  cov_bps_framing_start_open :
  cover property (disable iff (!rst_ni) beat_fire && start_mark && open_q);
  cov_bps_framing_no_start :
  cover property (disable iff (!rst_ni) beat_fire && !start_mark && !open_q);

  // ===========================================================================
  // Pilot periods seen on the output stream
  // ===========================================================================

  // K = 0 gives a burst without pilots and K = 1 a pilot on every symbol. A
  // burst of one symbol cannot tell K = 1 from a longer period.
  logic                   out_fire;
  logic                   any_pilot;
  logic                   all_pilots;
  logic [LengthWidth-1:0] out_length;
  logic                   any_pilot_q;
  logic                   all_pilots_q;
  logic [LengthWidth-1:0] out_length_q;

  assign out_fire   = rst_ni && m_axis_tvalid && m_axis_tready;
  assign any_pilot  = m_axis_tpilot || (!m_axis_tstart && any_pilot_q);
  assign all_pilots = m_axis_tpilot && (m_axis_tstart || all_pilots_q);
  assign out_length = m_axis_tstart ? 1 : out_length_q + 1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_length_q <= '0;
    end else if (out_fire) begin
      any_pilot_q  <= any_pilot;
      all_pilots_q <= all_pilots;
      out_length_q <= out_length;
    end
  end

  cov_bps_pilot_off :
  cover property (disable iff (!rst_ni) out_fire && m_axis_tlast && !any_pilot);
  cov_bps_pilot_every :
  cover property (disable iff (!rst_ni) out_fire && m_axis_tlast && all_pilots && out_length > 1);
  cov_bps_pilot_period :
  cover property (disable iff (!rst_ni) out_fire && m_axis_tlast && any_pilot && !all_pilots);

  // ===========================================================================
  // Output held
  // ===========================================================================

  logic [LengthWidth-1:0] stall_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !m_axis_tvalid || m_axis_tready) begin
      stall_q <= '0;
    end else begin
      stall_q <= stall_q + 1;
    end
  end

  cov_bps_output_held_long :
  cover property (disable iff (!rst_ni) m_axis_tvalid && !m_axis_tready && stall_q == Depth);

  // ===========================================================================
  // Reset and first accesses
  // ===========================================================================

  // The tracking state is random until the first reset ends
  bit         released_q;
  logic [1:0] edges_q;

  initial released_q = 1'b0;

  always @(posedge clk_i) begin
    if (rst_ni) released_q <= 1'b1;
  end

  // Edge 1 is the first rising edge that samples rst_ni high, and edge 2 is
  // the first at which a ready can be high
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edges_q <= '0;
    end else if (edges_q != '1) begin
      edges_q <= edges_q + 1'b1;
    end
  end

  // No disable here, because this point samples the first edge in reset
  cov_bps_reset_mid_burst :
  cover property (released_q && !rst_ni && open_q);

  cov_bps_write_after_reset :
  cover property (disable iff (!rst_ni) edges_q == 2'd1 && s_axil_awvalid && s_axil_awready
      && s_axil_wvalid && s_axil_wready);
  cov_bps_read_after_reset :
  cover property (disable iff (!rst_ni) edges_q == 2'd1 && s_axil_arvalid && s_axil_arready);
  cov_bps_beat_after_reset :
  cover property (disable iff (!rst_ni) edges_q == 2'd1 && beat_fire);

endmodule

// =============================================================================
// Half window of the first slot at the ingest
// =============================================================================

module kvr_bps_ingest_cover
  import kvr_bps_pkg::*;
#(
    parameter kvr_bps_cfg_t Cfg = KvrBpsDefaultCfg
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 slot_valid,
    input logic                 first,
    input logic [HalfWidth-1:0] half_window
);

  logic new_burst;

  assign new_burst = slot_valid && first;

  default clocking @(posedge clk_i);
  endclocking

  cov_bps_half_window_one :
  cover property (disable iff (!rst_ni) new_burst && half_window == HalfWidth'(1));
  cov_bps_half_window_max :
  cover property (disable iff (!rst_ni) new_burst && half_window == HalfWidth'(Cfg.MaxHalfWindow));

endmodule

// =============================================================================
// Slips at the derotator
// =============================================================================

module kvr_bps_derot_cover
  import kvr_bps_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 slip_x,
    input logic                 slip_y,
    input logic [QuadWidth-1:0] quarters_x,
    input logic [QuadWidth-1:0] quarters_y
);

  default clocking @(posedge clk_i);
  endclocking

  cov_bps_slip_x_plus_one :
  cover property (disable iff (!rst_ni) slip_x && quarters_x == 2'd1);
  cov_bps_slip_x_plus_two :
  cover property (disable iff (!rst_ni) slip_x && quarters_x == 2'd2);
  cov_bps_slip_x_minus_one :
  cover property (disable iff (!rst_ni) slip_x && quarters_x == 2'd3);
  cov_bps_slip_y_plus_one :
  cover property (disable iff (!rst_ni) slip_y && quarters_y == 2'd1);
  cov_bps_slip_y_plus_two :
  cover property (disable iff (!rst_ni) slip_y && quarters_y == 2'd2);
  cov_bps_slip_y_minus_one :
  cover property (disable iff (!rst_ni) slip_y && quarters_y == 2'd3);

endmodule

// =============================================================================
// Jump flags at the tracker
// =============================================================================

module kvr_bps_track_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic valid,
    input logic jump_x,
    input logic jump_y
);

  default clocking @(posedge clk_i);
  endclocking

  cov_bps_jump_x :
  cover property (disable iff (!rst_ni) valid && jump_x);
  cov_bps_jump_y :
  cover property (disable iff (!rst_ni) valid && jump_y);

endmodule

// =============================================================================
// Event FIFO
// =============================================================================

module kvr_bps_csr_cover
  import kvr_bps_pkg::*;
#(
    parameter kvr_bps_cfg_t Cfg       = KvrBpsDefaultCfg,
    parameter int unsigned  FillWidth = $clog2(Cfg.EventDepth + 1)
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic [FillWidth-1:0] fill,
    input logic                 drop_x,
    input logic                 drop_y
);

  default clocking @(posedge clk_i);
  endclocking

  cov_bps_event_full :
  cover property (disable iff (!rst_ni) fill == FillWidth'(Cfg.EventDepth));
  cov_bps_event_overflow :
  cover property (disable iff (!rst_ni) drop_x || drop_y);

endmodule

// =============================================================================
// Output FIFO
// =============================================================================

module kvr_bps_egress_cover
  import kvr_bps_pkg::*;
#(
    parameter kvr_bps_cfg_t Cfg        = KvrBpsDefaultCfg,
    parameter int unsigned  CountWidth = $clog2(out_depth(Cfg) + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [CountWidth-1:0] count,
    input logic                  head_valid,
    input logic                  skid_valid,
    input logic                  read_valid
);

  logic [31:0] held;

  assign held = 32'(count) + 32'(head_valid) + 32'(skid_valid) + 32'(read_valid);

  default clocking @(posedge clk_i);
  endclocking

  cov_bps_output_all_credits :
  cover property (disable iff (!rst_ni) held == out_depth(Cfg));

endmodule

bind kvr_bps_top kvr_bps_cover #(
    .Cfg(Cfg)
) u_bps_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .s_axis_tuser  (s_axis_tuser[0]),
    .s_axis_tlast  (s_axis_tlast),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .m_axis_tstart (m_axis_tuser[0]),
    .m_axis_tpilot (m_axis_tuser[1]),
    .m_axis_tlast  (m_axis_tlast),
    .half_window   (regs.half_window)
);

bind kvr_bps_ingest kvr_bps_ingest_cover #(
    .Cfg(Cfg)
) u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .slot_valid (slot_o.valid),
    .first      (slot_o.slot.first),
    .half_window(slot_o.slot.half_window)
);

bind kvr_bps_derot kvr_bps_derot_cover u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .slip_x    (check_o.slip_x),
    .slip_y    (check_o.slip_y),
    .quarters_x(check_o.quarters_x),
    .quarters_y(check_o.quarters_y)
);

bind kvr_bps_track kvr_bps_track_cover u_cover (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .valid (phase_o.valid),
    .jump_x(phase_o.jump_x),
    .jump_y(phase_o.jump_y)
);

bind kvr_bps_csr kvr_bps_csr_cover #(
    .Cfg(Cfg)
) u_cover (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .fill  (ev_fill_q),
    .drop_x(drop_x),
    .drop_y(drop_y)
);

bind kvr_bps_egress kvr_bps_egress_cover #(
    .Cfg(Cfg)
) u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .count     (count_q),
    .head_valid(head_valid_q),
    .skid_valid(skid_valid_q),
    .read_valid(rd_valid_q)
);
