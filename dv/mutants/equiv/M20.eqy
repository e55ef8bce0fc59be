# Run in build/mutants/M20 after dv/mutants/run.sh M20: gold is the product tree, gate the copy.
[gold]
read_slang -D SYNTHESIS -I ../../../rtl ../../../rtl/car_pkg.sv ../../../rtl/car_setup_weight_pkg.sv ../../../rtl/car_setup_weight_csa.sv ../../../rtl/car_setup_weight_cpa.sv ../../../rtl/car_setup_vertex.sv ../../../rtl/car_setup_edge.sv ../../../rtl/car_setup_front.sv --top car_setup_front
prep -flatten -top car_setup_front

[gate]
read_slang -D SYNTHESIS -I rtl rtl/car_pkg.sv rtl/car_setup_weight_pkg.sv rtl/car_setup_weight_csa.sv rtl/car_setup_weight_cpa.sv rtl/car_setup_vertex.sv rtl/car_setup_edge.sv rtl/car_setup_front.sv --top car_setup_front
prep -flatten -top car_setup_front

[strategy sat]
use sat
depth 5
