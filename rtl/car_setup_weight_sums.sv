// Sums of W alpha and W beta over the three edges, as FP32 qx and qy.
module car_setup_weight_sums
  import car_pkg::*;
  import car_setup_weight_pkg::*;
#(
    parameter int unsigned CtxW = 4
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  issue_i,
    input  logic     [CtxW-1:0]   tag_i,
    input  car_wab_t [     2:0]   walpha_i,
    input  car_wab_t [     2:0]   wbeta_i,
    output logic                  valid_o,
    output logic     [CtxW-1:0]   tag_o,
    output car_fp_t               qx_o,
    output car_fp_t               qy_o
);

  `include "car_assert.svh"

  logic        [         2:0][CswWSumW-1:0] qx_rows;
  logic        [         2:0][CswWSumW-1:0] qy_rows;
  logic        [CswWSumW-1:0]               qx_sum;
  logic        [CswWSumW-1:0]               qx_carry;
  logic        [CswWSumW-1:0]               qy_sum;
  logic        [CswWSumW-1:0]               qy_carry;
  logic                                     sum_valid_q;
  logic        [    CtxW-1:0]               sum_tag_q;
  logic        [ CarWabW-1:0]               qx_sum_q;
  logic        [ CarWabW-1:0]               qx_carry_q;  // carry bits CarWabW to 1
  logic        [ CarWabW-1:0]               qy_sum_q;
  logic        [ CarWabW-1:0]               qy_carry_q;
  logic                                     qx_int_valid;
  logic                                     qy_int_valid;
  logic signed [CswWSumW-1:0]               qx_int;
  logic signed [CswWSumW-1:0]               qy_int;
  logic                                     q_tag_valid;
  logic                                     qx_fp_valid;
  logic                                     qy_fp_valid;

  // COMPRESSION
  // The rows are sign-extended W terms, so the top bits of the sum repeat its bit CarWabW - 1
  // and those of the carry its bit CarWabW, and the carry's bit 0 is zero. Only the bits that
  // differ are registered.
  for (genvar i = 0; i < 3; i++) begin : g_qrows
    assign qx_rows[i] = CswWSumW'(walpha_i[i]);
    assign qy_rows[i] = CswWSumW'(wbeta_i[i]);
  end

  car_setup_weight_csa #(
      .Rows (3),
      .Width(CswWSumW)
  ) u_qx_csa (
      .rows_i (qx_rows),
      .sum_o  (qx_sum),
      .carry_o(qx_carry)
  );

  car_setup_weight_csa #(
      .Rows (3),
      .Width(CswWSumW)
  ) u_qy_csa (
      .rows_i (qy_rows),
      .sum_o  (qy_sum),
      .carry_o(qy_carry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= issue_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      sum_tag_q  <= tag_i;
      qx_sum_q   <= qx_sum[CarWabW-1:0];
      qx_carry_q <= qx_carry[CarWabW:1];
      qy_sum_q   <= qy_sum[CarWabW-1:0];
      qy_carry_q <= qy_carry[CarWabW:1];
    end
  end

  // ADD AND CONVERT
  car_setup_weight_cpa #(
      .Width(CswWSumW)
  ) u_qx_cpa (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(sum_valid_q),
      .a_i    (CswWSumW'($signed(qx_sum_q))),
      .b_i    ({qx_carry_q[CarWabW-1], qx_carry_q, 1'b0}),
      .valid_o(qx_int_valid),
      .s_o    (qx_int)
  );

  car_setup_weight_cpa #(
      .Width(CswWSumW)
  ) u_qy_cpa (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(sum_valid_q),
      .a_i    (CswWSumW'($signed(qy_sum_q))),
      .b_i    ({qy_carry_q[CarWabW-1], qy_carry_q, 1'b0}),
      .valid_o(qy_int_valid),
      .s_o    (qy_int)
  );

  car_int2fp #(
      .InW(CswWSumW)
  ) u_qx_i2f (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(qx_int_valid),
      .a_i    (qx_int),
      .valid_o(qx_fp_valid),
      .f_o    (qx_o)
  );

  car_int2fp #(
      .InW(CswWSumW)
  ) u_qy_i2f (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(qy_int_valid),
      .a_i    (qy_int),
      .valid_o(qy_fp_valid),
      .f_o    (qy_o)
  );

  car_delay #(
      .Width (CtxW),
      .Cycles(CswSumLat - 1 + CarI2fLat)
  ) u_q_tag (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(sum_valid_q),
      .d_i    (sum_tag_q),
      .valid_o(q_tag_valid),
      .q_o    (tag_o)
  );

  assign valid_o = qx_fp_valid;

  // ASSERTIONS
  `CAR_ASSERT(q_tag_a, {qx_fp_valid, qy_fp_valid} == {2{q_tag_valid}})
  `CAR_ASSERT(dropped_bits_a,
              issue_i |-> (qx_sum[CswWSumW-1:CarWabW] == {2{qx_sum[CarWabW-1]}})
                          && (qy_sum[CswWSumW-1:CarWabW] == {2{qy_sum[CarWabW-1]}})
                          && (qx_carry[CswWSumW-1] == qx_carry[CarWabW])
                          && (qy_carry[CswWSumW-1] == qy_carry[CarWabW])
                          && !qx_carry[0] && !qy_carry[0])

endmodule
