// Unit testbench of the RAM wrapper: macro choice, tiling, latency and hold on several shapes.
module car_ram_tb;

  localparam int unsigned Shapes = 8;

  logic        clk_i;
  logic        done  [Shapes];
  int unsigned errors[Shapes];
  int unsigned reads [Shapes];

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  // SHAPES
  car_ram_check #(
      .Width(92),
      .Depth(64)
  ) u_check_0 (
      .clk_i   (clk_i),
      .done_o  (done[0]),
      .errors_o(errors[0]),
      .reads_o (reads[0])
  );

  car_ram_check #(
      .Width(70),
      .Depth(200)
  ) u_check_1 (
      .clk_i   (clk_i),
      .done_o  (done[1]),
      .errors_o(errors[1]),
      .reads_o (reads[1])
  );

  car_ram_check #(
      .Width(466),
      .Depth(64)
  ) u_check_2 (
      .clk_i   (clk_i),
      .done_o  (done[2]),
      .errors_o(errors[2]),
      .reads_o (reads[2])
  );

  car_ram_check #(
      .Width(701),
      .Depth(32)
  ) u_check_3 (
      .clk_i   (clk_i),
      .done_o  (done[3]),
      .errors_o(errors[3]),
      .reads_o (reads[3])
  );

  car_ram_check #(
      .Width(256),
      .Depth(128)
  ) u_check_4 (
      .clk_i   (clk_i),
      .done_o  (done[4]),
      .errors_o(errors[4]),
      .reads_o (reads[4])
  );

  car_ram_check #(
      .Width(32),
      .Depth(16)
  ) u_check_5 (
      .clk_i   (clk_i),
      .done_o  (done[5]),
      .errors_o(errors[5]),
      .reads_o (reads[5])
  );

  car_ram_check #(
      .Width(300),
      .Depth(16)
  ) u_check_6 (
      .clk_i   (clk_i),
      .done_o  (done[6]),
      .errors_o(errors[6]),
      .reads_o (reads[6])
  );

  car_ram_check #(
      .Width(46),
      .Depth(96)
  ) u_check_7 (
      .clk_i   (clk_i),
      .done_o  (done[7]),
      .errors_o(errors[7]),
      .reads_o (reads[7])
  );

  // MACRO MODEL
  logic        model_done;
  int unsigned model_errors;

  car_ram_model_check u_model_check (
      .clk_i   (clk_i),
      .done_o  (model_done),
      .errors_o(model_errors)
  );

  // EXPECTED TILING
  // Worked out by hand from the LEF footprints (32x46 102.1 um2, 64x64 234.1 um2, 128x64
  // 280.9 um2): macro 0 is 32x46, 1 is 64x64, 2 is 128x64.
  int unsigned tiling_errors;

  task automatic check_tiling(string name, bit macros, int unsigned macro, int unsigned rows,
                              int unsigned cols, bit seen_macros, int unsigned seen_macro,
                              int unsigned seen_rows, int unsigned seen_cols);
    if (seen_macros != macros || (macros && (seen_macro != macro || seen_rows != rows ||
                                             seen_cols != cols))) begin
      $error("%s: macros %0b, macro %0d, %0d x %0d tiles, expected %0b, %0d, %0d x %0d", name,
             seen_macros, seen_macro, seen_rows, seen_cols, macros, macro, rows, cols);
      tiling_errors++;
    end
  endtask

  initial begin
    tiling_errors = 0;
    check_tiling("92x64", 1, 0, 2, 2, u_check_0.dut.UseMacros, u_check_0.dut.Macro,
                 u_check_0.dut.Rows, u_check_0.dut.Cols);
    check_tiling("70x200", 1, 2, 2, 2, u_check_1.dut.UseMacros, u_check_1.dut.Macro,
                 u_check_1.dut.Rows, u_check_1.dut.Cols);
    check_tiling("466x64", 1, 1, 1, 8, u_check_2.dut.UseMacros, u_check_2.dut.Macro,
                 u_check_2.dut.Rows, u_check_2.dut.Cols);
    check_tiling("701x32", 1, 0, 1, 16, u_check_3.dut.UseMacros, u_check_3.dut.Macro,
                 u_check_3.dut.Rows, u_check_3.dut.Cols);
    check_tiling("256x128", 1, 2, 1, 4, u_check_4.dut.UseMacros, u_check_4.dut.Macro,
                 u_check_4.dut.Rows, u_check_4.dut.Cols);
    check_tiling("32x16", 0, 0, 0, 0, u_check_5.dut.UseMacros, u_check_5.dut.Macro,
                 u_check_5.dut.Rows, u_check_5.dut.Cols);
    check_tiling("300x16", 1, 0, 1, 7, u_check_6.dut.UseMacros, u_check_6.dut.Macro,
                 u_check_6.dut.Rows, u_check_6.dut.Cols);
    check_tiling("46x96", 1, 2, 1, 1, u_check_7.dut.UseMacros, u_check_7.dut.Macro,
                 u_check_7.dut.Rows, u_check_7.dut.Cols);
  end

  // END OF TEST
  initial begin
    int unsigned total_errors;
    for (int shape = 0; shape < Shapes; shape++) begin
      wait (done[shape]);
    end
    wait (model_done);
    total_errors = tiling_errors + model_errors;
    for (int shape = 0; shape < Shapes; shape++) begin
      $display("ram: shape %0d, %0d checked reads, %0d errors", shape, reads[shape], errors[shape]);
      total_errors += errors[shape];
      if (reads[shape] < 500) begin
        $error("shape %0d: only %0d checked reads", shape, reads[shape]);
        total_errors++;
      end
    end
    if (total_errors != 0) $fatal(1, "%0d errors", total_errors);
    $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG
  initial begin
    #200000;
    $fatal(1, "watchdog expired");
  end

endmodule
