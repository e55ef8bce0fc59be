# Run in build/mutants/M101 after dv/mutants/run.sh M101. Gold is the product tree, gate the copy.
# The two level clamps differ only for level 15, which no descriptor has, so both trees are read
# through fill_levels.sv, which maps that level to 14. The wrapper is flattened, the registers are
# matched by name and proved one cycle deep.
[gold]
read_slang --keep-hierarchy -D SYNTHESIS -I ../../../rtl ../../../rtl/car_pkg.sv ../../../rtl/car_tex_pkg.sv ../../../rtl/car_tex_fill.sv ../../../dv/mutants/equiv/fill_levels.sv --top car_tex_fill_levels
hierarchy -top car_tex_fill_levels
prep -top car_tex_fill_levels
opt_dff
flatten
async2sync

[gate]
read_slang --keep-hierarchy -D SYNTHESIS -I rtl rtl/car_pkg.sv rtl/car_tex_pkg.sv rtl/car_tex_fill.sv ../../../dv/mutants/equiv/fill_levels.sv --top car_tex_fill_levels
hierarchy -top car_tex_fill_levels
prep -top car_tex_fill_levels
opt_dff
flatten
async2sync

# The clamped miss stays inside the partitions that read it, so that level 15 never reaches them
[match *]
gold-nomatch miss
gate-nomatch miss
gold-nomatch u_fill.miss_i
gate-nomatch u_fill.miss_i

[collect *]
group * \1

[strategy sat]
use sat
depth 1
