// -----------------------------------------------------------------------------
// kvr_bps_metric_pol.sv : rotation and distances of one polarization
// -----------------------------------------------------------------------------

module kvr_bps_metric_pol
  import kvr_bps_pkg::*;
#(
    parameter  kvr_bps_cfg_t Cfg         = KvrBpsDefaultCfg,
    localparam int unsigned  SampleWidth = Cfg.SampleWidth,
    localparam int unsigned  Phases      = Cfg.PhasesPerCycle,
    localparam int unsigned  DistWidth   = Cfg.DistWidth
) (
    input  logic                                         clk_i,
    input  logic signed [SampleWidth-1:0]                x_i,
    input  logic signed [SampleWidth-1:0]                y_i,
    input  logic signed [  CoefWidth-1:0]                cos_i,
    input  logic signed [  CoefWidth-1:0]                sin_i,
    output logic        [     Phases-1:0][DistWidth-1:0] dist_o
);

  localparam int unsigned RotWidth    = rot_w(Cfg);
  localparam int unsigned GridShift   = grid_shift(Cfg);
  localparam int unsigned ErrWidth    = GridShift;
  localparam int unsigned SquareWidth = 2 * ErrWidth;
  localparam int unsigned DistShift   = dist_shift(Cfg);
  localparam int unsigned ScaledWidth = SquareWidth - DistShift;
  localparam int unsigned ProdWidth   = SampleWidth + CoefWidth;
  localparam int unsigned CoarseWidth = ProdWidth + 1;
  localparam int unsigned FineWidth   = RotWidth + CoefWidth + 1;
  localparam int unsigned CsdDigits   = CoefWidth + 1;

  typedef logic signed [   RotWidth-1:0] rot_t;
  typedef logic signed [CoarseWidth-1:0] coarse_t;
  typedef logic signed [  FineWidth-1:0] fine_t;
  typedef logic        [   ErrWidth-1:0] err_t;

  localparam coarse_t CoarseRound = coarse_t'(1 << (CoefFrac - 1));
  localparam fine_t   FineRound   = fine_t'(1 << (CoefFrac - 1));

  // Outer grid levels sit at +-56S, so beyond +-64S the error is clamped
  localparam rot_t GridEdge = rot_t'(1 << (GridShift + 2));
  localparam err_t HalfStep = err_t'(1 << (GridShift - 1));

  // Signed digits of a constant, fewest nonzero (non-adjacent form)
  typedef struct packed {
    logic [CsdDigits-1:0] plus;
    logic [CsdDigits-1:0] minus;
  } csd_t;

  function automatic csd_t csd(int value);
    csd_t digits;
    int   rest;
    digits = '0;
    rest   = (value < 0) ? -value : value;
    for (int unsigned place = 0; place < CsdDigits; place++) begin
      if (rest[1:0] == 2'b11) begin
        digits.minus[place] = 1'b1;
        rest = rest + 1;
      end else if (rest[0]) begin
        digits.plus[place] = 1'b1;
        rest = rest - 1;
      end
      rest = rest >>> 1;
    end
    if (value < 0) begin
      digits = '{plus: digits.minus, minus: digits.plus};
    end
    return digits;
  endfunction

  // Distance to the nearest grid level, from the bits below the level spacing
  function automatic err_t grid_error(rot_t value);
    logic [GridShift-1:0] offset;
    offset = value[GridShift-1:0];
    if (value > GridEdge || value < -GridEdge) begin
      return HalfStep;
    end else if (offset[GridShift-1]) begin
      return err_t'(offset[GridShift-2:0]);
    end else begin
      return HalfStep - err_t'(offset[GridShift-2:0]);
    end
  endfunction

  // Squared grid error, a table in place of a multiplier per component
  typedef logic [SquareWidth-1:0] square_t;
  typedef square_t [2**ErrWidth-1:0] square_table_t;

  function automatic square_table_t square_table();
    square_table_t squares;
    for (int unsigned error = 0; error < 2 ** ErrWidth; error++) begin
      squares[error] = square_t'(error * error);
    end
    return squares;
  endfunction

  localparam square_table_t Squares = square_table();

  // ===========================================================================
  // Coarse rotation
  // ===========================================================================

  logic signed [ProdWidth-1:0] x_cos;
  logic signed [ProdWidth-1:0] y_sin;
  logic signed [ProdWidth-1:0] y_cos;
  logic signed [ProdWidth-1:0] x_sin;
  coarse_t                     coarse_x;
  coarse_t                     coarse_y;
  rot_t                        x1_q;
  rot_t                        y1_q;

  assign x_cos    = x_i * cos_i;
  assign y_sin    = y_i * sin_i;
  assign y_cos    = y_i * cos_i;
  assign x_sin    = x_i * sin_i;
  assign coarse_x = coarse_t'(x_cos) + coarse_t'(y_sin) + CoarseRound;
  assign coarse_y = coarse_t'(y_cos) - coarse_t'(x_sin) + CoarseRound;

  always_ff @(posedge clk_i) begin
    x1_q <= coarse_x[CoefFrac+:RotWidth];
    y1_q <= coarse_y[CoefFrac+:RotWidth];
  end

  // ===========================================================================
  // Fine rotations, grid errors and distances
  // ===========================================================================

  for (genvar phase = 0; phase < Phases; phase++) begin : g_phase
    localparam csd_t CosDigits = csd(int'(kvr_bps_trig_pkg::cos_coef(Cfg.TestPhases, phase)));
    localparam csd_t SinDigits = csd(int'(kvr_bps_trig_pkg::sin_coef(Cfg.TestPhases, phase)));

    fine_t                  fine_x;
    fine_t                  fine_y;
    err_t                   err_x;
    err_t                   err_y;
    logic [SquareWidth-1:0] square_sum;
    logic [ScaledWidth-1:0] scaled;

    // Constant multiplies as shift-and-add over the signed digits
    always_comb begin
      fine_x = FineRound;
      fine_y = FineRound;
      for (int unsigned place = 0; place < CsdDigits; place++) begin
        if (CosDigits.plus[place]) begin
          fine_x += fine_t'(x1_q) <<< place;
          fine_y += fine_t'(y1_q) <<< place;
        end
        if (CosDigits.minus[place]) begin
          fine_x -= fine_t'(x1_q) <<< place;
          fine_y -= fine_t'(y1_q) <<< place;
        end
        if (SinDigits.plus[place]) begin
          fine_x += fine_t'(y1_q) <<< place;
          fine_y -= fine_t'(x1_q) <<< place;
        end
        if (SinDigits.minus[place]) begin
          fine_x -= fine_t'(y1_q) <<< place;
          fine_y += fine_t'(x1_q) <<< place;
        end
      end
    end

    assign err_x      = grid_error(fine_x[CoefFrac+:RotWidth]);
    assign err_y      = grid_error(fine_y[CoefFrac+:RotWidth]);
    assign square_sum = Squares[err_x] + Squares[err_y];
    assign scaled     = ScaledWidth'(square_sum >> DistShift);

    // Only both errors at the clamp reach 2^D
    always_ff @(posedge clk_i) begin
      dist_o[phase] <= scaled[DistWidth] ? '1 : scaled[DistWidth-1:0];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  if (ScaledWidth != DistWidth + 1) begin : g_config_error
    $error("kvr_bps_metric_pol: squared error does not scale to DistWidth + 1 bits");
  end

`endif

endmodule
