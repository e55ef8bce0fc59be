module car_tex_log2_tb;
  import car_pkg::*;
  import car_tex_pkg::*;

  localparam int unsigned FracW = 23;
  localparam int unsigned Steps = 256;
  localparam int unsigned SampledMantissas = 4096;
  // A threshold this close to a representable mantissa would leave the double-precision walk
  // undecided. Thresholds carry an error of about 2^-29 in these units.
  localparam real Guard = 1.0e-6;

  car_fp_t             value;
  car_tex_log2_split_t split;
  car_tex_log2_t       log2;

  car_tex_lod_log2 dut (
      .value_i(value),
      .split_o(split),
      .split_i(split),
      .log2_o (log2)
  );

  // 2^(k/256) in units of 2^-23, k = 0 to 256
  real threshold[Steps+1];
  int errors = 0;
  int undecided = 0;
  int checks = 0;

  // floor(256 log2 m) for the mantissa 1 + fraction 2^-23, by bisection over the thresholds
  function automatic int reference_steps(logic [FracW-1:0] fraction);
    real mantissa;
    int  low;
    int  high;
    mantissa = real'({1'b1, fraction});
    low      = 0;
    high     = Steps;
    while (high - low > 1) begin
      int mid;
      mid = (low + high) / 2;
      if (mantissa >= threshold[mid]) low = mid;
      else high = mid;
    end
    return low;
  endfunction

  task automatic check(car_fp_t operand, int expected, string what);
    value = operand;
    #1;
    checks++;
    if (int'(log2) != expected) begin
      errors++;
      if (errors <= 10) begin
        $error("%s: lg(%h) = %0d, expected %0d", what, operand, int'(log2), expected);
      end
    end
  endtask

  initial begin
    int steps;
    for (int k = 0; k <= Steps; k++) begin
      threshold[k] = (2.0 ** (real'(k) / real'(Steps))) * (2.0 ** FracW);
    end

    // EVERY MANTISSA AT EXPONENT ZERO
    // The walk raises the step at each threshold that the mantissa reaches, and a second,
    // independent value from $ln must agree wherever it is not within the guard of an integer.
    steps = 0;
    for (int fraction = 0; fraction < (1 << FracW); fraction++) begin
      real mantissa;
      real scaled;
      mantissa = real'((1 << FracW) + fraction);
      while (steps < Steps - 1 && mantissa >= threshold[steps+1]) steps++;
      if ((mantissa - threshold[steps] < Guard) && steps > 0 ||
          (threshold[steps+1] - mantissa < Guard)) begin
        undecided++;
      end
      scaled = real'(Steps) * $ln(mantissa / (2.0 ** FracW)) / $ln(2.0);
      if (scaled - $floor(
              scaled
          ) > Guard && $ceil(
              scaled
          ) - scaled > Guard && int'($floor(
              scaled
          )) != steps) begin
        errors++;
        $error("reference methods disagree at fraction %h: %0d and %f", fraction, steps, scaled);
      end
      check({1'b0, 8'd127, FracW'(fraction)}, steps, "mantissa");
    end

    // EXPONENT SWEEP
    for (int exponent = 1; exponent < 255; exponent++) begin
      for (int sample = 0; sample < SampledMantissas; sample ++) begin
        logic [FracW-1:0] fraction;
        fraction = (sample < 2) ? (sample == 0 ? '0 : '1) : FracW'($urandom);
        check({1'b0, 8'(exponent), fraction}, Steps * (exponent - 127) + reference_steps(fraction),
              "exponent");
      end
    end

    // ZERO, DENORMALS AND INFINITY
    check(32'h0000_0000, -32768, "zero");
    for (int sample = 0; sample < SampledMantissas; sample ++) begin
      check({1'b0, 8'd0, FracW'($urandom | 1)}, -32768, "denormal");
    end
    check(32'h7f80_0000, 32767, "infinity");

    if (undecided != 0) begin
      $error("%0d mantissas lie within the guard of a threshold", undecided);
    end
    if (errors != 0 || undecided != 0) $fatal(1, "%0d errors in %0d checks", errors, checks);
    $display("%0d checks of lg, every mantissa at exponent 0", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
