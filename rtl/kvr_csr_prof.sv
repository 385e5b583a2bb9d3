// -----------------------------------------------------------------------------
// kvr_csr_prof.sv : profile descriptors, set-valid and in-use checks
// -----------------------------------------------------------------------------

module kvr_csr_prof
  import kvr_pkg::*;
#(
    parameter  kvr_cfg_t    Cfg         = KvrDefaultCfg,
    localparam int unsigned NumProfiles = Cfg.Profiles,
    localparam int unsigned EdgeWidth   = edge_w(Cfg)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    write_i,
    input  logic [ NumProfiles-1:0] select_i,
    input  logic [   ProfWidth-1:0] index_i,
    input  logic [             2:0] field_i,
    input  logic [   EdgeWidth-1:0] edge_i,
    // Descriptor fields take the low bits of a write
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AxiDataWidth-1:0] wdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [ NumProfiles-1:0] in_use_i,
    input  logic                    valid_ok_i,
    output logic                    valid_ok_o,
    output logic                    prof_in_use_o,
    output logic                    edge_in_use_o,
    output logic [AxiDataWidth-1:0] rdata_o,
    output logic [ NumProfiles-1:0] valid_o,
    input  logic [ NumProfiles-1:0] offer_select_i,
    output kvr_prof_t               offer_prof_o
);

  // ===========================================================================
  // Fields
  // ===========================================================================

  localparam int unsigned EndWidth = CountWidth + 1;

  localparam logic [2:0] FieldZ         = 3'(ProfZ >> 2);
  localparam logic [2:0] FieldLayers    = 3'(ProfLayers >> 2);
  localparam logic [2:0] FieldCols      = 3'(ProfCols >> 2);
  localparam logic [2:0] FieldInfoCols  = 3'(ProfInfoCols >> 2);
  localparam logic [2:0] FieldEdgeBase  = 3'(ProfEdgeBase >> 2);
  localparam logic [2:0] FieldEdgeCount = 3'(ProfEdgeCount >> 2);
  localparam logic [2:0] FieldValid     = 3'(ProfValid >> 2);

  // A descriptor holds the end of its edge range instead of the count, so the
  // in-use check needs no adder per profile. The count is the difference.
  typedef struct packed {
    logic [ZFieldWidth-1:0] z;
    logic [LayersWidth-1:0] layers;
    logic [ColsWidth-1:0]   cols;
    logic [ColsWidth-1:0]   info_cols;
    logic [BaseWidth-1:0]   edge_base;
    logic [EndWidth-1:0]    edge_end;
    logic                   valid;
  } held_prof_t;

  function automatic kvr_prof_t unpack_prof(held_prof_t held);
    kvr_prof_t prof;
    prof.z          = held.z;
    prof.layers     = held.layers;
    prof.cols       = held.cols;
    prof.info_cols  = held.info_cols;
    prof.edge_base  = held.edge_base;
    prof.edge_count = CountWidth'(held.edge_end - EndWidth'(held.edge_base));
    prof.valid      = held.valid;
    return prof;
  endfunction

  held_prof_t prof[NumProfiles];

  // ===========================================================================
  // Addressed profile
  // ===========================================================================

  held_prof_t addr_held;
  kvr_prof_t  addr_prof;
  logic       addr_valid_ok;

  always_comb begin
    addr_held = '0;
    for (int p = 0; p < NumProfiles; p++) begin
      if (select_i[p]) begin
        addr_held = addr_held | prof[p];
      end
    end
  end

  assign addr_prof = unpack_prof(addr_held);

  // Set-valid checks
  always_comb begin
    addr_valid_ok = (addr_prof.z[2:0] == 3'd0)
        && (addr_prof.z >= ZFieldWidth'(16))
        && (addr_prof.z <= ZFieldWidth'(Cfg.ZMax))
        && (addr_prof.layers != '0)
        && (addr_prof.layers <= LayersWidth'(Cfg.MaxLayers))
        && (addr_prof.cols != '0)
        && (addr_prof.cols <= ColsWidth'(Cfg.MaxCols))
        && (addr_prof.info_cols != '0)
        && (addr_prof.info_cols <= addr_prof.cols)
        && (addr_prof.edge_count != '0)
        && (addr_held.edge_end <= EndWidth'(Cfg.MaxEdges));
  end

  always_comb begin
    rdata_o = '0;
    unique case (field_i)
      FieldZ:         rdata_o[ZFieldWidth-1:0] = addr_prof.z;
      FieldLayers:    rdata_o[LayersWidth-1:0] = addr_prof.layers;
      FieldCols:      rdata_o[ColsWidth-1:0] = addr_prof.cols;
      FieldInfoCols:  rdata_o[ColsWidth-1:0] = addr_prof.info_cols;
      FieldEdgeBase:  rdata_o[BaseWidth-1:0] = addr_prof.edge_base;
      FieldEdgeCount: rdata_o[CountWidth-1:0] = addr_prof.edge_count;
      FieldValid:     rdata_o[0] = addr_prof.valid;
      default:        rdata_o = '0;
    endcase
  end

  assign valid_ok_o = addr_valid_ok;

  // ===========================================================================
  // In-use checks
  // ===========================================================================

  logic [NumProfiles-1:0] prof_has_edge;

  always_comb begin
    for (int p = 0; p < NumProfiles; p++) begin
      prof_has_edge[p] = (edge_i >= prof[p].edge_base)
          && (EndWidth'(edge_i) < prof[p].edge_end);
    end
  end

  // The bus registers these checks in the decode cycle, behind the clock gate
  // of its queue checks
  assign prof_in_use_o = in_use_i[index_i];
  assign edge_in_use_o = |(prof_has_edge & in_use_i);

  // ===========================================================================
  // Descriptors
  // ===========================================================================

  // The range end follows a write of either the base or the count
  logic [ BaseWidth-1:0] end_base;
  logic [CountWidth-1:0] end_count;
  logic [  EndWidth-1:0] end_wdata;

  assign end_base  = (field_i == FieldEdgeBase) ? wdata_i[BaseWidth-1:0] : addr_prof.edge_base;
  assign end_count = (field_i == FieldEdgeCount) ? wdata_i[CountWidth-1:0] : addr_prof.edge_count;
  assign end_wdata = EndWidth'(end_base) + EndWidth'(end_count);

  // Every field sits behind its own clock gate, and VALID behind one that
  // opens on any accepted write to the profile.
  for (genvar p = 0; p < NumProfiles; p++) begin : gen_prof
    logic write;

    assign write = write_i && (index_i == ProfWidth'(p));

    kvr_csr_gated_reg #(
        .Width(ZFieldWidth)
    ) u_z (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (write && (field_i == FieldZ)),
        .d_i   (wdata_i[ZFieldWidth-1:0]),
        .q_o   (prof[p].z)
    );

    kvr_csr_gated_reg #(
        .Width(LayersWidth)
    ) u_layers (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (write && (field_i == FieldLayers)),
        .d_i   (wdata_i[LayersWidth-1:0]),
        .q_o   (prof[p].layers)
    );

    kvr_csr_gated_reg #(
        .Width(ColsWidth)
    ) u_cols (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (write && (field_i == FieldCols)),
        .d_i   (wdata_i[ColsWidth-1:0]),
        .q_o   (prof[p].cols)
    );

    kvr_csr_gated_reg #(
        .Width(ColsWidth)
    ) u_info_cols (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (write && (field_i == FieldInfoCols)),
        .d_i   (wdata_i[ColsWidth-1:0]),
        .q_o   (prof[p].info_cols)
    );

    kvr_csr_gated_reg #(
        .Width(BaseWidth)
    ) u_edge_base (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (write && (field_i == FieldEdgeBase)),
        .d_i   (wdata_i[BaseWidth-1:0]),
        .q_o   (prof[p].edge_base)
    );

    kvr_csr_gated_reg #(
        .Width(EndWidth)
    ) u_edge_end (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (write && (field_i inside {FieldEdgeBase, FieldEdgeCount})),
        .d_i   (end_wdata),
        .q_o   (prof[p].edge_end)
    );

    kvr_csr_gated_reg #(
        .Width(1)
    ) u_valid (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (write),
        .d_i   ((field_i == FieldValid) && wdata_i[0] && valid_ok_i),
        .q_o   (prof[p].valid)
    );

    assign valid_o[p] = prof[p].valid;
  end

  // ===========================================================================
  // Offered profile
  // ===========================================================================

  always_comb begin
    held_prof_t offer_held;
    offer_held = '0;
    for (int p = 0; p < NumProfiles; p++) begin
      if (offer_select_i[p]) begin
        offer_held = offer_held | prof[p];
      end
    end
    offer_prof_o = unpack_prof(offer_held);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); assert_offer_onehot :
  assert property ($onehot0(offer_select_i));
  assert_write_not_in_use :
  assert property (write_i |-> !in_use_i[index_i]);

  for (genvar p = 0; p < NumProfiles; p++) begin : gen_valid_check
    assert_valid_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        prof[p].valid |-> prof[p].edge_end <= EndWidth'(Cfg.MaxEdges));
  end
`endif

endmodule
