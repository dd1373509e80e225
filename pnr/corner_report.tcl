# ============================================================================
# corner_report.tcl : routed figures per corner for the summary
# ============================================================================

set report_file $::env(REPORTS_DIR)/6_corners.rpt
set out [open $report_file w]

proc put_figure {out name value} {
  puts $out [format "%-24s %s" $name $value]
}

# ----------------------------------------------------------------------------
# Area and cell counts
# ----------------------------------------------------------------------------
set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]

proc box_area {box dbu} {
  return [expr {double([$box dx]) * [$box dy] / ($dbu * $dbu)}]
}

set cell_count  0
set flop_count  0
set macro_count 0
set cell_area   0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type   [$master getType]
  if {$type in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST} || [string match "FILLER*" [$master getName]]} {
    continue
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macro_count
  } else {
    incr cell_count
    if {[$master isSequential]} {
      incr flop_count
    }
  }
}

set die_area  [box_area [$block getDieArea] $dbu]
set core_area [box_area [$block getCoreArea] $dbu]

put_figure $out die_area_um2   [format "%.1f" $die_area]
put_figure $out core_area_um2  [format "%.1f" $core_area]
put_figure $out cell_area_um2  [format "%.1f" $cell_area]
put_figure $out utilization_pct [format "%.1f" [expr {100.0 * $cell_area / $core_area}]]
put_figure $out cells          $cell_count
put_figure $out flops          $flop_count
put_figure $out macros         $macro_count

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------
# A signal net with two or more pins and no wire was left unrouted
set unrouted_count 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted_count
  }
}
put_figure $out unrouted_nets $unrouted_count

# ----------------------------------------------------------------------------
# Slack per corner
# ----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  put_figure $out setup_wns_$corner [format "%.1f" [worst_slack -max -corner $corner]]
  put_figure $out setup_tns_$corner [format "%.1f" [total_negative_slack -max -corner $corner]]
  put_figure $out hold_wns_$corner  [format "%.1f" [worst_slack -min -corner $corner]]
  put_figure $out hold_tns_$corner  [format "%.1f" [total_negative_slack -min -corner $corner]]
}

# ----------------------------------------------------------------------------
# Hold buffers
# ----------------------------------------------------------------------------
# The hold repair names its buffers hold<N>. A chain of them often sits on the
# D net behind an enable mux, where the flop's own hold loop also passes and
# has the least slack. A chain on a path from an input or to an output port
# is therefore filed under that path, and any other under its worst path.
proc is_hold_buffer {inst} {
  return [string match "hold*" [$inst getName]]
}

proc point_kind {block name} {
  set slash [string last "/" $name]
  if {$slash < 0} {
    return port
  }
  set inst [$block findInst [string range $name 0 [expr {$slash - 1}]]]
  if {$inst eq "NULL"} {
    return logic
  }
  set master [$inst getMaster]
  if {[$master isBlock]} {
    return macro
  }
  if {[$master isSequential]} {
    return flop
  }
  return logic
}

proc signal_pin {inst output} {
  foreach iterm [$inst getITerms] {
    if {($output && [$iterm isOutputSignal]) || (!$output && [$iterm isInputSignal])} {
      return $iterm
    }
  }
  return NULL
}

proc chain_size {head} {
  set size 1
  set pin [signal_pin $head 1]
  if {$pin eq "NULL" || [$pin getNet] eq "NULL"} {
    return $size
  }
  foreach load [[$pin getNet] getITerms] {
    if {[$load isInputSignal] && [is_hold_buffer [$load getInst]]} {
      incr size [chain_size [$load getInst]]
    }
  }
  return $size
}

proc chain_head {inst} {
  set pin [signal_pin $inst 0]
  if {$pin eq "NULL" || [$pin getNet] eq "NULL"} {
    return 1
  }
  foreach driver [[$pin getNet] getITerms] {
    if {[$driver isOutputSignal] && [is_hold_buffer [$driver getInst]]} {
      return 0
    }
  }
  return 1
}

set hold_total 0
set hold_heads {}
foreach inst [$block getInsts] {
  if {[is_hold_buffer $inst]} {
    incr hold_total
    if {[chain_head $inst]} {
      lappend hold_heads $inst
    }
  }
}

set kinds {port flop macro logic}
foreach start $kinds {
  foreach end $kinds {
    set hold_class($start,$end) 0
  }
}

proc min_path {args} {
  return [lindex [find_timing_paths -path_delay min -group_path_count 1 -endpoint_path_count 1 \
    {*}$args] 0]
}

# The reset reaches every flop through its own buffer tree and passes through
# every chain on a reset flop's D net, so it is left out of the port paths.
set input_ports {}
foreach port [all_inputs] {
  if {[get_full_name $port] ni {clk rst_n}} {
    lappend input_ports $port
  }
}
set output_ports [all_outputs]
foreach head $hold_heads {
  set pin  [signal_pin $head 0]
  set name [get_pins "[$head getName]/[[$pin getMTerm] getName]"]
  set path [min_path -from $input_ports -through $name]
  if {$path eq ""} {
    set path [min_path -through $name -to $output_ports]
  }
  if {$path eq ""} {
    set path [min_path -through $name]
  }
  if {$path eq ""} {
    set start logic
    set end   logic
  } else {
    set start_name [get_full_name [get_property $path startpoint]]
    set start [point_kind $block $start_name]
    set end   [point_kind $block [get_full_name [get_property $path endpoint]]]
  }
  set size [chain_size $head]
  incr hold_class($start,$end) $size
  if {$start eq "port"} {
    regsub {\[[0-9]+\]$} $start_name {} bus
    if {![info exists hold_bus($bus)]} {
      set hold_bus($bus) 0
    }
    incr hold_bus($bus) $size
  }
}

put_figure $out hold_buffers $hold_total
foreach start $kinds {
  foreach end $kinds {
    if {$hold_class($start,$end) > 0} {
      put_figure $out hold_buffers_${start}_to_${end} $hold_class($start,$end)
    }
  }
}
foreach bus [lsort [array names hold_bus]] {
  put_figure $out hold_buffers_bus_$bus $hold_bus($bus)
}

close $out

# ----------------------------------------------------------------------------
# Worst paths per corner
# ----------------------------------------------------------------------------
set paths_file $::env(REPORTS_DIR)/6_corners_paths.rpt
file delete -force $paths_file
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 5 -endpoint_path_count 1 \
    -format full >> $paths_file
  report_checks -path_delay min -corner $corner -group_path_count 5 -endpoint_path_count 1 \
    -format full >> $paths_file
}
