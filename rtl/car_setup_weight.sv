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
  localparam int unsigned Phases = 3;
  localparam int unsigned StNorm = CswMulLat;  // w products ready
  localparam int unsigned StTerm = StNorm + 1;  // W in the context
  localparam int unsigned StTermOut = StTerm + CswOpLat + CswMulLat;  // edge 0 terms ready
  localparam int unsigned StSum = StTermOut + Phases;  // all terms in the context
  localparam int unsigned StQOut = StSum + CswSumLat + CarI2fLat;  // qx, qy ready
  localparam int unsigned StConvOut = StTermOut + CarI2fLat;  // edge 0 FP32 terms ready
  localparam int unsigned StLod = StConvOut + Phases;  // all FP32 terms and deriv_exp ready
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

  // verilator lint_off UNUSEDSIGNAL
  function automatic csw_exp_t exp_of(car_fp_t value);
    return value[CarFpW-2-:CswExpW];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic csw_exp_t exp_max(csw_exp_t a, csw_exp_t b);
    return (a > b) ? a : b;
  endfunction

  // Multiply by 2^-shift. W alpha and W beta are integers of at most 65 bits, so nothing reaches
  // the denormal range for any shift the rule can give.
  function automatic car_fp_t scale_down(car_fp_t value, logic [CarDerivExpW-1:0] shift);
    car_fp_t result;
    result = value;
    if (exp_of(value) <= CswExpW'(shift)) begin
      result[CarFpW-2:0] = '0;
    end else begin
      result[CarFpW-2-:CswExpW] = exp_of(value) - CswExpW'(shift);
    end
    return result;
  endfunction

  localparam int unsigned StLast = max2(
      max2(StGradOut + Phases, StQOut + 1), max2(StRecipOut + 1, StSubOut + Phases)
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
  localparam int unsigned PhaseW = 2;
  localparam int unsigned TermChunkW = 8;  // partial products of the weighted terms

  typedef logic [CtxW-1:0] ctx_t;
  typedef logic [PhaseW-1:0] phase_t;

  localparam int unsigned WorkW = $clog2(WorkEntries);

  typedef logic [WorkW-1:0] work_t;

  function automatic work_t work_index(ctx_t tag);
    return WorkW'((tag >= ctx_t'(WorkEntries)) ? tag - ctx_t'(WorkEntries) : tag);
  endfunction

  // STORE READS
  // Neither store has a power-of-two size, so reads compare the index with each entry and give
  // zero for an index that has none.
  function automatic csw_ctx_t ctx_at(csw_ctx_t store[Contexts], ctx_t tag);
    csw_ctx_t value;
    value = '0;
    for (int unsigned c = 0; c < Contexts; c++) begin
      if (tag == ctx_t'(c)) begin
        value |= store[c];
      end
    end
    return value;
  endfunction

  function automatic csw_work_t work_at(csw_work_t store[WorkEntries], ctx_t tag);
    csw_work_t value;
    value = '0;
    for (int unsigned c = 0; c < WorkEntries; c++) begin
      if ((tag == ctx_t'(c)) || (tag == ctx_t'(c + WorkEntries))) begin
        value |= store[c];
      end
    end
    return value;
  endfunction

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
  logic                        load_prim;
  logic                        en;

  // PIPELINE
  // Each stage holds a valid bit, the item kind and, for a triangle, its context index.
  logic           [Stages-1:0] valid_q;
  logic           [Stages-1:0] prim_q;
  logic           [Stages-1:0] prim;
  ctx_t                        tag_q        [     Stages];
  ctx_t                        alloc_q;
  csw_ctx_t                    ctx_q        [   Contexts];
  csw_work_t                   work_q       [WorkEntries];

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

  // A stalled output holds every stage. Shared units run on and write their results into the
  // context, which the triangle reads once it reaches the stage that needs them.
  assign en           = !tri_valid_q || tri_ready_i;
  assign prim         = valid_q & prim_q;

  // ENTRY
  assign edge_ready_o = !skid_valid_q && (gap_q == '0);
  assign accept       = edge_valid_i && edge_ready_o;
  assign head_valid   = skid_valid_q || accept;
  assign head         = skid_valid_q ? skid_q : edge_i;

  // Hold a triangle back while either of the two stages ahead holds one, which keeps the
  // three-stage windows of the shared units free after a stall.
  assign head_blocked = (head.kind == CarItemPrim) && (prim[0] || prim[1]);
  assign load         = en && head_valid && !head_blocked;
  assign load_prim    = load && (head.kind == CarItemPrim);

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

  // STAGE 0 COPIES
  car_fp_t   [2:0] entry_w_q;
  car_edge_t       entry_area2_q;

  always_ff @(posedge clk_i) begin
    if (load_prim) begin
      entry_w_q     <= head.w;
      entry_area2_q <= head.area2;
    end
  end

  // VERTEX VALUES
  // Read in stages 1 to 3 only. Triangles are at least three stages apart and the context index
  // counts up by one, so two buffers chosen by its low bit never hold a value still to be read.
  csw_vertex_set_t vertex_q   [2];
  csw_vertex_set_t vertex_set;

  always_ff @(posedge clk_i) begin
    if (load_prim) begin
      vertex_q[alloc_q[0]] <= '{z: head.z, u0: head.u0, v0: head.v0, u1: head.u1, v1: head.v1};
    end
  end

  // ANCHOR VERTEX
  csw_vertex_t anchor_d;
  logic        anchor_we;

  assign anchor_we = en && prim[0];

  always_comb begin
    if ((entry_w_q[0] <= entry_w_q[1]) && (entry_w_q[0] <= entry_w_q[2])) begin
      anchor_d = csw_vertex_t'(0);
    end else if (entry_w_q[1] <= entry_w_q[2]) begin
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
      if (prim[StSub+p]) begin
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
  logic       term_valid_q;
  ctx_t       term_tag_q;
  phase_t     term_phase_q;
  car_wprod_t term_w_q;
  car_ab_t    term_alpha_q;
  car_ab_t    term_beta_q;
  car_edge_t  term_e_q;
  logic       walpha_valid;
  logic       wbeta_valid;
  logic       ahat_valid;
  car_wab_t   walpha_prod;
  car_wab_t   wbeta_prod;
  car_ahat_t  ahat_prod;
  logic       prod_tag_valid;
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

  // COPIES OF W PER MULTIPLIER CHUNK
  localparam int unsigned AbChunks = (CarAbW + TermChunkW - 1) / TermChunkW;
  localparam int unsigned EdgeChunks = (CarEdgeW + TermChunkW - 1) / TermChunkW;

  logic [AbChunks-1:0][CarWprodW-1:0] walpha_w_d;
  logic [AbChunks-1:0][CarWprodW-1:0] walpha_w_q;
  logic [AbChunks-1:0][CarWprodW-1:0] wbeta_w_d;
  logic [AbChunks-1:0][CarWprodW-1:0] wbeta_w_q;
  logic [EdgeChunks-1:0][CarWprodW-1:0] ahat_w_d;
  logic [EdgeChunks-1:0][CarWprodW-1:0] ahat_w_q;
  logic [AbChunks*TermChunkW-1:0] alpha_pad;
  logic [AbChunks*TermChunkW-1:0] beta_pad;
  logic [EdgeChunks*TermChunkW-1:0] e_pad;

  assign alpha_pad = (AbChunks * TermChunkW)'(term_alpha);
  assign beta_pad  = (AbChunks * TermChunkW)'(term_beta);
  assign e_pad     = (EdgeChunks * TermChunkW)'(term_e);

  for (genvar j = 0; j < AbChunks; j++) begin : g_ab_copy
    assign walpha_w_d[j] = (alpha_pad[j*TermChunkW+:TermChunkW] == '0) ? '0 : term_w;
    assign wbeta_w_d[j]  = (beta_pad[j*TermChunkW+:TermChunkW] == '0) ? '0 : term_w;
  end

  for (genvar j = 0; j < EdgeChunks; j++) begin : g_edge_copy
    assign ahat_w_d[j] = (e_pad[j*TermChunkW+:TermChunkW] == '0) ? '0 : term_w;
  end

  always_ff @(posedge clk_i) begin
    if (term_issue) begin
      walpha_w_q <= walpha_w_d;
      wbeta_w_q  <= wbeta_w_d;
      ahat_w_q   <= ahat_w_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_q <= 1'b0;
    end else begin
      term_valid_q <= term_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (term_issue) begin
      term_tag_q   <= term_tag;
      term_phase_q <= term_phase;
      term_w_q     <= term_w;
      term_alpha_q <= term_alpha;
      term_beta_q  <= term_beta;
      term_e_q     <= term_e;
    end
  end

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
      .p_o     (walpha_prod)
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
      .p_o     (wbeta_prod)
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
      .p_o     (ahat_prod)
  );

  car_delay #(
      .Width (CtxW + PhaseW),
      .Cycles(CswMulLat)
  ) u_prod_tag (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(term_valid_q),
      .d_i    ({term_tag_q, term_phase_q}),
      .valid_o(prod_tag_valid),
      .q_o    ({prod_tag, prod_phase})
  );

  // FP32 OF W*ALPHA AND W*BETA
  logic                                       conv_valid;
  logic                                       conv_tag_valid;
  logic                                       walpha_fp_valid;
  logic                                       wbeta_fp_valid;
  ctx_t                                       conv_tag;
  phase_t                                     conv_phase;
  car_fp_t                                    walpha_fp;
  car_fp_t                                    wbeta_fp;
  csw_exp_t                                   term_exp;
  logic     [CarUvSets-1:0][  CswExpAddW-1:0] exp_total;
  logic     [CarUvSets-1:0][CarDerivExpW-1:0] deriv_exp;
  logic                                       deriv_last;
  logic     [CarUvSets-1:0]                   set_used;

  car_int2fp #(
      .InW(CarWabW)
  ) u_walpha_i2f (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(walpha_valid),
      .a_i    (walpha_prod),
      .valid_o(walpha_fp_valid),
      .f_o    (walpha_fp)
  );

  car_int2fp #(
      .InW(CarWabW)
  ) u_wbeta_i2f (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(wbeta_valid),
      .a_i    (wbeta_prod),
      .valid_o(wbeta_fp_valid),
      .f_o    (wbeta_fp)
  );

  car_delay #(
      .Width (CtxW + PhaseW),
      .Cycles(CarI2fLat)
  ) u_conv_tag (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(walpha_valid),
      .d_i    ({prod_tag, prod_phase}),
      .valid_o(conv_tag_valid),
      .q_o    ({conv_tag, conv_phase})
  );

  assign conv_valid = walpha_fp_valid;
  assign deriv_last = conv_valid && (conv_phase == phase_t'(Phases - 1));

  // DERIVATIVE EXPONENT OFFSETS
  // The largest term exponent builds up over the three phases. The differences of both sets are
  // in the context before the last phase arrives, so each set's deriv_exp is set with it.
  assign conv_work  = work_at(work_q, conv_tag);

  always_comb begin
    term_exp = exp_max(exp_of(walpha_fp), exp_of(wbeta_fp));
    if (conv_phase != '0) begin
      term_exp = exp_max(term_exp, conv_work.term_exp);
    end
    for (int unsigned s = 0; s < CarUvSets; s++) begin
      exp_total[s] = CswExpAddW'(term_exp) + CswExpAddW'(conv_work.diff_exp[s]);
      if (exp_total[s] > CswExpAddW'(CswDerivBias)) begin
        deriv_exp[s] = CarDerivExpW'(exp_total[s] - CswExpAddW'(CswDerivBias));
      end else begin
        deriv_exp[s] = '0;
      end
      set_used[s] = conv_work.diff_exp[s] != '0;
    end
  end

  // SUMS OF W*ALPHA AND W*BETA
  logic        [         2:0][CswWSumW-1:0] qx_rows;
  logic        [         2:0][CswWSumW-1:0] qy_rows;
  logic        [CswWSumW-1:0]               qx_sum;
  logic        [CswWSumW-1:0]               qx_carry;
  logic        [CswWSumW-1:0]               qy_sum;
  logic        [CswWSumW-1:0]               qy_carry;
  logic                                     sum_issue;
  logic                                     sum_valid_q;
  ctx_t                                     sum_tag_q;
  logic        [CswWSumW-1:0]               qx_sum_q;
  logic        [CswWSumW-1:0]               qx_carry_q;
  logic        [CswWSumW-1:0]               qy_sum_q;
  logic        [CswWSumW-1:0]               qy_carry_q;
  logic                                     qx_int_valid;
  logic                                     qy_int_valid;
  logic signed [CswWSumW-1:0]               qx_int;
  logic signed [CswWSumW-1:0]               qy_int;
  car_fp_t                                  qx_fp;
  car_fp_t                                  qy_fp;
  logic                                     q_valid;
  logic                                     q_tag_valid;
  logic                                     qx_fp_valid;
  logic                                     qy_fp_valid;
  ctx_t                                     q_tag;

  assign sum_issue = en && prim[StSum];
  assign sum_ctx   = ctx_at(ctx_q, tag_q[StSum]);

  for (genvar i = 0; i < 3; i++) begin : g_qrows
    assign qx_rows[i] = CswWSumW'(sum_ctx.walpha[i]);
    assign qy_rows[i] = CswWSumW'(sum_ctx.wbeta[i]);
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
      sum_valid_q <= sum_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_issue) begin
      sum_tag_q  <= tag_q[StSum];
      qx_sum_q   <= qx_sum;
      qx_carry_q <= qx_carry;
      qy_sum_q   <= qy_sum;
      qy_carry_q <= qy_carry;
    end
  end

  car_setup_weight_cpa #(
      .Width(CswWSumW)
  ) u_qx_cpa (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(sum_valid_q),
      .a_i    (qx_sum_q),
      .b_i    (qx_carry_q),
      .valid_o(qx_int_valid),
      .s_o    (qx_int)
  );

  car_setup_weight_cpa #(
      .Width(CswWSumW)
  ) u_qy_cpa (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(sum_valid_q),
      .a_i    (qy_sum_q),
      .b_i    (qy_carry_q),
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
      .f_o    (qx_fp)
  );

  car_int2fp #(
      .InW(CswWSumW)
  ) u_qy_i2f (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(qy_int_valid),
      .a_i    (qy_int),
      .valid_o(qy_fp_valid),
      .f_o    (qy_fp)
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
      .q_o    (q_tag)
  );

  assign q_valid = qx_fp_valid;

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

  // UV AND DEPTH DIFFERENCES
  // Phase 0 takes set 0, phase 1 set 1 and phase 2 the two depth deltas.
  car_fp_t     [CswSubUnits-1:0] sub_a_d;
  car_fp_t     [CswSubUnits-1:0] sub_b_d;
  logic                          sub_on_d;  // the set of this phase is enabled
  logic                          sub_valid_q;
  ctx_t                          sub_tag_q;
  phase_t                        sub_phase_q;
  logic                          sub_on_q;
  car_fp_t     [CswSubUnits-1:0] sub_a_q;
  car_fp_t     [CswSubUnits-1:0] sub_b_q;
  car_fp_t     [CswSubUnits-1:0] sub_diff;
  csw_vertex_t                   sub_n;
  csw_vertex_t                   sub_j;
  csw_vertex_t                   sub_k;
  logic                          diff_valid;
  logic                          diff_tag_valid;
  logic        [CswSubUnits-1:0] sub_diff_valid;
  ctx_t                          diff_tag;
  phase_t                        diff_phase;
  logic                          diff_on;
  csw_exp_t                      diff_exp;

  assign vertex_set = vertex_q[sub_tag[0]];

  always_comb begin
    sub_a_d  = '0;
    sub_b_d  = '0;
    sub_on_d = 1'b0;
    sub_n    = sub_ctx.anchor;
    sub_j    = vertex_next(sub_n);
    sub_k    = vertex_prev(sub_n);
    unique case (sub_phase)
      phase_t'(0): begin
        sub_a_d[0] = pick(vertex_set.u0, sub_j);
        sub_b_d[0] = pick(vertex_set.u0, sub_n);
        sub_a_d[1] = pick(vertex_set.u0, sub_k);
        sub_b_d[1] = pick(vertex_set.u0, sub_n);
        sub_a_d[2] = pick(vertex_set.v0, sub_j);
        sub_b_d[2] = pick(vertex_set.v0, sub_n);
        sub_a_d[3] = pick(vertex_set.v0, sub_k);
        sub_b_d[3] = pick(vertex_set.v0, sub_n);
        sub_on_d   = sub_ctx.item.draw.nuv != '0;
      end
      phase_t'(1): begin
        sub_a_d[0] = pick(vertex_set.u1, sub_j);
        sub_b_d[0] = pick(vertex_set.u1, sub_n);
        sub_a_d[1] = pick(vertex_set.u1, sub_k);
        sub_b_d[1] = pick(vertex_set.u1, sub_n);
        sub_a_d[2] = pick(vertex_set.v1, sub_j);
        sub_b_d[2] = pick(vertex_set.v1, sub_n);
        sub_a_d[3] = pick(vertex_set.v1, sub_k);
        sub_b_d[3] = pick(vertex_set.v1, sub_n);
        sub_on_d   = sub_ctx.item.draw.nuv == 2'd2;
      end
      default: begin
        sub_a_d[0] = vertex_set.z[1];
        sub_b_d[0] = vertex_set.z[0];
        sub_a_d[1] = vertex_set.z[2];
        sub_b_d[1] = vertex_set.z[0];
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sub_valid_q <= 1'b0;
    end else begin
      sub_valid_q <= sub_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sub_issue) begin
      sub_tag_q   <= sub_tag;
      sub_phase_q <= sub_phase;
      sub_on_q    <= sub_on_d;
      sub_a_q     <= sub_a_d;
      sub_b_q     <= sub_b_d;
    end
  end

  for (genvar u = 0; u < CswSubUnits; u++) begin : g_sub
    car_fp_t b_neg;

    assign b_neg = {~sub_b_q[u][FpSignBit], sub_b_q[u][FpSignBit-1:0]};

    car_fp_add u_add (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(sub_valid_q),
        .a_i    (sub_a_q[u]),
        .b_i    (b_neg),
        .valid_o(sub_diff_valid[u]),
        .s_o    (sub_diff[u])
    );
  end

  car_delay #(
      .Width (CtxW + PhaseW + 1),
      .Cycles(CarFaddLat)
  ) u_diff_tag (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(sub_valid_q),
      .d_i    ({sub_tag_q, sub_phase_q, sub_on_q}),
      .valid_o(diff_tag_valid),
      .q_o    ({diff_tag, diff_phase, diff_on})
  );

  assign diff_valid = sub_diff_valid[0];

  // Largest difference exponent of the set, zero for a disabled set
  always_comb begin
    diff_exp = exp_max(
      exp_max(
        exp_of(sub_diff[0]), exp_of(sub_diff[1])
      ),
      exp_max(
        exp_of(sub_diff[2]), exp_of(sub_diff[3]))
    );
    if (!diff_on) begin
      diff_exp = '0;
    end
  end

  // DERIVATIVE CONSTANTS
  // Lane l of phase p forms value 3p + l of [set][gx_u, gy_u, gx_v, gy_v] as
  // FP32(W*alpha_j or W*beta_j) * d_j + FP32(W*alpha_k or W*beta_k) * d_k, with the W terms
  // scaled by 2^-deriv_exp of that set.
  car_fp_t [CswLodLanes-1:0]      lane_aj_d;
  car_fp_t [CswLodLanes-1:0]      lane_dj_d;
  car_fp_t [CswLodLanes-1:0]      lane_ak_d;
  car_fp_t [CswLodLanes-1:0]      lane_dk_d;
  logic                           lane_valid_q;
  ctx_t                           lane_tag_q;
  phase_t                         lane_phase_q;
  car_fp_t [CswLodLanes-1:0]      lane_aj_q;
  car_fp_t [CswLodLanes-1:0]      lane_dj_q;
  car_fp_t [CswLodLanes-1:0]      lane_ak_q;
  car_fp_t [CswLodLanes-1:0]      lane_dk_q;
  car_fp_t [CswLodLanes-1:0]      lane_pj;
  car_fp_t [CswLodLanes-1:0]      lane_pk;
  car_fp_t [CswLodLanes-1:0]      lane_grad;
  car_fp_t [  CarUvSets-1:0][2:0] lane_walpha;
  car_fp_t [  CarUvSets-1:0][2:0] lane_wbeta;
  logic                           grad_valid;
  logic                           grad_tag_valid;
  logic    [CswLodLanes-1:0]      lane_pj_valid;
  logic    [CswLodLanes-1:0]      lane_pk_valid;
  logic    [CswLodLanes-1:0]      lane_grad_valid;
  ctx_t                           grad_tag;
  phase_t                         grad_phase;

  for (genvar s = 0; s < CarUvSets; s++) begin : g_lane_set
    for (genvar i = 0; i < 3; i++) begin : g_lane_scale
      assign lane_walpha[s][i] = scale_down(lane_work.walpha_fp[i], lane_ctx.deriv_exp[s]);
      assign lane_wbeta[s][i]  = scale_down(lane_work.wbeta_fp[i], lane_ctx.deriv_exp[s]);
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
    n         = lane_ctx.anchor;
    j         = vertex_next(n);
    k         = vertex_prev(n);
    for (int unsigned p = 0; p < Phases; p++) begin
      if (lane_phase == phase_t'(p)) begin
        for (int unsigned l = 0; l < CswLodLanes; l++) begin
          if (p * CswLodLanes + l < CarUvSets * CswGrads) begin
            if (grad_is_y(p * CswLodLanes + l)) begin
              lane_aj_d[l] = pick(lane_wbeta[grad_set(p*CswLodLanes+l)], j);
              lane_ak_d[l] = pick(lane_wbeta[grad_set(p*CswLodLanes+l)], k);
            end else begin
              lane_aj_d[l] = pick(lane_walpha[grad_set(p*CswLodLanes+l)], j);
              lane_ak_d[l] = pick(lane_walpha[grad_set(p*CswLodLanes+l)], k);
            end
            if (grad_is_v(p * CswLodLanes + l)) begin
              lane_dj_d[l] = lane_ctx.dv[grad_set(p*CswLodLanes+l)][0];
              lane_dk_d[l] = lane_ctx.dv[grad_set(p*CswLodLanes+l)][1];
            end else begin
              lane_dj_d[l] = lane_ctx.du[grad_set(p*CswLodLanes+l)][0];
              lane_dk_d[l] = lane_ctx.du[grad_set(p*CswLodLanes+l)][1];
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
      lane_valid_q <= lane_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lane_issue) begin
      lane_tag_q   <= lane_tag;
      lane_phase_q <= lane_phase;
      lane_aj_q    <= lane_aj_d;
      lane_dj_q    <= lane_dj_d;
      lane_ak_q    <= lane_ak_d;
      lane_dk_q    <= lane_dk_d;
    end
  end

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
        .s_o    (lane_grad[l])
    );
  end

  car_delay #(
      .Width (CtxW + PhaseW),
      .Cycles(CarFmulLat + CarFaddLat)
  ) u_grad_tag (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(lane_valid_q),
      .d_i    ({lane_tag_q, lane_phase_q}),
      .valid_o(grad_tag_valid),
      .q_o    ({grad_tag, grad_phase})
  );

  assign grad_valid = lane_grad_valid[0];

  // CONTEXT WRITES
  // Data only, no reset. Each field is written by one source, addressed by the context index
  // that travelled with the operands.
  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      if (load_prim && (alloc_q == ctx_t'(c))) begin
        ctx_q[c].item <= head;
      end
      if (anchor_we && (tag_q[0] == ctx_t'(c))) begin
        ctx_q[c].anchor <= anchor_d;
      end
      if (sub_issue && (sub_phase == '0) && (sub_tag == ctx_t'(c))) begin
        ctx_q[c].un <= '{pick(vertex_set.u1, sub_n), pick(vertex_set.u0, sub_n)};
        ctx_q[c].vn <= '{pick(vertex_set.v1, sub_n), pick(vertex_set.v0, sub_n)};
      end
      for (int unsigned p = 0; p < Phases; p++) begin
        if (walpha_valid && (prod_tag == ctx_t'(c)) && (prod_phase == phase_t'(p))) begin
          ctx_q[c].walpha[p] <= walpha_prod;
          ctx_q[c].wbeta[p]  <= wbeta_prod;
          ctx_q[c].ahat[p]   <= ahat_prod;
        end
      end
      if (deriv_last && (conv_tag == ctx_t'(c))) begin
        ctx_q[c].deriv_exp <= deriv_exp;
      end
      if (q_valid && (q_tag == ctx_t'(c))) begin
        ctx_q[c].qx <= qx_fp;
        ctx_q[c].qy <= qy_fp;
      end
      if (recip_valid && (recip_tag == ctx_t'(c))) begin
        ctx_q[c].inv_area2 <= inv_area2;
      end
      if (diff_valid && (diff_tag == ctx_t'(c))) begin
        for (int unsigned s = 0; s < CarUvSets; s++) begin
          if (diff_phase == phase_t'(s)) begin
            ctx_q[c].du[s] <= {sub_diff[1], sub_diff[0]};
            ctx_q[c].dv[s] <= {sub_diff[3], sub_diff[2]};
          end
        end
        if (diff_phase == phase_t'(CarUvSets)) begin
          ctx_q[c].dz1 <= sub_diff[0];
          ctx_q[c].dz2 <= sub_diff[1];
        end
      end
    end
  end

  work_t wprod_slot;
  work_t conv_slot;
  work_t diff_slot;
  work_t grad_slot;

  assign wprod_slot = work_index(wprod_tag);
  assign conv_slot  = work_index(conv_tag);
  assign diff_slot  = work_index(diff_tag);
  assign grad_slot  = work_index(grad_tag);

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < WorkEntries; c++) begin
      if (wprod_valid && (wprod_slot == work_t'(c))) begin
        work_q[c].wprod <= wprod;
      end
      if (conv_valid && (conv_slot == work_t'(c))) begin
        for (int unsigned p = 0; p < Phases; p++) begin
          if (conv_phase == phase_t'(p)) begin
            work_q[c].walpha_fp[p] <= walpha_fp;
            work_q[c].wbeta_fp[p]  <= wbeta_fp;
          end
        end
        work_q[c].term_exp <= term_exp;
      end
      for (int unsigned s = 0; s < CarUvSets; s++) begin
        if (diff_valid && (diff_phase == phase_t'(s)) && (diff_slot == work_t'(c))) begin
          work_q[c].diff_exp[s] <= diff_exp;
        end
      end
      if (grad_valid && (grad_slot == work_t'(c))) begin
        for (int unsigned p = 0; p < Phases; p++) begin
          for (int unsigned l = 0; l < CswLodLanes; l++) begin
            if ((p * CswLodLanes + l < CarUvSets * CswGrads) && (grad_phase == phase_t'(p))) begin
              work_q[c].grad[(p*CswLodLanes+l)/CswGrads][(p*CswLodLanes+l)%CswGrads] <=
                  lane_grad[l];
            end
          end
        end
      end
    end
  end

  // OUTPUT ASSEMBLY
  csw_ctx_t last;

  assign last      = ctx_at(ctx_q, tag_q[StLast]);
  assign last_work = work_at(work_q, tag_q[StLast]);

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
    lod_d.near       = last.anchor;
    lod_d.deriv_quad = last.item.draw.deriv_quad;
    lod_d.nuv        = last.item.draw.nuv;
    for (int unsigned s = 0; s < CarUvSets; s++) begin
      if (s < 32'(last.item.draw.nuv)) begin
        lod_d.set[s].un = last.un[s];
        lod_d.set[s].vn = last.vn[s];
        lod_d.set[s].du_j = last.du[s][0];
        lod_d.set[s].du_k = last.du[s][1];
        lod_d.set[s].dv_j = last.dv[s][0];
        lod_d.set[s].dv_k = last.dv[s][1];
        lod_d.set[s].gx_u = last_work.grad[s][0];
        lod_d.set[s].gy_u = last_work.grad[s][1];
        lod_d.set[s].gx_v = last_work.grad[s][2];
        lod_d.set[s].gy_v = last_work.grad[s][3];
        lod_d.set[s].tex = last.item.draw.tex[s];

        lod_d.set[s].deriv_exp = last.deriv_exp[s];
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
          prod_ctx.item.gamma[p],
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

  logic prim_accept;
  logic out_prim;

  assign prim_accept = accept && (edge_i.kind == CarItemPrim);
  assign out_prim    = tri_valid_o && (tri_o.kind == CarItemPrim);

  // ASSERTIONS
  `CAR_ASSERT_INIT(contexts_a, (Phases * Contexts >= Stages) && (Contexts % 2 == 0))
  `CAR_ASSERT_INIT(
      work_entries_a,
      (StLod + Phases * WorkEntries > StLast) && (StSub + Phases * WorkEntries > StLod) && (StTerm + Phases * WorkEntries > StLod + Phases - 1))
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
  `CAR_ASSERT(context_unique_a, tags_ok)
  `CAR_ASSERT(ahat_cross_a, walpha_valid |-> ahat_ok)
  `CAR_ASSERT(slot_write_a, slot_we_o |-> out_prim && (slot_idx_o == tri_o.slot))
  `CAR_ASSERT(wprod_tag_a, wprod_valid == wprod_tag_valid)
  `CAR_ASSERT(prod_tag_a, {walpha_valid, wbeta_valid, ahat_valid} == {3{prod_tag_valid}})
  `CAR_ASSERT(q_tag_a, {qx_fp_valid, qy_fp_valid} == {2{q_tag_valid}})
  `CAR_ASSERT(conv_tag_a, {walpha_fp_valid, wbeta_fp_valid} == {2{conv_tag_valid}})
  `CAR_ASSERT(recip_tag_a, inv_area2_valid == recip_tag_valid)
  `CAR_ASSERT(diff_tag_a, sub_diff_valid == {CswSubUnits{diff_tag_valid}})
  `CAR_ASSERT(
      grad_tag_a,
      (lane_pk_valid == lane_pj_valid) && (lane_grad_valid == {CswLodLanes{grad_tag_valid}}))
  `CAR_COVER(out_stall_c, tri_valid_o && !tri_ready_i)
  `CAR_COVER(entry_blocked_c, en && head_valid && head_blocked)
  `CAR_COVER(deriv_scaled_c, conv_valid && (deriv_exp != '0))
  `CAR_COVER(deriv_split_c, deriv_last && (deriv_exp[0] != deriv_exp[1]) && (&set_used))

endmodule
