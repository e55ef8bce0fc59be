// Internal widths and stage records of the fine rasterizer.
package car_fine_pkg;

  import car_pkg::*;

  // WIDTHS
  localparam int unsigned CarFineSlots = 8;  // row or column offsets of one step
  // Every sample of a tile lies less than 2^36 from its origin in E, so E is clamped to 38 bits for
  // the tests, which keeps the sign of each sample sum and fits the sums in 39.
  localparam int unsigned CarFineClampW = 38;
  localparam int unsigned CarFineSumW = CarFineClampW + 1;  // partial and full sample sums
  localparam int unsigned CarFineSumLowW = 20;  // low part, added in the walk
  localparam int unsigned CarFineSumHighW = CarFineSumW - CarFineSumLowW;
  localparam int unsigned CarFineColW = CarAbW + 13;  // alpha or beta times an offset
  localparam int unsigned CarFineLowW = CarAhatW / 2;  // low half of the A-hat add
  localparam int unsigned CarFineHighW = CarAhatW - CarFineLowW;
  localparam int unsigned CarFineMulW = 9;  // sample offset with the pixel-pair bit of 1x
  localparam int unsigned CarFineDigits = 5;  // radix-4 digits of an offset
  localparam int unsigned CarFineRowW = CarAbW + 2;  // coefficient times a digit
  localparam int unsigned CarFineProdW = CarAbW + CarFineMulW + 1;
  localparam int unsigned CarFineSplitW = 17;  // low part of a product, added apart
  localparam int unsigned CarFinePartLoW = CarFineSplitW + 1;  // with its carry out
  localparam int unsigned CarFinePartHiW = CarFineProdW - CarFineSplitW;

  typedef logic signed [CarFineSumW-1:0] car_fine_sum_t;
  typedef logic signed [CarFineColW-1:0] car_fine_col_t;
  typedef logic [CarFineSumLowW:0] car_fine_sum_low_t;  // with the carry out
  typedef logic [CarFineSumHighW-1:0] car_fine_sum_high_t;
  typedef logic [CarFinePartLoW-1:0] car_fine_part_lo_t;
  typedef logic signed [CarFinePartHiW-1:0] car_fine_part_hi_t;
  typedef logic [CarFineMulW-1:0] car_fine_mul_t;
  typedef logic [CarFineProdW-1:0] car_fine_prod_t;

  // Coefficient times a sample offset, as the sums of the product bits on either side of bit 17
  typedef struct packed {
    car_fine_part_hi_t hi;
    car_fine_part_lo_t lo;
  } car_fine_part_t;

  // Radix-4 digit of a sample offset, from -2 to 2
  typedef struct packed {
    logic negate;
    logic twice;
    logic once;
  } car_fine_digit_t;

  // Digits of the four sample offsets of a tile on one axis
  typedef car_fine_digit_t [CarSamples-1:0][CarFineDigits-1:0] car_fine_offset_sel_t;

  // Quad inside the tile
  typedef struct packed {
    logic [1:0] y;
    logic [1:0] x;
  } car_fine_qpos_t;

  // Tile values carried to emission
  typedef struct packed {
    car_slot_t                    slot;
    logic [1:0]                   nuv;
    logic                         msaa4x;
    car_offset_t [CarSamples-1:0] pattern;
    car_tile_coord_t              tile_x;
    car_tile_coord_t              tile_y;
    car_edge_t [2:0]              e;
    car_ahat_t [2:0]              ahat;
    car_ab_t [2:0]                alpha;
    car_ab_t [2:0]                beta;
    car_wab_t [2:0]               walpha;
    car_wab_t [2:0]               wbeta;
  } car_fine_ctx_t;

  // Walk to test, one step
  typedef struct packed {
    car_item_e                                  kind;
    logic                                       prim_end;       // last step of its primitive
    logic                                       accept;
    car_fine_qpos_t                             pos;            // origin quad of the step
    logic [CarTests-1:0]                        enable;         // clip and quad mask of each test
    // Row and column sums of each slot: the low part added, the upper parts of base and offset
    // still apart
    car_fine_sum_low_t [2:0][CarFineSlots-1:0]  row_low;
    car_fine_sum_high_t [2:0][CarFineSlots-1:0] row_high;
    car_fine_sum_high_t [2:0]                   row_base_high;
    car_fine_sum_low_t [2:0][CarFineSlots-1:0]  col_low;
    car_fine_sum_high_t [2:0][CarFineSlots-1:0] col_high;
    car_fine_sum_high_t [2:0]                   col_base_high;
    car_fine_ctx_t                              ctx;
  } car_fine_step_t;

  // Test to pack, up to four quads
  typedef struct packed {
    car_item_e                          kind;
    logic                               prim_end;
    car_fine_qpos_t                     pos;
    logic [CarPixels-1:0]               pending;   // quads with coverage
    logic [CarPixels-1:0][CarTests-1:0] coverage;
    car_fine_ctx_t                      ctx;
  } car_fine_group_t;

  // One item on its way to the hold register
  typedef struct packed {
    car_item_e                   kind;
    logic                        close;       // primitive ends without a quad here
    logic                        prim_last;   // last quad of its primitive
    car_slot_t                   slot;
    logic [1:0]                  nuv;
    car_quad_coord_t             quad_x;
    car_quad_coord_t             quad_y;
    logic [CarTests-1:0]         coverage;
    car_offset_t [CarPixels-1:0] eval;
    car_edge_t [2:0]             e_sum;       // E and A-hat in carry-save form
    car_edge_t [2:0]             e_carry;
    car_ahat_t [2:0]             ahat_sum;
    car_ahat_t [2:0]             ahat_carry;
  } car_fine_emit_t;

  // Radix-4 digits of an unsigned offset (Booth recoding)
  function automatic car_fine_digit_t [CarFineDigits-1:0] car_fine_recode(
      input car_fine_mul_t offset);
    car_fine_digit_t [CarFineDigits-1:0] digits;
    logic [2*CarFineDigits:0] bits;
    bits = {1'b0, offset, 1'b0};
    for (int j = 0; j < CarFineDigits; j++) begin
      digits[j].once = bits[2*j+1] ^ bits[2*j];
      digits[j].twice = (bits[2*j+2] && !bits[2*j+1] && !bits[2*j]) ||
                         (!bits[2*j+2] && bits[2*j+1] && bits[2*j]);
      digits[j].negate = bits[2*j+2] && !(bits[2*j+1] && bits[2*j]);
    end
    return digits;
  endfunction

  // Offset digits of a tile: the sample pattern in 4x, the pixel centers of a pixel pair in 1x
  function automatic car_fine_offset_sel_t car_fine_offset_sel(
      input logic msaa4x, input car_offset_t [CarSamples-1:0] pattern, input logic y_axis);
    car_fine_offset_sel_t sel;
    for (int b = 0; b < CarSamples; b++) begin
      car_fine_mul_t offset;
      if (msaa4x) begin
        offset = {1'b0, y_axis ? pattern[b].y : pattern[b].x};
      end else begin
        offset = {
          y_axis ? 1'((b >> 1) % 2) : 1'(b % 2), y_axis ? CarPixelCenter.y : CarPixelCenter.x
        };
      end
      sel[b] = car_fine_recode(offset);
    end
    return sel;
  endfunction

  // Index of the lowest set bit, zero when none is set
  function automatic logic [3:0] car_fine_first16(input logic [15:0] bits);
    logic [3:0] index;
    index = '0;
    for (int i = 15; i >= 0; i--) begin
      if (bits[i]) begin
        index = 4'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [1:0] car_fine_first4(input logic [3:0] bits);
    logic [1:0] index;
    index = '0;
    for (int i = 3; i >= 0; i--) begin
      if (bits[i]) begin
        index = 2'(i);
      end
    end
    return index;
  endfunction

endpackage
