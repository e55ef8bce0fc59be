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
  // from stage s + p into its operand register, and the result of that phase reaches the
  // context no later than the cycle in which the triangle leaves stage s + CswOpLat + latency + p.
  localparam int unsigned Phases = CswPhases;
  localparam int unsigned StNorm = CswMulLat;  // w products ready
  localparam int unsigned StTerm = StNorm + 1;  // W in the context
  localparam int unsigned StTermOut = StTerm + CswOpLat + CswMulLat;  // edge 0 terms ready
  localparam int unsigned StSum = StTermOut + Phases;  // all terms in the context
  localparam int unsigned StQOut = StSum + CswSumLat + CarI2fLat;  // qx, qy ready
  localparam int unsigned StConvOut = StTermOut + CarI2fLat;  // edge 0 FP32 terms ready
  localparam int unsigned StLod = StConvOut + Phases;  // all FP32 terms and deriv_exp ready
  localparam int unsigned StGradOut = StLod + CswOpLat + CarFmulLat + CarFaddLat;
  localparam int unsigned StSub = 1;  // after the anchor index
  localparam int unsigned SubPhases = CarUvSets;  // one uv set a stage
  localparam int unsigned StSubOut = StSub + CswOpLat + CarFaddLat;
  localparam int unsigned StRecipOut = CarI2fLat + CarRecipLat;

  function automatic int unsigned max2(int unsigned a, int unsigned b);
    return (a > b) ? a : b;
  endfunction

  localparam int unsigned StLast = max2(
      max2(StGradOut + Phases, StQOut + 1), max2(StRecipOut + 1, StSubOut + SubPhases)
  );
  localparam int unsigned Stages = StLast + 1;

  // One context per triangle in flight. Triangles are at least three stages apart, so the
  // context of a new triangle was last read by the triangle Contexts ahead, which is then at
  // stage StLast or beyond.
  localparam int unsigned Contexts = (Stages + Phases - 1) / Phases;
  localparam int unsigned CtxW = $clog2(Contexts);

  // Working values are read within fifteen stages of their first write, so half as many
  // entries hold them, chosen by the context index modulo WorkEntries.
  localparam int unsigned WorkEntries = Contexts / 2;
  localparam int unsigned PhaseW = CswPhaseW;

  typedef logic [CtxW-1:0] ctx_t;
  typedef logic [PhaseW-1:0] phase_t;

  // STORE READS
  // Neither store has a power-of-two size, so reads compare the index with each entry and give
  // zero for an index that has none.
  function automatic csw_ctx_t ctx_at(csw_ctx_t [Contexts-1:0] store, ctx_t tag);
    csw_ctx_t value;
    value = '0;
    for (int unsigned c = 0; c < Contexts; c++) begin
      if (tag == ctx_t'(c)) begin
        value |= store[c];
      end
    end
    return value;
  endfunction

  function automatic csw_work_t work_at(csw_work_t [WorkEntries-1:0] store, ctx_t tag);
    csw_work_t value;
    value = '0;
    for (int unsigned c = 0; c < WorkEntries; c++) begin
      if ((tag == ctx_t'(c)) || (tag == ctx_t'(c + WorkEntries))) begin
        value |= store[c];
      end
    end
    return value;
  endfunction

  // ENTRY
  logic                        entry_held;
  // verilator lint_off UNUSEDSIGNAL
  csw_entry_t                  head;        // its kind is read by the entry alone
  // verilator lint_on UNUSEDSIGNAL
  logic                        load;
  logic                        load_prim;
  logic                        en;

  // PIPELINE
  // Each stage holds a valid bit, the item kind and, for a triangle, its context index.
  logic           [Stages-1:0] valid_q;
  logic           [Stages-1:0] prim_q;
  logic           [Stages-1:0] prim;
  ctx_t                        tag_q        [     Stages];
  ctx_t                        alloc_q;
  csw_ctx_t  [   Contexts-1:0] ctx_q;
  csw_work_t [WorkEntries-1:0] work_q;

  // Context read by each unit, which uses a few of its fields
  // verilator lint_off UNUSEDSIGNAL
  csw_ctx_t                    term_ctx;
  csw_ctx_t                    sub_ctx;
  csw_ctx_t                    lane_ctx;
  csw_ctx_t                    sum_ctx;
  csw_work_t                   term_work;
  csw_work_t                   conv_work;
  csw_work_t                   lane_work;
  csw_work_t                   last_work;
  // verilator lint_on UNUSEDSIGNAL

  // A stalled output holds every stage. Shared units run on and write their results into the
  // context, which the triangle reads once it reaches the stage that needs them.
  assign en   = !tri_valid_o || tri_ready_i;
  assign prim = valid_q & prim_q;

  car_setup_weight_entry u_entry (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .edge_valid_i(edge_valid_i),
      .edge_ready_o(edge_ready_o),
      .edge_i      (edge_i),
      .en_i        (en),
      .ahead_i     (prim[0] || prim[1]),
      .head_o      (head),
      .load_o      (load),
      .load_prim_o (load_prim),
      .held_o      (entry_held)
  );

  // STAGE ADVANCE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      prim_q  <= '0;
      alloc_q <= '0;
    end else if (en) begin
      valid_q <= {valid_q[Stages-2:0], load};
      prim_q  <= {prim_q[Stages-2:0], load_prim};
      if (load_prim) begin
        alloc_q <= (alloc_q == ctx_t'(Contexts - 1)) ? '0 : alloc_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_prim) begin
      tag_q[0] <= alloc_q;
    end
    for (int unsigned k = 1; k < Stages; k++) begin
      if (en && prim[k-1]) begin
        tag_q[k] <= tag_q[k-1];
      end
    end
  end

  // STAGE 0 COPY OF 2A
  car_edge_t entry_area2_q;

  always_ff @(posedge clk_i) begin
    if (load_prim) begin
      entry_area2_q <= head.area2;
    end
  end

  // ANCHOR VERTEX
  // The compare reads the stage 0 w held by the w product block.
  car_fp_t     [2:0] entry_w;
  csw_vertex_t       anchor_d;
  logic              anchor_we;

  assign anchor_we = en && prim[0];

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
  car_wprod_t [2:0] wprod;
  logic             wprod_valid;
  logic             wprod_tag_valid;
  ctx_t             wprod_tag;

  car_setup_weight_wprod u_wprod (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(load_prim),
      .w_i    (head.w),
      .w_o    (entry_w),
      .valid_o(wprod_valid),
      .wprod_o(wprod)
  );

  car_delay #(
      .Width (CtxW),
      .Cycles(1 + CswMulLat)
  ) u_wprod_tag (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(load_prim),
      .d_i    (alloc_q),
      .valid_o(wprod_tag_valid),
      .q_o    (wprod_tag)
  );

  // ISSUE OF THE SHARED UNITS
  // At most one of the three stages in front of a unit holds a triangle.
  logic   term_issue;
  ctx_t   term_tag;
  phase_t term_phase;
  logic   sub_issue;
  ctx_t   sub_tag;
  phase_t sub_phase;
  logic   lane_issue;
  ctx_t   lane_tag;
  phase_t lane_phase;

  always_comb begin
    term_issue = 1'b0;
    term_tag   = '0;
    term_phase = '0;
    sub_issue  = 1'b0;
    sub_tag    = '0;
    sub_phase  = '0;
    lane_issue = 1'b0;
    lane_tag   = '0;
    lane_phase = '0;
    for (int unsigned p = 0; p < Phases; p++) begin
      if (prim[StTerm+p]) begin
        term_issue = en;
        term_tag   = tag_q[StTerm+p];
        term_phase = phase_t'(p);
      end
      if ((p < SubPhases) && prim[StSub+p]) begin
        sub_issue = en;
        sub_tag   = tag_q[StSub+p];
        sub_phase = phase_t'(p);
      end
      if (prim[StLod+p]) begin
        lane_issue = en;
        lane_tag   = tag_q[StLod+p];
        lane_phase = phase_t'(p);
      end
    end
  end

  assign term_ctx  = ctx_at(ctx_q, term_tag);
  assign sub_ctx   = ctx_at(ctx_q, sub_tag);
  assign lane_ctx  = ctx_at(ctx_q, lane_tag);
  assign term_work = work_at(work_q, term_tag);
  assign lane_work = work_at(work_q, lane_tag);

  // WEIGHTED TERMS
  logic       walpha_valid;
  car_wab_t   walpha_prod;
  car_wab_t   wbeta_prod;
  car_ahat_t  ahat_prod;
  ctx_t       prod_tag;
  phase_t     prod_phase;
  car_wprod_t term_w;
  car_ab_t    term_alpha;
  car_ab_t    term_beta;
  car_edge_t  term_e;

  always_comb begin
    term_w     = '0;
    term_alpha = '0;
    term_beta  = '0;
    term_e     = '0;
    for (int unsigned p = 0; p < Phases; p++) begin
      if (term_phase == phase_t'(p)) begin
        term_w     = term_work.wprod[p];
        term_alpha = term_ctx.item.alpha[p];
        term_beta  = term_ctx.item.beta[p];
        term_e     = term_ctx.item.e[p];
      end
    end
  end

  car_setup_weight_terms #(
      .CtxW(CtxW)
  ) u_terms (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .issue_i (term_issue),
      .tag_i   (term_tag),
      .phase_i (term_phase),
      .w_i     (term_w),
      .alpha_i (term_alpha),
      .beta_i  (term_beta),
      .e_i     (term_e),
      .valid_o (walpha_valid),
      .walpha_o(walpha_prod),
      .wbeta_o (wbeta_prod),
      .ahat_o  (ahat_prod),
      .tag_o   (prod_tag),
      .phase_o (prod_phase)
  );

  // FP32 OF W*ALPHA AND W*BETA
  logic                                       conv_valid;
  ctx_t                                       conv_tag;
  phase_t                                     conv_phase;
  car_fp_t                                    walpha_fp;
  car_fp_t                                    wbeta_fp;
  csw_exp_t                                   term_exp;
  logic     [CarUvSets-1:0][CarDerivExpW-1:0] deriv_exp;
  logic                                       deriv_last;

  assign conv_work = work_at(work_q, conv_tag);

  car_setup_weight_conv #(
      .CtxW(CtxW)
  ) u_conv (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (walpha_valid),
      .walpha_i   (walpha_prod),
      .wbeta_i    (wbeta_prod),
      .tag_i      (prod_tag),
      .phase_i    (prod_phase),
      .term_exp_i (conv_work.term_exp),
      .diff_exp_i (conv_work.diff_exp),
      .valid_o    (conv_valid),
      .tag_o      (conv_tag),
      .phase_o    (conv_phase),
      .walpha_fp_o(walpha_fp),
      .wbeta_fp_o (wbeta_fp),
      .term_exp_o (term_exp),
      .last_o     (deriv_last),
      .deriv_exp_o(deriv_exp)
  );

  // SUMS OF W*ALPHA AND W*BETA
  logic    sum_issue;
  logic    q_valid;
  ctx_t    q_tag;
  car_fp_t qx_fp;
  car_fp_t qy_fp;

  assign sum_issue = en && prim[StSum];
  assign sum_ctx   = ctx_at(ctx_q, tag_q[StSum]);

  car_setup_weight_sums #(
      .CtxW(CtxW)
  ) u_sums (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .issue_i (sum_issue),
      .tag_i   (tag_q[StSum]),
      .walpha_i(sum_ctx.walpha),
      .wbeta_i (sum_ctx.wbeta),
      .valid_o (q_valid),
      .tag_o   (q_tag),
      .qx_o    (qx_fp),
      .qy_o    (qy_fp)
  );

  // RECIPROCAL OF 2A
  logic    recip_issue;
  car_fp_t area2_fp;
  car_fp_t inv_area2;
  logic    recip_valid;
  logic    recip_tag_valid;
  logic    area2_fp_valid;
  logic    inv_area2_valid;
  ctx_t    recip_tag;

  assign recip_issue = en && prim[0];

  car_int2fp #(
      .InW(CarEdgeW)
  ) u_area2_i2f (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(recip_issue),
      .a_i    (entry_area2_q),
      .valid_o(area2_fp_valid),
      .f_o    (area2_fp)
  );

  car_recip u_recip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(area2_fp_valid),
      .x_i    (area2_fp),
      .valid_o(inv_area2_valid),
      .r_o    (inv_area2)
  );

  car_delay #(
      .Width (CtxW),
      .Cycles(CarI2fLat + CarRecipLat)
  ) u_recip_tag (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(recip_issue),
      .d_i    (tag_q[0]),
      .valid_o(recip_tag_valid),
      .q_o    (recip_tag)
  );

  assign recip_valid = inv_area2_valid;

  // UV DIFFERENCES
  csw_vertex_set_t            entry_vertex;
  car_fp_t  [  CarUvSets-1:0] sub_un;
  car_fp_t  [  CarUvSets-1:0] sub_vn;
  logic                       diff_valid;
  ctx_t                       diff_tag;
  phase_t                     diff_phase;
  car_fp_t  [CswSubUnits-1:0] sub_diff;
  csw_exp_t                   diff_exp;

  assign entry_vertex = head.uv;

  car_setup_weight_diff #(
      .CtxW(CtxW)
  ) u_diff (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .load_i    (load_prim),
      .load_sel_i(alloc_q[0]),
      .vertex_i  (entry_vertex),
      .issue_i   (sub_issue),
      .tag_i     (sub_tag),
      .phase_i   (sub_phase),
      .anchor_i  (sub_ctx.anchor),
      .nuv_i     (sub_ctx.item.nuv),
      .un_o      (sub_un),
      .vn_o      (sub_vn),
      .valid_o   (diff_valid),
      .tag_o     (diff_tag),
      .phase_o   (diff_phase),
      .diff_o    (sub_diff),
      .exp_o     (diff_exp)
  );

  // DERIVATIVE CONSTANTS
  logic                      grad_valid;
  ctx_t                      grad_tag;
  phase_t                    grad_phase;
  car_fp_t [CswLodLanes-1:0] lane_grad;

  car_setup_weight_lanes #(
      .CtxW(CtxW)
  ) u_lanes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .issue_i    (lane_issue),
      .tag_i      (lane_tag),
      .phase_i    (lane_phase),
      .walpha_fp_i(lane_work.walpha_fp),
      .wbeta_fp_i (lane_work.wbeta_fp),
      .deriv_exp_i(lane_ctx.deriv_exp),
      .anchor_i   (lane_ctx.anchor),
      .du_i       (lane_ctx.du),
      .dv_i       (lane_ctx.dv),
      .valid_o    (grad_valid),
      .tag_o      (grad_tag),
      .phase_o    (grad_phase),
      .grad_o     (lane_grad)
  );

  // CONTEXT AND WORKING STORES
  car_setup_weight_store #(
      .Contexts   (Contexts),
      .WorkEntries(WorkEntries),
      .CtxW       (CtxW)
  ) u_store (
      .clk_i        (clk_i),
      .load_i       (load_prim),
      .load_tag_i   (alloc_q),
      .item_i       (head.item),
      .anchor_we_i  (anchor_we),
      .anchor_tag_i (tag_q[0]),
      .anchor_i     (anchor_d),
      .uvn_we_i     (sub_issue && (sub_phase == '0)),
      .uvn_tag_i    (sub_tag),
      .un_i         (sub_un),
      .vn_i         (sub_vn),
      .wprod_valid_i(wprod_valid),
      .wprod_tag_i  (wprod_tag),
      .wprod_i      (wprod),
      .prod_valid_i (walpha_valid),
      .prod_tag_i   (prod_tag),
      .prod_phase_i (prod_phase),
      .walpha_i     (walpha_prod),
      .wbeta_i      (wbeta_prod),
      .ahat_i       (ahat_prod),
      .conv_valid_i (conv_valid),
      .conv_tag_i   (conv_tag),
      .conv_phase_i (conv_phase),
      .walpha_fp_i  (walpha_fp),
      .wbeta_fp_i   (wbeta_fp),
      .term_exp_i   (term_exp),
      .deriv_we_i   (deriv_last),
      .deriv_exp_i  (deriv_exp),
      .q_valid_i    (q_valid),
      .q_tag_i      (q_tag),
      .qx_i         (qx_fp),
      .qy_i         (qy_fp),
      .recip_valid_i(recip_valid),
      .recip_tag_i  (recip_tag),
      .inv_area2_i  (inv_area2),
      .diff_valid_i (diff_valid),
      .diff_tag_i   (diff_tag),
      .diff_phase_i (diff_phase),
      .diff_i       (sub_diff),
      .diff_exp_i   (diff_exp),
      .grad_valid_i (grad_valid),
      .grad_tag_i   (grad_tag),
      .grad_phase_i (grad_phase),
      .grad_i       (lane_grad),
      .ctx_o        (ctx_q),
      .work_o       (work_q)
  );

  // OUTPUT ASSEMBLY
  csw_ctx_t last;

  assign last      = ctx_at(ctx_q, tag_q[StLast]);
  assign last_work = work_at(work_q, tag_q[StLast]);

  car_setup_weight_out u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (en),
      .valid_i    (valid_q[StLast]),
      .prim_i     (prim[StLast]),
      .ctx_i      (last),
      .work_i     (last_work),
      .tri_valid_o(tri_valid_o),
      .tri_ready_i(tri_ready_i),
      .tri_o      (tri_o),
      .slot_we_o  (slot_we_o),
      .slot_idx_o (slot_idx_o),
      .bary_slot_o(bary_slot_o),
      .lod_slot_o (lod_slot_o)
  );

  assign busy_o = entry_held || (|valid_q) || tri_valid_o;

  // CHECKS
`ifndef SYNTHESIS
  localparam int unsigned CheckW = 128;

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic ahat_consistent(car_wab_t walpha, car_wab_t wbeta, car_ahat_t ahat,
                                           car_wprod_t w, car_gamma_t gamma, car_tile_box_t tiles);
    logic signed [CheckW-1:0] x0;
    logic signed [CheckW-1:0] y0;
    logic signed [CheckW-1:0] rhs;
    x0  = CheckW'(tiles.x0) <<< (CarTileShift + CarSubpixBits);
    y0  = CheckW'(tiles.y0) <<< (CarTileShift + CarSubpixBits);
    rhs = CheckW'(walpha) * x0 + CheckW'(wbeta) * y0 + $signed({1'b0, w}) * CheckW'(gamma);
    return CheckW'(ahat) == rhs;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // W gamma is formed by this check alone, so gamma is kept beside the skid buffer and the
  // contexts in simulation only.
  car_gamma_t [2:0] skid_gamma_q;
  car_gamma_t [2:0] head_gamma;
  car_gamma_t [2:0] gamma_q    [Contexts];

  assign head_gamma = entry_held ? skid_gamma_q : edge_i.gamma;

  always_ff @(posedge clk_i) begin
    if (edge_valid_i && edge_ready_o) begin
      skid_gamma_q <= edge_i.gamma;
    end
    if (load_prim) begin
      gamma_q[alloc_q] <= head_gamma;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  csw_ctx_t  prod_ctx;
  csw_work_t prod_work;
  // verilator lint_on UNUSEDSIGNAL
  logic      ahat_ok;
  logic      spacing_ok;
  logic      tags_ok;

  assign prod_ctx  = ctx_at(ctx_q, prod_tag);
  assign prod_work = work_at(work_q, prod_tag);

  // Phase 3 does not exist and fails the check
  always_comb begin
    ahat_ok = 1'b0;
    for (int unsigned p = 0; p < Phases; p++) begin
      if (prod_phase == phase_t'(p)) begin
        ahat_ok = ahat_consistent(
          walpha_prod,
          wbeta_prod,
          ahat_prod,
          prod_work.wprod[p],
          gamma_q[prod_tag][p],
          prod_ctx.item.tiles
        );
      end
    end
  end

  // Triangles in flight hold distinct contexts
  always_comb begin
    spacing_ok = 1'b1;
    tags_ok = 1'b1;
    for (int unsigned k = 0; k + 1 < Stages; k++) begin
      if (prim[k] && prim[k+1]) begin
        spacing_ok = 1'b0;
      end
      if ((k + 2 < Stages) && prim[k] && prim[k+2]) begin
        spacing_ok = 1'b0;
      end
      for (int unsigned m = k + 1; m < Stages; m++) begin
        if (prim[k] && prim[m] && (tag_q[k] == tag_q[m])) begin
          tags_ok = 1'b0;
        end
      end
    end
  end
`endif

  // ASSERTIONS
  `CAR_ASSERT_INIT(contexts_a, (Phases * Contexts >= Stages) && (Contexts % 2 == 0))
  `CAR_ASSERT_INIT(
      work_entries_a,
      (StLod + Phases * WorkEntries > StLast) && (StSub + Phases * WorkEntries > StLod) && (StTerm + Phases * WorkEntries > StLod + Phases - 1))
  `CAR_ASSERT(prim_spacing_a, spacing_ok)
  `CAR_ASSERT(context_unique_a, tags_ok)
  `CAR_ASSERT(ahat_cross_a, walpha_valid |-> ahat_ok)
  `CAR_ASSERT(wprod_tag_a, wprod_valid == wprod_tag_valid)
  `CAR_ASSERT(recip_tag_a, inv_area2_valid == recip_tag_valid)

endmodule
