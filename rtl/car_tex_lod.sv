// Footprint of one pixel a cycle: axis lengths, probe count, LOD, levels and filter.
module car_tex_lod
  import car_pkg::*;
  import car_tex_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             in_valid_i,
    output logic                             in_ready_o,
    input  car_tex_pixel_t                   in_i,
    input  car_tex_desc_t  [CarTexSlots-1:0] desc_i,
    output logic                             out_valid_o,
    input  logic                             out_ready_i,
    output car_tex_foot_t                    out_o,
    output logic                             busy_o
);

  `include "car_assert.svh"

  localparam int unsigned Grads = 4;  // dudx, dvdx, dudy, dvdy
  localparam int unsigned Thresholds = CarTexAnisoMax - 1;
  localparam int unsigned DiffW = CarTexLog2W;  // Qmax - Qmin, unsigned
  localparam int unsigned SpanW = CarTexLog2W + 1;  // Qx - Qy, signed
  localparam int unsigned SumW = CarTexLog2W + 2;  // LOD before the clamps
  localparam int unsigned ExpW = 8;
  localparam int unsigned FracW = 23;
  localparam int unsigned FpLat = 2 * CarFmulLat + CarFaddLat;
  // An item holds its credit through the operand register, the FP chain, five integer stages
  // and the FIFO head, and for two cycles more once a held output has filled the FIFO's output
  // register, so that pushes go through its RAM. This is the least depth that accepts one item a
  // cycle on that way, so a cycle in which car_tex_probe holds its ready costs no more than itself.
  localparam int unsigned OutDepth = FpLat + 10;
  localparam int unsigned CreditW = $clog2(OutDepth + 1);
  // The FIFOs' RAMs take the next power of two of entries, of which the credits use OutDepth, so
  // that no read address passes their end. Past the end the reference of the layout's equivalence
  // check reads x, and the check then has to prove the pointers in range, which took it up to
  // its whole budget.
  localparam int unsigned RamDepth = 1 << $clog2(OutDepth);

  localparam logic [ExpW-1:0] ExpBias = 8'd127;

  // floor(512 log2 n) for n = 1 to 15
  localparam logic [DiffW-1:0] AnisoThreshold[Thresholds] = '{
      16'd0,
      16'd512,
      16'd811,
      16'd1024,
      16'd1188,
      16'd1323,
      16'd1437,
      16'd1536,
      16'd1623,
      16'd1700,
      16'd1771,
      16'd1835,
      16'd1894,
      16'd1949,
      16'd2000
  };

  // round(256 log2 N) for N = 1 to 16
  localparam logic [CarLodW-1:0] ProbeLog[CarTexAnisoMax] = '{
      16'd0,
      16'd256,
      16'd406,
      16'd512,
      16'd594,
      16'd662,
      16'd719,
      16'd768,
      16'd812,
      16'd850,
      16'd886,
      16'd918,
      16'd947,
      16'd975,
      16'd1000,
      16'd1024
  };

  // Level sizes are at most 2^14, so the conversion is exact.
  function automatic car_fp_t size_to_fp(logic [CarTexDimW-1:0] size_m1);
    logic [CarTexSizeW-1:0] size;
    logic [3:0] top;
    size = CarTexSizeW'(size_m1) + 1'b1;
    top  = '0;
    for (int unsigned b = 0; b < CarTexSizeW; b++) begin
      if (size[b]) begin
        top = 4'(b);
      end
    end
    return {1'b0, ExpBias + ExpW'(top), FracW'(size << (FracW - 32'(top)))};
  endfunction

  // Item fields that ride beside the FP chain
  typedef struct packed {
    car_tex_req_info_t      req;
    logic                   marker;
    logic                   req_last;
    logic [1:0]             pixel;
    car_tex_slot_t          slot;
    logic                   lod_mode;
    logic signed [SumW-1:0] bias;      // descriptor plus request bias
    car_lod_t               lod_in;
    car_fp_t                u;
    car_fp_t                v;
    car_fp_t [Grads-1:0]    grad;
  } side_t;

  // Fields that go out unchanged once the major axis is known
  typedef struct packed {
    car_tex_req_info_t req;
    logic              marker;
    logic              req_last;
    logic [1:0]        pixel;
    car_tex_slot_t     slot;
    car_fp_t           u;
    car_fp_t           v;
    car_fp_t           du;
    car_fp_t           dv;
  } pass_t;

  typedef struct packed {
    pass_t                  pass;
    logic                   lod_mode;
    logic signed [SumW-1:0] bias;
    car_lod_t               lod_in;
  } major_t;

  // Descriptor fields of the last stages
  typedef struct packed {
    car_tex_filter_e mag_filter;
    car_tex_filter_e min_filter;
    car_tex_mip_e    mip;
    car_tex_level_t  levels_m1;
  } choice_t;

  typedef struct packed {
    car_lod_t min_lod;
    car_lod_t max_lod;
    choice_t  choice;
  } limits_t;

  // ACCEPT AND OPERAND REGISTER
  logic                      accept;
  logic     [   CreditW-1:0] credit_q;
  car_lod_t                  in_desc_bias;
  logic     [CarTexDimW-1:0] in_width_m1;
  logic     [CarTexDimW-1:0] in_height_m1;
  side_t                     in_side;
  logic                      op_valid_q;
  side_t                     op_side_q;
  car_fp_t  [     Grads-1:0] op_scale_q;

  assign in_ready_o   = credit_q < CreditW'(OutDepth);
  assign accept       = in_valid_i && in_ready_o;
  assign in_desc_bias = desc_i[in_i.slot].lod_bias;
  assign in_width_m1  = desc_i[in_i.slot].width_m1;
  assign in_height_m1 = desc_i[in_i.slot].height_m1;

  always_comb begin
    in_side.req      = in_i.req;
    in_side.marker   = in_i.marker;
    in_side.req_last = in_i.req_last;
    in_side.pixel    = in_i.pixel;
    in_side.slot     = in_i.slot;
    in_side.lod_mode = in_i.grad == CarTexGradLod;
    in_side.bias     = SumW'(in_i.req_bias) + SumW'(in_desc_bias);
    in_side.lod_in   = in_i.lod_in;
    in_side.u        = in_i.u;
    in_side.v        = in_i.v;
    in_side.grad     = {in_i.dvdy, in_i.dudy, in_i.dvdx, in_i.dudx};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
    end else begin
      op_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      op_side_q <= in_side;
      op_scale_q <= {
        size_to_fp(in_height_m1),
        size_to_fp(in_width_m1),
        size_to_fp(in_height_m1),
        size_to_fp(in_width_m1)
      };
    end
  end

  // SCALED GRADIENTS AND THEIR SQUARES
  logic    [Grads-1:0] scaled_valid;
  car_fp_t [Grads-1:0] scaled;
  logic    [Grads-1:0] square_valid;
  car_fp_t [Grads-1:0] square;
  logic    [      1:0] length_valid;
  car_fp_t [      1:0] length;  // Lx, Ly

  for (genvar g = 0; g < Grads; g++) begin : gen_grad
    car_fp_mul u_scale (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(op_valid_q),
        .a_i    (op_side_q.grad[g]),
        .b_i    (op_scale_q[g]),
        .valid_o(scaled_valid[g]),
        .p_o    (scaled[g])
    );

    car_fp_mul u_square (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(scaled_valid[g]),
        .a_i    (scaled[g]),
        .b_i    (scaled[g]),
        .valid_o(square_valid[g]),
        .p_o    (square[g])
    );
  end

  for (genvar a = 0; a < 2; a++) begin : gen_axis
    car_fp_add u_length (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(square_valid[2*a]),
        .a_i    (square[2*a]),
        .b_i    (square[2*a+1]),
        .valid_o(length_valid[a]),
        .s_o    (length[a])
    );
  end

  logic  side_valid;
  side_t side_late;

  car_delay #(
      .Width ($bits(side_t)),
      .Cycles(FpLat)
  ) u_side_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(op_valid_q),
      .d_i    (op_side_q),
      .valid_o(side_valid),
      .q_o    (side_late)
  );

  // AXIS LOGS
  // The stage registers the log2 table reads, and the compares that finish the logs run at the
  // head of the major stage. Table read and compare together did not fit one cycle after the
  // adder's output register.
  car_tex_log2_split_t split_x;
  car_tex_log2_split_t split_y;
  car_tex_log2_t       log_x;
  car_tex_log2_t       log_y;
  logic                log_valid_q;
  side_t               log_side_q;
  car_tex_log2_split_t split_x_q;
  car_tex_log2_split_t split_y_q;

  car_tex_lod_log2 u_log_x (
      .value_i(length[0]),
      .split_o(split_x),
      .split_i(split_x_q),
      .log2_o (log_x)
  );

  car_tex_lod_log2 u_log_y (
      .value_i(length[1]),
      .split_o(split_y),
      .split_i(split_y_q),
      .log2_o (log_y)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q <= 1'b0;
    end else begin
      log_valid_q <= side_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (side_valid) begin
      log_side_q <= side_late;
      split_x_q  <= split_x;
      split_y_q  <= split_y;
    end
  end

  // MAJOR AXIS
  logic                        x_major;
  car_tex_filter_e             log_min_filter;
  car_tex_aniso_t              log_max_aniso;
  major_t                      major;
  logic                        major_valid_q;
  major_t                      major_q;
  logic signed     [SpanW-1:0] span_q;
  car_tex_log2_t               half_q;
  logic                        aniso_q;

  assign x_major = log_x >= log_y;
  assign log_min_filter = desc_i[log_side_q.slot].min_filter;
  assign log_max_aniso = desc_i[log_side_q.slot].max_aniso;

  always_comb begin
    major.pass.req      = log_side_q.req;
    major.pass.marker   = log_side_q.marker;
    major.pass.req_last = log_side_q.req_last;
    major.pass.pixel    = log_side_q.pixel;
    major.pass.slot     = log_side_q.slot;
    major.pass.u        = log_side_q.u;
    major.pass.v        = log_side_q.v;
    major.pass.du       = x_major ? log_side_q.grad[0] : log_side_q.grad[2];
    major.pass.dv       = x_major ? log_side_q.grad[1] : log_side_q.grad[3];
    major.lod_mode      = log_side_q.lod_mode;
    major.bias          = log_side_q.bias;
    major.lod_in        = log_side_q.lod_in;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      major_valid_q <= 1'b0;
    end else begin
      major_valid_q <= log_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (log_valid_q) begin
      major_q <= major;
      span_q <= SpanW'(log_x) - SpanW'(log_y);
      half_q <= (x_major ? log_x : log_y) >>> 1;
      aniso_q <= !log_side_q.lod_mode && log_min_filter == CarTexFilterLinear &&
                 log_max_aniso > CarTexAnisoW'(1);
    end
  end

  // PROBE COUNT
  car_tex_aniso_t                  major_max_aniso;
  logic           [Thresholds-1:0] above;
  car_tex_aniso_t                  probes_table;
  logic                            count_valid_q;
  major_t                          count_q;
  car_tex_log2_t                   count_half_q;
  car_tex_aniso_t                  probes_q;

  assign major_max_aniso = desc_i[major_q.pass.slot].max_aniso;

  // The thresholds rise, so the compares form a thermometer code. The major stage keeps the
  // signed Qx - Qy, so that no choice of operands by the major axis stands in front of its
  // subtract, and the compares here take both signs.
  always_comb begin
    for (int unsigned n = 0; n < Thresholds; n++) begin
      logic signed [SpanW-1:0] bound;
      bound    = signed'(SpanW'(AnisoThreshold[n]));
      above[n] = span_q > bound || span_q < -bound;
    end
    probes_table = CarTexAnisoW'(1);
    for (int unsigned n = 0; n < Thresholds; n++) begin
      if (above[n]) begin
        probes_table = CarTexAnisoW'(n + 2);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q <= 1'b0;
    end else begin
      count_valid_q <= major_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (major_valid_q) begin
      count_q      <= major_q;
      count_half_q <= half_q;
      if (!aniso_q) begin
        probes_q <= CarTexAnisoW'(1);
      end else if (probes_table > major_max_aniso) begin
        probes_q <= major_max_aniso;
      end else begin
        probes_q <= probes_table;
      end
    end
  end

  // BIASED LOD
  logic signed    [SumW-1:0] raw;
  logic signed    [SumW-1:0] biased;
  logic                      bias_valid_q;
  pass_t                     bias_q;
  car_tex_aniso_t            bias_probes_q;
  logic signed    [SumW-1:0] biased_q;
  limits_t                   bias_desc_q;

  assign raw    = count_q.lod_mode ? SumW'(count_q.lod_in) : SumW'(count_half_q);
  assign biased = raw + count_q.bias - SumW'(ProbeLog[4'(probes_q-1'b1)]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bias_valid_q <= 1'b0;
    end else begin
      bias_valid_q <= count_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (count_valid_q) begin
      bias_q <= count_q.pass;
      bias_probes_q <= probes_q;
      biased_q <= biased;
      bias_desc_q <= '{
          min_lod: desc_i[count_q.pass.slot].min_lod,
          max_lod: desc_i[count_q.pass.slot].max_lod,
          choice: '{
              mag_filter: desc_i[count_q.pass.slot].mag_filter,
              min_filter: desc_i[count_q.pass.slot].min_filter,
              mip: desc_i[count_q.pass.slot].mip,
              levels_m1: desc_i[count_q.pass.slot].levels_m1
          }
      };
    end
  end

  // CLAMPS
  // The maximum is applied last, so it wins over a larger minimum.
  logic signed    [SumW-1:0] raised;
  logic                      clamp_valid_q;
  pass_t                     clamp_q;
  car_tex_aniso_t            clamp_probes_q;
  car_lod_t                  clamp_lod_q;
  choice_t                   clamp_desc_q;

  assign raised = (biased_q < SumW'(bias_desc_q.min_lod)) ? SumW'(bias_desc_q.min_lod) : biased_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clamp_valid_q <= 1'b0;
    end else begin
      clamp_valid_q <= bias_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bias_valid_q) begin
      clamp_q <= bias_q;
      clamp_probes_q <= bias_probes_q;
      clamp_lod_q <= (raised > SumW'(bias_desc_q.max_lod)) ? bias_desc_q.max_lod : CarLodW'(raised);
      clamp_desc_q <= bias_desc_q.choice;
    end
  end

  // LEVELS AND FILTER
  car_tex_filter_e            mag_filter;
  car_tex_filter_e            min_filter;
  car_tex_mip_e               mip;
  car_tex_level_t             levels_m1;
  car_lod_t                   lod;
  logic                       magnify;
  logic            [SumW-1:0] nearest_level;
  car_lod_t                   lod_top;
  car_lod_t                   lod_capped;
  car_tex_foot_t              foot;

  assign mag_filter    = clamp_desc_q.mag_filter;
  assign min_filter    = clamp_desc_q.min_filter;
  assign mip           = clamp_desc_q.mip;
  assign levels_m1     = clamp_desc_q.levels_m1;
  assign lod           = clamp_lod_q;
  assign magnify       = lod <= 0;

  assign nearest_level = (SumW'(lod) + SumW'(128)) >>> 8;
  assign lod_top       = CarLodW'({levels_m1, 8'd0});
  assign lod_capped    = (lod > lod_top) ? lod_top : lod;

  always_comb begin
    foot.req        = clamp_q.req;
    foot.marker     = clamp_q.marker;
    foot.req_last   = clamp_q.req_last;
    foot.pixel      = clamp_q.pixel;
    foot.slot       = clamp_q.slot;
    foot.u          = clamp_q.u;
    foot.v          = clamp_q.v;
    foot.du         = clamp_q.du;
    foot.dv         = clamp_q.dv;
    foot.probes     = clamp_probes_q;
    foot.filter     = min_filter;
    foot.level      = '0;
    foot.two_levels = 1'b0;
    foot.level_frac = '0;
    if (magnify) begin
      foot.probes = CarTexAnisoW'(1);
      foot.filter = mag_filter;
    end else begin
      unique case (mip)
        CarTexMipNearest: begin
          foot.level = (nearest_level > SumW'(levels_m1)) ? levels_m1 :
                       CarTexLevelW'(nearest_level);
        end
        CarTexMipLinear: begin
          foot.level      = CarTexLevelW'(lod_capped >>> 8);
          foot.level_frac = lod_capped[CarTexFracW-1:0];
          foot.two_levels = lod_capped[CarTexFracW-1:0] != '0;
        end
        default: begin
          foot.level = '0;
        end
      endcase
    end
    if (clamp_q.marker) begin
      foot.probes = CarTexAnisoW'(1);
      foot.filter = CarTexFilterNearest;
      foot.level = '0;
      foot.two_levels = 1'b0;
      foot.level_frac = '0;
    end
  end

  // OUTPUT FIFO
  // The item is split between two FIFOs that push and pop together, so that each stays in flops
  // (at most 4,096 bits) at this depth.
  localparam int unsigned FootW = $bits(car_tex_foot_t);
  localparam int unsigned LowW = FootW / 2;

  logic [1:0] fifo_full;
  logic [1:0] fifo_empty;
  logic       pop;

  car_fifo #(
      .Width(LowW),
      .Depth(RamDepth)
  ) u_out_fifo_low (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (clamp_valid_q),
      .data_i (foot[LowW-1:0]),
      .full_o (fifo_full[0]),
      .pop_i  (pop),
      .head_o (out_o[LowW-1:0]),
      .empty_o(fifo_empty[0])
  );

  car_fifo #(
      .Width(FootW - LowW),
      .Depth(RamDepth)
  ) u_out_fifo_high (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (clamp_valid_q),
      .data_i (foot[FootW-1:LowW]),
      .full_o (fifo_full[1]),
      .pop_i  (pop),
      .head_o (out_o[FootW-1:LowW]),
      .empty_o(fifo_empty[1])
  );

  assign out_valid_o = !fifo_empty[0];
  assign pop         = out_valid_o && out_ready_i;

  // CREDITS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q + CreditW'(accept) - CreditW'(pop);
    end
  end

  assign busy_o = credit_q != '0;

  // CHECKS
  `CAR_ASSERT(lod_credit_bound_a, credit_q <= CreditW'(OutDepth))
  `CAR_ASSERT_INIT(lod_fifo_flops_a, LowW * OutDepth <= 4096 && (FootW - LowW) * OutDepth <= 4096)
  `CAR_ASSERT(lod_fifo_room_a, clamp_valid_q |-> fifo_full == '0)
  `CAR_ASSERT(lod_fifo_together_a, fifo_empty[1] == fifo_empty[0])
  `CAR_ASSERT(
      lod_fp_valid_a,
      (scaled_valid == {Grads{scaled_valid[0]}}) && (square_valid == {Grads{square_valid[0]}}) && (length_valid == {2{side_valid}}))
  `CAR_ASSERT(
      lod_probes_range_a,
      count_valid_q |-> (probes_q >= CarTexAnisoW'(1) && probes_q <= CarTexAnisoW'(CarTexAnisoMax)))
  `CAR_ASSERT(lod_in_stable_a, (in_valid_i && !in_ready_o) |=> in_valid_i)
  `CAR_ASSERT(lod_out_stable_a, (out_valid_o && !out_ready_i) |=> (out_valid_o && $stable(out_o)))
  `CAR_ASSERT_KNOWN(lod_in_ready_known_a, in_ready_o)
  `CAR_ASSERT_KNOWN(lod_out_valid_known_a, out_valid_o)
  `CAR_ASSERT(lod_out_known_a, out_valid_o |-> !$isunknown(out_o))
  `CAR_COVER(lod_aniso_max_c, count_valid_q && probes_q == CarTexAnisoW'(CarTexAnisoMax))
  `CAR_COVER(lod_two_levels_c, clamp_valid_q && foot.two_levels)
  `CAR_COVER(lod_magnify_c, clamp_valid_q && !clamp_q.marker && magnify)

endmodule
