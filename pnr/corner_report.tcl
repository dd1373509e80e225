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
