// Derivative constants gx and gy of both uv sets, three lanes of two FP32 multiplies and an add.
module car_setup_weight_lanes
  import car_pkg::*;
  import car_setup_weight_pkg::*;
#(
    parameter int unsigned CtxW = 4
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           issue_i,
    input  logic    [     CtxW-1:0]                        tag_i,
    input  logic    [CswPhaseW-1:0]                        phase_i,
    // values of the triangle named by tag_i
    input  car_fp_t [          2:0]                        walpha_fp_i,
    input  car_fp_t [          2:0]                        wbeta_fp_i,
    input  logic    [CarUvSets-1:0][CarDerivExpW-1:0]      deriv_exp_i,
    input  csw_vertex_t                                    anchor_i,
    input  car_fp_t [CarUvSets-1:0][               1:0]    du_i,
    input  car_fp_t [CarUvSets-1:0][               1:0]    dv_i,
    output logic                                           valid_o,
    output logic    [     CtxW-1:0]                        tag_o,
    output logic    [CswPhaseW-1:0]                        phase_o,
    output car_fp_t [CswLodLanes-1:0]                      grad_o
);

  `include "car_assert.svh"

  // Derivative value v is grad[v / 4][v % 4] with the order gx_u, gy_u, gx_v, gy_v
  function automatic int unsigned grad_set(int unsigned value);
    return value / CswGrads;
  endfunction

  function automatic logic grad_is_y(int unsigned value);
    return (value % 2) == 1;
  endfunction

  function automatic logic grad_is_v(int unsigned value);
    return (value % CswGrads) >= 2;
  endfunction

  // Multiply by 2^-shift. W alpha and W beta are integers of at most 65 bits, so nothing reaches
  // the denormal range for any shift the rule can give.
  function automatic car_fp_t scale_down(car_fp_t value, logic [CarDerivExpW-1:0] shift);
    car_fp_t result;
    result = value;
    if (csw_exp_of(value) <= CswExpW'(shift)) begin
      result[CarFpW-2:0] = '0;
    end else begin
      result[CarFpW-2-:CswExpW] = csw_exp_of(value) - CswExpW'(shift);
    end
    return result;
  endfunction

  // OPERANDS
  // Lane l of phase p forms value 3p + l of [set][gx_u, gy_u, gx_v, gy_v] as
  // FP32(W*alpha_j or W*beta_j) * d_j + FP32(W*alpha_k or W*beta_k) * d_k, with the W terms
  // scaled by 2^-deriv_exp of that set.
  car_fp_t [CswLodLanes-1:0]      lane_aj_d;
  car_fp_t [CswLodLanes-1:0]      lane_dj_d;
  car_fp_t [CswLodLanes-1:0]      lane_ak_d;
  car_fp_t [CswLodLanes-1:0]      lane_dk_d;
  logic                           lane_valid_q;
  logic    [     CtxW-1:0]        lane_tag_q;
  logic    [CswPhaseW-1:0]        lane_phase_q;
  car_fp_t [CswLodLanes-1:0]      lane_aj_q;
  car_fp_t [CswLodLanes-1:0]      lane_dj_q;
  car_fp_t [CswLodLanes-1:0]      lane_ak_q;
  car_fp_t [CswLodLanes-1:0]      lane_dk_q;
  car_fp_t [CswLodLanes-1:0]      lane_pj;
  car_fp_t [CswLodLanes-1:0]      lane_pk;
  car_fp_t [  CarUvSets-1:0][2:0] lane_walpha;
  car_fp_t [  CarUvSets-1:0][2:0] lane_wbeta;
  logic                           grad_tag_valid;
  logic    [CswLodLanes-1:0]      lane_pj_valid;
  logic    [CswLodLanes-1:0]      lane_pk_valid;
  logic    [CswLodLanes-1:0]      lane_grad_valid;

  for (genvar s = 0; s < CarUvSets; s++) begin : g_lane_set
    for (genvar i = 0; i < 3; i++) begin : g_lane_scale
      assign lane_walpha[s][i] = scale_down(walpha_fp_i[i], deriv_exp_i[s]);
      assign lane_wbeta[s][i]  = scale_down(wbeta_fp_i[i], deriv_exp_i[s]);
    end
  end

  always_comb begin
    csw_vertex_t n;
    csw_vertex_t j;
    csw_vertex_t k;
    lane_aj_d = '0;
    lane_dj_d = '0;
    lane_ak_d = '0;
    lane_dk_d = '0;
    n         = anchor_i;
    j         = csw_vertex_next(n);
    k         = csw_vertex_prev(n);
    for (int unsigned p = 0; p < CswPhases; p++) begin
      if (phase_i == CswPhaseW'(p)) begin
        for (int unsigned l = 0; l < CswLodLanes; l++) begin
          if (p * CswLodLanes + l < CarUvSets * CswGrads) begin
            if (grad_is_y(p * CswLodLanes + l)) begin
              lane_aj_d[l] = csw_pick(lane_wbeta[grad_set(p*CswLodLanes+l)], j);
              lane_ak_d[l] = csw_pick(lane_wbeta[grad_set(p*CswLodLanes+l)], k);
            end else begin
              lane_aj_d[l] = csw_pick(lane_walpha[grad_set(p*CswLodLanes+l)], j);
              lane_ak_d[l] = csw_pick(lane_walpha[grad_set(p*CswLodLanes+l)], k);
            end
            if (grad_is_v(p * CswLodLanes + l)) begin
              lane_dj_d[l] = dv_i[grad_set(p*CswLodLanes+l)][0];
              lane_dk_d[l] = dv_i[grad_set(p*CswLodLanes+l)][1];
            end else begin
              lane_dj_d[l] = du_i[grad_set(p*CswLodLanes+l)][0];
              lane_dk_d[l] = du_i[grad_set(p*CswLodLanes+l)][1];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= 1'b0;
    end else begin
      lane_valid_q <= issue_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      lane_tag_q   <= tag_i;
      lane_phase_q <= phase_i;
      lane_aj_q    <= lane_aj_d;
      lane_dj_q    <= lane_dj_d;
      lane_ak_q    <= lane_ak_d;
      lane_dk_q    <= lane_dk_d;
    end
  end

  // LANES
  for (genvar l = 0; l < CswLodLanes; l++) begin : g_lane
    car_fp_mul u_mul_j (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(lane_valid_q),
        .a_i    (lane_aj_q[l]),
        .b_i    (lane_dj_q[l]),
        .valid_o(lane_pj_valid[l]),
        .p_o    (lane_pj[l])
    );

    car_fp_mul u_mul_k (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(lane_valid_q),
        .a_i    (lane_ak_q[l]),
        .b_i    (lane_dk_q[l]),
        .valid_o(lane_pk_valid[l]),
        .p_o    (lane_pk[l])
    );

    car_fp_add u_add (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(lane_pj_valid[l]),
        .a_i    (lane_pj[l]),
        .b_i    (lane_pk[l]),
        .valid_o(lane_grad_valid[l]),
        .s_o    (grad_o[l])
    );
  end

  car_delay #(
      .Width (CtxW + CswPhaseW),
      .Cycles(CarFmulLat + CarFaddLat)
  ) u_grad_tag (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(lane_valid_q),
      .d_i    ({lane_tag_q, lane_phase_q}),
      .valid_o(grad_tag_valid),
      .q_o    ({tag_o, phase_o})
  );

  assign valid_o = lane_grad_valid[0];

  // ASSERTIONS
  `CAR_ASSERT(
      grad_tag_a,
      (lane_pk_valid == lane_pj_valid) && (lane_grad_valid == {CswLodLanes{grad_tag_valid}}))

endmodule
