// -----------------------------------------------------------------------------
// kvr_frm_line.sv : line model with offset, skew, gaps and errors
// -----------------------------------------------------------------------------

module kvr_frm_line #(
    parameter int unsigned Lanes  = 4,
    parameter int unsigned Stream = 1
) (
    input  logic                  clk_i,
    input  logic [Lanes*32-1:0]   tx_data_i,
    input  logic [           2:0] tx_kind_i,
    input  logic                  tx_valid_i,
    output logic                  tx_ready_o,
    output logic [Lanes*32-1:0]   rx_data_o,
    output logic [   Lanes-1:0]   rx_valid_o
);

  // ===========================================================================
  // Settings, written by the cases before traffic starts
  // ===========================================================================

  localparam logic [2:0] KindAlign = 3'd0;
  localparam logic [2:0] KindFec   = 3'd4;

  // Output lane j carries transmit lane perm[j]
  int unsigned perm       [Lanes];
  int unsigned offset     [Lanes];
  int unsigned skew       [Lanes];
  int unsigned gap_percent[Lanes];
  int unsigned ready_percent = 100;

  // Random bit errors per million bits, on every lane
  int unsigned error_ppm = 0;
  bit          fec_random = 1'b0;

  // Every countdown frame and the switch frame after them get a bad overhead
  // CRC on every lane
  bit          hide_countdown = 1'b0;
  bit          hiding = 1'b0;
  bit          hide_now = 1'b0;

  // Every overhead sent while set gets a bad CRC on every lane
  bit          bad_crc = 1'b0;

  // Lanes in an outage: their words are lost and their valid is low
  bit          [Lanes-1:0] stopped = '0;

  // Chosen errors: a mask applied to transmit lane `lane` of row `row` in the
  // frame counted from the first alignment row after the settings
  typedef struct {
    int unsigned   frame;
    int unsigned   row;
    int unsigned   lane;
    logic [31:0]   mask;
  } injection_t;
  injection_t injections[$];

  // Replacement words: transmit lane `lane` of row `row` of frame `frame`
  // sent as `word` instead, for forged overheads
  typedef struct {
    int unsigned   frame;
    int unsigned   row;
    int unsigned   lane;
    logic [31:0]   word;
  } replace_t;
  replace_t replacements[$];

  // ===========================================================================
  // State
  // ===========================================================================

  logic [31:0] words  [Lanes][$];
  longint unsigned due[Lanes][$];
  int unsigned delay  [Lanes];
  longint unsigned now = 0;
  logic [31:0] carry  [Lanes];
  longint      next_error[Lanes];
  int          frame = -1;
  int unsigned row = 0;
  longint unsigned errors_injected = 0;
  bit          started = 1'b0;

  function automatic longint draw_gap();
    real uniform;
    if (error_ppm == 0) return 64'h7FFF_FFFF_FFFF_FFFF;
    uniform = (real'($urandom) + 1.0) / 4294967297.0;
    return longint'($floor($ln(uniform) / $ln(1.0 - real'(error_ppm) / 1.0e6)));
  endfunction

  // Lane set-up: the skew of an output lane delays every word of its source
  // by that many cycles, and the offset starts with random bits
  task automatic start();
    for (int out = 0; out < Lanes; out++) begin
      words[perm[out]].delete();
      due[perm[out]].delete();
      delay[perm[out]] = skew[out];
      carry[out]       = $urandom;
      next_error[out]  = draw_gap();
    end
    frame   = -1;
    row     = 0;
    started = 1'b1;
  endtask

  // A new ratio applies from the next bit, so the gaps are drawn again
  task automatic set_error_ppm(int unsigned ppm);
    error_ppm = ppm;
    for (int lane = 0; lane < Lanes; lane++) next_error[lane] = draw_gap();
  endtask

  initial begin
    for (int lane = 0; lane < Lanes; lane++) begin
      perm[lane]        = lane;
      offset[lane]      = 0;
      skew[lane]        = 0;
      gap_percent[lane] = 0;
    end
    tx_ready_o = 1'b0;
    rx_valid_o = '0;
    rx_data_o  = '0;
  end

  // ===========================================================================
  // Transmit side: take rows, apply errors, split into lanes
  // ===========================================================================

  function automatic logic [31:0] random_errors(int unsigned lane);
    logic [31:0] mask = '0;
    while (next_error[lane] < 32) begin
      mask[31-next_error[lane]] = 1'b1;
      errors_injected++;
      next_error[lane] += 1 + draw_gap();
    end
    next_error[lane] -= 32;
    return mask;
  endfunction

  // One process per edge: rows are taken first, then the lanes are served,
  // so a lane without skew passes a word on at the edge that took it
  task automatic take_row();
    if (started && tx_valid_i && tx_ready_o) begin
      if (tx_kind_i == KindAlign) begin
        frame++;
        row = 0;
      end
      // Row 3 holds CD in bits 23:21 and the CRC in bits 7:0
      if (hide_countdown && row == 3) begin
        if (tx_data_i[23:21] != 3'd0) hiding = 1'b1;
        else if (hiding) hide_now = 1'b1;
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        logic [31:0] word;
        word = tx_data_i[lane*32+:32];
        if (hide_countdown && row == 3 && (hiding || hide_now)) word ^= 32'h0000_0001;
        if (bad_crc && row == 3) word ^= 32'h0000_0001;
        if (fec_random && tx_kind_i == KindFec) word = $urandom;
        foreach (replacements[i]) begin
          if (replacements[i].frame == frame && replacements[i].row == row &&
              replacements[i].lane == lane)
            word = replacements[i].word;
        end
        foreach (injections[i]) begin
          if (injections[i].frame == frame && injections[i].row == row &&
              injections[i].lane == lane)
            word ^= injections[i].mask;
        end
        word ^= random_errors(lane);
        words[lane].push_back(word);
        due[lane].push_back(now + delay[lane]);
      end
      if (hide_now) begin
        hiding   = 1'b0;
        hide_now = 1'b0;
      end
      row++;
    end
    tx_ready_o <= started && ($urandom % 100 < ready_percent);
  endtask

  // ===========================================================================
  // Receive side: per-lane bit offset and gaps
  // ===========================================================================

  always @(posedge clk_i) begin
    take_row();
    for (int out = 0; out < Lanes; out++) begin
      int unsigned source;
      logic [31:0] word;
      source = perm[out];
      if (stopped[out] && words[source].size() != 0) begin
        void'(words[source].pop_front());
        void'(due[source].pop_front());
      end
      if (started && !stopped[out] && words[source].size() != 0 && due[source][0] <= now &&
          ($urandom % 100 >= gap_percent[out])) begin
        word = words[source].pop_front();
        void'(due[source].pop_front());
        if (offset[out] == 0) begin
          rx_data_o[out*32+:32] <= word;
        end else begin
          rx_data_o[out*32+:32] <= (carry[out] << (32 - offset[out])) | (word >> offset[out]);
        end
        carry[out] = word;
        rx_valid_o[out] <= 1'b1;
      end else begin
        rx_data_o[out*32+:32] <= $urandom;
        rx_valid_o[out] <= 1'b0;
      end
    end
    now++;
  end

endmodule
