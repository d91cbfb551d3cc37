rtl/frb_fifo.sv
rtl/frb_ram_1p.sv
rtl/reduce/frb_reduce_pkg.sv
rtl/reduce/frb_reduce_alu.sv
rtl/reduce/frb_reduce_accum.sv
rtl/sim/fakeram7_128x64.sv
rtl/sim/fakeram7_2048x39.sv
rtl/sim/fakeram7_256x256.sv
rtl/sim/fakeram7_256x32.sv
rtl/sim/fakeram7_64x256.sv
rtl/chk/frb_fifo_chk.sv
rtl/reduce/chk/frb_reduce_accum_chk.sv
rtl/reduce/chk/frb_reduce_alu_chk.sv
dv/unit/reduce_accum/tb_reduce_accum.sv
