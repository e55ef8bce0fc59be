[options]
mode prove
depth 4
multiclock off
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I . car_pkg.sv car_bin_pkg.sv car_ram_1r1w.sv car_fifo.sv car_skid.sv car_setup_vertex.sv car_packet_parse.sv car_setup_weight_csa.sv car_setup_edge.sv car_bin_front_pkg.sv car_bin_front_box.sv car_bin_front_corner.sv car_bin_front_pass.sv car_bin_front.sv car_bin_ring_formal.sv --top car_bin_ring_formal
cutpoint w:dut.cull w:dut.tri_invalid w:dut.tri_guard w:dut.out_bins
cutpoint w:dut.u_pass.rec_fits w:dut.u_pass.chunks_fit w:dut.u_pass.tok_fits w:dut.u_pass.pend_none
prep -top car_bin_ring_formal
async2sync

[files]
../rtl/car_pkg.sv
../rtl/car_bin_pkg.sv
../rtl/car_ram_1r1w.sv
../rtl/car_fifo.sv
../rtl/car_skid.sv
../rtl/car_setup_vertex.sv
../rtl/car_packet_parse.sv
../rtl/car_setup_weight_csa.sv
../rtl/car_setup_edge.sv
../rtl/car_bin_front_pkg.sv
../rtl/car_bin_front_box.sv
../rtl/car_bin_front_corner.sv
../rtl/car_bin_front_pass.sv
../rtl/car_bin_front.sv
../rtl/car_assert.svh
car_bin_ring_formal.sv
