# Glue build black boxes and layout partitions

set top $::env(DESIGN_NAME)

# Empty every instance of each unit
# slang names each instance of a module below the top module$path, so the pattern covers all of
# them. The hierarchy pass then drops the sub-modules that only the emptied units used, and keeps
# the cell library.
foreach unit [expr {[info exists ::env(CG_BOXES)] ? $::env(CG_BOXES) : {}}] {
  log "synth_boxes: emptying $unit"
  blackbox "${unit}\$*"
}
hierarchy -top $top

# Read a list of selected objects that tee wrote
proc cg_read_list {file} {
  set handle [open $file]
  set names {}
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line ne ""} {
      lappend names $line
    }
  }
  close $handle
  return $names
}

# Cut the instances of a layout partition out of the design
# Each pattern names the modules of the instances to remove, with their slang path. The design
# is flattened around them, and expose turns every pin of a removed instance into a port of the
# partition. A port that only passes a signal through, such as a clock or a net between two
# removed instances, has no cell to lay out, so it is dropped, and so is an input that nothing
# reads.
if {[info exists ::env(CG_CUT)] && [string trim $::env(CG_CUT)] ne ""} {
  set cut_modules {}
  foreach pattern $::env(CG_CUT) {
    set listing $::env(RESULTS_DIR)/cg_cut_modules.txt
    tee -q -o $listing select -list-mod $pattern
    set found [cg_read_list $listing]
    if {[llength $found] == 0} {
      error "synth_boxes: no module matches the cut pattern $pattern"
    }
    foreach module $found {
      log "synth_boxes: cutting the instances of $module"
      lappend cut_modules $module
    }
  }

  # Match the brackets of a generate scope as single characters, because a pattern reads them
  # as a set
  set cut_cells {}
  set cut_names {}
  foreach module $cut_modules {
    set name [string map {\\ {} [ ? ] ?} $module]
    lappend cut_names $name
    lappend cut_cells "$top/t:$name"
  }
  blackbox {*}$cut_names
  hierarchy -top $top
  flatten $top

  set listing $::env(RESULTS_DIR)/cg_cut_cells.txt
  tee -q -o $listing select -list {*}$cut_cells
  set cells [cg_read_list $listing]
  if {[llength $cells] == 0} {
    error "synth_boxes: no instance of the cut modules is left in $top"
  }
  log "synth_boxes: cutting [llength $cells] instances"
  expose -evert -sep __ {*}$cut_cells
  delete {*}$cut_names
  hierarchy -top $top
  splitnets -ports $top/w:*__*
  opt_clean

  # Drop the ports that pass a signal straight through
  # Buffers stand in for the connections while the through ports are found, on a saved copy.
  for {set pass 0} {$pass < 4} {incr pass} {
    design -save cg_cut
    insbuf -buf {$_BUF_} A Y
    tee -o $::env(RESULTS_DIR)/cg_cut_debug.txt select -count $top/t:\$_BUF_
    set listing $::env(RESULTS_DIR)/cg_cut_through.txt
    tee -q -o $listing select -list $top/i:* %co1:+\$_BUF_\[A\] %co1:+\$_BUF_\[Y\] $top/o:* %i
    design -load cg_cut
    set through [cg_read_list $listing]
    if {[llength $through] == 0} {
      break
    }
    foreach name $through {
      delete -output $name
    }
    opt_clean -purge
  }

  # Drop the inputs that nothing reads
  set listing $::env(RESULTS_DIR)/cg_cut_unused.txt
  tee -q -o $listing select -list $top/i:* $top/c:* %ci1 %d
  foreach name [cg_read_list $listing] {
    delete -input $name
  }
  opt_clean -purge

  # Name the new ports without the hierarchy separator and bit index
  # Tcl has cd and rename commands of its own, so these two go through the yosys command.
  set listing $::env(RESULTS_DIR)/cg_cut_ports.txt
  tee -q -o $listing select -list $top/x:*__*
  yosys cd $top
  foreach name [cg_read_list $listing] {
    set old [string range $name [expr {[string length $top] + 1}] end]
    set new [string map {. _ [ _ ] {}} $old]
    if {$new ne $old} {
      yosys rename $old $new
    }
  }
  yosys cd ..
  log "synth_boxes: partition ports"
  tee -q -o $::env(RESULTS_DIR)/cg_cut_port_list.txt select -list $top/x:*
  select -clear
}
