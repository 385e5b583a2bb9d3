// -----------------------------------------------------------------------------
// kvr_ram_tb.sv : RAM wrapper and clock gate testbench
// -----------------------------------------------------------------------------

module kvr_ram_tb;

  localparam int unsigned NumRams = 10;

  logic        clk;
  logic        done   [NumRams];
  int unsigned errors [NumRams];
  int unsigned checks [NumRams];
  string       names  [NumRams];
  int unsigned passed;
  int unsigned failed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Wrapper configurations
  // ===========================================================================

  // Arrays of the design and odd shapes that tile in depth and width
  kvr_ram_1r1w_checker #(
      .Name ("1r1w 48x1024"),
      .Depth(48),
      .Width(1024)
  ) u_app (
      .clk_i   (clk),
      .done_o  (done[0]),
      .errors_o(errors[0]),
      .checks_o(checks[0])
  );

  kvr_ram_1r1w_checker #(
      .Name ("1r1w 200x100"),
      .Depth(200),
      .Width(100)
  ) u_odd_1r1w (
      .clk_i   (clk),
      .done_o  (done[1]),
      .errors_o(errors[1]),
      .checks_o(checks[1])
  );

  kvr_ram_1r1w_checker #(
      .Name ("1r1w 12x400"),
      .Depth(12),
      .Width(400)
  ) u_record (
      .clk_i   (clk),
      .done_o  (done[2]),
      .errors_o(errors[2]),
      .checks_o(checks[2])
  );

  kvr_ram_1r1w_checker #(
      .Name ("1r1w 384x128"),
      .Depth(384),
      .Width(128)
  ) u_sign (
      .clk_i   (clk),
      .done_o  (done[3]),
      .errors_o(errors[3]),
      .checks_o(checks[3])
  );

  kvr_ram_1r1w_checker #(
      .Name ("1r1w 24x40"),
      .Depth(24),
      .Width(40)
  ) u_small_1r1w (
      .clk_i   (clk),
      .done_o  (done[4]),
      .errors_o(errors[4]),
      .checks_o(checks[4])
  );

  kvr_ram_1rw_checker #(
      .Name ("1rw 2048x72"),
      .Depth(2048),
      .Width(72)
  ) u_weight (
      .clk_i   (clk),
      .done_o  (done[5]),
      .errors_o(errors[5]),
      .checks_o(checks[5])
  );

  kvr_ram_1rw_checker #(
      .Name ("1rw 1000x20"),
      .Depth(1000),
      .Width(20)
  ) u_odd_1rw (
      .clk_i   (clk),
      .done_o  (done[6]),
      .errors_o(errors[6]),
      .checks_o(checks[6])
  );

  kvr_ram_1rw_checker #(
      .Name ("1rw 48x96"),
      .Depth(48),
      .Width(96)
  ) u_narrow (
      .clk_i   (clk),
      .done_o  (done[7]),
      .errors_o(errors[7]),
      .checks_o(checks[7])
  );

  kvr_ram_1rw_checker #(
      .Name ("1rw 48x768"),
      .Depth(48),
      .Width(768)
  ) u_channel (
      .clk_i   (clk),
      .done_o  (done[8]),
      .errors_o(errors[8]),
      .checks_o(checks[8])
  );

  kvr_ram_1rw_checker #(
      .Name ("1rw 96x9"),
      .Depth(96),
      .Width(9)
  ) u_small_1rw (
      .clk_i   (clk),
      .done_o  (done[9]),
      .errors_o(errors[9]),
      .checks_o(checks[9])
  );

  initial begin
    names = '{
        "1r1w 48x1024",
        "1r1w 200x100",
        "1r1w 12x400",
        "1r1w 384x128",
        "1r1w 24x40",
        "1rw 2048x72",
        "1rw 1000x20",
        "1rw 48x96",
        "1rw 48x768",
        "1rw 96x9"
    };
  end

  // ===========================================================================
  // Clock gate
  // ===========================================================================

  logic        icg_en;
  logic        icg_test_en;
  logic        icg_clk;
  int unsigned icg_edges;
  int unsigned icg_expected;
  int unsigned icg_glitches;
  logic        icg_done;

  kvr_icg u_icg (
      .clk_i    (clk),
      .en_i     (icg_en),
      .test_en_i(icg_test_en),
      .clk_o    (icg_clk)
  );

  initial icg_edges = 0;

  always @(posedge icg_clk) begin
    icg_edges <= icg_edges + 1;
  end

  // The gated clock must never be high while the clock is low
  initial icg_glitches = 0;

  always @(icg_clk or clk) begin
    #0;
    if (icg_clk === 1'b1 && clk !== 1'b1) begin
      icg_glitches = icg_glitches + 1;
    end
  end

  // Enables change in both clock phases, only the value at the rising edge counts
  initial begin
    icg_done     = 1'b0;
    icg_expected = 0;
    icg_en       = 1'b0;
    icg_test_en  = 1'b0;
    @(negedge clk);
    for (int unsigned cycle = 0; cycle < 2000; cycle++) begin
      icg_en      = ($urandom_range(1, 0) == 1);
      icg_test_en = ($urandom_range(7, 0) == 0);
      @(posedge clk);
      if (icg_en || icg_test_en) begin
        icg_expected++;
      end
      #2;
      icg_en      = ($urandom_range(1, 0) == 1);
      icg_test_en = ($urandom_range(7, 0) == 0);
      @(negedge clk);
    end
    icg_en      = 1'b0;
    icg_test_en = 1'b0;
    repeat (2) @(negedge clk);
    icg_done = 1'b1;
  end

  // ===========================================================================
  // Tile choice
  // ===========================================================================

`ifdef KVR_USE_MACROS
  typedef struct {
    int unsigned depth;
    int unsigned width;
    bit          two_port;
    int unsigned macro;
  } choice_t;

  // Cheapest placed area including the halo, worked out from the LEF outlines
  localparam int unsigned NumChoices = 14;
  choice_t choices[NumChoices];

  initial begin
    choices = '{
        '{48, 1024, 1'b1, kvr_ram_pkg::Regfile64x64},
        '{96, 1165, 1'b1, kvr_ram_pkg::Regfile128x64},
        '{384, 128, 1'b1, kvr_ram_pkg::Regfile128x64},
        '{12, 2432, 1'b1, kvr_ram_pkg::Regfile32x46},
        '{3, 2560, 1'b1, kvr_ram_pkg::Regfile32x46},
        '{48, 768, 1'b0, kvr_ram_pkg::Regfile64x64},
        '{2048, 72, 1'b0, kvr_ram_pkg::Ram2048x39},
        '{512, 19, 1'b0, kvr_ram_pkg::Ram512x8},
        '{48, 128, 1'b0, kvr_ram_pkg::Regfile64x64},
        '{48, 96, 1'b0, kvr_ram_pkg::Ram64x25},
        '{48, 256, 1'b1, kvr_ram_pkg::Regfile64x64},
        '{96, 299, 1'b1, kvr_ram_pkg::Regfile128x64},
        '{12, 608, 1'b1, kvr_ram_pkg::Regfile32x46},
        '{512, 17, 1'b0, kvr_ram_pkg::Ram512x8}
    };
  end

  task automatic check_choices(inout int unsigned pass_count, inout int unsigned fail_count);
    int unsigned mismatches;
    int unsigned macro;
    mismatches = 0;
    foreach (choices[index]) begin
      macro = kvr_ram_pkg::select_macro(choices[index].depth, choices[index].width,
                                        choices[index].two_port);
      if (macro != choices[index].macro) begin
        $display("tile choice: %0dx%0d took macro %0d, expected %0d", choices[index].depth,
                 choices[index].width, macro, choices[index].macro);
        mismatches++;
      end
    end
    if (mismatches == 0) pass_count++;
    else fail_count++;
  endtask

  // Grids of the tiled configurations
  task automatic check_grid(string name, int unsigned rows, int unsigned columns,
                            int unsigned expected_rows, int unsigned expected_columns,
                            inout int unsigned pass_count, inout int unsigned fail_count);
    if (rows == expected_rows && columns == expected_columns) begin
      pass_count++;
    end else begin
      $display("%s: grid %0dx%0d, expected %0dx%0d", name, rows, columns, expected_rows,
               expected_columns);
      fail_count++;
    end
  endtask
`endif

  // ===========================================================================
  // Summary
  // ===========================================================================

  initial begin
    passed = 0;
    failed = 0;

    // Let the checkers clear their done flags first
    #1;
    fork
      wait (icg_done);
      for (int unsigned index = 0; index < NumRams; index++) begin
        wait (done[index]);
      end
    join
    @(negedge clk);

    // Vacuous runs count as failures
    for (int unsigned index = 0; index < NumRams; index++) begin
      if (errors[index] == 0 && checks[index] > 500) begin
        passed++;
      end else begin
        $display("%s: %0d errors in %0d reads", names[index], errors[index], checks[index]);
        failed++;
      end
    end

    if (icg_glitches == 0 && icg_edges == icg_expected && icg_expected > 500) begin
      passed++;
    end else begin
      $display("clock gate: %0d edges, expected %0d, %0d glitches", icg_edges, icg_expected,
               icg_glitches);
      failed++;
    end

`ifdef KVR_USE_MACROS
    check_choices(passed, failed);
    check_grid("1r1w 200x100", u_odd_1r1w.u_dut.g_macros.u_tiled.Rows,
               u_odd_1r1w.u_dut.g_macros.u_tiled.Columns, 2, 2, passed, failed);
    check_grid("1rw 1000x20", u_odd_1rw.u_dut.g_macros.u_tiled.Rows,
               u_odd_1rw.u_dut.g_macros.u_tiled.Columns, 2, 3, passed, failed);
    check_grid("1rw 2048x72", u_weight.u_dut.g_macros.u_tiled.Rows,
               u_weight.u_dut.g_macros.u_tiled.Columns, 1, 2, passed, failed);
`endif

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "RAM wrapper tests failed");
    end
    $finish;
  end

endmodule
