// Reset of the FP32 adder and multiplier in the middle of traffic, with operands from the first cycle.
module car_fp_extra_tb;
  import car_pkg::*;

  localparam int unsigned Resets   = 40;
  localparam int unsigned Cycles   = 24;  // driven cycles after each reset
  localparam int unsigned MaxMag   = 4000;  // operand magnitudes, so every result is exact
  localparam int unsigned Watchdog = Resets * (Cycles + 8) + 1000;
  localparam int unsigned ExpBias  = 127;
  localparam int unsigned FracW    = 23;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  logic    valid;
  logic    sum_valid;
  logic    product_valid;
  car_fp_t a;
  car_fp_t b;
  car_fp_t sum;
  car_fp_t product;

  car_fp_add u_add (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .valid_i(valid),
    .a_i    (a),
    .b_i    (b),
    .valid_o(sum_valid),
    .s_o    (sum)
  );

  car_fp_mul u_mul (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .valid_i(valid),
    .a_i    (a),
    .b_i    (b),
    .valid_o(product_valid),
    .p_o    (product)
  );

  // REFERENCE MODEL
  // Operands are negative integers or -0, so sums and products are integers below 2^24.
  function automatic car_fp_t encode(bit sign, longint unsigned magnitude);
    int unsigned msb;
    if (magnitude == 0) return {sign, {(CarFpW - 1) {1'b0}}};
    msb = 0;
    for (int unsigned bit_index = 0; bit_index < 24; bit_index++) begin
      if (magnitude[bit_index]) msb = bit_index;
    end
    return {sign, 8'(ExpBias + msb), FracW'((magnitude << (FracW - msb)) & ((1 << FracW) - 1))};
  endfunction

  typedef struct {
    bit              sign;
    longint unsigned magnitude;
  } operand_t;

  function automatic operand_t pick_operand();
    operand_t value;
    value.sign      = 1'b1;
    value.magnitude = ($urandom % 4 == 0) ? 0 : 1 + ($urandom % MaxMag);
    return value;
  endfunction

  // Both operands are negative, so the sum keeps the sign, including -0 + -0 = -0.
  function automatic car_fp_t add_model(operand_t x, operand_t y);
    return encode(1'b1, x.magnitude + y.magnitude);
  endfunction

  function automatic car_fp_t mul_model(operand_t x, operand_t y);
    return encode(1'b0, x.magnitude * y.magnitude);
  endfunction

  // CHECKS
  int unsigned errors = 0;
  int unsigned fill_checks = 0;
  int unsigned result_checks = 0;
  int unsigned cycles = 0;
  int unsigned edges;  // rising edges since the reset was released
  bit          sent[$];  // valid at each of those edges
  car_fp_t     add_expect[$];
  car_fp_t     mul_expect[$];

  always @(posedge clk) begin
    cycles++;
    if (cycles > Watchdog) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  task automatic expect_fp(string name, car_fp_t got, car_fp_t want);
    if (got !== want) begin
      errors++;
      if (errors <= 20) $display("%s: got %h want %h", name, got, want);
    end
  endtask

  // No item sent before the reset may come out, and each item sent after it comes out exactly
  // the latency later.
  task automatic check_unit(string name, logic got_valid, car_fp_t got, int unsigned latency,
                            ref car_fp_t expect_queue[$]);
    bit want_valid;
    want_valid = rst_n && (edges >= latency) && sent[edges-latency];
    if (got_valid !== want_valid) begin
      errors++;
      if (errors <= 20) begin
        $display("%s valid_o after %0d edges: got %b want %b", name, edges, got_valid, want_valid);
      end
    end else if (!want_valid) begin
      fill_checks++;
    end
    if ((got_valid === 1'b1) && want_valid) begin
      expect_fp(name, got, expect_queue.pop_front());
      result_checks++;
    end
  endtask

  // Called on a falling edge, when the outputs show the state after `edges` rising edges
  task automatic check_outputs();
    check_unit("add", sum_valid, sum, CarFaddLat, add_expect);
    check_unit("mul", product_valid, product, CarFmulLat, mul_expect);
  endtask

  // STIMULUS
  task automatic drive_random();
    operand_t x;
    operand_t y;
    x = pick_operand();
    y = pick_operand();
    a = encode(x.sign, x.magnitude);
    b = encode(y.sign, y.magnitude);
    add_expect.push_back(add_model(x, y));
    mul_expect.push_back(mul_model(x, y));
  endtask

  initial begin
    valid = 1'b0;
    a     = '0;
    b     = '0;
    for (int unsigned trial = 0; trial < Resets; trial++) begin
      // Reset in the middle of traffic, which must not leak into the outputs
      rst_n = 1'b0;
      edges = 0;
      sent.delete();
      repeat (2) begin
        @(negedge clk);
        check_outputs();
        drive_random();
        valid = $urandom % 2;
      end
      add_expect.delete();
      mul_expect.delete();

      // The first operand is taken on the first rising edge after the release
      @(negedge clk);
      rst_n = 1'b1;
      for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
        check_outputs();
        valid = (trial < Resets / 2) ? 1'b1 : ($urandom % 3 != 0);
        if (valid) drive_random();
        @(posedge clk);
        sent.push_back(valid);
        edges++;
        @(negedge clk);
      end
    end

    $display("fill checks: %0d, result checks: %0d, errors: %0d", fill_checks, result_checks,
             errors);
    if ((errors != 0) || (fill_checks == 0) || (result_checks == 0)) begin
      $fatal(1, "fp_extra: FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
