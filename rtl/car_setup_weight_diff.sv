// Vertex uv values of the triangles in stages 1 and 2, and their uv differences.
module car_setup_weight_diff
  import car_pkg::*;
  import car_setup_weight_pkg::*;
#(
    parameter int unsigned CtxW = 4
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // vertex values of an entering triangle, kept by the low bit of its context index
    input  logic                                  load_i,
    input  logic                                  load_sel_i,
    input  csw_vertex_set_t                       vertex_i,
    // phase 0 takes set 0 and phase 1 set 1
    input  logic                                  issue_i,
    input  logic            [     CtxW-1:0]       tag_i,
    input  logic            [CswPhaseW-1:0]       phase_i,
    input  csw_vertex_t                           anchor_i,
    input  logic            [          1:0]       nuv_i,
    output car_fp_t         [CarUvSets-1:0]       un_o,
    output car_fp_t         [CarUvSets-1:0]       vn_o,
    output logic                                  valid_o,
    output logic            [     CtxW-1:0]       tag_o,
    output logic            [CswPhaseW-1:0]       phase_o,
    output car_fp_t         [CswSubUnits-1:0]     diff_o,
    output csw_exp_t                              exp_o
);

  `include "car_assert.svh"

  localparam int unsigned FpSignBit = CarFpW - 1;

  // VERTEX VALUES
  // Read in stages 1 and 2 only. Triangles are at least three stages apart and the context index
  // counts up by one, so two buffers chosen by its low bit never hold a value still to be read.
  csw_vertex_set_t vertex_q[2];
  csw_vertex_set_t vertex_set;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      vertex_q[load_sel_i] <= vertex_i;
    end
  end

  assign vertex_set = vertex_q[tag_i[0]];

  // OPERANDS
  // Units 0 and 1 subtract u at the anchor, units 2 and 3 v at the anchor, so each pair shares
  // one base register.
  car_fp_t     [CswSubUnits-1:0] sub_a_d;
  car_fp_t     [            1:0] sub_base_d;
  car_fp_t     [            2:0] set_u;
  car_fp_t     [            2:0] set_v;
  logic                          sub_on_d;  // the set of this phase is enabled
  logic                          sub_valid_q;
  logic        [     CtxW-1:0]   sub_tag_q;
  logic                          sub_set_q;  // uv set of the phase
  logic                          sub_on_q;
  car_fp_t     [CswSubUnits-1:0] sub_a_q;
  car_fp_t     [            1:0] sub_base_q;
  csw_vertex_t                   sub_n;
  csw_vertex_t                   sub_j;
  csw_vertex_t                   sub_k;
  logic                          diff_tag_valid;
  logic        [CswSubUnits-1:0] sub_diff_valid;
  logic                          diff_on;

  assign sub_n = anchor_i;
  assign sub_j = csw_vertex_next(sub_n);
  assign sub_k = csw_vertex_prev(sub_n);
  assign un_o  = '{csw_pick(vertex_set.u1, sub_n), csw_pick(vertex_set.u0, sub_n)};
  assign vn_o  = '{csw_pick(vertex_set.v1, sub_n), csw_pick(vertex_set.v0, sub_n)};

  always_comb begin
    set_u      = phase_i[0] ? vertex_set.u1 : vertex_set.u0;
    set_v      = phase_i[0] ? vertex_set.v1 : vertex_set.v0;
    sub_a_d[0] = csw_pick(set_u, sub_j);
    sub_a_d[1] = csw_pick(set_u, sub_k);
    sub_a_d[2] = csw_pick(set_v, sub_j);
    sub_a_d[3] = csw_pick(set_v, sub_k);
    sub_base_d = '{csw_pick(set_v, sub_n), csw_pick(set_u, sub_n)};
    sub_on_d   = phase_i[0] ? (nuv_i == 2'd2) : (nuv_i != '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sub_valid_q <= 1'b0;
    end else begin
      sub_valid_q <= issue_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      sub_tag_q   <= tag_i;
      sub_set_q   <= phase_i[0];
      sub_on_q    <= sub_on_d;
      sub_a_q     <= sub_a_d;
      sub_base_q  <= sub_base_d;
    end
  end

  // SUBTRACTS
  for (genvar u = 0; u < CswSubUnits; u++) begin : g_sub
    car_fp_t b_neg;

    assign b_neg = {~sub_base_q[u/2][FpSignBit], sub_base_q[u/2][FpSignBit-1:0]};

    car_fp_add u_add (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(sub_valid_q),
        .a_i    (sub_a_q[u]),
        .b_i    (b_neg),
        .valid_o(sub_diff_valid[u]),
        .s_o    (diff_o[u])
    );
  end

  logic diff_set;

  car_delay #(
      .Width (CtxW + 2),
      .Cycles(CarFaddLat)
  ) u_diff_tag (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(sub_valid_q),
      .d_i    ({sub_tag_q, sub_set_q, sub_on_q}),
      .valid_o(diff_tag_valid),
      .q_o    ({tag_o, diff_set, diff_on})
  );

  assign valid_o = sub_diff_valid[0];
  assign phase_o = CswPhaseW'(diff_set);

  // Largest difference exponent of the set, zero for a disabled set
  always_comb begin
    exp_o = csw_exp_max(
      csw_exp_max(
        csw_exp_of(diff_o[0]), csw_exp_of(diff_o[1])
      ),
      csw_exp_max(
        csw_exp_of(diff_o[2]), csw_exp_of(diff_o[3]))
    );
    if (!diff_on) begin
      exp_o = '0;
    end
  end

  // ASSERTIONS
  `CAR_ASSERT(diff_tag_a, sub_diff_valid == {CswSubUnits{diff_tag_valid}})
  `CAR_ASSERT(sub_phase_a, issue_i |-> (phase_i < CswPhaseW'(CarUvSets)))

endmodule
