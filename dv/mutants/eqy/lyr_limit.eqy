# ============================================================================
# lyr_limit.eqy : limiter sources against a mutated copy
# ============================================================================

# Unused interface fields are purged, because each one would otherwise become
# a partition of its own and multiply the run time. Undefined values are set
# to 0 in gold and 1 in gate, so that a unit input the wrapper leaves undriven
# cannot pass as a don't-care.
[gold]
read_slang --top lyr_limit_flat gold/rtl/lyr_pkg.sv gold/rtl/lyr_limit_pkg.sv gold/rtl/lyr_cfg_if.sv gold/rtl/lyr_tick_if.sv gold/rtl/lyr_telem_if.sv gold/rtl/lyr_proxy_if.sv gold/rtl/lyr_grant_if.sv gold/rtl/lyr_dvfs_if.sv gold/rtl/lyr_climb_if.sv gold/rtl/lyr_limit_if.sv gold/rtl/lyr_stat_if.sv gold/rtl/lyr_event_if.sv gold/rtl/lyr_limit_lambda.sv gold/rtl/lyr_limit_window.sv gold/rtl/lyr_limit_ceiling.sv gold/rtl/lyr_limit.sv gold/dv/mutants/eqy/lyr_limit_flat.sv
prep -flatten -top lyr_limit_flat
opt_clean -purge
setundef -zero

[gate]
read_slang --top lyr_limit_flat gate/rtl/lyr_pkg.sv gate/rtl/lyr_limit_pkg.sv gate/rtl/lyr_cfg_if.sv gate/rtl/lyr_tick_if.sv gate/rtl/lyr_telem_if.sv gate/rtl/lyr_proxy_if.sv gate/rtl/lyr_grant_if.sv gate/rtl/lyr_dvfs_if.sv gate/rtl/lyr_climb_if.sv gate/rtl/lyr_limit_if.sv gate/rtl/lyr_stat_if.sv gate/rtl/lyr_event_if.sv gate/rtl/lyr_limit_lambda.sv gate/rtl/lyr_limit_window.sv gate/rtl/lyr_limit_ceiling.sv gate/rtl/lyr_limit.sv gate/dv/mutants/eqy/lyr_limit_flat.sv
prep -flatten -top lyr_limit_flat
opt_clean -purge
setundef -one

# Registers and their next-state nets match by name, so one step decides
# every partition.
[strategy sat]
use sat
depth 1
