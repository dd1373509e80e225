# ============================================================================
# lyr_log.sby : event collector and FIFO proof tasks
# ============================================================================

[tasks]
count_range
no_write_full
no_pop_empty
no_loss
queue_order
drop_rule
ready_reset
no_starve
service_bound

[options]
mode prove
queue_order: depth 3
drop_rule: depth 3
ready_reset: depth 3
no_starve: depth 3
service_bound: depth 4

[engines]
count_range: abc pdr
no_write_full: abc pdr
no_pop_empty: abc pdr
no_loss: abc pdr
queue_order: smtbmc yices
drop_rule: smtbmc yices
ready_reset: smtbmc yices
no_starve: smtbmc yices
service_bound: smtbmc yices

[script]
count_range:   read_slang -D CHECK_COUNT_RANGE -f lyr_log.f --top lyr_log_formal
no_write_full: read_slang -D CHECK_NO_WRITE_FULL -f lyr_log.f --top lyr_log_formal
no_pop_empty:  read_slang -D CHECK_NO_POP_EMPTY -f lyr_log.f --top lyr_log_formal
no_loss:       read_slang -D CHECK_NO_LOSS -D FREE_WRITES -G DEPTH=4 -f lyr_log.f --top lyr_log_formal
queue_order:   read_slang -D CHECK_QUEUE_ORDER -f lyr_log.f --top lyr_log_formal
drop_rule:     read_slang -D CHECK_DROP_RULE -f lyr_log.f --top lyr_log_formal
ready_reset:   read_slang -D CHECK_DROP_RULE -D FREE_RESET -f lyr_log.f --top lyr_log_formal
no_starve:     read_slang -D CHECK_NO_STARVE -f lyr_log.f --top lyr_log_formal
service_bound: read_slang -D CHECK_SERVICE_BOUND -f lyr_log.f --top lyr_log_formal
prep -top lyr_log_formal

[files]
../rtl/lyr_pkg.sv
../rtl/lyr_ram_1rw.sv
../rtl/macro_models/fakeram7_128x64.sv
../rtl/lyr_log_collect.sv
../rtl/lyr_log_fifo.sv
lyr_log_formal.sv
lyr_log.f
