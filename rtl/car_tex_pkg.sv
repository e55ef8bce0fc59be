// Shared widths, formats, descriptors and items between the texture unit's stages.
package car_tex_pkg;

  import car_pkg::*;

  // STREAM PORTS
  localparam int unsigned CarTexReqUserW = 105;
  localparam int unsigned CarTexRspUserW = 26;
  localparam int unsigned CarTexTagW     = 16;
  localparam int unsigned CarTexPixels   = 4;

  // MEMORY PORT
  localparam int unsigned CarTexAddrW     = 40;
  localparam int unsigned CarTexBeatShift = 5;     // 32-byte beats
  localparam logic [2:0]  CarTexAxiSize   = 3'd5;
  localparam logic [1:0]  CarTexAxiIncr   = 2'b01;
  localparam logic [1:0]  CarTexRespOkay  = 2'b00;

  // TEXTURES
  localparam int unsigned CarTexSlots     = 8;
  localparam int unsigned CarTexSlotW     = 3;
  localparam int unsigned CarTexSizeMax   = 16384;
  localparam int unsigned CarTexDimW      = 14;    // size minus one
  localparam int unsigned CarTexSizeW     = 15;    // size, 1 to 16384
  localparam int unsigned CarTexLevels    = 15;
  localparam int unsigned CarTexLevelW    = 4;
  localparam int unsigned CarTexBlockW    = 12;    // block column or row
  localparam int unsigned CarTexBprW      = 13;    // blocks per row, 1 to 4096
  localparam int unsigned CarTexOffsetW   = 26;    // level offset in 64-byte units
  localparam int unsigned CarTexAnisoMax  = 16;
  localparam int unsigned CarTexAnisoW    = 5;     // 1 to 16

  // ARITHMETIC
  localparam int unsigned CarTexLog2W     = 16;    // floor(256 log2 x), signed
  localparam int unsigned CarTexCoordW    = 40;    // signed, 24 fractional bits
  localparam int unsigned CarTexCoordFrac = 24;
  localparam int unsigned CarTexPosFrac   = 8;     // texel position fraction
  localparam int unsigned CarTexTexelW    = 16;    // texel index with sign and overflow room
  localparam int unsigned CarTexFracW     = 8;     // bilinear and level fractions
  localparam int unsigned CarTexLevelWtW  = 9;     // 0 to 256
  localparam int unsigned CarTexChanW     = 16;    // filter channel, value / 65536
  localparam int unsigned CarTexSumW      = 45;    // pixel sum of one channel
  localparam int unsigned CarTexFp16W     = 16;

  localparam logic signed [CarTexLog2W-1:0] CarTexLog2Zero = 16'sh8000;
  localparam logic signed [CarTexLog2W-1:0] CarTexLog2Inf  = 16'sh7fff;
  localparam logic [CarFpW-1:0]             CarFpMaxFinite = 32'h7f7f_ffff;

  // CACHE GEOMETRY
  localparam int unsigned CarTexTagBanks   = 4;    // block parity (bx mod 2, by mod 2)
  localparam int unsigned CarTexSets       = 16;
  localparam int unsigned CarTexWays       = 4;
  localparam int unsigned CarTexLines      = 256;
  localparam int unsigned CarTexLineW      = 8;    // {bank, set, way}
  localparam int unsigned CarTexSetW       = 4;
  localparam int unsigned CarTexWayW       = 2;
  localparam int unsigned CarTexDataBanks  = 4;    // texel parity (x mod 2, y mod 2)
  localparam int unsigned CarTexWordW      = 128;  // four RGBA8 texels of one parity
  localparam int unsigned CarTexFifoDepth  = 128;  // latency FIFO, probe passes
  localparam int unsigned CarTexMissDepth  = 32;   // miss queue, lines
  localparam int unsigned CarTexRefW       = 8;    // reference count

  // APB REGISTERS
  localparam logic [CarApbDataW-1:0] CarTexId = 32'h4341_5401;
  localparam int unsigned CarTexErrBits  = 4;
  localparam int unsigned CarTexCounters = 9;

  typedef enum logic [CarApbAddrW-1:0] {
    CarTexRegId       = 12'h000,
    CarTexRegStatus   = 12'h004,
    CarTexRegCtrl     = 12'h008,
    CarTexRegSlotOk   = 12'h00C,
    CarTexRegDescErr  = 12'h010,
    CarTexRegErr      = 12'h014,
    CarTexRegIrqEn    = 12'h018,
    CarTexRegCntReq   = 12'h040,
    CarTexRegCntProbe = 12'h044,
    CarTexRegCntLook  = 12'h048,
    CarTexRegCntMiss  = 12'h04C,
    CarTexRegCntBeat  = 12'h050,
    CarTexRegCntStall = 12'h054,
    CarTexRegCntMalf  = 12'h058,
    CarTexRegCntInval = 12'h05C,
    CarTexRegCntMemEr = 12'h060
  } car_tex_reg_e;

  localparam logic [CarApbAddrW-1:0] CarTexRegDescBase = 12'h100;  // slot s word k at 0x100 + 32s + 4k
  localparam int unsigned            CarTexDescWords   = 8;

  // Error flag bits of ERR and IRQ_EN
  localparam int unsigned CarTexErrMalformed = 0;
  localparam int unsigned CarTexErrInvalid   = 1;
  localparam int unsigned CarTexErrDesc      = 2;
  localparam int unsigned CarTexErrMemory    = 3;

  // SCALAR TYPES
  typedef logic [CarTexAddrW-1:0]          car_tex_addr_t;
  typedef logic [CarTexSlotW-1:0]          car_tex_slot_t;
  typedef logic [CarTexLevelW-1:0]         car_tex_level_t;
  typedef logic [CarTexBlockW-1:0]         car_tex_block_t;
  typedef logic [CarTexLineW-1:0]          car_tex_line_t;
  typedef logic [CarTexTagW-1:0]           car_tex_tag_t;
  typedef logic [CarTexAnisoW-1:0]         car_tex_aniso_t;
  typedef logic [CarTexFracW-1:0]          car_tex_frac_t;
  typedef logic signed [CarTexLog2W-1:0]   car_tex_log2_t;
  typedef logic signed [CarTexCoordW-1:0]  car_tex_coord_t;
  typedef logic [CarTexFp16W-1:0]          car_fp16_t;
  typedef logic [31:0]                     car_rgba8_t;   // R [7:0], G [15:8], B [23:16], A [31:24]

  // Table read of the LOD's log2, which car_tex_lod registers before the compare
  typedef struct packed {
    logic [7:0]  exponent;
    logic [7:0]  candidate;
    logic [14:0] offset;
    logic [13:0] low;        // fraction bits below the table index
  } car_tex_log2_split_t;

  // ENUMS
  typedef enum logic [1:0] {
    CarTexGradImplicit = 2'd0,
    CarTexGradExplicit = 2'd1,
    CarTexGradLod      = 2'd2,
    CarTexGradRsvd     = 2'd3   // malformed
  } car_tex_grad_e;

  typedef enum logic [2:0] {
    CarTexFmtRgba8    = 3'd0,
    CarTexFmtRgb565   = 3'd1,
    CarTexFmtRgba4444 = 3'd2,
    CarTexFmtRgba5551 = 3'd3,
    CarTexFmtRg8      = 3'd4,
    CarTexFmtR8       = 3'd5,
    CarTexFmtRsvd6    = 3'd6,   // fails the descriptor check
    CarTexFmtRsvd7    = 3'd7
  } car_tex_format_e;

  typedef enum logic [1:0] {
    CarTexWrapRepeat = 2'd0,
    CarTexWrapMirror = 2'd1,
    CarTexWrapEdge   = 2'd2,
    CarTexWrapBorder = 2'd3
  } car_tex_wrap_e;

  typedef enum logic {
    CarTexFilterNearest = 1'b0,
    CarTexFilterLinear  = 1'b1
  } car_tex_filter_e;

  typedef enum logic [1:0] {
    CarTexMipNone    = 2'd0,
    CarTexMipNearest = 2'd1,
    CarTexMipLinear  = 2'd2,
    CarTexMipRsvd    = 2'd3   // fails the descriptor check
  } car_tex_mip_e;

  // REQUEST AND RESPONSE
  // Request tuser, read on the first beat of a packet
  typedef struct packed {
    car_tex_tag_t                 tag;       // [104:89]
    car_lod_t                     lod_bias;  // [88:73]
    car_tex_grad_e                grad;      // [72:71]
    logic [CarTexPixels-1:0]      mask;      // [70:67]
    car_tex_slot_t                slot;      // [66:64]
    car_lod_t [CarTexPixels-1:0]  lod;       // [63:0], pixel p at [16p+15:16p]
  } car_tex_req_user_t;

  typedef struct packed {
    logic                         err_invalid;    // [25]
    logic                         err_malformed;  // [24]
    logic [CarTexPixels-1:0]      err_memory;     // [23:20], per pixel
    logic [CarTexPixels-1:0]      mask;           // [19:16]
    car_tex_tag_t                 tag;            // [15:0]
  } car_tex_rsp_user_t;

  typedef struct packed {
    car_fp16_t a;
    car_fp16_t b;
    car_fp16_t g;
    car_fp16_t r;
  } car_tex_color_t;

  // DESCRIPTORS
  // A committed descriptor; valid is one only when the slot is enabled and passed the check
  typedef struct packed {
    logic               valid;
    car_tex_addr_t      base;
    logic [CarTexDimW-1:0] width_m1;
    logic [CarTexDimW-1:0] height_m1;
    car_tex_level_t     levels_m1;
    car_tex_format_e    format;
    logic               srgb;
    car_tex_wrap_e      wrap_u;
    car_tex_wrap_e      wrap_v;
    car_tex_filter_e    mag_filter;
    car_tex_filter_e    min_filter;
    car_tex_mip_e       mip;
    car_tex_aniso_t     max_aniso;
    car_lod_t           lod_bias;
    car_lod_t           min_lod;
    car_lod_t           max_lod;
    car_rgba8_t         border;
  } car_tex_desc_t;

  typedef struct packed {
    logic [CarTexOffsetW-1:0] offset;   // level start in 64-byte units from the base
    logic [CarTexBprW-1:0]    bpr;      // blocks per row
  } car_tex_level_entry_t;

  // ITEMS BETWEEN STAGES
  // Request bookkeeping that travels with every item of a request
  typedef struct packed {
    car_tex_tag_t            tag;
    logic [CarTexPixels-1:0] mask;
    logic                    err_malformed;
    logic                    err_invalid;
  } car_tex_req_info_t;

  // car_tex_in to car_tex_lod: one active pixel, or a marker for a request without one
  typedef struct packed {
    car_tex_req_info_t req;
    logic              marker;      // no pixel: empty or error request
    logic              req_last;    // last item of the request
    logic [1:0]        pixel;
    car_tex_slot_t     slot;
    car_tex_grad_e     grad;
    car_lod_t          req_bias;
    car_lod_t          lod_in;      // explicit LOD mode
    car_fp_t           u;
    car_fp_t           v;
    car_fp_t           dudx;
    car_fp_t           dvdx;
    car_fp_t           dudy;
    car_fp_t           dvdy;
  } car_tex_pixel_t;

  // car_tex_lod to car_tex_probe: the pixel's footprint choices
  typedef struct packed {
    car_tex_req_info_t req;
    logic              marker;
    logic              req_last;
    logic [1:0]        pixel;
    car_tex_slot_t     slot;
    car_fp_t           u;
    car_fp_t           v;
    car_fp_t           du;          // major axis, normalized units
    car_fp_t           dv;
    car_tex_aniso_t    probes;      // N, 1 to 16
    car_tex_filter_e   filter;
    car_tex_level_t    level;
    logic              two_levels;
    car_tex_frac_t     level_frac;
  } car_tex_foot_t;

  // car_tex_probe to car_tex_addr: one probe on one level
  typedef struct packed {
    car_tex_req_info_t            req;
    logic                         marker;
    logic                         req_last;    // last probe of the request
    logic                         pixel_first; // first probe of the pixel
    logic                         pixel_last;  // last probe of the pixel
    logic [1:0]                   pixel;
    car_tex_slot_t                slot;
    car_fp_t                      u;
    car_fp_t                      v;
    car_tex_aniso_t               probes;      // N of the pixel
    car_tex_filter_e              filter;
    car_tex_level_t               level;
    logic [CarTexLevelWtW-1:0]    level_weight;
  } car_tex_probe_t;

  // One footprint column (x) or row (y)
  typedef struct packed {
    car_tex_block_t block;
    logic [1:0]     texel;     // position inside the block
    logic           border;    // outside the level under clamp to border
  } car_tex_axis_t;

  // car_tex_addr to car_tex_tag: the probe's four texels, index 0 is x0 or y0
  typedef struct packed {
    car_tex_req_info_t            req;
    logic                         marker;
    logic                         req_last;
    logic                         pixel_first;
    logic                         pixel_last;
    logic [1:0]                   pixel;
    car_tex_slot_t                slot;
    car_tex_level_t               level;
    car_tex_axis_t [1:0]          x;
    car_tex_axis_t [1:0]          y;
    car_tex_frac_t                frac_x;
    car_tex_frac_t                frac_y;
    logic                         conflict_x;
    logic                         conflict_y;
    car_tex_aniso_t               probes;
    logic [CarTexLevelWtW-1:0]    level_weight;
  } car_tex_fetch_t;

  // Texel order of a footprint: 0 (x0, y0), 1 (x1, y0), 2 (x0, y1), 3 (x1, y1)
  localparam int unsigned CarTexFootTexels = 4;

  // car_tex_tag to car_tex_data through the latency FIFO: one pass of a probe
  typedef struct packed {
    car_tex_req_info_t                     req;
    logic                                  marker;
    logic                                  req_last;     // last pass of the request
    logic                                  pixel_first;  // first pass of the pixel
    logic                                  pixel_last;   // last pass of the pixel
    logic [1:0]                            pixel;
    car_tex_slot_t                         slot;
    logic [CarTexFootTexels-1:0]           present;      // texels this pass reads
    logic [CarTexFootTexels-1:0]           border;
    car_tex_line_t [CarTexFootTexels-1:0]  line;
    logic [1:0]                            texel_x0;     // x0 and x1 inside their blocks
    logic [1:0]                            texel_x1;
    logic [1:0]                            texel_y0;
    logic [1:0]                            texel_y1;
    car_tex_frac_t                         frac_x;
    car_tex_frac_t                         frac_y;
    car_tex_aniso_t                        probes;
    logic [CarTexLevelWtW-1:0]             level_weight;
  } car_tex_pass_t;

  // car_tex_data to car_tex_filter: the pass's texels, absent texels zero
  typedef struct packed {
    car_tex_req_info_t                  req;
    logic                               marker;
    logic                               req_last;
    logic                               pixel_first;
    logic                               pixel_last;
    logic [1:0]                         pixel;
    logic                               srgb;
    logic                               err_memory;
    car_rgba8_t [CarTexFootTexels-1:0]  texel;
    car_tex_frac_t                      frac_x;
    car_tex_frac_t                      frac_y;
    car_tex_aniso_t                     probes;
    logic [CarTexLevelWtW-1:0]          level_weight;
  } car_tex_texels_t;

  // car_tex_tag to car_tex_fill: one line to fetch
  typedef struct packed {
    car_tex_line_t  line;
    car_tex_slot_t  slot;
    car_tex_level_t level;
    car_tex_block_t bx;
    car_tex_block_t by;
  } car_tex_miss_t;

  // car_tex_fill to car_tex_tag: a line whose data is written
  typedef struct packed {
    car_tex_line_t line;
    logic          error;
  } car_tex_filled_t;

  // Counter events, at most one of each kind a cycle
  typedef struct packed {
    logic mem_error;    // line filled with the error bit
    logic invalid;      // request to an invalid slot
    logic malformed;    // malformed packet
    logic stall_set;    // cycle with the tag stage waiting on a set without a free way
    logic fill_beat;    // read data beat accepted
    logic miss;         // line allocated
    logic lookup;       // probe pass through the tag stage
    logic probe;        // probe entering the tag stage
    logic request;      // response sent
  } car_tex_events_t;

  // FUNCTIONS
  // Block size in bytes as a shift: 6 for 32-bit texels, 5 for 16-bit, 4 for 8-bit
  function automatic logic [2:0] car_tex_block_shift(car_tex_format_e format);
    unique case (format)
      CarTexFmtRgba8: return 3'd6;
      CarTexFmtR8:    return 3'd4;
      default:        return 3'd5;
    endcase
  endfunction

  // Level size in texels: max(1, size >> level)
  function automatic logic [CarTexSizeW-1:0] car_tex_level_size(logic [CarTexDimW-1:0] size_m1,
                                                               car_tex_level_t level);
    logic [CarTexSizeW-1:0] size;
    logic [CarTexSizeW-1:0] shifted;
    size    = CarTexSizeW'(size_m1) + 1'b1;
    shifted = size >> level;
    return (shifted == '0) ? CarTexSizeW'(1) : shifted;
  endfunction

endpackage
