-f rtl/frb_sim.f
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
dv/top/tb_top.sv
