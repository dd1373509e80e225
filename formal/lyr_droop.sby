# ============================================================================
# lyr_droop.sby : droop unit proof tasks
# ============================================================================

[tasks]
stretch_bound
oc_throttle

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
stretch_bound: read_slang -D CHECK_STRETCH_BOUND -f lyr_droop.f --top lyr_droop_formal
oc_throttle:   read_slang -D CHECK_OC_THROTTLE -f lyr_droop.f --top lyr_droop_formal
prep -top lyr_droop_formal

[files]
../rtl/lyr_pkg.sv
../rtl/lyr_regs_pkg.sv
../rtl/lyr_cfg_if.sv
../rtl/lyr_tick_if.sv
../rtl/lyr_telem_if.sv
../rtl/lyr_droop_if.sv
../rtl/lyr_stat_if.sv
../rtl/lyr_event_if.sv
../rtl/lyr_droop_channel.sv
../rtl/lyr_droop.sv
lyr_droop_formal.sv
lyr_droop.f
