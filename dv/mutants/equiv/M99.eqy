# Run in build/mutants/M99 after dv/mutants/run.sh M99. Gold is the product tree, gate the copy.
# Both trees are read through tag_filled.sv, which releases only filled lines and shows an error
# bit only while its line is filled. The tag unit has 2 sets and 2 ways a bank, as in its formal
# proofs, because at the full size the partition of the tag writes did not end. Every register is
# given its reset value as initial value, so both designs start from reset.
[gold]
read_slang --keep-hierarchy -D SYNTHESIS -I ../../../rtl ../../../rtl/car_pkg.sv ../../../rtl/car_tex_pkg.sv ../../../rtl/car_tex_tag.sv ../../../dv/mutants/equiv/tag_filled.sv --top car_tex_tag_filled -G Sets=2 -G Ways=2
hierarchy -top car_tex_tag_filled
prep -top car_tex_tag_filled
opt_dff
flatten
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w
async2sync

[gate]
read_slang --keep-hierarchy -D SYNTHESIS -I rtl rtl/car_pkg.sv rtl/car_tex_pkg.sv rtl/car_tex_tag.sv ../../../dv/mutants/equiv/tag_filled.sv --top car_tex_tag_filled -G Sets=2 -G Ways=2
hierarchy -top car_tex_tag_filled
prep -top car_tex_tag_filled
opt_dff
flatten
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w
async2sync

# The error and filled bits, and the nets between them and the releases, stay inside the
# partitions that read them, so that a partition holds both bits of every line from reset on.
[match *]
gold-nomatch u_tag.error_q
gate-nomatch u_tag.error_q
gold-nomatch u_tag.filled_q
gate-nomatch u_tag.filled_q
gold-nomatch u_tag.drop
gate-nomatch u_tag.drop
gold-nomatch u_tag.lower
gate-nomatch u_tag.lower
gold-nomatch u_tag.line_error_o
gate-nomatch u_tag.line_error_o
gold-nomatch u_tag.line_filled_o
gate-nomatch u_tag.line_filled_o
gold-nomatch u_tag.release_valid_i
gate-nomatch u_tag.release_valid_i
gold-nomatch filled
gate-nomatch filled
gold-nomatch error
gate-nomatch error
gold-nomatch release_filled
gate-nomatch release_filled

[collect *]
group * \1

# The filled bits gate the releases and the error bits, so every partition that reads a drop or an
# error bit is merged with the one that holds the filled bits, and reads them from there
[partition *]
merge /line_filled_o|line_error_o|u_tag\.valid_q|u_tag\.s2_hit_q|u_tag\.s2_hit_next|u_tag\.s2_way_q|u_tag\.s2_way_next/
name line_bits line_filled_o

# The merged partition holds the two bits of every line as state and needs an invariant, which pdr
# finds. The others are proved one cycle deep.
[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
pin car_tex_tag_filled.line_bits
