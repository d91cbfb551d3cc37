+define+FRB_GLS
rtl/reduce/frb_reduce_pkg.sv
rtl/sim/fakeram7_128x64.sv
rtl/sim/fakeram7_2048x39.sv
rtl/sim/fakeram7_256x256.sv
rtl/sim/fakeram7_256x32.sv
rtl/sim/fakeram7_64x256.sv
rtl/sim/fakeregfile_128x64.sv
rtl/sim/fakeregfile_32x46.sv
rtl/sim/fakeregfile_64x64.sv
+incdir+dv/reduce
+incdir+dv/model
dv/reduce/frb_reduce_tb_if.sv
dv/reduce/frb_reduce_tb_pkg.sv
dv/reduce/frb_reduce_tb_chk.sv
dv/reduce/frb_reduce_tb_known_chk.sv
dv/reduce/frb_reduce_tb_gls.sv
dv/reduce/tb_reduce.sv
