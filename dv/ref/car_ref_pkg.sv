package car_ref_pkg;
  import car_pkg::*;

  `include "car_ref_util.svh"
  `include "car_ref_prim.svh"
  `include "car_ref_model.svh"
  `include "car_ref_scoreboard.svh"

  // Name used by the testbench
  typedef car_ref_scoreboard car_scoreboard;

endpackage
