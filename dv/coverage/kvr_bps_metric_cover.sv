// -----------------------------------------------------------------------------
// kvr_bps_metric_cover.sv : cover points of the metric unit
// -----------------------------------------------------------------------------

module kvr_bps_metric_cover
  import kvr_bps_pkg::*;
#(
    parameter kvr_bps_cfg_t Cfg = KvrBpsDefaultCfg
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input logic                                             slot_valid,
    input logic                                             dist_valid,
    input logic [Cfg.PhasesPerCycle-1:0][Cfg.DistWidth-1:0] dist_x,
    input logic [Cfg.PhasesPerCycle-1:0][Cfg.DistWidth-1:0] dist_y
);

  localparam int unsigned Cycles = slot_cycles(Cfg);

  logic [31:0] since_slot_q;
  logic        saturated;
  logic        zero;

  always_comb begin
    saturated = 1'b0;
    zero      = 1'b0;
    for (int lane = 0; lane < Cfg.PhasesPerCycle; lane++) begin
      saturated |= dist_x[lane] == '1 || dist_y[lane] == '1;
      zero |= dist_x[lane] == '0 || dist_y[lane] == '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_slot_q <= '1;
    end else if (slot_valid) begin
      since_slot_q <= 32'd1;
    end else if (since_slot_q != '1) begin
      since_slot_q <= since_slot_q + 1;
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  cov_bps_metric_back_to_back :
  cover property (disable iff (!rst_ni) slot_valid && since_slot_q == Cycles);
  cov_bps_metric_saturated :
  cover property (disable iff (!rst_ni) dist_valid && saturated);
  cov_bps_metric_zero :
  cover property (disable iff (!rst_ni) dist_valid && zero);

endmodule

bind kvr_bps_metric kvr_bps_metric_cover #(
    .Cfg(Cfg)
) u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .slot_valid(slot_i.valid),
    .dist_valid(dist_o.valid),
    .dist_x    (dist_o.dist_x),
    .dist_y    (dist_o.dist_y)
);
