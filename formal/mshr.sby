# MSHRs: one MSHR per line, by induction at full size

[options]
mode prove
depth 1
timeout 240

[engines]
smtbmc yices

[script]
read_slang -G CHECK_REPLAY=0 --top frb_fv_mshr frb_pkg.sv frb_rr_arb.sv frb_mshr.sv frb_mshr_replay_ref.sv frb_fv_mshr.sv
prep -top frb_fv_mshr

[files]
../rtl/frb_pkg.sv
../rtl/frb_rr_arb.sv
../rtl/frb_mshr.sv
../rtl/chk/frb_mshr_replay_ref.sv
frb_fv_mshr.sv
