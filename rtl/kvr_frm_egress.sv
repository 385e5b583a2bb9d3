// -----------------------------------------------------------------------------
// kvr_frm_egress.sv : output FIFO and delivered stream
// -----------------------------------------------------------------------------

module kvr_frm_egress
  import kvr_frm_pkg::*;
#(
    parameter kvr_frm_cfg_t Cfg       = KvrFrmDefaultCfg,
    parameter type          beat_t    = logic,
    parameter type          out_row_t = logic
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        enable_i,
    input  out_row_t                    row_i,
    output logic                        drop_row_o,
    output beat_t                       m_axis_tdata,
    output logic     [OutUserWidth-1:0] m_axis_tuser,
    output logic                        m_axis_tlast,
    output logic                        m_axis_tvalid,
    input  logic                        m_axis_tready
);

  localparam int unsigned Depth      = Cfg.OutFifoDepth;
  localparam int unsigned AddrWidth  = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  // Cycles from a row on row_i to its beat on m_axis with an empty FIFO
  localparam int unsigned Latency = 1;

  localparam logic [CountWidth-1:0] Full = CountWidth'(Depth);

  typedef type(row_i.user) user_t;
  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [CountWidth-1:0] count_t;

  typedef struct packed {
    logic  last;
    user_t user;
    beat_t data;
  } entry_t;

  // ===========================================================================
  // FIFO control
  // ===========================================================================

  addr_t  wr_ptr_q;
  addr_t  rd_ptr_q;
  count_t count_q;
  logic   loss_q;
  logic   first_q;
  logic   drop_q;
  logic   pop;
  logic   room;
  logic   push;
  logic   drop;
  logic   keep_head;

  // A pop frees its entry in the same cycle, so a full FIFO still takes a row
  assign pop       = count_q != '0 && m_axis_tready;
  assign room      = count_q != Full || pop;
  assign push      = enable_i && row_i.valid && room;
  assign drop      = enable_i && row_i.valid && !room;
  assign keep_head = count_q != '0 && !pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      loss_q   <= 1'b0;
      first_q  <= 1'b0;
      drop_q   <= 1'b0;
    end else if (!enable_i) begin
      // Only the presented beat survives the disable
      rd_ptr_q <= rd_ptr_q + addr_t'(pop);
      wr_ptr_q <= rd_ptr_q + addr_t'(count_q != '0);
      count_q  <= count_t'(keep_head);
      loss_q   <= 1'b0;
      first_q  <= 1'b0;
      drop_q   <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + count_t'(push) - count_t'(pop);
      if (drop) begin
        loss_q <= 1'b1;
      end else if (push) begin
        loss_q <= 1'b0;
      end
      if (drop && row_i.user.first) begin
        first_q <= 1'b1;
      end else if (push) begin
        first_q <= 1'b0;
      end
      drop_q <= drop;
    end
  end

  assign drop_row_o = drop_q;

  // ===========================================================================
  // FIFO storage
  // ===========================================================================

  entry_t fifo_q   [Depth];
  entry_t wr_entry;
  entry_t head;

  // A dropped row passes its marks to the next row written
  always_comb begin
    wr_entry            = '{last: row_i.last, user: row_i.user, data: row_i.data};
    wr_entry.user.loss  = row_i.user.loss || loss_q;
    wr_entry.user.first = row_i.user.first || first_q;
  end

  // One clock gate per entry replaces a hold multiplexer on every bit
  for (genvar entry = 0; entry < Depth; entry++) begin : g_entry
    logic   entry_clk;
    entry_t entry_q;

    kvr_icg u_icg (
        .clk_i    (clk_i),
        .en_i     (push && (wr_ptr_q == addr_t'(entry))),
        .test_en_i(1'b0),
        .clk_o    (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      entry_q <= wr_entry;
    end

    assign fifo_q[entry] = entry_q;
  end

  // ===========================================================================
  // Stream
  // ===========================================================================

  assign head          = fifo_q[rd_ptr_q];
  assign m_axis_tvalid = count_q != '0;
  assign m_axis_tdata  = head.data;
  assign m_axis_tuser  = head.user;
  assign m_axis_tlast  = m_axis_tvalid && head.last;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  a_no_valid_in_reset :
  assert property (!rst_ni |-> !m_axis_tvalid && !m_axis_tlast && !drop_row_o);

  a_axis_hold :
  assert property (disable iff (!rst_ni) m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid
      && $stable(head));

  a_count_bound :
  assert property (disable iff (!rst_ni) count_q <= Full);

  a_drop_only_full :
  assert property (disable iff (!rst_ni) drop |-> count_q == Full && !m_axis_tready);

  a_latency :
  assert property (disable iff (!rst_ni) push && count_q == '0 |-> ##Latency m_axis_tvalid);

  a_user_width :
  assert property ($bits(user_t) == OutUserWidth);
`endif

endmodule
