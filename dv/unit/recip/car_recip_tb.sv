// Unit testbench for the FP32 reciprocal.
module car_recip_tb;
  import car_pkg::*;
  import car_tb_common_pkg::*;

  localparam int unsigned RandomOps      = 100000;
  localparam int unsigned SegmentOps     = 64;          // operands in each seed segment
  localparam int unsigned Segments       = 256;
  localparam int unsigned SweepExponent  = 127;
  localparam int unsigned MantissaCount  = 1 << 23;
  localparam real         UlpLimit       = 1.0;

  logic    clk;
  logic    rst_n;
  logic    valid;
  logic    r_valid;
  car_fp_t x;
  car_fp_t r;

  car_recip u_recip (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .valid_i(valid),
    .x_i    (x),
    .valid_o(r_valid),
    .r_o    (r)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  real         worst_ulp;
  int unsigned errors;
  int unsigned checks;
  int unsigned not_nearest;

  // REFERENCE MODEL
  // Returns an empty string when the result is acceptable.
  function automatic string check(car_fp_t operand, car_fp_t result);
    real exact, magnitude, ulp, error;
    int  binade;
    if (fp_is_nan(operand)) return (result == CarFpQnan) ? "" : "NaN input";
    if (operand[30:23] == '0) begin
      return (result == {operand[31], 8'hff, 23'd0}) ? "" : "zero input";
    end
    if (fp_is_inf(operand)) return (result == {operand[31], 31'd0}) ? "" : "infinite input";
    exact     = 1.0 / fp_value(operand);
    magnitude = (exact < 0.0) ? -exact : exact;
    if (magnitude < 2.0 ** -126) return (result == {operand[31], 31'd0}) ? "" : "underflow";
    if (result[31] != operand[31]) return "sign";
    if ((result[30:23] == '0) || fp_is_inf(result) || fp_is_nan(result)) return "class";
    binade = $floor($ln(magnitude) / $ln(2.0));
    // Guard against the logarithm landing one binade off
    if (2.0 ** binade > magnitude) binade--;
    if (2.0 ** (binade + 1) <= magnitude) binade++;
    ulp   = 2.0 ** real'(binade - 23);
    error = (fp_value(result) - exact) / ulp;
    if (error < 0.0) error = -error;
    if (error > worst_ulp) worst_ulp = error;
    if (error > 0.5) not_nearest++;
    return (error < UlpLimit) ? "" : $sformatf("error %f ulp", error);
  endfunction

  // PIPELINE SCOREBOARD
  car_fp_t operands[$];
  bit      [CarRecipLat-1:0] valid_history;  // valid at the last rising edges, newest in bit 0
  bit                        reset_seen = 1'b0;  // a rising edge has sampled the reset

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    valid_history <= rst_n ? {valid_history[CarRecipLat-2:0], valid} : '0;
    if (rst_n && valid) operands.push_back(x);
  end

  // Each valid output must come exactly the latency after its operand.
  always @(negedge clk) begin
    car_fp_t operand;
    string   why;
    if (reset_seen && (r_valid !== valid_history[CarRecipLat-1])) begin
      errors++;
      if (errors < 20) $display("valid_o: got %b want %b", r_valid, valid_history[CarRecipLat-1]);
    end
    if (reset_seen && (r_valid === 1'b1)) begin
      operand = operands.pop_front();
      checks++;
      why = check(operand, r);
      if (why != "") begin
        errors++;
        if (errors < 20) $display("recip mismatch: 1/%h gave %h (%s)", operand, r, why);
      end
    end
  end

  task automatic drive(car_fp_t operand, bit enable);
    @(negedge clk);
    x     <= operand;
    valid <= enable;
  endtask

  // WATCHDOG
  longint unsigned cycles;
  longint unsigned watchdog;
  always @(posedge clk) begin
    cycles++;
    if (cycles > watchdog) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  car_fp_t special_values[$] = '{
    32'h0000_0000, 32'h8000_0000, 32'h0000_0001, 32'h807f_ffff, 32'h7f80_0000,
    32'hff80_0000, 32'h7fc0_0000, 32'hff80_0001, 32'h7fff_ffff, 32'h3f80_0000,
    32'hbf80_0000, 32'h7f7f_ffff, 32'hff7f_ffff, 32'h0080_0000, 32'h8080_0000,
    32'h7e80_0000, 32'h7e80_0001, 32'h7e7f_ffff, 32'hfe80_0000, 32'h7f00_0000,
    32'h3fff_ffff, 32'h4000_0000, 32'h3f80_0001
  };

  initial begin
    int unsigned seed;
    int unsigned stride;
    int unsigned sweep_count;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("stride=%d", stride)) stride = 1;
    if (stride == 0) stride = 1;
    void'($urandom(seed));
    sweep_count = MantissaCount / stride;
    watchdog    = 2 * (longint'(sweep_count) + RandomOps + Segments * SegmentOps) + 10000;
    rst_n = 1'b0;
    valid = 1'b0;
    x     = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Special operands
    foreach (special_values[i]) drive(special_values[i], 1'b1);

    // Every seed segment, at its ends and inside, with random exponents
    for (int unsigned segment = 0; segment < Segments; segment++) begin
      for (int unsigned n = 0; n < SegmentOps; n++) begin
        car_fp_t operand;
        operand = $urandom;
        operand[22:15] = segment[7:0];
        if (n == 0) operand[14:0] = '0;
        if (n == 1) operand[14:0] = '1;
        drive(operand, ($urandom % 4) != 0);
      end
    end

    // Random operands
    for (int unsigned n = 0; n < RandomOps; n++) begin
      drive($urandom, ($urandom % 8) != 0);
    end

    // Mantissa sweep at one exponent
    for (int unsigned m = 0; m < MantissaCount; m += stride) begin
      drive({1'b0, SweepExponent[7:0], m[22:0]}, 1'b1);
    end

    drive('0, 1'b1);
    repeat (CarRecipLat + 2) drive('0, 1'b0);
    repeat (2) @(negedge clk);
    if (operands.size() != 0) begin
      errors++;
      $display("%0d results missing", operands.size());
    end

    $display("recip: %0d results checked, sweep stride %0d, worst %f ulp, %0d not nearest, %0d errors",
             checks, stride, worst_ulp, not_nearest, errors);
    if ((errors != 0) || (checks < sweep_count + RandomOps / 2)) $fatal(1, "recip: FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
