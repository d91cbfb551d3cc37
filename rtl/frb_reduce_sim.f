-f rtl/frb_reduce.f
rtl/sim/fakeram7_128x64.sv
rtl/sim/fakeram7_2048x39.sv
rtl/sim/fakeram7_256x256.sv
rtl/sim/fakeram7_256x32.sv
rtl/sim/fakeram7_64x256.sv
rtl/sim/fakeregfile_128x64.sv
rtl/sim/fakeregfile_32x46.sv
rtl/sim/fakeregfile_64x64.sv
rtl/chk/frb_fifo_chk.sv
rtl/reduce/chk/frb_reduce_alu_chk.sv
rtl/reduce/chk/frb_reduce_ingress_chk.sv
rtl/reduce/chk/frb_reduce_slots_chk.sv
rtl/reduce/chk/frb_reduce_accum_chk.sv
rtl/reduce/chk/frb_reduce_egress_chk.sv
rtl/reduce/chk/frb_reduce_regs_chk.sv
rtl/reduce/chk/frb_reduce_chk.sv
