// -----------------------------------------------------------------------------
// kvr_sched_issue.sv : read issue, scoreboard and rotation state
// -----------------------------------------------------------------------------

module kvr_sched_issue #(
    parameter kvr_pkg::kvr_cfg_t Cfg = kvr_pkg::KvrDefaultCfg,
    parameter type rd_edge_t = logic,
    parameter type wb_t = logic,
    localparam int unsigned ColWidth = kvr_pkg::col_w(Cfg),
    localparam int unsigned ShiftWidth = kvr_pkg::shift_w(Cfg),
    localparam int unsigned PosWidth = kvr_pkg::pos_w(Cfg),
    localparam int unsigned LayerWidth = kvr_pkg::layer_w(Cfg),
    localparam int unsigned IterWidth = kvr_pkg::iter_w(Cfg),
    localparam int unsigned ZWidth = kvr_pkg::z_w(Cfg),
    localparam int unsigned SlotWidth = kvr_pkg::SlotWidth
) (
    input logic clk_i,
    input logic rst_ni,

    input logic               start_i,
    input logic               run_i,
    input logic               discard_i,
    input logic [ ZWidth-1:0] z_i,
    input logic               et_en_i,
    input logic [IterWidth:0] verdicts_i,

    input  logic                  ent_valid_i,
    input  logic [  ColWidth-1:0] ent_col_i,
    input  logic [ShiftWidth-1:0] ent_shift_i,
    input  logic [  PosWidth-1:0] ent_worder_i,
    input  logic [  PosWidth-1:0] ent_pos_i,
    input  logic                  ent_first_i,
    input  logic                  ent_last_i,
    input  logic [LayerWidth-1:0] ent_layer_i,
    input  logic [ IterWidth-1:0] ent_iter_i,
    output logic                  ent_pop_o,

    input logic wt_rdy_i,
    // The write-back data is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input wb_t  wb_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                fin_req_i,
    input logic [ColWidth-1:0] fin_col_i,
    input logic                fin_last_i,
    input logic                clear_i,
    input logic [ColWidth-1:0] clear_col_i,

    output rd_edge_t rd_edge_o,

    output logic                 issue_o,
    output logic [SlotWidth-1:0] issue_slot_o,
    output logic                 perm_ok_o,
    output logic                 prof_err_o,
    output logic                 idle_o
);

  localparam int unsigned Cols = Cfg.MaxCols;
  localparam int unsigned Slots = kvr_pkg::Slots;
  localparam int unsigned Degree = Cfg.MaxDegree;

  // ===========================================================================
  // Layer slots
  // ===========================================================================

  logic [    Slots-1:0] free_q;
  logic [SlotWidth-1:0] cur_slot_q;
  logic [SlotWidth-1:0] alloc_slot;
  logic                 alloc_ok;
  logic [SlotWidth-1:0] slot_sel;

  always_comb begin
    alloc_slot = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (free_q[slot]) begin
        alloc_slot = SlotWidth'(slot);
      end
    end
  end

  assign alloc_ok = |free_q;
  assign slot_sel = ent_first_i ? alloc_slot : cur_slot_q;

  // ===========================================================================
  // Per-layer storage order
  // ===========================================================================

  // Layers from MaxLayers - 1 on share the old record and the sign memory
  // entries of that layer. A repeated column lets the next visit of its layer
  // pass the scoreboard before the visit ahead of it has written every sign.
  // A layer numbered like the one before it in the same iteration, and every
  // layer after a profile error found here, therefore starts only once every
  // slot is free, so it never reads an entry that an older layer still writes.
  logic                  prev_valid_q;
  logic [LayerWidth-1:0] prev_layer_q;
  logic [ IterWidth-1:0] prev_iter_q;
  logic                  layer_shared;
  logic                  err_q;
  logic                  store_stall;

  assign layer_shared = prev_valid_q && ent_layer_i == prev_layer_q && ent_iter_i == prev_iter_q;
  assign store_stall  = (layer_shared || err_q) && !(&free_q);

  // ===========================================================================
  // Scoreboard check
  // ===========================================================================

  logic [     Cols-1:0] pending_q;
  logic [SlotWidth-1:0] owner       [Cols];
  logic                 col_pending;
  logic                 col_written;
  logic                 own_column;
  logic                 col_stall;
  logic                 et_block;
  logic                 slot_stall;
  logic                 issue;

  assign col_pending = pending_q[ent_col_i];
  assign col_written = wb_i.valid && (wb_i.col == ent_col_i);
  assign own_column = col_pending && (owner[ent_col_i] == slot_sel);

  // A waiting read is released by the write-back of the same cycle, so its R0
  // falls right after the APP write and reads the new value.
  assign col_stall = col_pending && !own_column && !col_written;

  // With early termination no layer of iteration t+2 starts before the
  // verdict of iteration t
  assign et_block = et_en_i && ((IterWidth + 2)'(ent_iter_i) >= (IterWidth + 2)'(verdicts_i) + 2);
  assign slot_stall = ent_first_i && (!alloc_ok || et_block || store_stall);
  assign issue = run_i && !discard_i && ent_valid_i && wt_rdy_i && !col_stall && !slot_stall;

  assign ent_pop_o = issue;
  assign issue_o = issue;
  assign issue_slot_o = slot_sel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q  <= '0;
      free_q     <= '1;
      cur_slot_q <= '0;
    end else if (start_i || discard_i) begin
      pending_q <= '0;
      free_q    <= '1;
    end else begin
      if (wb_i.valid) begin
        pending_q[wb_i.col] <= 1'b0;
        // Free the slot at the last W3, not the last W0. A new layer in the
        // slot would otherwise see its own number on a column still waiting
        // for the old layer's write-back and take it as a repeated column.
        if (wb_i.last) begin
          free_q[wb_i.slot] <= 1'b1;
        end
      end
      if (issue) begin
        pending_q[ent_col_i] <= 1'b1;
        if (ent_first_i) begin
          free_q[alloc_slot] <= 1'b0;
          cur_slot_q         <= alloc_slot;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
      prev_layer_q <= '0;
      prev_iter_q  <= '0;
    end else if (start_i || discard_i) begin
      prev_valid_q <= 1'b0;
    end else if (issue && ent_first_i) begin
      prev_valid_q <= 1'b1;
      prev_layer_q <= ent_layer_i;
      prev_iter_q  <= ent_iter_i;
    end
  end

  assign idle_o = (&free_q) && (pending_q == '0);

  // ===========================================================================
  // Rotation state
  // ===========================================================================

  logic [ShiftWidth-1:0] rot       [Cols];
  logic [ShiftWidth-1:0] rot_wdata;
  logic [  ColWidth-1:0] rot_col;
  logic [ShiftWidth-1:0] rot_read;
  logic [ShiftWidth-1:0] rot_prev;
  logic [  ShiftWidth:0] rot_diff;
  logic [ShiftWidth-1:0] delta;
  logic [ShiftWidth-1:0] fin_delta;

  // A clear comes only between decodes, never with a write-back
  assign rot_wdata = clear_i ? '0 : wb_i.shift;

  // Owner and rotation of every column behind their own clock gates
  for (genvar col = 0; col < Cols; col++) begin : g_col
    logic                  owner_enable;
    logic                  owner_clk;
    logic [ SlotWidth-1:0] owner_q;
    logic                  rot_enable;
    logic                  rot_clk;
    logic [ShiftWidth-1:0] rot_q;

    assign owner_enable = issue && (ent_col_i == ColWidth'(col));
    assign rot_enable   = (clear_i && (clear_col_i == ColWidth'(col)))
        || (wb_i.valid && (wb_i.col == ColWidth'(col)));

    kvr_icg u_owner_gate (
        .clk_i    (clk_i),
        .en_i     (owner_enable),
        .test_en_i(1'b0),
        .clk_o    (owner_clk)
    );

    always_ff @(posedge owner_clk) begin
      owner_q <= slot_sel;
    end

    kvr_icg u_rot_gate (
        .clk_i    (clk_i),
        .en_i     (rot_enable),
        .test_en_i(1'b0),
        .clk_o    (rot_clk)
    );

    always_ff @(posedge rot_clk) begin
      rot_q <= rot_wdata;
    end

    assign owner[col] = owner_q;
    assign rot[col]   = rot_q;
  end

  // Decode and final pass share one read, since they never overlap
  assign rot_col = fin_req_i ? fin_col_i : ent_col_i;
  assign rot_read = rot[rot_col];
  assign rot_prev = col_written ? wb_i.shift : rot_read;
  assign rot_diff = {1'b0, ent_shift_i} - {1'b0, rot_prev};
  assign delta     = rot_diff[ShiftWidth] ? ShiftWidth'(rot_diff + ZWidth'(z_i))
                                          : rot_diff[ShiftWidth-1:0];
  assign fin_delta = (rot_read == '0) ? '0 : ShiftWidth'(z_i - ZWidth'(rot_read));

  // ===========================================================================
  // Write order check
  // ===========================================================================

  logic [  Degree-1:0] seen_q;
  logic                dup_q;
  logic [PosWidth-1:0] max_q;
  logic                dup_now;
  logic [PosWidth-1:0] max_now;

  assign dup_now   = !ent_first_i && (dup_q || seen_q[ent_worder_i]);
  assign max_now   = (ent_first_i || ent_worder_i > max_q) ? ent_worder_i : max_q;
  assign perm_ok_o = !dup_now && (max_now <= ent_pos_i);

  always_ff @(posedge clk_i) begin
    if (issue) begin
      dup_q <= dup_now;
      max_q <= max_now;
      if (ent_first_i) begin
        seen_q <= '0;
      end
      seen_q[ent_worder_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= 1'b0;
    end else if (start_i) begin
      err_q <= 1'b0;
    end else if (issue && (own_column || (ent_last_i && !perm_ok_o))) begin
      err_q <= 1'b1;
    end
  end

  assign prof_err_o = err_q;

  // ===========================================================================
  // Read register
  // ===========================================================================

  logic     rd_valid_q;
  rd_edge_t rd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= issue || fin_req_i;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_q <= '0;
    if (fin_req_i) begin
      rd_q.fin   <= 1'b1;
      rd_q.col   <= fin_col_i;
      rd_q.delta <= fin_delta;
      rd_q.last  <= fin_last_i;
    end else begin
      rd_q.slot  <= slot_sel;
      rd_q.layer <= ent_layer_i;
      rd_q.pos   <= ent_pos_i;
      rd_q.first <= ent_first_i;
      rd_q.last  <= ent_last_i;
      rd_q.iter0 <= ent_iter_i == '0;
      rd_q.col   <= ent_col_i;
      rd_q.shift <= ent_shift_i;
      rd_q.delta <= delta;
    end
    rd_q.z <= z_i;
  end

  always_comb begin
    rd_edge_o       = rd_q;
    rd_edge_o.valid = rd_valid_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); assert_fin_alone :
  assert property (fin_req_i |-> !run_i);
  assert_clear_not_decoding :
  assert property (clear_i |-> !run_i && !wb_i.valid);
  assert_issue_slot_owned :
  assert property (issue && !ent_first_i |-> !free_q[cur_slot_q]);
  assert_free_slot_unused :
  assert property (wb_i.valid && wb_i.last |-> !free_q[wb_i.slot]);
  assert_no_stale_owner :
  assert property (issue && ent_first_i |-> !own_column);
  assert_iter_order :
  assert property (issue |-> !et_en_i || (IterWidth + 2)'(ent_iter_i) <= (IterWidth + 2)'(verdicts_i) + 1
                   || !ent_first_i);

  // Scoreboard invariants of the formal proof
  for (genvar col = 0; col < Cols; col++) begin : g_assert_col
    assert_pending_owner_held :
    assert property (pending_q[col] |-> 32'(owner[col]) < Slots && !free_q[owner[col]]);
  end
  assert_read_pending :
  assert property (rd_valid_q && !rd_q.fin |-> pending_q[rd_q.col] && owner[rd_q.col] == rd_q.slot
                   && rd_q.slot == cur_slot_q && !free_q[cur_slot_q]);
`endif

endmodule
