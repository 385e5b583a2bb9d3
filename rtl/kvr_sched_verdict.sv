// -----------------------------------------------------------------------------
// kvr_sched_verdict.sv : per-iteration convergence verdict
// -----------------------------------------------------------------------------

module kvr_sched_verdict #(
    parameter kvr_pkg::kvr_cfg_t Cfg = kvr_pkg::KvrDefaultCfg,
    parameter type cnu_rpt_t = logic,
    localparam int unsigned IterWidth = kvr_pkg::iter_w(Cfg),
    localparam int unsigned SlotWidth = kvr_pkg::SlotWidth
) (
    input logic clk_i,
    input logic rst_ni,

    input logic start_i,
    input logic run_i,

    input logic                 chk_push_i,
    input logic [SlotWidth-1:0] chk_slot_i,
    input logic [          1:0] chk_way_i,
    input logic                 chk_iter_last_i,

    input logic                 flip_push_i,
    input logic [SlotWidth-1:0] flip_slot_i,
    input logic [          1:0] flip_way_i,
    input logic                 flip_iter_last_i,

    input cnu_rpt_t rpt_i,

    output logic                 verdict_valid_o,
    output logic [IterWidth-1:0] verdict_iter_o,
    output logic                 verdict_ok_o,
    output logic [  IterWidth:0] verdicts_o,
    output logic                 chk_empty_o
);

  // Reports of at most four iterations are ever outstanding, so the
  // accumulators are indexed by the iteration modulo four. Layer checks and
  // flip reports arrive in two separate orders and are matched to their
  // layers through two queues.
  localparam int unsigned Ways = 4;
  localparam int unsigned WayWidth = 2;
  localparam int unsigned ChkDepth = 4;
  localparam int unsigned ChkPtrWidth = 2;
  localparam int unsigned FlipDepth = 8;
  localparam int unsigned FlipPtrWidth = 3;

  typedef struct packed {
    logic [SlotWidth-1:0] slot;
    logic [WayWidth-1:0]  way;
    logic                 iter_last;
  } layer_rec_t;

  // ===========================================================================
  // Layer check queue
  // ===========================================================================

  layer_rec_t                   chk_queue_q [ChkDepth];
  logic       [ChkPtrWidth-1:0] chk_wr_q;
  logic       [ChkPtrWidth-1:0] chk_rd_q;
  logic       [  ChkPtrWidth:0] chk_count_q;
  layer_rec_t                   chk_head;
  logic                         chk_pop;

  assign chk_pop  = rpt_i.chk_valid;
  assign chk_head = chk_queue_q[chk_rd_q];

  always_ff @(posedge clk_i) begin
    if (chk_push_i) begin
      chk_queue_q[chk_wr_q] <= '{slot: chk_slot_i, way: chk_way_i, iter_last: chk_iter_last_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_wr_q    <= '0;
      chk_rd_q    <= '0;
      chk_count_q <= '0;
    end else begin
      if (chk_push_i) begin
        chk_wr_q <= chk_wr_q + ChkPtrWidth'(1);
      end
      if (chk_pop) begin
        chk_rd_q <= chk_rd_q + ChkPtrWidth'(1);
      end
      chk_count_q <= chk_count_q + (ChkPtrWidth + 1)'(chk_push_i) - (ChkPtrWidth + 1)'(chk_pop);
    end
  end

  assign chk_empty_o = chk_count_q == '0;

  // ===========================================================================
  // Write-back queue
  // ===========================================================================

  layer_rec_t                    flip_queue_q [FlipDepth];
  logic       [FlipPtrWidth-1:0] flip_wr_q;
  logic       [FlipPtrWidth-1:0] flip_rd_q;
  logic       [  FlipPtrWidth:0] flip_count_q;
  layer_rec_t                    flip_head;
  logic                          flip_pop;

  assign flip_pop  = rpt_i.flip_valid && rpt_i.flip_last;
  assign flip_head = flip_queue_q[flip_rd_q];

  always_ff @(posedge clk_i) begin
    if (flip_push_i) begin
      flip_queue_q[flip_wr_q] <= '{
          slot: flip_slot_i,
          way: flip_way_i,
          iter_last: flip_iter_last_i
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flip_wr_q    <= '0;
      flip_rd_q    <= '0;
      flip_count_q <= '0;
    end else begin
      if (flip_push_i) begin
        flip_wr_q <= flip_wr_q + FlipPtrWidth'(1);
      end
      if (flip_pop) begin
        flip_rd_q <= flip_rd_q + FlipPtrWidth'(1);
      end
      flip_count_q <= flip_count_q + (FlipPtrWidth + 1)'(flip_push_i)
          - (FlipPtrWidth + 1)'(flip_pop);
    end
  end

  // ===========================================================================
  // Accumulators
  // ===========================================================================

  logic [    Ways-1:0] chk_bad_q;
  logic [    Ways-1:0] chk_done_q;
  logic [    Ways-1:0] flip_bad_q;
  logic [    Ways-1:0] flip_done_q;
  logic [ IterWidth:0] verdicts_q;
  logic [WayWidth-1:0] way;
  logic                decide;

  assign way    = verdicts_q[WayWidth-1:0];
  assign decide = run_i && chk_done_q[way] && flip_done_q[way];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_bad_q   <= '0;
      chk_done_q  <= '0;
      flip_bad_q  <= '0;
      flip_done_q <= '0;
      verdicts_q  <= '0;
    end else if (start_i) begin
      chk_bad_q   <= '0;
      chk_done_q  <= '0;
      flip_bad_q  <= '0;
      flip_done_q <= '0;
      verdicts_q  <= '0;
    end else begin
      if (decide) begin
        chk_bad_q[way]   <= 1'b0;
        chk_done_q[way]  <= 1'b0;
        flip_bad_q[way]  <= 1'b0;
        flip_done_q[way] <= 1'b0;
        verdicts_q       <= verdicts_q + (IterWidth + 1)'(1);
      end
      if (rpt_i.chk_valid) begin
        if (!rpt_i.chk_ok) begin
          chk_bad_q[chk_head.way] <= 1'b1;
        end
        if (chk_head.iter_last) begin
          chk_done_q[chk_head.way] <= 1'b1;
        end
      end
      if (rpt_i.flip_valid) begin
        if (rpt_i.flip_any) begin
          flip_bad_q[flip_head.way] <= 1'b1;
        end
        if (rpt_i.flip_last && flip_head.iter_last) begin
          flip_done_q[flip_head.way] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Verdict register
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_valid_o <= 1'b0;
    end else begin
      verdict_valid_o <= decide && !start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (decide) begin
      verdict_iter_o <= IterWidth'(verdicts_q);
      verdict_ok_o   <= !chk_bad_q[way] && !flip_bad_q[way];
    end
  end

  assign verdicts_o = verdicts_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); assert_chk_expected :
  assert property (rpt_i.chk_valid |-> chk_count_q != '0);
  assert_chk_no_overflow :
  assert property (chk_push_i |-> 32'(chk_count_q) < ChkDepth || chk_pop);
  assert_chk_slot :
  assert property (rpt_i.chk_valid |-> rpt_i.chk_slot == chk_head.slot);
  assert_flip_expected :
  assert property (rpt_i.flip_valid |-> flip_count_q != '0);
  assert_flip_no_overflow :
  assert property (flip_push_i |-> 32'(flip_count_q) < FlipDepth || flip_pop);
  assert_flip_slot :
  assert property (rpt_i.flip_valid |-> rpt_i.flip_slot == flip_head.slot);
  assert_start_drained :
  assert property (start_i |-> chk_count_q == '0 && flip_count_q == '0);
`endif

endmodule
