rtl/frb_rr_arb.sv
rtl/cc/frb_cc_pkg.sv
rtl/cc/frb_cc_sched.sv
rtl/cc/chk/frb_cc_sched_chk.sv
dv/unit/cc_sched/tb_cc_sched.sv
