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

  // Context of one triangle in flight, written as its results arrive
  typedef struct packed {
    car_edge_rec_t                          item;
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
