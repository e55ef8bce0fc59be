// Context store, one entry per triangle in flight, and the working store of the setup weighting stage.
module car_setup_weight_store
  import car_pkg::*;
  import car_setup_weight_pkg::*;
#(
    parameter int unsigned Contexts    = 10,
    parameter int unsigned WorkEntries = 5,
    parameter int unsigned CtxW        = 4
) (
    input  logic                                            clk_i,
    // entry
    input  logic                                            load_i,
    input  logic            [     CtxW-1:0]                 load_tag_i,
    input  csw_item_t                                       item_i,
    input  logic                                            anchor_we_i,
    input  logic            [     CtxW-1:0]                 anchor_tag_i,
    input  csw_vertex_t                                     anchor_i,
    // u and v at the anchor
    input  logic                                            uvn_we_i,
    input  logic            [     CtxW-1:0]                 uvn_tag_i,
    input  car_fp_t         [CarUvSets-1:0]                 un_i,
    input  car_fp_t         [CarUvSets-1:0]                 vn_i,
    // w products
    input  logic                                            wprod_valid_i,
    input  logic            [     CtxW-1:0]                 wprod_tag_i,
    input  car_wprod_t      [          2:0]                 wprod_i,
    // weighted terms
    input  logic                                            prod_valid_i,
    input  logic            [     CtxW-1:0]                 prod_tag_i,
    input  logic            [CswPhaseW-1:0]                 prod_phase_i,
    input  car_wab_t                                        walpha_i,
    input  car_wab_t                                        wbeta_i,
    input  car_ahat_t                                       ahat_i,
    // FP32 terms and derivative offsets
    input  logic                                            conv_valid_i,
    input  logic            [     CtxW-1:0]                 conv_tag_i,
    input  logic            [CswPhaseW-1:0]                 conv_phase_i,
    input  car_fp_t                                         walpha_fp_i,
    input  car_fp_t                                         wbeta_fp_i,
    input  csw_exp_t                                        term_exp_i,
    input  logic                                            deriv_we_i,
    input  logic            [CarUvSets-1:0][CarDerivExpW-1:0] deriv_exp_i,
    // qx and qy
    input  logic                                            q_valid_i,
    input  logic            [     CtxW-1:0]                 q_tag_i,
    input  car_fp_t                                         qx_i,
    input  car_fp_t                                         qy_i,
    // reciprocal of 2A
    input  logic                                            recip_valid_i,
    input  logic            [     CtxW-1:0]                 recip_tag_i,
    input  car_fp_t                                         inv_area2_i,
    // uv differences
    input  logic                                            diff_valid_i,
    input  logic            [     CtxW-1:0]                 diff_tag_i,
    input  logic            [CswPhaseW-1:0]                 diff_phase_i,
    input  car_fp_t         [CswSubUnits-1:0]               diff_i,
    input  csw_exp_t                                        diff_exp_i,
    // derivative constants
    input  logic                                            grad_valid_i,
    input  logic            [     CtxW-1:0]                 grad_tag_i,
    input  logic            [CswPhaseW-1:0]                 grad_phase_i,
    input  car_fp_t         [CswLodLanes-1:0]               grad_i,
    output csw_ctx_t        [ Contexts-1:0]                 ctx_o,
    output csw_work_t       [WorkEntries-1:0]               work_o
);

  localparam int unsigned WorkW = $clog2(WorkEntries);

  typedef logic [CtxW-1:0] ctx_t;
  typedef logic [CswPhaseW-1:0] phase_t;
  typedef logic [WorkW-1:0] work_t;

  // Working values of context c live in entry c modulo WorkEntries
  function automatic work_t work_index(ctx_t tag);
    return WorkW'((tag >= ctx_t'(WorkEntries)) ? tag - ctx_t'(WorkEntries) : tag);
  endfunction

  csw_ctx_t  [ Contexts-1:0] ctx_q;
  csw_work_t [WorkEntries-1:0] work_q;

  // CONTEXT WRITES
  // Data only, no reset. Each field is written by one source, addressed by the context index
  // that travelled with the operands.
  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < Contexts; c++) begin
      if (load_i && (load_tag_i == ctx_t'(c))) begin
        ctx_q[c].item <= item_i;
      end
      if (anchor_we_i && (anchor_tag_i == ctx_t'(c))) begin
        ctx_q[c].anchor <= anchor_i;
      end
      if (uvn_we_i && (uvn_tag_i == ctx_t'(c))) begin
        ctx_q[c].un <= un_i;
        ctx_q[c].vn <= vn_i;
      end
      for (int unsigned p = 0; p < CswPhases; p++) begin
        if (prod_valid_i && (prod_tag_i == ctx_t'(c)) && (prod_phase_i == phase_t'(p))) begin
          ctx_q[c].walpha[p] <= walpha_i;
          ctx_q[c].wbeta[p]  <= wbeta_i;
          ctx_q[c].ahat[p]   <= ahat_i;
        end
      end
      if (deriv_we_i && (conv_tag_i == ctx_t'(c))) begin
        ctx_q[c].deriv_exp <= deriv_exp_i;
      end
      if (q_valid_i && (q_tag_i == ctx_t'(c))) begin
        ctx_q[c].qx <= qx_i;
        ctx_q[c].qy <= qy_i;
      end
      if (recip_valid_i && (recip_tag_i == ctx_t'(c))) begin
        ctx_q[c].inv_area2 <= inv_area2_i;
      end
      if (diff_valid_i && (diff_tag_i == ctx_t'(c))) begin
        for (int unsigned s = 0; s < CarUvSets; s++) begin
          if (diff_phase_i == phase_t'(s)) begin
            ctx_q[c].du[s] <= {diff_i[1], diff_i[0]};
            ctx_q[c].dv[s] <= {diff_i[3], diff_i[2]};
          end
        end
      end
    end
  end

  // WORKING STORE WRITES
  work_t wprod_slot;
  work_t conv_slot;
  work_t diff_slot;
  work_t grad_slot;

  assign wprod_slot = work_index(wprod_tag_i);
  assign conv_slot  = work_index(conv_tag_i);
  assign diff_slot  = work_index(diff_tag_i);
  assign grad_slot  = work_index(grad_tag_i);

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < WorkEntries; c++) begin
      if (wprod_valid_i && (wprod_slot == work_t'(c))) begin
        work_q[c].wprod <= wprod_i;
      end
      if (conv_valid_i && (conv_slot == work_t'(c))) begin
        for (int unsigned p = 0; p < CswPhases; p++) begin
          if (conv_phase_i == phase_t'(p)) begin
            work_q[c].walpha_fp[p] <= walpha_fp_i;
            work_q[c].wbeta_fp[p]  <= wbeta_fp_i;
          end
        end
        work_q[c].term_exp <= term_exp_i;
      end
      for (int unsigned s = 0; s < CarUvSets; s++) begin
        if (diff_valid_i && (diff_phase_i == phase_t'(s)) && (diff_slot == work_t'(c))) begin
          work_q[c].diff_exp[s] <= diff_exp_i;
        end
      end
      if (grad_valid_i && (grad_slot == work_t'(c))) begin
        for (int unsigned p = 0; p < CswPhases; p++) begin
          for (int unsigned l = 0; l < CswLodLanes; l++) begin
            if ((p * CswLodLanes + l < CarUvSets * CswGrads) && (grad_phase_i == phase_t'(p))) begin
              work_q[c].grad[(p*CswLodLanes+l)/CswGrads][(p*CswLodLanes+l)%CswGrads] <=
                  grad_i[l];
            end
          end
        end
      end
    end
  end

  assign ctx_o  = ctx_q;
  assign work_o = work_q;

endmodule
