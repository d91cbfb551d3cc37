# MSHRs: parked ops replay once each, in parking order, and none is lost;
# a bounded check of 10 cycles from reset, not a proof

[options]
mode bmc
depth 10
timeout 480

[engines]
smtbmc yices

[script]
read_slang --top frb_fv_mshr frb_pkg.sv frb_rr_arb.sv frb_mshr.sv frb_mshr_replay_ref.sv frb_fv_mshr.sv
prep -top frb_fv_mshr

[files]
../rtl/frb_pkg.sv
../rtl/frb_rr_arb.sv
../rtl/frb_mshr.sv
../rtl/chk/frb_mshr_replay_ref.sv
frb_fv_mshr.sv
