[tasks]
w2
w4
reach

[options]
multiclock off
w2:
mode prove
depth 6
timeout 900
--
w4:
mode prove
depth 6
timeout 900
--
reach:
mode cover
depth 24
timeout 900
--

[engines]
smtbmc bitwuzla

[script]
w2:
read_slang -D SYNTHESIS -D FORMAL -I . car_pkg.sv car_tex_pkg.sv car_tex_tag.sv car_tex_tag_formal.sv --top car_tex_tag_formal -G Sets=2 -G Ways=2 -G MissDepth=2 -G FifoDepth=2
--
w4:
read_slang -D SYNTHESIS -D FORMAL -I . car_pkg.sv car_tex_pkg.sv car_tex_tag.sv car_tex_tag_formal.sv --top car_tex_tag_formal -G Sets=2 -G Ways=4 -G MissDepth=4 -G FifoDepth=3
--
reach:
read_slang -D SYNTHESIS -D FORMAL -I . car_pkg.sv car_tex_pkg.sv car_tex_tag.sv car_tex_tag_formal.sv --top car_tex_tag_formal -G Sets=2 -G Ways=2 -G MissDepth=2 -G FifoDepth=2
--
prep -top car_tex_tag_formal
async2sync
memory_map -formal
opt -fast
opt_clean

[files]
../rtl/car_pkg.sv
../rtl/car_tex_pkg.sv
../rtl/car_tex_tag.sv
../rtl/car_assert.svh
car_tex_tag_formal.sv
