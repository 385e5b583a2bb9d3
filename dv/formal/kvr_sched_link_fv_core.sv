// -----------------------------------------------------------------------------
// kvr_sched_link_fv_core.sv : prefetch queue handshake of kvr_sched
// -----------------------------------------------------------------------------

`include "kvr_typedef.svh"
`include "kvr_sched_fv_cfg.svh"

module kvr_sched_link_fv_core #(
    localparam int unsigned FreeWidth = 256,
    localparam int unsigned CheckCount = 4,
    localparam int unsigned CoverCount = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Free environment choices
    input logic [FreeWidth-1:0] edge_req_i,
    input logic                 frame_valid_i,
    input logic [FreeWidth-1:0] frame_i,
    input logic [FreeWidth-1:0] wb_i,
    input logic [FreeWidth-1:0] rpt_i,
    input logic                 wt_rdy_i,
    input logic                 fin_ready_i,

    output logic [CheckCount-1:0] check_o,
    output logic [CoverCount-1:0] cover_o
);

  localparam kvr_pkg::kvr_cfg_t Cfg = `KVR_SCHED_FV_CFG;

  `KVR_TYPEDEF_ALL(Cfg)

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  kvr_edge_host_req_t edge_req;
  kvr_frame_t         frame;
  kvr_wb_t            wb;
  kvr_cnu_rpt_t       rpt;

  assign edge_req = kvr_edge_host_req_t'(edge_req_i[$bits(kvr_edge_host_req_t)-1:0]);
  assign frame    = kvr_frame_t'(frame_i[$bits(kvr_frame_t)-1:0]);
  assign wb       = kvr_wb_t'(wb_i[$bits(kvr_wb_t)-1:0]);
  assign rpt      = kvr_cnu_rpt_t'(rpt_i[$bits(kvr_cnu_rpt_t)-1:0]);

  kvr_sched #(
      .Cfg            (Cfg),
      .edge_t         (kvr_edge_t),
      .rd_edge_t      (kvr_rd_edge_t),
      .wr_step_t      (kvr_wr_step_t),
      .wb_t           (kvr_wb_t),
      .cnu_rpt_t      (kvr_cnu_rpt_t),
      .wt_start_t     (kvr_wt_start_t),
      .edge_host_req_t(kvr_edge_host_req_t),
      .edge_host_rsp_t(kvr_edge_host_rsp_t),
      .frame_t        (kvr_frame_t),
      .slot_rd_t      (kvr_slot_rd_t),
      .copy_wr_t      (kvr_copy_wr_t),
      .fin_job_t      (kvr_fin_job_t)
  ) u_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .edge_req_i    (edge_req),
      .edge_rsp_o    (),
      .frame_valid_i (frame_valid_i),
      .frame_i       (frame),
      .frame_ready_o (),
      .slot_free_o   (),
      .slot_free_id_o(),
      .copy_rd_o     (),
      .copy_wr_o     (),
      .rd_edge_o     (),
      .wr_step_o     (),
      .wb_i          (wb),
      .rpt_i         (rpt),
      .wt_start_o    (),
      .wt_rdy_i      (wt_rdy_i),
      .fin_valid_o   (),
      .fin_job_o     (),
      .fin_ready_i   (fin_ready_i),
      .busy_o        ()
  );

  // ===========================================================================
  // Handshake with kvr_sched_fetch
  // ===========================================================================

  logic pop;
  logic valid;
  logic start;
  logic flush;

  assign pop   = u_sched.ent_pop;
  assign valid = u_sched.ent_valid;
  assign start = u_sched.accept;
  assign flush = u_sched.dec_end;

  // The assert_fetch_* properties of kvr_sched state the same rules
  assign check_o[0] = !pop || valid;
  assign check_o[1] = !(pop && start);
  assign check_o[2] = !(pop && flush);
  assign check_o[3] = !(start && flush);

  // ===========================================================================
  // Cover points
  // ===========================================================================

  // A pop, a pop that ends an iteration, a flush, a start during the final
  // pass wait
  assign cover_o[0] = pop;
  assign cover_o[1] = flush;
  assign cover_o[2] = pop && u_sched.ent_iter_last;
  assign cover_o[3] = start && u_sched.fin_busy;

endmodule
