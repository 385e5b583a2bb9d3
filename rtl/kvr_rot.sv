// -----------------------------------------------------------------------------
// kvr_rot.sv : cyclic lane rotator for any legal Z
// -----------------------------------------------------------------------------

module kvr_rot #(
    parameter kvr_pkg::kvr_cfg_t Cfg       = kvr_pkg::KvrDefaultCfg,
    parameter type               rot_req_t = logic,
    parameter type               app_col_t = logic
) (
    input  logic     clk_i,
    input  rot_req_t req_i,
    output app_col_t data_o
);

  localparam int unsigned Lanes       = Cfg.ZMax;
  localparam int unsigned ShiftWidth  = kvr_pkg::shift_w(Cfg);
  localparam int unsigned ZWidth      = kvr_pkg::z_w(Cfg);
  localparam int unsigned FineWidth   = 3;
  localparam int unsigned CoarseWidth = ShiftWidth - FineWidth;

  if (Lanes < 16 || (1 << ShiftWidth) != Lanes) begin : gen_bad_zmax
    $error("kvr_rot needs ZMax a power of two of at least 16");
  end

  // Cyclic rotation over all ZMax lanes: result[i] = value[(i + amount) mod ZMax]
  function automatic app_col_t rotate_down(app_col_t value, int unsigned amount);
    app_col_t result;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      result[lane] = value[(lane+amount)&(Lanes-1)];
    end
    return result;
  endfunction

  // Level of a shifter as and-or terms of both select polarities
  function automatic app_col_t pick(app_col_t moved, app_col_t kept, logic move, logic keep);
    return (moved & {$bits(app_col_t) {move}}) | (kept & {$bits(app_col_t) {keep}});
  endfunction

  // ===========================================================================
  // Input register
  // ===========================================================================

  // Every shifter select is registered in both polarities. With a single
  // polarity, synthesis folds the levels into complex gates at about twice the
  // cell count, so the inverted copies must not be merged back.
  rot_req_t                 req_q;
  logic     [FineWidth-1:0] fine_keep_q;

  always_ff @(posedge clk_i) begin
    req_q       <= req_i;
    fine_keep_q <= ~req_i.delta[FineWidth-1:0];
  end

  // ===========================================================================
  // R2: fine rotation and shift amounts
  // ===========================================================================

  // The rotation by delta mod z is split as delta = 8q + r. Both shifters share
  // the fine rotation by r, because z is a multiple of 8. Shifter A then
  // rotates by 8q and shifter B by 8q - z, both modulo ZMax, and lane i takes
  // A when i + delta < z.
  app_col_t                   fine;
  app_col_t                   fine_q;
  logic     [CoarseWidth-1:0] coarse_a;
  logic     [CoarseWidth-1:0] coarse_b;
  logic     [     ZWidth-1:0] split;
  logic     [CoarseWidth-1:0] coarse_a_q;
  logic     [CoarseWidth-1:0] coarse_b_q;
  logic     [CoarseWidth-1:0] keep_a_q;
  logic     [CoarseWidth-1:0] keep_b_q;
  logic     [      Lanes-1:0] take_a_q;

  always_comb begin
    fine = req_q.data;
    for (int unsigned level = 0; level < FineWidth; level++) begin
      fine = pick(rotate_down(fine, 1 << level), fine, req_q.delta[level], fine_keep_q[level]);
    end
  end

  assign coarse_a = req_q.delta[ShiftWidth-1:FineWidth];
  assign coarse_b = req_q.delta[ShiftWidth-1:FineWidth] - req_q.z[ShiftWidth-1:FineWidth];
  assign split    = req_q.z - ZWidth'(req_q.delta);

  always_ff @(posedge clk_i) begin
    fine_q     <= fine;
    coarse_a_q <= coarse_a;
    coarse_b_q <= coarse_b;
    keep_a_q   <= ~coarse_a;
    keep_b_q   <= ~coarse_b;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      take_a_q[lane] <= ZWidth'(lane) < split;
    end
  end

  // ===========================================================================
  // R3: coarse rotations and merge
  // ===========================================================================

  app_col_t shift_a;
  app_col_t shift_b;
  app_col_t merged;
  app_col_t out_q;

  always_comb begin
    shift_a = fine_q;
    shift_b = fine_q;
    for (int unsigned level = 0; level < CoarseWidth; level++) begin
      shift_a = pick(rotate_down(shift_a, 8 << level), shift_a, coarse_a_q[level], keep_a_q[level]);
      shift_b = pick(rotate_down(shift_b, 8 << level), shift_b, coarse_b_q[level], keep_b_q[level]);
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      merged[lane] = take_a_q[lane] ? shift_a[lane] : shift_b[lane];
    end
  end

  always_ff @(posedge clk_i) begin
    out_q <= merged;
  end

  assign data_o = out_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  rot_req_t req_d1_q;
  rot_req_t req_d2_q;
  rot_req_t req_d3_q;

  always_ff @(posedge clk_i) begin
    req_d1_q <= req_i;
    req_d2_q <= req_d1_q;
    req_d3_q <= req_d2_q;
  end

  function automatic logic rotation_holds(rot_req_t request, app_col_t result);
    int unsigned source;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (lane < request.z) begin
        source = lane + int'(request.delta);
        if (source >= int'(request.z)) begin
          source = source - int'(request.z);
        end
        if (result[lane] != request.data[source]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic logic legal_request(logic [ShiftWidth-1:0] delta, logic [ZWidth-1:0] z);
    return int'(z) >= 16 && int'(z) <= Lanes && z[2:0] == 3'd0 && ZWidth'(delta) < z;
  endfunction

  // The first attempt starts at time zero, so the check begins once three
  // requests have passed through the pipeline.
  logic legal;
  logic rotation_ok;

  assign legal       = legal_request(req_d3_q.delta, req_d3_q.z);
  assign rotation_ok = rotation_holds(req_d3_q, data_o);

  a_rotation :
  assert property (@(posedge clk_i) ##3 (!legal || rotation_ok));
`endif

endmodule
