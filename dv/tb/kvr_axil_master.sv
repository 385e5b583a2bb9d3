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
  bit          hold_response = 1'b0;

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
      bready_o <= rst_ni && !hold_response && (draw(100) < ready_percent);
      rready_o <= rst_ni && !hold_response && (draw(100) < ready_percent);
    end

  // The first access after a reset goes out with no delay, so the checks can
  // see it accepted at the second rising edge after release.
  initial
    forever begin
      @(negedge rst_ni);
      quick_next    = 1'b1;
      hold_response = 1'b0;
      awvalid_o <= 1'b0;
      wvalid_o  <= 1'b0;
      arvalid_o <= 1'b0;
    end

  // ===========================================================================
  // Channel handshakes
  // ===========================================================================

  task automatic send_aw(input logic [AddrWidth-1:0] addr);
    awaddr_o  <= addr;
    awvalid_o <= 1'b1;
    do @(posedge clk_i); while (!awready_i);
    awvalid_o <= 1'b0;
    awaddr_o  <= 'x;
  endtask

  task automatic send_w(input logic [DataWidth-1:0] data, input logic [DataWidth/8-1:0] strb);
    wdata_o  <= data;
    wstrb_o  <= strb;
    wvalid_o <= 1'b1;
    do @(posedge clk_i); while (!wready_i);
    wvalid_o <= 1'b0;
    wdata_o  <= 'x;
  endtask

  task automatic send_ar(input logic [AddrWidth-1:0] addr);
    araddr_o  <= addr;
    arvalid_o <= 1'b1;
    do @(posedge clk_i); while (!arready_i);
    arvalid_o <= 1'b0;
    araddr_o  <= 'x;
  endtask

  // ===========================================================================
  // Write
  // ===========================================================================

  task automatic write(input logic [AddrWidth-1:0] addr, input logic [DataWidth-1:0] data,
                       input logic [DataWidth/8-1:0] strb, output logic [1:0] resp);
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
        send_aw(addr);
      end
      begin
        repeat (w_delay) @(posedge clk_i);
        send_w(data, strb);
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
    send_ar(addr);

    do @(posedge clk_i); while (!(rvalid_i && rready_o));
    data = rdata_i;
    resp = rresp_i;
  endtask

  // ===========================================================================
  // Write and read in the same cycle
  // ===========================================================================

  // AW, W and AR go out together with no delay, and each response is taken
  // whenever it comes.
  task automatic write_read(input logic [AddrWidth-1:0] write_addr,
                            input logic [DataWidth-1:0] write_data,
                            input logic [DataWidth/8-1:0] strb,
                            input logic [AddrWidth-1:0] read_addr, output logic [1:0] write_resp,
                            output logic [DataWidth-1:0] read_data, output logic [1:0] read_resp);
    quick_next = 1'b0;
    fork
      begin
        fork
          send_aw(write_addr);
          send_w(write_data, strb);
        join
        do @(posedge clk_i); while (!(bvalid_i && bready_o));
        write_resp = bresp_i;
      end
      begin
        send_ar(read_addr);
        do @(posedge clk_i); while (!(rvalid_i && rready_o));
        read_data = rdata_i;
        read_resp = rresp_i;
      end
    join
  endtask

  // ===========================================================================
  // Transaction cut by reset
  // ===========================================================================

  // Leaves a transaction half done and returns, so the caller can assert
  // reset: aw and w send one write channel only, b and r hold the response
  // with its ready low. Returns 0 for an unknown phase.
  task automatic cut(input string phase, input logic [AddrWidth-1:0] addr,
                     input logic [DataWidth-1:0] data, output bit known);
    known = 1'b1;
    quick_next = 1'b0;
    case (phase)
      "aw": send_aw(addr);
      "w":  send_w(data, '1);
      "b": begin
        hold_response = 1'b1;
        @(posedge clk_i);
        fork
          send_aw(addr);
          send_w(data, '1);
        join
        while (!bvalid_i) @(posedge clk_i);
      end
      "r": begin
        hold_response = 1'b1;
        @(posedge clk_i);
        send_ar(addr);
        while (!rvalid_i) @(posedge clk_i);
      end
      default: known = 1'b0;
    endcase
  endtask

endmodule
