rtl/frb_fifo.sv
rtl/frb_rr_arb.sv
rtl/frb_ram_1p.sv
rtl/frb_ram_1r1w.sv
rtl/cc/frb_cc_pkg.sv
rtl/cc/frb_cc_pipe_pkg.sv
rtl/cc/frb_cc_doorbell.sv
rtl/cc/frb_cc_feedback.sv
rtl/cc/frb_cc_tick.sv
rtl/cc/frb_cc_sched.sv
rtl/cc/frb_cc_recip.sv
rtl/cc/frb_cc_rate.sv
rtl/cc/frb_cc_refill.sv
rtl/cc/frb_cc_wait.sv
rtl/cc/frb_cc_pipe_issue.sv
rtl/cc/frb_cc_pipe_access.sv
rtl/cc/frb_cc_pipe.sv
rtl/cc/frb_cc_grant.sv
rtl/cc/frb_cc_regs.sv
rtl/cc/frb_cc.sv
