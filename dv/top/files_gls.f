+define+FRB_GLS
rtl/frb_pkg.sv
rtl/sim/fakeram7_128x64.sv
rtl/sim/fakeram7_2048x39.sv
rtl/sim/fakeram7_256x256.sv
rtl/sim/fakeram7_256x32.sv
rtl/sim/fakeram7_64x256.sv
rtl/sim/fakeregfile_128x64.sv
rtl/sim/fakeregfile_32x46.sv
rtl/sim/fakeregfile_64x64.sv
+incdir+dv/top
+incdir+dv/model
dv/top/frb_tb_ctrl_if.sv
dv/top/frb_tb_axi_if.sv
dv/top/frb_tb_maxi_if.sv
dv/top/frb_tb_apb_if.sv
dv/top/frb_tb_pkg.sv
dv/top/frb_tb_axi_chk.sv
dv/top/frb_tb_maxi_chk.sv
dv/top/frb_tb_apb_chk.sv
dv/top/frb_tb_known_chk.sv
dv/top/tb_top.sv
