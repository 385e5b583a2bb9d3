// -----------------------------------------------------------------------------
// kvr_csr_irq.sv : status counters and interrupt
// -----------------------------------------------------------------------------

module kvr_csr_irq
  import kvr_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    retire_i,
    input  logic                    converged_i,
    input  logic                    len_err_i,
    input  logic                    prof_err_i,
    input  logic                    write_refuse_i,
    input  logic                    submit_refuse_i,
    input  logic                    clear_i,
    input  logic [     IrqBits-1:0] irq_clear_i,
    input  logic                    enable_write_i,
    input  logic [     IrqBits-1:0] enable_i,
    output logic [AxiDataWidth-1:0] counters_o    [NumCounters],
    output logic [     IrqBits-1:0] irq_status_o,
    output logic [     IrqBits-1:0] irq_enable_o,
    output logic                    irq_o
);

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [NumCounters-1:0] cnt_inc;

  assign cnt_inc[CntDone]      = retire_i;
  assign cnt_inc[CntConv]      = retire_i && converged_i;
  assign cnt_inc[CntWrRefuse]  = write_refuse_i;
  assign cnt_inc[CntSubRefuse] = submit_refuse_i;
  assign cnt_inc[CntLenErr]    = retire_i && len_err_i;
  assign cnt_inc[CntProfErr]   = retire_i && prof_err_i;

  // A counter is clocked only when it counts or clears
  for (genvar i = 0; i < NumCounters; i++) begin : gen_cnt
    logic                    cnt_clk;
    logic [AxiDataWidth-1:0] value_q;

    kvr_icg u_icg (
        .clk_i    (clk_i),
        .en_i     (clear_i || cnt_inc[i]),
        .test_en_i(1'b0),
        .clk_o    (cnt_clk)
    );

    always_ff @(posedge cnt_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        value_q <= '0;
      end else if (clear_i) begin
        value_q <= '0;
      end else begin
        value_q <= value_q + 1'b1;
      end
    end

    assign counters_o[i] = value_q;
  end

  // ===========================================================================
  // Interrupt
  // ===========================================================================

  logic [IrqBits-1:0] irq_set;
  logic [IrqBits-1:0] irq_status_d;
  logic [IrqBits-1:0] irq_enable_d;
  logic [IrqBits-1:0] irq_status_q;
  logic [IrqBits-1:0] irq_enable_q;
  logic               irq_q;

  assign irq_set[IrqJobDone]      = cnt_inc[CntDone];
  assign irq_set[IrqSubmitRefuse] = cnt_inc[CntSubRefuse];
  assign irq_set[IrqWriteRefuse]  = cnt_inc[CntWrRefuse];
  assign irq_set[IrqLengthErr]    = cnt_inc[CntLenErr];
  assign irq_set[IrqProfileErr]   = cnt_inc[CntProfErr];

  assign irq_status_d = (irq_status_q & ~irq_clear_i) | irq_set;
  assign irq_enable_d = enable_write_i ? enable_i : irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q        <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq_status_o = irq_status_q;
  assign irq_enable_o = irq_enable_q;
  assign irq_o        = irq_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); assert_irq_follows_status :
  assert property (irq_o == |(irq_status_o & irq_enable_o));
  assert_set_wins :
  assert property (|irq_set |=> (irq_status_o & $past(irq_set)) == $past(irq_set));
`endif

endmodule
