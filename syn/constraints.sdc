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

# Name the domain of a port by its unit port
# A layout partition names a port after the pin of the instance it cut, as in
# u_frontend__rst_adc_n.
proc cg_port_domain_name {port} {
  regsub {^.*__} [cg_port_base $port] {} name
  return $name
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
  if {[regexp $adc_port_pattern [cg_port_domain_name $port]]} {
    lappend adc_inputs $port
  } else {
    lappend core_inputs $port
  }
}

set core_outputs {}
set adc_outputs {}
foreach port [all_outputs] {
  if {[regexp $adc_port_pattern [cg_port_domain_name $port]]} {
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
# Each part is laid out alone, so every path from one part to another is split into the
# sender's arrival, the share of the glue in the engine top, and the share left to the receiver.
# A row gives one group of connections, and every sender port of the row may reach every
# receiver port. Arrival and share are fractions of the period, and the three must add up to at
# most one. cg_corr_engine stands for the ports of the engine, which keep the defaults above as
# seen by cg_top, and glue for the registers of the engine top.
# A registered output of the pipeline or the registers is given 30 %, because the pipeline's
# clock tree took 358 ps in layout. The selects of the host rows, the pending updates and the
# saturation flags take 10 %, and the other glue cells 3 % to 5 %.
set engine_parts {
  cg_engine_pipe cg_engine_regs cg_engine_update cg_engine_dump_buf cg_engine_acc_pilot
  cg_engine_acc_boc6 cg_engine_meas cg_replica
}
set part_connections {
  {cg_engine_pipe {^read_select_o$} 0.30 0.10
    cg_engine_pipe {^(shadow_set_i|committed_i|cmd_i|update_i|update_pending_i|saturated_i)$} 0.60}
  {cg_engine_regs {^(shadow_set_o|committed_o|cmd_o)$} 0.30 0.10
    cg_engine_pipe {^(shadow_set_i|committed_i|cmd_i)$} 0.60}
  {cg_engine_update {^(pending_o|valid_o)$} 0.30 0.10
    cg_engine_pipe {^(update_i|update_pending_i)$} 0.60}
  {{cg_engine_acc_pilot cg_engine_acc_boc6} {^saturated_o$} 0.20 0.10
    cg_engine_pipe {^saturated_i$} 0.60}
  {cg_engine_pipe {^(update_clear_o|update_slot_o)$} 0.80 0.00
    cg_engine_update {^(clear_i|clear_slot_i)$} 0.20}

  {cg_engine_pipe {^(commit_clear_o|flag_set_o)$} 0.75 0.00
    cg_engine_regs {^(commit_clear_i|flag_set_i)$} 0.25}
  {cg_engine_pipe {^(cmd_clear_o|host_slot_o)$} 0.30 0.00
    cg_engine_regs {^(cmd_clear_i|pipe_slot_i)$} 0.70}
  {cg_engine_pipe {^(ctrl_o|active_set_o|busy_o)$} 0.40 0.00
    cg_engine_regs {^(ctrl_i|active_set_i|busy_i)$} 0.60}
  {cg_engine_pipe {^last_index_o$} 0.30 0.00
    cg_engine_regs {^last_index_i$} 0.70}
  {cg_engine_update {^valid_o$} 0.30 0.00
    cg_engine_regs {^update_pending_i$} 0.70}
  {cg_engine_update {^(overrun_o|overrun_slot_o)$} 0.30 0.00
    cg_engine_regs {^(overrun_i|overrun_slot_i)$} 0.70}

  {cg_engine_pipe {^(acc_select_o|acc_run_o|acc_clear_o|acc_keep_o|acc_add_o)$} 0.30 0.00
    {cg_engine_acc_pilot cg_engine_acc_boc6} {^(select_i|run_i|clear_i|keep_i|add_i)$} 0.70}
  {cg_engine_pipe {^(acc_valid_o|acc_keep_o|acc_slot_o)$} 0.30 0.05
    cg_engine_dump_buf {^(push_valid_i|push_slot_i)$} 0.65}

  {cg_engine_pipe {^rep_req_o$} 0.30 0.00
    cg_replica {^req_i$} 0.60}
  {cg_replica {^rsp_o$} 0.60 0.00
    cg_engine_pipe {^rep_rsp_i$} 0.40}

  {cg_engine_pipe {^claim_slot_o$} 0.30 0.00
    cg_engine_dump_buf {^claim_slot_i$} 0.70}
  {cg_engine_dump_buf {^claim_ok_o$} 0.51 0.00
    cg_engine_pipe {^claim_ok_i$} 0.49}
  {cg_engine_pipe {^claim_valid_o$} 0.75 0.00
    cg_engine_dump_buf {^claim_valid_i$} 0.25}
  {cg_engine_pipe {^meta_valid_o$} 0.60 0.00
    cg_engine_dump_buf {^meta_valid_i$} 0.40}
  {cg_engine_pipe {^meta_slot_o$} 0.30 0.00
    cg_engine_dump_buf {^meta_slot_i$} 0.70}
  {cg_engine_pipe {^meta_o$} 0.80 0.00
    cg_engine_dump_buf {^meta_i$} 0.20}

  {cg_engine_dump_buf {^head_slot_o$} 0.30 0.05
    {cg_engine_acc_pilot cg_engine_acc_boc6} {^read_select_i$} 0.65}
  {cg_engine_dump_buf {^head_slot_o$} 0.30 0.05
    cg_corr_engine {^dump_o$} 0.40}
  {cg_engine_dump_buf {^(head_meta_o|head_valid_o)$} 0.60 0.00
    cg_corr_engine {^(dump_o|dump_valid_o)$} 0.40}
  {{cg_engine_acc_pilot cg_engine_acc_boc6} {^dump_o$} 0.60 0.00
    cg_corr_engine {^dump_o$} 0.40}
  {cg_corr_engine {^dump_ready_i$} 0.40 0.00
    cg_engine_dump_buf {^pop_i$} 0.60}

  {cg_engine_pipe {^(meas_write_o|meas_bank_o|meas_slot_o|meas_o)$} 0.30 0.00
    cg_engine_meas {^(write_i|write_bank_i|write_slot_i|write_data_i)$} 0.70}
  {cg_engine_regs {^meas_slot_o$} 0.47 0.03
    cg_engine_meas {^read_slot_i$} 0.50}
  {cg_corr_engine {^(meas_rd_slot_i|meas_rd_valid_i)$} 0.40 0.03
    cg_engine_meas {^read_slot_i$} 0.50}
  {cg_corr_engine {^meas_bank_i$} 0.40 0.00
    cg_engine_meas {^read_bank_i$} 0.50}
  {cg_engine_meas {^read_data_o$} 0.73 0.00
    cg_engine_regs {^meas_i$} 0.27}
  {cg_engine_meas {^read_data_o$} 0.73 0.00
    glue {^meas_rd_data_q$} 0.27}
  {glue {^meas_rd_data_q$} 0.30 0.00
    cg_corr_engine {^meas_rd_data_o$} 0.40}

  {cg_corr_engine {^(reg_req_i|meas_full_i|meas_rd_valid_i)$} 0.40 0.00
    cg_engine_regs {^(reg_req_i|meas_full_i|meas_port_busy_i)$} 0.60}
  {cg_engine_regs {^reg_rsp_o$} 0.60 0.00
    cg_corr_engine {^reg_rsp_o$} 0.40}
  {cg_corr_engine {^strobe_i$} 0.40 0.00
    cg_engine_pipe {^strobe_i$} 0.60}
  {cg_corr_engine {^(update_i|update_valid_i)$} 0.40 0.00
    cg_engine_update {^(update_i|update_valid_i)$} 0.60}
  {cg_engine_update {^update_ready_o$} 0.60 0.00
    cg_corr_engine {^update_ready_o$} 0.40}
  {cg_engine_update {^overrun_o$} 0.30 0.00
    cg_corr_engine {^update_overrun_o$} 0.40}
  {cg_corr_engine {^refill_rsp_i$} 0.40 0.00
    cg_replica {^refill_rsp_i$} 0.60}
  {cg_replica {^refill_req_o$} 0.60 0.00
    cg_corr_engine {^refill_req_o$} 0.40}
  {cg_engine_pipe {^(dump_overrun_o|late_update_o)$} 0.60 0.00
    cg_corr_engine {^(dump_overrun_o|late_update_o)$} 0.40}
  {cg_engine_pipe {^(meta_valid_o|meta_o\[17\])$} 0.60 0.00
    cg_corr_engine {^coef_use_o$} 0.40}
  {cg_engine_pipe {^meta_slot_o$} 0.30 0.05
    cg_corr_engine {^coef_use_o$} 0.40}
  {cg_engine_pipe {^(ctrl_o|active_set_o)$} 0.40 0.05
    cg_corr_engine {^coef_hold_o$} 0.40}
  {cg_corr_engine {^rst_n$} 0.40 0.00
    {cg_engine_pipe cg_engine_regs cg_engine_update cg_engine_dump_buf cg_engine_acc_pilot
      cg_engine_acc_boc6 cg_replica} {^rst_n$} 0.60}
}

# Match a port by its name or by its name without the bit index
# Bit 17 of meta_o is the coefficient bank of the record, which leaves a register and also
# forms coef_use_o, so it is named alone. Moving that field in cg_dump_meta_t moves the bit.
proc cg_budget_ports {ports pattern} {
  set found {}
  foreach port $ports {
    if {[regexp $pattern [cg_port_base $port]] || [regexp $pattern [get_name $port]]} {
      lappend found $port
    }
  }
  return $found
}

# Check every connection against the period
foreach connection $part_connections {
  if {[llength $connection] != 7} {
    error "constraints: part connection '$connection' does not have seven fields"
  }
  lassign $connection senders sender_pattern arrival glue_share receivers receiver_pattern left
  foreach part [concat $senders $receivers] {
    if {$part ni $engine_parts && $part ni {cg_corr_engine glue}} {
      error "constraints: part connection names unknown part $part"
    }
  }
  if {$arrival + $glue_share + $left > 1.0 + 1e-9} {
    error "constraints: $senders $sender_pattern at $arrival, glue $glue_share and $receivers\
      $receiver_pattern with $left add up to more than one period"
  }
  if {"cg_corr_engine" in $senders && $arrival != $input_max_share} {
    error "constraints: engine input $sender_pattern must arrive at $input_max_share"
  }
  if {"cg_corr_engine" in $receivers && $left != $output_max_share} {
    error "constraints: engine output $receiver_pattern must leave $output_max_share"
  }
}

# Derive the budgets of this part
# A port in several rows takes the earliest arrival or the smallest share left, and every port
# but the clock must be in a row.
set design_name $::env(DESIGN_NAME)
if {$design_name in $engine_parts} {
  array set arrivals {}
  array set shares_left {}
  foreach connection $part_connections {
    lassign $connection senders sender_pattern arrival glue_share receivers receiver_pattern left
    if {$design_name in $senders} {
      set ports [cg_budget_ports $core_outputs $sender_pattern]
      if {[llength $ports] == 0} {
        error "constraints: no output port of $design_name matches $sender_pattern"
      }
      foreach port $ports {
        set name [get_name $port]
        if {![info exists arrivals($name)] || $arrival < $arrivals($name)} {
          set arrivals($name) $arrival
        }
      }
    }
    if {$design_name in $receivers} {
      set ports [cg_budget_ports $core_inputs $receiver_pattern]
      if {[llength $ports] == 0} {
        error "constraints: no input port of $design_name matches $receiver_pattern"
      }
      foreach port $ports {
        set name [get_name $port]
        if {![info exists shares_left($name)] || $left < $shares_left($name)} {
          set shares_left($name) $left
        }
      }
    }
  }

  foreach port $core_outputs {
    set name [get_name $port]
    if {![info exists arrivals($name)]} {
      error "constraints: output $name of $design_name has no part connection"
    }
    set_output_delay -clock clk_core -max [expr {$clk_period * (1.0 - $arrivals($name))}] $port
  }
  foreach port $core_inputs {
    set name [get_name $port]
    if {![info exists shares_left($name)]} {
      error "constraints: input $name of $design_name has no part connection"
    }
    set_input_delay -clock clk_core -max [expr {$clk_period * (1.0 - $shares_left($name))}] $port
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
# Only the synchronizer wrappers name a register meta_q, and the check below stops on one that
# lies outside a synchronizer instance, which would otherwise lose its timing here.
set first_flop_pins {}
foreach cell [cg_cells_matching meta_q {(^|[./])meta_q(\[[0-9]+\])?($|[^a-zA-Z0-9_])}] {
  if {![regexp {(^|[./])u_[a-z0-9_]*(sync|reset)[./]meta_q} [get_full_name $cell]]} {
    error "constraints: [get_full_name $cell] is named meta_q outside a synchronizer instance"
  }
  foreach pin [cg_cell_pins $cell D] {
    if {[lsearch -exact $fifo_pointer_syncs [get_full_name $pin]] < 0} {
      lappend first_flop_pins $pin
    }
  }
}
if {[llength $first_flop_pins] > 0} {
  set_false_path -to $first_flop_pins
}
