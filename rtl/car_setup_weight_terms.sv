// Weighted terms W alpha, W beta and W E of one edge a cycle, from per-chunk copies of W.
module car_setup_weight_terms
  import car_pkg::*;
  import car_setup_weight_pkg::*;
#(
    parameter int unsigned CtxW = 4
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 issue_i,
    input  logic [     CtxW-1:0] tag_i,
    input  logic [CswPhaseW-1:0] phase_i,
    input  car_wprod_t           w_i,
    input  car_ab_t              alpha_i,
    input  car_ab_t              beta_i,
    input  car_edge_t            e_i,
    output logic                 valid_o,
    output car_wab_t             walpha_o,
    output car_wab_t             wbeta_o,
    output car_ahat_t            ahat_o,
    output logic [     CtxW-1:0] tag_o,
    output logic [CswPhaseW-1:0] phase_o
);

  `include "car_assert.svh"

  localparam int unsigned TermChunkW = 8;  // partial products of the weighted terms

  // COPIES OF W PER MULTIPLIER CHUNK
  localparam int unsigned AbChunks = (CarAbW + TermChunkW - 1) / TermChunkW;
  localparam int unsigned EdgeChunks = (CarEdgeW + TermChunkW - 1) / TermChunkW;

  logic                                 walpha_valid;
  logic                                 wbeta_valid;
  logic                                 ahat_valid;
  logic                                 prod_tag_valid;
  logic                                 term_valid_q;
  logic [CtxW-1:0]                      term_tag_q;
  logic [CswPhaseW-1:0]                 term_phase_q;
  car_wprod_t                           term_w_q;
  car_ab_t                              term_alpha_q;
  car_ab_t                              term_beta_q;
  car_edge_t                            term_e_q;
  logic [  AbChunks-1:0][CarWprodW-1:0] walpha_w_d;
  logic [  AbChunks-1:0][CarWprodW-1:0] walpha_w_q;
  logic [  AbChunks-1:0][CarWprodW-1:0] wbeta_w_d;
  logic [  AbChunks-1:0][CarWprodW-1:0] wbeta_w_q;
  logic [EdgeChunks-1:0][CarWprodW-1:0] ahat_w_d;
  logic [EdgeChunks-1:0][CarWprodW-1:0] ahat_w_q;
  logic [AbChunks*TermChunkW-1:0]       alpha_pad;
  logic [AbChunks*TermChunkW-1:0]       beta_pad;
  logic [EdgeChunks*TermChunkW-1:0]     e_pad;

  assign alpha_pad = (AbChunks * TermChunkW)'(alpha_i);
  assign beta_pad  = (AbChunks * TermChunkW)'(beta_i);
  assign e_pad     = (EdgeChunks * TermChunkW)'(e_i);

  for (genvar j = 0; j < AbChunks; j++) begin : g_ab_copy
    assign walpha_w_d[j] = (alpha_pad[j*TermChunkW+:TermChunkW] == '0) ? '0 : w_i;
    assign wbeta_w_d[j]  = (beta_pad[j*TermChunkW+:TermChunkW] == '0) ? '0 : w_i;
  end

  for (genvar j = 0; j < EdgeChunks; j++) begin : g_edge_copy
    assign ahat_w_d[j] = (e_pad[j*TermChunkW+:TermChunkW] == '0) ? '0 : w_i;
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      walpha_w_q <= walpha_w_d;
      wbeta_w_q  <= wbeta_w_d;
      ahat_w_q   <= ahat_w_d;
    end
  end

  // OPERAND REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_q <= 1'b0;
    end else begin
      term_valid_q <= issue_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      term_tag_q   <= tag_i;
      term_phase_q <= phase_i;
      term_w_q     <= w_i;
      term_alpha_q <= alpha_i;
      term_beta_q  <= beta_i;
      term_e_q     <= e_i;
    end
  end

  // MULTIPLIERS
  car_setup_weight_mul #(
      .AW     (CarWprodW),
      .BW     (CarAbW),
      .BSigned(1'b1),
      .ChunkW (TermChunkW)
  ) u_walpha_mul (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (term_valid_q),
      .a_i     (term_w_q),
      .a_part_i(walpha_w_q),
      .b_i     (term_alpha_q),
      .valid_o (walpha_valid),
      .p_o     (walpha_o)
  );

  car_setup_weight_mul #(
      .AW     (CarWprodW),
      .BW     (CarAbW),
      .BSigned(1'b1),
      .ChunkW (TermChunkW)
  ) u_wbeta_mul (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (term_valid_q),
      .a_i     (term_w_q),
      .a_part_i(wbeta_w_q),
      .b_i     (term_beta_q),
      .valid_o (wbeta_valid),
      .p_o     (wbeta_o)
  );

  car_setup_weight_mul #(
      .AW     (CarWprodW),
      .BW     (CarEdgeW),
      .BSigned(1'b1),
      .ChunkW (TermChunkW)
  ) u_ahat_mul (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (term_valid_q),
      .a_i     (term_w_q),
      .a_part_i(ahat_w_q),
      .b_i     (term_e_q),
      .valid_o (ahat_valid),
      .p_o     (ahat_o)
  );

  car_delay #(
      .Width (CtxW + CswPhaseW),
      .Cycles(CswMulLat)
  ) u_prod_tag (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(term_valid_q),
      .d_i    ({term_tag_q, term_phase_q}),
      .valid_o(prod_tag_valid),
      .q_o    ({tag_o, phase_o})
  );

  assign valid_o = walpha_valid;

  // ASSERTIONS
  `CAR_ASSERT(prod_tag_a, {walpha_valid, wbeta_valid, ahat_valid} == {3{prod_tag_valid}})

endmodule
