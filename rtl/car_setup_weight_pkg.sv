// Triangle context and local widths of the setup weighting stage.
package car_setup_weight_pkg;

  import car_pkg::*;

  // VERTEX INDEX
  localparam int unsigned CswVertexW = 2;

  typedef logic [CswVertexW-1:0] csw_vertex_t;

  // W PRODUCT FORMATS
  localparam int unsigned CswManW = 24;  // FP32 mantissa with hidden one
  localparam int unsigned CswProdW = 2 * CswManW;  // mantissa product
  localparam int unsigned CswExpW = 8;
  localparam int unsigned CswExpSumW = CswExpW + 1;  // e_j + e_k, biases kept
  localparam int unsigned CswLeadW = CswExpSumW + 1;  // exponent sum plus the product's top bit
  localparam int unsigned CswWSumW = CarWabW + 2;  // sum of three W*alpha or W*beta

  // EDGE PHASES
  localparam int unsigned CswPhases = 3;  // one edge a stage through each shared unit
  localparam int unsigned CswPhaseW = 2;

  // PIPELINE DEPTHS
  localparam int unsigned CswMulLat = 3;  // car_setup_weight_mul
  localparam int unsigned CswSumLat = 2;  // compressor register, then car_setup_weight_cpa
  localparam int unsigned CswOpLat = 1;  // operand register in front of a shared unit

  // SHARED UNITS
  localparam int unsigned CswSubUnits = 4;  // FP32 subtracts a cycle
  localparam int unsigned CswLodLanes = 3;  // two FP32 multiplies and an add each
  localparam int unsigned CswGrads = 4;  // gx_u, gy_u, gx_v, gy_v

  // DERIVATIVE SCALING
  // deriv_exp of a uv set = max(0, a + d - CswDerivBias) on biased FP32 exponent fields, a the
  // largest of W alpha and W beta, d the largest difference of that set.
  localparam int unsigned CswDerivBias = 376;
  localparam int unsigned CswExpAddW = CswExpW + 2;

  typedef logic [CswExpW-1:0] csw_exp_t;

  // Vertex values read only by the difference units
  typedef struct packed {
    car_fp_t [2:0] u0;
    car_fp_t [2:0] v0;
    car_fp_t [2:0] u1;
    car_fp_t [2:0] v1;
  } csw_vertex_set_t;

  // Fields of the edge record that are read after the entry stage
  typedef struct packed {
    car_slot_t                    slot;
    car_prim_id_t                 prim_id;
    logic                         front;
    car_ab_t [2:0]                alpha;
    car_ab_t [2:0]                beta;
    car_edge_t [2:0]              e;
    logic [2:0]                   top_left;
    car_tile_box_t                tiles;
    car_pix_box_t                 clip;
    logic                         msaa4x;
    car_offset_t [CarSamples-1:0] pattern;
    car_sbox_t                    sbox;
    car_tex_size_t [1:0]          tex;
    logic [1:0]                   nuv;
    logic                         deriv_quad;
    car_fp_t [2:0]                z;
  } csw_item_t;

  // Edge record as the entry keeps it, without gamma and the draw bits that setup has used
  typedef struct packed {
    logic            prim;   // a triangle, else a token
    csw_item_t       item;
    car_edge_t       area2;
    car_fp_t [2:0]   w;
    csw_vertex_set_t uv;
  } csw_entry_t;

  // Context of one triangle in flight, written as its results arrive
  typedef struct packed {
    csw_item_t                              item;
    csw_vertex_t                            anchor;     // vertex with the smallest w
    car_fp_t [CarUvSets-1:0]                un;         // u and v at the anchor
    car_fp_t [CarUvSets-1:0]                vn;
    car_wab_t [2:0]                         walpha;
    car_wab_t [2:0]                         wbeta;
    car_ahat_t [2:0]                        ahat;
    logic [CarUvSets-1:0][CarDerivExpW-1:0] deriv_exp;  // per uv set
    car_fp_t                                qx;
    car_fp_t                                qy;
    car_fp_t                                inv_area2;
    car_fp_t [CarUvSets-1:0][1:0]           du;         // [set][0 for j, 1 for k]
    car_fp_t [CarUvSets-1:0][1:0]           dv;
  } csw_ctx_t;

  // Values of one triangle that are read within fifteen stages of their first write
  typedef struct packed {
    car_wprod_t [2:0]                      wprod;
    car_fp_t [2:0]                         walpha_fp;
    car_fp_t [2:0]                         wbeta_fp;
    csw_exp_t                              term_exp;   // largest exponent of W alpha and W beta
    csw_exp_t [CarUvSets-1:0]              diff_exp;   // largest exponent of du and dv, per set
    car_fp_t [CarUvSets-1:0][CswGrads-1:0] grad;       // [set][gx_u, gy_u, gx_v, gy_v]
  } csw_work_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic csw_entry_t csw_entry_of(car_edge_rec_t rec);
    csw_entry_t entry;
    entry.prim            = rec.kind == CarItemPrim;
    entry.item.slot       = rec.slot;
    entry.item.prim_id    = rec.prim_id;
    entry.item.front      = rec.front;
    entry.item.alpha      = rec.alpha;
    entry.item.beta       = rec.beta;
    entry.item.e          = rec.e;
    entry.item.top_left   = rec.top_left;
    entry.item.tiles      = rec.tiles;
    entry.item.clip       = rec.clip;
    entry.item.msaa4x     = rec.msaa4x;
    entry.item.pattern    = rec.pattern;
    entry.item.sbox       = rec.sbox;
    entry.item.tex        = rec.draw.tex;
    entry.item.nuv        = rec.draw.nuv;
    entry.item.deriv_quad = rec.draw.deriv_quad;
    entry.item.z          = rec.z;
    entry.area2           = rec.area2;
    entry.w               = rec.w;
    entry.uv              = '{u0: rec.u0, v0: rec.v0, u1: rec.u1, v1: rec.v1};
    return entry;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // VERTEX AND EXPONENT HELPERS
  // Vertex n of three, with the unused index 3 reading vertex 0
  function automatic car_fp_t csw_pick(car_fp_t [2:0] values, csw_vertex_t n);
    unique case (n)
      csw_vertex_t'(1): return values[1];
      csw_vertex_t'(2): return values[2];
      default: return values[0];
    endcase
  endfunction

  function automatic csw_vertex_t csw_vertex_next(csw_vertex_t n);
    return (n == csw_vertex_t'(2)) ? '0 : n + 1'b1;
  endfunction

  function automatic csw_vertex_t csw_vertex_prev(csw_vertex_t n);
    return (n == '0) ? csw_vertex_t'(2) : n - 1'b1;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic csw_exp_t csw_exp_of(car_fp_t value);
    return value[CarFpW-2-:CswExpW];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic csw_exp_t csw_exp_max(csw_exp_t a, csw_exp_t b);
    return (a > b) ? a : b;
  endfunction

endpackage
