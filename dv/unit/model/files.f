rtl/frb_pkg.sv
+incdir+dv/model
dv/unit/model/tb_model.sv
