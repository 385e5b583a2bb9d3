// -----------------------------------------------------------------------------
// kvr_axil_master.sv : AXI4-Lite master bus-functional model
// -----------------------------------------------------------------------------

module kvr_axil_master #(
    parameter int unsigned AddrWidth = 17,
    parameter int unsigned DataWidth = 32,
    parameter int unsigned Stream    = 1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    output logic [  AddrWidth-1:0] awaddr_o,
    output logic                   awvalid_o,
    input  logic                   awready_i,
    output logic [  DataWidth-1:0] wdata_o,
    output logic [DataWidth/8-1:0] wstrb_o,
    output logic                   wvalid_o,
    input  logic                   wready_i,
    input  logic [            1:0] bresp_i,
    input  logic                   bvalid_i,
    output logic                   bready_o,
    output logic [  AddrWidth-1:0] araddr_o,
    output logic                   arvalid_o,
    input  logic                   arready_i,
    input  logic [  DataWidth-1:0] rdata_i,
    input  logic [            1:0] rresp_i,
    input  logic                   rvalid_i,
    output logic                   rready_o
);

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned MaxDelay = 3;

  int unsigned random_state;
  int unsigned ready_percent = 75;
  bit          quick_next = 1'b1;

  function automatic int unsigned draw(int unsigned range);
    random_state = kvr_tb_pkg::xorshift(random_state);
    return random_state % range;
  endfunction

  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("axil_ready=%d", ready_percent));
    random_state = kvr_tb_pkg::seed_state(seed, Stream);
  end

  // ===========================================================================
  // Idle drive and response readiness
  // ===========================================================================

  initial begin
    awaddr_o  = '0;
    awvalid_o = 1'b0;
    wdata_o   = '0;
    wstrb_o   = '0;
    wvalid_o  = 1'b0;
    araddr_o  = '0;
    arvalid_o = 1'b0;
    bready_o  = 1'b0;
    rready_o  = 1'b0;
  end

  initial
    forever begin
      @(posedge clk_i);
      bready_o <= rst_ni && (draw(100) < ready_percent);
      rready_o <= rst_ni && (draw(100) < ready_percent);
    end

  // The first access after a reset goes out with no delay, so the checks can
  // see it accepted at the second rising edge after release.
  initial forever @(negedge rst_ni) quick_next = 1'b1;

  // ===========================================================================
  // Write
  // ===========================================================================

  task automatic write(input logic [AddrWidth-1:0] addr, input logic [DataWidth-1:0] data,
                       output logic [1:0] resp);
    int unsigned aw_delay = 0;
    int unsigned w_delay = 0;

    if (!quick_next) begin
      aw_delay = draw(MaxDelay + 1);
      w_delay  = draw(MaxDelay + 1);
    end
    quick_next = 1'b0;

    fork
      begin
        repeat (aw_delay) @(posedge clk_i);
        awaddr_o  <= addr;
        awvalid_o <= 1'b1;
        do @(posedge clk_i); while (!awready_i);
        awvalid_o <= 1'b0;
        awaddr_o  <= 'x;
      end
      begin
        repeat (w_delay) @(posedge clk_i);
        wdata_o  <= data;
        wstrb_o  <= '1;
        wvalid_o <= 1'b1;
        do @(posedge clk_i); while (!wready_i);
        wvalid_o <= 1'b0;
        wdata_o  <= 'x;
      end
    join

    do @(posedge clk_i); while (!(bvalid_i && bready_o));
    resp = bresp_i;
  endtask

  // ===========================================================================
  // Read
  // ===========================================================================

  task automatic read(input logic [AddrWidth-1:0] addr, output logic [DataWidth-1:0] data,
                      output logic [1:0] resp);
    int unsigned ar_delay = 0;

    if (!quick_next) ar_delay = draw(MaxDelay + 1);
    quick_next = 1'b0;

    repeat (ar_delay) @(posedge clk_i);
    araddr_o  <= addr;
    arvalid_o <= 1'b1;
    do @(posedge clk_i); while (!arready_i);
    arvalid_o <= 1'b0;
    araddr_o  <= 'x;

    do @(posedge clk_i); while (!(rvalid_i && rready_o));
    data = rdata_i;
    resp = rresp_i;
  endtask

endmodule
