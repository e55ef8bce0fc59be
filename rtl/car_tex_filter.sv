// Bilinear, trilinear and anisotropic sums of the texture unit, FP16 conversion and the response beat.
module car_tex_filter
  import car_pkg::*;
  import car_tex_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 in_valid_i,
    output logic                                 in_ready_o,
    input  car_tex_texels_t                      in_i,
    output logic                                 m_axis_tvalid_o,
    input  logic                                 m_axis_tready_i,
    output logic            [  CarAxisDataW-1:0] m_axis_tdata_o,
    output logic            [CarTexRspUserW-1:0] m_axis_tuser_o,
    output logic                                 m_axis_tlast_o,
    output logic                                 sent_o,
    output logic                                 busy_o
);

  `include "car_assert.svh"

  localparam int unsigned Channels = 4;
  localparam int unsigned Texels = CarTexFootTexels;
  localparam int unsigned AxisW = CarTexFracW + 1;  // 256 - a or a
  localparam int unsigned BilinW = 2 * CarTexFracW + 1;  // w_t, up to 65536
  localparam int unsigned WeightW = BilinW + CarTexFracW;  // w_t times level weight
  localparam int unsigned TermRows = Texels * CarTexChanW;
  localparam int unsigned LowW = 20;  // V = S >> 20
  localparam int unsigned MeanW = CarTexSumW - LowW;
  localparam int unsigned RecipW = 17;  // RN_N, up to 65536
  localparam int unsigned ScaledW = 37;  // Tn, below 2^37
  localparam int unsigned ShiftW = 5;
  localparam int unsigned MantW = 11;  // FP16 mantissa with hidden bit
  localparam int unsigned ShiftMin = 12;  // quantum of FP16 subnormals
  localparam logic [CarTexFp16W-1:0] Fp16One = 16'h3c00;

  // Control that rides beside the datapath
  typedef struct packed {
    car_tex_req_info_t req;
    logic              marker;
    logic              req_last;
    logic              pixel_first;
    logic              pixel_last;
    logic [1:0]        pixel;
    logic              err_memory;
    car_tex_aniso_t    probes;
  } ctl_t;

  typedef struct packed {
    ctl_t                      ctl;
    logic                      srgb;
    car_rgba8_t [Texels-1:0]   texel;
    logic [1:0][AxisW-1:0]     weight_x;      // 256 - a, a
    logic [1:0][AxisW-1:0]     weight_y;      // 256 - b, b
    logic [CarTexLevelWtW-1:0] level_weight;
  } entry_t;

  typedef struct packed {
    logic [CarAxisDataW-1:0]   data;
    logic [CarTexRspUserW-1:0] user;
  } rsp_t;

  // 1 / N in 16 fractional bits, rounded
  function automatic logic [RecipW-1:0] probe_recip(car_tex_aniso_t probes);
    unique case (probes)
      5'd1:    return 17'd65536;
      5'd2:    return 17'd32768;
      5'd3:    return 17'd21845;
      5'd4:    return 17'd16384;
      5'd5:    return 17'd13107;
      5'd6:    return 17'd10923;
      5'd7:    return 17'd9362;
      5'd8:    return 17'd8192;
      5'd9:    return 17'd7282;
      5'd10:   return 17'd6554;
      5'd11:   return 17'd5958;
      5'd12:   return 17'd5461;
      5'd13:   return 17'd5041;
      5'd14:   return 17'd4681;
      5'd15:   return 17'd4369;
      5'd16:   return 17'd4096;
      default: return '0;
    endcase
  endfunction

  // PIPELINE ADVANCE
  // Every stage moves together whenever the output register is free or being taken. The skid
  // register keeps in_ready_o a flop, so the response port reaches no other unit.
  logic   advance;
  logic   out_valid_q;
  logic   skid_valid_q;
  entry_t skid_q;
  entry_t in_entry;
  logic   take;
  logic   open_q;

  assign advance = !out_valid_q || m_axis_tready_i;
  assign in_ready_o = !skid_valid_q;
  assign take = in_valid_i && in_ready_o;

  assign in_entry = '{
          ctl: '{
              req: in_i.req,
              marker: in_i.marker,
              req_last: in_i.req_last,
              pixel_first: in_i.pixel_first,
              pixel_last: in_i.pixel_last,
              pixel: in_i.pixel,
              err_memory: in_i.err_memory,
              probes: in_i.probes
          },
          srgb: in_i.srgb,
          texel: in_i.texel,
          weight_x: {AxisW'(in_i.frac_x), AxisW'(256) - AxisW'(in_i.frac_x)},
          weight_y: {AxisW'(in_i.frac_y), AxisW'(256) - AxisW'(in_i.frac_y)},
          level_weight: in_i.level_weight
      };

  // STAGE 0: INPUT
  logic   s0_valid_q;
  entry_t s0_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
      s0_valid_q   <= 1'b0;
      open_q       <= 1'b0;
    end else begin
      if (advance) begin
        s0_valid_q   <= skid_valid_q || in_valid_i;
        skid_valid_q <= 1'b0;
      end else if (take) begin
        skid_valid_q <= 1'b1;
      end
      if (take) begin
        open_q <= !in_i.req_last;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!advance && take) begin
      skid_q <= in_entry;
    end
    if (advance) begin
      if (skid_valid_q) begin
        s0_q <= skid_q;
      end else if (in_valid_i) begin
        s0_q <= in_entry;
      end
    end
  end

  // STAGE 1: BILINEAR WEIGHTS
  logic       [        Texels-1:0][BilinW-1:0] bilinear;
  logic                                        s1_valid_q;
  ctl_t                                        s1_ctl_q;
  logic                                        s1_srgb_q;
  car_rgba8_t [        Texels-1:0]             s1_texel_q;
  logic       [        Texels-1:0][BilinW-1:0] s1_bilinear_q;
  logic       [CarTexLevelWtW-1:0]             s1_level_weight_q;

  for (genvar texel = 0; texel < Texels; texel++) begin : g_bilinear
    assign bilinear[texel] = s0_q.weight_x[texel%2] * s0_q.weight_y[texel/2];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (advance) begin
      s1_valid_q <= s0_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && s0_valid_q) begin
      s1_ctl_q          <= s0_q.ctl;
      s1_srgb_q         <= s0_q.srgb;
      s1_texel_q        <= s0_q.texel;
      s1_bilinear_q     <= bilinear;
      s1_level_weight_q <= s0_q.level_weight;
    end
  end

  // STAGE 2: LEVEL WEIGHT, CARRY-SAVE
  logic       [Texels-1:0][WeightW-1:0] weight_sum;
  logic       [Texels-1:0][WeightW-1:0] weight_carry;
  logic                                 s2_valid_q;
  ctl_t                                 s2_ctl_q;
  logic                                 s2_srgb_q;
  car_rgba8_t [Texels-1:0]              s2_texel_q;
  logic       [Texels-1:0][WeightW-1:0] s2_sum_q;
  logic       [Texels-1:0][WeightW-1:0] s2_carry_q;

  for (genvar texel = 0; texel < Texels; texel++) begin : g_weight
    logic [CarTexLevelWtW-1:0][WeightW-1:0] rows;

    always_comb begin
      for (int bit_index = 0; bit_index < CarTexLevelWtW; bit_index++) begin
        rows[bit_index] = s1_level_weight_q[bit_index] ?
                          (WeightW'(s1_bilinear_q[texel]) << bit_index) : '0;
      end
    end

    car_setup_weight_csa #(
        .Rows (CarTexLevelWtW),
        .Width(WeightW)
    ) u_weight (
        .rows_i (rows),
        .sum_o  (weight_sum[texel]),
        .carry_o(weight_carry[texel])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (advance) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && s1_valid_q) begin
      s2_ctl_q   <= s1_ctl_q;
      s2_srgb_q  <= s1_srgb_q;
      s2_texel_q <= s1_texel_q;
      s2_sum_q   <= weight_sum;
      s2_carry_q <= weight_carry;
    end
  end

  // STAGE 3: CHANNEL EXPANSION AND TEXEL WEIGHTS
  logic [Texels-1:0][Channels-1:0][CarTexChanW-1:0] expanded;
  logic [Texels-1:0][         2:0][CarTexChanW-1:0] srgb_value;
  logic                                             s3_valid_q;
  ctl_t                                             s3_ctl_q;
  logic [Texels-1:0][Channels-1:0][CarTexChanW-1:0] s3_chan_q;
  logic [Texels-1:0][ WeightW-1:0]                  s3_weight_q;

  for (genvar texel = 0; texel < Texels; texel++) begin : g_texel
    for (genvar channel = 0; channel < 3; channel++) begin : g_color
      car_tex_srgb_table u_srgb (
          .code_i (s2_texel_q[texel][8*channel+:8]),
          .value_o(srgb_value[texel][channel])
      );
    end

    for (genvar channel = 0; channel < Channels; channel++) begin : g_channel
      logic [7:0] code;

      assign code = s2_texel_q[texel][8*channel+:8];
      if (channel < 3) begin : g_color_channel
        assign expanded[texel][channel] = s2_srgb_q ? srgb_value[texel][channel] : {code, code};
      end else begin : g_alpha
        assign expanded[texel][channel] = {code, code};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else if (advance) begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && s2_valid_q) begin
      s3_ctl_q  <= s2_ctl_q;
      s3_chan_q <= expanded;
      for (int texel = 0; texel < Texels; texel++) begin
        s3_weight_q[texel] <= s2_sum_q[texel] + s2_carry_q[texel];
      end
    end
  end

  // STAGE 4: WEIGHTED TERMS
  // Each channel's four products w_t c_t are one carry-save sum of 64 rows, kept as two
  // vectors until the pixel ends.
  logic [Channels-1:0][CarTexSumW-1:0] term_sum;
  logic [Channels-1:0][CarTexSumW-1:0] term_carry;
  logic                                s4_valid_q;
  ctl_t                                s4_ctl_q;
  logic [Channels-1:0][CarTexSumW-1:0] s4_sum_q;
  logic [Channels-1:0][CarTexSumW-1:0] s4_carry_q;

  for (genvar channel = 0; channel < Channels; channel++) begin : g_terms
    logic [TermRows-1:0][CarTexSumW-1:0] rows;

    always_comb begin
      for (int texel = 0; texel < Texels; texel++) begin
        for (int bit_index = 0; bit_index < CarTexChanW; bit_index++) begin
          rows[texel*CarTexChanW+bit_index] =
              s3_chan_q[texel][channel][bit_index] ?
              (CarTexSumW'(s3_weight_q[texel]) << bit_index) : '0;
        end
      end
    end

    car_setup_weight_csa #(
        .Rows (TermRows),
        .Width(CarTexSumW)
    ) u_terms (
        .rows_i (rows),
        .sum_o  (term_sum[channel]),
        .carry_o(term_carry[channel])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else if (advance) begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && s3_valid_q) begin
      s4_ctl_q   <= s3_ctl_q;
      s4_sum_q   <= term_sum;
      s4_carry_q <= term_carry;
    end
  end

  // STAGE 5: PIXEL SUM
  // The sum stays in carry-save form, exact modulo 2^45, which holds S. Only an item that ends
  // a pixel, or a marker, goes on past it.
  logic                                s4_sums;
  logic [Channels-1:0][CarTexSumW-1:0] acc_sum;
  logic [Channels-1:0][CarTexSumW-1:0] acc_carry;
  logic [Channels-1:0][CarTexSumW-1:0] sum_q;
  logic [Channels-1:0][CarTexSumW-1:0] carry_q;
  logic                                err_acc_q;
  logic                                s5_valid_q;
  ctl_t                                s5_ctl_q;

  assign s4_sums = s4_valid_q && !s4_ctl_q.marker;

  for (genvar channel = 0; channel < Channels; channel++) begin : g_sum
    logic [3:0][CarTexSumW-1:0] rows;

    assign rows[0] = s4_sum_q[channel];
    assign rows[1] = s4_carry_q[channel];
    assign rows[2] = s4_ctl_q.pixel_first ? '0 : sum_q[channel];
    assign rows[3] = s4_ctl_q.pixel_first ? '0 : carry_q[channel];

    car_setup_weight_csa #(
        .Rows (4),
        .Width(CarTexSumW)
    ) u_sum (
        .rows_i (rows),
        .sum_o  (acc_sum[channel]),
        .carry_o(acc_carry[channel])
    );
  end

  always_ff @(posedge clk_i) begin
    if (advance && s4_sums) begin
      sum_q     <= acc_sum;
      carry_q   <= acc_carry;
      err_acc_q <= (s4_ctl_q.pixel_first ? 1'b0 : err_acc_q) || s4_ctl_q.err_memory;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
    end else if (advance) begin
      s5_valid_q <= s4_valid_q && (s4_ctl_q.pixel_last || s4_ctl_q.marker);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && s4_valid_q) begin
      s5_ctl_q <= s4_ctl_q;
    end
  end

  // STAGE 6: CARRY INTO BIT 20
  logic [Channels-1:0]            low_carry;
  logic                           s6_valid_q;
  ctl_t                           s6_ctl_q;
  logic                           s6_err_q;
  logic [Channels-1:0][MeanW-1:0] s6_sum_q;
  logic [Channels-1:0][MeanW-1:0] s6_carry_q;
  logic [Channels-1:0]            s6_low_carry_q;
  logic [  RecipW-1:0]            s6_recip_q;

  always_comb begin
    for (int channel = 0; channel < Channels; channel++) begin
      logic [LowW:0] low;

      low = (LowW + 1)'(sum_q[channel][LowW-1:0]) + (LowW + 1)'(carry_q[channel][LowW-1:0]);
      low_carry[channel] = low[LowW];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q <= 1'b0;
    end else if (advance) begin
      s6_valid_q <= s5_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && s5_valid_q) begin
      s6_ctl_q       <= s5_ctl_q;
      s6_err_q       <= err_acc_q;
      s6_low_carry_q <= low_carry;
      s6_recip_q     <= probe_recip(s5_ctl_q.probes);
      for (int channel = 0; channel < Channels; channel++) begin
        s6_sum_q[channel]   <= sum_q[channel][CarTexSumW-1:LowW];
        s6_carry_q[channel] <= carry_q[channel][CarTexSumW-1:LowW];
      end
    end
  end

  // STAGE 7: V = S >> 20
  logic                           s7_valid_q;
  ctl_t                           s7_ctl_q;
  logic                           s7_err_q;
  logic [Channels-1:0][MeanW-1:0] s7_mean_q;
  logic [  RecipW-1:0]            s7_recip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_valid_q <= 1'b0;
    end else if (advance) begin
      s7_valid_q <= s6_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && s6_valid_q) begin
      s7_ctl_q   <= s6_ctl_q;
      s7_err_q   <= s6_err_q;
      s7_recip_q <= s6_recip_q;
      for (int channel = 0; channel < Channels; channel++) begin
        s7_mean_q[channel] <= s6_sum_q[channel] + s6_carry_q[channel] +
                              MeanW'(s6_low_carry_q[channel]);
      end
    end
  end

  // STAGE 8: TN = V RN_N, CARRY-SAVE
  logic [Channels-1:0][ScaledW-1:0] scaled_sum;
  logic [Channels-1:0][ScaledW-1:0] scaled_carry;
  logic                             s8_valid_q;
  ctl_t                             s8_ctl_q;
  logic                             s8_err_q;
  logic [Channels-1:0][ScaledW-1:0] s8_sum_q;
  logic [Channels-1:0][ScaledW-1:0] s8_carry_q;

  for (genvar channel = 0; channel < Channels; channel++) begin : g_scale
    logic [RecipW-1:0][ScaledW-1:0] rows;

    always_comb begin
      for (int bit_index = 0; bit_index < RecipW; bit_index++) begin
        rows[bit_index] = s7_recip_q[bit_index] ? (ScaledW'(s7_mean_q[channel]) << bit_index) : '0;
      end
    end

    car_setup_weight_csa #(
        .Rows (RecipW),
        .Width(ScaledW)
    ) u_scale (
        .rows_i (rows),
        .sum_o  (scaled_sum[channel]),
        .carry_o(scaled_carry[channel])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s8_valid_q <= 1'b0;
    end else if (advance) begin
      s8_valid_q <= s7_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && s7_valid_q) begin
      s8_ctl_q   <= s7_ctl_q;
      s8_err_q   <= s7_err_q;
      s8_sum_q   <= scaled_sum;
      s8_carry_q <= scaled_carry;
    end
  end

  // STAGE 9: TN
  logic                             s9_valid_q;
  ctl_t                             s9_ctl_q;
  logic                             s9_err_q;
  logic [Channels-1:0][ScaledW-1:0] s9_scaled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s9_valid_q <= 1'b0;
    end else if (advance) begin
      s9_valid_q <= s8_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && s8_valid_q) begin
      s9_ctl_q <= s8_ctl_q;
      s9_err_q <= s8_err_q;
      for (int channel = 0; channel < Channels; channel++) begin
        s9_scaled_q[channel] <= s8_sum_q[channel] + s8_carry_q[channel];
      end
    end
  end

  // STAGE 10: NORMALIZE
  // The shift keeps eleven bits from the leading one down, and never fewer than the subnormal
  // quantum 2^-24 (2^12 units of Tn), so subnormals and normals share one rounding step.
  logic [Channels-1:0][ MantW-1:0] mant;
  logic [Channels-1:0][ShiftW-1:0] shift;
  logic [Channels-1:0]             guard;
  logic [Channels-1:0]             sticky;
  logic                            s10_valid_q;
  ctl_t                            s10_ctl_q;
  logic                            s10_err_q;
  logic [Channels-1:0][ MantW-1:0] s10_mant_q;
  logic [Channels-1:0][ShiftW-1:0] s10_shift_q;
  logic [Channels-1:0]             s10_guard_q;
  logic [Channels-1:0]             s10_sticky_q;

  always_comb begin
    for (int channel = 0; channel < Channels; channel++) begin
      logic        [ScaledW-1:0] value;
      logic        [ScaledW-1:0] below;
      int unsigned               lead;
      int unsigned               amount;

      value = s9_scaled_q[channel];
      lead  = 0;
      for (int bit_index = 0; bit_index < ScaledW; bit_index++) begin
        if (value[bit_index]) begin
          lead = bit_index;
        end
      end
      amount          = (lead > ShiftMin + MantW - 1) ? lead - (MantW - 1) : ShiftMin;
      shift[channel]  = ShiftW'(amount);
      mant[channel]   = MantW'(value >> amount);
      guard[channel]  = |(value & (ScaledW'(1) << (amount - 1)));
      below           = value & ((ScaledW'(1) << (amount - 1)) - 1'b1);
      sticky[channel] = |below;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s10_valid_q <= 1'b0;
    end else if (advance) begin
      s10_valid_q <= s9_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && s9_valid_q) begin
      s10_ctl_q    <= s9_ctl_q;
      s10_err_q    <= s9_err_q;
      s10_mant_q   <= mant;
      s10_shift_q  <= shift;
      s10_guard_q  <= guard;
      s10_sticky_q <= sticky;
    end
  end

  // STAGE 11: ROUND AND PACK
  // A mantissa carry moves into the exponent field, which also turns the largest subnormal
  // into the smallest normal. A pixel that read a failed line is zero.
  logic           [Channels-1:0][CarTexFp16W-1:0] half;
  logic                                           s11_valid_q;
  ctl_t                                           s11_ctl_q;
  logic                                           s11_err_q;
  car_tex_color_t                                 s11_color_q;

  always_comb begin
    for (int channel = 0; channel < Channels; channel++) begin
      logic round_up;

      round_up = s10_guard_q[channel] && (s10_sticky_q[channel] || s10_mant_q[channel][0]);
      half[channel] = (CarTexFp16W'(s10_shift_q[channel] - ShiftW'(ShiftMin)) << 10) +
                      CarTexFp16W'(s10_mant_q[channel]) + CarTexFp16W'(round_up);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s11_valid_q <= 1'b0;
    end else if (advance) begin
      s11_valid_q <= s10_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && s10_valid_q) begin
      s11_ctl_q   <= s10_ctl_q;
      s11_err_q   <= s10_err_q;
      s11_color_q <= s10_err_q ? '0 : car_tex_color_t'(half);
    end
  end

  // RESPONSE ASSEMBLY
  logic                                 s11_pixel;
  logic                                 s11_rsp;
  car_tex_color_t    [CarTexPixels-1:0] color_q;
  logic              [CarTexPixels-1:0] got_q;
  logic              [CarTexPixels-1:0] err_q;
  car_tex_color_t    [CarTexPixels-1:0] rsp_color;
  car_tex_rsp_user_t                    rsp_user;
  rsp_t                                 rsp;
  rsp_t                                 out_q;

  assign s11_pixel = s11_valid_q && !s11_ctl_q.marker;
  assign s11_rsp   = s11_valid_q && s11_ctl_q.req_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      got_q <= '0;
    end else if (advance) begin
      if (s11_rsp) begin
        got_q <= '0;
      end else if (s11_pixel) begin
        got_q[s11_ctl_q.pixel] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && s11_pixel) begin
      color_q[s11_ctl_q.pixel] <= s11_color_q;
      err_q[s11_ctl_q.pixel]   <= s11_err_q;
    end
  end

  always_comb begin
    rsp_user = '{
        err_invalid: s11_ctl_q.req.err_invalid,
        err_malformed: s11_ctl_q.req.err_malformed,
        err_memory: '0,
        mask: s11_ctl_q.req.mask,
        tag: s11_ctl_q.req.tag
    };
    for (int pixel = 0; pixel < CarTexPixels; pixel++) begin
      if (s11_pixel && (32'(s11_ctl_q.pixel) == pixel)) begin
        rsp_color[pixel]           = s11_color_q;
        rsp_user.err_memory[pixel] = s11_err_q;
      end else if (got_q[pixel]) begin
        rsp_color[pixel]           = color_q[pixel];
        rsp_user.err_memory[pixel] = err_q[pixel];
      end else begin
        rsp_color[pixel] = '0;
      end
    end
    rsp.data = rsp_color;
    rsp.user = rsp_user;
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (advance) begin
      out_valid_q <= s11_rsp;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && s11_rsp) begin
      out_q <= rsp;
    end
  end

  assign m_axis_tvalid_o = out_valid_q;
  assign m_axis_tdata_o = out_q.data;
  assign m_axis_tuser_o = out_q.user;
  assign m_axis_tlast_o = 1'b1;
  assign sent_o = out_valid_q && m_axis_tready_i;
  assign busy_o          = open_q || skid_valid_q || s0_valid_q || s1_valid_q || s2_valid_q || s3_valid_q ||
                           s4_valid_q || s5_valid_q || s6_valid_q || s7_valid_q || s8_valid_q ||
                           s9_valid_q || s10_valid_q || s11_valid_q || out_valid_q;

  // CHECKS
  `CAR_ASSERT(in_hold_a, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_i))
  `CAR_ASSERT_KNOWN(in_valid_known_a, in_valid_i)
  `CAR_ASSERT(in_known_a, in_valid_i |-> !$isunknown(in_i))
  `CAR_ASSERT(out_hold_a, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable
                          (m_axis_tdata_o) && $stable(m_axis_tuser_o))
  `CAR_ASSERT_KNOWN(out_valid_known_a, m_axis_tvalid_o)
  `CAR_ASSERT(out_known_a, m_axis_tvalid_o |-> !$isunknown({m_axis_tdata_o, m_axis_tuser_o}))
  `CAR_ASSERT(skid_only_when_stalled_a, skid_valid_q |-> $past(!advance))
  `CAR_ASSERT(marker_ends_request_a, in_valid_i && in_i.marker |-> in_i.req_last)
  `CAR_ASSERT(marker_alone_a, take && in_i.marker |-> !open_q)
  `CAR_ASSERT(marker_no_texels_a, in_valid_i && in_i.marker |-> in_i.texel == '0)
  `CAR_ASSERT(
      pixel_in_mask_a,
      in_valid_i && !in_i.marker |-> in_i.req.mask[in_i.pixel] && !in_i.req.err_malformed && !in_i.req.err_invalid)
  `CAR_ASSERT(
      weights_range_a,
      in_valid_i && !in_i.marker |-> 32'(in_i.level_weight) <= 256 && in_i.probes != '0 && 32'(in_i.probes) <= CarTexAnisoMax)
  `CAR_ASSERT(pixel_once_a, s11_pixel |-> !got_q[s11_ctl_q.pixel])
  `CAR_ASSERT(
      mean_range_a,
      s7_valid_q && !s7_ctl_q.marker |-> s7_mean_q[0][MeanW-1] == 1'b0 && s7_mean_q[1][MeanW-1] == 1'b0 && s7_mean_q[2][MeanW-1] == 1'b0 && s7_mean_q[3][MeanW-1] == 1'b0)
  `CAR_ASSERT(
      at_most_one_a,
      s11_valid_q && !s11_ctl_q.marker |-> s11_color_q.r <= Fp16One && s11_color_q.g <= Fp16One && s11_color_q.b <= Fp16One && s11_color_q.a <= Fp16One)
  `CAR_COVER(response_held_c, m_axis_tvalid_o && !m_axis_tready_i)
  `CAR_COVER(skid_used_c, skid_valid_q)
  `CAR_COVER(srgb_item_c, take && in_i.srgb)
  `CAR_COVER(marker_item_c, take && in_i.marker)
  `CAR_COVER(memory_error_c, s11_pixel && s11_err_q)
  `CAR_COVER(subnormal_c, s11_pixel && s11_color_q.r != '0 && s11_color_q.r[14:10] == '0)

endmodule
