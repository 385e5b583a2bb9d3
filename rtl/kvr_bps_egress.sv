// -----------------------------------------------------------------------------
// kvr_bps_egress.sv : output FIFO and stream packing
// -----------------------------------------------------------------------------

module kvr_bps_egress
  import kvr_bps_pkg::*;
#(
    parameter kvr_bps_cfg_t Cfg    = KvrBpsDefaultCfg,
    parameter type          beat_t = logic
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    beat_valid_i,
    // The start flag is recovered on the way out, see below
    /* verilator lint_off UNUSEDSIGNAL */
    input  beat_t                   beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [ StreamWidth-1:0] m_axis_tdata_o,
    output logic [OutUserWidth-1:0] m_axis_tuser_o,
    output logic                    m_axis_tvalid_o,
    input  logic                    m_axis_tready_i,
    output logic                    m_axis_tlast_o,
    output logic                    credit_o
);

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int unsigned SampleWidth = Cfg.SampleWidth;
  localparam int unsigned TurnWidth   = turn_w(Cfg);
  localparam int unsigned Depth       = out_depth(Cfg);
  localparam int unsigned AddrWidth   = $clog2(Depth);
  localparam int unsigned CountWidth  = $clog2(Depth + 1);
  localparam int unsigned Components  = 4;

  // Cycles from beat_valid_i to m_axis_tvalid_o with an empty FIFO
  localparam int unsigned Latency = 3;

  typedef logic signed [SampleWidth-1:0] sample_t;
  typedef logic [LevelWidth-1:0] level_t;
  typedef logic [AddrWidth-1:0] addr_t;

  // The FIFO keeps the beat without its start flag, which fits one 64-bit
  // register-file row in the default build. A beat starts a burst exactly
  // when the beat before it was the last of a burst, or when it is the first
  // beat after reset, so the flag is recovered on the way out.
  typedef struct packed {
    sample_t [Components-1:0] sym;
    level_t [Components-1:0]  level;
    logic [TurnWidth-1:0]     phase_x;
    logic [TurnWidth-1:0]     phase_y;
    logic                     last;
    logic                     pilot;
    logic                     jump_x;
    logic                     jump_y;
    logic                     slip_x;
    logic                     slip_y;
  } entry_t;

  localparam int unsigned EntryWidth = $bits(entry_t);

  function automatic addr_t advance(addr_t ptr);
    return (ptr == addr_t'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // ===========================================================================
  // FIFO storage
  // ===========================================================================

  entry_t                  wr_entry;
  entry_t                  rd_entry;
  addr_t                   wr_ptr_q;
  addr_t                   rd_ptr_q;
  logic   [CountWidth-1:0] count_q;
  logic                    read_issue;
  logic                    rd_valid_q;

  assign wr_entry.sym[0]  = beat_i.sym.xi;
  assign wr_entry.sym[1]  = beat_i.sym.xq;
  assign wr_entry.sym[2]  = beat_i.sym.yi;
  assign wr_entry.sym[3]  = beat_i.sym.yq;
  assign wr_entry.level[0] = beat_i.level_xi;
  assign wr_entry.level[1] = beat_i.level_xq;
  assign wr_entry.level[2] = beat_i.level_yi;
  assign wr_entry.level[3] = beat_i.level_yq;
  assign wr_entry.phase_x = beat_i.phase_x;
  assign wr_entry.phase_y = beat_i.phase_y;
  assign wr_entry.last    = beat_i.last;
  assign wr_entry.pilot   = beat_i.pilot;
  assign wr_entry.jump_x  = beat_i.jump_x;
  assign wr_entry.jump_y  = beat_i.jump_y;
  assign wr_entry.slip_x  = beat_i.slip_x;
  assign wr_entry.slip_y  = beat_i.slip_y;

  // Forced to a macro because the array of about 2,500 bits in the default
  // build would take over 15,000 cells as flops
  kvr_ram_1r1w #(
      .Depth     (Depth),
      .Width     (EntryWidth),
      .ForceMacro(1'b1)
  ) u_fifo (
      .clk_i  (clk_i),
      .re_i   (read_issue),
      .raddr_i(rd_ptr_q),
      .rdata_o(rd_entry),
      .we_i   (beat_valid_i),
      .waddr_i(wr_ptr_q),
      .wdata_i(wr_entry)
  );

  // ===========================================================================
  // Read scheduling
  // ===========================================================================

  // Two output registers take the read in flight. A read can then be issued
  // in every cycle in which the head leaves.
  logic       head_valid_q;
  logic       skid_valid_q;
  logic       pop;
  logic       head_free;
  logic [1:0] held;

  assign pop        = head_valid_q && m_axis_tready_i;
  assign head_free  = !head_valid_q || pop;
  assign held       = 2'(head_valid_q) + 2'(skid_valid_q) + 2'(rd_valid_q) - 2'(pop);
  assign read_issue = (count_q != '0) && (held <= 2'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      count_q    <= '0;
      rd_valid_q <= 1'b0;
    end else begin
      if (beat_valid_i) begin
        wr_ptr_q <= advance(wr_ptr_q);
      end
      if (read_issue) begin
        rd_ptr_q <= advance(rd_ptr_q);
      end
      count_q    <= count_q + CountWidth'(beat_valid_i) - CountWidth'(read_issue);
      rd_valid_q <= read_issue;
    end
  end

  // ===========================================================================
  // Output registers
  // ===========================================================================

  entry_t head_q;
  entry_t skid_q;
  logic   after_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (head_free) begin
      head_valid_q <= skid_valid_q || rd_valid_q;
      skid_valid_q <= skid_valid_q && rd_valid_q;
    end else if (rd_valid_q) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_free) begin
      head_q <= skid_valid_q ? skid_q : rd_entry;
    end
    if (rd_valid_q && (skid_valid_q || !head_free)) begin
      skid_q <= rd_entry;
    end
  end

  // Start of the head beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_last_q <= 1'b1;
    end else if (pop) begin
      after_last_q <= head_q.last;
    end
  end

  // ===========================================================================
  // Stream packing
  // ===========================================================================

  always_comb begin
    m_axis_tdata_o = '0;
    for (int i = 0; i < Components; i++) begin
      m_axis_tdata_o[16*i+:16] = 16'(head_q.sym[i]);
    end
  end

  always_comb begin
    m_axis_tuser_o                = '0;
    m_axis_tuser_o[0]             = after_last_q;
    m_axis_tuser_o[1]             = head_q.pilot;
    m_axis_tuser_o[2]             = head_q.jump_x;
    m_axis_tuser_o[3]             = head_q.jump_y;
    m_axis_tuser_o[4]             = head_q.slip_x;
    m_axis_tuser_o[5]             = head_q.slip_y;
    m_axis_tuser_o[10:8]          = head_q.level[0];
    m_axis_tuser_o[13:11]         = head_q.level[1];
    m_axis_tuser_o[16:14]         = head_q.level[2];
    m_axis_tuser_o[19:17]         = head_q.level[3];
    m_axis_tuser_o[24+:TurnWidth] = head_q.phase_x;
    m_axis_tuser_o[32+:TurnWidth] = head_q.phase_y;
  end

  assign m_axis_tvalid_o = head_valid_q;
  assign m_axis_tlast_o  = head_valid_q && head_q.last;

  // ===========================================================================
  // Credits
  // ===========================================================================

  logic credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= 1'b0;
    end else begin
      credit_q <= pop;
    end
  end

  assign credit_o = credit_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking

  a_no_valid_in_reset :
  assert property (!rst_ni |-> !m_axis_tvalid_o && !m_axis_tlast_o && !credit_o);

  a_axis_hold :
  assert property (disable iff (!rst_ni) m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o
      && $stable(m_axis_tdata_o) && $stable(m_axis_tuser_o) && $stable(m_axis_tlast_o));

  a_fifo_no_overflow :
  assert property (disable iff (!rst_ni) beat_valid_i |-> count_q < CountWidth'(Depth));

  a_fifo_bound :
  assert property (disable iff (!rst_ni) count_q <= CountWidth'(Depth));

  a_fifo_no_underflow :
  assert property (disable iff (!rst_ni) read_issue |-> count_q != '0);

  a_skid_room :
  assert property (disable iff (!rst_ni) rd_valid_q && skid_valid_q |-> head_free);

  a_output_bound :
  assert property (disable iff (!rst_ni)
      32'(head_valid_q) + 32'(skid_valid_q) + 32'(rd_valid_q) <= 2);

  // The start flag that the FIFO drops follows the last flag of the beat
  // before, as the derotator marks it
  logic write_after_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_after_last_q <= 1'b1;
    end else if (beat_valid_i) begin
      write_after_last_q <= beat_i.last;
    end
  end

  a_start_after_last :
  assert property (disable iff (!rst_ni) beat_valid_i |-> beat_i.start == write_after_last_q);

  a_latency :
  assert property (disable iff (!rst_ni) beat_valid_i && count_q == '0 && !head_valid_q
      && !skid_valid_q && !rd_valid_q |-> ##Latency m_axis_tvalid_o);
`endif

endmodule
