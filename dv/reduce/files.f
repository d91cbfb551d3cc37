-f rtl/frb_reduce_sim.f
+incdir+dv/reduce
+incdir+dv/model
dv/reduce/frb_reduce_tb_if.sv
dv/reduce/frb_reduce_tb_pkg.sv
dv/reduce/frb_reduce_tb_chk.sv
dv/reduce/tb_reduce.sv
