// Unit testbench for the FP32 multiplier, adder and integer conversion.
module car_fp_tb;
  import car_pkg::*;
  import car_tb_common_pkg::*;

  localparam int unsigned IntW       = CarAsumW;
  localparam int unsigned ExpW       = 8;
  localparam int unsigned FracW      = 23;
  localparam int unsigned RandomOps  = 200000;
  localparam int unsigned Watchdog   = 4 * RandomOps + 100000;

  typedef logic signed [IntW-1:0] int_t;
  typedef logic [127:0]           wide_t;

  logic    clk;
  logic    rst_n;
  logic    valid;
  logic    mul_valid, add_valid, conv_valid;
  car_fp_t mul_a, mul_b, mul_p;
  car_fp_t add_a, add_b, add_s;
  int_t    conv_a;
  car_fp_t conv_f;

  car_fp_mul u_mul (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .valid_i(valid),
    .a_i    (mul_a),
    .b_i    (mul_b),
    .valid_o(mul_valid),
    .p_o    (mul_p)
  );

  car_fp_add u_add (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .valid_i(valid),
    .a_i    (add_a),
    .b_i    (add_b),
    .valid_o(add_valid),
    .s_o    (add_s)
  );

  car_int2fp #(
    .InW(IntW)
  ) u_conv (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .valid_i(valid),
    .a_i    (conv_a),
    .valid_o(conv_valid),
    .f_o    (conv_f)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // REFERENCE MODEL
  function automatic car_fp_t mul_model(car_fp_t a, car_fp_t b);
    logic sign;
    sign = a[31] ^ b[31];
    if (fp_is_nan(a) || fp_is_nan(b)) return CarFpQnan;
    if ((fp_is_inf(a) && fp_is_zero(b)) || (fp_is_zero(a) && fp_is_inf(b))) return CarFpQnan;
    if (fp_is_inf(a) || fp_is_inf(b)) return {sign, 8'hff, 23'd0};
    if (fp_is_zero(a) || fp_is_zero(b)) return {sign, 31'd0};
    return fp_round(fp_value(a) * fp_value(b));
  endfunction

  // The double sum is rounded twice, which is exact for FP32 operands because 53 >= 2*24+2.
  function automatic car_fp_t add_model(car_fp_t a, car_fp_t b);
    real va, vb;
    if (fp_is_nan(a) || fp_is_nan(b)) return CarFpQnan;
    if (fp_is_inf(a) && fp_is_inf(b) && (a[31] != b[31])) return CarFpQnan;
    if (fp_is_inf(a)) return a;
    if (fp_is_inf(b)) return b;
    va = fp_is_zero(a) ? 0.0 : fp_value(a);
    vb = fp_is_zero(b) ? 0.0 : fp_value(b);
    if (fp_is_zero(a) && fp_is_zero(b)) return {a[31] & b[31], 31'd0};
    if (va + vb == 0.0) return CarFpZero;
    return fp_round(va + vb);
  endfunction

  // BIT-LEVEL CONVERSION CHECK
  // Checks that the result is normalized and lies within half an ulp of the integer, with ties
  // to an even mantissa, using exact integer arithmetic on the result fields.
  function automatic string conv_check(int_t a, car_fp_t f);
    wide_t mag, value, diff, ulp;
    int    shift;
    logic [23:0] man;
    mag = (a < 0) ? wide_t'(-a) : wide_t'(a);
    if (a == 0) return (f == CarFpZero) ? "" : "zero input";
    if (f[31] != (a < 0)) return "sign";
    if (fp_is_zero(f) || fp_is_inf(f) || fp_is_nan(f)) return "class";
    man   = {1'b1, f[22:0]};
    shift = int'(f[30:23]) - 127 - 23;
    if (shift < 0) begin
      return ((mag << -shift) == wide_t'(man)) ? "" : "inexact small value";
    end
    value = wide_t'(man) << shift;
    ulp   = wide_t'(1) << shift;
    diff  = (value > mag) ? value - mag : mag - value;
    if (2 * diff > ulp) return "more than half an ulp";
    if ((2 * diff == ulp) && man[0]) return "tie not to even";
    // The next mantissa up or down must not be closer.
    if ((value < mag) && (mag - value >= ulp)) return "not nearest";
    return "";
  endfunction

  function automatic car_fp_t conv_model_small(int_t a);
    longint value;
    value = longint'(a);
    if (value == 0) return CarFpZero;
    return fp_round(real'(value));
  endfunction

  // STIMULUS
  int unsigned seed = 1;
  int unsigned errors;
  int unsigned checks;

  car_fp_t special_values[$] = '{
    32'h0000_0000, 32'h8000_0000, 32'h0000_0001, 32'h807f_ffff, 32'h0040_0000,
    32'h7f80_0000, 32'hff80_0000, 32'h7fc0_0000, 32'hffc0_0001, 32'h7f80_0001,
    32'h3f80_0000, 32'hbf80_0000, 32'h7f7f_ffff, 32'hff7f_ffff, 32'h0080_0000,
    32'h8080_0000, 32'h0080_0001, 32'h3fff_ffff, 32'h3f7f_ffff, 32'h4000_0000,
    32'h1f80_0000, 32'h5f80_0000, 32'h3f00_0000, 32'h00ff_ffff
  };

  function automatic car_fp_t random_fp();
    int unsigned pick;
    car_fp_t     f;
    pick = $urandom % 16;
    f    = $urandom;
    if (pick == 0) return special_values[$urandom % special_values.size()];
    // Narrow exponents for near-one products and tiny or huge results
    if (pick < 6) f[30:23] = 8'd120 + 8'($urandom % 16);
    if (pick == 6) f[30:23] = 8'd1 + 8'($urandom % 8);
    if (pick == 7) f[30:23] = 8'd247 + 8'($urandom % 8);
    if (pick == 8) f[22:0] = 23'h7f_ffff ^ 23'($urandom % 4);
    // Short mantissas make exact ties in products
    if (pick >= 9 && pick < 12) f[19:0] = '0;
    return f;
  endfunction

  function automatic int_t random_int();
    int unsigned pick;
    int_t        value;
    int unsigned bits;
    pick  = $urandom % 8;
    value = {$urandom, $urandom, $urandom};
    bits  = 1 + ($urandom % IntW);
    value = value >>> (IntW - bits);
    if (pick == 0) value = int_t'(1) <<< ($urandom % IntW);
    if (pick == 1) value = -(int_t'(1) <<< ($urandom % IntW));
    // Rounding ties and carries: a run of ones below a random point
    if (pick == 2) value = (int_t'(1) <<< (1 + $urandom % (IntW - 2))) - 1;
    if (pick == 3) value = int_t'($signed(33'($urandom)));
    return value;
  endfunction

  car_fp_t mul_expect[$];
  car_fp_t add_expect[$];
  int_t    conv_input[$];
  int unsigned mul_ops, add_ops, conv_ops;

  function automatic bit same_fp(car_fp_t got, car_fp_t want);
    return got == want;
  endfunction

  task automatic drive(car_fp_t ma, car_fp_t mb, car_fp_t aa, car_fp_t ab, int_t ca, bit enable);
    @(negedge clk);
    mul_a  <= ma;
    mul_b  <= mb;
    add_a  <= aa;
    add_b  <= ab;
    conv_a <= ca;
    valid  <= enable;
  endtask

  // Inputs sampled with valid go into the expectation queues, and each output taken with its
  // valid is compared with the head of its queue.
  bit [15:0] valid_history;  // valid at the last 16 rising edges, newest in bit 0
  bit        reset_seen = 1'b0;  // a rising edge has sampled the reset

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    valid_history <= rst_n ? {valid_history[14:0], valid} : '0;
    if (rst_n && valid) begin
      mul_expect.push_back(mul_model(mul_a, mul_b));
      add_expect.push_back(add_model(add_a, add_b));
      conv_input.push_back(conv_a);
    end
  end

  // Each valid output must come exactly the unit latency after its input.
  task automatic check_valid(string name, logic got, int unsigned latency);
    if (reset_seen && (got !== valid_history[latency-1])) begin
      errors++;
      if (errors < 20) $display("%s valid_o: got %b want %b", name, got, valid_history[latency-1]);
    end
  endtask

  always @(negedge clk) begin
    car_fp_t want;
    int_t    value;
    string   why;
    check_valid("MUL", mul_valid, CarFmulLat);
    check_valid("ADD", add_valid, CarFaddLat);
    check_valid("I2F", conv_valid, CarI2fLat);
    if (reset_seen && (mul_valid === 1'b1)) begin
      want = mul_expect.pop_front();
      checks++;
      mul_ops++;
      if (!same_fp(mul_p, want)) begin
        errors++;
        if (errors < 20) $display("MUL mismatch: got %h want %h", mul_p, want);
      end
    end
    if (reset_seen && (add_valid === 1'b1)) begin
      want = add_expect.pop_front();
      checks++;
      add_ops++;
      if (!same_fp(add_s, want)) begin
        errors++;
        if (errors < 20) $display("ADD mismatch: got %h want %h", add_s, want);
      end
    end
    if (reset_seen && (conv_valid === 1'b1)) begin
      value = conv_input.pop_front();
      checks++;
      conv_ops++;
      why = conv_check(value, conv_f);
      if ((why == "") && (value < 64'sh7fff_ffff_ffff_ffff) && (value > -64'sh7fff_ffff_ffff_ffff)
          && (value < (int_t'(1) <<< 53)) && (value > -(int_t'(1) <<< 53))) begin
        if (conv_f != conv_model_small(value)) why = "differs from the real model";
      end
      if (why != "") begin
        errors++;
        if (errors < 20) $display("I2F mismatch: input %0d got %h (%s)", value, conv_f, why);
      end
    end
  end

  // WATCHDOG
  int unsigned cycles;
  always @(posedge clk) begin
    cycles++;
    if (cycles > Watchdog) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  initial begin
    int unsigned random_count;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if ($value$plusargs("ops=%d", random_count)) begin
    end else begin
      random_count = RandomOps;
    end
    rst_n  = 1'b0;
    valid  = 1'b0;
    mul_a  = '0;
    mul_b  = '0;
    add_a  = '0;
    add_b  = '0;
    conv_a = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Every pair of special values
    foreach (special_values[i]) begin
      foreach (special_values[j]) begin
        drive(special_values[i], special_values[j], special_values[i], special_values[j],
              random_int(), 1'b1);
      end
    end

    // Random operands, with idle cycles
    for (int unsigned n = 0; n < random_count; n++) begin
      car_fp_t a, b, c;
      a = random_fp();
      b = random_fp();
      c = random_fp();
      // Close exponents for cancellation in the adder
      if ($urandom % 4 == 0) c[30:23] = b[30:23] + 8'($urandom % 3) - 8'd1;
      if ($urandom % 8 == 0) c = {~b[31], b[30:0]} ^ 32'($urandom % 4);
      drive(a, b, b, c, random_int(), ($urandom % 8) != 0);
    end

    drive('0, '0, '0, '0, '0, 1'b1);
    repeat (8) drive('0, '0, '0, '0, '0, 1'b0);
    repeat (2) @(negedge clk);
    if ((mul_expect.size() != 0) || (add_expect.size() != 0) || (conv_input.size() != 0)) begin
      errors++;
      $display("results missing: %0d multiplies, %0d adds, %0d conversions", mul_expect.size(),
               add_expect.size(), conv_input.size());
    end

    $display("fp: %0d multiplies, %0d adds, %0d conversions checked, %0d errors", mul_ops,
             add_ops, conv_ops, errors);
    if ((errors != 0) || (mul_ops < random_count / 2) || (add_ops < random_count / 2)
        || (conv_ops < random_count / 2)) begin
      $fatal(1, "fp: FAILED");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
