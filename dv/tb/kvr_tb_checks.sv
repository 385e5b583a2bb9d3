// -----------------------------------------------------------------------------
// kvr_tb_checks.sv : port protocol and job order checks
// -----------------------------------------------------------------------------

module kvr_tb_checks (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [16:0] s_axil_awaddr,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [16:0] s_axil_araddr,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [63:0] s_axis_tdata,
    input logic        s_axis_tvalid,
    input logic        s_axis_tready,
    input logic        s_axis_tlast,
    input logic [63:0] m_axis_tdata,
    input logic [ 7:0] m_axis_tkeep,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic        m_axis_tlast,
    input logic        irq_o
);

  localparam logic [16:0] RegJobSubmit = kvr_pkg::RegJobSubmit;
  localparam logic [16:0] RegIrqStatus = kvr_pkg::RegIrqStatus;
  localparam logic [16:0] RegIrqEnable = kvr_pkg::RegIrqEnable;
  localparam int unsigned TagWidth = kvr_pkg::TagWidth;

  // Edges from a status beat to irq_o high: two for IRQ_STATUS, one for irq_o
  // and one for sampling
  localparam int unsigned IrqLatency = 4;

  // Status beat flags
  localparam int unsigned StatusLengthErr = 25;
  localparam int unsigned StatusProfileErr = 26;

  // TAG, ITERATIONS, CONVERGED, LENGTH_ERR, PROFILE_ERR and BITS_CHANGED
  localparam logic [63:0] StatusFields = 64'h0000_FFFF_073F_FFFF;

  // ===========================================================================
  // Edges since reset release
  // ===========================================================================

  // Edge 1 is the first rising edge of clk_i that samples rst_ni high.
  int unsigned edges;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) edges <= 0;
    else if (edges < 3) edges <= edges + 1;
  end

  // ===========================================================================
  // Register monitor
  // ===========================================================================

  // Address bits 1 and 0 are ignored by the slave
  function automatic bit is_register(logic [16:0] addr, logic [16:0] register);
    return (addr & ~17'h3) == (register & ~17'h3);
  endfunction

  function automatic logic [63:0] kept_bytes(logic [7:0] keep);
    logic [63:0] mask;
    for (int i = 0; i < 8; i++) mask[8*i+:8] = {8{keep[i]}};
    return mask;
  endfunction

  logic        [                16:0] write_addr;
  logic        [                16:0] read_addr;
  bit                                 irq_due;
  logic        [        TagWidth-1:0] write_data;
  bit                                 have_addr;
  bit                                 have_data;
  bit                                 submit_seen;
  bit                                 read_open;
  logic        [        TagWidth-1:0] jobs        [$];
  int unsigned                        job_count;
  logic        [kvr_pkg::IrqBits-1:0] irq_enable;
  int unsigned                        enable_age;
  int unsigned                        irq_wait;
  logic        [kvr_pkg::IrqBits-1:0] irq_cause;
  logic        [kvr_pkg::IrqBits-1:0] retire_bits;
  bit                                 enable_write;
  bit                                 submit_write;
  int unsigned                        jobs_accepted;
  int unsigned                        frames_closed;

  initial
    forever begin
      @(posedge clk_i or negedge rst_ni);
      if (!rst_ni) begin
        have_addr   <= 1'b0;
        have_data   <= 1'b0;
        submit_seen <= 1'b0;
        read_open   <= 1'b0;
        irq_due     <= 1'b0;
        irq_enable  <= '0;
        enable_age  <= 0;
        irq_wait    <= 0;
        irq_cause   <= '0;
        jobs_accepted <= 0;
        frames_closed <= 0;
        jobs.delete();
        job_count <= 0;
        kvr_tb_pkg::jobs_outstanding = 0;
      end else begin
        if (enable_age < 2) enable_age <= enable_age + 1;

        if (s_axil_awvalid && s_axil_awready) begin
          write_addr <= s_axil_awaddr;
          have_addr  <= 1'b1;
        end
        if (s_axil_wvalid && s_axil_wready) begin
          write_data <= s_axil_wdata[TagWidth-1:0];
          have_data  <= 1'b1;
        end
        if ((s_axil_awvalid && s_axil_awready && is_register(
                s_axil_awaddr, RegJobSubmit
            )) || (have_addr && is_register(
                write_addr, RegJobSubmit
            ) && s_axil_wvalid && s_axil_wready)) begin
          submit_seen <= 1'b1;
        end

        if (s_axil_bvalid && s_axil_bready) begin
          kvr_tb_pkg::check(have_addr && have_data, "write response without address and data");
          have_addr <= 1'b0;
          have_data <= 1'b0;
          if (is_register(write_addr, RegJobSubmit) && s_axil_bresp == kvr_pkg::RespOkay) begin
            jobs_accepted <= jobs_accepted + 1;
            jobs.push_back(write_data[TagWidth-1:0]);
            job_count <= jobs.size();
            kvr_tb_pkg::jobs_outstanding = jobs.size();
          end
          if (is_register(write_addr, RegIrqEnable) && s_axil_bresp == kvr_pkg::RespOkay) begin
            irq_enable <= write_data[kvr_pkg::IrqBits-1:0];
            enable_age <= 0;
          end
        end

        if (s_axil_rvalid && s_axil_rready) read_open <= 1'b0;

        // Every frame, a dropped tail included, closes with one tlast beat
        if (s_axis_tvalid && s_axis_tready && s_axis_tlast) frames_closed <= frames_closed + 1;

        // An enabled status bit seen by a read must already drive irq_o
        if (s_axil_arvalid && s_axil_arready) begin
          read_addr <= s_axil_araddr;
          read_open <= 1'b1;
        end
        if (irq_due) kvr_tb_pkg::check(irq_o, "IRQ_STATUS read an enabled bit, irq_o low");
        irq_due <= s_axil_rvalid && s_axil_rready && is_register(
            read_addr, RegIrqStatus
        ) && s_axil_rresp == kvr_pkg::RespOkay &&
            (s_axil_rdata[kvr_pkg::IrqBits-1:0] & irq_enable) != '0;

        // A retirement that sets an enabled bit (JOB_DONE, LENGTH_ERR or
        // PROFILE_ERR) raises irq_o in time, whatever write to IRQ_STATUS meets
        // it, because the set wins over the clear
        if (irq_wait != 0) begin
          if (irq_o) begin
            kvr_tb_pkg::check_pass();
            irq_wait <= 0;
          end else if (irq_wait == 1) begin
            kvr_tb_pkg::check_fail($sformatf(
                                   "irq_o low %0d edges after a retirement setting enabled IRQ_STATUS bits %05b",
                                   IrqLatency,
                                   irq_cause
                                   ));
            irq_wait <= 0;
          end else begin
            irq_wait <= irq_wait - 1;
          end
        end

        // A retirement during an open wait keeps the earlier deadline, so
        // back-to-back retirements cannot stretch it
        if (enable_write) begin
          irq_wait <= 0;
        end else if (m_axis_tvalid && m_axis_tready && m_axis_tlast
                     && (retire_bits & irq_enable) != '0 && enable_age >= 2) begin
          if (irq_wait == 0 || irq_o) begin
            irq_wait  <= IrqLatency;
            irq_cause <= retire_bits & irq_enable;
          end else begin
            irq_cause <= irq_cause | (retire_bits & irq_enable);
          end
        end

        // Bytes of a data beat outside tkeep hold no decided bits and are 0
        if (m_axis_tvalid && m_axis_tready && !m_axis_tlast) begin
          kvr_tb_pkg::check((m_axis_tdata & ~kept_bytes(m_axis_tkeep)) == '0, $sformatf(
                            "data beat %016h keep %02h: bytes outside tkeep not 0",
                            m_axis_tdata,
                            m_axis_tkeep
                            ));
        end

        // Every status beat belongs to the oldest accepted job
        if (m_axis_tvalid && m_axis_tready && m_axis_tlast) begin
          if (jobs.size() == 0) begin
            kvr_tb_pkg::check_fail(
                $sformatf("status beat tag %04h with no job outstanding", m_axis_tdata[TagWidth-1:0]
                ));
          end else begin
            kvr_tb_pkg::check(
                m_axis_tdata[TagWidth-1:0] == jobs[0], $sformatf(
                "status beat tag %04h, oldest job tag %04h", m_axis_tdata[TagWidth-1:0], jobs[0]));
            kvr_tb_pkg::check(
                (m_axis_tdata & ~StatusFields) == '0 && m_axis_tkeep == '1
                               && (m_axis_tdata[26] || m_axis_tdata[21:16] inside {[1 : 32]}),
                $sformatf(
                "status beat %016h keep %02h: reserved bits set or iterations out of range",
                m_axis_tdata,
                m_axis_tkeep
                ));
            void'(jobs.pop_front());
            job_count <= jobs.size();
            kvr_tb_pkg::jobs_outstanding = jobs.size();
          end
        end
      end
    end

  // ===========================================================================
  // Reset and release
  // ===========================================================================

  default clocking @(posedge clk_i);
  endclocking

  assign enable_write = (s_axil_awvalid && is_register(s_axil_awaddr, RegIrqEnable))
      || (have_addr && is_register(write_addr, RegIrqEnable));

  always_comb begin
    retire_bits = '0;
    retire_bits[kvr_pkg::IrqJobDone] = 1'b1;
    retire_bits[kvr_pkg::IrqLengthErr] = m_axis_tdata[StatusLengthErr];
    retire_bits[kvr_pkg::IrqProfileErr] = m_axis_tdata[StatusProfileErr];
  end

  assign submit_write = (s_axil_awvalid && is_register(s_axil_awaddr, RegJobSubmit))
      || (have_addr && is_register(write_addr, RegJobSubmit));

  logic any_ready;
  assign any_ready = s_axil_awready || s_axil_wready || s_axil_arready || s_axis_tready;

  logic any_valid;
  assign any_valid = s_axil_bvalid || s_axil_rvalid || m_axis_tvalid;

  assert_ready_in_reset :
  assert property (!rst_ni |-> !any_ready && !any_valid && !m_axis_tlast && !irq_o)
  else kvr_tb_pkg::check_fail("ready, valid, m_axis_tlast or irq_o high in reset");

  assert_ready_at_edge1 :
  assert property (rst_ni && edges == 0 |-> !any_ready)
  else kvr_tb_pkg::check_fail("ready high at the first edge after reset");

  assert_aw_at_edge2 :
  assert property (rst_ni && edges == 1 && s_axil_awvalid |-> s_axil_awready)
  else kvr_tb_pkg::check_fail("write address presented at release not accepted at edge 2");

  assert_w_at_edge2 :
  assert property (rst_ni && edges == 1 && s_axil_wvalid |-> s_axil_wready)
  else kvr_tb_pkg::check_fail("write data presented at release not accepted at edge 2");

  assert_ar_at_edge2 :
  assert property (rst_ni && edges == 1 && s_axil_arvalid && !s_axil_awvalid && !s_axil_wvalid
                   |-> s_axil_arready)
  else kvr_tb_pkg::check_fail("read address presented at release not accepted at edge 2");

  assert_no_input_before_job :
  assert property (rst_ni && !submit_seen |-> !s_axis_tready)
  else kvr_tb_pkg::check_fail("s_axis_tready high before any job submission");

  // A frame still open counts as waiting, which covers a dropped tail
  assert_input_for_job :
  assert property (rst_ni && s_axis_tready |-> jobs_accepted > frames_closed || submit_write)
  else kvr_tb_pkg::check_fail("s_axis_tready high with every accepted job's frame closed");

  assert_no_output_without_job :
  assert property (rst_ni && m_axis_tvalid |-> job_count != 0)
  else kvr_tb_pkg::check_fail("m_axis_tvalid high with no job outstanding");

  assert_irq_disabled :
  assert property (rst_ni && irq_enable == '0 && enable_age >= 2 && !(have_addr && is_register(
      write_addr, RegIrqEnable
  )) |-> !irq_o)
  else kvr_tb_pkg::check_fail("irq_o high with every interrupt disabled");

  // ===========================================================================
  // Handshakes of the DUT outputs
  // ===========================================================================

  assert_b_held :
  assert property (disable iff (!rst_ni)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else kvr_tb_pkg::check_fail("BVALID dropped or BRESP changed before BREADY");

  assert_r_held :
  assert property (disable iff (!rst_ni)
                   s_axil_rvalid && !s_axil_rready
                   |=> s_axil_rvalid && $stable(
      s_axil_rresp
  ) && $stable(
      s_axil_rdata
  ))
  else kvr_tb_pkg::check_fail("RVALID dropped or R payload changed before RREADY");

  assert_m_axis_held :
  assert property (disable iff (!rst_ni)
                   m_axis_tvalid && !m_axis_tready
                   |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tkeep
  ) && $stable(
      m_axis_tlast
  ))
  else kvr_tb_pkg::check_fail("m_axis_tvalid dropped or payload changed before tready");

  assert_r_after_read :
  assert property (rst_ni && s_axil_rvalid |-> read_open)
  else kvr_tb_pkg::check_fail("RVALID without an accepted read address");

  assert_b_after_write :
  assert property (rst_ni && s_axil_bvalid |-> have_addr && have_data)
  else kvr_tb_pkg::check_fail("BVALID before the write address and data were accepted");

  // ===========================================================================
  // Handshakes of the testbench outputs
  // ===========================================================================

  assert_aw_held :
  assert property (disable iff (!rst_ni)
                   s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else kvr_tb_pkg::check_fail("AWVALID dropped or AWADDR changed before AWREADY");

  assert_w_held :
  assert property (disable iff (!rst_ni)
                   s_axil_wvalid && !s_axil_wready
                   |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ))
  else kvr_tb_pkg::check_fail("WVALID dropped or W payload changed before WREADY");

  assert_ar_held :
  assert property (disable iff (!rst_ni)
                   s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else kvr_tb_pkg::check_fail("ARVALID dropped or ARADDR changed before ARREADY");

  assert_s_axis_held :
  assert property (disable iff (!rst_ni)
                   s_axis_tvalid && !s_axis_tready
                   |=> s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tlast
  ))
  else kvr_tb_pkg::check_fail("s_axis_tvalid dropped or payload changed before tready");

endmodule
