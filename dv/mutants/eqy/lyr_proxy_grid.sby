# ============================================================================
# lyr_proxy_grid.sby : proxy sources against a copy with a changed grid point
# ============================================================================

# Every signal with the same name in both designs must be equal, except the
# grid fractions and the multiplier operand they feed, with its register. The
# wrapper compares those where they count, as a fraction below grid point 7
# and an operand beside a nonzero operand a. At point 7 the copy may keep a
# nonzero fraction, but both table corners on that axis are the same entry,
# so the product is zero. The induction window spans a cluster slot from the
# corner load to the last product, which is where that shows. Both designs
# start from the same zero state.
[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang --top lyr_proxy_flat gold_lyr_pkg.sv gold_lyr_cfg_if.sv gold_lyr_tick_if.sv gold_lyr_telem_if.sv gold_lyr_dvfs_if.sv gold_lyr_therm_if.sv gold_lyr_proxy_if.sv gold_lyr_stat_if.sv gold_lyr_event_if.sv gold_lyr_proxy_capture.sv gold_lyr_proxy_cal.sv gold_lyr_proxy_event.sv gold_lyr_proxy_est.sv gold_lyr_proxy_mul.sv gold_lyr_proxy_round.sv gold_lyr_proxy_power.sv gold_lyr_proxy.sv gold_lyr_proxy_flat.sv
prep -flatten -top lyr_proxy_flat
rename lyr_proxy_flat gold
design -stash gold
read_slang --top lyr_proxy_flat gate_lyr_pkg.sv gate_lyr_cfg_if.sv gate_lyr_tick_if.sv gate_lyr_telem_if.sv gate_lyr_dvfs_if.sv gate_lyr_therm_if.sv gate_lyr_proxy_if.sv gate_lyr_stat_if.sv gate_lyr_event_if.sv gate_lyr_proxy_capture.sv gate_lyr_proxy_cal.sv gate_lyr_proxy_event.sv gate_lyr_proxy_est.sv gate_lyr_proxy_mul.sv gate_lyr_proxy_round.sv gate_lyr_proxy_power.sv gate_lyr_proxy.sv gold_lyr_proxy_flat.sv
prep -flatten -top lyr_proxy_flat
rename lyr_proxy_flat gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -make_assert -blacklist unmatched.txt gold gate equiv
hierarchy -top equiv
setundef -init -zero
prep -top equiv

[file unmatched.txt]
u_proxy.u_power.vfrac_q
u_proxy.u_power.tfrac_q
u_proxy.u_power.vfrac_next
u_proxy.u_power.tfrac_next
u_proxy.u_power.source_b
u_proxy.u_power.operand_b
u_proxy.u_power.u_mul.operand_b
u_proxy.u_power.u_mul.op_b_q

[files]
gold_lyr_proxy_flat.sv gold/dv/mutants/eqy/lyr_proxy_flat.sv
gold_lyr_pkg.sv gold/rtl/lyr_pkg.sv
gold_lyr_cfg_if.sv gold/rtl/lyr_cfg_if.sv
gold_lyr_tick_if.sv gold/rtl/lyr_tick_if.sv
gold_lyr_telem_if.sv gold/rtl/lyr_telem_if.sv
gold_lyr_dvfs_if.sv gold/rtl/lyr_dvfs_if.sv
gold_lyr_therm_if.sv gold/rtl/lyr_therm_if.sv
gold_lyr_proxy_if.sv gold/rtl/lyr_proxy_if.sv
gold_lyr_stat_if.sv gold/rtl/lyr_stat_if.sv
gold_lyr_event_if.sv gold/rtl/lyr_event_if.sv
gold_lyr_proxy_capture.sv gold/rtl/lyr_proxy_capture.sv
gold_lyr_proxy_cal.sv gold/rtl/lyr_proxy_cal.sv
gold_lyr_proxy_event.sv gold/rtl/lyr_proxy_event.sv
gold_lyr_proxy_est.sv gold/rtl/lyr_proxy_est.sv
gold_lyr_proxy_mul.sv gold/rtl/lyr_proxy_mul.sv
gold_lyr_proxy_round.sv gold/rtl/lyr_proxy_round.sv
gold_lyr_proxy_power.sv gold/rtl/lyr_proxy_power.sv
gold_lyr_proxy.sv gold/rtl/lyr_proxy.sv
gate_lyr_pkg.sv gate/rtl/lyr_pkg.sv
gate_lyr_cfg_if.sv gate/rtl/lyr_cfg_if.sv
gate_lyr_tick_if.sv gate/rtl/lyr_tick_if.sv
gate_lyr_telem_if.sv gate/rtl/lyr_telem_if.sv
gate_lyr_dvfs_if.sv gate/rtl/lyr_dvfs_if.sv
gate_lyr_therm_if.sv gate/rtl/lyr_therm_if.sv
gate_lyr_proxy_if.sv gate/rtl/lyr_proxy_if.sv
gate_lyr_stat_if.sv gate/rtl/lyr_stat_if.sv
gate_lyr_event_if.sv gate/rtl/lyr_event_if.sv
gate_lyr_proxy_capture.sv gate/rtl/lyr_proxy_capture.sv
gate_lyr_proxy_cal.sv gate/rtl/lyr_proxy_cal.sv
gate_lyr_proxy_event.sv gate/rtl/lyr_proxy_event.sv
gate_lyr_proxy_est.sv gate/rtl/lyr_proxy_est.sv
gate_lyr_proxy_mul.sv gate/rtl/lyr_proxy_mul.sv
gate_lyr_proxy_round.sv gate/rtl/lyr_proxy_round.sv
gate_lyr_proxy_power.sv gate/rtl/lyr_proxy_power.sv
gate_lyr_proxy.sv gate/rtl/lyr_proxy.sv
