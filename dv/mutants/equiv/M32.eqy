# Run in build/mutants/M32 after dv/mutants/run.sh M32. Gold is the product tree, gate the copy.
# Every register is given its reset value as initial value, so both designs start from reset. The
# edge and vertex submodules are the same in both trees, and they become black boxes once the
# simulation has set the initial values, because it cannot run a black box.
[gold]
read_slang --keep-hierarchy -D SYNTHESIS -I ../../../rtl ../../../rtl/car_pkg.sv ../../../rtl/car_skid.sv ../../../rtl/car_setup_weight_pkg.sv ../../../rtl/car_setup_weight_csa.sv ../../../rtl/car_setup_weight_cpa.sv ../../../rtl/car_setup_vertex.sv ../../../rtl/car_packet_parse.sv ../../../rtl/car_setup_edge.sv ../../../rtl/car_setup_front.sv --top car_setup_front
hierarchy -top car_setup_front
prep -top car_setup_front
opt_dff
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w
blackbox car_setup_edge$car_setup_front.u_edge car_setup_vertex$car_setup_front.u_vertex
flatten
async2sync

[gate]
read_slang --keep-hierarchy -D SYNTHESIS -I rtl rtl/car_pkg.sv rtl/car_skid.sv rtl/car_setup_weight_pkg.sv rtl/car_setup_weight_csa.sv rtl/car_setup_weight_cpa.sv rtl/car_setup_vertex.sv rtl/car_packet_parse.sv rtl/car_setup_edge.sv rtl/car_setup_front.sv --top car_setup_front
hierarchy -top car_setup_front
prep -top car_setup_front
opt_dff
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w
blackbox car_setup_edge$car_setup_front.u_edge car_setup_vertex$car_setup_front.u_vertex
flatten
async2sync

# b2_last_q is read only through is_vertex, and b2_valid_q is loaded with it in the same cycle,
# so the valid bit and the nets made from it stay in the partition with b2_last_q. The packet
# parser and the skid are flattened, so that b2_last_q reaches the parser's logic inside that
# partition rather than at its port.
[match *]
gold-nomatch b2_last_q
gate-nomatch b2_last_q
gold-nomatch b2_valid_q
gate-nomatch b2_valid_q
gold-nomatch is_vertex
gate-nomatch is_vertex
gold-nomatch is_token
gate-nomatch is_token
gold-nomatch u_packet.last_i
gate-nomatch u_packet.last_i
gold-nomatch u_packet.vertex_i
gate-nomatch u_packet.vertex_i
gold-nomatch u_packet.break_i
gate-nomatch u_packet.break_i

[collect *]
group * \1

[strategy pdr]
use sby
engine abc pdr
