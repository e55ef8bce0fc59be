// Unit testbench of the texture filter against a model of the filtering steps.
module car_tex_filter_tb;

  import car_pkg::*;
  import car_tex_pkg::*;
  import car_tb_common_pkg::*;

  localparam longint MaxCycles  = 4_000_000;
  localparam int     StallLimit = 5_000;
  localparam real    RateTarget = 0.99;   // items a cycle with the response never stalled
  localparam int     RateItems  = 4_000;

  // CLOCK AND RESET
  logic clk_i = 1'b0;
  logic rst_ni;

  always #1 clk_i = ~clk_i;

  // DUT
  logic                      in_valid;
  logic                      in_ready;
  car_tex_texels_t           in_item;
  logic                      rsp_valid;
  logic                      rsp_ready;
  logic [CarAxisDataW-1:0]   rsp_data;
  logic [CarTexRspUserW-1:0] rsp_user;
  logic                      rsp_last;
  logic                      sent;
  logic                      busy;

  car_tex_filter u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (in_valid),
      .in_ready_o     (in_ready),
      .in_i           (in_item),
      .m_axis_tvalid_o(rsp_valid),
      .m_axis_tready_i(rsp_ready),
      .m_axis_tdata_o (rsp_data),
      .m_axis_tuser_o (rsp_user),
      .m_axis_tlast_o (rsp_last),
      .sent_o         (sent),
      .busy_o         (busy)
  );

  // EXPECTED RESPONSES
  typedef struct {
    logic [CarAxisDataW-1:0]   data;
    logic [CarTexRspUserW-1:0] user;
    int                        request;
    bit                        bound_check;   // also compare R with the exact fraction
    real                       exact_r;
  } exp_t;

  car_tex_texels_t stim_q[$];
  exp_t            exp_q[$];
  int              requests = 0;
  int              checked = 0;
  int              errors = 0;
  longint          cycle = 0;
  longint          last_progress = 0;
  int              items_in = 0;
  int              subnormals = 0;
  int              mem_error_pixels = 0;
  int              held_cycles = 0;

  // MODEL
  // sRGB decoding in double precision, then the integer steps of the filter
  int srgb_model[256];

  initial begin
    for (int code = 0; code < 256; code++) begin
      real x;
      real linear;
      x = real'(code) / 255.0;
      if (x <= 0.04045) linear = x / 12.92;
      else linear = ((x + 0.055) / 1.055) ** 2.4;
      srgb_model[code] = int'($floor(65535.0 * linear + 0.5));
    end
  end

  function automatic longint channel_value(car_rgba8_t texel, int channel, bit srgb);
    int code = int'(texel[8*channel+:8]);
    if (srgb && channel < 3) return longint'(srgb_model[code]);
    return longint'(code) * 257;
  endfunction

  // Sp of one channel with the full bilinear weights of the probe
  function automatic longint probe_model(car_rgba8_t texel[4], int a, int b, int channel, bit srgb);
    longint weight[4];
    longint sum = 0;
    weight[0] = longint'((256 - a) * (256 - b));
    weight[1] = longint'(a * (256 - b));
    weight[2] = longint'((256 - a) * b);
    weight[3] = longint'(a * b);
    for (int t = 0; t < 4; t++) sum += weight[t] * channel_value(texel[t], channel, srgb);
    return sum;
  endfunction

  function automatic real round_even(real value);
    real whole = $floor(value);
    real part = value - whole;
    if (part > 0.5) return whole + 1.0;
    if (part < 0.5) return whole;
    return ($floor(whole / 2.0) * 2.0 == whole) ? whole : whole + 1.0;
  endfunction

  // Nearest FP16 value of a non-negative double, ties to even, subnormals below 2^-14
  function automatic logic [15:0] fp16_model(real value);
    int  exponent;
    real quantum;
    real mant;
    if (value == 0.0) return 16'h0000;
    exponent = 0;
    while (2.0 ** exponent > value) exponent--;
    while (2.0 ** (exponent + 1) <= value) exponent++;
    if (exponent < -14) begin
      mant = round_even(value / (2.0 ** -24));
      return 16'(longint'(mant));
    end
    quantum = 2.0 ** (exponent - 10);
    mant = round_even(value / quantum);
    if (mant >= 2048.0) begin
      mant = 1024.0;
      exponent++;
    end
    return 16'(((exponent + 15) << 10) | (longint'(mant) - 1024));
  endfunction

  function automatic real fp16_real(logic [15:0] bits);
    int exponent = int'(bits[14:10]);
    real mant = real'(bits[9:0]);
    if (exponent == 0) return mant * (2.0 ** -24);
    return (1024.0 + mant) * (2.0 ** (exponent - 25));
  endfunction

  function automatic logic [15:0] pixel_model(longint sum, int probes);
    longint mean = sum >>> 20;
    longint recip = (131072 + longint'(probes)) / (2 * longint'(probes));
    longint scaled = mean * recip;
    return fp16_model(real'(scaled) * (2.0 ** -36));
  endfunction

  // STIMULUS
  typedef enum int {
    TexRandom,
    TexDark,
    TexBright,
    TexWhite
  } tex_kind_e;

  function automatic car_rgba8_t random_texel(tex_kind_e kind);
    car_rgba8_t texel;
    for (int channel = 0; channel < 4; channel++) begin
      unique case (kind)
        TexRandom: texel[8*channel+:8] = 8'(rng.range(0, 255));
        TexDark:   texel[8*channel+:8] = 8'(rng.range(0, 3));
        TexBright: texel[8*channel+:8] = 8'(rng.range(250, 255));
        default:   texel[8*channel+:8] = 8'hff;
      endcase
    end
    return texel;
  endfunction

  function automatic car_tex_texels_t base_item(car_tex_req_info_t req, bit srgb);
    car_tex_texels_t item;
    item     = '0;
    item.req = req;
    item.srgb = srgb;
    return item;
  endfunction

  // One pixel's passes; returns the pixel's expected color and error bit
  typedef struct {
    int        probes;      // N
    bit        two_levels;
    int        level_frac;
    bit        nearest;
    int        split;       // 0 random, 1 one pass, 2 columns, 3 rows, 4 texels
    tex_kind_e kind;
    int        err_pct;
    int        fixed_a;     // -1 random
    int        fixed_b;
    bit        fixed_texels;
    car_rgba8_t texels[4];
  } pixel_plan_t;

  function automatic pixel_plan_t random_plan();
    pixel_plan_t plan;
    plan.probes       = rng.chance(50) ? 1 : rng.range(2, CarTexAnisoMax);
    plan.two_levels   = rng.chance(40);
    plan.level_frac   = rng.range(1, 255);
    plan.nearest      = rng.chance(20);
    plan.split        = 0;
    plan.kind         = tex_kind_e'(rng.range(0, 9) < 6 ? 0 : rng.range(1, 3));
    plan.err_pct      = rng.chance(10) ? 20 : 0;
    plan.fixed_a      = -1;
    plan.fixed_b      = -1;
    plan.fixed_texels = 1'b0;
    return plan;
  endfunction

  function automatic void add_pixel(car_tex_req_info_t req, bit srgb, int pixel, pixel_plan_t plan,
                                    bit last_pixel, output logic [63:0] color, output bit err);
    longint sum[4] = '{default: 0};
    int     levels = plan.two_levels ? 2 : 1;
    car_tex_texels_t passes[$];

    err = 1'b0;
    for (int probe = 0; probe < plan.probes; probe++) begin
      for (int level = 0; level < levels; level++) begin
        car_rgba8_t texel[4];
        int         a;
        int         b;
        int         weight;
        int         split;
        car_tex_texels_t item;

        for (int t = 0; t < 4; t++) begin
          texel[t] = plan.fixed_texels ? plan.texels[t] : random_texel(plan.kind);
        end
        a = rng.chance(10) ? 0 : rng.range(0, 255);
        b = rng.chance(10) ? 0 : rng.range(0, 255);
        if (plan.fixed_a >= 0) a = plan.fixed_a;
        if (plan.fixed_b >= 0) b = plan.fixed_b;
        if (plan.nearest) begin
          a = 0;
          b = 0;
          for (int t = 1; t < 4; t++) texel[t] = '0;
        end
        weight = !plan.two_levels ? 256 : (level == 0) ? 256 - plan.level_frac : plan.level_frac;
        for (int channel = 0; channel < 4; channel++) begin
          sum[channel] += longint'(weight) * probe_model(texel, a, b, channel, srgb);
        end

        split = plan.split != 0 ? plan.split : plan.nearest ? 1 : rng.range(0, 9) < 7 ? 1 : rng.range(2, 4);
        item              = base_item(req, srgb);
        item.pixel        = 2'(pixel);
        item.frac_x       = 8'(a);
        item.frac_y       = 8'(b);
        item.probes       = 5'(plan.probes);
        item.level_weight = 9'(weight);
        for (int pass = 0; pass < (split == 1 ? 1 : split == 4 ? 4 : 2); pass++) begin
          car_tex_texels_t part = item;
          for (int t = 0; t < 4; t++) begin
            bit present;
            unique case (split)
              1:       present = 1'b1;
              2:       present = (t % 2) == pass;
              3:       present = (t / 2) == pass;
              default: present = t == pass;
            endcase
            part.texel[t] = present ? texel[t] : '0;
          end
          part.err_memory = rng.chance(plan.err_pct);
          err |= part.err_memory;
          passes.push_back(part);
        end
      end
    end
    foreach (passes[index]) begin
      passes[index].pixel_first = (index == 0);
      passes[index].pixel_last  = (index == passes.size() - 1);
      passes[index].req_last    = last_pixel && (index == passes.size() - 1);
      stim_q.push_back(passes[index]);
    end
    color = '0;
    if (!err) begin
      for (int channel = 0; channel < 4; channel++) begin
        color[16*channel+:16] = pixel_model(sum[channel], plan.probes);
      end
    end
  endfunction

  // A request with the given pixel plans; a mask of zero or an error gives a marker
  function automatic void add_request(logic [3:0] mask, bit malformed, bit invalid, bit srgb,
                                      pixel_plan_t plans[4], bit bound_check = 0,
                                      real exact_r = 0.0);
    car_tex_req_info_t req;
    exp_t              e;
    car_tex_rsp_user_t user;
    int                last_pixel = -1;

    req.tag           = 16'(rng.u32());
    req.mask          = mask;
    req.err_malformed = malformed;
    req.err_invalid   = invalid;
    user              = '0;
    user.tag          = req.tag;
    user.mask         = mask;
    user.err_malformed = malformed;
    user.err_invalid  = invalid;
    e.data            = '0;
    e.request         = requests;
    e.bound_check     = bound_check;
    e.exact_r         = exact_r;

    if (malformed || invalid || mask == '0) begin
      car_tex_texels_t item;
      item              = base_item(req, srgb);
      item.marker       = 1'b1;
      item.req_last     = 1'b1;
      item.pixel_first  = rng.chance(50);
      item.pixel_last   = rng.chance(50);
      item.pixel        = 2'(rng.range(0, 3));
      item.frac_x       = 8'(rng.range(0, 255));
      item.frac_y       = 8'(rng.range(0, 255));
      item.probes       = 5'(rng.range(0, 31));
      item.level_weight = 9'(rng.range(0, 511));
      item.err_memory   = rng.chance(20);
      stim_q.push_back(item);
    end else begin
      for (int pixel = 0; pixel < 4; pixel++) if (mask[pixel]) last_pixel = pixel;
      for (int pixel = 0; pixel < 4; pixel++) begin
        if (mask[pixel]) begin
          logic [63:0] color;
          bit          err;
          add_pixel(req, srgb, pixel, plans[pixel], pixel == last_pixel, color, err);
          e.data[64*pixel+:64] = color;
          user.err_memory[pixel] = err;
          if (err) mem_error_pixels++;
          for (int channel = 0; channel < 4; channel++) begin
            if (color[16*channel+:16] != 0 && color[16*channel+10+:5] == 0) subnormals++;
          end
        end
      end
    end
    e.user = user;
    exp_q.push_back(e);
    requests++;
  endfunction

  function automatic void add_random_requests(int count, int error_pct);
    for (int index = 0; index < count; index++) begin
      pixel_plan_t plans[4];
      logic [3:0]  mask = rng.chance(60) ? 4'hf : 4'(rng.range(0, 15));
      bit          malformed = rng.chance(error_pct);
      bit          invalid = !malformed && rng.chance(error_pct);
      for (int pixel = 0; pixel < 4; pixel++) plans[pixel] = random_plan();
      add_request(mask, malformed, invalid, rng.chance(30), plans);
    end
  endfunction

  // R8 texels 0 and 254 magnified with the fraction a in x; R against the exact weights as well
  function automatic void add_r8_ramp(int a);
    pixel_plan_t plans[4];
    plans[0]              = random_plan();
    plans[0].probes       = 1;
    plans[0].two_levels   = 1'b0;
    plans[0].nearest      = 1'b0;
    plans[0].split        = 1;
    plans[0].err_pct      = 0;
    plans[0].fixed_a      = a;
    plans[0].fixed_b      = 0;
    plans[0].fixed_texels = 1'b1;
    plans[0].texels[0]    = 32'hff00_0000;
    plans[0].texels[1]    = 32'hff00_00fe;
    plans[0].texels[2]    = 32'hff00_0000;
    plans[0].texels[3]    = 32'hff00_00fe;
    for (int pixel = 1; pixel < 4; pixel++) plans[pixel] = plans[0];
    add_request(4'b0001, 1'b0, 1'b0, 1'b0, plans, 1'b1, 254.0 / 255.0 * real'(a) / 256.0);
  endfunction

  // White texels on every probe count and level split: exactly 1.0
  function automatic void add_white(int probes, bit two_levels, bit srgb);
    pixel_plan_t plans[4];
    for (int pixel = 0; pixel < 4; pixel++) begin
      plans[pixel]            = random_plan();
      plans[pixel].probes     = probes;
      plans[pixel].two_levels = two_levels;
      plans[pixel].kind       = TexWhite;
      plans[pixel].err_pct    = 0;
    end
    add_request(4'hf, 1'b0, 1'b0, srgb, plans);
  endfunction

  // DRIVER
  int  gap_pct = 0;
  int  ready_pct = 100;
  bit  ready_bursts = 1'b0;
  car_tb_pacer ready_pacer = new();

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid <= 1'b0;
      in_item  <= '0;
    end else begin
      if (in_valid && in_ready) begin
        items_in++;
        last_progress = cycle;
      end
      if (!in_valid || in_ready) begin
        if (stim_q.size() > 0 && !rng.chance(gap_pct)) begin
          in_valid <= 1'b1;
          in_item  <= stim_q.pop_front();
        end else begin
          in_valid <= 1'b0;
          in_item  <= '0;
        end
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_ready <= 1'b0;
    end else if (ready_bursts) begin
      rsp_ready <= ready_pacer.burst(1, 40, 1, 40);
    end else begin
      rsp_ready <= rng.chance(ready_pct);
    end
  end

  // MONITOR
  car_tb_stream_hold #(CarAxisDataW, CarTexRspUserW) hold_rule = new();

  always @(posedge clk_i) begin
    if (rst_ni) begin
      string rule;
      cycle++;
      rule = hold_rule.step(rsp_valid, rsp_ready, rsp_data, rsp_user, rsp_last);
      if (rule != "") begin
        $display("ERROR cycle %0d: %s", cycle, rule);
        errors++;
      end
      if (rsp_valid && !rsp_ready) held_cycles++;
      if (sent !== (rsp_valid && rsp_ready)) begin
        $display("ERROR cycle %0d: sent_o is not the response handshake", cycle);
        errors++;
      end
      if (rsp_valid && rsp_ready) begin
        last_progress = cycle;
        check_response();
      end
      unit_watchdog(cycle, last_progress, StallLimit, MaxCycles);
    end
  end

  function automatic void check_response();
    exp_t e;
    if (exp_q.size() == 0) begin
      $display("ERROR cycle %0d: response with none expected", cycle);
      errors++;
      return;
    end
    e = exp_q.pop_front();
    checked++;
    if (rsp_last !== 1'b1) begin
      $display("ERROR cycle %0d: tlast low", cycle);
      errors++;
    end
    if (rsp_user !== e.user || rsp_data !== e.data) begin
      $display("ERROR cycle %0d: request %0d: user %h data %h, expected user %h data %h", cycle,
               e.request, rsp_user, rsp_data, e.user, e.data);
      errors++;
    end
    if (e.bound_check) begin
      real seen_r = fp16_real(rsp_data[15:0]);
      real diff = seen_r - e.exact_r;
      if (diff < 0.0) diff = -diff;
      if (diff > 2.0 ** -11) begin
        $display("ERROR cycle %0d: R %f against the exact %f", cycle, seen_r, e.exact_r);
        errors++;
      end
    end
  endfunction

  // SEQUENCE
  task automatic drain();
    while (exp_q.size() > 0 || stim_q.size() > 0) @(posedge clk_i);
    repeat (4) @(posedge clk_i);
    if (busy !== 1'b0) begin
      $display("ERROR cycle %0d: busy with nothing in flight", cycle);
      errors++;
    end
  endtask

  // Items a cycle with the response never stalled and no gap at the input
  task automatic measure_rate(string name, bit markers);
    int     start_items;
    longint start_cycle;
    real    rate;
    ready_bursts = 1'b0;
    ready_pct    = 100;
    gap_pct      = 0;
    for (int index = 0; index < RateItems; index++) begin
      pixel_plan_t plans[4];
      for (int pixel = 0; pixel < 4; pixel++) begin
        plans[pixel]        = random_plan();
        plans[pixel].probes = 1;
        plans[pixel].split  = 1;
        plans[pixel].two_levels = 1'b0;
      end
      add_request(markers ? 4'h0 : 4'hf, 1'b0, 1'b0, 1'b0, plans);
    end
    repeat (40) @(posedge clk_i);
    start_items = items_in;
    start_cycle = cycle;
    repeat (RateItems / 2) @(posedge clk_i);
    rate = real'(items_in - start_items) / real'(cycle - start_cycle);
    $display("rate %s: %0.3f items a cycle", name, rate);
    if (rate < RateTarget) begin
      $display("ERROR: %s rate %0.3f below %0.2f", name, rate, RateTarget);
      errors++;
    end
    drain();
  endtask

  initial begin
    string       test_name;
    int unsigned seed;
    int unsigned scale_pct;
    int          count;

    scale_pct = 100;
    read_test_args("tex_filter", test_name, seed, scale_pct);
    count = scale_count(3000, scale_pct);
    rst_ni = 1'b0;
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (2) @(posedge clk_i);

    // Directed: the R8 ramp of every fraction, then white on every probe count
    for (int a = 0; a < 256; a++) add_r8_ramp(a);
    add_r8_ramp(144);
    for (int probes = 1; probes <= CarTexAnisoMax; probes++) begin
      add_white(probes, 1'b0, 1'b0);
      add_white(probes, 1'b1, 1'b1);
    end
    drain();

    // Random traffic under several backpressure patterns
    gap_pct = 10;
    ready_pct = 100;
    add_random_requests(count / 4, 5);
    drain();
    ready_pct = 30;
    add_random_requests(count / 4, 5);
    drain();
    gap_pct = 0;
    ready_bursts = 1'b1;
    add_random_requests(count / 4, 10);
    drain();
    ready_bursts = 1'b0;
    ready_pct = 0;
    add_random_requests(40, 50);
    repeat (200) @(posedge clk_i);
    if (in_ready !== 1'b0) begin
      $display("ERROR: input still ready with the response port stopped for 200 cycles");
      errors++;
    end
    last_progress = cycle;
    ready_pct = 70;
    add_random_requests(count / 4, 20);
    drain();

    measure_rate("passes", 1'b0);
    measure_rate("markers", 1'b1);

    $display("requests %0d checked %0d, subnormal channels %0d, memory error pixels %0d, held cycles %0d",
             requests, checked, subnormals, mem_error_pixels, held_cycles);
    if (checked != requests) begin
      $display("ERROR: %0d requests, %0d responses", requests, checked);
      errors++;
    end
    if (subnormals == 0 || mem_error_pixels == 0 || held_cycles == 0) begin
      $display("ERROR: a stimulus class was not reached");
      errors++;
    end
    unit_finish(errors);
  end

endmodule
