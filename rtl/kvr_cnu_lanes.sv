// -----------------------------------------------------------------------------
// kvr_cnu_lanes.sv : check-node datapath of all lanes
// -----------------------------------------------------------------------------

module kvr_cnu_lanes #(
    parameter kvr_pkg::kvr_cfg_t Cfg = kvr_pkg::KvrDefaultCfg,
    localparam int unsigned Lanes = Cfg.ZMax,
    localparam int unsigned AppWidth = Cfg.AppWidth,
    localparam int unsigned PosWidth = kvr_pkg::pos_w(Cfg),
    localparam int unsigned RecWidth = kvr_pkg::rec_w(Cfg),
    localparam int unsigned Terms = Cfg.WeightWidth / 2 + 1,
    localparam int unsigned SumWidth = Cfg.WeightWidth + AppWidth
) (
    input logic clk_i,
    input logic acc_clk_i,

    // Read side
    input  logic [   Lanes-1:0][RecWidth-1:0] rd_rec_i,
    input  logic [PosWidth-1:0]               rd_pos_i,
    input  logic [   Terms-1:0]               rd_one_i,
    input  logic [   Terms-1:0]               rd_two_i,
    input  logic [   Terms-1:0]               rd_neg_i,
    input  logic [SumWidth-1:0]               rd_bias_i,
    input  logic [   Lanes-1:0]               rd_sign_i,
    input  logic [   Lanes-1:0][AppWidth-1:0] app_i,
    input  logic                              acc_first_i,
    input  logic [PosWidth-1:0]               acc_pos_i,
    output logic [   Lanes-1:0][  AppWidth:0] v2c_o,
    output logic [   Lanes-1:0][  RecWidth:0] acc_next_o,
    output logic [   Lanes-1:0]               parity_o,

    // Write side
    input  logic [   Lanes-1:0][  RecWidth:0] wr_rec_i,
    input  logic [PosWidth-1:0]               wr_pos_i,
    input  logic [   Terms-1:0]               wr_one_i,
    input  logic [   Terms-1:0]               wr_two_i,
    input  logic [   Terms-1:0]               wr_neg_i,
    input  logic [SumWidth-1:0]               wr_bias_i,
    input  logic [   Lanes-1:0][  AppWidth:0] wr_v2c_i,
    output logic [   Lanes-1:0]               flip_o,
    output logic [   Lanes-1:0][AppWidth-1:0] app_o,
    output logic [   Lanes-1:0]               sign_o
);

  localparam int unsigned MinWidth = AppWidth - 1;
  localparam int unsigned MagWidth = Cfg.MagWidth;
  localparam int unsigned Frac = Cfg.WeightWidth - 1;

  typedef struct packed {
    logic [MinWidth-1:0] min1;
    logic [MinWidth-1:0] min2;
    logic [PosWidth-1:0] idx;
  } rec_t;

  typedef struct packed {
    logic sign;
    rec_t rec;
  } slot_rec_t;

  typedef struct packed {
    logic      parity;
    slot_rec_t state;
  } acc_t;

  // ===========================================================================
  // Lane arithmetic
  // ===========================================================================

  // Weighted C2V magnitude of one lane, clamped to 0..31. The sum wraps
  // modulo 2^SumWidth, which is exact because the true value fits, and its
  // sign bit marks a result below zero. The terms go through a carry-save
  // chain and one ripple adder, written out bit by bit, so synthesis does not
  // map a parallel-prefix adder per term. The chain fits the stage at 320 MHz.
  function automatic logic [MagWidth-1:0] weigh(
      input rec_t rec, input logic [PosWidth-1:0] pos, input logic [Terms-1:0] one,
      input logic [Terms-1:0] two, input logic [Terms-1:0] neg, input logic [SumWidth-1:0] bias);
    logic [MinWidth-1:0] mag;
    logic [AppWidth-1:0] pick;
    logic [SumWidth-1:0] term;
    logic [SumWidth-1:0] save;
    logic [SumWidth-1:0] carry;
    logic [SumWidth-1:0] sum;
    logic                ripple;

    mag   = rec.idx == pos ? rec.min2 : rec.min1;

    // Carry-save sum of bias and terms
    save  = bias;
    carry = '0;
    for (int k = 0; k < Terms; k++) begin
      pick  = ({AppWidth{one[k]}} & {1'b0, mag}) | ({AppWidth{two[k]}} & {mag, 1'b0});
      term  = SumWidth'(pick ^ {AppWidth{neg[k]}}) << (2 * k);
      sum   = save ^ carry ^ term;
      carry = ((save & carry) | (save & term) | (carry & term)) << 1;
      save  = sum;
    end

    // Carry resolve
    ripple = 1'b0;
    for (int b = 0; b < SumWidth; b++) begin
      sum[b] = save[b] ^ carry[b] ^ ripple;
      ripple = (save[b] & carry[b]) | (save[b] & ripple) | (carry[b] & ripple);
    end

    if (sum[SumWidth-1]) begin
      return '0;
    end else if (|sum[SumWidth-2:Frac+MagWidth]) begin
      return '1;
    end else begin
      return sum[Frac+:MagWidth];
    end
  endfunction

  // Adds or subtracts a C2V magnitude and saturates to the symmetric range.
  // Separate sum and difference with a select map to fewer cells than one
  // adder with an inverted operand and a carry-in.
  function automatic logic [AppWidth-1:0] add_sat(
      input logic [AppWidth-1:0] value, input logic subtract, input logic [MagWidth-1:0] mag);
    logic [AppWidth:0] wide;
    logic              above;
    logic              below;
    wide  = subtract ? {value[AppWidth-1], value} - (AppWidth + 1)'(mag) :
        {value[AppWidth-1], value} + (AppWidth + 1)'(mag);
    above = ~wide[AppWidth] & wide[AppWidth-1];
    below = wide[AppWidth] & (~wide[AppWidth-1] | ~|wide[AppWidth-2:0]);
    if (above) begin
      return {1'b0, {(AppWidth - 1) {1'b1}}};
    end else if (below) begin
      return {1'b1, {(AppWidth - 2) {1'b0}}, 1'b1};
    end else begin
      return wide[AppWidth-1:0];
    end
  endfunction

  // ===========================================================================
  // R3: old C2V magnitude
  // ===========================================================================

  logic [Lanes-1:0][MagWidth-1:0] c2v_mag_q;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Lanes; i++) begin
      c2v_mag_q[i] <= weigh(rd_rec_i[i], rd_pos_i, rd_one_i, rd_two_i, rd_neg_i, rd_bias_i);
    end
  end

  // ===========================================================================
  // R4: V2C subtraction
  // ===========================================================================

  logic [Lanes-1:0][AppWidth-1:0] v2c_q;
  logic [Lanes-1:0]               hard_q;

  // The sign memory is not read in iteration 0 and its data is not masked.
  // The weight is zero there, so the magnitude is zero and either sign gives
  // the same sum.
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Lanes; i++) begin
      v2c_q[i]  <= add_sat(app_i[i], ~rd_sign_i[i], c2v_mag_q[i]);
      hard_q[i] <= app_i[i][AppWidth-1];
    end
  end

  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      v2c_o[i] = {hard_q[i], v2c_q[i]};
    end
  end

  // ===========================================================================
  // R5: two-minimum update
  // ===========================================================================

  acc_t [Lanes-1:0] acc_q;
  acc_t [Lanes-1:0] acc_next;

  // The first edge of a layer (read position 0) starts from min1 = min2 = max
  // and idx = 0. It always takes min1, so forcing the compare and min2 covers
  // the start values, even for a magnitude equal to the maximum.
  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      logic [MinWidth-1:0] mag;
      logic                below_min1;
      logic                below_min2;

      mag         = v2c_q[i][AppWidth-1] ? MinWidth'(-v2c_q[i]) : v2c_q[i][MinWidth-1:0];
      below_min1  = acc_first_i | (mag < acc_q[i].state.rec.min1);
      below_min2  = mag < acc_q[i].state.rec.min2;

      acc_next[i] = acc_q[i];
      if (below_min1) begin
        acc_next[i].state.rec.min1 = mag;
        acc_next[i].state.rec.min2 = acc_q[i].state.rec.min1 | {MinWidth{acc_first_i}};
        acc_next[i].state.rec.idx  = acc_pos_i;
      end else if (below_min2) begin
        acc_next[i].state.rec.min2 = mag;
      end
      acc_next[i].state.sign = (acc_q[i].state.sign & ~acc_first_i) ^ v2c_q[i][AppWidth-1];
      acc_next[i].parity     = (acc_q[i].parity & ~acc_first_i) ^ hard_q[i];
    end
  end

  always_ff @(posedge acc_clk_i) begin
    acc_q <= acc_next;
  end

  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      acc_next_o[i] = acc_next[i].state;
      parity_o[i]   = acc_q[i].parity;
    end
  end

  // ===========================================================================
  // W1: new C2V magnitude
  // ===========================================================================

  slot_rec_t [Lanes-1:0]               wr_rec;
  logic      [Lanes-1:0][MagWidth-1:0] wr_mag_q;
  logic      [Lanes-1:0]               wr_sign_prod_q;

  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      wr_rec[i] = wr_rec_i[i];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Lanes; i++) begin
      wr_mag_q[i]       <= weigh(wr_rec[i].rec, wr_pos_i, wr_one_i, wr_two_i, wr_neg_i, wr_bias_i);
      wr_sign_prod_q[i] <= wr_rec[i].sign;
    end
  end

  // ===========================================================================
  // W2: APP update and flip
  // ===========================================================================

  logic [Lanes-1:0]               wr_sign;
  logic [Lanes-1:0][AppWidth-1:0] app_new;
  logic [Lanes-1:0][AppWidth-1:0] app_q;

  always_comb begin
    for (int i = 0; i < Lanes; i++) begin
      wr_sign[i] = wr_sign_prod_q[i] ^ wr_v2c_i[i][AppWidth-1];
      app_new[i] = add_sat(wr_v2c_i[i][AppWidth-1:0], wr_sign[i], wr_mag_q[i]);
      flip_o[i]  = app_new[i][AppWidth-1] ^ wr_v2c_i[i][AppWidth];
    end
  end

  always_ff @(posedge clk_i) begin
    app_q <= app_new;
  end

  assign app_o  = app_q;
  assign sign_o = wr_sign;

endmodule
