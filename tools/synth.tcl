# ============================================================================
# synth.tcl : gatesyn synthesis and slow-corner timing report
# ============================================================================
# Called as: gatesyn tools/synth.tcl TOP FILELIST SDC OUTDIR THREADS LIB..
# SYNTH_SEED in the environment draws another gate order (0 if unset).

lassign $argv top filelist sdc outdir threads
set libs [lrange $argv 5 end]
set seed 0
if {[info exists ::env(SYNTH_SEED)] && $::env(SYNTH_SEED) ne ""} {
  set seed $::env(SYNTH_SEED)
}

# ----------------------------------------------------------------------------
# Sources from the file list
# ----------------------------------------------------------------------------
proc read_filelist {path} {
  set files {}
  set fh [open $path r]
  foreach line [split [read $fh] "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line ne ""} {
      lappend files $line
    }
  }
  close $fh
  return $files
}

set_thread_count $threads

foreach lib $libs {
  read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $lib
}

set_design_rules -same_polarity
read_rtl -top $top -ignore_assertions {*}[read_filelist $filelist]
link_design $top
read_sdc $sdc

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
# The removed-bit list lets the flop census name each register that synthesis
# drops. The stages guide eqcheck through the routed netlist.
file mkdir $outdir
synthesize -effort 2 -seed $seed -removed $outdir/removed.rpt -stages $outdir/stages

write_verilog $outdir/$top.v

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
# The wrapper script splits the log at these markers
puts "=== WORST_PATH"
report_checks -path_count 1
puts "=== ENDPOINTS"
report_checks -path_count 100000 -format end
puts "=== WORST_SLACK"
puts [worst_slack -max]
puts "=== CELLS"
report_cell_usage -flat
puts "=== END"
