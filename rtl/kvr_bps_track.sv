// -----------------------------------------------------------------------------
// kvr_bps_track.sv : phase unwrapping and jump flags
// -----------------------------------------------------------------------------

module kvr_bps_track
  import kvr_bps_pkg::*;
#(
    parameter kvr_bps_cfg_t Cfg     = KvrBpsDefaultCfg,
    parameter type          est_t   = logic,
    parameter type          phase_t = logic
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    input  est_t   est_i,
    output phase_t phase_o
);

  localparam int unsigned Phases     = Cfg.TestPhases;
  localparam int unsigned PhaseWidth = phase_w(Cfg);
  localparam int unsigned TurnWidth  = turn_w(Cfg);
  localparam int unsigned StepWidth  = (PhaseWidth > JumpWidth) ? PhaseWidth : JumpWidth;
  localparam int unsigned Pols       = 2;

  // Cycles from est_i.valid to phase_o.valid
  localparam int unsigned Latency       = 1;
  localparam int unsigned LatencyBudget = 2;

  typedef logic [PhaseWidth-1:0] test_t;
  typedef logic [TurnWidth-1:0] turn_t;

  if (Latency > LatencyBudget) begin : g_bad_latency
    $error("kvr_bps_track: latency %0d beyond its budget of %0d", Latency, LatencyBudget);
  end

  // ===========================================================================
  // Unwrapping
  // ===========================================================================

  // The wrapped step ((b - b_prev + B/2) mod B) - B/2 is the difference of
  // the two test indices read as a PhaseWidth-bit two's complement number.
  test_t [Pols-1:0]             test;
  test_t [Pols-1:0]             test_prev_q;
  turn_t [Pols-1:0]             turn_next;
  logic  [Pols-1:0]             jump_next;
  logic                         valid_q;
  turn_t [Pols-1:0]             turn_q;
  logic  [Pols-1:0]             jump_q;
  logic  [$bits(est_i.ctl)-1:0] ctl_q;

  assign test[0] = est_i.test_x;
  assign test[1] = est_i.test_y;

  for (genvar pol = 0; pol < Pols; pol++) begin : g_pol
    logic signed [PhaseWidth-1:0] step;
    test_t                        step_size;
    logic                         beyond;

    assign step      = $signed(test[pol] - test_prev_q[pol]);
    assign step_size = step[PhaseWidth-1] ? test_t'(-step) : test_t'(step);
    assign beyond    = StepWidth'(step_size) >= StepWidth'(est_i.ctl.jump);

    always_comb begin
      if (est_i.ctl.start) begin
        turn_next[pol] = turn_t'(test[pol]) - turn_t'(Phases / 2);
        jump_next[pol] = 1'b0;
      end else begin
        turn_next[pol] = turn_q[pol] + turn_t'(step);
        jump_next[pol] = (est_i.ctl.jump != '0) && beyond;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        test_prev_q[pol] <= '0;
      end else if (est_i.valid) begin
        test_prev_q[pol] <= test[pol];
      end
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  // The phase indices of the output double as the unwrapping state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      turn_q  <= '0;
    end else begin
      valid_q <= est_i.valid;
      if (est_i.valid) begin
        turn_q <= turn_next;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    jump_q <= jump_next;
    ctl_q  <= est_i.ctl;
  end

  assign phase_o.valid   = valid_q;
  assign phase_o.phase_x = turn_q[0];
  assign phase_o.phase_y = turn_q[1];
  assign phase_o.jump_x  = jump_q[0];
  assign phase_o.jump_y  = jump_q[1];
  assign phase_o.ctl     = ctl_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Edges since the release of reset, up to Latency. $past keeps its samples
  // through a reset, so a look-back of Latency edges counts only once
  // past_valid is set, when every sample that it reaches was taken after the
  // release.
  localparam int unsigned ReleasedWidth = $clog2(Latency + 1);

  logic [ReleasedWidth-1:0] released_q;
  logic                     past_valid;

  assign past_valid = released_q == ReleasedWidth'(Latency);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_q <= '0;
    end else if (!past_valid) begin
      released_q <= released_q + 1'b1;
    end
  end

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert_one_phase_per_estimate :
  assert property (phase_o.valid == (past_valid && $past(est_i.valid, Latency)));

  assert_estimates_apart :
  assert property (est_i.valid |=> !est_i.valid);

  assert_estimate_emits :
  assert property (est_i.valid |-> est_i.ctl.emit);

  assert_no_jump_at_start :
  assert property (phase_o.valid && phase_o.ctl.start |-> !phase_o.jump_x && !phase_o.jump_y);

  assert_no_jump_without_threshold :
  assert property (phase_o.valid && phase_o.ctl.jump == '0 |-> !phase_o.jump_x && !phase_o.jump_y);
`endif

endmodule
