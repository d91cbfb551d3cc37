-f rtl/frb_sim.f
+incdir+dv/slice
dv/slice/frb_tb_slice_pkg.sv
dv/slice/tb_slice.sv
dv/slice/tb_slice_512.sv
