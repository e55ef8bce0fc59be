# Run in build/mutants/M20 after dv/mutants/run.sh M20. Gold is the product tree, gate the copy.
# The edge and vertex submodules are the same in both trees, so they are kept as black boxes and
# their outputs are matched by instance.
[gold]
read_slang --keep-hierarchy -D SYNTHESIS -I ../../../rtl ../../../rtl/car_pkg.sv ../../../rtl/car_skid.sv ../../../rtl/car_setup_weight_pkg.sv ../../../rtl/car_setup_weight_csa.sv ../../../rtl/car_setup_weight_cpa.sv ../../../rtl/car_setup_vertex.sv ../../../rtl/car_packet_parse.sv ../../../rtl/car_setup_edge.sv ../../../rtl/car_setup_front.sv --top car_setup_front
blackbox car_setup_edge$car_setup_front.u_edge car_setup_vertex$car_setup_front.u_vertex
hierarchy -top car_setup_front
prep -top car_setup_front
opt_dff
async2sync

[gate]
read_slang --keep-hierarchy -D SYNTHESIS -I rtl rtl/car_pkg.sv rtl/car_skid.sv rtl/car_setup_weight_pkg.sv rtl/car_setup_weight_csa.sv rtl/car_setup_weight_cpa.sv rtl/car_setup_vertex.sv rtl/car_packet_parse.sv rtl/car_setup_edge.sv rtl/car_setup_front.sv --top car_setup_front
blackbox car_setup_edge$car_setup_front.u_edge car_setup_vertex$car_setup_front.u_vertex
hierarchy -top car_setup_front
prep -top car_setup_front
opt_dff
async2sync

# opt_dff turns the async loads that the reader makes of the resets back into resets, so that
# every register keeps its name and is matched. The bits of a net are proved together, which
# saves a solver run per bit.
[collect *]
group * \1

[strategy sat]
use sat
depth 1
