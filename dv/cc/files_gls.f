rtl/cc/frb_cc_pkg.sv
rtl/sim/fakeram7_128x64.sv
rtl/sim/fakeram7_2048x39.sv
rtl/sim/fakeram7_256x256.sv
rtl/sim/fakeram7_256x32.sv
rtl/sim/fakeram7_64x256.sv
rtl/sim/fakeregfile_128x64.sv
rtl/sim/fakeregfile_32x46.sv
rtl/sim/fakeregfile_64x64.sv
+incdir+dv/cc
+incdir+dv/model
dv/cc/frb_cc_tb_if.sv
dv/cc/frb_cc_tb_pkg.sv
dv/cc/frb_cc_tb_chk.sv
dv/cc/frb_cc_tb_known_chk.sv
dv/cc/frb_cc_tb_gls.sv
dv/cc/tb_cc.sv
