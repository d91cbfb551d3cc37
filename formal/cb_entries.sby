# Coalescing buffer tag side: at most one entry a line, a T2 match that stays
# current, and LRU ranks that stay a permutation; T2 is modelled by its rules.
# Proved by k-induction at depth 6

[options]
mode prove
depth 6
timeout 240

[engines]
smtbmc yices

[script]
read_slang --top frb_fv_cb_entries frb_pkg.sv frb_atomic_alu.sv frb_atomic_unit.sv frb_cb_hazard_ref.sv frb_fv_cb_entries.sv
prep -top frb_fv_cb_entries

[files]
../rtl/frb_pkg.sv
../rtl/frb_atomic_alu.sv
../rtl/frb_atomic_unit.sv
../rtl/chk/frb_cb_hazard_ref.sv
frb_fv_cb_entries.sv
