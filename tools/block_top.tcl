# The top of a block with its layout units as boxes, at the slow corner. Arguments: repo root,
# output netlist, top module, then the layout units.
set root [lindex $argv 0]
set out [lindex $argv 1]
set top [lindex $argv 2]
set units [lrange $argv 3 end]

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]

set list_name [expr {[string match car_bin* $top] ? "car_bin.f" : "car.f"}]
set sources {}
set list_file [open $root/rtl/$list_name]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "+incdir+*" $line]} { continue }
  lappend sources $root/rtl/$line
}
close $list_file

set boxes {}
foreach unit $units {
  lappend boxes -blackbox $unit
}
set_design_rules -same_polarity
read_rtl -top $top -include $root/rtl -define CAR_RAM_MACROS {*}$boxes {*}$sources
link_design $top
read_sdc $root/syn/car_top.sdc
synthesize -effort medium
report_design_area
write_netlist $out
