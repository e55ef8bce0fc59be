`verilator_config
// Assertion disable-iff terms read the asynchronous reset as data.
lint_off -rule SYNCASYNCNET
// The package defines every width and default of the block; not every unit uses each one.
lint_off -rule UNUSEDPARAM -file "*/car_pkg.sv"
// "near" is a field of the lod slot record; the clash is only with a C++ word in generated code.
lint_off -rule SYMRSVDWORD -file "*/car_pkg.sv"
// A vertex beat checks x, y, z and w here; the uv fields are checked where the draw state is known.
lint_off -rule UNUSEDSIGNAL -file "*/car_setup_vertex.sv" -match "*'beat_in'*"
// Helpers that test one FP32 field take the whole word.
lint_off -rule UNUSEDSIGNAL -file "*/car_setup_vertex.sv" -match "*'fp'*"
lint_off -rule UNUSEDSIGNAL -file "*/car_lod.sv" -match "*'value'*"
lint_off -rule UNUSEDSIGNAL -file "*/car_bary.sv" -match "*'value'*"
// Token decoding reads the draw-mode word and the primitive base; the pass-through field is the shader's.
lint_off -rule UNUSEDSIGNAL -file "*/car_setup_front.sv" -match "*'b2_token'*"
lint_off -rule UNUSEDSIGNAL -file "*/car_setup_front.sv" -match "*'token'*"
// The draw state is formed from the whole snapshot; its bin enable is read beside it, in B2.
lint_off -rule UNUSEDSIGNAL -file "*/car_setup_front.sv" -match "*'regs'*"
// The LOD keeps the integer part and the top fraction bits of the log; the low bits and signs are below its resolution.
lint_off -rule UNUSEDSIGNAL -file "*/car_lod_level.sv" -match "*'length_*"
// The slot record's pass-through fields and the item's numeric fields that lod does not read.
lint_off -rule UNUSEDSIGNAL -file "*/car_lod.sv" -match "*'slot_rdata'*"
lint_off -rule UNUSEDSIGNAL -file "*/car_lod.sv" -match "*'item'*"
// Carry-out bits of the three-input adder above the 92-bit sum are zero by range.
lint_off -rule UNUSEDSIGNAL -file "*/car_bary_add3.sv" -match "*'total'*"
// The RAM wrapper's tile counts serve the macro build and the wrapper's testbench.
lint_off -rule UNUSEDPARAM -file "*/car_ram_1r1w.sv" -match "*'Rows'"
lint_off -rule UNUSEDPARAM -file "*/car_ram_1r1w.sv" -match "*'Cols'"
// The binner package defines every width and default of the binner; not every unit uses each one.
lint_off -rule UNUSEDPARAM -file "*/car_bin_pkg.sv"
// The replay reads the grid, counts and bases of a pass record; the capacities are the front's.
lint_off -rule UNUSEDSIGNAL -file "*/car_bin_replay*.sv" -match "*'pass*"
lint_off -rule UNUSEDSIGNAL -file "*/car_bin_replay.sv" -match "*'grid'*"
lint_off -rule UNUSEDSIGNAL -file "*/car_bin_replay.sv" -match "*'bank_pass_i'*"
// Field readers of the replay's items take the whole data word.
lint_off -rule UNUSEDSIGNAL -file "*/car_bin_replay_pkg.sv" -match "*'data'*"
// The texture package defines every width and default of the texture unit; not every unit uses each one.
lint_off -rule UNUSEDPARAM -file "*/car_tex_pkg.sv"
// The texture log2 takes squared lengths, which are never negative, so the sign bit is not read.
lint_off -rule UNUSEDSIGNAL -file "*/car_tex_lod_log2.sv" -match "*'value_i'*"
// The filter's control record travels whole; the stages after the pixel sum read only part of it.
lint_off -rule UNUSEDSIGNAL -file "*/car_tex_filter.sv" -match "*'s11_ctl_q'*"
