// -----------------------------------------------------------------------------
// kvr_bps_ingest.sv : input stream, burst framing and slot issue
// -----------------------------------------------------------------------------

module kvr_bps_ingest
  import kvr_bps_pkg::*;
#(
    parameter kvr_bps_cfg_t Cfg       = KvrBpsDefaultCfg,
    parameter type          regs_t    = kvr_bps_regs_t,
    parameter type          in_stat_t = kvr_bps_in_stat_t,
    parameter type          slot_t    = logic
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [StreamWidth-1:0] s_axis_tdata_i,
    input  logic [InUserWidth-1:0] s_axis_tuser_i,
    input  logic                   s_axis_tvalid_i,
    output logic                   s_axis_tready_o,
    input  logic                   s_axis_tlast_i,
    input  regs_t                  regs_i,
    output in_stat_t               stat_o,
    output slot_t                  slot_o,
    input  logic                   credit_i
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned SampleWidth = Cfg.SampleWidth;
  localparam int unsigned SlotCycles  = slot_cycles(Cfg);
  localparam int unsigned GapWidth    = cycle_w(Cfg);
  localparam int unsigned CreditWidth = credit_w(Cfg);
  localparam int unsigned Credits     = out_depth(Cfg);
  localparam int unsigned LeadWidth   = HalfWidth + 1;
  localparam int unsigned Components  = 4;

  // Cycles from a beat transfer to its slot on slot_o
  localparam int unsigned Latency = 1;

  localparam logic [GapWidth-1:0] GapReload = GapWidth'(SlotCycles - 1);
  localparam logic [IndexWidth-1:0] IndexMax = '1;

  typedef enum logic [1:0] {
    StIdle,
    StOpen,
    StFlush
  } state_e;

  typedef logic signed [SampleWidth-1:0] sample_t;

  localparam logic signed [15:0] SampleMax = 16'((1 << (SampleWidth - 1)) - 1);
  localparam logic signed [15:0] SampleMin = -SampleMax - 16'sd1;

  function automatic sample_t saturate(logic signed [15:0] value);
    if (value > SampleMax) begin
      return sample_t'(SampleMax);
    end else if (value < SampleMin) begin
      return sample_t'(SampleMin);
    end
    return sample_t'(value);
  endfunction

  // ===========================================================================
  // Handshake and slot timing
  // ===========================================================================

  state_e                   state_q;
  state_e                   state_d;
  logic                     tready_q;
  logic   [CreditWidth-1:0] credits_q;
  logic   [CreditWidth-1:0] credits_d;
  logic   [   GapWidth-1:0] gap_q;
  logic   [   GapWidth-1:0] gap_d;
  logic   [  HalfWidth-1:0] flush_left_q;
  logic   [  HalfWidth-1:0] flush_count;
  logic                     hold_q;
  logic                     hold_d;
  logic                     hold_last_q;
  logic   [  HalfWidth-1:0] burst_half_q;
  logic   [PeriodWidth-1:0] burst_period_q;
  logic   [  JumpWidth-1:0] burst_jump_q;
  logic   [  HalfWidth-1:0] half_window;
  logic   [  JumpWidth-1:0] jump;

  logic                     start_mark;
  logic                     port_fire;
  logic                     hold_fill;
  logic                     beat_fire;
  logic                     held_issue;
  logic                     symbol_issue;
  logic                     symbol_last;
  logic                     new_burst;
  logic                     flush_issue;
  logic                     last_flush;
  logic                     issue;

  assign start_mark      = s_axis_tuser_i[0];
  assign s_axis_tready_o = tready_q;
  assign port_fire       = s_axis_tvalid_i && tready_q;

  // The ready is set a cycle ahead and cannot see the mark of the beat that
  // it takes. A start mark in an open burst is parked in the hold, its slot
  // becomes the first flush slot, and it issues in the slot after the flush.
  assign hold_fill    = port_fire && (state_q == StOpen) && start_mark;
  assign beat_fire    = port_fire && !hold_fill;
  assign held_issue   = hold_q && (state_q == StIdle) && (gap_q == '0) && (credits_q != '0);
  assign symbol_issue = beat_fire || held_issue;
  assign symbol_last  = held_issue ? hold_last_q : s_axis_tlast_i;
  assign new_burst    = symbol_issue && (state_q == StIdle);
  assign flush_issue  = hold_fill || ((state_q == StFlush) && (gap_q == '0));
  assign flush_count  = (state_q == StFlush) ? flush_left_q : burst_half_q;
  assign last_flush   = flush_issue && (flush_count == HalfWidth'(1));
  assign issue        = symbol_issue || flush_issue;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle: begin
        if (symbol_issue) begin
          state_d = symbol_last ? StFlush : StOpen;
        end
      end
      StOpen: begin
        if (hold_fill) begin
          state_d = last_flush ? StIdle : StFlush;
        end else if (beat_fire && s_axis_tlast_i) begin
          state_d = StFlush;
        end
      end
      StFlush: begin
        if (last_flush) begin
          state_d = StIdle;
        end
      end
      default: state_d = StIdle;
    endcase
  end

  assign credits_d = credits_q - CreditWidth'(symbol_issue) + CreditWidth'(credit_i);
  assign hold_d    = (hold_q && !held_issue) || hold_fill;

  always_comb begin
    gap_d = gap_q;
    if (issue) begin
      gap_d = GapReload;
    end else if (gap_q != '0) begin
      gap_d = gap_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      tready_q    <= 1'b0;
      credits_q   <= CreditWidth'(Credits);
      gap_q       <= '0;
      hold_q      <= 1'b0;
      hold_last_q <= 1'b0;
    end else begin
      state_q   <= state_d;
      tready_q  <= !hold_d && (state_d != StFlush) && (gap_d == '0) && (credits_d != '0);
      credits_q <= credits_d;
      gap_q     <= gap_d;
      hold_q    <= hold_d;
      if (hold_fill) begin
        hold_last_q <= s_axis_tlast_i;
      end
    end
  end

  // ===========================================================================
  // Burst registers
  // ===========================================================================

  // The CSR shows the live set except while a beat is held, so the ingest
  // keeps the fields that later slots of the burst need.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_half_q   <= '0;
      burst_period_q <= '0;
      burst_jump_q   <= '0;
    end else if (new_burst) begin
      burst_half_q   <= regs_i.half_window;
      burst_period_q <= regs_i.period;
      burst_jump_q   <= regs_i.jump;
    end
  end

  assign half_window = new_burst ? regs_i.half_window : burst_half_q;
  assign jump        = new_burst ? regs_i.jump : burst_jump_q;

  // ===========================================================================
  // Burst position
  // ===========================================================================

  logic [  SeedWidth-1:0] lfsr_x_q;
  logic [  SeedWidth-1:0] lfsr_y_q;
  logic [  LeadWidth-1:0] lead_q;
  logic [ IndexWidth-1:0] index_q;
  logic [PeriodWidth-1:0] pilot_phase_q;
  logic [PeriodWidth-1:0] pilot_phase_next;

  logic                   emit;
  logic                   centre_start;
  logic                   retire;
  logic                   pilot;

  // lead_q counts the slots of the burst and stops at 2N + 1, where retiring
  // begins. Every field below belongs to a slot after the first.
  assign emit         = !new_burst && (lead_q >= LeadWidth'(burst_half_q));
  assign centre_start = !new_burst && (lead_q == LeadWidth'(burst_half_q));
  assign retire       = !new_burst && (lead_q > {burst_half_q, 1'b0});
  assign pilot        = emit && (burst_period_q != '0) && (pilot_phase_q == '0);

  assign pilot_phase_next = pilot_phase_q + 1'b1;

  function automatic logic [SeedWidth-1:0] lfsr_step(logic [SeedWidth-1:0] state);
    return {state[SeedWidth-2:0], state[SeedWidth-1] ^ state[SeedWidth-2]};
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_left_q <= '0;
    end else if (flush_issue) begin
      flush_left_q <= flush_count - 1'b1;
    end else if (state_d == StFlush && state_q != StFlush) begin
      flush_left_q <= half_window;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_x_q      <= '0;
      lfsr_y_q      <= '0;
      lead_q        <= '0;
      index_q       <= '0;
      pilot_phase_q <= '0;
    end else if (new_burst) begin
      lfsr_x_q      <= regs_i.seed_x;
      lfsr_y_q      <= regs_i.seed_y;
      lead_q        <= LeadWidth'(1);
      index_q       <= '0;
      pilot_phase_q <= '0;
    end else if (issue) begin
      if (!retire) begin
        lead_q <= lead_q + 1'b1;
      end
      if (emit) begin
        if (index_q != IndexMax) begin
          index_q <= index_q + 1'b1;
        end
        pilot_phase_q <= (pilot_phase_next == burst_period_q) ? '0 : pilot_phase_next;
      end
      if (pilot) begin
        lfsr_x_q <= lfsr_step(lfsr_x_q);
        lfsr_y_q <= lfsr_step(lfsr_y_q);
      end
    end
  end

  // ===========================================================================
  // Slot output
  // ===========================================================================

  slot_t                    slot_q;
  logic                     slot_valid_q;
  sample_t [Components-1:0] sample;
  sample_t [Components-1:0] hold_sample_q;
  sample_t [Components-1:0] symbol;

  for (genvar i = 0; i < Components; i++) begin : g_sample
    assign sample[i] = saturate(s_axis_tdata_i[16*i+:16]);
  end

  always_ff @(posedge clk_i) begin
    if (hold_fill) begin
      hold_sample_q <= sample;
    end
  end

  assign symbol = held_issue ? hold_sample_q : sample;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= 1'b0;
    end else begin
      slot_valid_q <= issue;
    end
  end

  // Flush slots carry a zero symbol, which the units ignore. The valid bit
  // of this copy is replaced by the reset one.
  always_ff @(posedge clk_i) begin
    if (issue) begin
      slot_q.valid            <= 1'b1;
      slot_q.sym.xi           <= symbol_issue ? symbol[0] : '0;
      slot_q.sym.xq           <= symbol_issue ? symbol[1] : '0;
      slot_q.sym.yi           <= symbol_issue ? symbol[2] : '0;
      slot_q.sym.yq           <= symbol_issue ? symbol[3] : '0;
      slot_q.slot.sym_valid   <= symbol_issue;
      slot_q.slot.first       <= new_burst;
      slot_q.slot.retire      <= retire;
      slot_q.slot.half_window <= half_window;
      slot_q.slot.ctl.emit    <= emit;
      slot_q.slot.ctl.start   <= centre_start;
      slot_q.slot.ctl.last    <= last_flush;
      slot_q.slot.ctl.pilot   <= pilot;
      slot_q.slot.ctl.quad_x  <= lfsr_x_q[QuadWidth-1:0];
      slot_q.slot.ctl.quad_y  <= lfsr_y_q[QuadWidth-1:0];
      slot_q.slot.ctl.index   <= index_q;
      slot_q.slot.ctl.jump    <= jump;
    end
  end

  always_comb begin
    slot_o       = slot_q;
    slot_o.valid = slot_valid_q;
  end

  // ===========================================================================
  // Activity
  // ===========================================================================

  in_stat_t stat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_q <= '0;
    end else begin
      stat_q.burst   <= new_burst;
      stat_q.symbol  <= port_fire;
      stat_q.framing <= (beat_fire && state_q == StIdle && !start_mark) || hold_fill;
    end
  end

  // Busy tells the CSR to present its shadow, which holds the registers of
  // the cycle in which the held beat was transferred.
  always_comb begin
    stat_o      = stat_q;
    stat_o.busy = hold_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  a_no_ready_in_reset :
  assert property (!rst_ni |-> !s_axis_tready_o && !slot_o.valid);

  a_credit_bound :
  assert property (disable iff (!rst_ni) credits_q <= CreditWidth'(Credits));

  a_credit_no_wrap :
  assert property (disable iff (!rst_ni) !(credit_i && credits_q == CreditWidth'(Credits)));

  a_symbol_with_credit :
  assert property (disable iff (!rst_ni) symbol_issue |-> credits_q != '0);

  // The ready is a flop whose value was decided from the state alone
  a_ready_from_state :
  assert property (disable iff (!rst_ni) s_axis_tready_o |-> !hold_q && state_q != StFlush
      && gap_q == '0 && credits_q != '0);

  // No accepted beat and no slot start within C - 1 cycles of the previous
  a_slot_spacing :
  assert property (disable iff (!rst_ni) issue |=> !issue [* SlotCycles - 1]);

  a_beat_spacing :
  assert property (disable iff (!rst_ni) port_fire |=> !port_fire [* SlotCycles - 1]);

  a_slot_latency :
  assert property (disable iff (!rst_ni) issue |-> ##Latency slot_o.valid);

  a_open_start_held :
  assert property (disable iff (!rst_ni)
      port_fire && state_q == StOpen && start_mark |=> hold_q && state_q != StOpen);

  a_hold_fill_source :
  assert property (disable iff (!rst_ni) !hold_q ##1 hold_q |-> $past(
      port_fire && start_mark && state_q == StOpen
  ));

  a_hold_no_accept :
  assert property (disable iff (!rst_ni) hold_q |-> !s_axis_tready_o);

  a_held_after_flush :
  assert property (disable iff (!rst_ni)
      last_flush && hold_d ##SlotCycles credits_q != '0 |-> held_issue);

  a_held_issued_once :
  assert property (disable iff (!rst_ni) held_issue |=> !hold_q);

  a_hold_kept :
  assert property (disable iff (!rst_ni) hold_q && !held_issue |=> hold_q);

  a_flush_count :
  assert property (disable iff (!rst_ni) state_q == StFlush |-> flush_left_q != '0);

  a_half_window_range :
  assert property (disable iff (!rst_ni) new_burst |-> regs_i.half_window != '0
      && regs_i.half_window <= HalfWidth'(Cfg.MaxHalfWindow));

  // The CSR shadow holds the registers of the held beat until it issues
  a_regs_held :
  assert property (disable iff (!rst_ni) hold_q |-> $stable(regs_i));
`endif

endmodule
