-f rtl/frb_cc_sim.f
+incdir+dv/cc
+incdir+dv/model
dv/cc/frb_cc_tb_if.sv
dv/cc/frb_cc_tb_pkg.sv
dv/cc/frb_cc_tb_chk.sv
dv/cc/tb_cc.sv
