// Perspective-correct barycentrics and depth of one pixel.
module car_bary_pixel
  import car_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  car_ahat_t [      2:0] ahat_i,       // at the quad origin
    input  car_edge_t [      2:0] e_i,
    input  car_wab_t  [      2:0] walpha_i,
    input  car_wab_t  [      2:0] wbeta_i,
    input  car_ab_t   [      2:0] alpha_i,
    input  car_ab_t   [      2:0] beta_i,
    input  logic      [CarOffW:0] x_i,          // position from the quad origin, in subpixels
    input  logic      [CarOffW:0] y_i,
    input  car_fp_t               inv_area2_i,
    input  car_fp_t               z0_i,
    input  car_fp_t               dz1_i,
    input  car_fp_t               dz2_i,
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

  // EXACT WEIGHTED AND EDGE TERMS
  car_ahat_t [2:0] ahat;
  car_edge_t [2:0] edge_value;

  for (genvar i = 0; i < 3; i++) begin : gen_vertex
    car_bary_eval #(
        .ConstW(CarAhatW),
        .SlopeW(CarWabW),
        .PosW  (PosW),
        .OutW  (CarAhatW)
    ) u_ahat (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .c_i   (ahat_i[i]),
        .a_i   (walpha_i[i]),
        .b_i   (wbeta_i[i]),
        .x_i   (x_i),
        .y_i   (y_i),
        .v_o   (ahat[i])
    );

    car_bary_eval #(
        .ConstW(CarEdgeW),
        .SlopeW(CarAbW),
        .PosW  (PosW),
        .OutW  (CarEdgeW)
    ) u_edge (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .c_i   (e_i[i]),
        .a_i   (alpha_i[i]),
        .b_i   (beta_i[i]),
        .x_i   (x_i),
        .y_i   (y_i),
        .v_o   (edge_value[i])
    );
  end

  // WEIGHT SUM
  car_asum_t weight_sum;
  logic      sum_positive;

  car_bary_add3 #(
      .Width(CarAsumW)
  ) u_sum (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .a_i   (CarAsumW'(ahat[0])),
      .b_i   (CarAsumW'(ahat[1])),
      .c_i   (CarAsumW'(ahat[2])),
      .s_o   (weight_sum)
  );

  assign sum_positive = !weight_sum[CarAsumW-1] && (weight_sum != '0);

  // CONVERSIONS
  car_fp_t [2:0] ahat_fp;
  car_fp_t [2:0] edge_fp;
  car_fp_t       sum_fp;

  for (genvar i = 0; i < 3; i++) begin : gen_convert
    car_int2fp #(
        .InW(CarAhatW)
    ) u_ahat_fp (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(1'b1),
        .a_i    (ahat[i]),
        .valid_o(),
        .f_o    (ahat_fp[i])
    );

    car_int2fp #(
        .InW(CarEdgeW)
    ) u_edge_fp (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(1'b1),
        .a_i    (edge_value[i]),
        .valid_o(),
        .f_o    (edge_fp[i])
    );
  end

  car_int2fp #(
      .InW(CarAsumW)
  ) u_sum_fp (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(1'b1),
      .a_i    (weight_sum),
      .valid_o(),
      .f_o    (sum_fp)
  );

  // RECIPROCAL OF THE SUM
  car_fp_t inv_sum;

  car_recip u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(1'b1),
      .x_i    (sum_fp),
      .valid_o(),
      .r_o    (inv_sum)
  );

  // PERSPECTIVE-CORRECT BARYCENTRICS
  car_fp_t [2:0] ahat_fp_late;
  car_fp_t [2:0] persp;

  car_bary_delay #(
      .Width ($bits(ahat_fp)),
      .Cycles(RecipAt - AhatFpAt)
  ) u_ahat_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (ahat_fp),
      .q_o   (ahat_fp_late)
  );

  for (genvar i = 0; i < 3; i++) begin : gen_persp
    car_fp_mul u_mul (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(1'b1),
        .a_i    (ahat_fp_late[i]),
        .b_i    (inv_sum),
        .valid_o(),
        .p_o    (persp[i])
    );
  end

  // SCREEN-SPACE BARYCENTRICS
  car_fp_t       inv_area2_late;
  car_fp_t [2:0] screen;

  car_bary_delay #(
      .Width ($bits(car_fp_t)),
      .Cycles(EdgeFpAt)
  ) u_area_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (inv_area2_i),
      .q_o   (inv_area2_late)
  );

  for (genvar i = 0; i < 3; i++) begin : gen_screen
    car_fp_mul u_mul (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(1'b1),
        .a_i    (edge_fp[i]),
        .b_i    (inv_area2_late),
        .valid_o(),
        .p_o    (screen[i])
    );
  end

  // DEPTH
  car_fp_t [2:0] depth_terms;  // z0, dz1, dz2
  car_fp_t [2:0] depth_terms_late;
  car_fp_t       depth_one;
  car_fp_t       depth_two;
  car_fp_t       depth_two_late;
  car_fp_t       z0_late;
  car_fp_t       depth_partial;
  car_fp_t       depth;

  assign depth_terms = {dz2_i, dz1_i, z0_i};

  car_bary_delay #(
      .Width ($bits(depth_terms)),
      .Cycles(ScreenAt)
  ) u_depth_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (depth_terms),
      .q_o   (depth_terms_late)
  );

  car_fp_mul u_depth_mul1 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(1'b1),
      .a_i    (screen[1]),
      .b_i    (depth_terms_late[1]),
      .valid_o(),
      .p_o    (depth_one)
  );

  car_fp_mul u_depth_mul2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(1'b1),
      .a_i    (screen[2]),
      .b_i    (depth_terms_late[2]),
      .valid_o(),
      .p_o    (depth_two)
  );

  car_bary_delay #(
      .Width ($bits(car_fp_t)),
      .Cycles(CarFmulLat)
  ) u_z0_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (depth_terms_late[0]),
      .q_o   (z0_late)
  );

  car_fp_add u_depth_add1 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(1'b1),
      .a_i    (z0_late),
      .b_i    (depth_one),
      .valid_o(),
      .s_o    (depth_partial)
  );

  car_bary_delay #(
      .Width ($bits(car_fp_t)),
      .Cycles(CarFaddLat)
  ) u_two_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (depth_two),
      .q_o   (depth_two_late)
  );

  car_fp_add u_depth_add2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(1'b1),
      .a_i    (depth_partial),
      .b_i    (depth_two_late),
      .valid_o(),
      .s_o    (depth)
  );

  // ALIGN AND SELECT
  car_fp_t [2:0] persp_late;
  car_fp_t [2:0] screen_late;
  car_fp_t       inv_sum_late;
  car_fp_t       depth_late;
  logic          positive_late;

  car_bary_delay #(
      .Width ($bits(persp)),
      .Cycles(SelectAt - PerspAt)
  ) u_persp_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (persp),
      .q_o   (persp_late)
  );

  car_bary_delay #(
      .Width ($bits(screen)),
      .Cycles(SelectAt - ScreenAt)
  ) u_screen_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (screen),
      .q_o   (screen_late)
  );

  car_bary_delay #(
      .Width ($bits(car_fp_t)),
      .Cycles(SelectAt - RecipAt)
  ) u_recip_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (inv_sum),
      .q_o   (inv_sum_late)
  );

  car_bary_delay #(
      .Width ($bits(car_fp_t)),
      .Cycles(SelectAt - DepthAt)
  ) u_depth_out_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (depth),
      .q_o   (depth_late)
  );

  car_bary_delay #(
      .Width (1),
      .Cycles(SelectAt - SumAt)
  ) u_positive_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (sum_positive),
      .q_o   (positive_late)
  );

  car_fp_t [2:0] b_q;
  car_fp_t       inv_s_q;
  car_fp_t       depth_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_q     <= '0;
      inv_s_q <= '0;
      depth_q <= '0;
    end else begin
      b_q     <= positive_late ? persp_late : screen_late;
      inv_s_q <= positive_late ? inv_sum_late : CarFpZero;
      depth_q <= depth_late;
    end
  end

  assign b_o     = b_q;
  assign inv_s_o = inv_s_q;
  assign depth_o = depth_q;

  // ASSERTIONS
  `CAR_ASSERT_INIT(latency_matches_bary_a, Latency == 29)

endmodule
