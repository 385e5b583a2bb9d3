// -----------------------------------------------------------------------------
// kvr_bps_metric.sv : test-phase distances of both polarizations
// -----------------------------------------------------------------------------

module kvr_bps_metric
  import kvr_bps_pkg::*;
#(
    parameter kvr_bps_cfg_t Cfg    = KvrBpsDefaultCfg,
    parameter type          slot_t = logic,
    parameter type          dist_t = logic
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  slot_t slot_i,
    output dist_t dist_o
);

  localparam int unsigned Phases     = Cfg.TestPhases;
  localparam int unsigned PerCycle   = Cfg.PhasesPerCycle;
  localparam int unsigned Cycles     = slot_cycles(Cfg);
  localparam int unsigned CycleWidth = cycle_w(Cfg);

  // Cycles from slot_i.valid to the first distance beat
  localparam int unsigned Latency    = 3;
  localparam int unsigned PolStages  = 2;

  localparam logic [CycleWidth-1:0] LastCycle = CycleWidth'(Cycles - 1);

  typedef type(slot_i.sym) sym_t;
  typedef type(slot_i.slot) slot_ctl_t;
  typedef type(dist_o.dist_x) dists_t;
  typedef logic signed [CoefWidth-1:0] coef_t;
  typedef logic [Cycles-1:0][CoefWidth-1:0] coef_table_t;

  // Coarse step of cycle c turns by (cG - B/2) steps, taken modulo 4B
  function automatic coef_table_t coarse_table(bit sine);
    coef_table_t table_value;
    int unsigned index;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      index = (cycle * PerCycle + 4 * Phases - Phases / 2) % (4 * Phases);
      table_value[cycle] = sine ? kvr_bps_trig_pkg::sin_coef(Phases, index)
                                : kvr_bps_trig_pkg::cos_coef(Phases, index);
    end
    return table_value;
  endfunction

  localparam coef_table_t CoarseCos = coarse_table(1'b0);
  localparam coef_table_t CoarseSin = coarse_table(1'b1);

  // ===========================================================================
  // Slot capture and cycle counter
  // ===========================================================================

  logic                  run_q;
  logic [CycleWidth-1:0] cycle_q;
  logic [CycleWidth-1:0] cycle_next;
  sym_t                  sym_q;
  slot_ctl_t             slot_q;
  coef_t                 cos_q;
  coef_t                 sin_q;

  assign cycle_next = slot_i.valid ? '0 : cycle_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q   <= 1'b0;
      cycle_q <= '0;
    end else if (slot_i.valid || run_q) begin
      run_q   <= slot_i.valid || cycle_q != LastCycle;
      cycle_q <= cycle_next;
    end
  end

  // Coefficients are looked up one cycle ahead so the multipliers start from flops
  always_ff @(posedge clk_i) begin
    if (slot_i.valid) begin
      sym_q  <= slot_i.sym;
      slot_q <= slot_i.slot;
    end
    cos_q <= coef_t'(CoarseCos[cycle_next]);
    sin_q <= coef_t'(CoarseSin[cycle_next]);
  end

  // ===========================================================================
  // Polarizations
  // ===========================================================================

  dists_t dist_x;
  dists_t dist_y;

  kvr_bps_metric_pol #(
      .Cfg(Cfg)
  ) u_pol_x (
      .clk_i (clk_i),
      .x_i   (sym_q.xi),
      .y_i   (sym_q.xq),
      .cos_i (cos_q),
      .sin_i (sin_q),
      .dist_o(dist_x)
  );

  kvr_bps_metric_pol #(
      .Cfg(Cfg)
  ) u_pol_y (
      .clk_i (clk_i),
      .x_i   (sym_q.yi),
      .y_i   (sym_q.yq),
      .cos_i (cos_q),
      .sin_i (sin_q),
      .dist_o(dist_y)
  );

  // ===========================================================================
  // Beat tags
  // ===========================================================================

  logic      [PolStages-1:0]                 tag_valid_q;
  logic      [PolStages-1:0][CycleWidth-1:0] tag_cycle_q;
  slot_ctl_t                                 tag_slot_q [PolStages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[PolStages-2:0], run_q};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_cycle_q   <= {tag_cycle_q[PolStages-2:0], cycle_q};
    tag_slot_q[0] <= slot_q;
    for (int unsigned stage = 1; stage < PolStages; stage++) begin
      tag_slot_q[stage] <= tag_slot_q[stage-1];
    end
  end

  always_comb begin
    dist_o        = '0;
    dist_o.valid  = tag_valid_q[PolStages-1];
    dist_o.cycle  = tag_cycle_q[PolStages-1];
    dist_o.slot   = tag_slot_q[PolStages-1];
    dist_o.dist_x = dist_x;
    dist_o.dist_y = dist_y;
  end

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

  if (Latency != PolStages + 1) begin : g_config_error
    $error("kvr_bps_metric: Latency does not match the polarization pipeline");
  end

  SlotSpacing :
  assert property (slot_i.valid |-> !run_q || cycle_q == LastCycle)
  else $error("kvr_bps_metric: slot start within %0d cycles of the previous one", Cycles);

  SlotLatency :
  assert property (slot_i.valid |-> ##Latency dist_o.valid && dist_o.cycle == '0)
  else $error("kvr_bps_metric: first beat not %0d cycles after the slot start", Latency);

  BeatHasSlot :
  assert property (dist_o.valid && dist_o.cycle == '0 |-> past_valid &&
      $past(slot_i.valid, Latency) && dist_o.slot == $past(slot_i.slot, Latency))
  else $error("kvr_bps_metric: first beat without its slot");

  BeatsContiguous :
  assert property (dist_o.valid && dist_o.cycle != LastCycle |=>
      dist_o.valid && dist_o.cycle == $past(dist_o.cycle) + 1'b1 &&
      dist_o.slot == $past(dist_o.slot))
  else $error("kvr_bps_metric: beats of a slot not contiguous");

  // Both rotation steps stay within W + 1 bits for any W-bit sample, so the
  // datapath drops the bits above them
  function automatic logic fits_rotation(logic [31:0] value);
    return value == '0 || value == '1;
  endfunction

  for (genvar phase = 0; phase < PerCycle; phase++) begin : g_assert_phase
    FineFits :
    assert property (tag_valid_q[0] |->
        fits_rotation(32'(u_pol_x.g_phase[phase].fine_x >>> (CoefFrac + Cfg.SampleWidth))) &&
        fits_rotation(32'(u_pol_x.g_phase[phase].fine_y >>> (CoefFrac + Cfg.SampleWidth))) &&
        fits_rotation(32'(u_pol_y.g_phase[phase].fine_x >>> (CoefFrac + Cfg.SampleWidth))) &&
        fits_rotation(32'(u_pol_y.g_phase[phase].fine_y >>> (CoefFrac + Cfg.SampleWidth))))
    else $error("kvr_bps_metric: fine rotation %0d leaves W + 1 bits", phase);
  end

  CoarseFits :
  assert property (run_q |->
      fits_rotation(32'(u_pol_x.coarse_x >>> (CoefFrac + Cfg.SampleWidth))) &&
      fits_rotation(32'(u_pol_x.coarse_y >>> (CoefFrac + Cfg.SampleWidth))) &&
      fits_rotation(32'(u_pol_y.coarse_x >>> (CoefFrac + Cfg.SampleWidth))) &&
      fits_rotation(32'(u_pol_y.coarse_y >>> (CoefFrac + Cfg.SampleWidth))))
  else $error("kvr_bps_metric: coarse rotation leaves W + 1 bits");

  ValidKnown :
  assert property (!$isunknown(dist_o.valid))
  else $error("kvr_bps_metric: unknown beat valid");

`endif

endmodule
