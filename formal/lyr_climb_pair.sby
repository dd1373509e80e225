# ============================================================================
# lyr_climb_pair.sby : climber pair entry proof tasks
# ============================================================================

[tasks]
pair_in_entry
pair_entry
pair_state
pair_start

[options]
pair_in_entry: mode prove
pair_in_entry: depth 2
pair_entry: mode prove
pair_entry: depth 2
pair_state: mode prove
pair_state: depth 2
pair_start: mode cover
pair_start: depth 214
pair_start: skip 208

[engines]
pair_in_entry: smtbmc bitwuzla
pair_entry: smtbmc bitwuzla
pair_state: smtbmc yices
pair_start: smtbmc yices

[script]
pair_in_entry: read_slang -D CHECK_PAIR_IN_ENTRY -f lyr_climb_pair.f --top lyr_climb_pair_formal
pair_entry:    read_slang -D CHECK_PAIR_ENTRY -f lyr_climb_pair.f --top lyr_climb_pair_formal
pair_state:    read_slang -D CHECK_PAIR_STATE -f lyr_climb_pair.f --top lyr_climb_pair_formal
pair_start:    read_slang -D COVER_PAIR_START -f lyr_climb_pair.f --top lyr_climb_pair_formal
prep -top lyr_climb_pair_formal

[files]
../rtl/lyr_pkg.sv
../rtl/lyr_climb_pkg.sv
../rtl/lyr_climb_pair.sv
lyr_climb_pair_formal.sv
lyr_climb_pair.f
