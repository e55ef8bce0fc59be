# Timing of a whole block from the routed netlists and parasitics of its layout units, at the slow
# and fast corners, with every clock tree as built. Reads BLOCK_TOP, BLOCK_NETLIST (the top with the
# units as boxes), BLOCK_UNITS (instance:unit pairs), PNR_DIR and REPORT from the environment.
set top     $::env(BLOCK_TOP)
set units   $::env(BLOCK_UNITS)
set pnr_dir $::env(PNR_DIR)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# LIBRARIES
# The macros' Liberty files come last, because the first file read sets the time unit
define_corners WC BC
foreach {corner grade} {WC SS BC FF} {
  foreach name [list AO_RVT_${grade}_nldm_211120.lib.gz INVBUF_RVT_${grade}_nldm_220122.lib.gz \
                  OA_RVT_${grade}_nldm_211120.lib.gz SIMPLE_RVT_${grade}_nldm_211120.lib.gz \
                  SEQ_RVT_${grade}_nldm_220123.lib] {
    read_liberty -corner $corner $lib_dir/asap7sc7p5t_$name
  }
}
foreach corner {WC BC} {
  foreach macro {fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 fakeram7_2048x39} {
    read_liberty -corner $corner $lib_dir/$macro.lib
  }
}

# NETLISTS
proc unit_result {unit file} {
  global pnr_dir
  set path $pnr_dir/$unit/results/asap7/$unit/base/$file
  if {![file exists $path]} {
    error "no routed $file of $unit: $path"
  }
  return $path
}

read_verilog $::env(BLOCK_NETLIST)
foreach pair $units {
  lassign [split $pair :] instance unit
  read_verilog [unit_result $unit 6_final.v]
}
link_design $top

# The port window of the units' layout, with the clock propagated through each unit's tree and
# the reset timed to the asynchronous pins, as after clock tree synthesis. The wires between the
# units have no layout, so they count as ideal.
read_sdc $::env(BLOCK_SDC)
set_propagated_clock [get_clocks core_clk]
unset_path_exceptions -from [get_ports rst_ni] -to [all_registers -async_pins]
foreach pair $units {
  lassign [split $pair :] instance unit
  read_spef -path $instance [unit_result $unit 6_final.spef]
}

# REPORT
# Worst path through the ports of each unit, and over the whole block, per corner and check
set report [open $::env(REPORT) w]
set failed 0
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    foreach pair $units {
      lassign [split $pair :] instance unit
      set pins {}
      foreach pin [get_pins $instance/*] {
        if {[get_property $pin lib_pin_name] ni {clk_i rst_ni}} {
          lappend pins $pin
        }
      }
      set paths [find_timing_paths -through $pins -path_delay $delay -corner $corner \
                   -group_path_count 1]
      if {[llength $paths] == 0} {
        error "no $check path through $instance at $corner"
      }
      set path [lindex $paths 0]
      foreach other $paths {
        if {[get_property $other slack] < [get_property $path slack]} {
          set path $other
        }
      }
      set slack [get_property $path slack]
      puts $report [format "%s %s %s %.1f from %s to %s" $corner $check $instance $slack \
                      [get_full_name [get_property $path startpoint]] \
                      [get_full_name [get_property $path endpoint]]]
      if {$slack < 0} {
        set failed 1
      }
    }
    set slack [worst_slack -$delay -corner $corner]
    puts $report [format "%s %s block %.1f" $corner $check $slack]
    if {$slack < 0} {
      set failed 1
    }
  }
}
close $report
if {$failed} {
  error "negative slack at the block level, see $::env(REPORT)"
}
