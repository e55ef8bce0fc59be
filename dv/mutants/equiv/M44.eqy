# Run in build/mutants/M44 after dv/mutants/run.sh M44. Gold is the product tree, gate the copy.
# Both read the wrapper at every RAM shape of the block, on the macro path, with the macros as
# black boxes. Every shape has one row, which is where the fault applies.
[gold]
read_slang --keep-hierarchy --empty-blackboxes -D SYNTHESIS -D CAR_RAM_MACROS -I ../../../rtl ../../../rtl/car_pkg.sv ../../../dv/mutants/equiv/macro_ports.sv ../../../rtl/car_ram_1r1w.sv ../../../dv/mutants/equiv/ram_shapes.sv --top car_ram_shapes
hierarchy -top car_ram_shapes
prep -top car_ram_shapes
opt_dff
async2sync

[gate]
read_slang --keep-hierarchy --empty-blackboxes -D SYNTHESIS -D CAR_RAM_MACROS -I rtl rtl/car_pkg.sv ../../../dv/mutants/equiv/macro_ports.sv rtl/car_ram_1r1w.sv ../../../dv/mutants/equiv/ram_shapes.sv --top car_ram_shapes
hierarchy -top car_ram_shapes
prep -top car_ram_shapes
opt_dff
async2sync

# The faulty row register has no reset and only ever loads row 0. Its power-up value is undefined,
# and opt_dff takes it as that constant, so the proof holds from the first read on, which is when
# the wrapper's output is defined.
[collect *]
group * \1

[strategy sat]
use sat
depth 1
