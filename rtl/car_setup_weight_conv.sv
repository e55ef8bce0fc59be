// FP32 of the weighted terms W alpha and W beta, and the derivative exponent offset of each uv set.
module car_setup_weight_conv
  import car_pkg::*;
  import car_setup_weight_pkg::*;
#(
    parameter int unsigned CtxW = 4
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    valid_i,
    input  car_wab_t                                walpha_i,
    input  car_wab_t                                wbeta_i,
    input  logic [     CtxW-1:0]                    tag_i,
    input  logic [CswPhaseW-1:0]                    phase_i,
    // working values of the triangle named by tag_o
    input  csw_exp_t                                term_exp_i,
    input  csw_exp_t [CarUvSets-1:0]                diff_exp_i,
    output logic                                    valid_o,
    output logic [     CtxW-1:0]                    tag_o,
    output logic [CswPhaseW-1:0]                    phase_o,
    output car_fp_t                                 walpha_fp_o,
    output car_fp_t                                 wbeta_fp_o,
    output csw_exp_t                                term_exp_o,
    output logic                                    last_o,
    output logic     [CarUvSets-1:0][CarDerivExpW-1:0] deriv_exp_o
);

  `include "car_assert.svh"

  logic                                 conv_tag_valid;
  logic                                 walpha_fp_valid;
  logic                                 wbeta_fp_valid;
  logic [CarUvSets-1:0][CswExpAddW-1:0] exp_total;
  logic [CarUvSets-1:0]                 set_used;

  car_int2fp #(
      .InW(CarWabW)
  ) u_walpha_i2f (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .a_i    (walpha_i),
      .valid_o(walpha_fp_valid),
      .f_o    (walpha_fp_o)
  );

  car_int2fp #(
      .InW(CarWabW)
  ) u_wbeta_i2f (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .a_i    (wbeta_i),
      .valid_o(wbeta_fp_valid),
      .f_o    (wbeta_fp_o)
  );

  car_delay #(
      .Width (CtxW + CswPhaseW),
      .Cycles(CarI2fLat)
  ) u_conv_tag (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .d_i    ({tag_i, phase_i}),
      .valid_o(conv_tag_valid),
      .q_o    ({tag_o, phase_o})
  );

  assign valid_o = walpha_fp_valid;
  assign last_o  = valid_o && (phase_o == CswPhaseW'(CswPhases - 1));

  // DERIVATIVE EXPONENT OFFSETS
  // The largest term exponent builds up over the three phases. The differences of both sets are
  // in the working store before the last phase arrives, so each set's deriv_exp is set with it.
  always_comb begin
    term_exp_o = csw_exp_max(csw_exp_of(walpha_fp_o), csw_exp_of(wbeta_fp_o));
    if (phase_o != '0) begin
      term_exp_o = csw_exp_max(term_exp_o, term_exp_i);
    end
    for (int unsigned s = 0; s < CarUvSets; s++) begin
      exp_total[s] = CswExpAddW'(term_exp_o) + CswExpAddW'(diff_exp_i[s]);
      if (exp_total[s] > CswExpAddW'(CswDerivBias)) begin
        deriv_exp_o[s] = CarDerivExpW'(exp_total[s] - CswExpAddW'(CswDerivBias));
      end else begin
        deriv_exp_o[s] = '0;
      end
      set_used[s] = diff_exp_i[s] != '0;
    end
  end

  // ASSERTIONS
  `CAR_ASSERT(conv_tag_a, {walpha_fp_valid, wbeta_fp_valid} == {2{conv_tag_valid}})
  `CAR_COVER(deriv_scaled_c, valid_o && (deriv_exp_o != '0))
  `CAR_COVER(deriv_split_c, last_o && (deriv_exp_o[0] != deriv_exp_o[1]) && (&set_used))

endmodule
