// Shared widths, item formats and register layout of the rasterizer.
package car_pkg;

  // STREAM PORTS
  localparam int unsigned CarAxisDataW = 256;
  localparam int unsigned CarInUserW   = 1;
  localparam int unsigned CarOutUserW  = 208;
  localparam int unsigned CarApbAddrW  = 12;
  localparam int unsigned CarApbDataW  = 32;

  // FIXED POINT
  localparam int unsigned CarSubpixBits = 8;
  localparam int unsigned CarFixW       = 24;   // signed 16.8
  localparam int unsigned CarAbW        = 25;   // alpha, beta
  localparam int unsigned CarGammaW     = 48;
  localparam int unsigned CarEdgeW      = 50;   // E at a sample, 2A
  localparam int unsigned CarWprodW     = 40;   // block-normalized w products
  localparam int unsigned CarWabW       = 65;   // W*alpha, W*beta
  localparam int unsigned CarWgW        = 88;   // W*gamma
  localparam int unsigned CarAhatW      = 90;   // W*E
  localparam int unsigned CarAsumW      = 92;   // sum of three A-hat

  // SCREEN
  localparam int unsigned CarPixW      = 15;    // pixel coordinate, 0 to 32767
  localparam int unsigned CarTileW     = 12;    // 8x8 tile coordinate
  localparam int unsigned CarQuadW     = 14;    // 2x2 quad coordinate
  localparam int unsigned CarVpOrgW    = 14;
  localparam int unsigned CarVpSizeW   = 15;
  localparam int unsigned CarVpSizeMax = 16384;
  localparam int unsigned CarTileShift = 3;
  localparam int unsigned CarTileDim   = 8;
  localparam int unsigned CarOffW      = 8;     // sample offset inside a pixel, in subpixels

  // PRIMITIVES AND ATTRIBUTES
  localparam int unsigned CarPrimIdW = 32;
  localparam int unsigned CarFpW     = 32;
  localparam int unsigned CarLodW    = 16;      // signed, 8 fractional bits
  localparam int unsigned CarLog2TexW = 4;
  localparam int unsigned CarUvSets  = 2;
  localparam int unsigned CarPixels  = 4;       // pixels of a quad
  localparam int unsigned CarSamples = 4;       // samples of a pixel in 4x
  localparam int unsigned CarTests   = 16;      // coverage tests a cycle

  // DEFAULT SIZES
  localparam int unsigned CarSlotsDefault    = 32;
  localparam int unsigned CarQuadQDepth      = 64;
  localparam int unsigned CarUvQDepth        = 64;
  localparam int unsigned CarTokenFifoDepth  = 128;
  localparam int unsigned CarSlotW           = 5;  // log2 of the largest slot count

  // ARITHMETIC LATENCIES, IN CYCLES
  localparam int unsigned CarFmulLat  = 5;
  localparam int unsigned CarFaddLat  = 5;
  localparam int unsigned CarI2fLat   = 4;
  localparam int unsigned CarRecipLat = 11;

  // FP32 CONSTANTS
  localparam logic [CarFpW-1:0] CarFpZero   = 32'h0000_0000;
  localparam logic [CarFpW-1:0] CarFpOne    = 32'h3f80_0000;
  localparam logic [CarFpW-1:0] CarFpPosInf = 32'h7f80_0000;
  localparam logic [CarFpW-1:0] CarFpQnan   = 32'h7fc0_0000;

  // LOD LIMITS
  localparam logic signed [CarLodW-1:0] CarLodMin = 16'sh8000;
  localparam logic signed [CarLodW-1:0] CarLodMax = 16'sh7fff;

  // SCALAR TYPES
  typedef logic [CarFpW-1:0]                 car_fp_t;
  typedef logic signed [CarFixW-1:0]         car_fix_t;
  typedef logic signed [CarAbW-1:0]          car_ab_t;
  typedef logic signed [CarGammaW-1:0]       car_gamma_t;
  typedef logic signed [CarEdgeW-1:0]        car_edge_t;
  typedef logic [CarWprodW-1:0]              car_wprod_t;
  typedef logic signed [CarWabW-1:0]         car_wab_t;
  typedef logic signed [CarWgW-1:0]          car_wg_t;
  typedef logic signed [CarAhatW-1:0]        car_ahat_t;
  typedef logic signed [CarAsumW-1:0]        car_asum_t;
  typedef logic [CarPixW-1:0]                car_pix_t;
  typedef logic [CarTileW-1:0]               car_tile_coord_t;
  typedef logic [CarQuadW-1:0]               car_quad_coord_t;
  typedef logic [CarSlotW-1:0]               car_slot_t;
  typedef logic [CarPrimIdW-1:0]             car_prim_id_t;
  typedef logic signed [CarLodW-1:0]         car_lod_t;
  typedef logic [CarLog2TexW-1:0]            car_log2tex_t;

  // INPUT STREAM
  // s_axis_tuser[0]: one for a token beat, zero for a vertex beat
  typedef struct packed {
    car_fp_t v1;
    car_fp_t u1;
    car_fp_t v0;
    car_fp_t u0;
    car_fp_t w;
    car_fp_t z;
    car_fp_t y;
    car_fp_t x;
  } car_vertex_beat_t;

  typedef enum logic [1:0] {
    CarCullNone  = 2'd0,
    CarCullFront = 2'd1,
    CarCullBack  = 2'd2,
    CarCullRsvd  = 2'd3   // treated as none
  } car_cull_e;

  typedef struct packed {
    car_log2tex_t h;
    car_log2tex_t w;
  } car_tex_size_t;

  typedef struct packed {
    logic [191:0]           passthru;     // [255:64], ignored by the block
    car_prim_id_t           prim_base;    // [63:32]
    logic [7:0]             reserved_hi;  // [31:24]
    car_tex_size_t [1:0]    tex;          // [23:8], set 0 at [15:8]
    logic                   reserved_lo;  // [7]
    logic [1:0]             uv_sets;      // [6:5], 3 is treated as 2
    logic                   deriv_quad;   // [4], zero for analytic
    logic                   front_ccw;    // [3]
    car_cull_e              cull;         // [2:1]
    logic                   msaa4x;       // [0]
  } car_token_t;

  // Bin token, a token with reserved_lo set while bin tokens are enabled
  typedef struct packed {
    logic [135:0] zero_hi;      // [255:120]
    logic [7:0]   pass;         // [119:112], pass within the frame
    logic [15:0]  frame;        // [111:96], low bits of the frame number
    logic         zero_y1;      // [95]
    car_pix_t     y1;           // [94:80], exclusive
    logic         zero_x1;      // [79]
    car_pix_t     x1;           // [78:64], exclusive
    logic         zero_y0;      // [63]
    car_pix_t     y0;           // [62:48]
    logic         zero_x0;      // [47]
    car_pix_t     x0;           // [46:32]
    logic [3:0]   zero_idx;     // [31:28]
    logic [11:0]  bin;          // [27:16], bin index
    logic [3:0]   zero_flags;   // [15:12]
    logic         frame_end;    // [11]
    logic         empty;        // [10]
    logic         last_pass;    // [9]
    logic         first_pass;   // [8]
    logic         is_bin;       // [7]
    logic [6:0]   ignored;      // [6:0]
  } car_bin_token_t;

  // DRAW STATE, AS SEEN BY SETUP
  typedef struct packed {
    car_tex_size_t [1:0] tex;
    logic [1:0]          nuv;        // 0, 1 or 2
    logic                deriv_quad;
    logic                front_ccw;
    car_cull_e           cull;
    logic                msaa4x;
  } car_draw_t;

  // REGISTER SET THAT A TOKEN SNAPSHOTS
  typedef struct packed {
    logic [CarOffW-1:0] y;
    logic [CarOffW-1:0] x;
  } car_offset_t;

  typedef struct packed {
    logic                         bin_en;    // bin tokens enabled
    car_offset_t [CarSamples-1:0] pattern;
    logic                         sc_en;
    car_pix_t                     sc_y1;     // exclusive
    car_pix_t                     sc_x1;     // exclusive
    car_pix_t                     sc_y0;
    car_pix_t                     sc_x0;
    logic [CarVpSizeW-1:0]        vp_h;
    logic [CarVpSizeW-1:0]        vp_w;
    logic [CarVpOrgW-1:0]         vp_y0;
    logic [CarVpOrgW-1:0]         vp_x0;
  } car_state_regs_t;

  // Rotated grid, in subpixels from the pixel corner
  localparam car_offset_t [CarSamples-1:0] CarPatternDefault = '{
    '{y: 8'd224, x: 8'd160},
    '{y: 8'd160, x: 8'd32},
    '{y: 8'd96,  x: 8'd224},
    '{y: 8'd32,  x: 8'd96}
  };

  localparam car_offset_t CarPixelCenter = '{y: 8'd128, x: 8'd128};

  // OUTPUT STREAM
  typedef enum logic [1:0] {
    CarBeatQuad  = 2'd0,
    CarBeatUv    = 2'd1,
    CarBeatToken = 2'd2,
    CarBeatRsvd  = 2'd3
  } car_beat_e;

  typedef struct packed {
    logic                      prim_last;  // [207]
    car_fp_t [CarPixels-1:0]   depth;      // [206:79]
    logic                      front;      // [78]
    car_prim_id_t              prim_id;    // [77:46]
    logic [15:0]               coverage;      // [45:30], bit 4*pixel+sample
    car_quad_coord_t           quad_y;     // [29:16]
    car_quad_coord_t           quad_x;     // [15:2]
    car_beat_e                 kind;       // [1:0]
  } car_quad_user_t;

  typedef struct packed {
    logic [140:0]              reserved;   // [207:67], zero
    car_lod_t [CarPixels-1:0]  lod;        // [66:3]
    logic                      set;        // [2]
    car_beat_e                 kind;       // [1:0]
  } car_uv_user_t;

  typedef struct packed {
    car_fp_t b2;
    car_fp_t b1;
  } car_bary_pair_t;

  typedef struct packed {
    car_fp_t v;
    car_fp_t u;
  } car_uv_pair_t;

  typedef car_bary_pair_t [CarPixels-1:0] car_quad_data_t;
  typedef car_uv_pair_t [CarPixels-1:0]   car_uv_data_t;

  // INTERNAL ITEMS
  typedef enum logic [1:0] {
    CarItemPrim  = 2'd0,   // triangle, tile or quad
    CarItemToken = 2'd1,   // payload waits in the token FIFO
    CarItemEnd   = 2'd2,   // kept triangle that produced no quad
    CarItemRsvd  = 2'd3
  } car_item_e;

  typedef struct packed {
    car_tile_coord_t y1;
    car_tile_coord_t x1;
    car_tile_coord_t y0;
    car_tile_coord_t x0;
  } car_tile_box_t;

  // Inclusive pixel bounds
  typedef struct packed {
    car_pix_t y1;
    car_pix_t x1;
    car_pix_t y0;
    car_pix_t x0;
  } car_pix_box_t;

  // Extents of the sample positions used, in subpixels from the pixel corner
  typedef struct packed {
    logic [CarOffW-1:0] y1;
    logic [CarOffW-1:0] y0;
    logic [CarOffW-1:0] x1;
    logic [CarOffW-1:0] x0;
  } car_sbox_t;

  // Setup front end to setup weighting
  typedef struct packed {
    car_item_e             kind;
    car_slot_t             slot;
    car_prim_id_t          prim_id;
    logic                  front;
    car_ab_t [2:0]         alpha;      // oriented so that inside is E >= 0
    car_ab_t [2:0]         beta;
    car_gamma_t [2:0]      gamma;
    car_edge_t             area2;      // 2A after orientation, always positive
    car_edge_t [2:0]       e;          // E at the origin of tile (x0, y0)
    logic [2:0]            top_left;
    car_tile_box_t         tiles;
    car_pix_box_t          clip;       // viewport and scissor
    logic                  msaa4x;
    car_offset_t [CarSamples-1:0] pattern;
    car_sbox_t             sbox;
    car_draw_t             draw;
    car_fp_t [2:0]         z;          // denormals flushed
    car_fp_t [2:0]         w;
    car_fp_t [2:0]         u0;
    car_fp_t [2:0]         v0;
    car_fp_t [2:0]         u1;
    car_fp_t [2:0]         v1;
  } car_edge_rec_t;

  // Setup to coarse
  typedef struct packed {
    car_item_e             kind;       // prim or token
    car_slot_t             slot;
    car_edge_t [2:0]       e;          // at the origin of tile (x0, y0)
    car_ahat_t [2:0]       ahat;
    car_ab_t [2:0]         alpha;
    car_ab_t [2:0]         beta;
    car_wab_t [2:0]        walpha;
    car_wab_t [2:0]        wbeta;
    logic [2:0]            top_left;
    car_tile_box_t         tiles;
    car_pix_box_t          clip;
    logic                  msaa4x;
    car_offset_t [CarSamples-1:0] pattern;
    car_sbox_t             sbox;
    logic [1:0]            nuv;
  } car_tri_t;

  // Coarse to fine
  typedef struct packed {
    car_item_e             kind;       // prim (a tile), token or end
    car_slot_t             slot;
    logic                  last;       // last tile item of its triangle
    logic                  accept;     // every sample of the tile passes all edges
    logic [15:0]           quad_mask;  // bit 4*qy+qx, quads that can hold a covered sample
    car_tile_coord_t       tile_x;
    car_tile_coord_t       tile_y;
    car_edge_t [2:0]       e;          // at the tile origin
    car_ahat_t [2:0]       ahat;
    car_ab_t [2:0]         alpha;
    car_ab_t [2:0]         beta;
    car_wab_t [2:0]        walpha;
    car_wab_t [2:0]        wbeta;
    logic [2:0]            top_left;
    car_pix_box_t          clip;
    logic                  msaa4x;
    car_offset_t [CarSamples-1:0] pattern;
    logic [1:0]            nuv;
  } car_tile_t;

  // Fine to issue to bary
  typedef struct packed {
    car_item_e                    kind;   // prim (a quad), token or end
    car_slot_t                    slot;
    logic                         last;   // last quad of its primitive
    logic [1:0]                   nuv;
    car_quad_coord_t              quad_x;
    car_quad_coord_t              quad_y;
    logic [15:0]                  coverage;  // bit 4*pixel+sample
    car_offset_t [CarPixels-1:0]  eval;   // evaluation position inside each pixel
    car_edge_t [2:0]              e;      // at the quad origin
    car_ahat_t [2:0]              ahat;
  } car_quad_t;

  // Exponent offset of the analytic derivative constants
  localparam int unsigned CarDerivExpW = 8;

  // Per-triangle constants, one RAM per reader
  typedef struct packed {
    car_wab_t [2:0]  walpha;
    car_wab_t [2:0]  wbeta;
    car_ab_t [2:0]   alpha;
    car_ab_t [2:0]   beta;
    car_fp_t         inv_area2;  // 1/(2A)
    car_fp_t [2:0]   z;          // denormals flushed
    car_prim_id_t    prim_id;
    logic            front;
  } car_bary_slot_t;

  typedef struct packed {
    car_fp_t       un;     // anchor at the nearest vertex n
    car_fp_t       vn;
    car_fp_t       du_j;   // u[j] - u[n], j = n+1 mod 3
    car_fp_t       du_k;   // u[k] - u[n], k = n+2 mod 3
    car_fp_t       dv_j;
    car_fp_t       dv_k;
    car_fp_t       gx_u;   // sum over i of W*alpha[i] * (u[i] - u[n]), times 2^-deriv_exp
    car_fp_t       gy_u;
    car_fp_t       gx_v;
    car_fp_t       gy_v;
    car_tex_size_t tex;
    logic [CarDerivExpW-1:0] deriv_exp;  // scales gx, gy and this set's use of qx, qy
  } car_lod_set_t;

  typedef struct packed {
    car_lod_set_t [CarUvSets-1:0] set;
    car_fp_t                      qx;     // sum of W*alpha, not scaled
    car_fp_t                      qy;     // sum of W*beta, not scaled
    logic [1:0]                   near;   // n
    logic                         deriv_quad;
    logic [1:0]                   nuv;
  } car_lod_slot_t;

  // Bary to lod
  typedef struct packed {
    car_item_e                      kind;
    car_slot_t                      slot;
    logic                           last;
    logic [1:0]                     nuv;
    car_fp_t [CarPixels-1:0][2:0]   b;       // b[pixel][vertex]
    car_fp_t [CarPixels-1:0]        inv_s;   // 1/S at true scale, zero at a fallback pixel
  } car_bary_out_t;

  // Output queue entries
  typedef struct packed {
    logic [1:0]                nuv;     // uv beats that follow a quad beat
    logic [CarOutUserW-1:0]    user;
    logic [CarAxisDataW-1:0]   data;
  } car_qq_entry_t;

  typedef struct packed {
    logic [CarOutUserW-1:0]    user;
    logic [CarAxisDataW-1:0]   data;
  } car_uvq_entry_t;

  // REGISTER MAP
  typedef enum logic [CarApbAddrW-1:0] {
    CarRegId         = 12'h000,
    CarRegStatus     = 12'h004,
    CarRegCommit     = 12'h008,
    CarRegVpOrigin   = 12'h010,
    CarRegVpSize     = 12'h014,
    CarRegScCtrl     = 12'h018,
    CarRegScMin      = 12'h01c,
    CarRegScMax      = 12'h020,
    CarRegSample01   = 12'h024,
    CarRegSample23   = 12'h028,
    CarRegBinCtrl    = 12'h02c,
    CarRegErr        = 12'h030,
    CarRegIrqEn      = 12'h034,
    CarRegCntTriIn   = 12'h040,
    CarRegCntCulled  = 12'h044,
    CarRegCntReject  = 12'h048,
    CarRegCntMalform = 12'h04c,
    CarRegCntQuads   = 12'h050,
    CarRegCntTokens  = 12'h054
  } car_reg_addr_e;

  localparam logic [31:0] CarIdValue = 32'h4341_5201;

  typedef enum int unsigned {
    CarErrMalformed = 0,
    CarErrInvalid   = 1,
    CarErrGuard     = 2
  } car_err_bit_e;

  localparam int unsigned CarErrBits = 3;

  // Event pulses from the units to the counters and error flags
  typedef struct packed {
    logic tri_in;
    logic culled;
    logic rejected;
    logic malformed;
    logic err_invalid;
    logic err_guard;
  } car_setup_events_t;

  typedef struct packed {
    logic quad_out;
    logic token_out;
  } car_out_events_t;

  localparam car_state_regs_t CarStateRegsReset = '{
    bin_en:  1'b0,
    pattern: CarPatternDefault,
    sc_en:   1'b0,
    sc_y1:   '0,
    sc_x1:   '0,
    sc_y0:   '0,
    sc_x0:   '0,
    vp_h:    CarVpSizeW'(CarVpSizeMax),
    vp_w:    CarVpSizeW'(CarVpSizeMax),
    vp_y0:   '0,
    vp_x0:   '0
  };

  // APB4 WRITE
  // Strobed byte lanes take the bus data
  function automatic logic [CarApbDataW-1:0] car_apb_merge(
      input logic [CarApbDataW-1:0] old_value, input logic [CarApbDataW-1:0] data,
      input logic [CarApbDataW-1:0] mask);
    return (old_value & ~mask) | (data & mask);
  endfunction

  // SEGMENTED ADD
  // Sums in 8-bit segments with the carries looked ahead across them. A plain adder of an edge
  // value's width is mapped as a ripple chain, and a carry select as a chain through every
  // segment, so each segment gives its generate and propagate. The width is that of the widest
  // user, the binner's bin-corner edge value; narrower users extend their operands.
  localparam int unsigned CarSegAddW = 52;
  localparam int unsigned CarSegW    = 8;
  localparam int unsigned CarSegs    = (CarSegAddW + CarSegW - 1) / CarSegW;

  typedef logic [CarSegAddW-1:0] car_seg_sum_t;

  function automatic car_seg_sum_t car_segment_add(car_seg_sum_t a, car_seg_sum_t b);
    logic [CarSegs*CarSegW-1:0] a_pad;
    logic [CarSegs*CarSegW-1:0] b_pad;
    car_seg_sum_t               sum;
    logic [CarSegW-1:0]         seg;
    logic [CarSegW:0]           seg_sum;
    logic [CarSegs:0]           carry;
    logic                       propagate;
    a_pad    = (CarSegs * CarSegW)'(a);
    b_pad    = (CarSegs * CarSegW)'(b);
    carry[0] = 1'b0;
    for (int g = 0; g < CarSegs; g++) begin
      seg_sum    = {1'b0, a_pad[g*CarSegW+:CarSegW]} + {1'b0, b_pad[g*CarSegW+:CarSegW]};
      propagate  = &(a_pad[g*CarSegW+:CarSegW] ^ b_pad[g*CarSegW+:CarSegW]);
      carry[g+1] = seg_sum[CarSegW] | (propagate & carry[g]);
    end
    for (int g = 0; g < CarSegs; g++) begin
      seg = a_pad[g*CarSegW+:CarSegW] + b_pad[g*CarSegW+:CarSegW] + CarSegW'(carry[g]);
      for (int k = 0; k < CarSegW; k++) begin
        if (g * CarSegW + k < CarSegAddW) begin
          sum[g*CarSegW+k] = seg[k];
        end
      end
    end
    return sum;
  endfunction

endpackage
