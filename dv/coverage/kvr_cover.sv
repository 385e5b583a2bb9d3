// -----------------------------------------------------------------------------
// kvr_cover.sv : test plan cover points on the top-level ports
// -----------------------------------------------------------------------------

module kvr_cover (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [16:0] s_axil_awaddr,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [31:0] s_axil_wdata,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ 3:0] s_axil_wstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [16:0] s_axil_araddr,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [31:0] s_axil_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ 1:0] s_axil_rresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [63:0] s_axis_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        s_axis_tvalid,
    input logic        s_axis_tready,
    input logic        s_axis_tlast,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [63:0] m_axis_tdata,
    input logic [ 7:0] m_axis_tkeep,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic        m_axis_tlast,
    input logic        irq_o
);

  localparam int unsigned Profiles = 8;
  localparam int unsigned Depth = 8;
  localparam int unsigned MaxIter = 32;
  localparam int unsigned ZMax = kvr_pkg::KvrDefaultCfg.ZMax;
  localparam int unsigned LongStall = 1000;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  localparam logic [16:0] RegCtrl = 17'h0_0008;
  localparam logic [16:0] RegJobSubmit = 17'h0_0010;
  localparam logic [16:0] RegLastCounter = 17'h0_0034;

  default clocking @(posedge clk_i);
  endclocking

  // ===========================================================================
  // Coverage data file
  // ===========================================================================

  // The cases of one build run in parallel from one folder, so each case sets
  // its own file name, <case>.dat in KVR_COV_DIR, through the Verilator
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
  // Write transactions
  // ===========================================================================

  logic [16:0] write_addr_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] write_data_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        have_addr_q;
  logic        have_data_q;

  // Tracking state clears on the clock, so a cover that samples the first
  // edge in reset still sees the state from before the reset.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      have_addr_q <= 1'b0;
      have_data_q <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        write_addr_q <= s_axil_awaddr;
        have_addr_q  <= 1'b1;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        write_data_q <= s_axil_wdata;
        have_data_q  <= 1'b1;
      end
      if (s_axil_bvalid && s_axil_bready) begin
        have_addr_q <= 1'b0;
        have_data_q <= 1'b0;
      end
    end
  end

  logic        b_fire;
  logic        refused;
  logic        accepted;
  logic [16:0] word;
  logic [ 2:0] wr_prof;
  logic [ 4:0] wr_field;
  logic        is_submit;
  logic        is_ctrl;
  logic        is_descriptor;
  logic        is_valid_reg;
  logic        is_edge;
  logic        is_weight;
  logic        is_unmapped;

  assign b_fire = rst_ni && s_axil_bvalid && s_axil_bready;
  assign refused = b_fire && s_axil_bresp == RespSlvErr;
  assign accepted = b_fire && s_axil_bresp == RespOkay;
  assign word = write_addr_q & ~17'h3;
  assign wr_prof = word[7:5];
  assign wr_field = word[4:0];

  assign is_submit = word == RegJobSubmit;
  assign is_ctrl = word == RegCtrl;
  assign is_descriptor = word[16:8] == 9'h001 && wr_field <= 5'h18;
  assign is_valid_reg = is_descriptor && wr_field == 5'h18;
  assign is_edge = word[16:11] == 6'b00_0010;
  assign is_weight = word[16];
  assign is_unmapped = !(word <= RegLastCounter || is_descriptor || is_edge || is_weight);

  // ===========================================================================
  // Profile shadow
  // ===========================================================================

  logic [Profiles-1:0] prof_valid_q;
  logic [         8:0] prof_z_q      [Profiles];
  logic [         3:0] prof_layers_q [Profiles];
  logic [         5:0] prof_cols_q   [Profiles];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prof_valid_q <= '0;
      for (int p = 0; p < Profiles; p++) begin
        prof_z_q[p]      <= '0;
        prof_layers_q[p] <= '0;
        prof_cols_q[p]   <= '0;
      end
    end else if (accepted && is_descriptor) begin
      prof_valid_q[wr_prof] <= is_valid_reg && write_data_q[0];
      case (wr_field)
        5'h00:   prof_z_q[wr_prof] <= write_data_q[8:0];
        5'h04:   prof_layers_q[wr_prof] <= write_data_q[3:0];
        5'h08:   prof_cols_q[wr_prof] <= write_data_q[5:0];
        default: ;
      endcase
    end
  end

  // ===========================================================================
  // Job queue
  // ===========================================================================

  logic [2:0] sub_prof;
  logic       sub_et;
  logic [5:0] sub_cap;
  logic       submit_ok;

  assign sub_prof = write_data_q[18:16];
  assign sub_et = write_data_q[19];
  assign sub_cap = write_data_q[25:20];
  assign submit_ok = accepted && is_submit;

  logic [2:0] job_prof_q[Depth];
  logic [5:0] job_cap_q [Depth];
  logic       job_et_q  [Depth];
  logic [2:0] head_q;
  logic [2:0] tail_q;
  logic [2:0] frame_ptr_q;
  logic [3:0] job_count_q;
  logic [3:0] frames_due_q;
  logic       status_fire;
  logic       frame_start;

  assign status_fire = rst_ni && m_axis_tvalid && m_axis_tready && m_axis_tlast;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_q       <= '0;
      tail_q       <= '0;
      frame_ptr_q  <= '0;
      job_count_q  <= '0;
      frames_due_q <= '0;
    end else begin
      if (submit_ok) begin
        job_prof_q[tail_q] <= sub_prof;
        job_cap_q[tail_q]  <= sub_cap;
        job_et_q[tail_q]   <= sub_et;
        tail_q             <= tail_q + 3'd1;
      end
      if (status_fire) head_q <= head_q + 3'd1;
      if (frame_start) frame_ptr_q <= frame_ptr_q + 3'd1;
      job_count_q  <= job_count_q + 4'(submit_ok) - 4'(status_fire);
      frames_due_q <= frames_due_q + 4'(submit_ok) - 4'(frame_start);
    end
  end

  logic [Profiles-1:0] in_use;

  always_comb begin
    in_use = '0;
    for (int k = 0; k < Depth; k++) begin
      if (4'(k) < job_count_q) in_use[job_prof_q[3'(head_q+3'(k))]] = 1'b1;
    end
  end

  logic cap_legal;
  logic queue_full;
  logic prof_ready;

  assign cap_legal = sub_cap != 0 && 32'(sub_cap) <= MaxIter;
  assign queue_full = job_count_q == 4'(Depth);
  assign prof_ready = prof_valid_q[sub_prof];

  // ===========================================================================
  // Input frames
  // ===========================================================================

  logic        in_fire;
  logic        in_frame_q;
  logic        dropping_q;
  logic [15:0] beat_q;
  logic [15:0] expected_q;
  logic [15:0] expected;
  logic [ 2:0] frame_prof;
  logic [15:0] beat;
  logic        frame_short;
  logic        frame_long;

  assign in_fire = rst_ni && s_axis_tvalid && s_axis_tready;
  assign frame_start = in_fire && !dropping_q && !in_frame_q;
  assign frame_prof = job_prof_q[frame_ptr_q];
  assign expected = frame_start ? 16'(prof_cols_q[frame_prof]) * 16'(prof_z_q[frame_prof]) / 16'd8
                                : expected_q;
  assign beat = (frame_start ? 16'd0 : beat_q) + 16'd1;
  assign frame_short = in_fire && !dropping_q && s_axis_tlast && beat < expected;
  assign frame_long = in_fire && !dropping_q && !s_axis_tlast && beat == expected;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
      dropping_q <= 1'b0;
      beat_q     <= '0;
      expected_q <= '0;
    end else if (in_fire) begin
      if (dropping_q) begin
        dropping_q <= !s_axis_tlast;
      end else begin
        beat_q     <= beat;
        expected_q <= expected;
        in_frame_q <= !(s_axis_tlast || beat == expected);
        dropping_q <= frame_long;
      end
    end
  end

  // ===========================================================================
  // Output results
  // ===========================================================================

  logic        out_valid_q;
  logic [31:0] stall_q;
  logic [ 5:0] st_iters;
  logic        st_converged;
  logic [ 5:0] head_cap;
  logic        head_et;
  logic [ 3:0] head_layers;

  always_ff @(posedge clk_i) begin
    out_valid_q <= m_axis_tvalid;
    if (!rst_ni) stall_q <= '0;
    else stall_q <= (m_axis_tvalid && !m_axis_tready) ? stall_q + 1 : '0;
  end

  assign st_iters = m_axis_tdata[21:16];
  assign st_converged = m_axis_tdata[24];
  assign head_cap = job_cap_q[head_q];
  assign head_et = job_et_q[head_q];
  assign head_layers = prof_layers_q[job_prof_q[head_q]];

  // ===========================================================================
  // Profile use
  // ===========================================================================

  logic [Profiles-1:0] used_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) used_q <= '0;
    else if (submit_ok) used_q[sub_prof] <= 1'b1;
  end

  // ===========================================================================
  // Host interface
  // ===========================================================================

  cov_aw_before_w :
  cover property (disable iff (!rst_ni)
      s_axil_awvalid && !s_axil_wvalid && !have_addr_q && !have_data_q);
  cov_w_before_aw :
  cover property (disable iff (!rst_ni)
      s_axil_wvalid && !s_axil_awvalid && !have_addr_q && !have_data_q);
  cov_aw_w_together :
  cover property (disable iff (!rst_ni)
      s_axil_awvalid && s_axil_wvalid && !have_addr_q && !have_data_q);
  cov_read_write_together :
  cover property (disable iff (!rst_ni)
      s_axil_arvalid && (s_axil_awvalid || s_axil_wvalid) && !have_addr_q && !have_data_q);
  cov_b_backpressure :
  cover property (disable iff (!rst_ni) s_axil_bvalid && !s_axil_bready);
  cov_r_backpressure :
  cover property (disable iff (!rst_ni) s_axil_rvalid && !s_axil_rready);
  cov_unmapped_read :
  cover property (disable iff (!rst_ni)
      s_axil_rvalid && s_axil_rready && s_axil_rresp == RespSlvErr);
  cov_unmapped_write :
  cover property (disable iff (!rst_ni) refused && is_unmapped);
  cov_counter_clear :
  cover property (disable iff (!rst_ni) accepted && is_ctrl && write_data_q[0]);

  // ===========================================================================
  // Submissions
  // ===========================================================================

  cov_queue_full :
  cover property (disable iff (!rst_ni) queue_full);
  cov_submit_refused_full :
  cover property (disable iff (!rst_ni)
      refused && is_submit && queue_full && prof_ready && cap_legal);
  cov_submit_refused_invalid :
  cover property (disable iff (!rst_ni)
      refused && is_submit && !queue_full && !prof_ready && cap_legal);
  cov_submit_refused_cap_zero :
  cover property (disable iff (!rst_ni)
      refused && is_submit && !queue_full && prof_ready && sub_cap == 0);
  cov_submit_refused_cap_high :
  cover property (disable iff (!rst_ni)
      refused && is_submit && !queue_full && prof_ready && 32'(sub_cap) > MaxIter);
  cov_eight_profiles_used :
  cover property (disable iff (!rst_ni) used_q == '1);
  cov_job_z_min :
  cover property (disable iff (!rst_ni) submit_ok && prof_z_q[sub_prof] == 9'd16);
  cov_job_z_max :
  cover property (disable iff (!rst_ni) submit_ok && 32'(prof_z_q[sub_prof]) == ZMax);
  cov_job_largest_code :
  cover property (disable iff (!rst_ni)
      submit_ok && prof_layers_q[sub_prof] == 4'd12 && prof_cols_q[sub_prof] == 6'd48);

  // ===========================================================================
  // Profile writes
  // ===========================================================================

  cov_valid_refused_fields :
  cover property (disable iff (!rst_ni)
      refused && is_valid_reg && write_data_q[0] && !in_use[wr_prof]);
  cov_write_refused_descriptor :
  cover property (disable iff (!rst_ni) refused && is_descriptor && in_use[wr_prof]);
  cov_write_refused_edge :
  cover property (disable iff (!rst_ni) refused && is_edge);
  cov_write_refused_weight :
  cover property (disable iff (!rst_ni) refused && is_weight);
  cov_reload_while_decoding :
  cover property (disable iff (!rst_ni)
      accepted && is_descriptor && job_count_q != 0 && !in_use[wr_prof]);
  cov_edge_write_while_decoding :
  cover property (disable iff (!rst_ni) accepted && (is_edge || is_weight) && job_count_q != 0);

  // ===========================================================================
  // Input stream
  // ===========================================================================

  cov_input_backpressure :
  cover property (disable iff (!rst_ni) s_axis_tvalid && !s_axis_tready && frames_due_q != 0);
  cov_length_short :
  cover property (disable iff (!rst_ni) frame_short && beat > 1);
  cov_length_short_first_beat :
  cover property (disable iff (!rst_ni) frame_short && beat == 1);
  cov_length_long :
  cover property (disable iff (!rst_ni) frame_long);
  cov_drop_without_job :
  cover property (disable iff (!rst_ni) in_fire && dropping_q && frames_due_q == 0);

  // ===========================================================================
  // Output stream and results
  // ===========================================================================

  cov_output_backpressure :
  cover property (disable iff (!rst_ni) m_axis_tvalid && !m_axis_tready && !m_axis_tlast);
  cov_status_backpressure :
  cover property (disable iff (!rst_ni) m_axis_tvalid && !m_axis_tready && m_axis_tlast);
  cov_output_long_stall :
  cover property (disable iff (!rst_ni) stall_q >= LongStall);
  cov_status_early_stop :
  cover property (disable iff (!rst_ni)
      status_fire && head_et && st_converged && st_iters < head_cap);
  cov_early_stop_short_code :
  cover property (disable iff (!rst_ni)
      status_fire && head_et && st_converged && st_iters < head_cap && head_layers <= 4'd2);
  cov_status_converged_without_et :
  cover property (disable iff (!rst_ni) status_fire && !head_et && st_converged);
  cov_status_cap_unconverged :
  cover property (disable iff (!rst_ni) status_fire && !st_converged && st_iters == head_cap);
  cov_status_one_iteration :
  cover property (disable iff (!rst_ni) status_fire && head_cap == 6'd1);
  cov_status_max_iterations :
  cover property (disable iff (!rst_ni) status_fire && 32'(st_iters) == MaxIter);
  cov_status_length_error :
  cover property (disable iff (!rst_ni) status_fire && m_axis_tdata[25]);
  cov_status_profile_error :
  cover property (disable iff (!rst_ni) status_fire && m_axis_tdata[26]);
  cov_partial_data_beat :
  cover property (disable iff (!rst_ni)
      m_axis_tvalid && m_axis_tready && !m_axis_tlast && m_axis_tkeep != 8'hFF);

  // ===========================================================================
  // Interrupt
  // ===========================================================================

  cov_irq_raised :
  cover property (disable iff (!rst_ni) $rose(irq_o));
  cov_irq_cleared :
  cover property (disable iff (!rst_ni) $fell(irq_o));

  // ===========================================================================
  // Reset in operation
  // ===========================================================================

  // The tracking state is random until the first reset ends
  bit released_q;

  initial released_q = 1'b0;

  always @(posedge clk_i) begin
    if (rst_ni) released_q <= 1'b1;
  end

  // No disable here, because these points sample the first edge in reset
  cov_reset_mid_frame :
  cover property (released_q && !rst_ni && in_frame_q);
  cov_reset_frame_held :
  cover property (released_q && !rst_ni && 3'(frame_ptr_q - head_q) > 3'(in_frame_q)
      && !out_valid_q);
  cov_reset_output_pending :
  cover property (released_q && !rst_ni && out_valid_q);
  cov_reset_mid_write :
  cover property (released_q && !rst_ni && (have_addr_q || have_data_q));

endmodule

bind kvr_top kvr_cover u_cover (.*);
