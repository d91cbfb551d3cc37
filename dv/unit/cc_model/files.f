+incdir+dv/model
dv/unit/cc_model/tb_cc_model.sv
