// -----------------------------------------------------------------------------
// kvr_wram.sv : weight and offset memory with issue-order streams
// -----------------------------------------------------------------------------

module kvr_wram #(
    parameter kvr_pkg::kvr_cfg_t Cfg           = kvr_pkg::KvrDefaultCfg,
    parameter type               rd_edge_t     = logic,
    parameter type               wr_step_t     = logic,
    parameter type               wt_t          = logic,
    parameter type               wt_start_t    = logic,
    parameter type               wt_host_req_t = logic,
    parameter type               wt_host_rsp_t = logic
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  wt_start_t    wt_start_i,
    output logic         wt_rdy_o,
    // Only the slot and position of a read or write step matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input  rd_edge_t     rd_edge_i,
    output wt_t          rd_wt_o,
    input  wr_step_t     wr_step_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output wt_t          wr_wt_o,
    input  wt_host_req_t host_req_i,
    output wt_host_rsp_t host_rsp_o
);

  localparam int unsigned WordEdges     = 8;
  localparam int unsigned LaneWidth     = 3;
  localparam int unsigned WtWidth       = Cfg.WeightWidth + Cfg.OffsetWidth;
  localparam int unsigned EdgeWidth     = kvr_pkg::edge_w(Cfg);
  localparam int unsigned IterWidth     = kvr_pkg::iter_w(Cfg);
  localparam int unsigned IndexWidth    = EdgeWidth - LaneWidth;
  localparam int unsigned MemDepth      = Cfg.MaxIter * Cfg.MaxEdges / WordEdges;
  localparam int unsigned MemAddrWidth  = $clog2(MemDepth);
  localparam int unsigned FifoDepth     = 4;
  localparam int unsigned CountWidth    = $clog2(FifoDepth + 1);
  localparam int unsigned PosWidth      = kvr_pkg::pos_w(Cfg);
  localparam int unsigned BankDepth     = kvr_pkg::Slots * Cfg.MaxDegree;
  localparam int unsigned BankAddrWidth = kvr_pkg::SlotWidth + PosWidth;
  localparam int unsigned BankAddrBits  = $clog2(BankDepth);

  if (MemAddrWidth != IterWidth + IndexWidth || BankAddrBits != BankAddrWidth)
  begin : gen_bad_config
    $error("kvr_wram needs power-of-two MaxIter, MaxEdges and MaxDegree");
  end

  typedef wt_t [WordEdges-1:0] word_t;

  typedef enum logic {
    HostIdle,
    HostData
  } host_state_e;

  // ===========================================================================
  // Frame range and issue position
  // ===========================================================================

  logic                 start;
  logic [EdgeWidth-1:0] base_edge_q;
  logic [EdgeWidth-1:0] end_edge_q;
  logic [EdgeWidth-1:0] edge_q;
  logic [IterWidth-1:0] iter_q;

  logic                 consume;
  logic [LaneWidth-1:0] lane;
  logic                 range_end;
  logic                 word_end;
  logic [EdgeWidth-1:0] edge_next;
  logic [IterWidth-1:0] iter_next;

  assign start     = wt_start_i.valid;
  assign consume   = rd_edge_i.valid && !rd_edge_i.fin;
  assign lane      = edge_q[LaneWidth-1:0];
  assign range_end = edge_q == end_edge_q;
  assign word_end  = range_end || lane == LaneWidth'(WordEdges - 1);

  always_comb begin
    edge_next = edge_q;
    iter_next = iter_q;
    if (consume) begin
      if (range_end) begin
        edge_next = base_edge_q;
        iter_next = iter_q + 1'b1;
      end else begin
        edge_next = edge_q + 1'b1;
      end
    end
  end

  logic range_clk;

  kvr_icg u_range_gate (
      .clk_i    (clk_i),
      .en_i     (start),
      .test_en_i(1'b0),
      .clk_o    (range_clk)
  );

  always_ff @(posedge range_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      base_edge_q <= '0;
      end_edge_q  <= '0;
    end else begin
      base_edge_q <= wt_start_i.edge_base;
      end_edge_q  <= EdgeWidth'(wt_start_i.edge_base + wt_start_i.edge_count - 1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edge_q <= '0;
      iter_q <= '0;
    end else if (start) begin
      edge_q <= wt_start_i.edge_base;
      iter_q <= '0;
    end else begin
      edge_q <= edge_next;
      iter_q <= iter_next;
    end
  end

  // ===========================================================================
  // Weight streams of iterations t-1 and t
  // ===========================================================================

  logic                     prev_fetch;
  logic                     prev_grant;
  logic                     prev_pop;
  logic                     prev_valid;
  logic  [MemAddrWidth-1:0] prev_addr;
  logic  [  CountWidth-1:0] prev_count;
  wt_t                      prev_head;

  logic                     cur_fetch;
  logic                     cur_grant;
  logic                     cur_pop;
  logic                     cur_valid;
  logic  [MemAddrWidth-1:0] cur_addr;
  logic  [  CountWidth-1:0] cur_count;
  wt_t                      cur_head;

  word_t                    mem_rdata;

  assign cur_pop  = consume && word_end;
  assign prev_pop = consume && word_end && iter_q != '0;

  kvr_wram_stream #(
      .Cfg     (Cfg),
      .wt_t    (wt_t),
      .word_t  (word_t),
      .Depth   (FifoDepth),
      .LastIter(Cfg.MaxIter - 2)
  ) u_prev (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start),
      .first_word_i(wt_start_i.edge_base[EdgeWidth-1:LaneWidth]),
      .base_word_i (base_edge_q[EdgeWidth-1:LaneWidth]),
      .end_word_i  (end_edge_q[EdgeWidth-1:LaneWidth]),
      .fetch_o     (prev_fetch),
      .addr_o      (prev_addr),
      .grant_i     (prev_grant),
      .rdata_i     (mem_rdata),
      .pop_i       (prev_pop),
      .lane_i      (lane),
      .valid_o     (prev_valid),
      .head_o      (prev_head),
      .count_o     (prev_count)
  );

  kvr_wram_stream #(
      .Cfg     (Cfg),
      .wt_t    (wt_t),
      .word_t  (word_t),
      .Depth   (FifoDepth),
      .LastIter(Cfg.MaxIter - 1)
  ) u_cur (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start),
      .first_word_i(wt_start_i.edge_base[EdgeWidth-1:LaneWidth]),
      .base_word_i (base_edge_q[EdgeWidth-1:LaneWidth]),
      .end_word_i  (end_edge_q[EdgeWidth-1:LaneWidth]),
      .fetch_o     (cur_fetch),
      .addr_o      (cur_addr),
      .grant_i     (cur_grant),
      .rdata_i     (mem_rdata),
      .pop_i       (cur_pop),
      .lane_i      (lane),
      .valid_o     (cur_valid),
      .head_o      (cur_head),
      .count_o     (cur_count)
  );

  // ===========================================================================
  // Weight ready
  // ===========================================================================

  // wt_rdy_o is registered, so it must cover the read issued in the cycle it
  // is sampled as well as the one after. It therefore asks for the words of
  // the next two edges, counting a word from the cycle its read is granted.
  logic                  next_word_end;
  logic                  next_range_end;
  logic                  next_final;
  logic [CountWidth-1:0] cur_need;
  logic [CountWidth-1:0] prev_need;
  logic [CountWidth-1:0] cur_left;
  logic [CountWidth-1:0] prev_left;
  logic                  rdy_q;

  assign next_range_end = edge_next == end_edge_q;
  assign next_word_end  = next_range_end || edge_next[LaneWidth-1:0] == LaneWidth'(WordEdges - 1);
  assign next_final     = next_range_end && iter_next == IterWidth'(Cfg.MaxIter - 1);
  assign cur_left       = cur_count - CountWidth'(cur_pop);
  assign prev_left      = prev_count - CountWidth'(prev_pop);

  always_comb begin
    cur_need = (next_word_end && !next_final) ? CountWidth'(2) : CountWidth'(1);
    if (iter_next != '0) begin
      prev_need = cur_need;
    end else begin
      prev_need = CountWidth'(next_range_end);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdy_q <= 1'b0;
    end else begin
      rdy_q <= !start && cur_left >= cur_need && prev_left >= prev_need;
    end
  end

  // The registered flag still describes the old range in the start cycle
  assign wt_rdy_o = rdy_q && !start;

  // ===========================================================================
  // Memory port arbitration
  // ===========================================================================

  // A stream with at most one word left goes ahead of the host, and the host
  // goes ahead of a stream that is only topping up. The write of a host
  // read-modify-write takes the port in the cycle its read data returns.
  host_state_e                    host_state_q;
  logic                           host_read;
  logic                           host_write;
  logic                           host_grant;
  logic        [MemAddrWidth-1:0] host_addr;
  logic        [   LaneWidth-1:0] host_lane;
  logic                           rsp_valid_q;
  wt_t                            rsp_wt_q;
  word_t                          host_word;

  logic                           mem_req;
  logic        [MemAddrWidth-1:0] mem_addr;

  assign host_addr  = {host_req_i.iter, host_req_i.edge_index[EdgeWidth-1:LaneWidth]};
  assign host_lane  = host_req_i.edge_index[LaneWidth-1:0];
  assign host_read  = host_state_q == HostIdle && host_req_i.valid && !rsp_valid_q;
  assign host_write = host_state_q == HostData && host_req_i.write;

  always_comb begin
    cur_grant  = 1'b0;
    prev_grant = 1'b0;
    host_grant = 1'b0;
    if (!start && !host_write) begin
      if (cur_fetch && cur_count < CountWidth'(2)) begin
        cur_grant = 1'b1;
      end else if (prev_fetch && prev_count < CountWidth'(2)) begin
        prev_grant = 1'b1;
      end else if (host_read) begin
        host_grant = 1'b1;
      end else if (cur_fetch) begin
        cur_grant = 1'b1;
      end else if (prev_fetch) begin
        prev_grant = 1'b1;
      end
    end
  end

  always_comb begin
    if (host_write || host_grant) begin
      mem_addr = host_addr;
    end else if (cur_grant) begin
      mem_addr = cur_addr;
    end else begin
      mem_addr = prev_addr;
    end
  end

  assign mem_req = host_write || host_grant || cur_grant || prev_grant;

  always_comb begin
    host_word            = mem_rdata;
    host_word[host_lane] = host_req_i.wt;
  end

  kvr_ram_1rw #(
      .Depth(MemDepth),
      .Width(WordEdges * WtWidth)
  ) u_mem (
      .clk_i  (clk_i),
      .req_i  (mem_req),
      .we_i   (host_write),
      .addr_i (mem_addr),
      .wdata_i(host_word),
      .rdata_o(mem_rdata)
  );

  // ===========================================================================
  // Host access
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_state_q <= HostIdle;
      rsp_valid_q  <= 1'b0;
    end else begin
      rsp_valid_q <= host_state_q == HostData;
      if (host_grant) begin
        host_state_q <= HostData;
      end else begin
        host_state_q <= HostIdle;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rsp_wt_q <= mem_rdata[host_lane];
  end

  always_comb begin
    host_rsp_o       = '0;
    host_rsp_o.valid = rsp_valid_q;
    host_rsp_o.wt    = rsp_wt_q;
  end

  // ===========================================================================
  // Iteration t-1 weight and write banks
  // ===========================================================================

  wt_t                      rd_wt_q;
  logic                     bank_we_q;
  logic [BankAddrWidth-1:0] bank_waddr_q;
  wt_t                      bank_wdata_q;

  // Iteration 0 has no previous weight. It reads as zero so an unwritten
  // FIFO entry never reaches the check-node unit.
  always_ff @(posedge clk_i) begin
    rd_wt_q      <= (iter_q == '0) ? '0 : prev_head;
    bank_waddr_q <= {rd_edge_i.slot, rd_edge_i.pos};
    bank_wdata_q <= cur_head;
  end

  // The bank write lands in R1, so a slot handed over in the cycle of its old
  // layer's last write step still returns the old weight to that step.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_we_q <= 1'b0;
    end else begin
      bank_we_q <= consume;
    end
  end

  assign rd_wt_o = rd_wt_q;

  // The banks take one register-file macro, which is smaller than 864 flops
  // with their clock gates and a 96-way read multiplexer
  kvr_ram_1r1w #(
      .Depth     (BankDepth),
      .Width     (WtWidth),
      .ForceMacro(1'b1)
  ) u_bank (
      .clk_i  (clk_i),
      .re_i   (wr_step_i.valid),
      .raddr_i({wr_step_i.slot, wr_step_i.pos}),
      .rdata_o(wr_wt_o),
      .we_i   (bank_we_q),
      .waddr_i(bank_waddr_q),
      .wdata_i(bank_wdata_q)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_issue_has_weights :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      consume |-> cur_valid && (iter_q == '0 || prev_valid));

  a_no_issue_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(consume && start));

  a_issue_iteration :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      consume |-> rd_edge_i.iter0 == (iter_q == '0));

  a_issue_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      consume |-> int'(rd_edge_i.slot) < kvr_pkg::Slots);

  a_step_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_step_i.valid |-> int'(wr_step_i.slot) < kvr_pkg::Slots);

  a_start_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start |-> wt_start_i.edge_count != '0 &&
      int'(wt_start_i.edge_base) + int'(wt_start_i.edge_count) <= Cfg.MaxEdges);

  logic host_waiting;

  assign host_waiting = host_req_i.valid && !host_rsp_o.valid;

  a_host_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_waiting |=> $stable(host_req_i));

  a_host_rsp_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      host_rsp_o.valid |-> host_req_i.valid ##1 !host_rsp_o.valid);
`endif

endmodule
