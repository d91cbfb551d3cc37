rtl/cc/frb_cc_pkg.sv
rtl/cc/frb_cc_recip.sv
rtl/cc/frb_cc_rate.sv
rtl/cc/chk/frb_cc_rate_chk.sv
dv/unit/cc_rate/tb_cc_rate.sv
