// -----------------------------------------------------------------------------
// kvr_bps_flow_checks.sv : symbol flow assertions bound into kvr_bps_top
// -----------------------------------------------------------------------------

module kvr_bps_flow_checks
  import kvr_bps_pkg::*;
#(
    parameter kvr_bps_cfg_t Cfg         = KvrBpsDefaultCfg,
    // Proved at C = 2 and C = 4 with the bounds of 3 and 7. A held start beat
    // issues C cycles after the last flush slot and the ready rises C cycles
    // later, so every build takes 2C - 1.
    parameter int unsigned  AcceptBound = 2 * slot_cycles(Cfg) - 1,
    localparam int unsigned EntryWidth  = 4 * Cfg.SampleWidth + 4 * LevelWidth
        + 2 * turn_w(Cfg) + 6
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic [ StreamWidth-1:0] s_axis_tdata,
    input logic [ InUserWidth-1:0] s_axis_tuser,
    input logic                    s_axis_tvalid,
    input logic                    s_axis_tready,
    input logic                    s_axis_tlast,
    input logic [ StreamWidth-1:0] m_axis_tdata,
    // START is formed at the output and not part of the FIFO entry
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [OutUserWidth-1:0] m_axis_tuser,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    m_axis_tvalid,
    input logic                    m_axis_tready,
    input logic                    m_axis_tlast,
    input logic                    slot_valid,
    input logic                    slot_last,
    input logic                    store_read,
    input logic [4*Cfg.SampleWidth-1:0] store_data,
    input logic                    fifo_write,
    input logic [  EntryWidth-1:0] fifo_entry,
    input logic [             7:0] fifo_count,
    input logic [             7:0] credits,
    input logic                    credit,
    input logic                    hold,
    input logic [             2:0] out_regs
);

  localparam int unsigned Depth       = out_depth(Cfg);
  localparam int unsigned SampleWidth = Cfg.SampleWidth;
  localparam int unsigned SymWidth    = 4 * SampleWidth;
  localparam int unsigned TurnWidth   = turn_w(Cfg);

  localparam logic signed [15:0] SampleHigh = 16'((1 << (SampleWidth - 1)) - 1);
  localparam logic signed [15:0] SampleLow  = -SampleHigh - 16'sd1;

  typedef logic signed [SampleWidth-1:0] sample_t;

  // Mirror of the FIFO entry of kvr_bps_egress
  typedef struct packed {
    sample_t [3:0]              sym;
    logic [3:0][LevelWidth-1:0] level;
    logic [TurnWidth-1:0]       phase_x;
    logic [TurnWidth-1:0]       phase_y;
    logic                       last;
    logic                       pilot;
    logic                       jump_x;
    logic                       jump_y;
    logic                       slip_x;
    logic                       slip_y;
  } entry_t;

  function automatic sample_t saturate(logic signed [15:0] value);
    if (value > SampleHigh) begin
      return sample_t'(SampleHigh);
    end else if (value < SampleLow) begin
      return sample_t'(SampleLow);
    end
    return sample_t'(value);
  endfunction

  // ===========================================================================
  // Symbol queues
  // ===========================================================================

  logic accept;
  logic pop;
  logic read_done_q;

  logic [SymWidth-1:0] in_sym;
  logic [SymWidth-1:0] store_queue[$];
  entry_t              out_queue  [$];
  logic [SymWidth-1:0] read_expect_q;
  logic                read_known_q;
  entry_t              out_expect;
  logic                out_known;
  int unsigned         in_flight;

  assign accept = s_axis_tvalid && s_axis_tready;
  assign pop    = m_axis_tvalid && m_axis_tready;

  for (genvar i = 0; i < 4; i++) begin : g_in_sym
    assign in_sym[i*SampleWidth+:SampleWidth] = saturate(s_axis_tdata[16*i+:16]);
  end

  assign out_known  = out_queue.size() != 0;
  assign out_expect = out_known ? out_queue[0] : '0;

  // Reset drops every symbol in flight, as the block does
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_queue.delete();
      out_queue.delete();
      read_done_q  <= 1'b0;
      read_known_q <= 1'b0;
      in_flight    <= 0;
    end else begin
      read_done_q  <= store_read;
      read_known_q <= store_read && store_queue.size() != 0;
      if (store_read && store_queue.size() != 0) begin
        read_expect_q <= store_queue.pop_front();
      end
      if (accept) begin
        store_queue.push_back(in_sym);
      end
      if (pop && out_known) begin
        void'(out_queue.pop_front());
      end
      if (fifo_write) begin
        out_queue.push_back(entry_t'(fifo_entry));
      end
      in_flight <= in_flight + 32'(accept) - 32'(fifo_write);
    end
  end

  // Port image of the oldest written beat
  logic [ StreamWidth-1:0] expect_tdata;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OutUserWidth-1:0] expect_tuser;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    expect_tdata = '0;
    for (int i = 0; i < 4; i++) begin
      expect_tdata[16*i+:16] = 16'(out_expect.sym[i]);
    end
    expect_tuser                = '0;
    expect_tuser[1]             = out_expect.pilot;
    expect_tuser[2]             = out_expect.jump_x;
    expect_tuser[3]             = out_expect.jump_y;
    expect_tuser[4]             = out_expect.slip_x;
    expect_tuser[5]             = out_expect.slip_y;
    expect_tuser[10:8]          = out_expect.level[0];
    expect_tuser[13:11]         = out_expect.level[1];
    expect_tuser[16:14]         = out_expect.level[2];
    expect_tuser[19:17]         = out_expect.level[3];
    expect_tuser[24+:TurnWidth] = out_expect.phase_x;
    expect_tuser[32+:TurnWidth] = out_expect.phase_y;
  end

  // ===========================================================================
  // Flush window
  // ===========================================================================

  // A beat with tlast ends its burst and a start beat ends the open burst. A
  // flush runs until the slot with the last flag.
  logic       open_q;
  logic [1:0] flushes_q;
  logic       waiting;
  logic [7:0] held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q    <= 1'b0;
      flushes_q <= '0;
    end else begin
      if (accept) begin
        open_q <= !s_axis_tlast;
      end
      flushes_q <= flushes_q + 2'(accept && s_axis_tlast) + 2'(accept && open_q && s_axis_tuser[0])
          - 2'(slot_valid && slot_last);
    end
  end

  assign waiting = s_axis_tvalid && !s_axis_tready && m_axis_tready && flushes_q == '0;
  assign held    = fifo_count + 8'(out_regs[0]) + 8'(out_regs[1]) + 8'(out_regs[2]);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // P1, every symbol leaves once and in order
  a_flow_store_order :
  assert property (read_done_q |-> read_known_q && store_data == read_expect_q)
  else $error("kvr_bps_flow_checks: symbol store read out of order");

  a_flow_no_extra_beat :
  assert property (fifo_write |-> in_flight != 0)
  else $error("kvr_bps_flow_checks: output beat without an accepted symbol");

  a_flow_output_order :
  assert property (pop |-> out_known && m_axis_tdata == expect_tdata
      && m_axis_tuser[OutUserWidth-1:1] == expect_tuser[OutUserWidth-1:1]
      && m_axis_tlast == out_expect.last)
  else $error("kvr_bps_flow_checks: output beat out of order");

  // P2, the output FIFO never overflows
  a_flow_fifo_room :
  assert property (fifo_write |-> fifo_count < 8'(Depth))
  else $error("kvr_bps_flow_checks: output FIFO overflow");

  // P3, credits equal the free entries less the symbols in flight. A start
  // beat in the hold register takes its credit when it issues.
  a_flow_credits :
  assert property (32'(credits) + in_flight + 32'(held) + 32'(credit) == Depth + 32'(hold))
  else $error("kvr_bps_flow_checks: credit count %0d off", credits);

  // P4, accepted within the bound while the output is ready and no flush runs
  a_flow_accept_bound :
  assert property (waiting [* AcceptBound - 1] |=> !waiting)
  else $error("kvr_bps_flow_checks: input beat waiting %0d cycles", AcceptBound);

endmodule
