-f rtl/frb_cc.f
rtl/sim/fakeram7_128x64.sv
rtl/sim/fakeram7_2048x39.sv
rtl/sim/fakeram7_256x256.sv
rtl/sim/fakeram7_256x32.sv
rtl/sim/fakeram7_64x256.sv
rtl/sim/fakeregfile_128x64.sv
rtl/sim/fakeregfile_32x46.sv
rtl/sim/fakeregfile_64x64.sv
rtl/chk/frb_fifo_chk.sv
rtl/cc/chk/frb_cc_doorbell_chk.sv
rtl/cc/chk/frb_cc_feedback_chk.sv
rtl/cc/chk/frb_cc_tick_chk.sv
rtl/cc/chk/frb_cc_sched_chk.sv
rtl/cc/chk/frb_cc_rate_chk.sv
rtl/cc/chk/frb_cc_refill_chk.sv
rtl/cc/chk/frb_cc_wait_chk.sv
rtl/cc/chk/frb_cc_pipe_issue_chk.sv
rtl/cc/chk/frb_cc_pipe_chk.sv
rtl/cc/chk/frb_cc_grant_chk.sv
rtl/cc/chk/frb_cc_regs_chk.sv
rtl/cc/chk/frb_cc_chk.sv
