package car_tb_common_pkg;

  // ERROR COUNT
  int unsigned tb_errors;

  function automatic void tb_fail(string message);
    tb_errors++;
    $error("TB: %s", message);
  endfunction

  // RANDOM NUMBERS
  // The generator is our own so that a seed gives the same stimulus under every simulator.
  class car_rng;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed ^ 64'h9e37_79b9_7f4a_7c15;
      if (state == 0) state = 64'd1;
      repeat (8) void'(next());
    endfunction

    function bit [63:0] next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_f491_4f6c_dd1d;
    endfunction

    function bit [31:0] u32();
      bit [63:0] value = next();
      return value[63:32];
    endfunction

    // Inclusive range
    function int range(int low, int high);
      bit [63:0] span;
      if (high <= low) return low;
      span = 64'(high - low) + 1;
      return low + int'(64'(u32()) % span);
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction

    function real uniform(real low, real high);
      return low + (high - low) * (real'(u32()) / 4294967296.0);
    endfunction

    function logic [255:0] bits256();
      logic [255:0] value;
      for (int i = 0; i < 8; i++) value[32*i +: 32] = u32();
      return value;
    endfunction
  endclass

  car_rng rng = new(64'd1);

  // HANDSHAKE PACING
  // Alternating runs of on and off cycles for a valid or a ready, each run of random length
  class car_tb_pacer;
    int run;
    bit off;

    function bit burst(int off_min, int off_max, int on_min, int on_max);
      if (run <= 0) begin
        off = !off;
        run = off ? rng.range(off_min, off_max) : rng.range(on_min, on_max);
      end
      run--;
      return !off;
    endfunction
  endclass

  // STREAM HOLD RULE
  // A beat offered and not taken must still be offered, unchanged, at the next edge. step takes the
  // output at every rising edge out of reset and returns the rule broken, or an empty string.
  class car_tb_stream_hold #(int DataW = 256, int UserW = 1);
    bit               valid;
    bit               ready;
    logic [DataW-1:0] data;
    logic [UserW-1:0] user;
    logic             last;

    function string step(logic valid_now, bit ready_now, logic [DataW-1:0] data_now, logic [UserW-1:0] user_now,
                         logic last_now);
      string message = "";
      if (valid && !ready) begin
        if (valid_now !== 1'b1) message = "m_axis_tvalid_o dropped before the beat was taken";
        else if (data_now !== data || user_now !== user || last_now !== last) message = "output beat changed while stalled";
      end
      valid = valid_now === 1'b1;
      ready = ready_now;
      data  = data_now;
      user  = user_now;
      last  = last_now;
      return message;
    endfunction

    function void clear();
      valid = 1'b0;
    endfunction
  endclass

  // TEST SETUP
  // Test name, seed and scale from the plusargs. The seed restarts the generator.
  function automatic void read_test_args(string default_test, output string test_name, output int unsigned seed,
                                         inout int unsigned scale_pct);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = default_test;
    if (!$value$plusargs("SEED=%d", seed)) seed = $urandom();
    void'($value$plusargs("SCALE=%d", scale_pct));
    rng = new(64'(seed));
  endfunction

  // Item count scaled by a percentage, at least one
  function automatic int scale_count(int count, int unsigned scale_pct);
    int value = count * int'(scale_pct) / 100;
    return value < 1 ? 1 : value;
  endfunction

  // UNIT TESTBENCH ENDINGS
  // A unit testbench stops at once when nothing has moved for stall_limit cycles or the cycle
  // limit is passed
  function automatic void unit_watchdog(longint cycle, longint last_progress, longint stall_limit,
                                        longint max_cycles);
    string message;
    if (cycle - last_progress > stall_limit) message = $sformatf("no progress for %0d cycles at cycle %0d", stall_limit, cycle);
    else if (cycle > max_cycles) message = $sformatf("watchdog at cycle %0d", cycle);
    else return;
    $display("ERROR: %s", message);
    $display("TEST FAILED");
    $fatal(1, "test failed");
  endfunction

  function automatic void unit_finish(int errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("errors: %0d", errors);
      $display("TEST FAILED");
      $fatal(1, "test failed");
    end
    $finish;
  endfunction

  // EDGE FUNCTIONS
  // Edge i runs from vertex i+1 to vertex i+2 as E = alpha*x + beta*y + gamma, in the units of the
  // vertex coordinates. The sum of the gammas is twice the signed area.
  function automatic longint edge_setup(input longint x[3], input longint y[3], output longint alpha[3],
                                        output longint beta[3], output longint gamma[3]);
    for (int i = 0; i < 3; i++) begin
      int j = (i + 1) % 3;
      int k = (i + 2) % 3;
      alpha[i] = y[j] - y[k];
      beta[i]  = x[k] - x[j];
      gamma[i] = x[j] * y[k] - x[k] * y[j];
    end
    return gamma[0] + gamma[1] + gamma[2];
  endfunction

  // Turns the edges round, for a triangle whose inside was E < 0
  function automatic void edge_flip(inout longint alpha[3], inout longint beta[3], inout longint gamma[3]);
    for (int i = 0; i < 3; i++) begin
      alpha[i] = -alpha[i];
      beta[i]  = -beta[i];
      gamma[i] = -gamma[i];
    end
  endfunction

  // FP32 HELPERS
  function automatic bit fp_is_nan(logic [31:0] f);
    return (f[30:23] == '1) && (f[22:0] != '0);
  endfunction

  function automatic bit fp_is_inf(logic [31:0] f);
    return (f[30:23] == '1) && (f[22:0] == '0);
  endfunction

  function automatic bit fp_is_zero(logic [31:0] f);
    return f[30:23] == '0;
  endfunction

  // Value of a finite pattern, zero for a zero exponent
  function automatic real fp_value(logic [31:0] f);
    real mag;
    if (f[30:23] == '0) return 0.0;
    mag = (1.0 + real'(f[22:0]) / 8388608.0) * (2.0 ** real'(int'(f[30:23]) - 127));
    return f[31] ? -mag : mag;
  endfunction

  // A real rounded to FP32 with an unbounded exponent, then flushed to zero or saturated to infinity
  function automatic logic [31:0] fp_round(real x);
    logic [63:0] bits;
    int          exp;
    logic [23:0] man;
    logic [28:0] rest;
    bits = $realtobits(x);
    if (x == 0.0) return {bits[63], 31'd0};
    exp  = int'(bits[62:52]) - 1023 + 127;
    man  = {1'b1, bits[51:29]};
    rest = bits[28:0];
    if ((rest > 29'h1000_0000) || ((rest == 29'h1000_0000) && man[0])) begin
      if (man == '1) begin
        man = 24'h80_0000;
        exp++;
      end else begin
        man++;
      end
    end
    if (exp >= 255) return {bits[63], 8'hff, 23'd0};
    if (exp <= 0) return {bits[63], 31'd0};
    return {bits[63], exp[7:0], man[22:0]};
  endfunction

  // MODEL SELF-TESTS
  int unsigned self_checks;
  int unsigned self_failures;

  function automatic void self_check(bit cond, string what);
    self_checks++;
    if (!cond) begin
      self_failures++;
      $display("SELFTEST FAIL %s", what);
    end
  endfunction

  function automatic void self_finish();
    $display("Self-test: %0d checks, %0d failed", self_checks, self_failures);
    if (self_failures > 0) $fatal(1, "self-test failed");
    $display("TEST PASSED");
    $finish;
  endfunction

  // BIN TOKENS
  // The token bit and the bin rectangle in the binner's layout, over the other bits of data
  function automatic logic [255:0] bin_token_rect(logic [255:0] data, int x0, int y0, int x1, int y1);
    data[7]     = 1'b1;
    data[46:32] = 15'(x0);
    data[62:48] = 15'(y0);
    data[78:64] = 15'(x1);
    data[94:80] = 15'(y1);
    return data;
  endfunction

  // REGISTER HELPERS
  // Write data merged into a register value under the byte strobes
  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] value = old;
    for (int b = 0; b < 4; b++) if (strb[b]) value[8*b +: 8] = data[8*b +: 8];
    return value;
  endfunction

endpackage
