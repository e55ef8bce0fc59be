+incdir+../../../rtl
../../../rtl/car_pkg.sv
../../../rtl/car_bin_pkg.sv
../../../rtl/car_bin_replay_pkg.sv
../../../rtl/car_ram_1r1w.sv
../../../rtl/car_fifo.sv
../../../rtl/car_bin_bank.sv
../../../rtl/car_bin_axi_rd.sv
../../../rtl/car_bin_replay_decode.sv
../../../rtl/car_bin_replay_out.sv
../../../rtl/car_bin_replay_emit.sv
../../../rtl/car_bin_replay.sv
../../common/car_tb_common_pkg.sv
car_bin_replay_model.sv
car_bin_replay_tb.sv
