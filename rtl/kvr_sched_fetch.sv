// -----------------------------------------------------------------------------
// kvr_sched_fetch.sv : edge table and edge prefetch queue
// -----------------------------------------------------------------------------

module kvr_sched_fetch #(
    parameter kvr_pkg::kvr_cfg_t Cfg = kvr_pkg::KvrDefaultCfg,
    parameter type edge_t = logic,
    parameter type edge_host_req_t = logic,
    parameter type edge_host_rsp_t = logic,
    localparam int unsigned ColWidth = kvr_pkg::col_w(Cfg),
    localparam int unsigned ShiftWidth = kvr_pkg::shift_w(Cfg),
    localparam int unsigned PosWidth = kvr_pkg::pos_w(Cfg),
    localparam int unsigned LayerWidth = kvr_pkg::layer_w(Cfg),
    localparam int unsigned IterWidth = kvr_pkg::iter_w(Cfg)
) (
    input logic clk_i,
    input logic rst_ni,

    input  edge_host_req_t host_req_i,
    output edge_host_rsp_t host_rsp_o,

    input logic                            start_i,
    input logic [  kvr_pkg::BaseWidth-1:0] start_base_i,
    input logic [ kvr_pkg::CountWidth-1:0] start_count_i,
    input logic [  kvr_pkg::BaseWidth-1:0] base_i,
    input logic [   kvr_pkg::CapWidth-1:0] cap_i,
    input logic [  kvr_pkg::ColsWidth-1:0] cols_i,
    input logic [kvr_pkg::ZFieldWidth-1:0] z_i,
    input logic [kvr_pkg::LayersWidth-1:0] layers_i,
    input logic                            flush_i,

    output logic                  ent_valid_o,
    output logic [  ColWidth-1:0] ent_col_o,
    output logic [ShiftWidth-1:0] ent_shift_o,
    output logic [  PosWidth-1:0] ent_worder_o,
    output logic [  PosWidth-1:0] ent_pos_o,
    output logic                  ent_first_o,
    output logic                  ent_last_o,
    output logic [LayerWidth-1:0] ent_layer_o,
    output logic [ IterWidth-1:0] ent_iter_o,
    output logic                  ent_iter_last_o,
    input  logic                  ent_pop_i,

    output logic prof_err_o
);

  localparam int unsigned EdgeWidth = kvr_pkg::edge_w(Cfg);
  localparam int unsigned CountWidth = kvr_pkg::CountWidth;
  localparam int unsigned LayerCountWidth = kvr_pkg::LayersWidth + 1;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueuePtrWidth = $clog2(QueueDepth);
  localparam int unsigned QueueCountWidth = QueuePtrWidth + 1;

  typedef struct packed {
    logic [ColWidth-1:0]   col;
    logic [ShiftWidth-1:0] shift;
    logic [PosWidth-1:0]   worder;
    logic [PosWidth-1:0]   pos;
    logic                  first;
    logic                  last;
    logic [LayerWidth-1:0] layer;
    logic [IterWidth-1:0]  iter;
    logic                  iter_last;
  } entry_t;

  // ===========================================================================
  // Frame parameters
  // ===========================================================================

  // The frame fields other than the range end are held by kvr_sched from the
  // cycle after start_i until the next start
  logic                  end_clk;
  logic [CountWidth-1:0] end_q;

  kvr_icg u_end_gate (
      .clk_i    (clk_i),
      .en_i     (start_i),
      .test_en_i(1'b0),
      .clk_o    (end_clk)
  );

  always_ff @(posedge end_clk) begin
    end_q <= CountWidth'(start_base_i) + start_count_i - CountWidth'(1);
  end

  // ===========================================================================
  // Table port arbitration
  // ===========================================================================

  logic                        active_q;
  logic  [     CountWidth-1:0] ptr_q;
  logic  [      IterWidth-1:0] req_iter_q;
  logic  [      IterWidth-1:0] req_iter_next;
  logic                        final_iter;
  logic                        host_served_q;
  logic                        inflight_q;
  logic  [QueueCountWidth-1:0] count_q;
  logic                        host_take;
  logic                        fetch_go;
  logic                        at_end;
  edge_t                       table_rdata;

  assign host_take = host_req_i.valid && !host_served_q;
  assign at_end = ptr_q == end_q;
  assign fetch_go  = active_q && !host_take && !flush_i && !start_i
      && (32'(count_q) + 32'(inflight_q) < QueueDepth);

  kvr_ram_1rw #(
      .Depth(Cfg.MaxEdges),
      .Width($bits(edge_t))
  ) u_table (
      .clk_i  (clk_i),
      .req_i  (host_take || fetch_go),
      .we_i   (host_take && host_req_i.write),
      .addr_i (host_take ? host_req_i.edge_index : ptr_q[EdgeWidth-1:0]),
      .wdata_i(host_req_i.entry),
      .rdata_o(table_rdata)
  );

  // Host access owns the port for one cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_served_q <= 1'b0;
    end else begin
      host_served_q <= host_take;
    end
  end

  always_comb begin
    host_rsp_o       = '0;
    host_rsp_o.valid = host_served_q;
    host_rsp_o.entry = table_rdata;
  end

  // ===========================================================================
  // Read pointer
  // ===========================================================================

  // The pointer wraps at the end of the range into the next iteration and
  // stops after the last edge of the final iteration.
  assign req_iter_next = req_iter_q + IterWidth'(1);
  assign final_iter    = kvr_pkg::CapWidth'(req_iter_q) + kvr_pkg::CapWidth'(1) == cap_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      ptr_q      <= '0;
      req_iter_q <= '0;
    end else if (start_i) begin
      active_q   <= 1'b1;
      ptr_q      <= CountWidth'(start_base_i);
      req_iter_q <= '0;
    end else if (flush_i) begin
      active_q <= 1'b0;
    end else if (fetch_go) begin
      if (at_end) begin
        ptr_q      <= CountWidth'(base_i);
        req_iter_q <= req_iter_next;
        if (final_iter) begin
          active_q <= 1'b0;
        end
      end else begin
        ptr_q <= ptr_q + CountWidth'(1);
      end
    end
  end

  // ===========================================================================
  // Response and layer annotation
  // ===========================================================================

  logic                       rsp_valid_q;
  logic                       rsp_end_q;
  logic [      IterWidth-1:0] rsp_iter_q;
  logic [       PosWidth-1:0] pos_q;
  logic [LayerCountWidth-1:0] layer_count_q;
  logic                       err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= fetch_go;
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_end_q  <= at_end;
    rsp_iter_q <= req_iter_q;
  end

  logic push;
  logic col_bad;
  logic shift_bad;
  logic degree_full;
  logic layer_end;
  logic count_bad;
  logic missing_last;
  entry_t entry;
  logic [LayerCountWidth-1:0] layer_total;

  assign push         = rsp_valid_q && !flush_i && !start_i;
  assign col_bad      = 32'(table_rdata.col) >= 32'(cols_i);
  assign shift_bad    = 32'(table_rdata.shift) >= 32'(z_i);
  assign degree_full  = pos_q == PosWidth'(Cfg.MaxDegree - 1);
  assign layer_end    = table_rdata.last || degree_full || rsp_end_q;
  assign missing_last = layer_end && !table_rdata.last;
  assign layer_total  = layer_count_q + LayerCountWidth'(1);
  assign count_bad    = rsp_end_q && (layer_total != LayerCountWidth'(layers_i));

  // Out-of-range fields are replaced by zero so the decode still completes
  always_comb begin
    entry.col = col_bad ? '0 : table_rdata.col;
    entry.shift = shift_bad ? '0 : table_rdata.shift;
    entry.worder = table_rdata.worder;
    entry.pos = pos_q;
    entry.first = pos_q == '0;
    entry.last = layer_end;
    entry.layer     = (32'(layer_count_q) >= Cfg.MaxLayers) ? LayerWidth'(Cfg.MaxLayers - 1)
                                                            : LayerWidth'(layer_count_q);
    entry.iter = rsp_iter_q;
    entry.iter_last = rsp_end_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q         <= '0;
      layer_count_q <= '0;
      err_q         <= 1'b0;
    end else if (start_i) begin
      pos_q         <= '0;
      layer_count_q <= '0;
      err_q         <= 1'b0;
    end else if (push) begin
      pos_q <= layer_end ? '0 : pos_q + PosWidth'(1);
      if (rsp_end_q) begin
        layer_count_q <= '0;
      end else if (layer_end && !(&layer_count_q)) begin
        layer_count_q <= layer_total;
      end
      err_q <= err_q || col_bad || shift_bad || missing_last || count_bad;
    end
  end

  assign prof_err_o = err_q;

  // ===========================================================================
  // Prefetch queue
  // ===========================================================================

  entry_t                     queue    [QueueDepth];
  logic   [QueuePtrWidth-1:0] wr_ptr_q;
  logic   [QueuePtrWidth-1:0] rd_ptr_q;
  entry_t                     head;

  // One clock gate per entry in place of a hold multiplexer per bit
  for (genvar index = 0; index < QueueDepth; index++) begin : g_entry
    logic   entry_clk;
    entry_t entry_q;

    kvr_icg u_icg (
        .clk_i    (clk_i),
        .en_i     (push && wr_ptr_q == QueuePtrWidth'(index)),
        .test_en_i(1'b0),
        .clk_o    (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      entry_q <= entry;
    end

    assign queue[index] = entry_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      count_q    <= '0;
      inflight_q <= 1'b0;
    end else if (start_i || flush_i) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      count_q    <= '0;
      inflight_q <= 1'b0;
    end else begin
      inflight_q <= fetch_go;
      if (push) begin
        wr_ptr_q <= wr_ptr_q + QueuePtrWidth'(1);
      end
      if (ent_pop_i) begin
        rd_ptr_q <= rd_ptr_q + QueuePtrWidth'(1);
      end
      count_q <= count_q + QueueCountWidth'(push) - QueueCountWidth'(ent_pop_i);
    end
  end

  assign head            = queue[rd_ptr_q];
  assign ent_valid_o     = count_q != '0;
  assign ent_col_o       = head.col;
  assign ent_shift_o     = head.shift;
  assign ent_worder_o    = head.worder;
  assign ent_pos_o       = head.pos;
  assign ent_first_o     = head.first;
  assign ent_last_o      = head.last;
  assign ent_layer_o     = head.layer;
  assign ent_iter_o      = head.iter;
  assign ent_iter_last_o = head.iter_last;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); assert_queue_no_overflow :
  assert property (push && !ent_pop_i |-> 32'(count_q) < QueueDepth);
  assert_queue_no_underflow :
  assert property (ent_pop_i |-> count_q != '0);
  assert_host_one_cycle :
  assert property (host_served_q |=> !host_served_q);
  assert_start_not_in_flight :
  assert property (start_i |-> !rsp_valid_q);
`endif

endmodule
