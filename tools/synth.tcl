# Synthesis for ASAP7 at the slow corner. Arguments: repo root, output folder, threads, top module.
lassign $argv root out threads top
if {$top eq ""} { set top car_top }
set goal [expr {[info exists ::env(SYNTH_GOAL)] ? $::env(SYNTH_GOAL) : "balanced"}]
set rams [expr {[info exists ::env(SYNTH_RAMS)] ? $::env(SYNTH_RAMS) : "mock"}]
if {$rams ni {mock macros}} { error "SYNTH_RAMS is mock or macros, not $rams" }

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]

set_thread_count $threads
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs

# The macros' Liberty files come last: the first file read sets the time unit (ps), theirs is ns.
if {$rams eq "macros"} {
  set macro_libs {}
  foreach macro {fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 fakeram7_2048x39} {
    lappend macro_libs $lib_dir/$macro.lib
  }
  read_liberty $macro_libs
}

set sources {}
# The binner, the texture unit and their units come from their own file lists.
if {[string match car_bin* $top]} {
  set list_name car_bin.f
} elseif {[string match car_tex* $top]} {
  set list_name car_tex.f
} else {
  set list_name car.f
}
set list_file [open $root/rtl/$list_name]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "+incdir+*" $line] || [string match "//*" $line]} { continue }
  lappend sources $root/rtl/$line
}
close $list_file

# SYNTH_BOXES names modules to keep as black boxes, such as the layout units under a block's top
set boxes {}
if {[info exists ::env(SYNTH_BOXES)]} {
  foreach box $::env(SYNTH_BOXES) {
    lappend boxes -blackbox $box
  }
}

set_design_rules -same_polarity
if {$rams eq "macros"} {
  # The RAM wrappers instantiate the register-file and SRAM macros, which stay cells of the netlist.
  read_rtl -top $top -include $root/rtl -define CAR_RAM_MACROS {*}$boxes {*}$sources
} else {
  # RAMs above 4,096 bits become register-file macros in layout; here they are cut to one word.
  set_memory_limit -mock 4096
  read_rtl -top $top -include $root/rtl {*}$boxes {*}$sources
}
link_design $top
if {$top in {car_top car_bin_top car_tex_top}} {
  read_sdc $root/syn/car_top.sdc
} else {
  read_sdc $root/syn/car_unit.sdc
}
if {$rams eq "macros"} {
  # By default the buffer trees to register and macro data pins are left to layout, which leaves
  # a read address driving 32 macro pins from one gate in the timing report. Build them here.
  set_layout_estimate -figures {pin_trees 4}
}

# removed.txt lists every register bit of the RTL with its fate (kept, unread, constant, merged)
synthesize -effort medium -goal $goal -removed $out/removed.txt

report_wns -max
report_tns -max
report_wns -min
report_checks -path_delay max -group_path_count 100 -format end
report_checks -path_delay max -path_count 1
if {$rams eq "macros"} {
  # Worst paths into the macros' pins (setup) and out of their read data
  set macro_cells [get_cells -hierarchical -filter {ref_name =~ fakeregfile_* || ref_name =~ fakeram7_*}]
  if {[llength $macro_cells] > 0} {
    puts "macro inputs:"
    report_checks -path_delay max -to $macro_cells -group_path_count 10 -format end
    puts "macro read data:"
    report_checks -path_delay max -from $macro_cells -group_path_count 10 -format end
  }
}
report_design_area
report_cell_usage
write_netlist $out/$top.v
