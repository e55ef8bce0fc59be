// Perspective-correct barycentrics and depth of one pixel.
module car_bary_pixel
  import car_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  valid_i,
    input  car_ahat_t [      2:0] ahat_i,       // at the quad origin
    input  car_edge_t [      2:0] e_i,
    input  car_wab_t  [      2:0] walpha_i,
    input  car_wab_t  [      2:0] wbeta_i,
    input  car_ab_t   [      2:0] alpha_i,
    input  car_ab_t   [      2:0] beta_i,
    input  logic      [CarOffW:0] x_i,          // position from the quad origin, in subpixels
    input  logic      [CarOffW:0] y_i,
    input  car_fp_t               inv_area2_i,
    input  car_fp_t   [      2:0] z_i,
    output logic                  valid_o,
    output car_fp_t   [      2:0] b_o,
    output car_fp_t               inv_s_o,
    output car_fp_t               depth_o
);

  `include "car_assert.svh"

  localparam int unsigned PosW = CarOffW + 1;
  localparam int unsigned EvalLat = 4;
  localparam int unsigned SumLat = 2;
  // Cycles from the inputs to each result
  localparam int unsigned AhatAt = EvalLat;
  localparam int unsigned AhatFpAt = AhatAt + CarI2fLat;
  localparam int unsigned SumAt = AhatAt + SumLat;
  localparam int unsigned RecipAt = SumAt + CarI2fLat + CarRecipLat;
  localparam int unsigned PerspAt = RecipAt + CarFmulLat;
  localparam int unsigned EdgeFpAt = AhatAt + CarI2fLat;
  localparam int unsigned ScreenAt = EdgeFpAt + CarFmulLat;
  localparam int unsigned DepthAt = ScreenAt + CarFmulLat + 2 * CarFaddLat;
  localparam int unsigned SelectAt = (DepthAt > PerspAt) ? DepthAt : PerspAt;
  localparam int unsigned Latency = SelectAt + 1;
  localparam int unsigned FpExpMsb = CarFpW - 2;
  localparam int unsigned FpExpLsb = 23;
  localparam car_fp_t FpMaxFinite = 32'h7f7f_ffff;

  // EXACT WEIGHTED AND EDGE TERMS
  logic      [2:0] ahat_valid;
  logic      [2:0] edge_valid;
  car_ahat_t [2:0] ahat;
  car_edge_t [2:0] edge_value;

  for (genvar i = 0; i < 3; i++) begin : gen_vertex
    car_bary_eval #(
        .ConstW(CarAhatW),
        .SlopeW(CarWabW),
        .PosW  (PosW),
        .OutW  (CarAhatW)
    ) u_ahat (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_i),
        .c_i    (ahat_i[i]),
        .a_i    (walpha_i[i]),
        .b_i    (wbeta_i[i]),
        .x_i    (x_i),
        .y_i    (y_i),
        .valid_o(ahat_valid[i]),
        .v_o    (ahat[i])
    );

    car_bary_eval #(
        .ConstW(CarEdgeW),
        .SlopeW(CarAbW),
        .PosW  (PosW),
        .OutW  (CarEdgeW)
    ) u_edge (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_i),
        .c_i    (e_i[i]),
        .a_i    (alpha_i[i]),
        .b_i    (beta_i[i]),
        .x_i    (x_i),
        .y_i    (y_i),
        .valid_o(edge_valid[i]),
        .v_o    (edge_value[i])
    );
  end

  // WEIGHT SUM
  logic      sum_valid;
  car_asum_t weight_sum;
  logic      sum_positive;

  car_bary_add3 #(
      .Width(CarAsumW)
  ) u_sum (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(ahat_valid[0]),
      .a_i    (CarAsumW'(ahat[0])),
      .b_i    (CarAsumW'(ahat[1])),
      .c_i    (CarAsumW'(ahat[2])),
      .valid_o(sum_valid),
      .s_o    (weight_sum)
  );

  assign sum_positive = !weight_sum[CarAsumW-1] && (weight_sum != '0);

  // CONVERSIONS
  logic    [2:0] ahat_fp_valid;
  logic    [2:0] edge_fp_valid;
  logic          sum_fp_valid;
  car_fp_t [2:0] ahat_fp;
  car_fp_t [2:0] edge_fp;
  car_fp_t       sum_fp;

  for (genvar i = 0; i < 3; i++) begin : gen_convert
    car_int2fp #(
        .InW(CarAhatW)
    ) u_ahat_fp (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(ahat_valid[i]),
        .a_i    (ahat[i]),
        .valid_o(ahat_fp_valid[i]),
        .f_o    (ahat_fp[i])
    );

    car_int2fp #(
        .InW(CarEdgeW)
    ) u_edge_fp (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(edge_valid[i]),
        .a_i    (edge_value[i]),
        .valid_o(edge_fp_valid[i]),
        .f_o    (edge_fp[i])
    );
  end

  car_int2fp #(
      .InW(CarAsumW)
  ) u_sum_fp (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(sum_valid),
      .a_i    (weight_sum),
      .valid_o(sum_fp_valid),
      .f_o    (sum_fp)
  );

  // RECIPROCAL OF THE SUM
  logic    inv_sum_valid;
  car_fp_t inv_sum;

  car_recip u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(sum_fp_valid),
      .x_i    (sum_fp),
      .valid_o(inv_sum_valid),
      .r_o    (inv_sum)
  );

  // PERSPECTIVE-CORRECT BARYCENTRICS
  logic          ahat_late_valid;
  logic    [2:0] persp_valid;
  car_fp_t [2:0] ahat_fp_late;
  car_fp_t [2:0] persp;

  car_delay #(
      .Width ($bits(ahat_fp)),
      .Cycles(RecipAt - AhatFpAt)
  ) u_ahat_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(ahat_fp_valid[0]),
      .d_i    (ahat_fp),
      .valid_o(ahat_late_valid),
      .q_o    (ahat_fp_late)
  );

  for (genvar i = 0; i < 3; i++) begin : gen_persp
    car_fp_mul u_mul (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(inv_sum_valid),
        .a_i    (ahat_fp_late[i]),
        .b_i    (inv_sum),
        .valid_o(persp_valid[i]),
        .p_o    (persp[i])
    );
  end

  // SCREEN-SPACE BARYCENTRICS
  logic          area_late_valid;
  logic    [2:0] screen_valid;
  car_fp_t       inv_area2_late;
  car_fp_t [2:0] screen;

  car_delay #(
      .Width ($bits(car_fp_t)),
      .Cycles(EdgeFpAt)
  ) u_area_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .d_i    (inv_area2_i),
      .valid_o(area_late_valid),
      .q_o    (inv_area2_late)
  );

  for (genvar i = 0; i < 3; i++) begin : gen_screen
    car_fp_mul u_mul (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(edge_fp_valid[i]),
        .a_i    (edge_fp[i]),
        .b_i    (inv_area2_late),
        .valid_o(screen_valid[i]),
        .p_o    (screen[i])
    );
  end

  // DEPTH
  // Each vertex's share e_i z_i is formed on its own, because the differences z_i - z_0 can leave
  // the FP32 range. At a covered position every e_i lies in [0, 1], so no share or partial sum
  // leaves the range of the z values.
  logic          z_late_valid;
  logic    [2:0] share_valid;
  logic          pair_valid;
  logic          last_late_valid;
  logic          depth_valid;
  car_fp_t [2:0] z_late;
  car_fp_t [2:0] share;
  car_fp_t       share_last;
  car_fp_t       pair;
  car_fp_t       depth;

  car_delay #(
      .Width ($bits(z_i)),
      .Cycles(ScreenAt)
  ) u_z_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .d_i    (z_i),
      .valid_o(z_late_valid),
      .q_o    (z_late)
  );

  for (genvar i = 0; i < 3; i++) begin : gen_share
    car_fp_mul u_mul (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(screen_valid[i]),
        .a_i    (screen[i]),
        .b_i    (z_late[i]),
        .valid_o(share_valid[i]),
        .p_o    (share[i])
    );
  end

  car_fp_add u_pair_add (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(share_valid[0]),
      .a_i    (share[0]),
      .b_i    (share[1]),
      .valid_o(pair_valid),
      .s_o    (pair)
  );

  car_delay #(
      .Width ($bits(car_fp_t)),
      .Cycles(CarFaddLat)
  ) u_share_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(share_valid[2]),
      .d_i    (share[2]),
      .valid_o(last_late_valid),
      .q_o    (share_last)
  );

  car_fp_add u_depth_add (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(pair_valid),
      .a_i    (pair),
      .b_i    (share_last),
      .valid_o(depth_valid),
      .s_o    (depth)
  );

  // ALIGN AND SELECT
  logic          persp_late_valid;
  logic          screen_late_valid;
  logic          recip_late_valid;
  logic          depth_late_valid;
  logic          positive_late_valid;
  car_fp_t [2:0] persp_late;
  car_fp_t [2:0] screen_late;
  car_fp_t       inv_sum_late;
  car_fp_t       depth_late;
  logic          positive_late;

  car_delay #(
      .Width ($bits(persp)),
      .Cycles(SelectAt - PerspAt)
  ) u_persp_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(persp_valid[0]),
      .d_i    (persp),
      .valid_o(persp_late_valid),
      .q_o    (persp_late)
  );

  car_delay #(
      .Width ($bits(screen)),
      .Cycles(SelectAt - ScreenAt)
  ) u_screen_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(screen_valid[0]),
      .d_i    (screen),
      .valid_o(screen_late_valid),
      .q_o    (screen_late)
  );

  car_delay #(
      .Width ($bits(car_fp_t)),
      .Cycles(SelectAt - RecipAt)
  ) u_recip_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(inv_sum_valid),
      .d_i    (inv_sum),
      .valid_o(recip_late_valid),
      .q_o    (inv_sum_late)
  );

  car_delay #(
      .Width ($bits(car_fp_t)),
      .Cycles(SelectAt - DepthAt)
  ) u_depth_out_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(depth_valid),
      .d_i    (depth),
      .valid_o(depth_late_valid),
      .q_o    (depth_late)
  );

  car_delay #(
      .Width (1),
      .Cycles(SelectAt - SumAt)
  ) u_positive_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(sum_valid),
      .d_i    (sum_positive),
      .valid_o(positive_late_valid),
      .q_o    (positive_late)
  );

  // A helper pixel extrapolates, and a share there can overflow. An infinity leaves as the
  // largest finite value of its sign, and the NaN of two opposite infinities as zero.
  function automatic car_fp_t depth_finite(car_fp_t value);
    if (value[FpExpMsb:FpExpLsb] != '1) begin
      return value;
    end
    if (value[FpExpLsb-1:0] != '0) begin
      return CarFpZero;
    end
    return {value[CarFpW-1], FpMaxFinite[CarFpW-2:0]};
  endfunction

  logic          out_valid_q;
  car_fp_t [2:0] b_q;
  car_fp_t       inv_s_q;
  car_fp_t       depth_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= depth_late_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (depth_late_valid) begin
      b_q     <= positive_late ? persp_late : screen_late;
      inv_s_q <= positive_late ? inv_sum_late : CarFpZero;
      depth_q <= depth_finite(depth_late);
    end
  end

  assign valid_o = out_valid_q;
  assign b_o     = b_q;
  assign inv_s_o = inv_s_q;
  assign depth_o = depth_q;

  // ASSERTIONS
  // Every path carries the same valid bit, delayed to the cycle where the paths meet.
  logic [4:0] meet_valid;

  assign meet_valid = {
    persp_late_valid, screen_late_valid, recip_late_valid, positive_late_valid, depth_late_valid
  };

  `CAR_ASSERT_INIT(latency_matches_bary_a, Latency == 29)
  `CAR_ASSERT_KNOWN(valid_known_a, valid_o)
  `CAR_ASSERT(term_valid_agree_a, {ahat_valid, edge_valid} == {6{ahat_valid[0]}})
  `CAR_ASSERT(convert_valid_agree_a, {ahat_fp_valid, edge_fp_valid} == {6{area_late_valid}})
  `CAR_ASSERT(product_valid_agree_a,
              (persp_valid == {3{persp_valid[0]}}) && (screen_valid == {3{z_late_valid}}))
  `CAR_ASSERT(persp_operands_agree_a, ahat_late_valid == inv_sum_valid)
  `CAR_ASSERT(depth_operands_agree_a,
              (share_valid == {3{share_valid[0]}}) && (last_late_valid == pair_valid))
  `CAR_ASSERT(select_valid_agree_a, meet_valid == {5{depth_late_valid}})
  `CAR_ASSERT(results_known_a, valid_o |-> !$isunknown({b_o, inv_s_o, depth_o}))
  `CAR_ASSERT(depth_finite_a, valid_o |-> (depth_o[FpExpMsb:FpExpLsb] != '1))

endmodule
