// -----------------------------------------------------------------------------
// kvr_bps_flow_fv_core.sv : symbol flow checks of kvr_bps_top
// -----------------------------------------------------------------------------

module kvr_bps_flow_fv_core
  import kvr_bps_pkg::*;
#(
    localparam int unsigned CheckCount = 4,
    localparam int unsigned InvCount   = 18,
    localparam int unsigned CoverCount = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // Free environment choices
    input logic [  AxiAddrWidth-1:0] awaddr_i,
    input logic                      awvalid_i,
    input logic [  AxiDataWidth-1:0] wdata_i,
    input logic [AxiDataWidth/8-1:0] wstrb_i,
    input logic                      wvalid_i,
    input logic                      bready_i,
    input logic [  AxiAddrWidth-1:0] araddr_i,
    input logic                      arvalid_i,
    input logic                      rready_i,
    input logic [   StreamWidth-1:0] tdata_i,
    input logic [   InUserWidth-1:0] tuser_i,
    input logic                      tvalid_i,
    input logic                      tlast_i,
    input logic                      tready_i,
    input logic                      pick_i,

    output logic [CheckCount-1:0] check_o,
    output logic [  InvCount-1:0] inv_o,
    output logic [CoverCount-1:0] cover_o
);

  localparam kvr_bps_cfg_t Cfg = KvrBpsDefaultCfg;

  localparam int unsigned Depth       = out_depth(Cfg);
  localparam int unsigned StoreDepth  = store_depth(Cfg);
  localparam int unsigned StoreWidth  = $clog2(StoreDepth);
  localparam int unsigned FifoWidth   = $clog2(Depth);
  localparam int unsigned SampleWidth = Cfg.SampleWidth;
  localparam int unsigned CountWidth  = 8;
  localparam int unsigned HalfMax     = Cfg.MaxHalfWindow;
  localparam int unsigned SymWidth    = 4 * SampleWidth;
  localparam int unsigned TurnWidth   = turn_w(Cfg);

  localparam logic signed [15:0] SampleHigh = 16'((1 << (SampleWidth - 1)) - 1);
  localparam logic signed [15:0] SampleLow  = -SampleHigh - 16'sd1;

  // Cycles that a presented beat may wait with the output ready and no flush
  localparam int unsigned AcceptBound = `KVR_BPS_FV_ACCEPT_BOUND;

  // Burst states of kvr_bps_ingest
  localparam logic [1:0] IngestIdle  = 2'd0;
  localparam logic [1:0] IngestOpen  = 2'd1;
  localparam logic [1:0] IngestFlush = 2'd2;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic signed [SampleWidth-1:0] sample_t;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic [ StreamWidth-1:0] m_tdata;
  logic [OutUserWidth-1:0] m_tuser;
  logic                    m_tvalid;
  logic                    m_tlast;
  logic                    s_tready;

  kvr_bps_top #(
      .Cfg(Cfg)
  ) u_top (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .s_axil_awaddr (awaddr_i),
      .s_axil_awvalid(awvalid_i),
      .s_axil_awready(),
      .s_axil_wdata  (wdata_i),
      .s_axil_wstrb  (wstrb_i),
      .s_axil_wvalid (wvalid_i),
      .s_axil_wready (),
      .s_axil_bresp  (),
      .s_axil_bvalid (),
      .s_axil_bready (bready_i),
      .s_axil_araddr (araddr_i),
      .s_axil_arvalid(arvalid_i),
      .s_axil_arready(),
      .s_axil_rdata  (),
      .s_axil_rresp  (),
      .s_axil_rvalid (),
      .s_axil_rready (rready_i),
      .s_axis_tdata  (tdata_i),
      .s_axis_tuser  (tuser_i),
      .s_axis_tvalid (tvalid_i),
      .s_axis_tready (s_tready),
      .s_axis_tlast  (tlast_i),
      .m_axis_tdata  (m_tdata),
      .m_axis_tuser  (m_tuser),
      .m_axis_tvalid (m_tvalid),
      .m_axis_tready (tready_i),
      .m_axis_tlast  (m_tlast),
      .irq_o         ()
  );

  // ===========================================================================
  // Events at the ports and unit boundaries
  // ===========================================================================

  logic accept;
  logic pop;
  logic store_read;
  logic fifo_write;
  logic emit_issue;
  logic last_flush;

  assign accept     = tvalid_i && s_tready;
  assign pop        = m_tvalid && tready_i;
  assign store_read = u_top.phase.valid;
  assign fifo_write = u_top.beat_valid;
  assign emit_issue = u_top.slot.valid && u_top.slot.slot.ctl.emit;
  assign last_flush = u_top.slot.valid && u_top.slot.slot.ctl.last;

  count_t on_slot;

  assign on_slot = count_t'(u_top.slot.valid && u_top.slot.slot.sym_valid);

  // ===========================================================================
  // Symbol counts
  // ===========================================================================

  // Accepted symbols not yet read from the symbol store, not yet written into
  // the output FIFO and not yet sent, and emitting slots not yet read
  count_t unread_q;
  count_t in_flight_q;
  count_t outstanding_q;
  count_t emits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unread_q      <= '0;
      in_flight_q   <= '0;
      outstanding_q <= '0;
      emits_q       <= '0;
    end else begin
      unread_q      <= unread_q + count_t'(accept) - count_t'(store_read);
      in_flight_q   <= in_flight_q + count_t'(accept) - count_t'(fifo_write);
      outstanding_q <= outstanding_q + count_t'(accept) - count_t'(pop);
      emits_q       <= emits_q + count_t'(emit_issue) - count_t'(store_read);
    end
  end

  // ===========================================================================
  // P2 and P3, FIFO bound and credits
  // ===========================================================================

  count_t held;
  count_t credits;

  assign held = count_t'(u_top.u_egress.count_q) + count_t'(u_top.u_egress.rd_valid_q)
      + count_t'(u_top.u_egress.skid_valid_q) + count_t'(u_top.u_egress.head_valid_q);
  assign credits = count_t'(u_top.u_ingest.credits_q);

  // A beat counts as held until its credit is back in the count. A start beat
  // in the hold register takes its credit only when it issues.
  count_t hold;

  assign hold = count_t'(u_top.u_ingest.hold_q);

  assign check_o[1] = !fifo_write || u_top.u_egress.count_q < u_top.u_egress.Depth;
  assign check_o[2] = credits + in_flight_q + held + count_t'(u_top.credit)
      == count_t'(Depth) + hold;

  // ===========================================================================
  // P1, one watched symbol
  // ===========================================================================

  typedef enum logic [2:0] {
    WatchIdle,
    WatchSlot,
    WatchStore,
    WatchRead,
    WatchPipe,
    WatchFifo,
    WatchDone
  } watch_e;

  // Mirror of the FIFO entry of kvr_bps_egress
  typedef struct packed {
    sample_t [3:0]          sym;
    logic [3:0][LevelWidth-1:0] level;
    logic [TurnWidth-1:0]   phase_x;
    logic [TurnWidth-1:0]   phase_y;
    logic                   last;
    logic                   pilot;
    logic                   jump_x;
    logic                   jump_y;
    logic                   slip_x;
    logic                   slip_y;
  } entry_t;

  watch_e            watch_q;
  logic [SymWidth-1:0] watch_sym_q;
  entry_t            watch_entry_q;
  count_t            read_ahead_q;
  count_t            write_ahead_q;
  count_t            out_ahead_q;

  logic [SymWidth-1:0] in_sym;
  logic              watch_in;
  logic              watch_read;
  logic              watch_write;
  logic              watch_out;

  function automatic sample_t saturate(logic signed [15:0] value);
    if (value > SampleHigh) begin
      return sample_t'(SampleHigh);
    end else if (value < SampleLow) begin
      return sample_t'(SampleLow);
    end
    return sample_t'(value);
  endfunction

  for (genvar i = 0; i < 4; i++) begin : g_in_sym
    assign in_sym[i*SampleWidth+:SampleWidth] = saturate(tdata_i[16*i+:16]);
  end

  assign watch_in    = watch_q == WatchIdle && accept && pick_i;
  assign watch_read  = (watch_q == WatchSlot || watch_q == WatchStore)
      && store_read && read_ahead_q == '0;
  assign watch_write = (watch_q == WatchRead || watch_q == WatchPipe)
      && fifo_write && write_ahead_q == '0;
  assign watch_out   = watch_q != WatchIdle && watch_q != WatchDone && pop && out_ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q       <= WatchIdle;
      read_ahead_q  <= '0;
      write_ahead_q <= '0;
      out_ahead_q   <= '0;
    end else if (watch_in) begin
      watch_q      <= WatchSlot;
      read_ahead_q <= unread_q - count_t'(store_read);
      out_ahead_q  <= outstanding_q - count_t'(pop);
    end else begin
      if (watch_q == WatchSlot && on_slot != '0) begin
        watch_q <= WatchStore;
      end
      if ((watch_q == WatchSlot || watch_q == WatchStore) && store_read && read_ahead_q != '0) begin
        read_ahead_q <= read_ahead_q - 1'b1;
      end
      if (watch_read) begin
        watch_q       <= WatchRead;
        write_ahead_q <= in_flight_q - unread_q - count_t'(fifo_write);
      end else if (watch_q == WatchRead) begin
        watch_q <= WatchPipe;
      end
      if ((watch_q == WatchRead || watch_q == WatchPipe) && fifo_write && write_ahead_q != '0) begin
        write_ahead_q <= write_ahead_q - 1'b1;
      end
      if (watch_write) begin
        watch_q <= WatchFifo;
      end
      if (watch_q != WatchIdle && pop && out_ahead_q != '0) begin
        out_ahead_q <= out_ahead_q - 1'b1;
      end
      if (watch_out) begin
        watch_q <= WatchDone;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (watch_in) begin
      watch_sym_q <= in_sym;
    end
    if (watch_write) begin
      watch_entry_q <= u_top.u_egress.wr_entry;
    end
  end

  // Port image of the watched beat, as the interface specification packs it
  logic [ StreamWidth-1:0] expect_tdata;
  logic [OutUserWidth-1:0] expect_tuser;

  always_comb begin
    expect_tdata = '0;
    for (int i = 0; i < 4; i++) begin
      expect_tdata[16*i+:16] = 16'(watch_entry_q.sym[i]);
    end
    expect_tuser                = '0;
    expect_tuser[1]             = watch_entry_q.pilot;
    expect_tuser[2]             = watch_entry_q.jump_x;
    expect_tuser[3]             = watch_entry_q.jump_y;
    expect_tuser[4]             = watch_entry_q.slip_x;
    expect_tuser[5]             = watch_entry_q.slip_y;
    expect_tuser[10:8]          = watch_entry_q.level[0];
    expect_tuser[13:11]         = watch_entry_q.level[1];
    expect_tuser[16:14]         = watch_entry_q.level[2];
    expect_tuser[19:17]         = watch_entry_q.level[3];
    expect_tuser[24+:TurnWidth] = watch_entry_q.phase_x;
    expect_tuser[32+:TurnWidth] = watch_entry_q.phase_y;
  end

  // First symbol on the slot bus after its transfer, returned by its store
  // read, sent after exactly the beats accepted before it
  logic sym_ok;
  logic read_ok;
  logic out_ok;

  assign sym_ok  = watch_q != WatchSlot || on_slot == '0 || u_top.slot.sym == watch_sym_q;
  assign read_ok = watch_q != WatchRead || u_top.u_derot.store_data == watch_sym_q;
  assign out_ok  = !watch_out || (watch_q == WatchFifo && m_tdata == expect_tdata
      && m_tuser[OutUserWidth-1:1] == expect_tuser[OutUserWidth-1:1]
      && m_tlast == watch_entry_q.last);

  assign check_o[0] = sym_ok && read_ok && out_ok;

  // ===========================================================================
  // P4, input accepted within a bound
  // ===========================================================================

  // A flush runs from the end of a burst to its last flush slot, as seen at the
  // port and on the slot bus
  logic       open_q;
  logic [1:0] flushes_q;
  logic       flushing;
  count_t wait_q;
  logic   waiting;

  // A beat with tlast ends its burst, and a start beat ends the open burst, so
  // a held start beat with tlast is followed by two flushes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q    <= 1'b0;
      flushes_q <= '0;
    end else begin
      if (accept) begin
        open_q <= !tlast_i;
      end
      flushes_q <= flushes_q + 2'(accept && tlast_i) + 2'(accept && open_q && tuser_i[0])
          - 2'(last_flush);
    end
  end

  assign flushing = flushes_q != '0;
  assign waiting  = tvalid_i && !s_tready && tready_i && !flushing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (waiting) begin
      wait_q <= wait_q + 1'b1;
    end else begin
      wait_q <= '0;
    end
  end

  assign check_o[3] = wait_q < count_t'(AcceptBound);

  // ===========================================================================
  // Helper invariants
  // ===========================================================================

  logic [StoreWidth:0] store_fill;
  logic [         1:0] derot_pipe;
  count_t              unissued;
  count_t              half;
  count_t              lead;
  count_t              flush_left;

  assign store_fill = u_top.u_derot.write_ptr_q - u_top.u_derot.read_ptr_q;
  assign derot_pipe = 2'(u_top.u_derot.valid_q[0]) + 2'(u_top.u_derot.valid_q[1])
      + 2'(u_top.u_derot.valid_q[2]);
  assign half       = count_t'(u_top.u_ingest.burst_half_q);
  assign lead       = count_t'(u_top.u_ingest.lead_q);
  assign flush_left = count_t'(u_top.u_ingest.flush_left_q);

  // Emitting slots between the slot bus and the store read, counted at the
  // last distance beat of each slot
  localparam int unsigned LastCycle = slot_cycles(Cfg) - 1;

  count_t pipe_emits;

  assign pipe_emits = count_t'(u_top.u_metric.run_q && u_top.u_metric.slot_q.ctl.emit)
      + count_t'(u_top.u_metric.tag_valid_q[0] && u_top.u_metric.tag_cycle_q[0] == LastCycle
                 && u_top.u_metric.tag_slot_q[0].ctl.emit)
      + count_t'(u_top.u_metric.tag_valid_q[1] && u_top.u_metric.tag_cycle_q[1] == LastCycle
                 && u_top.u_metric.tag_slot_q[1].ctl.emit)
      + count_t'(u_top.u_window.beat_valid_q && u_top.u_window.beat_cycle_q == LastCycle
                 && u_top.u_window.beat_ctl_q.emit)
      + count_t'(u_top.u_window.tail_valid_q && u_top.u_window.tail_cycle_q == LastCycle
                 && u_top.u_window.tail_ctl_q.emit)
      + count_t'(u_top.u_window.est_valid_q) + count_t'(u_top.u_track.valid_q);

  // FIFO pointers wrap at Depth, which need not be a power of two
  count_t fifo_span;

  assign fifo_span = (u_top.u_egress.wr_ptr_q >= u_top.u_egress.rd_ptr_q)
      ? count_t'(u_top.u_egress.wr_ptr_q) - count_t'(u_top.u_egress.rd_ptr_q)
      : count_t'(u_top.u_egress.wr_ptr_q) + count_t'(Depth) - count_t'(u_top.u_egress.rd_ptr_q);

  // Symbols of the open burst whose emitting slot is still to come
  always_comb begin
    unique case (u_top.u_ingest.state_q)
      IngestOpen:  unissued = (lead < half) ? lead : half;
      IngestFlush: unissued = (lead >= half) ? flush_left
          : (flush_left > half - lead) ? flush_left - (half - lead) : '0;
      default:     unissued = '0;
    endcase
  end

  assign inv_o[0] = in_flight_q == hold + on_slot + count_t'(store_fill) + count_t'(derot_pipe);
  assign inv_o[1] = unread_q == hold + on_slot + count_t'(store_fill);
  assign inv_o[2] = unread_q == emits_q + count_t'(emit_issue) + unissued + hold;
  assign inv_o[3] = outstanding_q == in_flight_q + held;
  assign inv_o[4] = u_top.u_csr.shadow_q.half_window >= 1
      && u_top.u_csr.shadow_q.half_window <= HalfMax
      && u_top.u_csr.live.half_window >= 1 && u_top.u_csr.live.half_window <= HalfMax
      && (u_top.u_ingest.state_q == IngestIdle || (half >= 1 && half <= HalfMax));
  assign inv_o[5] = (u_top.u_ingest.state_q == IngestIdle
      || (lead >= 1 && lead <= 2 * half + 1))
      && (hold == '0 || (u_top.u_ingest.state_q != IngestOpen && credits != '0));
  assign inv_o[6] = u_top.u_ingest.state_q != IngestFlush
      || (flush_left >= 1 && flush_left <= half && lead + flush_left >= half + 1);
  assign inv_o[7] = count_t'(u_top.u_egress.wr_ptr_q) < count_t'(Depth)
      && count_t'(u_top.u_egress.rd_ptr_q) < count_t'(Depth)
      && count_t'(u_top.u_egress.count_q) == fifo_span
      + (u_top.u_egress.count_q == Depth ? count_t'(Depth) : '0);
  assign inv_o[8] = u_top.u_egress.skid_valid_q ? u_top.u_egress.head_valid_q
      && !u_top.u_egress.rd_valid_q : 1'b1;
  assign inv_o[9] = check_o[2];

  // Place of the watched symbol and its beat
  logic [StoreWidth-1:0] store_addr;
  logic [ FifoWidth-1:0] fifo_addr;
  count_t                fifo_offset;
  count_t                regs_ahead;
  count_t                ahead;
  logic                  fifo_ok;

  assign store_addr  = StoreWidth'(u_top.u_derot.read_ptr_q) + StoreWidth'(read_ahead_q);
  assign regs_ahead  = count_t'(u_top.u_egress.head_valid_q) + count_t'(u_top.u_egress.skid_valid_q)
      + count_t'(u_top.u_egress.rd_valid_q);
  assign fifo_offset = count_t'(u_top.u_egress.rd_ptr_q) + out_ahead_q - regs_ahead;
  assign fifo_addr   = FifoWidth'(fifo_offset >= count_t'(Depth) ? fifo_offset - count_t'(Depth)
      : fifo_offset);

  always_comb begin
    ahead = out_ahead_q;
    fifo_ok = 1'b0;
    if (u_top.u_egress.head_valid_q && ahead == 0) begin
      fifo_ok = u_top.u_egress.head_q == watch_entry_q;
    end else if (u_top.u_egress.skid_valid_q && ahead == 1) begin
      fifo_ok = u_top.u_egress.skid_q == watch_entry_q;
    end else if (u_top.u_egress.rd_valid_q && ahead == regs_ahead - 1) begin
      fifo_ok = u_top.u_egress.rd_entry == watch_entry_q;
    end else if (ahead >= regs_ahead) begin
      fifo_ok = ahead - regs_ahead < count_t'(u_top.u_egress.count_q)
          && u_top.u_egress.u_fifo.mem_q[fifo_addr] == watch_entry_q;
    end
  end

  assign inv_o[10] = watch_q != WatchSlot || (out_ahead_q == held + count_t'(derot_pipe) + read_ahead_q
      && (hold != '0 ? read_ahead_q == on_slot + count_t'(store_fill)
          && u_top.u_ingest.hold_sample_q == watch_sym_q
          : on_slot != '0 && read_ahead_q == count_t'(store_fill)));
  assign inv_o[11] = watch_q != WatchStore || (read_ahead_q < count_t'(store_fill)
      && u_top.u_derot.u_store.mem_q[store_addr] == watch_sym_q
      && out_ahead_q == held + count_t'(derot_pipe) + read_ahead_q);
  assign inv_o[12] = !(watch_q == WatchRead || watch_q == WatchPipe)
      || (write_ahead_q < count_t'(derot_pipe) && out_ahead_q == held + write_ahead_q);
  assign inv_o[13] = watch_q != WatchFifo || fifo_ok;
  assign inv_o[14] = watch_q == WatchIdle || watch_q == WatchDone || out_ahead_q < outstanding_q;
  assign inv_o[15] = emits_q == pipe_emits;
  assign inv_o[16] = watch_q <= WatchDone;
  assign inv_o[17] = open_q == (u_top.u_ingest.state_q == IngestOpen
      || (hold != '0 && !u_top.u_ingest.hold_last_q))
      && flushes_q == 2'(u_top.u_ingest.state_q == IngestFlush) + 2'(last_flush)
      + 2'(hold != '0 && u_top.u_ingest.hold_last_q);

  // ===========================================================================
  // Cover points
  // ===========================================================================

  assign cover_o[0] = watch_out;
  assign cover_o[1] = u_top.u_ingest.credits_q == '0;
  assign cover_o[2] = watch_write && out_ahead_q >= 2;
  assign cover_o[3] = wait_q == count_t'(AcceptBound - 1);
  assign cover_o[4] = u_top.u_egress.rd_valid_q && !u_top.u_egress.head_free;

endmodule
