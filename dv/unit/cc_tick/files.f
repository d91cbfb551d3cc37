rtl/cc/frb_cc_pkg.sv
rtl/cc/frb_cc_tick.sv
rtl/cc/frb_cc_feedback.sv
rtl/cc/chk/frb_cc_tick_chk.sv
rtl/cc/chk/frb_cc_feedback_chk.sv
dv/unit/cc_tick/tb_cc_tick.sv
