// -----------------------------------------------------------------------------
// kvr_cnu.sv : check-node unit with compressed message memory
// -----------------------------------------------------------------------------

module kvr_cnu #(
    parameter kvr_pkg::kvr_cfg_t Cfg = kvr_pkg::KvrDefaultCfg,
    parameter type rd_edge_t = logic,
    parameter type wr_step_t = logic,
    parameter type wb_t = logic,
    parameter type cnu_rpt_t = logic,
    parameter type app_col_t = logic,
    parameter type wt_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    // The rotation delta of a read is for the rotator
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_edge_t rd_edge_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wt_t      rd_wt_i,
    input  app_col_t app_i,
    input  wr_step_t wr_step_i,
    input  wt_t      wr_wt_i,
    output wb_t      wb_o,
    output cnu_rpt_t rpt_o
);

  localparam int unsigned Lanes = Cfg.ZMax;
  localparam int unsigned AppWidth = Cfg.AppWidth;
  localparam int unsigned WeightWidth = Cfg.WeightWidth;
  localparam int unsigned OffsetWidth = Cfg.OffsetWidth;
  localparam int unsigned MaxDegree = Cfg.MaxDegree;
  localparam int unsigned MaxLayers = Cfg.MaxLayers;
  localparam int unsigned Slots = kvr_pkg::Slots;
  localparam int unsigned SlotWidth = kvr_pkg::SlotWidth;
  localparam int unsigned PosWidth = kvr_pkg::pos_w(Cfg);
  localparam int unsigned LayerWidth = kvr_pkg::layer_w(Cfg);
  localparam int unsigned ColWidth = kvr_pkg::col_w(Cfg);
  localparam int unsigned ShiftWidth = kvr_pkg::shift_w(Cfg);
  localparam int unsigned ZWidth = kvr_pkg::z_w(Cfg);
  localparam int unsigned RecWidth = kvr_pkg::rec_w(Cfg);
  localparam int unsigned Terms = WeightWidth / 2 + 1;
  localparam int unsigned SumWidth = WeightWidth + AppWidth;

  // Lanes are masked against Z in groups of eight, since Z is a multiple of 8
  localparam int unsigned GroupSize = 8;
  localparam int unsigned Groups = Lanes / GroupSize;

  localparam int unsigned SignDepth = MaxLayers * MaxDegree;
  localparam int unsigned SignAddrWidth = $clog2(SignDepth);
  localparam int unsigned BufDepth = Slots * MaxDegree;
  localparam int unsigned BufAddrWidth = $clog2(BufDepth);

  typedef logic [Lanes-1:0][AppWidth:0] v2c_col_t;
  typedef logic [Lanes-1:0][RecWidth-1:0] rec_col_t;
  typedef logic [Lanes-1:0][RecWidth:0] slot_rec_col_t;

  typedef struct packed {
    logic [ColWidth-1:0]   col;
    logic [ShiftWidth-1:0] shift;
    v2c_col_t              lanes;
  } buf_word_t;

  typedef struct packed {
    logic                  first;
    logic                  last;
    logic [SlotWidth-1:0]  slot;
    logic [LayerWidth-1:0] layer;
    logic [PosWidth-1:0]   pos;
    logic [ColWidth-1:0]   col;
    logic [ShiftWidth-1:0] shift;
    logic [ZWidth-1:0]     z;
  } rd_meta_t;

  typedef struct packed {
    logic                  last;
    logic [SlotWidth-1:0]  slot;
    logic [LayerWidth-1:0] layer;
    logic [PosWidth-1:0]   pos;
  } wr_meta_t;

  function automatic logic [Groups-1:0] group_mask(input logic [ZWidth-1:0] z);
    for (int g = 0; g < Groups; g++) begin
      group_mask[g] = 32'(z) > g * GroupSize;
    end
  endfunction

  // ===========================================================================
  // Read pipeline control
  // ===========================================================================

  localparam int unsigned ReadStages = 5;

  logic     [ReadStages:1] rd_valid_q;
  rd_meta_t                rd_meta_q  [ReadStages:1];
  logic     [         3:1] rd_iter0_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= '0;
    end else begin
      rd_valid_q <= {rd_valid_q[ReadStages-1:1], rd_edge_i.valid & ~rd_edge_i.fin};
    end
  end

  always_ff @(posedge clk_i) begin
    rd_meta_q[1] <= '{
        first: rd_edge_i.first,
        last: rd_edge_i.last,
        slot: rd_edge_i.slot,
        layer: rd_edge_i.layer,
        pos: rd_edge_i.pos,
        col: rd_edge_i.col,
        shift: rd_edge_i.shift,
        z: rd_edge_i.z
    };
    for (int s = 2; s <= ReadStages; s++) begin
      rd_meta_q[s] <= rd_meta_q[s-1];
    end
    rd_iter0_q <= {rd_iter0_q[2:1], rd_edge_i.iter0};
  end

  // Edge of R5 and the finalize cycle after its layer's last edge
  logic                     acc_valid;
  rd_meta_t                 acc_meta;
  logic                     fin_valid_q;
  logic     [SlotWidth-1:0] fin_slot_q;
  logic     [   Groups-1:0] fin_mask_q;

  assign acc_valid = rd_valid_q[ReadStages];
  assign acc_meta  = rd_meta_q[ReadStages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_valid_q <= 1'b0;
    end else begin
      fin_valid_q <= acc_valid & acc_meta.last;
    end
  end

  always_ff @(posedge clk_i) begin
    fin_slot_q <= acc_meta.slot;
    fin_mask_q <= group_mask(acc_meta.z);
  end

  // ===========================================================================
  // Read-side weight terms
  // ===========================================================================

  logic [WeightWidth-1:0] rd_weight_q;
  logic [OffsetWidth-1:0] rd_offset_q;

  logic [      Terms-1:0] rd_one;
  logic [      Terms-1:0] rd_two;
  logic [      Terms-1:0] rd_neg;
  logic [   SumWidth-1:0] rd_bias;

  logic [      Terms-1:0] rd_one_q;
  logic [      Terms-1:0] rd_two_q;
  logic [      Terms-1:0] rd_neg_q;
  logic [   SumWidth-1:0] rd_bias_q;

  // Weight and offset are forced to zero in iteration 0, where the weight
  // stream has no data, so the old C2V magnitude is a known zero in every lane
  always_ff @(posedge clk_i) begin
    rd_weight_q <= rd_iter0_q[1] ? '0 : rd_wt_i.weight;
    rd_offset_q <= rd_iter0_q[1] ? '0 : rd_wt_i.offset;
    rd_one_q    <= rd_one;
    rd_two_q    <= rd_two;
    rd_neg_q    <= rd_neg;
    rd_bias_q   <= rd_bias;
  end

  kvr_cnu_recode #(
      .Cfg(Cfg)
  ) u_rd_recode (
      .weight_i(rd_weight_q),
      .offset_i(rd_offset_q),
      .one_o   (rd_one),
      .two_o   (rd_two),
      .neg_o   (rd_neg),
      .bias_o  (rd_bias)
  );

  // ===========================================================================
  // Write pipeline control
  // ===========================================================================

  logic                       wr1_valid_q;
  logic                       wr2_valid_q;
  logic                       wr3_valid_q;
  wr_meta_t                   wr1_meta_q;
  wr_meta_t                   wr2_meta_q;
  logic                       wr3_last_q;
  logic      [ SlotWidth-1:0] wr3_slot_q;
  logic      [    ZWidth-1:0] wr1_z_q;
  logic      [    Groups-1:0] wr2_mask_q;
  logic      [  ColWidth-1:0] wr3_col_q;
  logic      [ShiftWidth-1:0] wr3_shift_q;

  logic      [     Terms-1:0] wr_one;
  logic      [     Terms-1:0] wr_two;
  logic      [     Terms-1:0] wr_neg;
  logic      [  SumWidth-1:0] wr_bias;

  buf_word_t                  buf_rdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr1_valid_q <= 1'b0;
      wr2_valid_q <= 1'b0;
      wr3_valid_q <= 1'b0;
    end else begin
      wr1_valid_q <= wr_step_i.valid;
      wr2_valid_q <= wr1_valid_q;
      wr3_valid_q <= wr2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    wr1_meta_q <= '{
        last: wr_step_i.last,
        slot: wr_step_i.slot,
        layer: wr_step_i.layer,
        pos: wr_step_i.pos
    };
    wr1_z_q <= wr_step_i.z;
    wr2_meta_q <= wr1_meta_q;
    wr2_mask_q <= group_mask(wr1_z_q);
    wr3_last_q <= wr2_meta_q.last;
    wr3_slot_q <= wr2_meta_q.slot;
    wr3_col_q <= buf_rdata.col;
    wr3_shift_q <= buf_rdata.shift;
  end

  kvr_cnu_recode #(
      .Cfg(Cfg)
  ) u_wr_recode (
      .weight_i(wr_wt_i.weight),
      .offset_i(wr_wt_i.offset),
      .one_o   (wr_one),
      .two_o   (wr_two),
      .neg_o   (wr_neg),
      .bias_o  (wr_bias)
  );

  // ===========================================================================
  // Memories
  // ===========================================================================

  logic          [Lanes-1:0] sign_rdata;
  logic          [Lanes-1:0] sign_wdata;
  rec_col_t                  old_rec_rdata;
  rec_col_t                  old_rec_wdata;
  slot_rec_col_t             slot_rec_rdata;
  slot_rec_col_t             acc_next;
  v2c_col_t                  v2c;
  buf_word_t                 buf_wdata;

  logic                      sign_re;
  logic                      old_rec_re;
  logic                      rec_we;
  logic                      slot_rec_re;
  logic                      buf_re;

  assign sign_re     = rd_valid_q[3] & ~rd_iter0_q[3];
  assign old_rec_re  = rd_valid_q[2] & ~rd_iter0_q[2];
  assign rec_we      = acc_valid & acc_meta.last;
  assign slot_rec_re = wr_step_i.valid;
  assign buf_re      = wr1_valid_q;

  for (genvar i = 0; i < Lanes; i++) begin : g_old_rec
    assign old_rec_wdata[i] = acc_next[i][RecWidth-1:0];
  end

  assign buf_wdata = '{col: acc_meta.col, shift: acc_meta.shift, lanes: v2c};

  // C2V sign per layer and read position. It is written in W2, which is at
  // least four cycles ahead of the next read of the entry, because that read
  // waits for the column's APP write in W3.
  kvr_ram_1r1w #(
      .Depth(SignDepth),
      .Width(Lanes)
  ) u_sign_mem (
      .clk_i  (clk_i),
      .re_i   (sign_re),
      .raddr_i(SignAddrWidth'({rd_meta_q[3].layer, rd_meta_q[3].pos})),
      .rdata_o(sign_rdata),
      .we_i   (wr2_valid_q),
      .waddr_i(SignAddrWidth'({wr2_meta_q.layer, wr2_meta_q.pos})),
      .wdata_i(sign_wdata)
  );

  // Min record per layer, read by the layer's next visit
  kvr_ram_1r1w #(
      .Depth(MaxLayers),
      .Width(Lanes * RecWidth)
  ) u_old_rec_mem (
      .clk_i  (clk_i),
      .re_i   (old_rec_re),
      .raddr_i(rd_meta_q[2].layer),
      .rdata_o(old_rec_rdata),
      .we_i   (rec_we),
      .waddr_i(acc_meta.layer),
      .wdata_i(old_rec_wdata)
  );

  // Both records are written from the accumulator input in R5 of the last
  // edge, one cycle ahead of the finalize cycle. A write step in the finalize
  // cycle then reads its record from the memory like every later step, which
  // keeps the write-side record register and its bypass out of the lanes.
  kvr_ram_1r1w #(
      .Depth(Slots),
      .Width(Lanes * (RecWidth + 1))
  ) u_slot_rec_mem (
      .clk_i  (clk_i),
      .re_i   (slot_rec_re),
      .raddr_i(wr_step_i.slot),
      .rdata_o(slot_rec_rdata),
      .we_i   (rec_we),
      .waddr_i(acc_meta.slot),
      .wdata_i(acc_next)
  );

  // V2C, old hard decision, column and shift per slot and read position
  kvr_ram_1r1w #(
      .Depth(BufDepth),
      .Width($bits(buf_word_t))
  ) u_v2c_buf (
      .clk_i  (clk_i),
      .re_i   (buf_re),
      .raddr_i(BufAddrWidth'({wr1_meta_q.slot, wr1_meta_q.pos})),
      .rdata_o(buf_rdata),
      .we_i   (acc_valid),
      .waddr_i(BufAddrWidth'({acc_meta.slot, acc_meta.pos})),
      .wdata_i(buf_wdata)
  );

  // ===========================================================================
  // Lanes
  // ===========================================================================

  logic                 acc_clk;
  logic     [Lanes-1:0] parity;
  logic     [Lanes-1:0] flip;
  app_col_t             app_new;

  kvr_icg u_acc_gate (
      .clk_i    (clk_i),
      .en_i     (acc_valid),
      .test_en_i(1'b0),
      .clk_o    (acc_clk)
  );

  kvr_cnu_lanes #(
      .Cfg(Cfg)
  ) u_lanes (
      .clk_i      (clk_i),
      .acc_clk_i  (acc_clk),
      .rd_rec_i   (old_rec_rdata),
      .rd_pos_i   (rd_meta_q[3].pos),
      .rd_one_i   (rd_one_q),
      .rd_two_i   (rd_two_q),
      .rd_neg_i   (rd_neg_q),
      .rd_bias_i  (rd_bias_q),
      .rd_sign_i  (sign_rdata),
      .app_i      (app_i),
      .acc_first_i(acc_meta.first),
      .acc_pos_i  (acc_meta.pos),
      .v2c_o      (v2c),
      .acc_next_o (acc_next),
      .parity_o   (parity),
      .wr_rec_i   (slot_rec_rdata),
      .wr_pos_i   (wr1_meta_q.pos),
      .wr_one_i   (wr_one),
      .wr_two_i   (wr_two),
      .wr_neg_i   (wr_neg),
      .wr_bias_i  (wr_bias),
      .wr_v2c_i   (buf_rdata.lanes),
      .flip_o     (flip),
      .app_o      (app_new),
      .sign_o     (sign_wdata)
  );

  // ===========================================================================
  // Write-back
  // ===========================================================================

  always_comb begin
    wb_o       = '0;
    wb_o.valid = wr3_valid_q;
    wb_o.slot  = wr3_slot_q;
    wb_o.last  = wr3_last_q;
    wb_o.col   = wr3_col_q;
    wb_o.shift = wr3_shift_q;
    wb_o.data  = app_new;
  end

  // ===========================================================================
  // Check and flip reduction
  // ===========================================================================

  logic [   Groups-1:0] chk_group_q;
  logic                 chk1_valid_q;
  logic [SlotWidth-1:0] chk1_slot_q;
  logic [   Groups-1:0] flip_group_q;

  logic                 chk_valid_q;
  logic [SlotWidth-1:0] chk_slot_q;
  logic                 chk_ok_q;
  logic                 flip_valid_q;
  logic [SlotWidth-1:0] flip_slot_q;
  logic                 flip_last_q;
  logic                 flip_any_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk1_valid_q <= 1'b0;
      chk_valid_q  <= 1'b0;
      flip_valid_q <= 1'b0;
    end else begin
      chk1_valid_q <= fin_valid_q;
      chk_valid_q  <= chk1_valid_q;
      flip_valid_q <= wr3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < Groups; g++) begin
      chk_group_q[g]  <= fin_mask_q[g] & |parity[g*GroupSize+:GroupSize];
      flip_group_q[g] <= wr2_mask_q[g] & |flip[g*GroupSize+:GroupSize];
    end
    chk1_slot_q <= fin_slot_q;
    chk_slot_q  <= chk1_slot_q;
    chk_ok_q    <= ~|chk_group_q;
    flip_slot_q <= wr3_slot_q;
    flip_last_q <= wr3_last_q;
    flip_any_q  <= |flip_group_q;
  end

  always_comb begin
    rpt_o            = '0;
    rpt_o.chk_valid  = chk_valid_q;
    rpt_o.chk_slot   = chk_slot_q;
    rpt_o.chk_ok     = chk_ok_q;
    rpt_o.flip_valid = flip_valid_q;
    rpt_o.flip_slot  = flip_slot_q;
    rpt_o.flip_last  = flip_last_q;
    rpt_o.flip_any   = flip_any_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Slot record of the layer currently in each slot has been written
  logic [Slots-1:0] slot_final_q;
  logic             in_layer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_final_q <= '0;
      in_layer_q   <= 1'b0;
    end else begin
      if (rd_edge_i.valid && !rd_edge_i.fin && rd_edge_i.first) begin
        slot_final_q[rd_edge_i.slot] <= 1'b0;
      end
      if (rec_we) begin
        slot_final_q[acc_meta.slot] <= 1'b1;
      end
      if (acc_valid) begin
        in_layer_q <= ~acc_meta.last;
      end
    end
  end

  if (Lanes % GroupSize != 0 || MaxDegree != (1 << PosWidth)) begin : g_config_error
    $error("kvr_cnu: ZMax must be a multiple of 8 and MaxDegree a power of two");
  end

  ReadSlotInRange :
  assert property (rd_edge_i.valid && !rd_edge_i.fin |-> 32'(rd_edge_i.slot) < Slots &&
      32'(rd_edge_i.layer) < MaxLayers)
  else $error("kvr_cnu: read slot or layer out of range");

  ReadZLegal :
  assert property (rd_edge_i.valid && !rd_edge_i.fin |-> rd_edge_i.z[2:0] == 3'd0 &&
      rd_edge_i.z != '0 && 32'(rd_edge_i.z) <= Lanes)
  else $error("kvr_cnu: read Z %0d is not legal", rd_edge_i.z);

  WriteStepInRange :
  assert property (wr_step_i.valid |-> 32'(wr_step_i.slot) < Slots && 32'(wr_step_i.layer) < MaxLayers &&
      wr_step_i.z[2:0] == 3'd0 && wr_step_i.z != '0 && 32'(wr_step_i.z) <= Lanes)
  else $error("kvr_cnu: write step slot, layer or Z out of range");

  LayerStartsWithFirst :
  assert property (acc_valid && !acc_meta.first |-> in_layer_q)
  else $error("kvr_cnu: edge without a first edge ahead of it in its layer");

  WriteAfterFinalize :
  assert property (wr_step_i.valid && wr_step_i.first |-> slot_final_q[wr_step_i.slot])
  else $error("kvr_cnu: first write step of slot %0d ahead of its finalize", wr_step_i.slot);

  OldRecordNoCollision :
  assert property (!(old_rec_re && rec_we && rd_meta_q[2].layer == acc_meta.layer))
  else $error("kvr_cnu: old record of layer %0d read while written", acc_meta.layer);

  SignNoCollision :
  assert property (!(sign_re && wr2_valid_q && rd_meta_q[3].layer == wr2_meta_q.layer &&
      rd_meta_q[3].pos == wr2_meta_q.pos))
  else $error("kvr_cnu: sign of layer %0d read while written", wr2_meta_q.layer);

  SlotRecordNoCollision :
  assert property (!(slot_rec_re && rec_we && wr_step_i.slot == acc_meta.slot))
  else $error("kvr_cnu: slot record %0d read while written", acc_meta.slot);

  BufferNoCollision :
  assert property (!(buf_re && acc_valid && wr1_meta_q.slot == acc_meta.slot &&
      wr1_meta_q.pos == acc_meta.pos))
  else $error("kvr_cnu: V2C buffer entry read while written");

  ReportsKnown :
  assert property (!$isunknown({rpt_o.chk_valid, rpt_o.flip_valid, wb_o.valid}))
  else $error("kvr_cnu: unknown valid bit on a report or write-back");

`endif

endmodule
