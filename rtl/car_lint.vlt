`verilator_config
// Assertion disable-iff terms read the asynchronous reset as data.
lint_off -rule SYNCASYNCNET
// The package defines every width and default of the block; not every unit uses each one.
lint_off -rule UNUSEDPARAM -file "*/car_pkg.sv"
// "near" is a field of the lod slot record; the clash is only with a C++ word in generated code.
lint_off -rule SYMRSVDWORD -file "*/car_pkg.sv"
