# ============================================================================
# lyr_dvfs.sby : sequencer proof tasks
# ============================================================================

[tasks]
one_in_flight
voltage_first_c0 voltage_first
voltage_first_c1 voltage_first
voltage_first_c2 voltage_first
voltage_first_c3 voltage_first
voltage_first_c4 voltage_first
voltage_first_c5 voltage_first
voltage_first_c6 voltage_first
voltage_first_c7 voltage_first
request_effective
code_stable
request_after_ack
second_code

[options]
one_in_flight: mode prove
one_in_flight: depth 4
voltage_first: mode prove
voltage_first: depth 3
request_effective: mode prove
request_effective: depth 3
code_stable: mode prove
code_stable: depth 3
request_after_ack: mode prove
request_after_ack: depth 3
second_code: mode cover
second_code: depth 40

[engines]
voltage_first: smtbmc bitwuzla
one_in_flight: smtbmc yices
request_effective: smtbmc bitwuzla
code_stable: smtbmc yices
request_after_ack: smtbmc yices
second_code: smtbmc yices

[script]
one_in_flight:     read_slang -D CHECK_ONE_IN_FLIGHT -f lyr_dvfs.f --top lyr_dvfs_formal
voltage_first_c0:  read_slang -D CHECK_VOLTAGE_FIRST -D PROVED_CLUSTER=0 -f lyr_dvfs.f --top lyr_dvfs_formal
voltage_first_c1:  read_slang -D CHECK_VOLTAGE_FIRST -D PROVED_CLUSTER=1 -f lyr_dvfs.f --top lyr_dvfs_formal
voltage_first_c2:  read_slang -D CHECK_VOLTAGE_FIRST -D PROVED_CLUSTER=2 -f lyr_dvfs.f --top lyr_dvfs_formal
voltage_first_c3:  read_slang -D CHECK_VOLTAGE_FIRST -D PROVED_CLUSTER=3 -f lyr_dvfs.f --top lyr_dvfs_formal
voltage_first_c4:  read_slang -D CHECK_VOLTAGE_FIRST -D PROVED_CLUSTER=4 -f lyr_dvfs.f --top lyr_dvfs_formal
voltage_first_c5:  read_slang -D CHECK_VOLTAGE_FIRST -D PROVED_CLUSTER=5 -f lyr_dvfs.f --top lyr_dvfs_formal
voltage_first_c6:  read_slang -D CHECK_VOLTAGE_FIRST -D PROVED_CLUSTER=6 -f lyr_dvfs.f --top lyr_dvfs_formal
voltage_first_c7:  read_slang -D CHECK_VOLTAGE_FIRST -D PROVED_CLUSTER=7 -f lyr_dvfs.f --top lyr_dvfs_formal
request_effective: read_slang -D CHECK_REQUEST_EFFECTIVE -f lyr_dvfs.f --top lyr_dvfs_formal
code_stable:       read_slang -D CHECK_CODE_STABLE -f lyr_dvfs.f --top lyr_dvfs_formal
request_after_ack: read_slang -D CHECK_REQUEST_AFTER_ACK -f lyr_dvfs.f --top lyr_dvfs_formal
second_code:       read_slang -D COVER_SECOND_CODE -f lyr_dvfs.f --top lyr_dvfs_formal
prep -top lyr_dvfs_formal

[files]
../rtl/lyr_pkg.sv
../rtl/lyr_cfg_if.sv
../rtl/lyr_tick_if.sv
../rtl/lyr_therm_if.sv
../rtl/lyr_grant_if.sv
../rtl/lyr_dvfs_if.sv
../rtl/lyr_droop_if.sv
../rtl/lyr_event_if.sv
../rtl/lyr_stat_if.sv
../rtl/lyr_dvfs_ctrl.sv
../rtl/lyr_dvfs_fmax.sv
../rtl/lyr_dvfs_rail.sv
../rtl/lyr_dvfs_clk.sv
../rtl/lyr_dvfs_event.sv
../rtl/lyr_dvfs.sv
lyr_dvfs_formal.sv
lyr_dvfs.f
