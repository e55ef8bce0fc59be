// Jobs and items passed between the stages of the ordered replay.
package car_bin_replay_pkg;

  import car_pkg::*;
  import car_bin_pkg::*;

  // SIZES
  localparam int unsigned CarReplayJobDepth  = 32;   // bins and chunks ahead of the decoder
  localparam int unsigned CarReplayItemDepth = 64;   // decoded entries ahead of the data reads
  localparam int unsigned CarReplayWaitDepth = 64;   // entries whose data reads are in flight
  localparam int unsigned CarReplayOutDepth  = 16;   // output beats, committed per item

  typedef logic [CarBinSizeW-1:0] car_replay_coord_t;

  // Bin token fields that the sequencer knows
  typedef struct packed {
    logic              empty;
    car_bin_idx_t      bin;
    car_replay_coord_t x0;
    car_replay_coord_t y0;
    car_replay_coord_t x1;   // one past the last column
    car_replay_coord_t y1;
  } car_replay_bin_t;

  // SEQUENCER TO DECODER, in the order of the chunk reads
  typedef enum logic [2:0] {
    CarJobEmpty    = 3'd0,   // bin without a list
    CarJobHead     = 3'd1,   // first chunk of a bin's list
    CarJobCont     = 3'd2,   // a later chunk of the same list
    CarJobFrameEnd = 3'd3,
    CarJobBankEnd  = 3'd4
  } car_replay_job_e;

  typedef struct packed {
    car_replay_job_e          kind;
    car_replay_bin_t          bin;
    car_bin_chunk_t           chunk;
    car_bin_chunk_t           tail;    // tail chunk of the list
    logic [CarBinFillW-1:0]   fill;    // entries of the tail chunk
  } car_replay_job_t;

  // DECODER TO EMITTER, in list order
  typedef enum logic [2:0] {
    CarItemBin      = 3'd0,
    CarItemFrameEnd = 3'd1,
    CarItemState    = 3'd2,   // one token beat to read
    CarItemTri      = 3'd3,   // three record beats to read
    CarItemListErr  = 3'd4,
    CarItemChunkErr = 3'd5,
    CarItemBankEnd  = 3'd6
  } car_replay_item_e;

  localparam int unsigned CarReplayItemW = $bits(car_replay_bin_t);

  typedef struct packed {
    car_replay_item_e            kind;
    logic [CarReplayItemW-1:0]   data;   // bin fields, or record or token index and primitive ID
  } car_replay_item_t;

  function automatic car_replay_item_t car_replay_bin_item(car_replay_item_e kind,
                                                          car_replay_bin_t bin);
    car_replay_item_t item;
    item.kind = kind;
    item.data = bin;
    return item;
  endfunction

  function automatic car_replay_item_t car_replay_entry_item(car_replay_item_e kind,
                                                            car_bin_rec_t index,
                                                            car_prim_id_t prim_id);
    car_replay_item_t item;
    item.kind = kind;
    item.data = CarReplayItemW'({index, prim_id});
    return item;
  endfunction

  function automatic car_bin_rec_t car_replay_index(logic [CarReplayItemW-1:0] data);
    return data[32 +: CarBinRecIdxW];
  endfunction

  function automatic car_prim_id_t car_replay_prim(logic [CarReplayItemW-1:0] data);
    return data[31:0];
  endfunction

endpackage
