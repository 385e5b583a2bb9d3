// -----------------------------------------------------------------------------
// kvr_axis_source.sv : AXI4-Stream source with random gaps
// -----------------------------------------------------------------------------

module kvr_axis_source #(
    parameter int unsigned DataWidth = 64,
    parameter int unsigned Stream    = 2
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    output logic [DataWidth-1:0] tdata_o,
    output logic                 tvalid_o,
    input  logic                 tready_i,
    output logic                 tlast_o
);

  typedef struct packed {
    logic                 last;
    logic [DataWidth-1:0] data;
  } beat_t;

  beat_t queue[$];
  int unsigned gap_percent = 0;
  int unsigned random_state;

  initial begin
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("src_gap=%d", gap_percent));
    random_state = kvr_tb_pkg::seed_state(seed, Stream);
    tdata_o = '0;
    tvalid_o = 1'b0;
    tlast_o = 1'b0;
  end

  // ===========================================================================
  // Interpreter access
  // ===========================================================================

  function automatic void push(logic last, logic [DataWidth-1:0] data);
    queue.push_back('{last: last, data: data});
  endfunction

  // The beat on the bus stays in the queue until it is accepted.
  function automatic int unsigned pending();
    return queue.size();
  endfunction

  function automatic void set_gap(int unsigned percent);
    gap_percent = percent;
  endfunction

  // ===========================================================================
  // Drive
  // ===========================================================================

  // Reset drops the queue as it is asserted, so beats queued in the cycle of
  // release survive and go out from the release itself.
  initial
    forever begin
      @(negedge rst_ni);
      queue.delete();
      tvalid_o <= 1'b0;
    end

  initial
    forever begin
      bit present;
      @(posedge clk_i or posedge rst_ni);
      if (!rst_ni) begin
        tvalid_o <= 1'b0;
      end else begin
        if (tvalid_o && tready_i) begin
          void'(queue.pop_front());
          kvr_tb_pkg::progress = 1'b1;
        end

        // Keep an unaccepted beat on the bus, gaps go between beats only
        if (tvalid_o && !tready_i) begin
          present = 1'b1;
        end else begin
          random_state = kvr_tb_pkg::xorshift(random_state);
          present = (queue.size() != 0) && (random_state % 100 >= gap_percent);
        end

        tvalid_o <= present;
        if (present) begin
          tdata_o <= queue[0].data;
          tlast_o <= queue[0].last;
        end
      end
    end

endmodule
