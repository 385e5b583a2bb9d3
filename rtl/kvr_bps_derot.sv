// -----------------------------------------------------------------------------
// kvr_bps_derot.sv : symbol store, derotation, pilot check and decisions
// -----------------------------------------------------------------------------

module kvr_bps_derot
  import kvr_bps_pkg::*;
#(
    parameter kvr_bps_cfg_t Cfg     = KvrBpsDefaultCfg,
    parameter type          slot_t  = logic,
    parameter type          phase_t = logic,
    parameter type          beat_t  = logic,
    parameter type          check_t = logic
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    // Only valid, sym and sym_valid of a slot matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_t  slot_i,
    // The emit and jump fields of the control are used upstream only
    input  phase_t phase_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic   beat_valid_o,
    output beat_t  beat_o,
    output check_t check_o
);

  localparam int unsigned Phases      = Cfg.TestPhases;
  localparam int unsigned SampleWidth = Cfg.SampleWidth;
  localparam int unsigned RotWidth    = rot_w(Cfg);
  localparam int unsigned PhaseWidth  = phase_w(Cfg);
  localparam int unsigned TurnWidth   = turn_w(Cfg);
  localparam int unsigned GridShift   = grid_shift(Cfg);
  localparam int unsigned SumWidth    = RotWidth + CoefFrac;
  localparam int unsigned SumShift    = GridShift + CoefFrac;
  localparam int unsigned SymWidth    = 4 * SampleWidth;
  localparam int unsigned Pols        = 2;

  localparam int unsigned StoreDepth     = store_depth(Cfg);
  localparam int unsigned StoreAddrWidth = $clog2(StoreDepth);
  localparam int unsigned FillWidth      = StoreAddrWidth + 1;
  localparam int unsigned OutDepth       = out_depth(Cfg);

  // A store of 2,048 bits or more is placed in a macro, because its flops
  // and read multiplexer would outweigh the rest of the unit.
  localparam bit          StoreMacro     = StoreDepth * SymWidth >= 2048;

  // Cycles from phase_i.valid to beat_valid_o
  localparam int unsigned Latency       = 3;
  localparam int unsigned LatencyBudget = 4;

  typedef logic signed [SampleWidth-1:0] sample_t;
  typedef logic signed [RotWidth-1:0] rot_t;
  typedef logic signed [CoefWidth-1:0] coef_t;
  typedef logic [CoefWidth-2:0] mag_t;
  typedef logic [Phases-1:0][CoefWidth-2:0] quarter_table_t;
  typedef logic [TurnWidth-1:0] turn_t;
  typedef logic [QuadWidth-1:0] quad_t;
  typedef logic [LevelWidth-1:0] level_t;
  typedef logic [FillWidth-1:0] ptr_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  typedef struct packed {
    logic       negative;
    logic       positive;
    logic [1:0] step;
  } decision_t;

  // Index 0 is the in-phase part and index 1 the quadrature part
  typedef sample_t [1:0] point_t;
  typedef sum_t [1:0] sum_point_t;
  typedef coef_t [1:0] coef_pair_t;
  typedef decision_t [1:0] decision_pair_t;

  localparam sample_t SampleMax = sample_t'(2 ** (SampleWidth - 1) - 1);
  localparam rot_t    RotMax    = rot_t'(SampleMax);
  localparam rot_t    RotMin    = -RotMax;
  localparam int      Half      = 2 ** (CoefFrac - 1);

  if (Latency > LatencyBudget) begin : g_bad_latency
    $error("kvr_bps_derot: latency %0d beyond its budget of %0d", Latency, LatencyBudget);
  end

  // ===========================================================================
  // Coefficient folding
  // ===========================================================================

  // First quarter turn of the package tables, COS[k] and SIN[k] for k < B
  function automatic quarter_table_t quarter_table(int unsigned offset);
    quarter_table_t entries;
    for (int unsigned k = 0; k < Phases; k++) begin
      entries[k] = mag_t'(kvr_bps_trig_pkg::cos_coef(Phases, k + offset));
    end
    return entries;
  endfunction

  localparam quarter_table_t CosQuarter = quarter_table(0);
  localparam quarter_table_t SinQuarter = quarter_table(3 * Phases);

  // COS and SIN of index k + mB from those of k, as index 0 (COS) and 1 (SIN)
  function automatic coef_pair_t fold(mag_t cos_mag, mag_t sin_mag, quad_t quarter);
    coef_t cos_coef;
    coef_t sin_coef;
    cos_coef = coef_t'(cos_mag);
    sin_coef = coef_t'(sin_mag);
    case (quarter)
      2'd0:    return {sin_coef, cos_coef};
      2'd1:    return {cos_coef, -sin_coef};
      2'd2:    return {-sin_coef, -cos_coef};
      default: return {-cos_coef, sin_coef};
    endcase
  endfunction

  function automatic bit fold_matches_table();
    coef_pair_t pair;
    for (int unsigned k = 0; k < 4 * Phases; k++) begin
      pair = fold(CosQuarter[k%Phases], SinQuarter[k%Phases], quad_t'(k / Phases));
      if (pair[0] != kvr_bps_trig_pkg::cos_coef(Phases, k)
          || pair[1] != kvr_bps_trig_pkg::sin_coef(Phases, k)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // The fold holds only while COS[k + B] = -SIN[k] and SIN[k + B] = COS[k]
  // for every entry, so elaboration stops on a table that breaks it.
  if (!fold_matches_table()) begin : g_bad_fold
    $fatal(1, "kvr_bps_derot: the cosine table does not fold into one quarter turn");
  end

  // ===========================================================================
  // Arithmetic
  // ===========================================================================

  // Full-precision a * ca + b * cb. The sum is formed modulo 2^SumWidth,
  // which is exact because the rotated value always fits RotWidth bits.
  function automatic sum_t rotate_part(sample_t a, coef_t ca, sample_t b, coef_t cb);
    return sum_t'(a) * sum_t'(ca) + sum_t'(b) * sum_t'(cb);
  endfunction

  function automatic rot_t round_part(sum_t value);
    sum_t rounded;
    rounded = value + sum_t'(Half);
    return rot_t'(rounded >>> CoefFrac);
  endfunction

  function automatic sample_t saturate(rot_t value);
    if (value > RotMax) begin
      return SampleMax;
    end else if (value < RotMin) begin
      return -SampleMax;
    end
    return sample_t'(value);
  endfunction

  // Quadrant of a point, with zero counted as positive
  function automatic quad_t quadrant(point_t point);
    return {point[1][SampleWidth-1], point[0][SampleWidth-1] ^ point[1][SampleWidth-1]};
  endfunction

  // Turns a point by -quarters quarter turns. Saturation keeps every negation
  // inside the sample range.
  function automatic point_t turn_back(point_t point, quad_t quarters);
    case (quarters)
      2'd0:    return {point[1], point[0]};
      2'd1:    return {-point[0], point[1]};
      2'd2:    return {-point[1], -point[0]};
      default: return {point[0], -point[1]};
    endcase
  endfunction

  // Sign and clipped step of a full-precision value. A boundary value is
  // decided toward zero and 0 as +8S.
  function automatic decision_t decide(sum_t value);
    logic      [SumWidth-1:0] offset;
    logic      [SumWidth-1:0] steps;
    decision_t                result;
    if (value < 0) begin
      offset = ~value;
    end else if (value == 0) begin
      offset = '0;
    end else begin
      offset = value - 1'b1;
    end
    steps           = offset >> SumShift;
    result.negative = value < 0;
    result.positive = value > 0;
    result.step     = (steps > 3) ? 2'd3 : steps[1:0];
    return result;
  endfunction

  // A negation keeps the step of a value and swaps its signs, so the decisions
  // are turned in place of the full-precision values to avoid wide negations.
  function automatic decision_t negate(decision_t decision);
    return '{negative: decision.positive, positive: decision.negative, step: decision.step};
  endfunction

  function automatic decision_pair_t turn_decisions(decision_pair_t pair, quad_t quarters);
    case (quarters)
      2'd0:    return {pair[1], pair[0]};
      2'd1:    return {negate(pair[0]), pair[1]};
      2'd2:    return {negate(pair[1]), negate(pair[0])};
      default: return {pair[0], negate(pair[1])};
    endcase
  endfunction

  // Level index j, 3 - step below zero and 4 + step otherwise
  function automatic level_t level(logic negative, logic [1:0] step);
    return negative ? {1'b0, ~step} : {1'b1, step};
  endfunction

  // ===========================================================================
  // Symbol store
  // ===========================================================================

  logic                      store_write;
  logic                      store_read;
  ptr_t                      write_ptr_q;
  ptr_t                      read_ptr_q;
  logic       [SymWidth-1:0] store_data;

  assign store_write = slot_i.valid && slot_i.slot.sym_valid;
  assign store_read  = phase_i.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      if (store_write) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (store_read) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
    end
  end

  kvr_ram_1r1w #(
      .Depth     (StoreDepth),
      .Width     (SymWidth),
      .ForceMacro(StoreMacro)
  ) u_store (
      .clk_i  (clk_i),
      .re_i   (store_read),
      .raddr_i(read_ptr_q[StoreAddrWidth-1:0]),
      .rdata_o(store_data),
      .we_i   (store_write),
      .waddr_i(write_ptr_q[StoreAddrWidth-1:0]),
      .wdata_i(slot_i.sym)
  );

  // ===========================================================================
  // Stage 1: store read and coefficients
  // ===========================================================================

  // Only the valid pipeline is reset. The valid bits of the staged phase
  // copies are left unused.
  logic       [2:0]      valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  phase_t                phase1_q;
  phase_t                phase2_q;
  /* verilator lint_on UNUSEDSIGNAL */
  turn_t      [Pols-1:0] turn_in;
  coef_pair_t [Pols-1:0] coef_q;

  assign turn_in[0] = phase_i.phase_x;
  assign turn_in[1] = phase_i.phase_y;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], phase_i.valid};
    end
  end

  for (genvar pol = 0; pol < Pols; pol++) begin : g_coef
    logic [PhaseWidth-1:0] fine;
    quad_t                 quarter;

    assign fine    = turn_in[pol][PhaseWidth-1:0];
    assign quarter = turn_in[pol][TurnWidth-1-:QuadWidth];

    always_ff @(posedge clk_i) begin
      coef_q[pol] <= fold(CosQuarter[fine], SinQuarter[fine], quarter);
    end
  end

  always_ff @(posedge clk_i) begin
    phase1_q <= phase_i;
  end

  // ===========================================================================
  // Stage 2: complex multiply
  // ===========================================================================

  point_t     [Pols-1:0] sym;
  sum_point_t [Pols-1:0] sum_q;

  assign sym[0][0] = sample_t'(store_data[0+:SampleWidth]);
  assign sym[0][1] = sample_t'(store_data[SampleWidth+:SampleWidth]);
  assign sym[1][0] = sample_t'(store_data[2*SampleWidth+:SampleWidth]);
  assign sym[1][1] = sample_t'(store_data[3*SampleWidth+:SampleWidth]);

  for (genvar pol = 0; pol < Pols; pol++) begin : g_rotate
    always_ff @(posedge clk_i) begin
      sum_q[pol][0] <= rotate_part(sym[pol][0], coef_q[pol][0], sym[pol][1], coef_q[pol][1]);
      sum_q[pol][1] <= rotate_part(sym[pol][1], coef_q[pol][0], sym[pol][0], -coef_q[pol][1]);
    end
  end

  always_ff @(posedge clk_i) begin
    phase2_q <= phase1_q;
  end

  // ===========================================================================
  // Stage 3: pilot check, quadrant offset and decisions
  // ===========================================================================

  // The new offset of a pilot is (qo - e) mod 4 both at acquisition and at a
  // slip, and it applies to the pilot itself.
  logic                           acquired_q;
  logic                           locked;
  logic                           pilot;
  quad_t          [Pols-1:0]      quad_q;
  quad_t          [Pols-1:0]      quad_next;
  quad_t          [Pols-1:0]      expected;
  quad_t          [Pols-1:0]      quarters;
  logic           [Pols-1:0]      slip;
  point_t         [Pols-1:0]      out_point;
  decision_pair_t [Pols-1:0]      out_decision;
  level_t         [Pols-1:0][1:0] out_level;
  turn_t          [Pols-1:0]      turn_mid;
  turn_t          [Pols-1:0]      turn_out;

  assign pilot       = phase2_q.ctl.pilot;
  assign locked      = acquired_q && !phase2_q.ctl.start;
  assign expected[0] = phase2_q.ctl.quad_x;
  assign expected[1] = phase2_q.ctl.quad_y;
  assign turn_mid[0] = phase2_q.phase_x;
  assign turn_mid[1] = phase2_q.phase_y;

  for (genvar pol = 0; pol < Pols; pol++) begin : g_decide
    point_t         point;
    decision_pair_t decision;
    quad_t          base;
    quad_t          target;

    // The pilot quadrant and the output symbol come from the rounded point,
    // while the levels are decided on the full-precision sums.
    assign point    = {saturate(round_part(sum_q[pol][1])), saturate(round_part(sum_q[pol][0]))};
    assign decision = {decide(sum_q[pol][1]), decide(sum_q[pol][0])};

    assign base   = phase2_q.ctl.start ? '0 : quad_q[pol];
    assign target = quadrant(point) - expected[pol];

    assign quad_next[pol] = pilot ? target : base;
    assign slip[pol]      = pilot && locked && (target != base);
    assign quarters[pol]  = (pilot && locked) ? target - base : '0;

    assign out_point[pol]    = turn_back(point, quad_next[pol]);
    assign out_decision[pol] = turn_decisions(decision, quad_next[pol]);
    for (genvar part = 0; part < 2; part++) begin : g_level
      assign out_level[pol][part] = level(out_decision[pol][part].negative,
                                          out_decision[pol][part].step);
    end

    assign turn_out[pol] = {
      turn_mid[pol][TurnWidth-1-:QuadWidth] + quad_next[pol], turn_mid[pol][TurnWidth-QuadWidth-1:0]
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acquired_q <= 1'b0;
      quad_q     <= '0;
    end else if (valid_q[1]) begin
      acquired_q <= locked || pilot;
      quad_q     <= quad_next;
    end
  end

  // ===========================================================================
  // Output registers
  // ===========================================================================

  beat_t  beat_q;
  check_t check_q;

  always_ff @(posedge clk_i) begin
    beat_q.sym.xi   <= out_point[0][0];
    beat_q.sym.xq   <= out_point[0][1];
    beat_q.sym.yi   <= out_point[1][0];
    beat_q.sym.yq   <= out_point[1][1];
    beat_q.level_xi <= out_level[0][0];
    beat_q.level_xq <= out_level[0][1];
    beat_q.level_yi <= out_level[1][0];
    beat_q.level_yq <= out_level[1][1];
    beat_q.phase_x  <= turn_out[0];
    beat_q.phase_y  <= turn_out[1];
    beat_q.start    <= phase2_q.ctl.start;
    beat_q.last     <= phase2_q.ctl.last;
    beat_q.pilot    <= pilot;
    beat_q.jump_x   <= phase2_q.jump_x;
    beat_q.jump_y   <= phase2_q.jump_y;
    beat_q.slip_x   <= slip[0];
    beat_q.slip_y   <= slip[1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q <= '0;
    end else if (valid_q[1] && pilot) begin
      check_q.pilot      <= 1'b1;
      check_q.slip_x     <= slip[0];
      check_q.slip_y     <= slip[1];
      check_q.quarters_x <= quarters[0];
      check_q.quarters_y <= quarters[1];
      check_q.index      <= phase2_q.ctl.index;
    end else begin
      check_q <= '0;
    end
  end

  assign beat_valid_o = valid_q[2];
  assign beat_o       = beat_q;
  assign check_o      = check_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  ptr_t fill;

  assign fill = write_ptr_q - read_ptr_q;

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

  assert_store_bound :
  assert property (32'(fill) <= OutDepth);

  assert_store_no_underflow :
  assert property (store_read |-> fill != '0);

  assert_phases_apart :
  assert property (phase_i.valid |=> !phase_i.valid);

  assert_one_beat_per_phase :
  assert property (beat_valid_o == (past_valid && $past(phase_i.valid, Latency)));

  assert_check_with_pilot_beat :
  assert property (check_o.pilot |-> beat_valid_o && beat_o.pilot);

  assert_pilot_beat_checked :
  assert property (beat_valid_o && beat_o.pilot |-> check_o.pilot);

  assert_check_quiet :
  assert property (!check_o.pilot |-> check_o == '0);

  assert_check_matches_beat :
  assert property (check_o.pilot |-> check_o.slip_x == beat_o.slip_x
                   && check_o.slip_y == beat_o.slip_y);

  assert_slip_quarters :
  assert property (check_o.pilot |-> check_o.slip_x == (check_o.quarters_x != '0)
                   && check_o.slip_y == (check_o.quarters_y != '0));

  assert_slip_at_pilot :
  assert property (beat_valid_o && (beat_o.slip_x || beat_o.slip_y) |-> beat_o.pilot);
`endif

endmodule
