# Unit timing report

source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(CG_TIMING_STAGE)
set report_file $::env(CG_TIMING_REPORT)
set worst_count 3

# Load the stage
# Before placement the resets are unbuffered, so only data pins are timed and the recovery and
# removal checks wait for the routed design.
if {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc
  set ::sta_recovery_removal_checks_enabled 0
  set checks {{WC max}}
} elseif {$stage eq "stitched"} {
  load_design 1_stitched.v 1_stitched.sdc
  set ::sta_recovery_removal_checks_enabled 0
  set checks {{WC max}}
} elseif {$stage in {final retime}} {
  # Time a finished layout against the present constraints
  # 6_final.sdc keeps the budgets that the layout was made with, so the retime stage copies the
  # repository's SDC beside the database and reads that instead.
  if {$stage eq "final"} {
    load_design 6_final.odb 6_final.sdc
  } else {
    file copy -force $::env(SDC_FILE) $::env(RESULTS_DIR)/cg_retime.sdc
    load_design 6_final.odb cg_retime.sdc
  }
  set_propagated_clock [all_clocks]
  if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
    read_spef $::env(RESULTS_DIR)/6_final.spef
  } else {
    estimate_parasitics -global_routing
  }
  set checks {{WC max} {BC max} {WC min} {BC min}}
} else {
  error "unit_timing: unknown stage '$stage'"
}

set out [open $report_file w]
puts "unit_timing: writing $report_file"

proc section {name} {
  puts $::out "\n== $name"
}

# Strip the bit index and the mapper's suffix from a register name
proc register_group {name} {
  regsub {/[A-Z0-9]+$} $name {} name
  regsub {\$.*$} $name {} name
  regsub -all {\[[0-9]+\]} $name {[*]} name
  return $name
}

proc logic_depth {path_end} {
  set start [get_property $path_end startpoint]
  set start_cell ""
  if {[string first / [get_full_name $start]] >= 0} {
    set start_cell [get_full_name [get_cells -of_objects $start]]
  }
  set cells {}
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[string first / [get_full_name $pin]] < 0 || [get_property $pin direction] ne "output"} {
      continue
    }
    set name [get_full_name [get_cells -of_objects $pin]]
    if {$name ne $start_cell && [lsearch -exact $cells $name] < 0} {
      lappend cells $name
    }
  }
  return [llength $cells]
}

# Name the block that holds an instance
# The leading module instances (u_*) of the name, at most $depth deep, name the block. A flat
# netlist joins them with dots and a hierarchical one with slashes. A generate scope (gen_*)
# stays with the instance below it.
proc instance_block {name {depth 3}} {
  set path {}
  set scope ""
  foreach part [lrange [split $name ./] 0 end-1] {
    if {[llength $path] == $depth} {
      break
    }
    if {[regexp {^gen_} $part]} {
      append scope "$part."
      continue
    }
    if {![regexp {^u_} $part]} {
      break
    }
    lappend path "$scope$part"
    set scope ""
  }
  if {[llength $path] == 0} {
    return top
  }
  return [join $path /]
}

# Count cells, macros and area
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cell_count 0
set flop_count 0
set macro_count 0
set area 0.0
set macro_area 0.0
array set macro_types {}
array set block_figures {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set master_area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  set owner [instance_block [$inst getName]]
  if {![info exists block_figures($owner)]} {
    set block_figures($owner) {0 0 0 0.0}
  }
  lassign $block_figures($owner) owner_cells owner_flops owner_macros owner_area
  if {[$master isBlock]} {
    incr macro_count
    incr owner_macros
    incr macro_types([$master getName])
    set macro_area [expr {$macro_area + $master_area}]
  } else {
    incr cell_count
    incr owner_cells
    if {[$master isSequential]} {
      incr flop_count
      incr owner_flops
    }
  }
  set area [expr {$area + $master_area}]
  set block_figures($owner) [list $owner_cells $owner_flops $owner_macros \
                               [expr {$owner_area + $master_area}]]
}

section summary
puts $out "unit [current_design]"
puts $out "stage $stage"
puts $out "cells $cell_count"
puts $out "flops $flop_count"
puts $out "macros $macro_count"
puts $out [format "area_um2 %.1f" $area]
puts $out [format "macro_area_um2 %.1f" $macro_area]

# List the macros by type
# The words and bits come from the macro name, so a macro named otherwise stops the report.
section macros
puts $out "type|count|words|bits|memory_bits"
set memory_bits 0
foreach name [lsort [array names macro_types]] {
  if {![regexp {^fake(?:ram|regfile)7?_([0-9]+)x([0-9]+)$} $name -> words bits]} {
    error "unit_timing: cannot read the size of macro $name"
  }
  set type_bits [expr {$macro_types($name) * $words * $bits}]
  set memory_bits [expr {$memory_bits + $type_bits}]
  puts $out "$name|$macro_types($name)|$words|$bits|$type_bits"
}
puts $out "memory_bits $memory_bits"

section blocks
puts $out "block|cells|flops|macros|area_um2"
foreach owner [lsort [array names block_figures]] {
  lassign $block_figures($owner) owner_cells owner_flops owner_macros owner_area
  puts $out [format "%s|%d|%d|%d|%.1f" $owner $owner_cells $owner_flops $owner_macros $owner_area]
}

# Add up the blocks of each unit of the stitched top
if {$stage eq "stitched"} {
  array set unit_figures {}
  foreach owner [array names block_figures] {
    set unit [lindex [split $owner /] 0]
    if {![info exists unit_figures($unit)]} {
      set unit_figures($unit) {0 0 0 0.0}
    }
    set total {}
    foreach figure $unit_figures($unit) part $block_figures($owner) {
      lappend total [expr {$figure + $part}]
    }
    set unit_figures($unit) $total
  }
  section units
  puts $out "unit|cells|flops|macros|area_um2"
  foreach unit [lsort [array names unit_figures]] {
    lassign $unit_figures($unit) unit_cells unit_flops unit_macros unit_area
    puts $out [format "%s|%d|%d|%d|%.1f" $unit $unit_cells $unit_flops $unit_macros $unit_area]
  }
}

# Check the routing
# The router writes one "violation type" entry per violation, and an empty file when it
# leaves none.
if {$stage in {final retime}} {
  set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
  if {![file exists $drc_file]} {
    error "unit_timing: $drc_file not found"
  }
  set drc_count 0
  set drc [open $drc_file r]
  while {[gets $drc line] >= 0} {
    if {[string match "*violation type*" $line]} {
      incr drc_count
    }
  }
  close $drc
  section routing
  puts $out "routed [expr {[design_is_routed] ? 1 : 0}]"
  puts $out "drc_violations $drc_count"
}

# Turn path ends into rows at once
# Path ends are freed by the next search, so nothing else may run between finding and reading.
proc path_rows {args} {
  set rows {}
  foreach path_end [find_timing_paths {*}$args] {
    lappend rows [list [get_property $path_end slack] [logic_depth $path_end] \
                    [get_full_name [get_property $path_end startpoint]] \
                    [get_full_name [get_property $path_end endpoint]]]
  }
  return $rows
}

proc pin_or_port {name} {
  set pin [get_pins -quiet $name]
  if {[llength $pin] == 0} {
    set pin [get_ports $name]
  }
  return $pin
}

# Set aside the paths through reset nets
# Before placement a reset net drives every flop of its domain from one cell, and a path that
# also uses it as data would show the delay of that unbuffered net. Such paths are listed here
# and timed after layout, once the net is buffered.
set reset_driven_ends {}
if {$stage ni {final retime}} {
  array set reset_nets {}
  foreach pin_name {RESETN SETN} {
    foreach net [get_nets -quiet -of_objects [get_pins -quiet -hierarchical */$pin_name]] {
      set reset_nets([get_full_name $net]) $net
    }
  }
  set reset_net_list {}
  foreach name [array names reset_nets] {
    lappend reset_net_list $reset_nets($name)
  }

  section "reset-driven paths"
  if {[llength $reset_net_list] > 0} {
    puts $out "unbuffered_slack_ps|start|end"
    foreach row [path_rows -path_delay max -scenes WC -through $reset_net_list -sort_by_slack \
                   -group_path_count 1000 -endpoint_path_count 1] {
      lassign $row slack depth start end
      puts $out [format "%.1f|%s|%s" $slack $start $end]
      lappend reset_driven_ends $end
    }
    set_false_path -through $reset_net_list
  }
}

# Name the path groups to watch in each unit
# Each group gives a label, a word that every cell name on that side contains, and the
# patterns of the start and end cells (empty for any). A group that matches no cell or no
# path stops the report.
# The groups belong to a build rather than a module, because a layout partition of a unit lacks
# the instances that it cuts out.
set design_name [current_design]
set build_name [expr {[info exists ::env(DESIGN_NICKNAME)] ? $::env(DESIGN_NICKNAME) : $design_name}]
set named_paths {
  cg_acq {
    {"spectrum bank read" u_macro {u_search[./]u_sum[./]gen_(signal|code)_bank.*u_macro$} {}}
    {"spectrum bank inputs" u_macro {} {u_search[./]u_sum[./]gen_(signal|code)_bank.*u_macro$}}
    {"planner lanes" lanes_q {} {u_search[./]u_plan[./]lanes_q}}
    {"FFT ready to load" dummy_q {u_search[./]u_fft[./]dummy_q} {}}
    {"FFT step" in_valid_q {u_search[./]in_valid_q} {}}
  }
}

proc named_cells {word pattern} {
  set found {}
  foreach cell [get_cells -quiet -hierarchical "*${word}*"] {
    if {[regexp $pattern [get_full_name $cell]]} {
      lappend found $cell
    }
  }
  return $found
}

# Measure each corner and check
# Every failing endpoint is kept, one path each, so that the groups below cover all of them.
foreach check $checks {
  lassign $check corner delay
  set kind [expr {$delay eq "max" ? "setup" : "hold"}]
  puts "unit_timing: $corner $kind"
  set failing [path_rows -path_delay $delay -scenes $corner -sort_by_slack \
                 -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0.0]
  set worst [path_rows -path_delay $delay -scenes $corner -sort_by_slack \
               -group_path_count $worst_count -endpoint_path_count 1]
  set worst [lrange [lsort -real -index 0 $worst] 0 [expr {$worst_count - 1}]]
  if {[llength $worst] == 0} {
    error "unit_timing: no constrained $kind path at $corner"
  }

  # Keep the register paths apart from the port budgets
  set internal [path_rows -path_delay $delay -scenes $corner -sort_by_slack \
                  -from [all_registers -clock_pins] -to [all_registers -data_pins] \
                  -group_path_count $worst_count -endpoint_path_count 1]
  set internal [lrange [lsort -real -index 0 $internal] 0 [expr {$worst_count - 1}]]

  set tns 0.0
  foreach row $failing {
    set tns [expr {$tns + [lindex $row 0]}]
  }

  section "slack $corner $kind"
  puts $out [format "wns_ps %.1f" [lindex $worst 0 0]]
  puts $out [format "tns_ps %.1f" $tns]
  puts $out "failing_endpoints [llength $failing]"

  # Time the named path groups of the unit
  section "named paths $corner $kind"
  puts $out "slack_ps|depth|group|start|end"
  if {[dict exists $named_paths $build_name]} {
    foreach group [dict get $named_paths $build_name] {
      lassign $group label word from_pattern to_pattern
      set ends {}
      foreach {side pattern} [list -from $from_pattern -to $to_pattern] {
        if {$pattern eq ""} {
          continue
        }
        set cells [named_cells $word $pattern]
        if {[llength $cells] == 0} {
          error "unit_timing: no cell of $design_name matches $pattern for '$label'"
        }
        lappend ends $side $cells
      }
      set rows [path_rows -path_delay $delay -scenes $corner -sort_by_slack {*}$ends \
                  -group_path_count 1 -endpoint_path_count 1]
      if {[llength $rows] == 0} {
        error "unit_timing: no constrained path for '$label' in $design_name"
      }
      lassign [lindex [lsort -real -index 0 $rows] 0] slack depth start end
      puts $out [format "%.1f|%d|%s|%s|%s" $slack $depth $label $start $end]
    }
  }

  section "worst paths $corner $kind"
  puts $out "slack_ps|depth|start|end"
  foreach row $worst {
    lassign $row slack depth start end
    puts $out [format "%.1f|%d|%s|%s" $slack $depth $start $end]
  }

  section "worst register paths $corner $kind"
  puts $out "slack_ps|depth|start|end"
  foreach row $internal {
    lassign $row slack depth start end
    puts $out [format "%.1f|%d|%s|%s" $slack $depth $start $end]
  }

  # Group the failing endpoints by register
  section "failing groups $corner $kind"
  puts $out "worst_slack_ps|endpoints|max_depth|start|end"
  array unset groups
  foreach row $failing {
    lassign $row slack depth start end
    set key "[register_group $start]|[register_group $end]"
    if {![info exists groups($key)]} {
      set groups($key) [list $slack 0 $depth]
    }
    lassign $groups($key) group_slack group_count group_depth
    set groups($key) [list [expr {min($slack, $group_slack)}] [incr group_count] \
                        [expr {max($depth, $group_depth)}]]
  }
  set group_rows {}
  foreach key [array names groups] {
    lappend group_rows [list {*}$groups($key) $key]
  }
  foreach row [lsort -real -index 0 $group_rows] {
    lassign $row group_slack group_count group_depth key
    puts $out [format "%.1f|%d|%d|%s" $group_slack $group_count $group_depth $key]
  }

  # Print the worst paths in full
  section "path detail $corner $kind"
  close $out
  foreach row $worst {
    lassign $row slack depth start end
    sta::redirect_file_append_begin $report_file
    report_checks -path_delay $delay -scenes $corner -fields {fanout slew capacitance} \
      -digits 1 -from [pin_or_port $start] -to [pin_or_port $end]
    sta::redirect_file_end
  }
  set out [open $report_file a]
}

# Time the paths between units
# Every path from one unit to another runs through a net of the top level, which is the only
# kind of net without a slash in its name once the units are linked in.
if {$stage eq "stitched"} {
  set top_nets {}
  foreach net [get_nets *] {
    if {[string first / [get_full_name $net]] < 0} {
      lappend top_nets $net
    }
  }
  if {[llength $top_nets] == 0} {
    error "unit_timing: no net at the top level"
  }
  section "unit boundary paths WC setup"
  puts $out "slack_ps|depth|start_block|end_block|start|end"
  set listed 0
  foreach row [path_rows -path_delay max -scenes WC -through $top_nets -sort_by_slack \
                 -group_path_count 5000 -endpoint_path_count 1] {
    lassign $row slack depth start end
    set start_block [instance_block $start 1]
    set end_block [instance_block $end 1]
    if {$start_block eq "top" || $end_block eq "top" || $start_block eq $end_block} {
      continue
    }
    puts $out [format "%.1f|%d|%s|%s|%s|%s" $slack $depth $start_block $end_block $start $end]
    if {[incr listed] == 10} {
      break
    }
  }
  if {$listed == 0} {
    error "unit_timing: no path between two units among the 5000 worst through the top level"
  }
}

# List the crossings outside the synchronizers
# The clock groups allow paths so that the crossing bounds hold, which also means that a
# crossing with no exception is timed as if the clocks were related. Any such path is listed.
section "unsynchronized crossings"
set clock_names {}
foreach clock [all_clocks] {
  lappend clock_names [get_name $clock]
}
foreach from_clock $clock_names {
  foreach to_clock $clock_names {
    if {$from_clock eq $to_clock} {
      continue
    }
    foreach group [list $to_clock asynchronous] {
      if {$group eq "asynchronous" && !$::sta_recovery_removal_checks_enabled} {
        continue
      }
      foreach row [path_rows -path_delay max -scenes WC -from [get_clocks $from_clock] \
                     -to [get_clocks $to_clock] -path_group $group -group_path_count 1000 \
                     -endpoint_path_count 1] {
        lassign $row slack depth start end
        puts $out "$from_clock|$to_clock|$start|$end"
      }
    }
  }
}

# List the unconstrained endpoints
# An endpoint reached only through a reset net was set aside above and is not counted again.
section "unconstrained"
sta::redirect_string_begin
check_setup -verbose -unconstrained_endpoints -no_clock -no_input_delay -no_output_delay -loops
set setup_text [sta::redirect_string_end]
set setup_groups {}
foreach line [split $setup_text "\n"] {
  if {[string trim $line] eq ""} {
    continue
  }
  if {[string is space [string index $line 0]]} {
    if {[lsearch -exact $reset_driven_ends [string trim $line]] < 0} {
      lset setup_groups end 1 [linsert [lindex $setup_groups end 1] end $line]
    }
  } else {
    lappend setup_groups [list $line {}]
  }
}
foreach group $setup_groups {
  lassign $group header entries
  if {![string match "*unconstrained endpoint*" $header] || [llength $entries] > 0} {
    puts $out $header
    foreach entry $entries {
      puts $out $entry
    }
  }
}

section end
close $out
puts "unit_timing: done"
