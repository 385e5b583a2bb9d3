// -----------------------------------------------------------------------------
// kvr_axis_sink.sv : AXI4-Stream sink and beat checker
// -----------------------------------------------------------------------------

module kvr_axis_sink #(
    parameter int unsigned DataWidth = 64,
    parameter int unsigned Stream    = 3
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [  DataWidth-1:0] tdata_i,
    input  logic [DataWidth/8-1:0] tkeep_i,
    input  logic                   tvalid_i,
    output logic                   tready_o,
    input  logic                   tlast_i
);

  localparam int unsigned KeepWidth = DataWidth / 8;
  localparam int unsigned TagWidth = 16;

  typedef struct packed {
    logic                 last;
    logic [KeepWidth-1:0] keep;
    logic [DataWidth-1:0] data;
    logic [DataWidth-1:0] mask;
  } beat_t;

  beat_t expected[$];
  int unsigned stall_percent = 0;
  int unsigned random_state;
  int unsigned hold_cycles = 0;
  bit          stopping = 1'b0;
  int unsigned stop_left = 0;
  longint unsigned frames_received = 0;
  longint unsigned status_cycles[$];
  int unsigned beat_in_frame = 0;
  int dump_file = 0;

  initial begin
    string dump_name;
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("sink_stall=%d", stall_percent));
    random_state = kvr_tb_pkg::seed_state(seed, Stream);
    tready_o = 1'b0;
    if ($value$plusargs("dump=%s", dump_name)) begin
      dump_file = $fopen(dump_name, "w");
      if (dump_file == 0) kvr_tb_pkg::check_fail($sformatf("cannot write %s", dump_name));
    end
  end

  final if (dump_file != 0) $fclose(dump_file);

  // ===========================================================================
  // Interpreter access
  // ===========================================================================

  function automatic void expect_beat(logic last, logic [KeepWidth-1:0] keep,
                                      logic [DataWidth-1:0] data, logic [DataWidth-1:0] mask);
    expected.push_back('{last: last, keep: keep, data: data, mask: mask});
  endfunction

  function automatic int unsigned pending();
    return expected.size();
  endfunction

  function automatic void hold(int unsigned cycles);
    hold_cycles = cycles;
    stopping    = 1'b0;
  endfunction

  // Accept this many more beats, then keep tready low until hold or reset
  function automatic void stop_after(int unsigned beats);
    stopping  = 1'b1;
    stop_left = beats;
  endfunction

  function automatic bit held();
    return hold_cycles != 0 || (stopping && stop_left == 0);
  endfunction

  function automatic void set_stall(int unsigned percent);
    stall_percent = percent;
  endfunction

  // Acceptance cycle of the status beat with this index, if it has arrived
  function automatic bit status_cycle(longint unsigned index, output longint unsigned cycle);
    cycle = 0;
    if (index >= 64'(status_cycles.size())) return 1'b0;
    cycle = status_cycles[index];
    return 1'b1;
  endfunction

  // ===========================================================================
  // Byte mask of tkeep
  // ===========================================================================

  function automatic logic [DataWidth-1:0] byte_mask(logic [KeepWidth-1:0] keep);
    logic [DataWidth-1:0] mask;
    for (int i = 0; i < KeepWidth; i++) mask[8*i+:8] = {8{keep[i]}};
    return mask;
  endfunction

  // ===========================================================================
  // Accept and compare
  // ===========================================================================

  initial
    forever begin
      @(negedge rst_ni);
      expected.delete();
      hold_cycles   = 0;
      stopping      = 1'b0;
      beat_in_frame = 0;
    end

  initial
    forever begin
      beat_t want;
      logic [DataWidth-1:0] mask;
      @(posedge clk_i or posedge rst_ni);
      if (!rst_ni) begin
        tready_o <= 1'b0;
      end else begin
        if (tvalid_i && tready_o) begin
          kvr_tb_pkg::progress = 1'b1;
          if (stopping && stop_left != 0) stop_left--;

          if (expected.size() == 0) begin
            kvr_tb_pkg::check_fail($sformatf(
                                   "frame %0d beat %0d: no beat expected, got last %0b keep %02h data %016h",
                                   frames_received,
                                   beat_in_frame,
                                   tlast_i,
                                   tkeep_i,
                                   tdata_i
                                   ));
          end else begin
            want = expected.pop_front();
            mask = byte_mask(want.keep) & want.mask;
            if (want.last == tlast_i && want.keep == tkeep_i
                && (want.data & mask) == (tdata_i & mask)) begin
              kvr_tb_pkg::check_pass();
            end else begin
              kvr_tb_pkg::check_fail($sformatf(
                                     "frame %0d beat %0d: expected last %0b keep %02h data %016h mask %016h, got last %0b keep %02h data %016h",
                                     frames_received,
                                     beat_in_frame,
                                     want.last,
                                     want.keep,
                                     want.data,
                                     want.mask,
                                     tlast_i,
                                     tkeep_i,
                                     tdata_i
                                     ));
            end
          end

          if (dump_file != 0) begin
            $fdisplay(dump_file, "%0d %02h %016h", tlast_i, tkeep_i, tdata_i);
          end

          if (tlast_i) begin
            $display("status %04h %0d", tdata_i[TagWidth-1:0], kvr_tb_pkg::cycle);
            status_cycles.push_back(kvr_tb_pkg::cycle);
            frames_received++;
            beat_in_frame = 0;
          end else begin
            beat_in_frame++;
          end
        end

        random_state = kvr_tb_pkg::xorshift(random_state);
        tready_o <= (hold_cycles == 0) && !(stopping && stop_left == 0)
                    && (random_state % 100 >= stall_percent);
        if (hold_cycles != 0) hold_cycles--;
      end
    end

endmodule
