// -----------------------------------------------------------------------------
// kvr_tb_watchdog.sv : cycle watchdog on stalled traffic
// -----------------------------------------------------------------------------

module kvr_tb_watchdog (
    input  logic clk_i,
    input  logic active_i,
    input  logic paused_i,
    output logic expired_o
);

  longint unsigned limit = 200_000;
  longint unsigned idle = 0;

  initial begin
    void'($value$plusargs("watchdog=%d", limit));
    expired_o = 1'b0;
  end

  // Progress is any accepted beat or finished command, flagged in the package.
  initial
    forever begin
      @(posedge clk_i);
      if (kvr_tb_pkg::progress || !active_i || paused_i) begin
        idle = 0;
      end else begin
        idle++;
      end
      kvr_tb_pkg::progress = 1'b0;

      if (idle >= limit && !expired_o) begin
        kvr_tb_pkg::check_fail($sformatf("watchdog: no progress for %0d cycles", limit));
        expired_o <= 1'b1;
      end
    end

endmodule
