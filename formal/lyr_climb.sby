# ============================================================================
# lyr_climb.sby : climber pair input and request proof tasks
# ============================================================================

[tasks]
pair_schedule
pair_table
pair_usable
pair_tops
pair_held
request_in_entry

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
pair_schedule:    read_slang -D CHECK_PAIR_SCHEDULE -f lyr_climb.f --top lyr_climb_formal
pair_table:       read_slang -D CHECK_PAIR_TABLE -f lyr_climb.f --top lyr_climb_formal
pair_usable:      read_slang -D CHECK_PAIR_USABLE -f lyr_climb.f --top lyr_climb_formal
pair_tops:        read_slang -D CHECK_PAIR_TOPS -f lyr_climb.f --top lyr_climb_formal
pair_held:        read_slang -D CHECK_PAIR_HELD -f lyr_climb.f --top lyr_climb_formal
request_in_entry: read_slang -D CHECK_REQUEST_IN_ENTRY -D PAIR_FACTS -f lyr_climb.f --top lyr_climb_formal
prep -top lyr_climb_formal

[files]
../rtl/lyr_pkg.sv
../rtl/lyr_cfg_if.sv
../rtl/lyr_tick_if.sv
../rtl/lyr_telem_if.sv
../rtl/lyr_limit_if.sv
../rtl/lyr_proxy_if.sv
../rtl/lyr_climb_if.sv
../rtl/lyr_therm_if.sv
../rtl/lyr_grant_if.sv
../rtl/lyr_dvfs_if.sv
../rtl/lyr_event_if.sv
../rtl/lyr_stat_if.sv
../rtl/lyr_climb_pkg.sv
../rtl/lyr_climb_settle.sv
../rtl/lyr_climb_meas.sv
../rtl/lyr_climb_seq.sv
../rtl/lyr_climb_step.sv
../rtl/lyr_climb_rule.sv
../rtl/lyr_climb_grad.sv
../rtl/lyr_climb_level.sv
../rtl/lyr_climb_tick.sv
../rtl/lyr_climb_headroom.sv
../rtl/lyr_climb_delta.sv
../rtl/lyr_climb_target.sv
../rtl/lyr_climb_fit.sv
../rtl/lyr_climb_cross.sv
../rtl/lyr_climb_budget.sv
../rtl/lyr_climb_status.sv
../rtl/lyr_climb.sv
lyr_climb_pair_abstract.sv
lyr_climb_formal.sv
lyr_climb.f
