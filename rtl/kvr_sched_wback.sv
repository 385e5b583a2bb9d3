// -----------------------------------------------------------------------------
// kvr_sched_wback.sv : write-back sequencer and write-order lists
// -----------------------------------------------------------------------------

module kvr_sched_wback #(
    parameter kvr_pkg::kvr_cfg_t Cfg = kvr_pkg::KvrDefaultCfg,
    parameter type wr_step_t = logic,
    localparam int unsigned PosWidth = kvr_pkg::pos_w(Cfg),
    localparam int unsigned LayerWidth = kvr_pkg::layer_w(Cfg),
    localparam int unsigned IterWidth = kvr_pkg::iter_w(Cfg),
    localparam int unsigned ZWidth = kvr_pkg::z_w(Cfg),
    localparam int unsigned SlotWidth = kvr_pkg::SlotWidth
) (
    input logic clk_i,
    input logic rst_ni,

    input logic               flush_i,
    input logic [ ZWidth-1:0] z_i,
    input logic               et_en_i,
    input logic [IterWidth:0] verdicts_i,

    input logic                  issue_i,
    input logic [ SlotWidth-1:0] issue_slot_i,
    input logic [  PosWidth-1:0] issue_pos_i,
    input logic [  PosWidth-1:0] issue_worder_i,
    input logic                  issue_first_i,
    input logic                  issue_last_i,
    input logic [LayerWidth-1:0] issue_layer_i,
    input logic [ IterWidth-1:0] issue_iter_i,
    input logic                  issue_iter_last_i,
    input logic                  issue_perm_ok_i,

    output wr_step_t wr_step_o,

    output logic                 layer_start_o,
    output logic [SlotWidth-1:0] layer_start_slot_o,
    output logic [          1:0] layer_start_way_o,
    output logic                 layer_start_iter_last_o,

    output logic idle_o
);

  localparam int unsigned Slots = kvr_pkg::Slots;
  localparam int unsigned Degree = Cfg.MaxDegree;
  localparam int unsigned ListDepth = Slots * Degree;
  localparam int unsigned ListAddrWidth = $clog2(ListDepth);
  localparam int unsigned OrderDepth = 4;
  localparam int unsigned OrderPtrWidth = 2;
  localparam int unsigned AgeWidth = 3;

  // The first write step may enter W0 in the finalize cycle, six cycles after
  // the last read of the layer
  localparam int unsigned FinalizeDelay = 6;

  // ===========================================================================
  // Write-order lists
  // ===========================================================================

  logic                     list_re;
  logic [ListAddrWidth-1:0] list_raddr;
  logic [     PosWidth-1:0] list_rdata;

  // A register file replaces the flop list and its read multiplexer
  kvr_ram_1r1w #(
      .Depth     (ListDepth),
      .Width     (PosWidth),
      .ForceMacro(1'b1)
  ) u_list (
      .clk_i  (clk_i),
      .re_i   (list_re),
      .raddr_i(list_raddr),
      .rdata_o(list_rdata),
      .we_i   (issue_i),
      .waddr_i(ListAddrWidth'({issue_slot_i, issue_pos_i})),
      .wdata_i(issue_worder_i)
  );

  // ===========================================================================
  // Slot records
  // ===========================================================================

  logic [     Slots-1:0] ready_q;
  logic [  AgeWidth-1:0] age_q      [Slots];
  logic [  PosWidth-1:0] last_pos_q [Slots];
  logic                  perm_q     [Slots];
  logic [LayerWidth-1:0] layer_q    [Slots];
  logic [ IterWidth-1:0] iter_q     [Slots];
  logic                  iter_last_q[Slots];

  logic                  step_go;
  logic                  step_last;
  logic [ SlotWidth-1:0] head_slot;

  always_ff @(posedge clk_i) begin
    if (issue_i && issue_last_i) begin
      last_pos_q[issue_slot_i]  <= issue_pos_i;
      perm_q[issue_slot_i]      <= issue_perm_ok_i;
      layer_q[issue_slot_i]     <= issue_layer_i;
      iter_q[issue_slot_i]      <= issue_iter_i;
      iter_last_q[issue_slot_i] <= issue_iter_last_i;
    end
  end

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    logic finished;

    assign finished = issue_i && issue_last_i && (issue_slot_i == SlotWidth'(slot));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ready_q[slot] <= 1'b0;
        age_q[slot]   <= '0;
      end else if (flush_i) begin
        ready_q[slot] <= 1'b0;
        age_q[slot]   <= '0;
      end else if (finished) begin
        ready_q[slot] <= 1'b1;
        age_q[slot]   <= '0;
      end else begin
        if (step_go && step_last && (head_slot == SlotWidth'(slot))) begin
          ready_q[slot] <= 1'b0;
        end
        if (!(&age_q[slot])) begin
          age_q[slot] <= age_q[slot] + AgeWidth'(1);
        end
      end
    end
  end

  // ===========================================================================
  // Layer order
  // ===========================================================================

  logic [    SlotWidth-1:0] order_q       [OrderDepth];
  logic [OrderPtrWidth-1:0] head_q;
  logic [OrderPtrWidth-1:0] tail_q;
  logic [  OrderPtrWidth:0] order_count_q;
  logic                     push;
  logic                     pop;

  assign push = issue_i && issue_first_i;
  assign pop  = step_go && step_last;

  always_ff @(posedge clk_i) begin
    if (push) begin
      order_q[tail_q] <= issue_slot_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      tail_q        <= '0;
      order_count_q <= '0;
    end else if (flush_i) begin
      head_q        <= '0;
      tail_q        <= '0;
      order_count_q <= '0;
    end else begin
      if (push) begin
        tail_q <= tail_q + OrderPtrWidth'(1);
      end
      if (pop) begin
        head_q <= head_q + OrderPtrWidth'(1);
      end
      order_count_q <= order_count_q + (OrderPtrWidth + 1)'(push) - (OrderPtrWidth + 1)'(pop);
    end
  end

  assign head_slot = order_q[head_q];

  // ===========================================================================
  // Step sequencer
  // ===========================================================================

  logic                active_q;
  logic [PosWidth-1:0] step_q;
  logic [PosWidth-1:0] step;
  logic                head_ready;
  logic                et_hold;

  // With early termination a layer of iteration t+1 waits for the verdict
  // of iteration t before it writes anything
  assign et_hold = et_en_i && ((IterWidth + 1)'(iter_q[head_slot]) > verdicts_i);
  assign head_ready = (order_count_q != '0) && ready_q[head_slot] && !et_hold
      && (32'(age_q[head_slot]) >= FinalizeDelay - 1);
  assign step_go = !flush_i && (active_q || head_ready);
  assign step = active_q ? step_q : '0;
  assign step_last = step == last_pos_q[head_slot];
  assign list_re = step_go;
  assign list_raddr = ListAddrWidth'({head_slot, step});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      step_q   <= '0;
    end else if (flush_i) begin
      active_q <= 1'b0;
      step_q   <= '0;
    end else if (step_go) begin
      active_q <= !step_last;
      step_q   <= step + PosWidth'(1);
    end
  end

  assign layer_start_o           = step_go && !active_q;
  assign layer_start_slot_o      = head_slot;
  assign layer_start_way_o       = iter_q[head_slot][1:0];
  assign layer_start_iter_last_o = iter_last_q[head_slot];

  // ===========================================================================
  // Step register
  // ===========================================================================

  logic                  out_valid_q;
  logic [ SlotWidth-1:0] out_slot_q;
  logic [LayerWidth-1:0] out_layer_q;
  logic [  PosWidth-1:0] out_step_q;
  logic                  out_perm_q;
  logic                  out_first_q;
  logic                  out_last_q;
  logic [    ZWidth-1:0] out_z_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= step_go;
    end
  end

  always_ff @(posedge clk_i) begin
    out_slot_q  <= head_slot;
    out_layer_q <= layer_q[head_slot];
    out_step_q  <= step;
    out_perm_q  <= perm_q[head_slot];
    out_first_q <= !active_q;
    out_last_q  <= step_last;
    out_z_q     <= z_i;
  end

  // A layer whose write orders are not a permutation is written in read order
  always_comb begin
    wr_step_o       = '0;
    wr_step_o.valid = out_valid_q;
    wr_step_o.slot  = out_slot_q;
    wr_step_o.layer = out_layer_q;
    wr_step_o.pos   = out_perm_q ? list_rdata : out_step_q;
    wr_step_o.first = out_first_q;
    wr_step_o.last  = out_last_q;
    wr_step_o.z     = out_z_q;
  end

  assign idle_o = (order_count_q == '0) && !active_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); assert_order_no_overflow :
  assert property (push |-> 32'(order_count_q) < Slots || pop);
  assert_step_after_reads :
  assert property (active_q |-> ready_q[head_slot]);
  assert_flush_quiet :
  assert property (flush_i |-> !active_q);
  assert_no_read_during_write :
  assert property (issue_i |-> !(step_go && issue_slot_i == head_slot));

  // Layer order and step invariants of the formal proof
  assert_order_count :
  assert property (32'(order_count_q) <= Slots
                   && tail_q == head_q + OrderPtrWidth'(order_count_q));
  for (genvar entry = 0; entry < OrderDepth; entry++) begin : g_assert_order
    logic [SlotWidth-1:0] entry_slot;

    assign entry_slot = order_q[head_q+OrderPtrWidth'(entry)];

    // Only the newest layer in the order can still be reading
    assert_order_ready :
    assert property (32'(order_count_q) > entry + 1 |-> ready_q[entry_slot]);
    for (genvar other = 0; other < entry; other++) begin : g_other
      assert_order_distinct :
      assert property (32'(order_count_q) > entry
                       |-> entry_slot != order_q[head_q+OrderPtrWidth'(other)]);
    end
  end
  assert_active_step :
  assert property (active_q |-> order_count_q != '0 && step_q != '0
                   && step_q <= last_pos_q[head_slot]
                   && 32'(age_q[head_slot]) >= FinalizeDelay - 1);
  assert_step_register :
  assert property (out_valid_q |-> out_perm_q == perm_q[out_slot_q]
                   && out_last_q == (out_step_q == last_pos_q[out_slot_q]));
  assert_step_register_next :
  assert property (out_valid_q && !out_last_q
                   |-> active_q && head_slot == out_slot_q && step_q == out_step_q + PosWidth'(1));
  for (genvar slot = 0; slot < Slots; slot++) begin : g_assert_slot
    logic in_order;

    always_comb begin
      in_order = 1'b0;
      for (int entry = 0; entry < OrderDepth; entry++) begin
        if (32'(order_count_q) > entry
            && order_q[head_q+OrderPtrWidth'(entry)] == SlotWidth'(slot)) begin
          in_order = 1'b1;
        end
      end
    end

    assert_ready_in_order :
    assert property (ready_q[slot] |-> in_order);
    assert_last_step_out_of_order :
    assert property (out_valid_q && out_last_q && out_slot_q == SlotWidth'(slot) |-> !in_order);
  end
`endif

endmodule
