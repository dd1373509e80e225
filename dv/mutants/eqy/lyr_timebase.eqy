# ============================================================================
# lyr_timebase.eqy : timebase sources against a mutated copy
# ============================================================================

# Unused interface fields are purged, because each one would otherwise become
# a partition of its own and multiply the run time. Undefined values are set
# to 0 in gold and 1 in gate, so that a unit input the wrapper leaves undriven
# cannot pass as a don't-care.
[gold]
read_slang --top lyr_timebase_flat gold/rtl/lyr_pkg.sv gold/rtl/lyr_cfg_if.sv gold/rtl/lyr_tick_if.sv gold/rtl/lyr_timebase.sv gold/dv/mutants/eqy/lyr_timebase_flat.sv
prep -flatten -top lyr_timebase_flat
opt_clean -purge
setundef -zero

[gate]
read_slang --top lyr_timebase_flat gate/rtl/lyr_pkg.sv gate/rtl/lyr_cfg_if.sv gate/rtl/lyr_tick_if.sv gate/rtl/lyr_timebase.sv gate/dv/mutants/eqy/lyr_timebase_flat.sv
prep -flatten -top lyr_timebase_flat
opt_clean -purge
setundef -one

# Registers and their next-state nets match by name, so one step decides
# every partition.
[strategy sat]
use sat
depth 1
