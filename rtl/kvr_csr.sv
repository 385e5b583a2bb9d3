// -----------------------------------------------------------------------------
// kvr_csr.sv : host registers, job queue and interrupt
// -----------------------------------------------------------------------------

module kvr_csr
  import kvr_pkg::*;
#(
    parameter kvr_cfg_t Cfg             = KvrDefaultCfg,
    parameter type      axil_req_t      = kvr_axil_req_t,
    parameter type      axil_rsp_t      = kvr_axil_rsp_t,
    parameter type      edge_host_req_t = logic,
    parameter type      edge_host_rsp_t = logic,
    parameter type      wt_host_req_t   = logic,
    parameter type      wt_host_rsp_t   = logic,
    parameter type      frame_t         = logic,
    parameter type      retire_t        = logic
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  axil_req_t            axil_req_i,
    output axil_rsp_t            axil_rsp_o,
    output edge_host_req_t       edge_req_o,
    input  edge_host_rsp_t       edge_rsp_i,
    output wt_host_req_t         wt_req_o,
    input  wt_host_rsp_t         wt_rsp_i,
    output logic                 job_valid_o,
    output frame_t               job_o,
    input  logic                 job_ready_i,
    input  retire_t              retire_i,
    input  logic           [2:0] busy_i,
    output logic                 irq_o
);

  localparam int unsigned NumProfiles = Cfg.Profiles;
  localparam int unsigned EdgeWidth   = edge_w(Cfg);
  localparam int unsigned FillWidth   = $clog2(Cfg.QueueDepth + 1);

  // ===========================================================================
  // Connections
  // ===========================================================================

  logic     [AxiDataWidth-1:0] wdata;
  logic     [ NumProfiles-1:0] prof_select;
  logic     [   ProfWidth-1:0] prof_index;
  logic     [             2:0] prof_field;
  logic     [   EdgeWidth-1:0] edge_index;
  logic                        prof_write;
  logic                        valid_check;
  logic                        valid_ok;
  logic                        prof_in_use;
  logic                        edge_in_use;
  logic                        write_refuse;
  logic     [AxiDataWidth-1:0] prof_rdata;
  logic     [ NumProfiles-1:0] prof_valid;

  logic                        submit;
  kvr_job_t                    submit_job;
  logic                        submit_refuse;
  logic                        retire;
  logic     [   FillWidth-1:0] queue_count;
  logic     [ NumProfiles-1:0] in_use;
  logic     [ NumProfiles-1:0] offer_select;
  kvr_prof_t                   offer_prof;

  logic                        counters_clear;
  logic     [     IrqBits-1:0] irq_clear;
  logic                        irq_enable_write;
  logic     [AxiDataWidth-1:0] counters          [NumCounters];
  logic     [     IrqBits-1:0] irq_status;
  logic     [     IrqBits-1:0] irq_enable;

  // ===========================================================================
  // Host access
  // ===========================================================================

  kvr_csr_bus #(
      .Cfg            (Cfg),
      .axil_req_t     (axil_req_t),
      .axil_rsp_t     (axil_rsp_t),
      .edge_host_req_t(edge_host_req_t),
      .edge_host_rsp_t(edge_host_rsp_t),
      .wt_host_req_t  (wt_host_req_t),
      .wt_host_rsp_t  (wt_host_rsp_t)
  ) u_bus (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .axil_req_i        (axil_req_i),
      .axil_rsp_o        (axil_rsp_o),
      .edge_req_o        (edge_req_o),
      .edge_rsp_i        (edge_rsp_i),
      .wt_req_o          (wt_req_o),
      .wt_rsp_i          (wt_rsp_i),
      .busy_i            (busy_i),
      .wdata_o           (wdata),
      .prof_select_o     (prof_select),
      .prof_index_o      (prof_index),
      .prof_field_o      (prof_field),
      .edge_index_o      (edge_index),
      .prof_write_o      (prof_write),
      .prof_valid_ok_o   (valid_ok),
      .prof_valid_ok_i   (valid_check),
      .prof_in_use_i     (prof_in_use),
      .edge_in_use_i     (edge_in_use),
      .write_refuse_o    (write_refuse),
      .prof_rdata_i      (prof_rdata),
      .prof_valid_i      (prof_valid),
      .submit_o          (submit),
      .submit_job_o      (submit_job),
      .submit_refuse_o   (submit_refuse),
      .queue_count_i     (queue_count),
      .counters_clear_o  (counters_clear),
      .irq_clear_o       (irq_clear),
      .irq_enable_write_o(irq_enable_write),
      .counters_i        (counters),
      .irq_status_i      (irq_status),
      .irq_enable_i      (irq_enable)
  );

  // ===========================================================================
  // Profile table
  // ===========================================================================

  kvr_csr_prof #(
      .Cfg(Cfg)
  ) u_prof (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_i       (prof_write),
      .select_i      (prof_select),
      .index_i       (prof_index),
      .field_i       (prof_field),
      .edge_i        (edge_index),
      .wdata_i       (wdata),
      .in_use_i      (in_use),
      .valid_ok_i    (valid_ok),
      .valid_ok_o    (valid_check),
      .prof_in_use_o (prof_in_use),
      .edge_in_use_o (edge_in_use),
      .rdata_o       (prof_rdata),
      .valid_o       (prof_valid),
      .offer_select_i(offer_select),
      .offer_prof_o  (offer_prof)
  );

  // ===========================================================================
  // Job queue
  // ===========================================================================

  kvr_csr_queue #(
      .Cfg    (Cfg),
      .frame_t(frame_t)
  ) u_queue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .submit_i      (submit),
      .submit_job_i  (submit_job),
      .retire_i      (retire_i.valid),
      .retire_o      (retire),
      .count_o       (queue_count),
      .in_use_o      (in_use),
      .job_valid_o   (job_valid_o),
      .job_o         (job_o),
      .job_ready_i   (job_ready_i),
      .offer_select_o(offer_select),
      .offer_prof_i  (offer_prof)
  );

  // ===========================================================================
  // Counters and interrupt
  // ===========================================================================

  kvr_csr_irq u_irq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .retire_i       (retire),
      .converged_i    (retire_i.result.converged),
      .len_err_i      (retire_i.result.len_err),
      .prof_err_i     (retire_i.result.prof_err),
      .write_refuse_i (write_refuse),
      .submit_refuse_i(submit_refuse),
      .clear_i        (counters_clear),
      .irq_clear_i    (irq_clear),
      .enable_write_i (irq_enable_write),
      .enable_i       (wdata[IrqBits-1:0]),
      .counters_o     (counters),
      .irq_status_o   (irq_status),
      .irq_enable_o   (irq_enable),
      .irq_o          (irq_o)
  );

endmodule
