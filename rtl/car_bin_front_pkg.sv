// Records handed between the stages of the binner's front end.
package car_bin_front_pkg;

  import car_pkg::*;
  import car_bin_pkg::*;

  localparam int unsigned CarBinOffW = CarSubpixBits + 1;  // bin corner less tile origin

  typedef logic signed [CarBinOffW-1:0] car_bin_off_t;

  // Token fields that rejection and culling read
  typedef struct packed {
    logic [1:0] nuv;
    logic       front_ccw;
    car_cull_e  cull;
  } car_bin_draw_t;

  // Bin box of one triangle
  typedef struct packed {
    car_prim_id_t   prim_id;
    car_bin_coord_t bx0;
    car_bin_coord_t by0;
    car_bin_coord_t bx1;
    car_bin_coord_t by1;
    car_bin_num_t   box_bins;
  } car_bin_geom_t;

  // With the draw state and the offsets of the bin corner from the first tile
  typedef struct packed {
    car_bin_geom_t geom;
    car_bin_draw_t draw;
    car_bin_off_t  dx;
    car_bin_off_t  dy;
  } car_bin_box_t;

endpackage
