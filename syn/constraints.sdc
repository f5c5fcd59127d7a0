# Chlef-GNSS timing constraints

# Set the clock periods in ps
# The flow takes the mapper's delay target from the clk_period line, so it stays a plain number.
# Both periods are rounded down from 409.2 MHz and 40.92 MHz.
set clk_period 2443.79
set adc_period 24437.9

# Set the port budgets
set input_max_share 0.40
set input_min_share 0.05
set output_max_share 0.40
set output_hold 20.0

# Name the ADC-domain ports
set adc_port_pattern {^(adc_i|adc_q|agc_gain|agc_gain_o|rst_adc_n)$}

proc cg_port_base {port} {
  regsub {\[[0-9]+\]$} [get_name $port] {} base
  return $base
}

# Match cells by the full instance name
# A flat netlist joins the hierarchy with dots and a hierarchical one with slashes, so every
# pattern uses [./] as the separator. The word narrows the search before the pattern is tried.
proc cg_cells_matching {word pattern} {
  set found {}
  foreach cell [get_cells -quiet -hierarchical "*${word}*"] {
    if {[regexp $pattern [get_full_name $cell]]} {
      lappend found $cell
    }
  }
  return $found
}

proc cg_cell_pins {cells names} {
  set found {}
  foreach cell $cells {
    foreach pin [get_pins -quiet -of_objects $cell] {
      if {[lsearch -exact $names [get_name $pin]] >= 0} {
        lappend found $pin
      }
    }
  }
  return $found
}

# Return the distinct prefixes in front of an anchor register
proc cg_prefixes {anchor} {
  set prefixes {}
  foreach cell [cg_cells_matching $anchor "(^|\[./\])${anchor}"] {
    if {[regexp "^(.*?)${anchor}" [get_full_name $cell] -> prefix]} {
      if {[lsearch -exact $prefixes $prefix] < 0} {
        lappend prefixes $prefix
      }
    }
  }
  return $prefixes
}

# Bound a crossing by its data path alone
# OpenSTA spells -datapath_only as -ignore_clock_latency, and a crossing has no hold
# relation, so its hold check is dropped as well.
proc cg_bound_crossing {delay from to} {
  set_max_delay -ignore_clock_latency $delay -from $from -to $to
  set_false_path -hold -from $from -to $to
}

# Return the clock of a register
proc cg_cell_clock {cell} {
  set clocks [get_property [cg_cell_pins $cell CLK] clocks]
  if {[llength $clocks] != 1} {
    error "constraints: [get_full_name $cell] is not clocked by exactly one clock"
  }
  return $clocks
}

proc cg_quote {text} {
  return [string map {. \\. [ \\[ ] \\] $ \\$} $text]
}

# Create the clocks
set core_clock_port [get_ports -quiet clk_core]
if {[llength $core_clock_port] == 0} {
  set core_clock_port [get_ports -quiet clk]
}
if {[llength $core_clock_port] == 0} {
  error "constraints: [current_design] has neither a clk_core nor a clk port"
}
create_clock -name clk_core -period $clk_period $core_clock_port

set adc_clock_port [get_ports -quiet clk_adc]
set has_adc_clock [expr {[llength $adc_clock_port] > 0}]
if {$has_adc_clock} {
  create_clock -name clk_adc -period $adc_period $adc_clock_port

  # The clocks are frequency-locked with no known phase, so every crossing is asynchronous and
  # goes through a synchronizer wrapper. The exceptions below bound the crossings that carry
  # several bits.
  set_clock_groups -asynchronous -allow_paths -group clk_core -group clk_adc
}

# Sort the ports by domain
set core_inputs {}
set adc_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[regexp $adc_port_pattern [cg_port_base $port]]} {
    lappend adc_inputs $port
  } else {
    lappend core_inputs $port
  }
}

set core_outputs {}
set adc_outputs {}
foreach port [all_outputs] {
  if {[regexp $adc_port_pattern [cg_port_base $port]]} {
    lappend adc_outputs $port
  } else {
    lappend core_outputs $port
  }
}

if {!$has_adc_clock && [llength $adc_inputs] + [llength $adc_outputs] > 0} {
  error "constraints: ADC ports found in [current_design], which has no clk_adc port"
}

# Apply the input and output delays
proc cg_port_delays {clock period inputs outputs} {
  if {[llength $inputs] > 0} {
    set_input_delay -clock $clock -max [expr {$period * $::input_max_share}] $inputs
    set_input_delay -clock $clock -min [expr {$period * $::input_min_share}] $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock $clock -max [expr {$period * $::output_max_share}] $outputs
    set_output_delay -clock $clock -min [expr {-$::output_hold}] $outputs
  }
}

cg_port_delays clk_core $clk_period $core_inputs $core_outputs
if {$has_adc_clock} {
  cg_port_delays clk_adc $adc_period $adc_inputs $adc_outputs
}

# Budget the ports between engine layout parts
# A part that is laid out alone meets its neighbours at these ports, and the default 40 % budgets
# would leave too little for a select on the far side. A port driven straight from a register
# arrives at 20 % of the period and one behind a slot select at 35 %. An output that leaves a
# register gives the receiving part 80 %, and one that only enables a flop there gives it 15 %.
# The sender keeps 20 % rather than 15 % because the insertion delay of its launching flops counts
# against the output budget once clocks are propagated. Only the maximum delays change here, and
# every port keeps the minimum delay set above. Ports not named here keep the defaults.
# The pipeline's clock tree took 358 ps in layout, which a 20 % share could not cover, so it keeps
# 30 % for the accumulator stage, whose inputs had over 700 ps to spare in the pilot part. It
# delivers read_select_o by 35 %, the arrival the accumulator parts already assume. The registers
# and the dump buffer only select, store or flag what the pipeline sends them, so the pipeline
# keeps more of the period on those ports. Every share is matched by the arrival at the receiver.
set part_budgets {
  cg_engine_pipe {
    {input {^(shadow_set_i|cmd_i|update_i|committed_i|saturated_i|update_pending_i)$} 0.35}
    {input {^(claim_ok_i)$} 0.35}
    {output {^(acc_slot_o|acc_select_o|acc_run_o|acc_clear_o|acc_keep_o|acc_add_o)$} 0.70}
    {output {^(read_select_o)$} 0.65}
    {output {^(ctrl_o|active_set_o)$} 0.60}
    {output {^(update_clear_o|meta_o|claim_valid_o)$} 0.15}
    {output {^(meta_valid_o|flag_set_o|commit_clear_o)$} 0.25}
  }
  cg_engine_acc_pilot {
    {input {^(select_i|run_i|clear_i|keep_i|add_i)$} 0.30}
    {input {^(read_select_i)$} 0.35}
    {output {^(saturated_o)$} 0.80}
  }
  cg_engine_acc_boc6 {
    {input {^(select_i|run_i|clear_i|keep_i|add_i)$} 0.30}
    {input {^(read_select_i)$} 0.35}
    {output {^(saturated_o)$} 0.80}
  }
  cg_engine_regs {
    {input {^(update_pending_i|last_index_i)$} 0.20}
    {input {^(ctrl_i|active_set_i)$} 0.40}
    {input {^(flag_set_i|commit_clear_i)$} 0.75}
    {output {^(shadow_set_o|committed_o|cmd_o)$} 0.80}
  }
  cg_engine_dump_buf {
    {input {^(meta_i|claim_valid_i)$} 0.85}
    {input {^(meta_valid_i)$} 0.75}
  }
}

proc cg_budget_ports {ports pattern} {
  set found {}
  foreach port $ports {
    if {[regexp $pattern [cg_port_base $port]]} {
      lappend found $port
    }
  }
  return $found
}

set design_name $::env(DESIGN_NAME)
if {[dict exists $part_budgets $design_name]} {
  foreach budget [dict get $part_budgets $design_name] {
    lassign $budget direction pattern share
    if {$direction eq "input"} {
      set ports [cg_budget_ports $core_inputs $pattern]
    } else {
      set ports [cg_budget_ports $core_outputs $pattern]
    }
    if {[llength $ports] == 0} {
      error "constraints: no $direction port of $design_name matches $pattern"
    }
    if {$direction eq "input"} {
      set_input_delay -clock clk_core -max [expr {$clk_period * $share}] $ports
    } else {
      set_output_delay -clock clk_core -max [expr {$clk_period * $share}] $ports
    }
  }
}

# Set the port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4.0 [all_outputs]

# Release the reset synchronizer stages
# Assertion reaches every stage asynchronously, and the release is retimed by the chain itself.
# The top-level resets enter only these stages, so they need no exception of their own. The
# reset ports of a unit carry a released reset, whose recovery is timed against the input budget.
set reset_chain_cells [cg_cells_matching chain_q {(^|[./])chain_q(\[[0-9]+\])?($|[^a-zA-Z0-9_])}]
set reset_chain_pins [cg_cell_pins $reset_chain_cells {RESETN SETN}]
if {[llength $reset_chain_pins] > 0} {
  set_false_path -to $reset_chain_pins
}

# Bound the asynchronous FIFO pointers and data
# Each gray pointer is bounded to the faster period so that the synchronized value is never
# more than one step old. The storage is read no earlier than two read cycles after the pointer
# that covers it is captured, so one read period bounds the data.
set fifo_pointer_syncs {}
foreach prefix [cg_prefixes u_wr_ptr_sync] {
  set quoted [cg_quote $prefix]
  set read_clock [cg_cell_clock [lindex [cg_cells_matching meta_q "^${quoted}u_wr_ptr_sync\[./\]meta_q"] 0]]
  set write_clock [cg_cell_clock [lindex [cg_cells_matching meta_q "^${quoted}u_rd_ptr_sync\[./\]meta_q"] 0]]
  set read_period [get_property $read_clock period]
  set pointer_bound [expr {min($read_period, [get_property $write_clock period])}]

  # Take the pointer from its clock
  # Synthesis may merge the top gray bit with the binary one, because they are equal, so the
  # source is named by its clock rather than by register.
  foreach {from sync} [list $write_clock u_wr_ptr_sync $read_clock u_rd_ptr_sync] {
    set to [cg_cell_pins [cg_cells_matching meta_q "^${quoted}${sync}\[./\]meta_q"] D]
    if {[llength $to] == 0} {
      error "constraints: FIFO at '$prefix' has no $sync synchronizer"
    }
    cg_bound_crossing $pointer_bound $from $to
    foreach pin $to {
      lappend fifo_pointer_syncs [get_full_name $pin]
    }
  }

  set storage [cg_cells_matching mem_q "^${quoted}mem_q"]
  if {[llength $storage] == 0} {
    error "constraints: FIFO at '$prefix' has no storage registers"
  }
  cg_bound_crossing $read_period $storage $read_clock
}

# Bound the bus synchronizer words
# The destination samples the word two of its own cycles after the request toggles, so one
# destination period leaves a full cycle of margin.
foreach prefix [cg_prefixes u_req_sync] {
  set quoted [cg_quote $prefix]
  set from [cg_cells_matching data_q "^${quoted}data_q"]
  if {[llength $from] == 0} {
    error "constraints: bus synchronizer at '$prefix' has no data_q word"
  }
  set destination_clock [cg_cell_clock [lindex [cg_cells_matching meta_q "^${quoted}u_req_sync\[./\]meta_q"] 0]]
  cg_bound_crossing [get_property $destination_clock period] $from $destination_clock
}

# Release the single-bit synchronizers
# A two-flop synchronizer samples a level or a toggle that may change at any time, so the path
# into its first flop is not timed. This covers the event marks from their pins onwards. The
# FIFO pointer synchronizers keep their bound above.
set first_flop_pins {}
foreach pin [cg_cell_pins [cg_cells_matching meta_q {(^|[./])meta_q}] D] {
  if {[lsearch -exact $fifo_pointer_syncs [get_full_name $pin]] < 0} {
    lappend first_flop_pins $pin
  }
}
if {[llength $first_flop_pins] > 0} {
  set_false_path -to $first_flop_pins
}
