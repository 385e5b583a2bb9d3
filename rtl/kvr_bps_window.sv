// -----------------------------------------------------------------------------
// kvr_bps_window.sv : window sums and raw phase estimates
// -----------------------------------------------------------------------------

module kvr_bps_window
  import kvr_bps_pkg::*;
#(
    parameter kvr_bps_cfg_t Cfg    = KvrBpsDefaultCfg,
    parameter type          dist_t = logic,
    parameter type          est_t  = logic
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  dist_t dist_i,
    output est_t  est_o
);

  localparam int unsigned PerCycle     = Cfg.PhasesPerCycle;
  localparam int unsigned DistWidth    = Cfg.DistWidth;
  localparam int unsigned Cycles       = slot_cycles(Cfg);
  localparam int unsigned CycleWidth   = cycle_w(Cfg);
  localparam int unsigned PhaseWidth   = phase_w(Cfg);
  localparam int unsigned LaneWidth    = $clog2(PerCycle);
  localparam int unsigned SumWidth     = sum_w(Cfg);
  localparam int unsigned Slots        = hist_slots(Cfg);
  localparam int unsigned SlotWidth    = $clog2(Slots);
  localparam int unsigned Rows         = Cycles * Slots;
  localparam int unsigned RowAddrWidth = $clog2(Rows);
  localparam int unsigned RowWidth     = 2 * PerCycle * DistWidth;
  localparam int unsigned Pols         = 2;

  // Cycles from the last distance beat of a slot to est_o.valid
  localparam int unsigned Latency      = 3;

  // Argmin levels before and after the register that follows the sum update
  localparam int unsigned HeadLevels   = (PerCycle >= 16) ? 2 : 1;
  localparam int unsigned HeadCands    = PerCycle >> HeadLevels;
  localparam int unsigned TailLevels   = LaneWidth - HeadLevels;

  localparam logic [CycleWidth-1:0] LastCycle = CycleWidth'(Cycles - 1);

  typedef type(dist_i.dist_x) dists_t;
  typedef type(est_o.ctl) ctl_t;
  typedef logic [SumWidth-1:0] sum_t;
  typedef sum_t [PerCycle-1:0] group_t;

  typedef struct packed {
    sum_t                  sum;
    logic [PhaseWidth-1:0] phase;
  } cand_t;

  // Ties go to the lower test phase, which is always the first operand
  function automatic cand_t first_min(cand_t low, cand_t high);
    return (high.sum < low.sum) ? high : low;
  endfunction

  // ===========================================================================
  // Distance history
  // ===========================================================================

  logic                    hist_re;
  logic [RowAddrWidth-1:0] hist_raddr;
  logic [    RowWidth-1:0] hist_rdata;
  logic                    hist_we;
  logic [RowAddrWidth-1:0] hist_waddr;
  logic [    RowWidth-1:0] hist_wdata;
  logic [   SlotWidth-1:0] slot_ptr_q;
  logic [   SlotWidth-1:0] retire_ptr;

  // Slot p - (2N + 1) never meets the row of slot p being written
  assign retire_ptr = slot_ptr_q - SlotWidth'({dist_i.slot.half_window, 1'b1});

  assign hist_we    = dist_i.valid;
  assign hist_waddr = {slot_ptr_q, dist_i.cycle};
  assign hist_wdata = {dist_i.dist_y, dist_i.dist_x};
  assign hist_re    = dist_i.valid && dist_i.slot.retire;
  assign hist_raddr = {retire_ptr, dist_i.cycle};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_ptr_q <= '0;
    end else if (dist_i.valid && dist_i.cycle == LastCycle) begin
      slot_ptr_q <= slot_ptr_q + 1'b1;
    end
  end

  kvr_ram_1r1w #(
      .Depth(Rows),
      .Width(RowWidth)
  ) u_history (
      .clk_i  (clk_i),
      .re_i   (hist_re),
      .raddr_i(hist_raddr),
      .rdata_o(hist_rdata),
      .we_i   (hist_we),
      .waddr_i(hist_waddr),
      .wdata_i(hist_wdata)
  );

  // ===========================================================================
  // Beat register
  // ===========================================================================

  logic                  beat_valid_q;
  logic [CycleWidth-1:0] beat_cycle_q;
  logic                  beat_first_q;
  logic                  beat_symbol_q;
  logic                  beat_retire_q;
  ctl_t                  beat_ctl_q;
  dists_t [Pols-1:0]     beat_dist_q;
  dists_t [Pols-1:0]     old_dist;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= dist_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    beat_cycle_q  <= dist_i.cycle;
    beat_first_q  <= dist_i.slot.first;
    beat_symbol_q <= dist_i.slot.sym_valid;
    beat_retire_q <= dist_i.slot.retire;
    beat_ctl_q    <= dist_i.slot.ctl;
    beat_dist_q   <= {dist_i.dist_y, dist_i.dist_x};
  end

  assign old_dist = hist_rdata;

  // ===========================================================================
  // Running sums
  // ===========================================================================

  // The sums form a ring of C groups that turns once per beat, which keeps the
  // group of the current cycle at the head. The head is read, updated and
  // written to the tail in one cycle. A group that comes round again C cycles
  // later (C = 2 included) therefore sees its new value without forwarding.
  group_t ring_q    [Pols][Cycles];
  group_t head_sum  [Pols];
  logic   ring_clk;

  always_comb begin
    for (int unsigned pol = 0; pol < Pols; pol++) begin
      for (int unsigned lane = 0; lane < PerCycle; lane++) begin
        head_sum[pol][lane] = beat_first_q ? '0 : ring_q[pol][0][lane];
        if (beat_symbol_q) begin
          head_sum[pol][lane] += SumWidth'(beat_dist_q[pol][lane]);
        end
        if (beat_retire_q) begin
          head_sum[pol][lane] -= SumWidth'(old_dist[pol][lane]);
        end
      end
    end
  end

  // One clock gate for the ring in place of a hold multiplexer per bit
  kvr_icg u_ring_gate (
      .clk_i    (clk_i),
      .en_i     (beat_valid_q),
      .test_en_i(1'b0),
      .clk_o    (ring_clk)
  );

  always_ff @(posedge ring_clk) begin
    for (int unsigned pol = 0; pol < Pols; pol++) begin
      for (int unsigned group = 0; group + 1 < Cycles; group++) begin
        ring_q[pol][group] <= ring_q[pol][group+1];
      end
      ring_q[pol][Cycles-1] <= head_sum[pol];
    end
  end

  // ===========================================================================
  // Argmin within the beat
  // ===========================================================================

  cand_t                 head_cands   [Pols][PerCycle];
  cand_t                 cand_q       [Pols][HeadCands];
  logic                  tail_valid_q;
  logic [CycleWidth-1:0] tail_cycle_q;
  ctl_t                  tail_ctl_q;

  always_comb begin
    for (int unsigned pol = 0; pol < Pols; pol++) begin
      for (int unsigned lane = 0; lane < PerCycle; lane++) begin
        head_cands[pol][lane] = '{
            sum:   head_sum[pol][lane],
            phase: {beat_cycle_q, LaneWidth'(lane)}
        };
      end
      for (int unsigned level = 0; level < HeadLevels; level++) begin
        for (int unsigned lane = 0; lane < (PerCycle >> (level + 1)); lane++) begin
          head_cands[pol][lane] = first_min(head_cands[pol][2*lane], head_cands[pol][2*lane+1]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_valid_q <= 1'b0;
    end else begin
      tail_valid_q <= beat_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    tail_cycle_q <= beat_cycle_q;
    tail_ctl_q   <= beat_ctl_q;
    for (int unsigned pol = 0; pol < Pols; pol++) begin
      for (int unsigned lane = 0; lane < HeadCands; lane++) begin
        cand_q[pol][lane] <= head_cands[pol][lane];
      end
    end
  end

  // ===========================================================================
  // Argmin across the slot
  // ===========================================================================

  cand_t                  tail_cands [Pols][HeadCands];
  cand_t                  slot_best  [Pols];
  cand_t                  best_q     [Pols];
  logic                   est_valid_q;
  logic [PhaseWidth-1:0]  est_test_q [Pols];
  ctl_t                   est_ctl_q;

  // Earlier beats hold lower test phases, so a later beat wins only when smaller
  always_comb begin
    for (int unsigned pol = 0; pol < Pols; pol++) begin
      tail_cands[pol] = cand_q[pol];
      for (int unsigned level = 0; level < TailLevels; level++) begin
        for (int unsigned lane = 0; lane < (HeadCands >> (level + 1)); lane++) begin
          tail_cands[pol][lane] = first_min(tail_cands[pol][2*lane], tail_cands[pol][2*lane+1]);
        end
      end
      slot_best[pol] = (tail_cycle_q == '0) ? tail_cands[pol][0]
                                            : first_min(best_q[pol], tail_cands[pol][0]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (tail_valid_q) begin
      best_q <= slot_best;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      est_valid_q <= 1'b0;
    end else begin
      est_valid_q <= tail_valid_q && tail_cycle_q == LastCycle && tail_ctl_q.emit;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned pol = 0; pol < Pols; pol++) begin
      est_test_q[pol] <= slot_best[pol].phase;
    end
    est_ctl_q <= tail_ctl_q;
  end

  always_comb begin
    est_o        = '0;
    est_o.valid  = est_valid_q;
    est_o.test_x = est_test_q[0];
    est_o.test_y = est_test_q[1];
    est_o.ctl    = est_ctl_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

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

  // Rows written by symbol slots of the current burst
  logic [Slots-1:0] row_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_live_q <= '0;
    end else if (dist_i.valid && dist_i.cycle == LastCycle) begin
      if (dist_i.slot.first) begin
        row_live_q <= '0;
      end
      row_live_q[slot_ptr_q] <= dist_i.slot.sym_valid;
    end
  end

  if (HeadLevels > LaneWidth || RowAddrWidth != SlotWidth + CycleWidth) begin : g_config_error
    $error("kvr_bps_window: PhasesPerCycle and TestPhases must be powers of two with G >= 4");
  end

  HalfWindowLegal :
  assert property (dist_i.valid |->
      dist_i.slot.half_window != '0 && 32'(dist_i.slot.half_window) <= Cfg.MaxHalfWindow)
  else $error("kvr_bps_window: half window %0d out of range", dist_i.slot.half_window);

  FirstNotRetire :
  assert property (dist_i.valid |-> !(dist_i.slot.first && dist_i.slot.retire))
  else $error("kvr_bps_window: slot both first and retiring");

  RetireRowWritten :
  assert property (hist_re |-> row_live_q[retire_ptr])
  else $error("kvr_bps_window: retire reads row of slot %0d not written in this burst", retire_ptr);

  FirstBeatAfterSlot :
  assert property (dist_i.valid && dist_i.cycle != '0 |->
      $past(dist_i.valid) && dist_i.cycle == $past(dist_i.cycle) + 1'b1)
  else $error("kvr_bps_window: beat of cycle %0d out of order", dist_i.cycle);

  BeatsContiguous :
  assert property (dist_i.valid && dist_i.cycle != LastCycle |=>
      dist_i.valid && dist_i.slot == $past(dist_i.slot))
  else $error("kvr_bps_window: beats of a slot not contiguous");

  EstimateLatency :
  assert property (dist_i.valid && dist_i.cycle == LastCycle && dist_i.slot.ctl.emit |->
      ##Latency est_o.valid && est_o.ctl == $past(dist_i.slot.ctl, Latency))
  else $error("kvr_bps_window: estimate not %0d cycles after the last beat", Latency);

  EstimateHasSlot :
  assert property (est_o.valid |-> past_valid &&
      $past(dist_i.valid && dist_i.cycle == LastCycle && dist_i.slot.ctl.emit, Latency))
  else $error("kvr_bps_window: estimate without an emitting slot");

  ValidKnown :
  assert property (!$isunknown(est_o.valid))
  else $error("kvr_bps_window: unknown estimate valid");

`endif

endmodule
