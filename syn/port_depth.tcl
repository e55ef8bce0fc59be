# Depth of the logic on either side of every port of a unit, from its netlist after synthesis, for
# the split of the period at a cut (syn/car_layout.sdc). The clock is ideal, the ports have no
# delay and the wires no load, so each figure is the logic alone at the slow corner. Reads UNIT,
# NETLIST and REPORT from the environment.
set unit    $::env(UNIT)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# LIBRARIES
foreach name {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
              OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz
              SEQ_RVT_SS_nldm_220123.lib} {
  read_liberty $lib_dir/asap7sc7p5t_$name
}
foreach macro {fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64} {
  read_liberty $lib_dir/$macro.lib
}
read_verilog $::env(NETLIST)
link_design $unit

set period 2500
create_clock -name core_clk -period $period [get_ports clk_i]
set_input_delay 0 -clock core_clk [all_inputs -no_clocks]
set_output_delay 0 -clock core_clk [all_outputs]

# Latest arrival of the worst path between two sets of pins, or - where there is none
proc depth {from to} {
  global period
  set paths [find_timing_paths -from $from -to $to -path_delay max -group_path_count 1]
  if {[llength $paths] == 0} {
    return -
  }
  set worst $period
  foreach path $paths {
    set worst [expr {min($worst, [get_property $path slack])}]
  }
  return [format %.0f [expr {$period - $worst}]]
}

# PORTS
# One line a bus: for an output the depth behind a register and behind an input, for an input the
# depth in front of a register (setup included) and in front of an output
set buses {}
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  set name [get_name $port]
  if {$name eq "rst_ni"} {
    continue
  }
  regsub {\[[0-9]+\]$} $name {} base
  dict lappend buses $base $port
}

set registers_out [all_registers -clock_pins]
set registers_in  [all_registers -data_pins]
set report [open $::env(REPORT) w]
puts $report [format "%-28s %-6s %10s %10s %10s %10s" port dir from_reg from_in to_reg to_out]
foreach base [lsort [dict keys $buses]] {
  set ports [dict get $buses $base]
  set dir [get_property [lindex $ports 0] direction]
  if {$dir eq "output"} {
    puts $report [format "%-28s %-6s %10s %10s %10s %10s" $base out \
                    [depth $registers_out $ports] [depth [all_inputs -no_clocks] $ports] - -]
  } else {
    puts $report [format "%-28s %-6s %10s %10s %10s %10s" $base in - - \
                    [depth $ports $registers_in] [depth $ports [all_outputs]]]
  }
}
close $report
