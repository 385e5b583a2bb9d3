// -----------------------------------------------------------------------------
// tb_kvr_cnu_weigh.sv : exhaustive check of the C2V weighting
// -----------------------------------------------------------------------------

// One case per width pair. Every lane holds its own minimum, so one setting of
// weight and offset covers every minimum on both sides in one pass.
module tb_kvr_cnu_weigh_case #(
    parameter int AppWidth = 8,
    parameter int WeightWidth = 6
) (
    input  logic clk_i,
    output logic done_o,
    output int   passed_o,
    output int   failed_o
);

  function automatic kvr_pkg::kvr_cfg_t build_cfg();
    kvr_pkg::kvr_cfg_t cfg;
    cfg             = kvr_pkg::KvrDefaultCfg;
    cfg.ZMax        = 2 ** (AppWidth - 1);
    cfg.AppWidth    = AppWidth;
    cfg.WeightWidth = WeightWidth;
    return cfg;
  endfunction

  localparam kvr_pkg::kvr_cfg_t Cfg = build_cfg();

  localparam int Lanes = Cfg.ZMax;
  localparam int Frac = WeightWidth - 1;
  localparam int MagMax = 2 ** Cfg.MagWidth - 1;
  localparam int MinWidth = AppWidth - 1;
  localparam int PosWidth = kvr_pkg::pos_w(Cfg);
  localparam int RecWidth = kvr_pkg::rec_w(Cfg);
  localparam int Offsets = 2 ** Cfg.OffsetWidth;
  localparam int Terms = WeightWidth / 2 + 1;
  localparam int BiasWidth = WeightWidth + AppWidth;
  localparam int Settle = 4;

  // ===========================================================================
  // Units under test
  // ===========================================================================

  logic [    WeightWidth-1:0]                weight;
  logic [Cfg.OffsetWidth-1:0]                offset;
  logic [          Terms-1:0]                one;
  logic [          Terms-1:0]                two;
  logic [          Terms-1:0]                neg;
  logic [      BiasWidth-1:0]                bias;

  logic [          Lanes-1:0][RecWidth-1:0]  rd_rec;
  logic [          Lanes-1:0][  RecWidth:0]  wr_rec;
  logic [       PosWidth-1:0]                pos;
  logic [          Lanes-1:0][  AppWidth:0]  v2c;
  logic [          Lanes-1:0][AppWidth-1:0]  app_new;
  logic [          Lanes-1:0][  RecWidth:0]  acc_next;
  logic [          Lanes-1:0]                parity;
  logic [          Lanes-1:0]                flip;
  logic [          Lanes-1:0]                sign;

  kvr_cnu_recode #(
      .Cfg(Cfg)
  ) u_recode (
      .weight_i(weight),
      .offset_i(offset),
      .one_o   (one),
      .two_o   (two),
      .neg_o   (neg),
      .bias_o  (bias)
  );

  // Both sides share one set of terms. The old C2V is added to a zero APP with
  // a set sign bit, and the new one to a zero V2C with a clear sign product.
  kvr_cnu_lanes #(
      .Cfg(Cfg)
  ) u_lanes (
      .clk_i      (clk_i),
      .acc_clk_i  (clk_i),
      .rd_rec_i   (rd_rec),
      .rd_pos_i   (pos),
      .rd_one_i   (one),
      .rd_two_i   (two),
      .rd_neg_i   (neg),
      .rd_bias_i  (bias),
      .rd_sign_i  ('1),
      .app_i      ('0),
      .acc_first_i(1'b1),
      .acc_pos_i  ('0),
      .v2c_o      (v2c),
      .acc_next_o (acc_next),
      .parity_o   (parity),
      .wr_rec_i   (wr_rec),
      .wr_pos_i   (pos),
      .wr_one_i   (one),
      .wr_two_i   (two),
      .wr_neg_i   (neg),
      .wr_bias_i  (bias),
      .wr_v2c_i   ('0),
      .flip_o     (flip),
      .app_o      (app_new),
      .sign_o     (sign)
  );

  // ===========================================================================
  // Reference
  // ===========================================================================

  function automatic int weighted_mag(input int w, input int o, input int m);
    int value;
    value = ((w * m + 2 ** (Frac - 1)) >> Frac) - o;
    if (value < 0) return 0;
    if (value > MagMax) return MagMax;
    return value;
  endfunction

  // ===========================================================================
  // Sweep
  // ===========================================================================

  // Lane i holds minimum i, in min1 on even passes and in min2 on odd ones.
  // The other minimum is the complement, so a wrong select shows.
  task automatic load(input int pass);
    logic [MinWidth-1:0] min1;
    logic [MinWidth-1:0] min2;
    logic [PosWidth-1:0] idx;
    pos = PosWidth'($urandom);
    for (int i = 0; i < Lanes; i++) begin
      min1      = pass % 2 == 0 ? MinWidth'(i) : ~MinWidth'(i);
      min2      = ~min1;
      idx       = pass % 2 == 0 ? pos + PosWidth'(1 + $urandom_range(0, 2 ** PosWidth - 2)) : pos;
      rd_rec[i] = {min1, min2, idx};
      wr_rec[i] = {1'b0, min1, min2, idx};
    end
  endtask

  initial begin
    int expected;
    int read;
    int written;
    int pass;
    done_o   = 1'b0;
    passed_o = 0;
    failed_o = 0;
    pass     = 0;
    for (int w = 0; w < 2 ** WeightWidth; w++) begin
      for (int o = 0; o < Offsets; o++) begin
        for (int select = 0; select < 2; select++) begin
          weight = WeightWidth'(w);
          offset = Cfg.OffsetWidth'(o);
          load(pass);
          pass++;
          repeat (Settle) @(posedge clk_i);
          #1;
          for (int i = 0; i < Lanes; i++) begin
            expected = weighted_mag(w, o, i);
            read     = int'($signed(v2c[i][AppWidth-1:0]));
            written  = int'($signed(app_new[i]));
            if (read != expected || written != expected) begin
              failed_o++;
              if (failed_o <= 10) begin
                $display("FAIL A %0d W %0d: w %0d o %0d m %0d: read %0d, write %0d, expected %0d",
                         AppWidth, WeightWidth, w, o, i, read, written, expected);
              end
            end else begin
              passed_o++;
            end
          end
        end
      end
    end
    done_o = 1'b1;
  end

endmodule

// =============================================================================
// Every width pair
// =============================================================================

module tb_kvr_cnu_weigh;

  localparam int AppWidths = 3;
  localparam int WeightWidths = 5;
  localparam int Cases = AppWidths * WeightWidths;

  logic             clk;
  logic [Cases-1:0] done;
  int               passed [Cases];
  int               failed [Cases];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar a = 0; a < AppWidths; a++) begin : g_app
    for (genvar w = 0; w < WeightWidths; w++) begin : g_weight
      tb_kvr_cnu_weigh_case #(
          .AppWidth   (7 + a),
          .WeightWidth(4 + w)
      ) u_case (
          .clk_i   (clk),
          .done_o  (done[a*WeightWidths+w]),
          .passed_o(passed[a*WeightWidths+w]),
          .failed_o(failed[a*WeightWidths+w])
      );
    end
  end

  initial begin
    int total_passed;
    int total_failed;
    wait (&done);
    total_passed = 0;
    total_failed = 0;
    for (int c = 0; c < Cases; c++) begin
      $display("A %0d W %0d: %0d passed, %0d failed", 7 + c / WeightWidths,
               4 + c % WeightWidths, passed[c], failed[c]);
      total_passed += passed[c];
      total_failed += failed[c];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "tb_kvr_cnu_weigh failed");
    $finish;
  end

endmodule
