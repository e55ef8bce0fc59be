// Shared widths, memory formats, items and register layout of the tile binner.
package car_bin_pkg;

  import car_pkg::*;

  // STREAM PORTS
  localparam int unsigned CarBinInUserW  = 2;      // [0] token, [1] frame end
  localparam int unsigned CarBinOutUserW = 1;      // the rasterizer's input format

  // MEMORY PORT
  localparam int unsigned CarBinAddrW     = 40;
  localparam int unsigned CarBinIdW       = 1;
  localparam int unsigned CarBinStrbW     = CarAxisDataW / 8;
  localparam int unsigned CarBinBeatShift = 5;     // 32-byte beats
  localparam logic [2:0]  CarBinAxiSize   = 3'd5;
  localparam logic [1:0]  CarBinAxiIncr   = 2'b01;
  localparam logic [1:0]  CarBinRespOkay  = 2'b00;
  localparam logic [CarBinIdW-1:0] CarBinIdChunk = 1'b0;  // chunk read stream
  localparam logic [CarBinIdW-1:0] CarBinIdData  = 1'b1;  // record and token read stream

  // GRID
  localparam int unsigned CarBinMaxBins    = 4096;
  localparam int unsigned CarBinIdxW       = 12;   // bin index, by * bins_x + bx
  localparam int unsigned CarBinNumW       = 13;   // bin count, 0 to 4096
  localparam int unsigned CarBinCoordW     = 11;   // bin column or row, 0 to 1023
  localparam int unsigned CarBinOrgW       = 14;   // grid origin in pixels
  localparam int unsigned CarBinSizeW      = 15;   // grid size in pixels, 1 to 16384
  localparam int unsigned CarBinSizeMax    = 16384;
  localparam int unsigned CarBinCodeW      = 3;    // bin size code, log2 of pixels minus 4
  localparam int unsigned CarBinCodeMax    = 4;    // 256 pixels
  localparam int unsigned CarBinLog2W      = 4;    // log2 of a bin side in pixels, 4 to 8
  localparam int unsigned CarBinLog2Min    = 4;
  localparam int unsigned CarBinEdgeW      = 52;   // edge value at a bin corner

  // RECORDS, TOKENS AND CHUNKS
  localparam int unsigned CarBinRecIdxW    = 24;
  localparam int unsigned CarBinTokIdxW    = 24;
  localparam int unsigned CarBinChunkIdxW  = 20;
  localparam int unsigned CarBinRecShift   = 7;    // 128-byte record stride
  localparam int unsigned CarBinRecBeats   = 3;
  localparam int unsigned CarBinTokShift   = 5;    // 32-byte token stride
  localparam int unsigned CarBinChunkShift = 9;    // 512-byte chunks
  localparam int unsigned CarBinEntryW     = 64;
  localparam int unsigned CarBinChunkEntries = 64;
  localparam int unsigned CarBinSlotW      = 6;    // entry slot in a chunk
  localparam int unsigned CarBinLinkSlot   = 63;
  localparam int unsigned CarBinFillW      = 7;    // entries in a tail chunk, 1 to 64
  localparam int unsigned CarBinBeatEntries = 4;
  localparam int unsigned CarBinChunkBeats = 16;
  localparam int unsigned CarBinLineBeats  = 2;    // 64-byte open line

  // DEFAULT SIZES
  localparam int unsigned CarBinOpenLines     = 16;
  localparam int unsigned CarBinChunkBufBeats = 32;
  localparam int unsigned CarBinDataBufBeats  = 128;
  localparam int unsigned CarBinWrOutstanding = 64;   // write bursts awaiting a response, per bank

  // SCALAR TYPES
  typedef logic [CarBinAddrW-1:0]          car_bin_addr_t;
  typedef logic [CarBinIdxW-1:0]           car_bin_idx_t;
  typedef logic [CarBinNumW-1:0]           car_bin_num_t;
  typedef logic [CarBinCoordW-1:0]         car_bin_coord_t;
  typedef logic [CarBinRecIdxW-1:0]        car_bin_rec_t;
  typedef logic [CarBinTokIdxW-1:0]        car_bin_tok_t;
  typedef logic [CarBinChunkIdxW-1:0]      car_bin_chunk_t;
  typedef logic signed [CarBinEdgeW-1:0]   car_bin_edge_t;

  // INPUT STREAM
  // tuser[1] marks a frame-end beat, whatever tuser[0] and tlast are
  localparam int unsigned CarBinUserToken    = 0;
  localparam int unsigned CarBinUserFrameEnd = 1;

  // LIST ENTRIES
  typedef enum logic [3:0] {
    CarBinEntryTri   = 4'h1,
    CarBinEntryState = 4'h2,
    CarBinEntryLink  = 4'h3,
    CarBinEntryEnd   = 4'h4
  } car_bin_kind_e;   // every other code is unknown

  typedef struct packed {
    car_bin_kind_e kind;    // [63:60]
    logic [3:0]    zero;    // [59:56]
    car_bin_rec_t  record;  // [55:32], triangle entries only
    logic [31:0]   value;   // primitive ID, token index or chunk index
  } car_bin_entry_t;

  // BANKS AND PASSES
  typedef enum logic [2:0] {
    CarBankFree      = 3'd0,
    CarBankBinning   = 3'd1,
    CarBankFlushing  = 3'd2,
    CarBankDraining  = 3'd3,
    CarBankReady     = 3'd4,
    CarBankReplaying = 3'd5
  } car_bin_bank_e;

  typedef struct packed {
    car_bin_addr_t   pool_base;
    car_bin_chunk_t  pool_cap;    // chunks
    car_bin_addr_t   tok_base;
    car_bin_tok_t    tok_cap;     // tokens
    car_bin_addr_t   rec_base;
    car_bin_rec_t    rec_cap;     // records
  } car_bin_region_t;

  // Committed configuration, as software writes it
  typedef struct packed {
    car_bin_region_t [1:0]      bank;
    logic [CarBinCodeW-1:0]     bin_h_code;
    logic [CarBinCodeW-1:0]     bin_w_code;
    logic [CarBinSizeW-1:0]     grid_h;
    logic [CarBinSizeW-1:0]     grid_w;
    logic [CarBinOrgW-1:0]      grid_y0;
    logic [CarBinOrgW-1:0]      grid_x0;
  } car_bin_cfg_t;

  // Grid of a frame, derived from a consistent configuration
  typedef struct packed {
    car_bin_num_t               count;     // bins_x * bins_y
    car_bin_coord_t             bins_y1;   // bins_y - 1
    car_bin_coord_t             bins_x1;   // bins_x - 1
    logic [CarBinLog2W-1:0]     log2_bh;
    logic [CarBinLog2W-1:0]     log2_bw;
    logic [CarBinSizeW-1:0]     h;
    logic [CarBinSizeW-1:0]     w;
    logic [CarBinOrgW-1:0]      y0;
    logic [CarBinOrgW-1:0]      x0;
  } car_bin_grid_t;

  // Everything a bank keeps of its pass
  typedef struct packed {
    logic [15:0]      frame;
    logic [7:0]       pass;
    logic             first;       // first pass of the frame
    logic             last;        // last pass of the frame
    car_bin_grid_t    grid;
    car_bin_region_t  region;
    car_bin_rec_t     rec_count;   // records written
    logic [CarBinTokIdxW:0] tok_count;  // tokens written, token 0 included
    logic [CarBinChunkIdxW:0] chunk_top;  // one past the highest chunk allocated
  } car_bin_pass_t;

  // Per-bin state of the pass being binned, one RAM word a bin
  typedef struct packed {
    car_bin_tok_t               last_tok;  // token index of the bin's last state entry
    logic [CarBinSlotW-1:0]     fill;      // next free slot of the tail chunk
    car_bin_chunk_t             tail;
  } car_bin_state_t;

  // Tail of a bin's list, one RAM word a bin and bank, written by the flush walk
  typedef struct packed {
    logic                       nonempty;
    logic [CarBinFillW-1:0]     fill;      // entries of the tail chunk, end entry included
    car_bin_chunk_t             tail;
  } car_bin_tail_t;

  // INTERNAL ITEMS
  typedef enum logic [1:0] {
    CarBinItemTri     = 2'd0,
    CarBinItemPassEnd = 2'd1,   // every earlier item of the pass is ahead of it
    CarBinItemRsvd    = 2'd2,
    CarBinItemRsvd2   = 2'd3
  } car_bin_item_e;

  // Front to walk: one kept triangle or the end of a pass
  typedef struct packed {
    car_bin_item_e              kind;
    logic                       bank;
    logic                       last_pass;  // pass end: the frame ends with this pass
    car_bin_rec_t               record;
    car_prim_id_t               prim_id;
    car_bin_tok_t               token;      // current token index
    car_ab_t [2:0]              alpha;      // oriented, inside is E >= 0
    car_ab_t [2:0]              beta;
    car_bin_edge_t [2:0]        e;          // at the top-left subpixel of bin (bx0, by0)
    car_bin_coord_t             bx0;
    car_bin_coord_t             by0;
    car_bin_coord_t             bx1;        // inclusive
    car_bin_coord_t             by1;
    logic [CarBinLog2W-1:0]     log2_bw;
    logic [CarBinLog2W-1:0]     log2_bh;
    car_bin_coord_t             bins_x1;
  } car_bin_tri_t;

  // Walk to list: one listed bin of a triangle, or the end of a pass
  typedef struct packed {
    car_bin_item_e              kind;
    logic                       bank;
    logic                       last_pass;
    car_bin_idx_t               bin;
    car_bin_rec_t               record;
    car_prim_id_t               prim_id;
    car_bin_tok_t               token;
  } car_bin_ref_t;

  // A write burst beat from the front (records, tokens) or the list (lines, end entries)
  typedef struct packed {
    logic                       bank;
    car_bin_addr_t              addr;       // burst start, read on its first beat
    logic [1:0]                 len;        // beats minus one, 0 to 2
    logic [CarAxisDataW-1:0]    data;
    logic [CarBinStrbW-1:0]     strb;
    logic                       last;
  } car_bin_wr_beat_t;

  // Read requests from the replay and the beats that answer them
  typedef struct packed {
    car_bin_addr_t              addr;
    logic [3:0]                 len;        // beats minus one
  } car_bin_rd_req_t;

  typedef struct packed {
    logic [CarAxisDataW-1:0]    data;
    logic                       err;        // response other than OKAY
    logic                       last;
  } car_bin_rd_beat_t;

  // REGISTER MAP
  typedef enum logic [CarApbAddrW-1:0] {
    CarBinRegId         = 12'h000,
    CarBinRegStatus     = 12'h004,
    CarBinRegCommit     = 12'h008,
    CarBinRegGridOrigin = 12'h010,
    CarBinRegGridSize   = 12'h014,
    CarBinRegBinSize    = 12'h018,
    CarBinRegErr        = 12'h030,
    CarBinRegIrqEn      = 12'h034,
    CarBinRegRecBaseLoA = 12'h040,
    CarBinRegRecBaseHiA = 12'h044,
    CarBinRegRecCapA    = 12'h048,
    CarBinRegTokBaseLoA = 12'h04c,
    CarBinRegTokBaseHiA = 12'h050,
    CarBinRegTokCapA    = 12'h054,
    CarBinRegPoolBaseLoA = 12'h058,
    CarBinRegPoolBaseHiA = 12'h05c,
    CarBinRegPoolCapA   = 12'h060,
    CarBinRegRecBaseLoB = 12'h080,
    CarBinRegRecBaseHiB = 12'h084,
    CarBinRegRecCapB    = 12'h088,
    CarBinRegTokBaseLoB = 12'h08c,
    CarBinRegTokBaseHiB = 12'h090,
    CarBinRegTokCapB    = 12'h094,
    CarBinRegPoolBaseLoB = 12'h098,
    CarBinRegPoolBaseHiB = 12'h09c,
    CarBinRegPoolCapB   = 12'h0a0,
    CarBinRegCntTriIn   = 12'h100,
    CarBinRegCntListed  = 12'h104,
    CarBinRegCntCulled  = 12'h108,
    CarBinRegCntReject  = 12'h10c,
    CarBinRegCntMalform = 12'h110,
    CarBinRegCntEntries = 12'h114,
    CarBinRegCntChunks  = 12'h118,
    CarBinRegCntPasses  = 12'h11c,
    CarBinRegCntOverflow = 12'h120,
    CarBinRegCntFrames  = 12'h124,
    CarBinRegCntWrErr   = 12'h128,
    CarBinRegCntRdErr   = 12'h12c,
    CarBinRegCntListErr = 12'h130,
    CarBinRegCntTokens  = 12'h134
  } car_bin_reg_addr_e;

  localparam int unsigned CarBinBankStride = 32'h40;
  localparam logic [31:0] CarBinIdValue    = 32'h4341_4201;

  typedef enum int unsigned {
    CarBinErrMalformed = 0,
    CarBinErrInvalid   = 1,
    CarBinErrGuard     = 2,
    CarBinErrWrite     = 3,
    CarBinErrRead      = 4,
    CarBinErrList      = 5,
    CarBinErrConfig    = 6
  } car_bin_err_bit_e;

  localparam int unsigned CarBinErrBits = 7;

  // Event pulses from the units to the counters and error flags
  typedef struct packed {
    logic       tri_in;
    logic       token_in;
    logic       culled;
    logic       rejected;
    logic       malformed;
    logic       err_invalid;
    logic       err_guard;
    logic       pass_end;
    logic       overflow;
    logic       frame_end;
  } car_bin_front_events_t;

  typedef struct packed {
    logic       listed;       // a triangle entry was appended
    logic [1:0] entries;      // entries appended this cycle, 0 to 3
    logic       chunk;        // a chunk was allocated
  } car_bin_list_events_t;

  typedef struct packed {
    logic       wr_err;
    logic       rd_err;
    logic       list_err;
  } car_bin_mem_events_t;

endpackage
