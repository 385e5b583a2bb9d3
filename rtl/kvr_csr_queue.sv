// -----------------------------------------------------------------------------
// kvr_csr_queue.sv : job queue and offer to ingest
// -----------------------------------------------------------------------------

module kvr_csr_queue
  import kvr_pkg::*;
#(
    parameter  kvr_cfg_t    Cfg         = KvrDefaultCfg,
    parameter  type         frame_t     = logic,
    localparam int unsigned NumProfiles = Cfg.Profiles,
    localparam int unsigned FillWidth   = $clog2(Cfg.QueueDepth + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   submit_i,
    input  kvr_job_t               submit_job_i,
    input  logic                   retire_i,
    output logic                   retire_o,
    output logic [  FillWidth-1:0] count_o,
    output logic [NumProfiles-1:0] in_use_o,
    output logic                   job_valid_o,
    output frame_t                 job_o,
    input  logic                   job_ready_i,
    output logic [NumProfiles-1:0] offer_select_o,
    input  kvr_prof_t              offer_prof_i
);

  localparam int unsigned Depth    = Cfg.QueueDepth;
  localparam int unsigned PtrWidth = $clog2(Depth);

  localparam logic [FillWidth-1:0] FillFull = FillWidth'(Depth);

  // ===========================================================================
  // Entries and pointers
  // ===========================================================================

  kvr_job_t                 job_q     [Depth];
  logic     [    Depth-1:0] occupied_q;
  logic     [ PtrWidth-1:0] head_q;
  logic     [ PtrWidth-1:0] tail_q;
  logic     [ PtrWidth-1:0] offer_q;
  logic     [FillWidth-1:0] count_q;
  logic     [FillWidth-1:0] unsent_q;
  logic                     job_take;
  logic                     job_retire;

  assign job_take   = job_valid_o && job_ready_i;
  assign job_retire = retire_i && (count_q != '0);

  for (genvar i = 0; i < Depth; i++) begin : gen_job
    logic     job_clk;
    kvr_job_t entry_q;

    kvr_icg u_icg (
        .clk_i    (clk_i),
        .en_i     (submit_i && (tail_q == PtrWidth'(i))),
        .test_en_i(1'b0),
        .clk_o    (job_clk)
    );

    always_ff @(posedge job_clk) begin
      entry_q <= submit_job_i;
    end

    assign job_q[i] = entry_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupied_q <= '0;
      head_q     <= '0;
      tail_q     <= '0;
      offer_q    <= '0;
      count_q    <= '0;
      unsent_q   <= '0;
    end else begin
      if (submit_i) begin
        occupied_q[tail_q] <= 1'b1;
        tail_q             <= tail_q + 1'b1;
      end
      if (job_retire) begin
        occupied_q[head_q] <= 1'b0;
        head_q             <= head_q + 1'b1;
      end
      if (job_take) begin
        offer_q <= offer_q + 1'b1;
      end
      count_q  <= count_q + FillWidth'(submit_i) - FillWidth'(job_retire);
      unsent_q <= unsent_q + FillWidth'(submit_i) - FillWidth'(job_take);
    end
  end

  assign retire_o    = job_retire;
  assign count_o     = count_q;
  assign job_valid_o = unsent_q != '0;

  // ===========================================================================
  // In-use profiles
  // ===========================================================================

  always_comb begin
    in_use_o = '0;
    for (int i = 0; i < Depth; i++) begin
      if (occupied_q[i]) begin
        in_use_o[job_q[i].profile] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Offered job
  // ===========================================================================

  // The offered entry and its profile are kept one-hot, so both selects
  // start from a register rather than from a decoded pointer.
  logic [   PtrWidth-1:0] offer_next;
  logic [  ProfWidth-1:0] offer_prof;
  logic [      Depth-1:0] offer_entry_q;
  logic [NumProfiles-1:0] offer_prof_q;

  assign offer_next = offer_q + PtrWidth'(job_take);
  assign offer_prof = (submit_i && (tail_q == offer_next))
      ? submit_job_i.profile : job_q[offer_next].profile;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_entry_q <= Depth'(1);
      offer_prof_q  <= '0;
    end else begin
      offer_entry_q <= Depth'(1) << offer_next;
      offer_prof_q  <= NumProfiles'(1) << offer_prof;
    end
  end

  assign offer_select_o = offer_prof_q;

  always_comb begin
    job_o = '0;
    for (int i = 0; i < Depth; i++) begin
      if (offer_entry_q[i]) begin
        job_o.job = job_o.job | job_q[i];
      end
    end
    job_o.prof = offer_prof_i;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); assert_retire_nonempty :
  assert property (retire_i |-> count_q != '0);
  assert_queue_bounds :
  assert property (count_q <= FillFull && unsent_q <= count_q);
  assert_occupancy :
  assert property ($countones(occupied_q) == 32'(count_q));
  assert_job_hold :
  assert property (job_valid_o && !job_ready_i |=> job_valid_o && $stable(job_o));
`endif

endmodule
