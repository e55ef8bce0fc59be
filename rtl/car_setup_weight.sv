// Setup weighting: w products, weighted terms, walk start values and slot constants.
module car_setup_weight
  import car_pkg::*;
  import car_setup_weight_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           edge_valid_i,
    output logic           edge_ready_o,
    input  car_edge_rec_t  edge_i,
    output logic           tri_valid_o,
    input  logic           tri_ready_i,
    output car_tri_t       tri_o,
    output logic           slot_we_o,
    output car_slot_t      slot_idx_o,
    output car_bary_slot_t bary_slot_o,
    output car_lod_slot_t  lod_slot_o,
    output logic           busy_o
);

  `include "car_assert.svh"

  // SCHEDULE
  // Stage numbers count enabled cycles after entry. A shared unit takes phase p of a triangle
  // from stage s + p into its operand register, and the result of that phase is written into
  // the record on the way to stage s + CswOpLat + latency + p + 1.
  localparam int unsigned Phases = 3;
  localparam int unsigned StNorm = CswMulLat;  // w products ready
  localparam int unsigned StTerm = StNorm + 1;  // W in the record
  localparam int unsigned StTermOut = StTerm + CswOpLat + CswMulLat;  // edge 0 terms ready
  localparam int unsigned StSum = StTermOut + Phases;  // all terms in the record
  localparam int unsigned StQOut = StSum + CswSumLat + CarI2fLat;  // qx, qy ready
  localparam int unsigned StConvOut = StTermOut + CarI2fLat;  // edge 0 FP32 terms ready
  localparam int unsigned StLod = StConvOut + Phases;  // all FP32 terms in the record
  localparam int unsigned StGradOut = StLod + CswOpLat + CarFmulLat + CarFaddLat;
  localparam int unsigned StSub = 1;  // after the anchor index
  localparam int unsigned StSubOut = StSub + CswOpLat + CarFaddLat;
  localparam int unsigned StRecipOut = CarI2fLat + CarRecipLat;

  function automatic int unsigned max2(int unsigned a, int unsigned b);
    return (a > b) ? a : b;
  endfunction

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

  // Vertex n of three, with the unused index 3 reading vertex 0
  function automatic car_fp_t pick(car_fp_t [2:0] values, csw_vertex_t n);
    unique case (n)
      csw_vertex_t'(1): return values[1];
      csw_vertex_t'(2): return values[2];
      default: return values[0];
    endcase
  endfunction

  function automatic csw_vertex_t vertex_next(csw_vertex_t n);
    return (n == csw_vertex_t'(2)) ? '0 : n + 1'b1;
  endfunction

  function automatic csw_vertex_t vertex_prev(csw_vertex_t n);
    return (n == '0) ? csw_vertex_t'(2) : n - 1'b1;
  endfunction

  localparam int unsigned StLast = max2(
      max2(StGradOut + Phases, StQOut + 1), max2(StRecipOut + 1, StSubOut + Phases)
  );
  localparam int unsigned Stages = StLast + 1;

  localparam int unsigned FpSignBit = CarFpW - 1;
  localparam int unsigned GapW = 2;
  localparam logic [GapW-1:0] PrimGap = 2'd2;  // cycles of ready low after a triangle

  // INPUT SKID AND INTERVAL
  logic                        skid_valid_q;
  car_edge_rec_t               skid_q;
  logic           [  GapW-1:0] gap_q;
  logic                        accept;
  logic                        head_valid;
  car_edge_rec_t               head;
  logic                        head_blocked;
  logic                        load;
  logic                        en;

  // PIPELINE
  logic           [Stages-1:0] valid_q;
  logic           [Stages-1:0] valid_d;
  logic           [Stages-1:0] prim;
  csw_rec_t                    rec_q        [Stages];
  csw_rec_t                    rec_d        [Stages];

  // OUTPUT REGISTERS
  logic                        tri_valid_q;
  car_tri_t                    tri_q;
  car_tri_t                    tri_d;
  logic                        slot_we_q;
  car_slot_t                   slot_idx_q;
  car_bary_slot_t              bary_q;
  car_bary_slot_t              bary_d;
  car_lod_slot_t               lod_q;
  car_lod_slot_t               lod_d;

  // A stalled output holds the whole pipeline, shared units included.
  assign en = !tri_valid_q || tri_ready_i;

  for (genvar k = 0; k < Stages; k++) begin : g_prim
    assign prim[k] = valid_q[k] && (rec_q[k].item.kind == CarItemPrim);
  end

  // ENTRY
  assign edge_ready_o = !skid_valid_q && (gap_q == '0);
  assign accept       = edge_valid_i && edge_ready_o;
  assign head_valid   = skid_valid_q || accept;
  assign head         = skid_valid_q ? skid_q : edge_i;

  // Hold a triangle back while either of the two stages ahead holds one, which keeps the
  // three-stage windows of the shared units free after a stall.
  assign head_blocked = (head.kind == CarItemPrim) && (prim[0] || prim[1]);
  assign load         = en && head_valid && !head_blocked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
      gap_q        <= '0;
    end else begin
      if (skid_valid_q) begin
        skid_valid_q <= !load;
      end else begin
        skid_valid_q <= accept && !load;
      end

      if (accept && (edge_i.kind == CarItemPrim)) begin
        gap_q <= PrimGap;
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!skid_valid_q && accept) begin
      skid_q <= edge_i;
    end
  end

  // ANCHOR VERTEX
  csw_vertex_t       anchor_d;
  car_fp_t     [2:0] entry_w;

  assign entry_w = rec_q[0].item.w;

  always_comb begin
    if ((entry_w[0] <= entry_w[1]) && (entry_w[0] <= entry_w[2])) begin
      anchor_d = csw_vertex_t'(0);
    end else if (entry_w[1] <= entry_w[2]) begin
      anchor_d = csw_vertex_t'(1);
    end else begin
      anchor_d = csw_vertex_t'(2);
    end
  end

  // W PRODUCTS
  car_wprod_t [2:0] wprod_d;

  car_setup_weight_wprod u_wprod (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (en),
      .load_i (load),
      .w_i    (head.w),
      .valid_i(prim[0]),
      .wprod_o(wprod_d)
  );

  // WEIGHTED TERMS
  car_wprod_t term_w_d;
  car_ab_t    term_alpha_d;
  car_ab_t    term_beta_d;
  car_edge_t  term_e_d;
  car_wprod_t term_w_q     [Phases];  // one copy per multiplier
  car_ab_t    term_alpha_q;
  car_ab_t    term_beta_q;
  car_edge_t  term_e_q;
  car_wab_t   walpha_prod;
  car_wab_t   wbeta_prod;
  car_ahat_t  ahat_prod;

  always_comb begin
    term_w_d     = '0;
    term_alpha_d = '0;
    term_beta_d  = '0;
    term_e_d     = '0;
    for (int unsigned p = 0; p < Phases; p++) begin
      if (prim[StTerm+p]) begin
        term_w_d     = rec_q[StTerm+p].wprod[p];
        term_alpha_d = rec_q[StTerm+p].item.alpha[p];
        term_beta_d  = rec_q[StTerm+p].item.beta[p];
        term_e_d     = rec_q[StTerm+p].item.e[p];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en) begin
      term_w_q     <= '{default: term_w_d};
      term_alpha_q <= term_alpha_d;
      term_beta_q  <= term_beta_d;
      term_e_q     <= term_e_d;
    end
  end

  car_setup_weight_mul #(
      .AW     (CarWprodW),
      .BW     (CarAbW),
      .BSigned(1'b1)
  ) u_walpha_mul (
      .clk_i(clk_i),
      .en_i (en),
      .a_i  (term_w_q[0]),
      .b_i  (term_alpha_q),
      .p_o  (walpha_prod)
  );

  car_setup_weight_mul #(
      .AW     (CarWprodW),
      .BW     (CarAbW),
      .BSigned(1'b1)
  ) u_wbeta_mul (
      .clk_i(clk_i),
      .en_i (en),
      .a_i  (term_w_q[1]),
      .b_i  (term_beta_q),
      .p_o  (wbeta_prod)
  );

  car_setup_weight_mul #(
      .AW     (CarWprodW),
      .BW     (CarEdgeW),
      .BSigned(1'b1)
  ) u_ahat_mul (
      .clk_i(clk_i),
      .en_i (en),
      .a_i  (term_w_q[2]),
      .b_i  (term_e_q),
      .p_o  (ahat_prod)
  );

  // FP32 OF W*ALPHA AND W*BETA
  car_fp_t walpha_fp;
  car_fp_t wbeta_fp;

  car_int2fp_hold #(
      .InW(CarWabW)
  ) u_walpha_i2f (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en),
      .a_i   (walpha_prod),
      .f_o   (walpha_fp)
  );

  car_int2fp_hold #(
      .InW(CarWabW)
  ) u_wbeta_i2f (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en),
      .a_i   (wbeta_prod),
      .f_o   (wbeta_fp)
  );

  // SUMS OF W*ALPHA AND W*BETA
  logic        [         2:0][CswWSumW-1:0] qx_rows;
  logic        [         2:0][CswWSumW-1:0] qy_rows;
  logic        [CswWSumW-1:0]               qx_sum;
  logic        [CswWSumW-1:0]               qx_carry;
  logic        [CswWSumW-1:0]               qy_sum;
  logic        [CswWSumW-1:0]               qy_carry;
  logic        [CswWSumW-1:0]               qx_sum_q;
  logic        [CswWSumW-1:0]               qx_carry_q;
  logic        [CswWSumW-1:0]               qy_sum_q;
  logic        [CswWSumW-1:0]               qy_carry_q;
  logic signed [CswWSumW-1:0]               qx_int;
  logic signed [CswWSumW-1:0]               qy_int;
  car_fp_t                                  qx_fp;
  car_fp_t                                  qy_fp;

  for (genvar i = 0; i < 3; i++) begin : g_qrows
    assign qx_rows[i] = prim[StSum] ? CswWSumW'(rec_q[StSum].walpha[i]) : '0;
    assign qy_rows[i] = prim[StSum] ? CswWSumW'(rec_q[StSum].wbeta[i]) : '0;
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

  always_ff @(posedge clk_i) begin
    if (en) begin
      qx_sum_q   <= qx_sum;
      qx_carry_q <= qx_carry;
      qy_sum_q   <= qy_sum;
      qy_carry_q <= qy_carry;
    end
  end

  car_setup_weight_cpa #(
      .Width(CswWSumW)
  ) u_qx_cpa (
      .clk_i(clk_i),
      .en_i (en),
      .a_i  (qx_sum_q),
      .b_i  (qx_carry_q),
      .s_o  (qx_int)
  );

  car_setup_weight_cpa #(
      .Width(CswWSumW)
  ) u_qy_cpa (
      .clk_i(clk_i),
      .en_i (en),
      .a_i  (qy_sum_q),
      .b_i  (qy_carry_q),
      .s_o  (qy_int)
  );

  car_int2fp_hold #(
      .InW(CswWSumW)
  ) u_qx_i2f (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en),
      .a_i   (qx_int),
      .f_o   (qx_fp)
  );

  car_int2fp_hold #(
      .InW(CswWSumW)
  ) u_qy_i2f (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en),
      .a_i   (qy_int),
      .f_o   (qy_fp)
  );

  // RECIPROCAL OF 2A
  car_edge_t area2_in;
  car_fp_t   area2_fp;
  car_fp_t   inv_area2;

  assign area2_in = prim[0] ? rec_q[0].item.area2 : '0;

  car_int2fp_hold #(
      .InW(CarEdgeW)
  ) u_area2_i2f (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en),
      .a_i   (area2_in),
      .f_o   (area2_fp)
  );

  car_recip_hold u_recip (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (en),
      .x_i   (area2_fp),
      .r_o   (inv_area2)
  );

  // UV AND DEPTH DIFFERENCES
  // Phase 0 takes set 0, phase 1 set 1 and phase 2 the two depth deltas.
  car_fp_t     [CswSubUnits-1:0] sub_a_d;
  car_fp_t     [CswSubUnits-1:0] sub_b_d;
  car_fp_t     [CswSubUnits-1:0] sub_a_q;
  car_fp_t     [CswSubUnits-1:0] sub_b_q;
  car_fp_t     [CswSubUnits-1:0] sub_diff;
  csw_vertex_t                   sub_n;
  csw_vertex_t                   sub_j;
  csw_vertex_t                   sub_k;

  always_comb begin
    sub_a_d = '0;
    sub_b_d = '0;
    sub_n   = '0;
    sub_j   = '0;
    sub_k   = '0;
    for (int unsigned p = 0; p < Phases; p++) begin
      if (prim[StSub+p]) begin
        sub_n = rec_q[StSub+p].anchor;
        sub_j = vertex_next(sub_n);
        sub_k = vertex_prev(sub_n);
        if (p == 0) begin
          sub_a_d[0] = pick(rec_q[StSub+p].item.u0, sub_j);
          sub_b_d[0] = pick(rec_q[StSub+p].item.u0, sub_n);
          sub_a_d[1] = pick(rec_q[StSub+p].item.u0, sub_k);
          sub_b_d[1] = pick(rec_q[StSub+p].item.u0, sub_n);
          sub_a_d[2] = pick(rec_q[StSub+p].item.v0, sub_j);
          sub_b_d[2] = pick(rec_q[StSub+p].item.v0, sub_n);
          sub_a_d[3] = pick(rec_q[StSub+p].item.v0, sub_k);
          sub_b_d[3] = pick(rec_q[StSub+p].item.v0, sub_n);
        end else if (p == 1) begin
          sub_a_d[0] = pick(rec_q[StSub+p].item.u1, sub_j);
          sub_b_d[0] = pick(rec_q[StSub+p].item.u1, sub_n);
          sub_a_d[1] = pick(rec_q[StSub+p].item.u1, sub_k);
          sub_b_d[1] = pick(rec_q[StSub+p].item.u1, sub_n);
          sub_a_d[2] = pick(rec_q[StSub+p].item.v1, sub_j);
          sub_b_d[2] = pick(rec_q[StSub+p].item.v1, sub_n);
          sub_a_d[3] = pick(rec_q[StSub+p].item.v1, sub_k);
          sub_b_d[3] = pick(rec_q[StSub+p].item.v1, sub_n);
        end else begin
          sub_a_d[0] = rec_q[StSub+p].item.z[1];
          sub_b_d[0] = rec_q[StSub+p].item.z[0];
          sub_a_d[1] = rec_q[StSub+p].item.z[2];
          sub_b_d[1] = rec_q[StSub+p].item.z[0];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en) begin
      sub_a_q <= sub_a_d;
      sub_b_q <= sub_b_d;
    end
  end

  for (genvar u = 0; u < CswSubUnits; u++) begin : g_sub
    car_fp_t b_neg;

    assign b_neg = {~sub_b_q[u][FpSignBit], sub_b_q[u][FpSignBit-1:0]};

    car_fp_add_hold u_add (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (en),
        .a_i   (sub_a_q[u]),
        .b_i   (b_neg),
        .s_o   (sub_diff[u])
    );
  end

  // DERIVATIVE CONSTANTS
  // Lane l of phase p forms value 3p + l of [set][gx_u, gy_u, gx_v, gy_v] as
  // FP32(W*alpha_j or W*beta_j) * d_j + FP32(W*alpha_k or W*beta_k) * d_k.
  car_fp_t [CswLodLanes-1:0] lane_aj_d;
  car_fp_t [CswLodLanes-1:0] lane_dj_d;
  car_fp_t [CswLodLanes-1:0] lane_ak_d;
  car_fp_t [CswLodLanes-1:0] lane_dk_d;
  car_fp_t [CswLodLanes-1:0] lane_aj_q;
  car_fp_t [CswLodLanes-1:0] lane_dj_q;
  car_fp_t [CswLodLanes-1:0] lane_ak_q;
  car_fp_t [CswLodLanes-1:0] lane_dk_q;
  car_fp_t [CswLodLanes-1:0] lane_pj;
  car_fp_t [CswLodLanes-1:0] lane_pk;
  car_fp_t [CswLodLanes-1:0] lane_grad;

  always_comb begin
    csw_vertex_t n;
    csw_vertex_t j;
    csw_vertex_t k;
    lane_aj_d = '0;
    lane_dj_d = '0;
    lane_ak_d = '0;
    lane_dk_d = '0;
    n         = '0;
    j         = '0;
    k         = '0;
    for (int unsigned p = 0; p < Phases; p++) begin
      if (prim[StLod+p]) begin
        n = rec_q[StLod+p].anchor;
        j = vertex_next(n);
        k = vertex_prev(n);
        for (int unsigned l = 0; l < CswLodLanes; l++) begin
          if (p * CswLodLanes + l < CarUvSets * CswGrads) begin
            if (grad_is_y(p * CswLodLanes + l)) begin
              lane_aj_d[l] = pick(rec_q[StLod+p].wbeta_fp, j);
              lane_ak_d[l] = pick(rec_q[StLod+p].wbeta_fp, k);
            end else begin
              lane_aj_d[l] = pick(rec_q[StLod+p].walpha_fp, j);
              lane_ak_d[l] = pick(rec_q[StLod+p].walpha_fp, k);
            end
            if (grad_is_v(p * CswLodLanes + l)) begin
              lane_dj_d[l] = rec_q[StLod+p].dv[grad_set(p*CswLodLanes+l)][0];
              lane_dk_d[l] = rec_q[StLod+p].dv[grad_set(p*CswLodLanes+l)][1];
            end else begin
              lane_dj_d[l] = rec_q[StLod+p].du[grad_set(p*CswLodLanes+l)][0];
              lane_dk_d[l] = rec_q[StLod+p].du[grad_set(p*CswLodLanes+l)][1];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en) begin
      lane_aj_q <= lane_aj_d;
      lane_dj_q <= lane_dj_d;
      lane_ak_q <= lane_ak_d;
      lane_dk_q <= lane_dk_d;
    end
  end

  for (genvar l = 0; l < CswLodLanes; l++) begin : g_lane
    car_fp_mul_hold u_mul_j (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (en),
        .a_i   (lane_aj_q[l]),
        .b_i   (lane_dj_q[l]),
        .p_o   (lane_pj[l])
    );

    car_fp_mul_hold u_mul_k (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (en),
        .a_i   (lane_ak_q[l]),
        .b_i   (lane_dk_q[l]),
        .p_o   (lane_pk[l])
    );

    car_fp_add_hold u_add (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .en_i  (en),
        .a_i   (lane_pj[l]),
        .b_i   (lane_pk[l]),
        .s_o   (lane_grad[l])
    );
  end

  // STAGE ADVANCE
  always_comb begin
    valid_d  = {valid_q[Stages-2:0], load};
    rec_d[0] = rec_q[0];
    if (load) begin
      rec_d[0]      = '0;
      rec_d[0].item = head;
    end
    for (int unsigned k = 1; k < Stages; k++) begin
      rec_d[k] = rec_q[k-1];
    end

    rec_d[1].anchor = anchor_d;

    // Anchor values
    for (int unsigned s = 0; s < CarUvSets; s++) begin
      rec_d[StSub+1].un[s] = (s == 0) ? pick(rec_q[StSub].item.u0, rec_q[StSub].anchor) :
          pick(rec_q[StSub].item.u1, rec_q[StSub].anchor);
      rec_d[StSub+1].vn[s] = (s == 0) ? pick(rec_q[StSub].item.v0, rec_q[StSub].anchor) :
          pick(rec_q[StSub].item.v1, rec_q[StSub].anchor);
    end

    rec_d[StNorm+1].wprod = wprod_d;

    // Shared unit results
    for (int unsigned p = 0; p < Phases; p++) begin
      rec_d[StTermOut+p+1].walpha[p]    = walpha_prod;
      rec_d[StTermOut+p+1].wbeta[p]     = wbeta_prod;
      rec_d[StTermOut+p+1].ahat[p]      = ahat_prod;
      rec_d[StConvOut+p+1].walpha_fp[p] = walpha_fp;
      rec_d[StConvOut+p+1].wbeta_fp[p]  = wbeta_fp;
    end

    rec_d[StSubOut+1].du[0] = {sub_diff[1], sub_diff[0]};
    rec_d[StSubOut+1].dv[0] = {sub_diff[3], sub_diff[2]};
    rec_d[StSubOut+2].du[1] = {sub_diff[1], sub_diff[0]};
    rec_d[StSubOut+2].dv[1] = {sub_diff[3], sub_diff[2]};
    rec_d[StSubOut+3].dz1   = sub_diff[0];
    rec_d[StSubOut+3].dz2   = sub_diff[1];

    for (int unsigned p = 0; p < Phases; p++) begin
      for (int unsigned l = 0; l < CswLodLanes; l++) begin
        if (p * CswLodLanes + l < CarUvSets * CswGrads) begin
          rec_d[StGradOut+p+1].grad[(p*CswLodLanes+l)/CswGrads][(p*CswLodLanes+l)%CswGrads] =
              lane_grad[l];
        end
      end
    end

    rec_d[StQOut+1].qx            = qx_fp;
    rec_d[StQOut+1].qy            = qy_fp;
    rec_d[StRecipOut+1].inv_area2 = inv_area2;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (en) begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en) begin
      rec_q <= rec_d;
    end
  end

  // OUTPUT ASSEMBLY
  csw_rec_t last;

  assign last = rec_q[StLast];

  always_comb begin
    tri_d      = '0;
    tri_d.kind = CarItemToken;
    if (prim[StLast]) begin
      tri_d.kind     = CarItemPrim;
      tri_d.slot     = last.item.slot;
      tri_d.e        = last.item.e;
      tri_d.ahat     = last.ahat;
      tri_d.alpha    = last.item.alpha;
      tri_d.beta     = last.item.beta;
      tri_d.walpha   = last.walpha;
      tri_d.wbeta    = last.wbeta;
      tri_d.top_left = last.item.top_left;
      tri_d.tiles    = last.item.tiles;
      tri_d.clip     = last.item.clip;
      tri_d.msaa4x   = last.item.msaa4x;
      tri_d.pattern  = last.item.pattern;
      tri_d.sbox     = last.item.sbox;
      tri_d.nuv      = last.item.draw.nuv;
    end

    bary_d.walpha    = last.walpha;
    bary_d.wbeta     = last.wbeta;
    bary_d.alpha     = last.item.alpha;
    bary_d.beta      = last.item.beta;
    bary_d.inv_area2 = last.inv_area2;
    bary_d.z0        = last.item.z[0];
    bary_d.dz1       = last.dz1;
    bary_d.dz2       = last.dz2;
    bary_d.prim_id   = last.item.prim_id;
    bary_d.front     = last.item.front;

    lod_d            = '0;
    lod_d.qx         = last.qx;
    lod_d.qy         = last.qy;
    lod_d.deriv_exp  = '0;
    lod_d.near       = last.anchor;
    lod_d.deriv_quad = last.item.draw.deriv_quad;
    lod_d.nuv        = last.item.draw.nuv;
    for (int unsigned s = 0; s < CarUvSets; s++) begin
      if (s < 32'(last.item.draw.nuv)) begin
        lod_d.set[s].un   = last.un[s];
        lod_d.set[s].vn   = last.vn[s];
        lod_d.set[s].du_j = last.du[s][0];
        lod_d.set[s].du_k = last.du[s][1];
        lod_d.set[s].dv_j = last.dv[s][0];
        lod_d.set[s].dv_k = last.dv[s][1];
        lod_d.set[s].gx_u = last.grad[s][0];
        lod_d.set[s].gy_u = last.grad[s][1];
        lod_d.set[s].gx_v = last.grad[s][2];
        lod_d.set[s].gy_v = last.grad[s][3];
        lod_d.set[s].tex  = last.item.draw.tex[s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tri_valid_q <= 1'b0;
      slot_we_q   <= 1'b0;
    end else begin
      if (en) begin
        tri_valid_q <= valid_q[StLast];
      end
      slot_we_q <= en && prim[StLast];
    end
  end

  always_ff @(posedge clk_i) begin
    if (en && valid_q[StLast]) begin
      tri_q <= tri_d;
    end
    if (en && prim[StLast]) begin
      slot_idx_q <= last.item.slot;
      bary_q     <= bary_d;
      lod_q      <= lod_d;
    end
  end

  assign tri_valid_o = tri_valid_q;
  assign tri_o       = tri_q;
  assign slot_we_o   = slot_we_q;
  assign slot_idx_o  = slot_idx_q;
  assign bary_slot_o = bary_q;
  assign lod_slot_o  = lod_q;
  assign busy_o      = skid_valid_q || (|valid_q) || tri_valid_q;

  // CHECKS
`ifndef SYNTHESIS
  localparam int unsigned CheckW = 128;

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic ahat_consistent(csw_rec_t r);
    logic signed [CheckW-1:0] x0;
    logic signed [CheckW-1:0] y0;
    logic signed [CheckW-1:0] lhs;
    logic signed [CheckW-1:0] rhs;
    logic                     ok;
    ok = 1'b1;
    x0 = CheckW'(r.item.tiles.x0) <<< (CarTileShift + CarSubpixBits);
    y0 = CheckW'(r.item.tiles.y0) <<< (CarTileShift + CarSubpixBits);
    for (int unsigned i = 0; i < 3; i++) begin
      lhs = CheckW'(r.ahat[i]);
      rhs = CheckW'(r.walpha[i]) * x0 + CheckW'(r.wbeta[i]) * y0 +
          $signed({1'b0, r.wprod[i]}) * CheckW'(r.item.gamma[i]);
      ok = ok && (lhs == rhs);
    end
    return ok;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic ahat_ok;
  logic spacing_ok;

  always_comb begin
    ahat_ok    = ahat_consistent(last);
    spacing_ok = 1'b1;
    for (int unsigned k = 0; k + 1 < Stages; k++) begin
      if (prim[k] && prim[k+1]) begin
        spacing_ok = 1'b0;
      end
      if ((k + 2 < Stages) && prim[k] && prim[k+2]) begin
        spacing_ok = 1'b0;
      end
    end
  end
`endif

  logic prim_accept;
  logic out_prim;

  assign prim_accept = accept && (edge_i.kind == CarItemPrim);
  assign out_prim    = tri_valid_o && (tri_o.kind == CarItemPrim);

  // ASSERTIONS
  `CAR_ASSERT_KNOWN(edge_ready_known_a, edge_ready_o)
  `CAR_ASSERT_KNOWN(tri_valid_known_a, tri_valid_o)
  `CAR_ASSERT_KNOWN(slot_we_known_a, slot_we_o)
  `CAR_ASSERT(tri_known_a, tri_valid_o |-> !$isunknown(tri_o))
  `CAR_ASSERT(slot_known_a, slot_we_o |-> !$isunknown({slot_idx_o, bary_slot_o, lod_slot_o}))
  `CAR_ASSERT(edge_hold_a, edge_valid_i && !edge_ready_o |=> edge_valid_i && $stable(edge_i))
  `CAR_ASSERT(edge_kind_a, edge_valid_i |-> edge_i.kind inside {CarItemPrim, CarItemToken})
  `CAR_ASSERT(tri_hold_a, tri_valid_o && !tri_ready_i |=> tri_valid_o && $stable(tri_o))
  `CAR_ASSERT(prim_interval_a, prim_accept |=> !edge_ready_o ##1 !edge_ready_o)
  `CAR_ASSERT(prim_spacing_a, spacing_ok)
  `CAR_ASSERT(ahat_cross_a, prim[StLast] |-> ahat_ok)
  `CAR_ASSERT(slot_write_a, slot_we_o |-> out_prim && (slot_idx_o == tri_o.slot))
  `CAR_COVER(out_stall_c, tri_valid_o && !tri_ready_i)
  `CAR_COVER(entry_blocked_c, en && head_valid && head_blocked)

endmodule
