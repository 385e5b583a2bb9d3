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
  localparam int unsigned GroupWidth  = ZWidth - FineWidth;
  localparam int unsigned GroupLanes  = 1 << FineWidth;
  localparam int unsigned Groups      = Lanes / GroupLanes;

  // Smallest number of base-3 digits, at least one, that reaches every value
  // below span
  function automatic int unsigned ternary_digits(int unsigned span);
    int unsigned digits;
    int unsigned reach;
    digits = 1;
    reach  = 3;
    while (reach < span) begin
      digits++;
      reach *= 3;
    end
    return digits;
  endfunction

  // Three-way levels. The wrap path has digits for half the groups only,
  // because its last step of WrapStep groups is folded into the merge.
  localparam int unsigned Ways         = 3;
  localparam int unsigned FineDigits   = ternary_digits(GroupLanes);
  localparam int unsigned DirectDigits = ternary_digits(Groups);
  localparam int unsigned WrapDigits   = ternary_digits(Groups / 2);
  localparam int unsigned WrapStep     = 3 ** WrapDigits;

  if (Lanes < 16 || (1 << ShiftWidth) != Lanes) begin : gen_bad_zmax
    $error("kvr_rot needs ZMax a power of two of at least 16");
  end

  typedef logic [Ways-1:0] way_t;

  // Cyclic rotation over all ZMax lanes: result[i] = value[(i + amount) mod ZMax]
  function automatic app_col_t rotate_down(app_col_t value, int unsigned amount);
    app_col_t result;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      result[lane] = value[(lane+amount)&(Lanes-1)];
    end
    return result;
  endfunction

  // One three-way level as and-or terms of one-hot selects
  function automatic app_col_t pick(app_col_t value, int unsigned step, way_t way);
    app_col_t result;
    result = '0;
    for (int unsigned digit = 0; digit < Ways; digit++) begin
      result |= rotate_down(value, digit * step) & {$bits(app_col_t) {way[digit]}};
    end
    return result;
  endfunction

  // One-hot base-3 digit of value at weight 3^level, by comparison only
  function automatic way_t ternary_way(int unsigned value, int unsigned level, int unsigned digits);
    int unsigned rest;
    int unsigned weight;
    int unsigned digit;
    rest  = value;
    digit = 0;
    for (int unsigned place = digits; place > level; place--) begin
      weight = 3 ** (place - 1);
      digit  = (rest >= 2 * weight) ? 2 : (rest >= weight) ? 1 : 0;
      rest   = rest - digit * weight;
    end
    return way_t'(1 << digit);
  endfunction

  // ===========================================================================
  // R1: input register and fine selects
  // ===========================================================================

  // Every shifter select is a flop of its own, so synthesis sees independent
  // select terms and maps each level to one and-or cell per bit (AO222 for a
  // three-way level).
  rot_req_t                  req_q;
  way_t     [FineDigits-1:0] fine_way_q;

  always_ff @(posedge clk_i) begin
    req_q <= req_i;
    for (int unsigned level = 0; level < FineDigits; level++) begin
      fine_way_q[level] <= ternary_way(int'(req_i.delta[FineWidth-1:0]), level, FineDigits);
    end
  end

  // ===========================================================================
  // R2: fine rotation, coarse selects and wrap boundary
  // ===========================================================================

  // The rotation by delta mod z is split as delta = 8q + f. The fine rotation
  // by f is common to both coarse paths, because z is a multiple of 8. The
  // direct path then rotates by 8q and the wrap path by 8q - z, both modulo
  // ZMax, and lane i takes the direct path when i + delta < z.
  app_col_t                    fine;
  app_col_t                    fine_q;
  logic     [ CoarseWidth-1:0] coarse_direct;
  logic     [ CoarseWidth-1:0] coarse_wrap;
  logic     [ CoarseWidth-1:0] wrap_rest;
  logic                        wrap_far;
  logic     [      ZWidth-1:0] split;
  logic     [  GroupWidth-1:0] split_group;
  logic     [   FineWidth-1:0] split_lane;
  way_t     [DirectDigits-1:0] direct_way_q;
  way_t     [  WrapDigits-1:0] wrap_way_q;
  logic                        wrap_far_q;
  logic                        wrap_near_q;
  logic     [      Groups-1:0] group_below_q;
  logic     [      Groups-1:0] group_at_q;
  logic     [  GroupLanes-1:0] lane_below_q;
  logic     [      Groups-1:0] group_not_below_q;
  logic     [      Groups-1:0] group_not_at_q;
  logic     [  GroupLanes-1:0] lane_not_below_q;

  always_comb begin
    fine = req_q.data;
    for (int unsigned level = 0; level < FineDigits; level++) begin
      fine = pick(fine, 3 ** level, fine_way_q[level]);
    end
  end

  assign coarse_direct = req_q.delta[ShiftWidth-1:FineWidth];
  assign coarse_wrap   = req_q.delta[ShiftWidth-1:FineWidth] - req_q.z[ShiftWidth-1:FineWidth];
  assign wrap_far      = int'(coarse_wrap) >= WrapStep;
  assign wrap_rest     = wrap_far ? coarse_wrap - CoarseWidth'(WrapStep) : coarse_wrap;
  assign split         = req_q.z - ZWidth'(req_q.delta);
  assign split_group   = split[ZWidth-1:FineWidth];
  assign split_lane    = split[FineWidth-1:0];

  // The wrap boundary z - delta is kept as group and lane compares in both
  // polarities, so every lane forms each merge select in one cell.
  always_ff @(posedge clk_i) begin
    fine_q      <= fine;
    wrap_far_q  <= wrap_far;
    wrap_near_q <= !wrap_far;
    for (int unsigned level = 0; level < DirectDigits; level++) begin
      direct_way_q[level] <= ternary_way(int'(coarse_direct), level, DirectDigits);
    end
    for (int unsigned level = 0; level < WrapDigits; level++) begin
      wrap_way_q[level] <= ternary_way(int'(wrap_rest), level, WrapDigits);
    end
    for (int unsigned group = 0; group < Groups; group++) begin
      group_below_q[group]     <= GroupWidth'(group) < split_group;
      group_at_q[group]        <= GroupWidth'(group) == split_group;
      group_not_below_q[group] <= GroupWidth'(group) >= split_group;
      group_not_at_q[group]    <= GroupWidth'(group) != split_group;
    end
    for (int unsigned lane = 0; lane < GroupLanes; lane++) begin
      lane_below_q[lane]     <= FineWidth'(lane) < split_lane;
      lane_not_below_q[lane] <= FineWidth'(lane) >= split_lane;
    end
  end

  // ===========================================================================
  // R3: coarse rotations and merge
  // ===========================================================================

  // The last wrap level is folded into the merge, so each output bit is one
  // three-term and-or of the direct path and the two wrap candidates.
  app_col_t             direct_col;
  app_col_t             wrap_near_col;
  app_col_t             wrap_far_col;
  logic     [Lanes-1:0] take_direct;
  logic     [Lanes-1:0] take_far;
  logic     [Lanes-1:0] take_near;
  app_col_t             merged;
  app_col_t             out_q;

  always_comb begin
    direct_col    = fine_q;
    wrap_near_col = fine_q;
    for (int unsigned level = 0; level < DirectDigits; level++) begin
      direct_col = pick(direct_col, GroupLanes * 3 ** level, direct_way_q[level]);
    end
    for (int unsigned level = 0; level < WrapDigits; level++) begin
      wrap_near_col = pick(wrap_near_col, GroupLanes * 3 ** level, wrap_way_q[level]);
    end
    wrap_far_col = rotate_down(wrap_near_col, GroupLanes * WrapStep);
  end

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      take_direct[lane] = group_below_q[lane>>FineWidth]
                        | group_at_q[lane>>FineWidth] & lane_below_q[lane&(GroupLanes-1)];
      take_far[lane]    = group_not_below_q[lane>>FineWidth] & wrap_far_q
                        & (group_not_at_q[lane>>FineWidth] | lane_not_below_q[lane&(GroupLanes-1)]);
      take_near[lane]   = group_not_below_q[lane>>FineWidth] & wrap_near_q
                        & (group_not_at_q[lane>>FineWidth] | lane_not_below_q[lane&(GroupLanes-1)]);
      merged[lane]      = direct_col[lane] & {Cfg.AppWidth{take_direct[lane]}}
                        | wrap_far_col[lane] & {Cfg.AppWidth{take_far[lane]}}
                        | wrap_near_col[lane] & {Cfg.AppWidth{take_near[lane]}};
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
