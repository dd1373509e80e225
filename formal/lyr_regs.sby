# ============================================================================
# lyr_regs.sby : register file commit and table proof tasks
# ============================================================================

[tasks]
commit_only
commit_together
table_legal
table_held

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
commit_only:            read_slang -D CHECK_COMMIT_ONLY -f lyr_regs.f --top lyr_regs_formal
commit_together:        read_slang -D CHECK_COMMIT_TOGETHER -f lyr_regs.f --top lyr_regs_formal
table_legal:            read_slang -D CHECK_TABLE_LEGAL -D TABLE_RULES -f lyr_regs.f --top lyr_regs_formal
table_held:             read_slang -D CHECK_TABLE_HELD -D TABLE_RULES -f lyr_regs.f --top lyr_regs_formal
prep -top lyr_regs_formal
setundef -undriven -anyseq

[files]
../rtl/lyr_pkg.sv
../rtl/lyr_regs_pkg.sv
../rtl/lyr_cfg_if.sv
../rtl/lyr_tick_if.sv
../rtl/lyr_telem_if.sv
../rtl/lyr_limit_if.sv
../rtl/lyr_proxy_if.sv
../rtl/lyr_climb_if.sv
../rtl/lyr_therm_if.sv
../rtl/lyr_grant_if.sv
../rtl/lyr_dvfs_if.sv
../rtl/lyr_droop_if.sv
../rtl/lyr_event_if.sv
../rtl/lyr_stat_if.sv
../rtl/lyr_log_bus_if.sv
../rtl/lyr_regs_shadow.sv
../rtl/lyr_regs_tables.sv
../rtl/lyr_regs.sv
lyr_regs_formal.sv
lyr_regs.f
