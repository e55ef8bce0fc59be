// Bin box of a triangle against the grid, and the offset of its first bin from the first tile.
module car_bin_front_box
  import car_pkg::*;
  import car_bin_pkg::*;
  import car_bin_front_pkg::*;
#(
    parameter int unsigned ClipW = 17
) (
    input  logic                      clk_i,
    input  logic                      adv_i,      // every stage moves on
    input  logic                      entry_i,    // a kept triangle enters stage 0
    input  logic          [      2:0] stage_i,    // a triangle sits in stage s
    input  logic                      late_i,     // a triangle leaves stage 5
    input  car_fix_t      [      2:0] x_i,        // with entry_i
    input  car_fix_t      [      2:0] y_i,
    input  car_prim_id_t              prim_id_i,
    input  car_bin_draw_t             draw_i,
    // The grid's bin counts are read by the bin walk, not here.
    // verilator lint_off UNUSEDSIGNAL
    input  car_bin_grid_t             grid_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic signed   [ClipW-1:0] grid_x1_i,  // last pixel of the grid
    input  logic signed   [ClipW-1:0] grid_y1_i,
    output car_bin_box_t              box_o       // stages 6 to 8
);

  localparam int unsigned BoxW = CarFixW - CarSubpixBits;
  localparam int unsigned RelW = CarBinSizeW;  // pixel offset into the grid

  typedef logic signed [ClipW-1:0] clip_t;
  typedef logic signed [BoxW-1:0] box_coord_t;

  function automatic box_coord_t min3(box_coord_t a, box_coord_t b, box_coord_t c);
    box_coord_t low;
    low = (a < b) ? a : b;
    return (c < low) ? c : low;
  endfunction

  function automatic box_coord_t max3(box_coord_t a, box_coord_t b, box_coord_t c);
    box_coord_t high;
    high = (a > b) ? a : b;
    return (c > high) ? c : high;
  endfunction

  // PIXEL BOX
  // The same pixel box and clip as the edge setup, kept here at full pixel resolution, since
  // the bin box and the offset of the bin corner from the first tile need the low bits.
  box_coord_t    box_x0_q;
  box_coord_t    box_x1_q;
  box_coord_t    box_y0_q;
  box_coord_t    box_y1_q;
  car_prim_id_t  entry_prim_q;
  car_bin_draw_t entry_draw_q;

  always_ff @(posedge clk_i) begin
    if (adv_i && entry_i) begin
      box_x0_q <= min3(
          box_coord_t'(x_i[0] >>> CarSubpixBits),
          box_coord_t'(x_i[1] >>> CarSubpixBits),
          box_coord_t'(x_i[2] >>> CarSubpixBits)
      );
      box_x1_q <= max3(
          box_coord_t'(x_i[0] >>> CarSubpixBits),
          box_coord_t'(x_i[1] >>> CarSubpixBits),
          box_coord_t'(x_i[2] >>> CarSubpixBits)
      );
      box_y0_q <= min3(
          box_coord_t'(y_i[0] >>> CarSubpixBits),
          box_coord_t'(y_i[1] >>> CarSubpixBits),
          box_coord_t'(y_i[2] >>> CarSubpixBits)
      );
      box_y1_q <= max3(
          box_coord_t'(y_i[0] >>> CarSubpixBits),
          box_coord_t'(y_i[1] >>> CarSubpixBits),
          box_coord_t'(y_i[2] >>> CarSubpixBits)
      );
      entry_prim_q <= prim_id_i;
      entry_draw_q <= draw_i;
    end
  end

  // Grid as a clip rectangle
  clip_t grid_x0;
  clip_t grid_y0;

  assign grid_x0 = clip_t'(grid_i.x0);
  assign grid_y0 = clip_t'(grid_i.y0);

  // STAGE 0: OFFSETS OF THE CLIPPED BOX INTO THE GRID
  logic [RelW-1:0] rel_x0_q;
  logic [RelW-1:0] rel_x1_q;
  logic [RelW-1:0] rel_y0_q;
  logic [RelW-1:0] rel_y1_q;
  logic [     2:0] tile_off_x_q;  // clipped left pixel within its 8-pixel tile
  logic [     2:0] tile_off_y_q;

  always_ff @(posedge clk_i) begin
    if (adv_i && stage_i[0]) begin
      clip_t inter_x0;
      clip_t inter_x1;
      clip_t inter_y0;
      clip_t inter_y1;
      inter_x0 = (clip_t'(box_x0_q) > grid_x0) ? clip_t'(box_x0_q) : grid_x0;
      inter_x1 = (clip_t'(box_x1_q) < grid_x1_i) ? clip_t'(box_x1_q) : grid_x1_i;
      inter_y0 = (clip_t'(box_y0_q) > grid_y0) ? clip_t'(box_y0_q) : grid_y0;
      inter_y1 = (clip_t'(box_y1_q) < grid_y1_i) ? clip_t'(box_y1_q) : grid_y1_i;
      rel_x0_q     <= RelW'(inter_x0 - grid_x0);
      rel_x1_q     <= RelW'(inter_x1 - grid_x0);
      rel_y0_q     <= RelW'(inter_y0 - grid_y0);
      rel_y1_q     <= RelW'(inter_y1 - grid_y0);
      tile_off_x_q <= inter_x0[2:0];
      tile_off_y_q <= inter_y0[2:0];
    end
  end

  // STAGE 1: BIN BOX AND THE BIN CORNER LESS THE TILE ORIGIN, IN PIXELS
  car_bin_coord_t bx0_q;
  car_bin_coord_t bx1_q;
  car_bin_coord_t by0_q;
  car_bin_coord_t by1_q;
  car_bin_off_t   dx_q;
  car_bin_off_t   dy_q;

  always_ff @(posedge clk_i) begin
    if (adv_i && stage_i[1]) begin
      logic [RelW-1:0] mask_x;
      logic [RelW-1:0] mask_y;
      mask_x = ~({RelW{1'b1}} << grid_i.log2_bw);
      mask_y = ~({RelW{1'b1}} << grid_i.log2_bh);
      bx0_q <= car_bin_coord_t'(rel_x0_q >> grid_i.log2_bw);
      bx1_q <= car_bin_coord_t'(rel_x1_q >> grid_i.log2_bw);
      by0_q <= car_bin_coord_t'(rel_y0_q >> grid_i.log2_bh);
      by1_q <= car_bin_coord_t'(rel_y1_q >> grid_i.log2_bh);
      dx_q  <= car_bin_off_t'({1'b0, tile_off_x_q}) - car_bin_off_t'(rel_x0_q & mask_x);
      dy_q  <= car_bin_off_t'({1'b0, tile_off_y_q}) - car_bin_off_t'(rel_y0_q & mask_y);
    end
  end

  // STAGE 2: BIN COUNT
  // Group registers then hold the box for three stages each.
  car_bin_box_t mid_q;  // stages 3 to 5
  car_bin_box_t late_q;  // stages 6 to 8

  always_ff @(posedge clk_i) begin
    if (adv_i && stage_i[2]) begin
      car_bin_num_t width;
      car_bin_num_t height;
      width  = car_bin_num_t'(bx1_q) - car_bin_num_t'(bx0_q) + 1'b1;
      height = car_bin_num_t'(by1_q) - car_bin_num_t'(by0_q) + 1'b1;
      mid_q.geom.prim_id  <= entry_prim_q;
      mid_q.geom.bx0      <= bx0_q;
      mid_q.geom.bx1      <= bx1_q;
      mid_q.geom.by0      <= by0_q;
      mid_q.geom.by1      <= by1_q;
      mid_q.geom.box_bins <= width * height;
      mid_q.draw          <= entry_draw_q;
      mid_q.dx            <= dx_q;
      mid_q.dy            <= dy_q;
    end
    if (adv_i && late_i) begin
      late_q <= mid_q;
    end
  end

  assign box_o = late_q;

endmodule
