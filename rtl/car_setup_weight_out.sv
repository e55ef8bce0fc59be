// Last stage of the setup weighting stage: the triangle for coarse and both slot records.
module car_setup_weight_out
  import car_pkg::*;
  import car_setup_weight_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           en_i,         // the pipeline advances
    input  logic           valid_i,      // the last stage holds an item
    input  logic           prim_i,       // the last stage holds a triangle
    // verilator lint_off UNUSEDSIGNAL
    input  csw_ctx_t       ctx_i,        // context of that triangle
    input  csw_work_t      work_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic           tri_valid_o,
    input  logic           tri_ready_i,
    output car_tri_t       tri_o,
    output logic           slot_we_o,
    output car_slot_t      slot_idx_o,
    output car_bary_slot_t bary_slot_o,
    output car_lod_slot_t  lod_slot_o
);

  `include "car_assert.svh"

  localparam int unsigned TriBodyW = $bits(car_tri_t) - $bits(car_item_e);

  logic                          tri_valid_q;
  // verilator lint_off UNUSEDSIGNAL
  car_tri_t                      tri_d;  // its kind is held as tri_token_q
  // verilator lint_on UNUSEDSIGNAL
  logic                          tri_token_q;  // the kind is a triangle or a token
  logic           [TriBodyW-1:0] tri_body_q;  // every field after the kind
  logic                          slot_we_q;
  car_slot_t                     slot_idx_q;
  car_bary_slot_t                bary_q;
  car_bary_slot_t                bary_d;
  car_lod_slot_t                 lod_q;
  car_lod_slot_t                 lod_d;

  // ASSEMBLY
  always_comb begin
    tri_d = '0;
    if (prim_i) begin
      tri_d.slot     = ctx_i.item.slot;
      tri_d.e        = ctx_i.item.e;
      tri_d.ahat     = ctx_i.ahat;
      tri_d.alpha    = ctx_i.item.alpha;
      tri_d.beta     = ctx_i.item.beta;
      tri_d.walpha   = ctx_i.walpha;
      tri_d.wbeta    = ctx_i.wbeta;
      tri_d.top_left = ctx_i.item.top_left;
      tri_d.tiles    = ctx_i.item.tiles;
      tri_d.clip     = ctx_i.item.clip;
      tri_d.msaa4x   = ctx_i.item.msaa4x;
      tri_d.pattern  = ctx_i.item.pattern;
      tri_d.sbox     = ctx_i.item.sbox;
      tri_d.nuv      = ctx_i.item.nuv;
    end

    bary_d.walpha    = ctx_i.walpha;
    bary_d.wbeta     = ctx_i.wbeta;
    bary_d.alpha     = ctx_i.item.alpha;
    bary_d.beta      = ctx_i.item.beta;
    bary_d.inv_area2 = ctx_i.inv_area2;
    bary_d.z         = ctx_i.item.z;
    bary_d.prim_id   = ctx_i.item.prim_id;
    bary_d.front     = ctx_i.item.front;

    lod_d            = '0;
    lod_d.qx         = ctx_i.qx;
    lod_d.qy         = ctx_i.qy;
    lod_d.near       = ctx_i.anchor;
    lod_d.deriv_quad = ctx_i.item.deriv_quad;
    lod_d.nuv        = ctx_i.item.nuv;
    for (int unsigned s = 0; s < CarUvSets; s++) begin
      if (s < 32'(ctx_i.item.nuv)) begin
        lod_d.set[s].un = ctx_i.un[s];
        lod_d.set[s].vn = ctx_i.vn[s];
        lod_d.set[s].du_j = ctx_i.du[s][0];
        lod_d.set[s].du_k = ctx_i.du[s][1];
        lod_d.set[s].dv_j = ctx_i.dv[s][0];
        lod_d.set[s].dv_k = ctx_i.dv[s][1];
        lod_d.set[s].gx_u = work_i.grad[s][0];
        lod_d.set[s].gy_u = work_i.grad[s][1];
        lod_d.set[s].gx_v = work_i.grad[s][2];
        lod_d.set[s].gy_v = work_i.grad[s][3];
        lod_d.set[s].tex = ctx_i.item.tex[s];

        lod_d.set[s].deriv_exp = ctx_i.deriv_exp[s];
      end
    end
  end

  // OUTPUT REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tri_valid_q <= 1'b0;
      slot_we_q   <= 1'b0;
    end else begin
      if (en_i) begin
        tri_valid_q <= valid_i;
      end
      slot_we_q <= en_i && prim_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i && valid_i) begin
      tri_token_q <= !prim_i;
      tri_body_q  <= tri_d[TriBodyW-1:0];
    end
    if (en_i && prim_i) begin
      slot_idx_q <= ctx_i.item.slot;
      bary_q     <= bary_d;
      lod_q      <= lod_d;
    end
  end

  assign tri_valid_o = tri_valid_q;
  assign tri_o       = {tri_token_q ? CarItemToken : CarItemPrim, tri_body_q};
  assign slot_we_o   = slot_we_q;
  assign slot_idx_o  = slot_idx_q;
  assign bary_slot_o = bary_q;
  assign lod_slot_o  = lod_q;

  // ASSERTIONS
  logic out_prim;

  assign out_prim = tri_valid_o && (tri_o.kind == CarItemPrim);

  `CAR_ASSERT_KNOWN(tri_valid_known_a, tri_valid_o)
  `CAR_ASSERT_KNOWN(slot_we_known_a, slot_we_o)
  `CAR_ASSERT(tri_known_a, tri_valid_o |-> !$isunknown(tri_o))
  `CAR_ASSERT(slot_known_a, slot_we_o |-> !$isunknown({slot_idx_o, bary_slot_o, lod_slot_o}))
  `CAR_ASSERT(tri_hold_a, tri_valid_o && !tri_ready_i |=> tri_valid_o && $stable(tri_o))
  `CAR_ASSERT(slot_write_a, slot_we_o |-> out_prim && (slot_idx_o == tri_o.slot))
  `CAR_COVER(out_stall_c, tri_valid_o && !tri_ready_i)

endmodule
